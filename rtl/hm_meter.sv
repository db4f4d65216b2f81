// Flow meters: state and configuration read-modify-write with forwarding.
module hm_meter
  import hm_pkg::*;
#(
    parameter int unsigned METERS = NUM_METERS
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
    output logic                    o_evt_mark_red
);

  localparam int unsigned ADDR_W = (METERS > 1) ? $clog2(METERS) : 1;
  localparam int unsigned CFG_W = $bits(meter_cfg_t);
  localparam int unsigned ST_W = $bits(meter_state_t);
  localparam int unsigned CFG_CODE_W = ecc_code_w(CFG_W);
  localparam int unsigned ST_CODE_W = ecc_code_w(ST_W);
  localparam int unsigned LIMIT_W = BUCKET_W + 1;
  localparam int unsigned REFILL_W = LIMIT_W + 1;
  localparam int unsigned BYTES_W = LEN_W + 1;
  localparam int unsigned NB_PER_BYTE_W = 34;
  localparam int unsigned CHARGE_W = BYTES_W + NB_PER_BYTE_W - 1;
  localparam logic [NB_PER_BYTE_W-1:0] NB_PER_BYTE = 34'd8_000_000_000;

  // PIPELINE STAGES
  localparam int unsigned S_RD = ST_FLT_OUT;  // RAM reads issued
  localparam int unsigned S_DEC = S_RD + 2;  // RAM data, ECC decode
  localparam int unsigned S_TIME = S_RD + 3;  // time step
  localparam int unsigned S_MUL = S_TIME + 1;  // product inputs
  localparam int unsigned S_PRE = S_MUL + 3;  // product out, gate result in
  localparam int unsigned S_BKT = S_PRE + 1;  // bucket step
  localparam int unsigned S_WB = S_BKT + 1;  // write-back
  localparam int unsigned S_OUT = S_WB + 1;

  if (S_PRE != ST_GATE_OUT || S_OUT != ST_MTR_OUT) begin : g_stage_check
    $error("meter stages do not line up with the pipeline stages of hm_pkg");
  end

  // OP CLASSES AT THE READ STAGE
  logic                    desc_use;
  logic                    sweep_use;
  logic                    scrub_use;
  logic                    host_mine;
  logic                    host_op_ok;
  logic                    host_idx_ok;
  logic                    host_range_ok;
  cmd_err_e                host_err;
  logic                    host_ok;
  logic                    rd_commit;
  logic                    rd_clear;
  logic                    rd_cfg_read;
  logic                    rd_st_read;
  logic                    rd_st_op;
  logic                    rd_cfg_op;
  logic                    rd_step;
  logic                    rd_colorable;
  logic       [ADDR_W-1:0] rd_meter;
  meter_cfg_t              cmd_cfg;

  assign cmd_cfg = meter_cfg_t'(i_cmd.wdata[CFG_W-1:0]);

  assign desc_use = i_op.valid && (i_op.kind == OP_DESC) && !i_op.malformed && i_flt.meter_valid
      && (32'(i_flt.meter_id) < METERS);
  assign sweep_use = i_op.valid && (i_op.kind == OP_SWEEP) && (32'(i_op.index) < METERS);
  assign scrub_use = i_op.valid && (i_op.kind == OP_SCRUB) && (32'(i_op.index) < METERS);
  assign host_mine = i_op.valid && (i_op.kind == OP_HOST)
      && ((i_cmd.tbl == TBL_METER_CFG) || (i_cmd.tbl == TBL_METER_ST));

  always_comb begin
    host_op_ok = 1'b0;
    if (i_cmd.tbl == TBL_METER_CFG) begin
      host_op_ok = (i_cmd.op == CMD_READ) || (i_cmd.op == CMD_COMMIT);
    end else begin
      host_op_ok = (i_cmd.op == CMD_READ) || (i_cmd.op == CMD_CLEAR);
    end
  end

  assign host_idx_ok = (32'(i_cmd.index) < METERS);
  // The host interface checks these too; a refused command changes nothing
  assign host_range_ok = (i_cmd.op != CMD_COMMIT) || ((cmd_cfg.cir <= RATE_MAX)
      && (cmd_cfg.eir <= RATE_MAX) && (cmd_cfg.cbs <= BURST_MAX) && (cmd_cfg.ebs <= BURST_MAX));
  assign host_err = !host_op_ok ? CERR_OP : !host_idx_ok ? CERR_INDEX
                  : !host_range_ok ? CERR_RANGE : CERR_NONE;
  assign host_ok = host_mine && (host_err == CERR_NONE);

  assign rd_commit = host_ok && (i_cmd.tbl == TBL_METER_CFG) && (i_cmd.op == CMD_COMMIT);
  assign rd_cfg_read = host_ok && (i_cmd.tbl == TBL_METER_CFG) && (i_cmd.op == CMD_READ);
  assign rd_st_read = host_ok && (i_cmd.tbl == TBL_METER_ST) && (i_cmd.op == CMD_READ);
  assign rd_clear = host_ok && (i_cmd.tbl == TBL_METER_ST) && (i_cmd.op == CMD_CLEAR);

  // Every op that uses the state also reads the configuration and writes the
  // state back, a host read included, so the write-back is the single place
  // where a meter's state changes. A scrub is such an op without a time
  // step, and it holds the buckets, so its write-back only renews the code.
  assign rd_st_op = desc_use || sweep_use || scrub_use || rd_commit || rd_st_read || rd_clear;
  assign rd_cfg_op = rd_st_op || rd_cfg_read;
  assign rd_step = (desc_use && i_op.in_range) || sweep_use || rd_commit;
  assign rd_colorable = desc_use && !i_sid.ecc_err && !i_flt.ecc_err && !i_flt.sdu_fail
      && !i_flt.blocked;

  always_comb begin
    if (i_op.kind == OP_DESC) begin
      rd_meter = ADDR_W'(i_flt.meter_id);
    end else if ((i_op.kind == OP_SWEEP) || (i_op.kind == OP_SCRUB)) begin
      rd_meter = ADDR_W'(i_op.index);
    end else begin
      rd_meter = ADDR_W'(i_cmd.index);
    end
  end

  // STAGE FLAGS
  logic              st_op_r   [  S_RD+1:S_WB];
  logic              cfg_op_r  [  S_RD+1:S_WB];
  logic              step_r    [S_RD+1:S_TIME];
  logic              color_ok_r[ S_RD+1:S_PRE];
  logic              commit_r  [  S_RD+1:S_WB];
  logic              clear_r   [ S_RD+1:S_PRE];
  logic              host_r    [  S_RD+1:S_WB];
  logic              rd_cfg_r  [  S_RD+1:S_WB];
  logic              rd_st_r   [  S_RD+1:S_WB];
  logic              desc_r    [  S_RD+1:S_WB];
  logic              scrub_r   [S_RD+1:S_TIME];
  logic              inj_r     [  S_RD+1:S_WB];  // writes the state row with flipped code bits
  logic [ADDR_W-1:0] meter_r   [  S_RD+1:S_WB];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_WB; s++) begin
        st_op_r[s] <= 1'b0;
        cfg_op_r[s] <= 1'b0;
        commit_r[s] <= 1'b0;
        host_r[s] <= 1'b0;
        rd_cfg_r[s] <= 1'b0;
        rd_st_r[s] <= 1'b0;
        desc_r[s] <= 1'b0;
        inj_r[s] <= 1'b0;
      end
      for (int s = S_RD + 1; s <= S_TIME; s++) begin
        step_r[s]  <= 1'b0;
        scrub_r[s] <= 1'b0;
      end
      for (int s = S_RD + 1; s <= S_PRE; s++) begin
        color_ok_r[s] <= 1'b0;
        clear_r[s] <= 1'b0;
      end
    end else begin
      st_op_r[S_RD+1] <= rd_st_op;
      cfg_op_r[S_RD+1] <= rd_cfg_op;
      step_r[S_RD+1] <= rd_step;
      color_ok_r[S_RD+1] <= rd_colorable;
      commit_r[S_RD+1] <= rd_commit;
      clear_r[S_RD+1] <= rd_clear;
      host_r[S_RD+1] <= host_mine;
      rd_cfg_r[S_RD+1] <= rd_cfg_read;
      rd_st_r[S_RD+1] <= rd_st_read;
      desc_r[S_RD+1] <= desc_use;
      scrub_r[S_RD+1] <= scrub_use;
      inj_r[S_RD+1] <= (rd_commit || rd_clear) && (i_cmd.inject != 2'b00);
      for (int s = S_RD + 2; s <= S_WB; s++) begin
        st_op_r[s] <= st_op_r[s-1];
        cfg_op_r[s] <= cfg_op_r[s-1];
        commit_r[s] <= commit_r[s-1];
        host_r[s] <= host_r[s-1];
        rd_cfg_r[s] <= rd_cfg_r[s-1];
        rd_st_r[s] <= rd_st_r[s-1];
        desc_r[s] <= desc_r[s-1];
        inj_r[s] <= inj_r[s-1];
      end
      for (int s = S_RD + 2; s <= S_TIME; s++) begin
        step_r[s]  <= step_r[s-1];
        scrub_r[s] <= scrub_r[s-1];
      end
      for (int s = S_RD + 2; s <= S_PRE; s++) begin
        color_ok_r[s] <= color_ok_r[s-1];
        clear_r[s] <= clear_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    meter_r[S_RD+1] <= rd_meter;
    for (int s = S_RD + 2; s <= S_WB; s++) begin
      meter_r[s] <= meter_r[s-1];
    end
  end

  // HOST COMMAND
  // hm_csr runs one command at a time, so one set of registers holds the
  // command in flight from the read stage to its response.
  cmd_err_e                 host_err_r;
  logic       [        1:0] inject_r;
  meter_cfg_t               cmt_cfg_r;
  logic                     cmt_refill_r;
  logic       [LIMIT_W-1:0] cmt_cbs_nb_r;
  logic       [LIMIT_W-1:0] cmt_ebs_nb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_err_r <= CERR_NONE;
      inject_r   <= '0;
    end else if (host_mine) begin
      host_err_r <= host_err;
      inject_r   <= i_cmd.inject;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_commit) begin
      cmt_cfg_r <= cmd_cfg;
      cmt_refill_r <= i_cmd.wdata[COMMIT_REFILL_BIT];
    end
    cmt_cbs_nb_r <= LIMIT_W'(cmt_cfg_r.cbs) * LIMIT_W'(NB_PER_BYTE);
    cmt_ebs_nb_r <= LIMIT_W'(cmt_cfg_r.ebs) * LIMIT_W'(NB_PER_BYTE);
  end

  // RAMS
  logic                                init_wr;
  logic         [  ST_W+ST_CODE_W-1:0] st_rdata;
  logic         [CFG_W+CFG_CODE_W-1:0] cfg_rdata;
  logic                                st_we;
  logic         [          ADDR_W-1:0] st_waddr;
  meter_state_t                        st_wdata;
  logic         [       ST_CODE_W-1:0] st_wcode;
  logic         [       ST_CODE_W-1:0] st_wcode_flip;
  logic                                cfg_we;
  logic         [          ADDR_W-1:0] cfg_waddr;
  meter_cfg_t                          cfg_wdata;
  logic         [      CFG_CODE_W-1:0] cfg_wcode;
  logic         [      CFG_CODE_W-1:0] cfg_wcode_flip;

  hm_ram_2p #(
      .DEPTH(METERS),
      .WIDTH(ST_W + ST_CODE_W)
  ) u_st_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rd_st_op),
      .i_raddr(rd_meter),
      .o_rdata(st_rdata),
      .i_we   (st_we),
      .i_waddr(st_waddr),
      .i_wdata({st_wcode ^ st_wcode_flip, st_wdata}),
      .i_wmask('1)
  );

  hm_ram_2p #(
      .DEPTH(METERS),
      .WIDTH(CFG_W + CFG_CODE_W)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rd_cfg_op),
      .i_raddr(rd_meter),
      .o_rdata(cfg_rdata),
      .i_we   (cfg_we),
      .i_waddr(cfg_waddr),
      .i_wdata({cfg_wcode ^ cfg_wcode_flip, cfg_wdata}),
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

  hm_ecc_dec #(
      .DATA_W(CFG_W)
  ) u_cfg_dec (
      .i_data  (cfg_rdata[CFG_W-1:0]),
      .i_code  (cfg_rdata[CFG_W+:CFG_CODE_W]),
      .o_data  (dec_cfg),
      .o_corr  (dec_cfg_corr),
      .o_uncorr(dec_cfg_uncorr)
  );

  // WRITE-BACK BUS
  // The op in the write-back stage is the source of every late forward: each
  // younger op on the same meter replaces its copy while it waits.
  logic                wb_st;
  logic                wb_commit;
  logic [  ADDR_W-1:0] wb_meter;
  logic [BUCKET_W-1:0] wb_c;
  logic [BUCKET_W-1:0] wb_e;
  logic [  TIME_W-1:0] wb_t;
  logic                wb_latch;
  logic                reinit_r    [  S_MUL:S_WB];
  logic                snoop       [S_TIME:S_PRE];
  logic                snoop_latch;

  assign wb_st = st_op_r[S_WB];
  assign wb_commit = commit_r[S_WB];
  assign wb_meter = meter_r[S_WB];

  always_comb begin
    snoop[S_TIME] = wb_st && st_op_r[S_TIME] && (wb_meter == meter_r[S_TIME]);
    // A reinitialized op starts from empty buckets, not from the older op
    for (int s = S_MUL; s <= S_PRE; s++) begin
      snoop[s] = wb_st && st_op_r[s] && (wb_meter == meter_r[s]) && !reinit_r[s];
    end
    snoop_latch = wb_st && st_op_r[S_PRE] && (wb_meter == meter_r[S_PRE]);
  end

  // READ MERGE
  logic         [TIME_W-1:0] t_step;  // last update after the time step
  logic         [TIME_W-1:0] t_late_r                                   [S_MUL+1:S_WB];
  logic         [TIME_W-1:0] t_r                                        [  S_MUL:S_WB];
  logic         [ADDR_W-1:0] older_meter                                [  S_WB-S_DEC];
  logic                      older_st_op                                [  S_WB-S_DEC];
  logic                      older_commit                               [  S_WB-S_DEC];
  logic                      older_inj                                  [  S_WB-S_DEC];
  logic         [TIME_W-1:0] older_t                                    [ S_WB-S_TIME];
  meter_state_t              merged_st;
  logic                      merged_st_corr;
  logic                      merged_st_uncorr;
  meter_cfg_t                merged_cfg;
  logic                      merged_cfg_corr;
  logic                      merged_cfg_uncorr;
  logic                      merged_hit;

  always_comb begin
    for (int k = 0; k < S_WB - S_DEC; k++) begin
      older_meter[k] = meter_r[S_TIME+k];
      older_st_op[k] = st_op_r[S_TIME+k];
      older_commit[k] = commit_r[S_TIME+k];
      older_inj[k] = inj_r[S_TIME+k];
    end
    for (int k = 0; k < S_WB - S_TIME; k++) begin
      older_t[k] = t_r[S_MUL+k];
    end
  end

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
      .i_cmt_cfg       (cmt_cfg_r),
      .i_inject        (inject_r),
      .o_state         (merged_st),
      .o_st_corr       (merged_st_corr),
      .o_st_uncorr     (merged_st_uncorr),
      .o_cfg           (merged_cfg),
      .o_cfg_corr      (merged_cfg_corr),
      .o_cfg_uncorr    (merged_cfg_uncorr),
      .o_hit           (merged_hit)
  );

  // TIME STAGE REGISTERS
  logic       [  TIME_W-1:0] t_base_r;
  logic       [BUCKET_W-1:0] base_c_r;
  logic       [BUCKET_W-1:0] base_e_r;
  logic                      st_corr_r;
  logic                      st_uncorr_r;
  meter_cfg_t                cfg_r;
  logic                      cfg_bad_r;
  logic                      hit_r;
  ecc_evt_t                  cfg_evt_r;
  ecc_evt_t                  cfg_evt_nxt;

  always_comb begin
    cfg_evt_nxt = '0;
    if (cfg_op_r[S_DEC]) begin
      cfg_evt_nxt.corr = merged_cfg_corr;
      cfg_evt_nxt.uncorr = merged_cfg_uncorr;
      cfg_evt_nxt.tbl = TBL_METER_CFG;
      cfg_evt_nxt.index = INDEX_W'(meter_r[S_DEC]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
      cfg_bad_r <= 1'b0;
      cfg_evt_r <= '0;
    end else begin
      hit_r <= merged_hit;
      cfg_bad_r <= cfg_op_r[S_DEC] && merged_cfg_uncorr;
      cfg_evt_r <= cfg_evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    t_base_r <= merged_st.t_last;
    base_c_r <= merged_st.c_bucket;
    base_e_r <= merged_st.e_bucket;
    st_corr_r <= merged_st_corr;
    st_uncorr_r <= merged_st_uncorr;
    cfg_r <= merged_cfg;
  end

  // OP DATA DELAY
  logic [TIME_W-1:0] op_time_r[S_RD+1:S_TIME];
  logic [ LEN_W-1:0] op_len_r [S_RD+1:S_TIME];
  logic              op_dei_r [ S_RD+1:S_PRE];

  always_ff @(posedge i_clk) begin
    op_time_r[S_RD+1] <= i_op.time_ns;
    op_len_r[S_RD+1]  <= i_op.length;
    op_dei_r[S_RD+1]  <= i_op.dei;
    for (int s = S_RD + 2; s <= S_TIME; s++) begin
      op_time_r[s] <= op_time_r[s-1];
      op_len_r[s]  <= op_len_r[s-1];
    end
    for (int s = S_RD + 2; s <= S_PRE; s++) begin
      op_dei_r[s] <= op_dei_r[s-1];
    end
  end

  // TIME STEP
  logic                     src_corr;
  logic                     src_uncorr;
  logic                     reinit;
  logic     [ELAPSED_W-1:0] elapsed;
  ecc_evt_t                 st_evt_r;
  ecc_evt_t                 st_evt_nxt;

  // The row this op reads is the one its youngest older op writes
  assign src_corr = hit_r ? (inj_r[S_MUL] && (^inject_r)) : st_corr_r;
  assign src_uncorr = hit_r ? (inj_r[S_MUL] && (&inject_r)) : st_uncorr_r;
  assign reinit = st_op_r[S_TIME] && src_uncorr;

  hm_meter_time u_time (
      .i_clk    (i_clk),
      .i_step   (step_r[S_TIME] && !cfg_bad_r),
      .i_reinit (reinit),
      .i_hit    (hit_r),
      .i_t_base (t_base_r),
      .i_time   (op_time_r[S_TIME]),
      .o_t_last (t_step),
      .o_elapsed(elapsed)
  );

  always_comb begin
    st_evt_nxt = '0;
    if (st_op_r[S_TIME]) begin
      st_evt_nxt.corr = src_corr;
      st_evt_nxt.uncorr = src_uncorr;
      st_evt_nxt.tbl = TBL_METER_ST;
      st_evt_nxt.index = INDEX_W'(meter_r[S_TIME]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_evt_r <= '0;
    end else begin
      st_evt_r <= st_evt_nxt;
    end
  end

  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(st_evt_r)),
      .i_evt_b(ecc_rep_of(cfg_evt_r)),
      .o_evt  (o_ecc)
  );

  // STATE AND CONFIGURATION FROM THE TIME STEP ON
  logic hold_r[S_MUL:S_WB];
  logic [BUCKET_W-1:0] snap_c_r[S_MUL:S_PRE];
  logic [BUCKET_W-1:0] snap_e_r[S_MUL:S_PRE];
  meter_mode_e mode_r[S_MUL:S_PRE];
  logic [3:0] flags_r[S_MUL:S_PRE];  // coupling, color-aware, drop-yellow, mark-red
  meter_cfg_t host_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_MUL; s <= S_WB; s++) begin
        reinit_r[s] <= 1'b0;
        hold_r[s]   <= 1'b0;
      end
    end else begin
      reinit_r[S_MUL] <= reinit;
      hold_r[S_MUL]   <= cfg_bad_r || scrub_r[S_TIME];
      for (int s = S_MUL + 1; s <= S_WB; s++) begin
        reinit_r[s] <= reinit_r[s-1];
        hold_r[s]   <= hold_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (reinit) begin
      snap_c_r[S_MUL] <= '0;
      snap_e_r[S_MUL] <= '0;
    end else if (snoop[S_TIME]) begin
      snap_c_r[S_MUL] <= wb_c;
      snap_e_r[S_MUL] <= wb_e;
    end else begin
      snap_c_r[S_MUL] <= base_c_r;
      snap_e_r[S_MUL] <= base_e_r;
    end
    for (int s = S_MUL + 1; s <= S_PRE; s++) begin
      snap_c_r[s] <= snoop[s-1] ? wb_c : snap_c_r[s-1];
      snap_e_r[s] <= snoop[s-1] ? wb_e : snap_e_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    mode_r[S_MUL]  <= cfg_r.mode;
    flags_r[S_MUL] <= {cfg_r.coupling, cfg_r.color_aware, cfg_r.drop_yellow, cfg_r.mark_red_en};
    for (int s = S_MUL + 1; s <= S_PRE; s++) begin
      mode_r[s]  <= mode_r[s-1];
      flags_r[s] <= flags_r[s-1];
    end
    if (rd_cfg_r[S_TIME]) begin
      host_cfg_r <= cfg_r;
    end
  end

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
      .i_length  (op_len_r[S_TIME]),
      .i_elapsed (elapsed),
      .o_refill_c(refill_c),
      .o_refill_e(refill_e),
      .o_cbs_nb  (cbs_nb),
      .o_ebs_nb  (ebs_nb),
      .o_charge  (charge)
  );

  // BUCKET STEP
  logic                  latch_q     [METERS];
  logic                  pre_latch;
  logic                  pre_colored;
  logic   [BUCKET_W-1:0] c_out;
  logic   [BUCKET_W-1:0] e_out;
  logic                  latch_out;
  logic                  metered;
  color_e                color;
  logic                  drop;
  logic                  latch_set;

  assign pre_latch = snoop_latch ? wb_latch : latch_q[meter_r[S_PRE]];
  assign pre_colored = color_ok_r[S_PRE] && !reinit_r[S_PRE] && !hold_r[S_PRE] && i_gate.pass
      && !i_gate.ecc_err;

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
      .i_refill     (cmt_refill_r),
      .i_hold       (hold_r[S_PRE]),
      .i_clear      (clear_r[S_PRE]),
      .i_bypass     (st_op_r[S_BKT] && (meter_r[S_BKT] == meter_r[S_PRE])),
      .i_fresh      (reinit_r[S_PRE]),
      .i_mode       (mode_r[S_PRE]),
      .i_coupling   (flags_r[S_PRE][3]),
      .i_color_aware(flags_r[S_PRE][2]),
      .i_drop_yellow(flags_r[S_PRE][1]),
      .i_mark_red_en(flags_r[S_PRE][0]),
      .i_dei        (op_dei_r[S_PRE]),
      .i_refill_c   (refill_c),
      .i_refill_e   (refill_e),
      .i_cbs_nb     (cbs_nb),
      .i_ebs_nb     (ebs_nb),
      .i_charge     (charge),
      .i_new_cbs_nb (cmt_cbs_nb_r),
      .i_new_ebs_nb (cmt_ebs_nb_r),
      .i_c          (snoop[S_PRE] ? wb_c : snap_c_r[S_PRE]),
      .i_e          (snoop[S_PRE] ? wb_e : snap_e_r[S_PRE]),
      .i_latch      (pre_latch),
      .o_c          (c_out),
      .o_e          (e_out),
      .o_latch      (latch_out),
      .o_metered    (metered),
      .o_color      (color),
      .o_drop       (drop),
      .o_latch_set  (latch_set)
  );

  always_ff @(posedge i_clk) begin
    t_late_r[S_MUL+1] <= t_step;
    for (int s = S_MUL + 2; s <= S_WB; s++) begin
      t_late_r[s] <= t_late_r[s-1];
    end
  end

  always_comb begin
    t_r[S_MUL] = t_step;
    for (int s = S_MUL + 1; s <= S_WB; s++) begin
      t_r[s] = t_late_r[s];
    end
  end

  assign wb_c = c_out;
  assign wb_e = e_out;
  assign wb_t = t_r[S_WB];
  assign wb_latch = latch_out;

  // MARK-ALL-RED LATCHES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < METERS; m++) begin
        latch_q[m] <= 1'b0;
      end
    end else if (wb_st) begin
      latch_q[wb_meter] <= wb_latch;
    end
  end

  // WRITE-BACK
  // A scrub writes a corrected configuration row in its time stage, where
  // it already holds the row as its older commits left it. A commit writing
  // back in the same cycle takes the port, and the next pass finds the row.
  logic cfg_fix;

  assign init_wr = i_init_busy && (32'(i_init_idx) < METERS);
  assign cfg_fix = scrub_r[S_TIME] && cfg_evt_r.corr && !wb_commit && !init_wr;
  assign st_we = init_wr || wb_st;
  assign st_waddr = init_wr ? ADDR_W'(i_init_idx) : wb_meter;
  assign cfg_we = init_wr || wb_commit || cfg_fix;
  assign cfg_waddr = cfg_fix ? meter_r[S_TIME] : st_waddr;

  always_comb begin
    st_wdata = '0;
    cfg_wdata = '0;
    st_wcode_flip = '0;
    cfg_wcode_flip = '0;
    if (!init_wr) begin
      st_wdata.c_bucket = wb_c;
      st_wdata.e_bucket = wb_e;
      st_wdata.t_last = wb_t;
      cfg_wdata = cfg_fix ? cfg_r : cmt_cfg_r;
      if (host_r[S_WB] && !rd_st_r[S_WB]) begin
        st_wcode_flip  = ST_CODE_W'(inject_r);
        cfg_wcode_flip = cfg_fix ? '0 : CFG_CODE_W'(inject_r);
      end
    end
  end

  hm_ecc_enc #(
      .DATA_W(ST_W)
  ) u_st_enc (
      .i_data(st_wdata),
      .o_code(st_wcode)
  );

  hm_ecc_enc #(
      .DATA_W(CFG_W)
  ) u_cfg_enc (
      .i_data(cfg_wdata),
      .o_code(cfg_wcode)
  );

  // RESPONSE AND RESULT
  cmd_rsp_t rsp_nxt;
  cmd_rsp_t rsp_r;
  mtr_res_t mtr_r;
  logic     mark_red_r;

  always_comb begin
    rsp_nxt = '0;
    if (host_r[S_WB]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = host_err_r;
      if (rd_cfg_r[S_WB]) begin
        rsp_nxt.rdata = DATA_W'(host_cfg_r);
      end else if (rd_st_r[S_WB]) begin
        rsp_nxt.rdata = DATA_W'({wb_latch, wb_c, wb_e, wb_t});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
      mtr_r <= '0;
      mark_red_r <= 1'b0;
    end else begin
      rsp_r <= rsp_nxt;
      mtr_r.metered <= metered;
      mtr_r.color <= color;
      mtr_r.drop <= drop;
      mtr_r.ecc_err <= desc_r[S_WB] && (reinit_r[S_WB] || hold_r[S_WB]);
      mark_red_r <= latch_set;
    end
  end

  assign o_rsp = rsp_r;
  assign o_mtr = mtr_r;
  assign o_evt_mark_red = mark_red_r;

  // PASS-THROUGH
  op_t       op_d_r  [ S_RD+1:S_OUT];
  logic      op_vld_r[ S_RD+1:S_OUT];
  sid_res_t  sid_d_r [ S_RD+1:S_OUT];
  flt_res_t  flt_d_r [ S_RD+1:S_OUT];
  gate_res_t gate_d_r[S_PRE+1:S_OUT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_OUT; s++) begin
        op_vld_r[s] <= 1'b0;
      end
    end else begin
      op_vld_r[S_RD+1] <= i_op.valid;
      for (int s = S_RD + 2; s <= S_OUT; s++) begin
        op_vld_r[s] <= op_vld_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_d_r[S_RD+1] <= i_op;
    sid_d_r[S_RD+1] <= i_sid;
    flt_d_r[S_RD+1] <= i_flt;
    gate_d_r[S_PRE+1] <= i_gate;
    for (int s = S_RD + 2; s <= S_OUT; s++) begin
      op_d_r[s]  <= op_d_r[s-1];
      sid_d_r[s] <= sid_d_r[s-1];
      flt_d_r[s] <= flt_d_r[s-1];
    end
    for (int s = S_PRE + 2; s <= S_OUT; s++) begin
      gate_d_r[s] <= gate_d_r[s-1];
    end
  end

  always_comb begin
    o_op = op_d_r[S_OUT];
    o_op.valid = op_vld_r[S_OUT];
  end

  assign o_sid  = sid_d_r[S_OUT];
  assign o_flt  = flt_d_r[S_OUT];
  assign o_gate = gate_d_r[S_OUT];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reference copies of what each meter last wrote, kept beside the pipeline
  // to check that every recurrence sees exactly its older ops.
  logic       [  TIME_W-1:0] ref_t     [METERS];
  logic       [BUCKET_W-1:0] ref_c     [METERS];
  logic       [BUCKET_W-1:0] ref_e     [METERS];
  meter_cfg_t                ref_cfg   [METERS];
  logic       [  TIME_W-1:0] used_t;
  logic       [  TIME_W-1:0] expect_t;
  logic       [BUCKET_W-1:0] expect_c;
  logic       [BUCKET_W-1:0] expect_e;
  logic       [         1:0] host_open;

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
      ref_cfg[meter_r[S_TIME]] <= cmt_cfg_r;
    end
  end

  assign used_t = hit_r ? t_r[S_MUL] : t_base_r;
  assign expect_t = (st_op_r[S_MUL] && (meter_r[S_MUL] == meter_r[S_TIME]))
      ? t_r[S_MUL] : ref_t[meter_r[S_TIME]];
  assign expect_c = (wb_st && (wb_meter == meter_r[S_BKT])) ? wb_c : ref_c[meter_r[S_BKT]];
  assign expect_e = (wb_st && (wb_meter == meter_r[S_BKT])) ? wb_e : ref_e[meter_r[S_BKT]];

  a_time_sees_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (st_op_r[S_TIME] && !reinit) |-> (used_t == expect_t));
  a_bucket_sees_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (st_op_r[S_BKT] && !reinit_r[S_BKT])
        |-> ((64'(u_bucket.x) == 64'(expect_c)) && (64'(u_bucket.y) == 64'(expect_e))));
  a_cfg_sees_commits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cfg_op_r[S_TIME] && !cfg_bad_r) |-> (cfg_r == ref_cfg[meter_r[S_TIME]]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_open <= '0;
    end else begin
      host_open <= host_open + 2'(host_mine) - 2'(o_rsp.valid);
    end
  end

  a_one_host_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_open <= 2'd1);
  a_rsp_for_host_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.valid |-> (host_open == 2'd1));
  a_rsp_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.valid |=> !o_rsp.valid);
  a_rsp_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rsp.valid |-> (o_rsp == '0));
  a_latch_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) latch_set |=> latch_q[$past(wb_meter)]);
  a_latch_set_needs_red :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    latch_set |-> (metered && (color == COLOR_RED) && latch_out));
  a_metered_is_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) metered |-> desc_r[S_WB]);
  a_no_init_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_busy |-> !(wb_st || i_op.valid));

  c_time_feedback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_r);
  c_bucket_feedback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    st_op_r[S_BKT] && wb_st && (wb_meter == meter_r[S_BKT]));
  c_commit_then_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_r[S_WB] && desc_r[S_BKT] && (wb_meter == meter_r[S_BKT]));
  c_reinit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reinit);
`endif

endmodule
