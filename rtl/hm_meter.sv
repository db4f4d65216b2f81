// Flow meters: state and configuration read-modify-write with forwarding.
module hm_meter
  import hm_pkg::*;
  import hm_meter_pkg::*;
#(
    parameter int unsigned METERS = NUM_METERS,
    localparam int unsigned ENVELOPES = (METERS + ENV_RANKS - 1) / ENV_RANKS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_init_busy,
    input  logic      [INDEX_W-1:0] i_init_idx,
    input  op_t                     i_op,
    input  sid_res_t                i_sid,
    input  flt_res_t                i_flt,
    input  gate_res_t               i_gate,
    input  cmd_t                    i_cmd,
    output op_t                     o_op,
    output sid_res_t                o_sid,
    output flt_res_t                o_flt,
    output gate_res_t               o_gate,
    output mtr_res_t                o_mtr,
    output cmd_rsp_t                o_rsp,
    output ecc_rep_t                o_ecc,
    output logic                    o_evt_mark_red,

    // Envelope
    input  logic       [ENVELOPES-1:0]              i_env_enable,
    output meter_cfg_t [ENV_RANKS-1:0]              o_grp_cfg,          // stage 19
    output logic       [ENV_RANKS-1:0]              o_grp_cfg_bad,      // stage 19
    output logic                                    o_mtr_commit,       // stage 19
    input  logic                                    i_env_member,       // stage 19
    output logic       [ CHARGE_W-1:0]              o_charge,           // stage 23
    output logic                                    o_colored,          // stage 23
    output logic       [   METERS-1:0]              o_latch,
    input  logic       [ENV_RANKS-1:0]              i_env_latch_set,    // lane k at stage 28 + k
    input  logic       [ENV_RANKS-1:0][METER_W-1:0] i_env_latch_meter,
    input  mtr_res_t                                i_env_mtr,          // stage 32
    input  logic                                    i_env_mtr_valid     // stage 32
);

  localparam int unsigned ADDR_W = (METERS > 1) ? $clog2(METERS) : 1;
  localparam int unsigned GROUPS = ENVELOPES;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  if (S_PRE != ST_GATE_OUT || S_BKT != ST_ENV_FIRST || S_RES > S_ENV_RES) begin : g_stage_check
    $error("meter stages do not line up with the pipeline stages of hm_pkg");
  end

  // OP CLASSES AND STAGE FLAGS
  logic                                   rd_st_op;
  logic       [   ADDR_W-1:0]             rd_meter;
  logic                                   rd_grp;
  logic       [  GROUP_W-1:0]             rd_group;
  logic                                   host_mine;
  cmd_err_e                               host_err;
  logic                                   host_write;
  logic                                   rd_cfg_read;
  logic                                   rd_st_read;
  logic                                   desc_use;
  logic       [          1:0]             cmd_inject;
  logic       [  S_WB:S_RD+1][ADDR_W-1:0] meter_r;
  logic       [  S_WB:S_RD+1]             st_op_r;
  logic       [S_TIME:S_RD+1]             cfg_op_r;
  logic       [  S_WB:S_TIME]             commit_r;
  logic                                   step;
  logic                                   scrub;
  logic                                   color_ok;
  logic                                   clear;
  logic                                   clear_member;
  logic                                   time_desc;
  logic                                   grp_op;
  logic       [   TIME_W-1:0]             op_time;
  logic       [   TIME_W-1:0]             restart_time;
  logic       [    LEN_W-1:0]             op_len;
  logic                                   op_dei;
  meter_cfg_t                             cmt_cfg;
  logic                                   cmt_refill;
  logic       [  LIMIT_W-1:0]             cmt_cbs_nb;
  logic       [  LIMIT_W-1:0]             cmt_ebs_nb;

  hm_meter_stage #(
      .METERS (METERS),
      .ADDR_W (ADDR_W),
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W)
  ) u_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_op        (i_op),
      .i_sid       (i_sid),
      .i_flt       (i_flt),
      .i_gate      (i_gate),
      .i_cmd       (i_cmd),
      .i_env_enable(i_env_enable),
      .o_rd_meter  (rd_meter),
      .o_rd_grp    (rd_grp),
      .o_rd_group  (rd_group),
      .o_rd_st_op  (rd_st_op),
      .o_host      (host_mine),
      .o_host_err  (host_err),
      .o_host_write(host_write),
      .o_cfg_read  (rd_cfg_read),
      .o_st_read   (rd_st_read),
      .o_desc      (desc_use),
      .o_inject    (cmd_inject),
      .o_meter     (meter_r),
      .o_st_op     (st_op_r),
      .o_cfg_op    (cfg_op_r),
      .o_commit    (commit_r),
      .o_step      (step),
      .o_scrub     (scrub),
      .o_color_ok  (color_ok),
      .o_clear     (clear),
      .o_desc_time (time_desc),
      .o_grp_op    (grp_op),
      .o_time      (op_time),
      .o_restart   (restart_time),
      .o_length    (op_len),
      .o_dei       (op_dei),
      .o_cmt_cfg   (cmt_cfg),
      .o_cmt_refill(cmt_refill),
      .o_env_clear (clear_member),
      .o_cmt_cbs_nb(cmt_cbs_nb),
      .o_cmt_ebs_nb(cmt_ebs_nb),
      .o_op        (o_op),
      .o_sid       (o_sid),
      .o_flt       (o_flt),
      .o_gate      (o_gate)
  );

  // RAMS
  logic [ ST_ROW_W-1:0] st_rdata;
  logic                 init_wr;
  logic                 st_we;
  logic [   ADDR_W-1:0] st_waddr;
  logic [ ST_ROW_W-1:0] st_wrow;
  logic                 cfg_we;
  logic [   ADDR_W-1:0] cfg_waddr;
  logic [CFG_ROW_W-1:0] cfg_wrow;

  hm_ram_2p #(
      .DEPTH(METERS),
      .WIDTH(ST_ROW_W)
  ) u_st_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rd_st_op),
      .i_raddr(rd_meter),
      .o_rdata(st_rdata),
      .i_we   (st_we),
      .i_waddr(st_waddr),
      .i_wdata(st_wrow),
      .i_wmask('1)
  );

  // DECODE
  meter_state_t dec_st;
  logic         dec_st_corr;
  logic         dec_st_uncorr;
  meter_cfg_t   dec_cfg;
  logic         dec_cfg_corr;
  logic         dec_cfg_uncorr;

  hm_ecc_dec #(
      .DATA_W(ST_W)
  ) u_st_dec (
      .i_data  (st_rdata[ST_W-1:0]),
      .i_code  (st_rdata[ST_W+:ST_CODE_W]),
      .o_data  (dec_st),
      .o_corr  (dec_st_corr),
      .o_uncorr(dec_st_uncorr)
  );

  // WRITE-BACK BUS
  logic                wb_st;
  logic                wb_commit;
  logic [  ADDR_W-1:0] wb_meter;
  logic [BUCKET_W-1:0] wb_c;
  logic [BUCKET_W-1:0] wb_e;
  logic [  TIME_W-1:0] wb_t;
  logic                wb_latch;

  assign wb_st = st_op_r[S_WB];
  assign wb_commit = commit_r[S_WB];
  assign wb_meter = meter_r[S_WB];

  // READ MERGE
  logic         [ TIME_W-1:0]             t_step;  // last update after the time step
  logic         [ S_WB:S_MUL][TIME_W-1:0] t_r;
  logic         [        1:0]             inject;
  logic         [S_WB:S_TIME]             inj;
  logic         [ ADDR_W-1:0]             older_meter                                [ S_WB-S_DEC];
  logic                                   older_st_op                                [ S_WB-S_DEC];
  logic                                   older_commit                               [ S_WB-S_DEC];
  logic                                   older_inj                                  [ S_WB-S_DEC];
  logic         [ TIME_W-1:0]             older_t                                    [S_WB-S_TIME];
  meter_state_t                           merged_st;
  logic                                   merged_st_corr;
  logic                                   merged_st_uncorr;
  meter_cfg_t                             merged_cfg;
  logic                                   merged_cfg_corr;
  logic                                   merged_cfg_uncorr;
  logic                                   merged_hit;

  always_comb begin
    for (int k = 0; k < S_WB - S_DEC; k++) begin
      older_meter[k] = meter_r[S_TIME+k];
      older_st_op[k] = st_op_r[S_TIME+k];
      older_commit[k] = commit_r[S_TIME+k];
      older_inj[k] = inj[S_TIME+k];
    end
    for (int k = 0; k < S_WB - S_TIME; k++) begin
      older_t[k] = t_r[S_MUL+k];
    end
  end

  // CONFIGURATION BANKS
  meter_cfg_t [ENV_RANKS-1:0] grp_cfg;
  logic       [ENV_RANKS-1:0] grp_cfg_corr;
  logic       [ENV_RANKS-1:0] grp_cfg_bad;
  logic       [  GROUP_W-1:0] grp_group;

  hm_meter_cfg #(
      .METERS (METERS),
      .ADDR_W (ADDR_W),
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W),
      .OLDER  (S_WB - S_DEC)
  ) u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_re       (rd_grp),
      .i_rd_group    (rd_group),
      .i_meter       (meter_r[S_DEC]),
      .i_older_meter (older_meter),
      .i_older_commit(older_commit),
      .i_cmt_cfg     (cmt_cfg),
      .i_inject      (inject),
      .i_init_wr     (init_wr),
      .i_init_idx    (i_init_idx),
      .i_we          (cfg_we),
      .i_waddr       (cfg_waddr),
      .i_wrow        (cfg_wrow),
      .o_dec_cfg     (dec_cfg),
      .o_dec_corr    (dec_cfg_corr),
      .o_dec_uncorr  (dec_cfg_uncorr),
      .o_grp_cfg     (grp_cfg),
      .o_grp_corr    (grp_cfg_corr),
      .o_grp_bad     (grp_cfg_bad),
      .o_grp_group   (grp_group)
  );

  hm_meter_fwd #(
      .ADDR_W(ADDR_W),
      .OLDER (S_WB - S_DEC)
  ) u_fwd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_meter      (meter_r[S_RD+1]),
      .i_rd_st_op      (st_op_r[S_RD+1]),
      .i_rd_cfg_op     (cfg_op_r[S_RD+1]),
      .i_meter         (meter_r[S_DEC]),
      .i_st_op         (st_op_r[S_DEC]),
      .i_cfg_op        (cfg_op_r[S_DEC]),
      .i_dec_st        (dec_st),
      .i_dec_st_corr   (dec_st_corr),
      .i_dec_st_uncorr (dec_st_uncorr),
      .i_dec_cfg       (dec_cfg),
      .i_dec_cfg_corr  (dec_cfg_corr),
      .i_dec_cfg_uncorr(dec_cfg_uncorr),
      .i_older_meter   (older_meter),
      .i_older_st_op   (older_st_op),
      .i_older_commit  (older_commit),
      .i_older_inj     (older_inj),
      .i_older_t       (older_t),
      .i_wb_c          (wb_c),
      .i_wb_e          (wb_e),
      .i_cmt_cfg       (cmt_cfg),
      .i_inject        (inject),
      .o_state         (merged_st),
      .o_st_corr       (merged_st_corr),
      .o_st_uncorr     (merged_st_uncorr),
      .o_cfg           (merged_cfg),
      .o_cfg_corr      (merged_cfg_corr),
      .o_cfg_uncorr    (merged_cfg_uncorr),
      .o_hit           (merged_hit)
  );

  // TIME STAGE REGISTERS
  logic       [TIME_W-1:0] t_base_r;
  meter_cfg_t              cfg_r;

  always_ff @(posedge i_clk) begin
    t_base_r <= merged_st.t_last;
    cfg_r <= merged_cfg;
  end

  // ECC
  // A descriptor on an enabled member and the host ops that take a whole
  // group report the four member rows in place of the own row.
  logic               grp_count;
  logic               hit;
  logic               cfg_bad;
  logic [S_WB:S_TIME] reinit;
  logic [ S_WB:S_PRE] hold;
  logic               fix_cfg;

  assign grp_count = grp_op || (time_desc && i_env_member);

  hm_meter_ecc #(
      .ADDR_W (ADDR_W),
      .GROUP_W(GROUP_W)
  ) u_ecc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_host          (host_mine),
      .i_host_write    (host_write),
      .i_inject        (cmd_inject),
      .i_dec_meter     (meter_r[S_DEC]),
      .i_dec_cfg_op    (cfg_op_r[S_DEC]),
      .i_dec_hit       (merged_hit),
      .i_dec_st_corr   (merged_st_corr),
      .i_dec_st_uncorr (merged_st_uncorr),
      .i_dec_cfg_corr  (merged_cfg_corr),
      .i_dec_cfg_uncorr(merged_cfg_uncorr),
      .i_meter         (meter_r[S_TIME]),
      .i_st_op         (st_op_r[S_TIME]),
      .i_scrub         (scrub),
      .i_grp_count     (grp_count),
      .i_grp_group     (grp_group),
      .i_grp_corr      (grp_cfg_corr),
      .i_grp_uncorr    (grp_cfg_bad),
      .o_inject        (inject),
      .o_inj           (inj),
      .o_hit           (hit),
      .o_cfg_bad       (cfg_bad),
      .o_reinit        (reinit),
      .o_hold          (hold),
      .o_fix_cfg       (fix_cfg),
      .o_ecc           (o_ecc)
  );

  // TIME STEP
  // An op on a lost configuration row keeps the state as it was, except a
  // commit, which rewrites the row. It steps the time without refill, so the
  // new rate never applies to the time before it.
  logic [ELAPSED_W-1:0] elapsed;

  hm_meter_time u_time (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_st_op    (st_op_r[S_TIME]),
      .i_step     (step && (!cfg_bad || commit_r[S_TIME])),
      .i_no_refill(cfg_bad),
      .i_reinit   (reinit[S_TIME]),
      .i_hit      (hit),
      .i_t_base   (t_base_r),
      .i_time     (op_time),
      .i_restart  (restart_time),
      .o_t_last   (t_step),
      .o_elapsed  (elapsed)
  );

  // STATE AND CONFIGURATION TO THE BUCKET STEP
  logic        [BUCKET_W-1:0] pre_c;
  logic        [BUCKET_W-1:0] pre_e;
  meter_mode_e                pre_mode;
  logic                       pre_coupling;
  logic                       pre_color_aware;
  logic                       pre_drop_yellow;
  logic                       pre_mark_red_en;

  hm_meter_carry #(
      .ADDR_W(ADDR_W)
  ) u_carry (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dec_c      (merged_st.c_bucket),
      .i_dec_e      (merged_st.e_bucket),
      .i_st_op      (st_op_r[S_PRE:S_TIME]),
      .i_meter      (meter_r[S_PRE:S_TIME]),
      .i_reinit     (reinit[S_PRE:S_TIME]),
      .i_mode       (cfg_r.mode),
      .i_flags      ({cfg_r.coupling, cfg_r.color_aware, cfg_r.drop_yellow, cfg_r.mark_red_en}),
      .i_t_step     (t_step),
      .i_wb_st      (wb_st),
      .i_wb_meter   (wb_meter),
      .i_wb_c       (wb_c),
      .i_wb_e       (wb_e),
      .o_c          (pre_c),
      .o_e          (pre_e),
      .o_mode       (pre_mode),
      .o_coupling   (pre_coupling),
      .o_color_aware(pre_color_aware),
      .o_drop_yellow(pre_drop_yellow),
      .o_mark_red_en(pre_mark_red_en),
      .o_t          (t_r)
  );

  // PRODUCTS
  logic [REFILL_W-1:0] refill_c;
  logic [REFILL_W-1:0] refill_e;
  logic [ LIMIT_W-1:0] cbs_nb;
  logic [ LIMIT_W-1:0] ebs_nb;
  logic [CHARGE_W-1:0] charge;

  hm_meter_mul #(
      .LIMIT_W (LIMIT_W),
      .REFILL_W(REFILL_W),
      .CHARGE_W(CHARGE_W)
  ) u_mul (
      .i_clk     (i_clk),
      .i_cir     (cfg_r.cir),
      .i_eir     (cfg_r.eir),
      .i_cbs     (cfg_r.cbs),
      .i_ebs     (cfg_r.ebs),
      .i_overhead(cfg_r.overhead),
      .i_length  (op_len),
      .i_elapsed (elapsed),
      .o_refill_c(refill_c),
      .o_refill_e(refill_e),
      .o_cbs_nb  (cbs_nb),
      .o_ebs_nb  (ebs_nb),
      .o_charge  (charge)
  );

  // MARK-ALL-RED LATCHES
  logic                 pre_latch;
  logic                 pre_lane;
  logic                 clear_bkt_r;
  logic                 latch_set;
  logic [ENV_RANKS-1:0] lane_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_bkt_r <= 1'b0;
    end else begin
      clear_bkt_r <= st_op_r[S_PRE] && clear;
    end
  end

  hm_meter_latch #(
      .METERS(METERS),
      .ADDR_W(ADDR_W)
  ) u_latch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pre_meter (meter_r[S_PRE]),
      .o_pre_latch (pre_latch),
      .o_pre_lane  (pre_lane),
      .i_bkt_clear (clear_bkt_r),
      .i_bkt_member(clear_member),
      .i_bkt_meter (meter_r[S_BKT]),
      .i_wb_set    (latch_set),
      .i_wb_meter  (wb_meter),
      .i_lane_set  (i_env_latch_set),
      .i_lane_meter(i_env_latch_meter),
      .o_latch     (o_latch),
      .o_lane_event(lane_event)
  );

  // ENVELOPE MEMBERS
  // A member's own row is stepped and refilled but never colored or charged
  logic member_r[S_MUL:S_PRE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_MUL; s <= S_PRE; s++) begin
        member_r[s] <= 1'b0;
      end
    end else begin
      member_r[S_MUL] <= i_env_member;
      for (int s = S_MUL + 1; s <= S_PRE; s++) begin
        member_r[s] <= member_r[s-1];
      end
    end
  end

  assign o_grp_cfg = grp_cfg;
  assign o_grp_cfg_bad = grp_cfg_bad;
  assign o_mtr_commit = commit_r[S_TIME];
  assign o_charge = charge;
  assign o_colored = color_ok && i_gate.pass && !i_gate.ecc_err;

  // BUCKET STEP
  logic   pre_colored;
  logic   metered;
  color_e color;
  logic   drop;

  assign pre_colored = o_colored && !reinit[S_PRE] && !hold[S_PRE] && !member_r[S_PRE];

  hm_meter_bucket #(
      .LIMIT_W (LIMIT_W),
      .REFILL_W(REFILL_W),
      .CHARGE_W(CHARGE_W)
  ) u_bucket (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (st_op_r[S_PRE]),
      .i_colored    (pre_colored),
      .i_commit     (commit_r[S_PRE]),
      .i_refill     (cmt_refill),
      .i_hold       (hold[S_PRE]),
      .i_clear      (clear),
      .i_bypass     (st_op_r[S_BKT] && (meter_r[S_BKT] == meter_r[S_PRE])),
      .i_fresh      (reinit[S_PRE]),
      .i_mode       (pre_mode),
      .i_coupling   (pre_coupling),
      .i_color_aware(pre_color_aware),
      .i_drop_yellow(pre_drop_yellow),
      .i_mark_red_en(pre_mark_red_en),
      .i_dei        (op_dei),
      .i_refill_c   (refill_c),
      .i_refill_e   (refill_e),
      .i_cbs_nb     (cbs_nb),
      .i_ebs_nb     (ebs_nb),
      .i_charge     (charge),
      .i_new_cbs_nb (cmt_cbs_nb),
      .i_new_ebs_nb (cmt_ebs_nb),
      .i_c          (pre_c),
      .i_e          (pre_e),
      .i_latch      (pre_latch),
      .i_lane       (pre_lane),
      .o_c          (wb_c),
      .o_e          (wb_e),
      .o_latch      (wb_latch),
      .o_metered    (metered),
      .o_color      (color),
      .o_drop       (drop),
      .o_latch_set  (latch_set)
  );

  assign wb_t = t_r[S_WB];

  // WRITE-BACK AND RESPONSE
  hm_meter_wb #(
      .METERS(METERS),
      .ADDR_W(ADDR_W)
  ) u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_busy    (i_init_busy),
      .i_init_idx     (i_init_idx),
      .i_host         (host_mine),
      .i_host_err     (host_err),
      .i_cfg_read     (rd_cfg_read),
      .i_st_read      (rd_st_read),
      .i_desc         (desc_use),
      .i_cfg          (cfg_r),
      .i_cfg_meter    (meter_r[S_TIME]),
      .i_fix_cfg      (fix_cfg),
      .i_st_op        (wb_st),
      .i_commit       (wb_commit),
      .i_meter        (wb_meter),
      .i_reinit       (reinit[S_WB]),
      .i_hold         (hold[S_WB]),
      .i_c            (wb_c),
      .i_e            (wb_e),
      .i_t            (wb_t),
      .i_latch        (wb_latch),
      .i_metered      (metered),
      .i_color        (color),
      .i_drop         (drop),
      .i_latch_set    (latch_set),
      .i_cmt_cfg      (cmt_cfg),
      .i_inject       (inject),
      .i_lane_event   (lane_event),
      .i_env_mtr      (i_env_mtr),
      .i_env_mtr_valid(i_env_mtr_valid),
      .o_init_wr      (init_wr),
      .o_st_we        (st_we),
      .o_st_waddr     (st_waddr),
      .o_st_wrow      (st_wrow),
      .o_cfg_we       (cfg_we),
      .o_cfg_waddr    (cfg_waddr),
      .o_cfg_wrow     (cfg_wrow),
      .o_mtr          (o_mtr),
      .o_rsp          (o_rsp),
      .o_evt_mark_red (o_evt_mark_red)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every concurrent assertion here is off while the reset is low and in the
  // cycle after it, see doc/verification.rst (Assertions and reset)
  logic assert_off;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  // Reference copies of what each meter last wrote, kept beside the pipeline
  // to check that every recurrence sees exactly its older ops.
  logic       [  TIME_W-1:0] ref_t    [METERS];
  logic       [BUCKET_W-1:0] ref_c    [METERS];
  logic       [BUCKET_W-1:0] ref_e    [METERS];
  meter_cfg_t                ref_cfg  [METERS];
  logic       [  TIME_W-1:0] used_t;
  logic       [  TIME_W-1:0] expect_t;
  logic       [BUCKET_W-1:0] expect_c;
  logic       [BUCKET_W-1:0] expect_e;

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      ref_t[ADDR_W'(i_init_idx)]   <= '0;
      ref_c[ADDR_W'(i_init_idx)]   <= '0;
      ref_e[ADDR_W'(i_init_idx)]   <= '0;
      ref_cfg[ADDR_W'(i_init_idx)] <= '0;
    end
    if (st_op_r[S_MUL]) begin
      ref_t[meter_r[S_MUL]] <= t_r[S_MUL];
    end
    if (wb_st) begin
      ref_c[wb_meter] <= wb_c;
      ref_e[wb_meter] <= wb_e;
    end
    if (commit_r[S_TIME]) begin
      ref_cfg[meter_r[S_TIME]] <= cmt_cfg;
    end
  end

  assign used_t = hit ? t_r[S_MUL] : t_base_r;
  assign expect_t = (st_op_r[S_MUL] && (meter_r[S_MUL] == meter_r[S_TIME]))
      ? t_r[S_MUL] : ref_t[meter_r[S_TIME]];
  assign expect_c = (wb_st && (wb_meter == meter_r[S_BKT])) ? wb_c : ref_c[meter_r[S_BKT]];
  assign expect_e = (wb_st && (wb_meter == meter_r[S_BKT])) ? wb_e : ref_e[meter_r[S_BKT]];

  a_time_sees_older :
  assert property (@(posedge i_clk)
    (st_op_r[S_TIME] && !reinit[S_TIME]) |-> (used_t == expect_t));
  a_bucket_sees_older :
  assert property (@(posedge i_clk)
    (st_op_r[S_BKT] && !reinit[S_BKT])
        |-> ((64'(u_bucket.x) == 64'(expect_c)) && (64'(u_bucket.y) == 64'(expect_e))));
  a_cfg_sees_commits :
  assert property (@(posedge i_clk)
    (cfg_op_r[S_TIME] && !cfg_bad) |-> (cfg_r == ref_cfg[meter_r[S_TIME]]));

  // The group rows against the same reference copies
  logic               grp_q      [S_RD+1:S_TIME];
  logic [GROUP_W-1:0] grp_group_q[S_RD+1:S_TIME];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_TIME; s++) begin
        grp_q[s] <= 1'b0;
      end
    end else begin
      grp_q[S_RD+1] <= rd_grp;
      for (int s = S_RD + 2; s <= S_TIME; s++) begin
        grp_q[s] <= grp_q[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    grp_group_q[S_RD+1] <= rd_group;
    for (int s = S_RD + 2; s <= S_TIME; s++) begin
      grp_group_q[s] <= grp_group_q[s-1];
    end
  end

  for (genvar k = 0; k < ENV_RANKS; k++) begin : g_grp_check
    logic [31:0] grp_meter;

    assign grp_meter = ENV_RANKS * 32'(grp_group_q[S_TIME]) + k;

    a_grp_cfg_sees_commits :
    assert property (@(posedge i_clk)
      (grp_q[S_TIME] && (grp_meter < METERS) && !grp_cfg_bad[k])
          |-> (grp_cfg[k] == ref_cfg[ADDR_W'(grp_meter)]));
  end

  a_own_row_in_group :
  assert property (@(posedge i_clk)
    (cfg_op_r[S_TIME] && !cfg_bad)
        |-> (grp_cfg[32'(meter_r[S_TIME]) % ENV_RANKS] == cfg_r));
  a_own_row_flags_in_group :
  assert property (@(posedge i_clk)
    (cfg_op_r[S_TIME] && grp_count)
        |-> ((grp_group == GROUP_W'(32'(meter_r[S_TIME]) / ENV_RANKS))
        && (u_ecc.cfg_evt_r.corr == grp_cfg_corr[32'(meter_r[S_TIME]) % ENV_RANKS])
        && (u_ecc.cfg_evt_r.uncorr == grp_cfg_bad[32'(meter_r[S_TIME]) % ENV_RANKS])));
  a_member_is_desc :
  assert property (@(posedge i_clk) i_env_member |-> time_desc);
  a_no_init_overlap :
  assert property (@(posedge i_clk) i_init_busy |-> !(wb_st || i_op.valid));

  // A lost state row restarts at the local time of the op plus the range ahead
  logic [TIME_W-1:0] local_time_q[S_RD+1:S_TIME+1];

  always_ff @(posedge i_clk) begin
    local_time_q[S_RD+1] <= i_op.local_ns;
    for (int s = S_RD + 2; s <= S_TIME + 1; s++) begin
      local_time_q[s] <= local_time_q[s-1];
    end
  end

  a_reinit_time :
  assert property (@(posedge i_clk)
    reinit[S_TIME] |=> (t_step == local_time_q[S_TIME+1] + (TIME_W'(1) << RANGE_AHEAD_LOG2)));
  a_lost_cfg_keeps_time :
  assert property (@(posedge i_clk)
    (cfg_bad && !commit_r[S_TIME] && !reinit[S_TIME]) |=> (elapsed == '0));

  c_time_feedback :
  cover property (@(posedge i_clk) hit);
  c_bucket_feedback :
  cover property (@(posedge i_clk)
    st_op_r[S_BKT] && wb_st && (wb_meter == meter_r[S_BKT]));
  c_reinit :
  cover property (@(posedge i_clk) reinit[S_TIME]);
  c_commit_lost_cfg :
  cover property (@(posedge i_clk) cfg_bad && commit_r[S_TIME]);
`endif

endmodule
