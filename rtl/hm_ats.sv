// Asynchronous traffic shaping: scheduler and group tables, ATS time and the eligibility step.
module hm_ats
  import hm_pkg::*;
  import hm_ats_pkg::*;
// verilog_format: off
#(
    parameter int unsigned SCHEDS = NUM_ATS_SCHEDS,
    parameter int unsigned GROUPS = NUM_ATS_GROUPS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_init_busy,
    input  logic [    INDEX_W-1:0] i_init_idx,
    input  op_t                    i_op_lin,          // op at ST_OP (linearized time, local time, in_range)
    input  op_t                    i_op_flt,          // op at ST_FLT_OUT
    input  flt_res_t               i_flt,             // filter result at ST_FLT_OUT (ats_valid, ats_id)
    input  op_t                    i_op_act,          // op at ST_ACT_OUT
    input  logic                   i_act_pass,        // merged verdict of filter, gate and meter at ST_ACT_OUT
    input  cmd_t                   i_cmd,
    input  logic                   i_ptp_step,        // the ingress step strobe (hm_ingress o_ptp_step)
    input  logic [  ATS_INC_W-1:0] i_ats_inc,         // ATS_INC register
    input  logic                   i_ats_load,        // ATS_TIME_HI write takes effect this cycle
    input  logic [ ATS_TIME_W-1:0] i_ats_load_value,
    output logic [ ATS_TIME_W-1:0] o_ats_time,        // A(k), for ATS_TIME reads
    output logic [   ATS_NS_W-1:0] o_ats_ns,          // registered, floor(A(k) / 2^20) in cycle k: the o_ats_time chip port
    output logic                   o_ats_busy,        // the next load or ATS_INC change must wait
    output ats_res_t               o_ats,             // outcome at ST_ATS_OUT
    output cmd_rsp_t               o_rsp,
    output ecc_rep_t               o_ecc,
    output logic                   o_evt_discard      // IRQ_ATS_DISCARD cause
);
// verilog_format: on

  localparam int unsigned ROWS = (SCHEDS > GROUPS) ? SCHEDS : GROUPS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned SCHED_AW = (SCHEDS > 1) ? $clog2(SCHEDS) : 1;
  localparam int unsigned GROUP_AW = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned W = ATS_TIME_W;

  if (S_DEC != ST_ACT_OUT || S_WB != ST_ATS_OUT || S_GCFG_OUT > S_RD || S_CFG != ST_FLT_OUT
      || S_MUL < S_CFG_OUT + 4 || S_MUL >= S_DEC)
  begin : g_stage_check
    $error("ATS stages do not line up with the pipeline stages of hm_pkg");
  end

  // Fields of the ops that the unit leaves to other units
  logic unused_inputs;
  assign unused_inputs = ^{i_op_lin.port, i_op_lin.length, i_op_lin.pcp, i_op_lin.dei,
      i_op_lin.seq_valid, i_op_lin.seq_num, i_op_lin.index, i_op_flt.port, i_op_flt.time_ns,
      i_op_flt.local_ns, i_op_flt.in_range, i_op_flt.malformed, i_op_flt.pcp, i_op_flt.dei,
      i_op_flt.seq_valid, i_op_flt.seq_num, i_flt.filter_valid, i_flt.filter_id, i_flt.gate_valid,
      i_flt.gate_id, i_flt.meter_valid, i_flt.meter_id, i_flt.sdu_fail, i_flt.blocked,
      i_flt.ecc_err, i_op_act.port, i_op_act.time_ns, i_op_act.local_ns, i_op_act.in_range,
      i_op_act.malformed, i_op_act.length, i_op_act.pcp, i_op_act.dei, i_op_act.seq_valid,
      i_op_act.seq_num, i_op_act.index};

  // ATS TIME
  logic [W-1:0] disp_time;
  logic         disp_window;
  logic [W-1:0] mul_tau;
  logic [W-1:0] dec_tau;

  hm_ats_time u_time (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_inc        (i_ats_inc),
      .i_load       (i_ats_load),
      .i_load_value (i_ats_load_value),
      .i_ptp_step   (i_ptp_step),
      .o_time       (o_ats_time),
      .o_ns         (o_ats_ns),
      .o_disp_time  (disp_time),
      .o_disp_window(disp_window),
      .o_mul_time   (mul_tau),
      .o_dec_time   (dec_tau),
      .o_busy       (o_ats_busy)
  );

  // ARRIVAL
  // The age of an in-range descriptor dispatched with the window closed
  // travels to the terms, where a = tau - age x 2^20. The op's ATS time tau
  // comes from the late copy of the ATS time at the stage that uses it.
  logic [TIME_W-1:0] age_ns;
  logic              use_age;
  logic [ AGE_W-1:0] age_r   [S_TIME+1:S_MUL-1];

  assign age_ns = i_op_lin.local_ns - i_op_lin.time_ns;
  assign use_age = i_op_lin.valid && (i_op_lin.kind == OP_DESC) && i_op_lin.in_range
      && !i_op_lin.malformed && !disp_window;

  always_ff @(posedge i_clk) begin
    age_r[S_TIME+1] <= use_age ? age_ns[AGE_W-1:0] : '0;
    for (int s = S_TIME + 2; s < S_MUL; s++) begin
      age_r[s] <= age_r[s-1];
    end
  end

  logic unused_age;
  assign unused_age = ^age_ns[TIME_W-1:AGE_W];

  // COMMAND DECODE
  // The command bus is held from issue to response, so later stages read it
  // directly and only the decode travels with the op.
  ats_cfg_t                   cmd_cfg;
  ats_group_cfg_t             cmd_gcfg;
  logic                       op_desc;
  logic                       op_host;
  logic                       op_sweep;
  logic                       op_scrub;
  logic                       frame_in;
  logic                       cmd_on_cfg;
  logic                       cmd_on_st;
  logic                       cmd_on_gcfg;
  logic                       cmd_on_gst;
  logic                       host_mine;
  logic                       cmd_read;
  logic                       cmd_write;
  logic                       cmd_reset;
  logic                       cfg_in_range;
  cmd_err_e                   cmd_err;
  logic                       host_ok;
  ats_kind_e                  kind_in;
  logic           [ROW_W-1:0] row_in;

  assign cmd_cfg = ats_cfg_t'(i_cmd.wdata[CFG_W-1:0]);
  assign cmd_gcfg = ats_group_cfg_t'(i_cmd.wdata[GCFG_W-1:0]);
  assign op_desc = i_op_flt.valid && (i_op_flt.kind == OP_DESC);
  assign op_host = i_op_flt.valid && (i_op_flt.kind == OP_HOST);
  assign op_sweep = i_op_flt.valid && (i_op_flt.kind == OP_SWEEP);
  assign op_scrub = i_op_flt.valid && (i_op_flt.kind == OP_SCRUB);
  assign frame_in = op_desc && i_flt.ats_valid && (32'(i_flt.ats_id) < SCHEDS);
  assign cmd_on_cfg = (i_cmd.tbl == TBL_ATS_CFG);
  assign cmd_on_st = (i_cmd.tbl == TBL_ATS_ST);
  assign cmd_on_gcfg = (i_cmd.tbl == TBL_ATS_GRP_CFG);
  assign cmd_on_gst = (i_cmd.tbl == TBL_ATS_GRP_ST);
  assign host_mine = op_host && (cmd_on_cfg || cmd_on_st || cmd_on_gcfg || cmd_on_gst);
  assign cmd_read = (i_cmd.op == CMD_READ);
  assign cmd_write = (i_cmd.op == CMD_WRITE);
  assign cmd_reset = (i_cmd.op == CMD_RESET);

  assign cfg_in_range = (32'(cmd_cfg.group_id) < GROUPS) && (!cmd_cfg.enable
      || ((cmd_cfg.byte_time >= ATS_BYTE_TIME_MIN) && (cmd_cfg.byte_time <= ATS_BYTE_TIME_MAX)
      && (cmd_cfg.cbs <= BURST_MAX)));

  // The host interface checks these too; a refused command changes nothing
  always_comb begin
    cmd_err = CERR_NONE;
    if (cmd_on_cfg || cmd_on_gcfg) begin
      if (!cmd_read && !cmd_write) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= (cmd_on_cfg ? SCHEDS : GROUPS)) begin
        cmd_err = CERR_INDEX;
      end else if (cmd_on_cfg && cmd_write && !cfg_in_range) begin
        cmd_err = CERR_RANGE;
      end
    end else if (cmd_on_st || cmd_on_gst) begin
      if (!cmd_read && !cmd_reset) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= (cmd_on_st ? SCHEDS : GROUPS)) begin
        cmd_err = CERR_INDEX;
      end
    end
  end

  assign host_ok = host_mine && (cmd_err == CERR_NONE);

  always_comb begin
    kind_in = ATS_KIND_NONE;
    if (frame_in) begin
      kind_in = ATS_KIND_FRAME;
    end else if (op_sweep && (32'(i_op_flt.index) < ROWS)) begin
      kind_in = ATS_KIND_VISIT;
    end else if (op_scrub && (32'(i_op_flt.index) < ROWS)) begin
      kind_in = ATS_KIND_SCRUB;
    end else if (host_ok) begin
      if (cmd_on_cfg) begin
        kind_in = cmd_write ? ATS_KIND_CFG_WRITE : ATS_KIND_CFG_READ;
      end else if (cmd_on_gcfg) begin
        kind_in = cmd_write ? ATS_KIND_GCFG_WRITE : ATS_KIND_GCFG_READ;
      end else if (cmd_on_st) begin
        kind_in = cmd_reset ? ATS_KIND_ST_RESET : ATS_KIND_ST_READ;
      end else begin
        kind_in = cmd_reset ? ATS_KIND_GST_RESET : ATS_KIND_GST_READ;
      end
    end
  end

  always_comb begin
    if (frame_in) begin
      row_in = ROW_W'(i_flt.ats_id);
    end else if (op_host) begin
      row_in = ROW_W'(i_cmd.index);
    end else begin
      row_in = ROW_W'(i_op_flt.index);
    end
  end

  // OP PIPELINE
  ats_kind_e             kind_r     [   S_CFG+1:S_STEP];
  logic      [ROW_W-1:0] row_r      [   S_CFG+1:S_STEP];
  logic                  host_r     [   S_CFG+1:S_STEP];
  logic      [LEN_W-1:0] len_r      [S_CFG+1:S_CFG_OUT];
  cmd_err_e              host_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_CFG + 1; s <= S_STEP; s++) begin
        kind_r[s] <= ATS_KIND_NONE;
        host_r[s] <= 1'b0;
      end
    end else begin
      kind_r[S_CFG+1] <= kind_in;
      host_r[S_CFG+1] <= host_mine;
      for (int s = S_CFG + 2; s <= S_STEP; s++) begin
        kind_r[s] <= kind_r[s-1];
        host_r[s] <= host_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row_r[S_CFG+1] <= row_in;
    len_r[S_CFG+1] <= i_op_flt.length;
    for (int s = S_CFG + 2; s <= S_STEP; s++) begin
      row_r[s] <= row_r[s-1];
    end
    for (int s = S_CFG + 2; s <= S_CFG_OUT; s++) begin
      len_r[s] <= len_r[s-1];
    end
  end

  // One command runs at a time, so its error waits here for the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_err_r <= CERR_NONE;
    end else if (host_mine) begin
      host_err_r <= cmd_err;
    end
  end

  // SCHEDULER CONFIGURATION
  logic     [CFG_W-1:0] cfg_data;
  ats_cfg_t             cfg_row;
  logic                 cfg_corr;
  logic                 cfg_uncorr;

  hm_ats_cfg #(
      .DEPTH(SCHEDS),
      .WIDTH(CFG_W)
  ) u_cfg (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx(i_init_idx),
      .i_read     ((kind_in == ATS_KIND_FRAME) || (kind_in == ATS_KIND_CFG_READ)
          || ((kind_in == ATS_KIND_SCRUB) && (32'(row_in) < SCHEDS))),
      .i_write(kind_in == ATS_KIND_CFG_WRITE),
      .i_addr(SCHED_AW'(row_in)),
      .i_wdata(CFG_W'(cmd_cfg)),
      .i_inject(i_cmd.inject),
      .i_out_scrub(kind_r[S_CFG_OUT] == ATS_KIND_SCRUB),
      .o_data(cfg_data),
      .o_corr(cfg_corr),
      .o_uncorr(cfg_uncorr)
  );

  assign cfg_row = ats_cfg_t'(cfg_data);

  // ROWS OF THE OP
  // Once the scheduler row is known, every op names the state and group
  // rows it uses.
  ats_kind_e                out_kind;
  logic      [   ROW_W-1:0] out_row;
  logic                     out_enabled;
  logic      [GROUP_AW-1:0] group_in;
  logic                     rd_s_in;
  logic                     rd_g_in;

  assign out_kind = kind_r[S_CFG_OUT];
  assign out_row = row_r[S_CFG_OUT];
  assign out_enabled = !cfg_uncorr && cfg_row.enable && (32'(cfg_row.group_id) < GROUPS);

  always_comb begin
    group_in = GROUP_AW'(out_row);
    rd_s_in  = 1'b0;
    rd_g_in  = 1'b0;
    case (out_kind)
      ATS_KIND_FRAME: begin
        group_in = GROUP_AW'(cfg_row.group_id);
        rd_s_in  = out_enabled;
        rd_g_in  = out_enabled;
      end
      ATS_KIND_VISIT, ATS_KIND_SCRUB: begin
        rd_s_in = (32'(out_row) < SCHEDS);
        rd_g_in = (32'(out_row) < GROUPS);
      end
      ATS_KIND_ST_READ, ATS_KIND_ST_RESET: rd_s_in = 1'b1;
      ATS_KIND_GST_READ, ATS_KIND_GST_RESET: rd_g_in = 1'b1;
      default: ;
    endcase
  end

  logic [GROUP_AW-1:0] group_r     [S_CFG_OUT+1:S_STEP];
  logic                rd_s_r      [S_CFG_OUT+1:S_STEP];
  logic                rd_g_r      [S_CFG_OUT+1:S_STEP];
  logic                enabled_r   [S_CFG_OUT+1:S_STEP];
  logic                cfg_corr_r  [S_CFG_OUT+1:S_STEP];
  logic                cfg_uncorr_r[S_CFG_OUT+1:S_STEP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_CFG_OUT + 1; s <= S_STEP; s++) begin
        rd_s_r[s] <= 1'b0;
        rd_g_r[s] <= 1'b0;
        enabled_r[s] <= 1'b0;
        cfg_corr_r[s] <= 1'b0;
        cfg_uncorr_r[s] <= 1'b0;
      end
    end else begin
      rd_s_r[S_CFG_OUT+1] <= rd_s_in;
      rd_g_r[S_CFG_OUT+1] <= rd_g_in;
      enabled_r[S_CFG_OUT+1] <= out_enabled;
      cfg_corr_r[S_CFG_OUT+1] <= cfg_corr;
      cfg_uncorr_r[S_CFG_OUT+1] <= cfg_uncorr;
      for (int s = S_CFG_OUT + 2; s <= S_STEP; s++) begin
        rd_s_r[s] <= rd_s_r[s-1];
        rd_g_r[s] <= rd_g_r[s-1];
        enabled_r[s] <= enabled_r[s-1];
        cfg_corr_r[s] <= cfg_corr_r[s-1];
        cfg_uncorr_r[s] <= cfg_uncorr_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    group_r[S_CFG_OUT+1] <= group_in;
    for (int s = S_CFG_OUT + 2; s <= S_STEP; s++) begin
      group_r[s] <= group_r[s-1];
    end
  end

  // GROUP CONFIGURATION
  ats_kind_e                      gkind;
  logic           [   GCFG_W-1:0] gcfg_data;
  ats_group_cfg_t                 gcfg_row;
  logic                           gcfg_corr;
  logic                           gcfg_uncorr;
  logic           [   GCFG_W-1:0] gcfg_keep_r [S_GCFG_OUT+1:S_STEP];
  logic                           gcfg_err_r  [S_GCFG_OUT+1:S_STEP] [2];
  logic           [ATS_RES_W-1:0] residence_r [ S_GCFG_OUT+1:S_DEC];

  assign gkind = kind_r[S_GCFG];

  hm_ats_cfg #(
      .DEPTH   (GROUPS),
      .WIDTH   (GCFG_W),
      .RAM_W   (GCFG_RAM_W),
      .TWO_PORT(1'b1)
  ) u_gcfg (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx(i_init_idx),
      .i_read     (((gkind == ATS_KIND_FRAME) && rd_g_r[S_GCFG]) || (gkind == ATS_KIND_GCFG_READ)
          || ((gkind == ATS_KIND_SCRUB) && rd_g_r[S_GCFG])),
      .i_write(gkind == ATS_KIND_GCFG_WRITE),
      .i_addr(group_r[S_GCFG]),
      .i_wdata(GCFG_W'(cmd_gcfg)),
      .i_inject(i_cmd.inject),
      .i_out_scrub(kind_r[S_GCFG_OUT] == ATS_KIND_SCRUB),
      .o_data(gcfg_data),
      .o_corr(gcfg_corr),
      .o_uncorr(gcfg_uncorr)
  );

  assign gcfg_row = ats_group_cfg_t'(gcfg_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_GCFG_OUT + 1; s <= S_STEP; s++) begin
        gcfg_err_r[s][0] <= 1'b0;
        gcfg_err_r[s][1] <= 1'b0;
      end
    end else begin
      gcfg_err_r[S_GCFG_OUT+1][0] <= gcfg_corr;
      gcfg_err_r[S_GCFG_OUT+1][1] <= gcfg_uncorr;
      for (int s = S_GCFG_OUT + 2; s <= S_STEP; s++) begin
        gcfg_err_r[s] <= gcfg_err_r[s-1];
      end
    end
  end

  // The row of a read waits here for its response
  always_ff @(posedge i_clk) begin
    residence_r[S_GCFG_OUT+1] <= gcfg_row.max_residence;
    for (int s = S_GCFG_OUT + 2; s <= S_DEC; s++) begin
      residence_r[s] <= residence_r[s-1];
    end
    gcfg_keep_r[S_GCFG_OUT+1] <= gcfg_data;
    for (int s = S_GCFG_OUT + 2; s <= S_STEP; s++) begin
      gcfg_keep_r[s] <= gcfg_keep_r[s-1];
    end
  end

  // DECODE STAGE
  ats_kind_e         dec_kind;
  logic              dec_reach;
  logic      [W-1:0] dec_res;
  logic              step_reach_r;

  assign dec_kind  = kind_r[S_DEC];
  assign dec_reach = (dec_kind != ATS_KIND_FRAME) || i_act_pass;
  assign dec_res   = W'(residence_r[S_DEC]) << ATS_FRAC;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_reach_r <= 1'b0;
    end else begin
      step_reach_r <= dec_reach;
    end
  end

  // TERMS OF THE STEP
  logic [W-1:0] step_d;
  logic [W-1:0] step_d_neg;
  logic [W-1:0] step_f;
  logic [W-1:0] step_d_ceil;
  logic [W-1:0] step_a;
  logic [W-1:0] step_a_ceil;
  logic [W-1:0] step_a_d;
  logic [W-1:0] step_a_f;
  logic [W-1:0] step_a_fd;
  logic [W-1:0] step_fd;
  logic [W-1:0] step_f2d;
  logic         step_f_ge_d;
  logic [W-1:0] step_ar;
  logic [W-1:0] step_ar_d;
  logic [W-1:0] step_floor_s;
  logic [W-1:0] step_floor_g;

  hm_ats_terms u_terms (
      .i_clk    (i_clk),
      .i_p      (cfg_row.byte_time),
      .i_cbs    (cfg_row.cbs),
      .i_n      (len_r[S_CFG_OUT]),
      .i_tau    (mul_tau),
      .i_age    (age_r[S_MUL-1]),
      .i_dec_tau(dec_tau),
      .i_dec_res(dec_res),
      .o_d      (step_d),
      .o_d_neg  (step_d_neg),
      .o_f      (step_f),
      .o_d_ceil (step_d_ceil),
      .o_a      (step_a),
      .o_a_ceil (step_a_ceil),
      .o_a_d    (step_a_d),
      .o_a_f    (step_a_f),
      .o_a_fd   (step_a_fd),
      .o_fd     (step_fd),
      .o_f2d    (step_f2d),
      .o_f_ge_d (step_f_ge_d),
      .o_ar     (step_ar),
      .o_ar_d   (step_ar_d),
      .o_floor_s(step_floor_s),
      .o_floor_g(step_floor_g)
  );

  // STATE TABLES
  logic                     step_frame;
  logic                     step_uses_s;
  logic                     step_uses_g;
  logic      [         1:0] step_inject_s;
  logic      [         1:0] step_inject_g;
  logic      [       W-1:0] step_bet;
  logic      [       W-1:0] step_get;
  logic                     st_s_corr;
  logic                     st_s_uncorr;
  logic                     st_g_corr;
  logic                     st_g_uncorr;
  logic      [       W-1:0] next_bet;
  logic      [       W-1:0] next_get;
  logic      [SCHED_AW-1:0] step_sched;
  logic      [GROUP_AW-1:0] step_group;

  ats_kind_e                step_kind;

  assign step_kind = kind_r[S_STEP];
  assign step_uses_s = rd_s_r[S_STEP] && step_reach_r;
  assign step_uses_g = rd_g_r[S_STEP] && step_reach_r;
  assign step_inject_s = (step_kind == ATS_KIND_ST_RESET) ? i_cmd.inject : '0;
  assign step_inject_g = (step_kind == ATS_KIND_GST_RESET) ? i_cmd.inject : '0;

  hm_ats_state #(
      .DEPTH(SCHEDS),
      .INIT (BET_FLOOR_OFS)
  ) u_st_s (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_busy  (i_init_busy),
      .i_init_idx   (i_init_idx),
      .i_read       (rd_s_r[S_RD]),
      .i_addr       (SCHED_AW'(row_r[S_RD])),
      .i_lost       (dec_tau + BET_LOST_OFS),
      .i_step_write (step_uses_s),
      .i_step_inject(step_inject_s),
      .i_next       (next_bet),
      .o_time       (step_bet),
      .o_corr       (st_s_corr),
      .o_uncorr     (st_s_uncorr),
      .o_step_addr  (step_sched)
  );

  hm_ats_state #(
      .DEPTH(GROUPS),
      .INIT (GET_FLOOR_OFS)
  ) u_st_g (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_busy  (i_init_busy),
      .i_init_idx   (i_init_idx),
      .i_read       (rd_g_r[S_RD]),
      .i_addr       (group_r[S_RD]),
      .i_lost       (dec_tau + GET_LOST_OFS),
      .i_step_write (step_uses_g),
      .i_step_inject(step_inject_g),
      .i_next       (next_get),
      .o_time       (step_get),
      .o_corr       (st_g_corr),
      .o_uncorr     (st_g_uncorr),
      .o_step_addr  (step_group)
  );

  // STEP
  logic                step_gcfg_bad;
  logic                residence;
  logic [ATS_NS_W-1:0] elig;

  assign step_gcfg_bad = gcfg_err_r[S_STEP][1];
  assign step_frame = (step_kind == ATS_KIND_FRAME) && step_reach_r && enabled_r[S_STEP]
      && !step_gcfg_bad && !st_s_uncorr && !st_g_uncorr;

  hm_ats_step u_step (
      .i_bet(step_bet),
      .i_get(step_get),
      .i_frame(step_frame),
      .i_raise_s  (((step_kind == ATS_KIND_VISIT) && rd_s_r[S_STEP])
          || (step_kind == ATS_KIND_ST_READ)),
      .i_raise_g  (((step_kind == ATS_KIND_VISIT) && rd_g_r[S_STEP])
          || (step_kind == ATS_KIND_GST_READ)),
      .i_reset_s(step_kind == ATS_KIND_ST_RESET),
      .i_reset_g(step_kind == ATS_KIND_GST_RESET),
      .i_d(step_d),
      .i_d_neg(step_d_neg),
      .i_f(step_f),
      .i_d_ceil(step_d_ceil),
      .i_a(step_a),
      .i_a_ceil(step_a_ceil),
      .i_a_d(step_a_d),
      .i_a_f(step_a_f),
      .i_a_fd(step_a_fd),
      .i_fd(step_fd),
      .i_f2d(step_f2d),
      .i_f_ge_d(step_f_ge_d),
      .i_ar(step_ar),
      .i_ar_d(step_ar_d),
      .i_floor_s(step_floor_s),
      .i_floor_g(step_floor_g),
      .o_bet(next_bet),
      .o_get(next_get),
      .o_residence(residence),
      .o_elig(elig)
  );

  // OUTCOME
  ats_res_t ats_nxt;
  ats_res_t ats_r;
  logic     discard_r;

  always_comb begin
    ats_nxt = '0;
    if ((step_kind == ATS_KIND_FRAME) && step_reach_r) begin
      if (cfg_uncorr_r[S_STEP]) begin
        ats_nxt.drop   = 1'b1;
        ats_nxt.reason = REASON_ECC;
      end else if (enabled_r[S_STEP] && !step_frame) begin
        ats_nxt.drop   = 1'b1;
        ats_nxt.reason = REASON_ECC;
      end else if (step_frame) begin
        ats_nxt.upd.valid = 1'b1;
        ats_nxt.upd.sched = ATS_W'(row_r[S_STEP]);
        if (residence) begin
          ats_nxt.drop = 1'b1;
          ats_nxt.reason = REASON_RESIDENCE;
          ats_nxt.upd.inc[ACNT_RESIDENCE] = 1'b1;
        end else begin
          ats_nxt.elig_valid = 1'b1;
          ats_nxt.elig_time = elig;
          ats_nxt.upd.inc[ACNT_PASSED] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ats_r <= '0;
      discard_r <= 1'b0;
    end else begin
      ats_r <= ats_nxt;
      discard_r <= residence;
    end
  end

  assign o_ats = ats_r;
  assign o_evt_discard = discard_r;

  // ECC EVENTS AND RESPONSE
  hm_ats_report u_report (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reach      (step_reach_r),
      .i_uses_s     (step_uses_s),
      .i_uses_g     (step_uses_g),
      .i_cfg_corr   (cfg_corr_r[S_STEP]),
      .i_cfg_uncorr (cfg_uncorr_r[S_STEP]),
      .i_cfg_index  (INDEX_W'(row_r[S_STEP])),
      .i_gcfg_corr  (gcfg_err_r[S_STEP][0]),
      .i_gcfg_uncorr(gcfg_err_r[S_STEP][1]),
      .i_gcfg_index (INDEX_W'(group_r[S_STEP])),
      .i_st_s_corr  (st_s_corr),
      .i_st_s_uncorr(st_s_uncorr),
      .i_st_s_index (INDEX_W'(step_sched)),
      .i_st_g_corr  (st_g_corr),
      .i_st_g_uncorr(st_g_uncorr),
      .i_st_g_index (INDEX_W'(step_group)),
      .i_cfg_host   (host_r[S_CFG_OUT]),
      .i_cfg_row    (cfg_row),
      .i_host       (host_r[S_STEP]),
      .i_err        (host_err_r),
      .i_kind       (step_kind),
      .i_gcfg_row   (gcfg_keep_r[S_STEP]),
      .i_next_bet   (next_bet),
      .i_next_get   (next_get),
      .o_ecc        (o_ecc),
      .o_rsp        (o_rsp)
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

  // Host command in flight
  logic host_in_flight;
  logic rsp_due;

  hm_assert_track #(
      .DEPTH(S_WB - S_CFG)
  ) u_assert_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (host_mine),
      .o_delayed(rsp_due)
  );

  always_comb begin
    host_in_flight = 1'b0;
    for (int s = S_CFG + 1; s <= S_STEP; s++) begin
      host_in_flight |= host_r[s];
    end
    host_in_flight |= o_rsp.valid;
  end

  a_no_op_in_init :
  assert property (@(posedge i_clk)
    i_init_busy |-> !(i_op_lin.valid || i_op_flt.valid || i_op_act.valid));
  a_one_command :
  assert property (@(posedge i_clk) host_mine |-> !host_in_flight);
  a_rsp_per_command :
  assert property (@(posedge i_clk) o_rsp.valid == rsp_due);
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
  a_ats_idle_zero :
  assert property (@(posedge i_clk)
    !(o_ats.drop || o_ats.elig_valid || o_ats.upd.valid) |-> (o_ats == '0));
  a_ats_drop_reason :
  assert property (@(posedge i_clk)
    o_ats.drop == (o_ats.reason != REASON_NONE));
  a_ats_pass_or_drop :
  assert property (@(posedge i_clk) !(o_ats.drop && o_ats.elig_valid));
  a_ats_update_counts :
  assert property (@(posedge i_clk) o_ats.upd.valid == $onehot(
      o_ats.upd.inc
  ));
  a_discard_is_residence :
  assert property (@(posedge i_clk)
    o_evt_discard == (o_ats.reason == REASON_RESIDENCE));

  // The late op is the same op, and a frame reaches ATS only with a pass
  a_late_op_matches :
  assert property (@(posedge i_clk)
    (dec_kind != ATS_KIND_NONE) |-> (i_op_act.valid && (i_op_act.kind == (
        ((dec_kind == ATS_KIND_FRAME) ? OP_DESC
        : (dec_kind == ATS_KIND_VISIT) ? OP_SWEEP
        : (dec_kind == ATS_KIND_SCRUB) ? OP_SCRUB : OP_HOST)))));
  a_pass_is_descriptor :
  assert property (@(posedge i_clk)
    i_act_pass |-> (i_op_act.valid && (i_op_act.kind == OP_DESC)));
  a_late_index :
  assert property (@(posedge i_clk)
    ((dec_kind == ATS_KIND_VISIT) || (dec_kind == ATS_KIND_SCRUB))
        |-> (ROW_W'(i_op_act.index) == row_r[S_DEC]));
  // Reference line of the ATS time of every op, beside the late copy. Both
  // hold the ATS time of every cycle since the reset, so they are compared
  // in every cycle once the line is full.
  logic        [W-1:0] tau_r       [S_TIME+1:S_DEC];
  int unsigned         tau_since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tau_since_r <= 0;
    end else if (tau_since_r < S_DEC) begin
      tau_since_r <= tau_since_r + 1;
    end
    tau_r[S_TIME+1] <= disp_time;
    for (int s = S_TIME + 2; s <= S_DEC; s++) begin
      tau_r[s] <= tau_r[s-1];
    end
  end

  a_mul_time :
  assert property (@(posedge i_clk) (tau_since_r >= S_MUL - 1) |-> (mul_tau == tau_r[S_MUL-1]));
  a_dec_time :
  assert property (@(posedge i_clk) (tau_since_r >= S_DEC) |-> (dec_tau == tau_r[S_DEC]));
  a_state_rows_match :
  assert property (@(posedge i_clk)
    (rd_s_r[S_STEP] |-> (32'(step_sched) == 32'(row_r[S_STEP])))
    and (rd_g_r[S_STEP] |-> (step_group == group_r[S_STEP])));

  c_frame_on_frame :
  cover property (@(posedge i_clk) step_frame && $past(
      step_frame
  ) && ($past(
      step_sched
  ) == step_sched));
  c_group_on_group :
  cover property (@(posedge i_clk) step_frame && $past(
      step_frame
  ) && ($past(
      step_group
  ) == step_group) && ($past(
      step_sched
  ) != step_sched));
  c_residence :
  cover property (@(posedge i_clk) step_frame && residence);

  // Step outcomes
  logic step_on_frame;
  logic step_passes;

  assign step_on_frame = (step_kind == ATS_KIND_FRAME) && step_reach_r;
  assign step_passes   = step_frame && !residence;

  c_pass_at_arrival :
  cover property (@(posedge i_clk) step_passes && u_step.sel_a);
  c_pass_at_group :
  cover property (@(posedge i_clk) step_passes && u_step.sel_g);
  c_pass_at_bucket :
  cover property (@(posedge i_clk) step_passes && u_step.sel_t);
  c_pass_disabled :
  cover property (@(posedge i_clk)
    step_on_frame && !cfg_uncorr_r[S_STEP] && !enabled_r[S_STEP]);
  c_drop_lost_cfg :
  cover property (@(posedge i_clk) step_on_frame && cfg_uncorr_r[S_STEP]);
  c_drop_lost_group_cfg :
  cover property (@(posedge i_clk)
    step_on_frame && enabled_r[S_STEP] && step_gcfg_bad);
  c_drop_lost_state :
  cover property (@(posedge i_clk)
    step_on_frame && enabled_r[S_STEP] && st_s_uncorr);
  c_drop_lost_group_state :
  cover property (@(posedge i_clk)
    step_on_frame && enabled_r[S_STEP] && st_g_uncorr);

  // Counters
  c_count_passed :
  cover property (@(posedge i_clk) ats_nxt.upd.inc[ACNT_PASSED]);
  c_count_residence :
  cover property (@(posedge i_clk) ats_nxt.upd.inc[ACNT_RESIDENCE]);

  // Lost state rows rewritten by each kind of op
  logic step_lost;

  assign step_lost = (rd_s_r[S_STEP] && st_s_uncorr) || (rd_g_r[S_STEP] && st_g_uncorr);

  c_lost_by_visit :
  cover property (@(posedge i_clk)
    step_lost && (step_kind == ATS_KIND_VISIT));
  c_lost_by_scrub :
  cover property (@(posedge i_clk)
    step_lost && (step_kind == ATS_KIND_SCRUB));
  c_lost_by_read :
  cover property (@(posedge i_clk)
    step_lost && (step_kind inside {ATS_KIND_ST_READ, ATS_KIND_GST_READ}));
  c_lost_by_reset :
  cover property (@(posedge i_clk)
    step_lost && (step_kind inside {ATS_KIND_ST_RESET, ATS_KIND_GST_RESET}));
`endif

endmodule
