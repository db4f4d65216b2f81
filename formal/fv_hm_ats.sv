// Formal wrapper of the ATS unit's forwarding against a one-op-at-a-time copy of its state rows.
`include "fv_common.svh"

module fv_hm_ats
  import hm_pkg::*;
  import hm_ats_pkg::*;
#(
    parameter int unsigned SCHEDS       = 4,
    parameter int unsigned GROUPS       = 2,
    parameter int unsigned ISSUE_CYCLES = 0   // ops enter only this many cycles after reset, if set
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_valid,
    input op_kind_e                  i_kind,
    input logic     [   INDEX_W-1:0] i_index,
    input logic     [     LEN_W-1:0] i_length,
    input logic                      i_ats_valid,
    input logic     [     ATS_W-1:0] i_ats_id,
    input logic                      i_act_pass,
    input logic                      i_cmd_load,
    input cmd_t                      i_cmd,
    input logic                      i_ptp_step,
    input logic     [ ATS_INC_W-1:0] i_ats_inc,
    input logic                      i_ats_load,
    input logic     [ATS_TIME_W-1:0] i_ats_load_value
);

  localparam int unsigned ROWS = (SCHEDS > GROUPS) ? SCHEDS : GROUPS;
  localparam int unsigned S_IDX_W = (SCHEDS > 1) ? $clog2(SCHEDS) : 1;
  localparam int unsigned G_IDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned AT_GCFG = S_GCFG - S_CFG;  // age of an op at the group configuration
  localparam int unsigned AT_ACT = S_DEC - S_CFG;  // age of an op at the pass merge
  localparam int unsigned AT_STEP = S_STEP - S_CFG;
  localparam int unsigned AT_WB = S_WB - S_CFG;
  localparam int unsigned NO_RSP_WAIT = AT_WB + 4;
  localparam int unsigned W = ATS_TIME_W;
  localparam int unsigned NARROW_W = 8;
  localparam int unsigned CFG_ROW_W = CFG_W + ecc_code_w(CFG_W);

  // What an op does at the state rows, as the specification gives it
  typedef struct packed {
    logic               frame;       // reaches ATS on an enabled scheduler
    logic               uses_s;      // rewrites its scheduler row
    logic               uses_g;      // rewrites its group row
    logic               raise_s;
    logic               raise_g;
    logic               reset_s;
    logic               reset_g;
    logic               read_s;      // host read of the row
    logic               read_g;
    logic               gcfg_write;
    logic [1:0]         inject;      // code bits that a reset flips
    logic [S_IDX_W-1:0] sched;
    logic [G_IDX_W-1:0] group;
    logic [LEN_W-1:0]   length;
    ats_cfg_t           cfg;
  } step_op_t;

  // RESET
  // In the proofs the first cycle is the only reset, and the rows start
  // from any values, which the reference copies. In simulation the reset is
  // free and initialization follows it.
  logic rst_n;

  `FV_RESET_FIRST(rst_n, 1'b1)
  `FV_SINCE_RESET

  // INIT AND ISSUE
  logic               init_busy;
  logic [INDEX_W-1:0] init_idx;
  logic               init_done;

`ifdef FORMAL
  assign init_busy = 1'b0;
  assign init_idx  = '0;
  assign init_done = 1'b1;
`else
  hm_init #(
      .ROWS(ROWS)
  ) u_init (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .o_busy (init_busy),
      .o_idx  (init_idx),
      .o_done (init_done)
  );
`endif

  op_t                       op_act;
  logic                      act_pass;
  logic     [ATS_TIME_W-1:0] ats_time;
  logic                      ats_busy;
  logic     [  ATS_NS_W-1:0] ats_ns;
  ats_res_t                  ats;
  cmd_rsp_t                  rsp;
  ecc_rep_t                  ecc;
  logic                      discard;

  // A host command is shown at the configuration stage at least one cycle
  // after its load
  `FV_HOST_CMD_STATE

  logic issue;
  logic host_issue;

  assign issue = i_valid && rst_n && init_done && !init_busy &&
      ((i_kind != OP_HOST) || (cmd_loaded_r && !cmd_busy_r));
  assign host_issue = issue && (i_kind == OP_HOST);

  op_t      op_flt;
  flt_res_t flt_in;

  always_comb begin
    op_flt = '0;
    flt_in = '0;
    if (issue) begin
      op_flt.valid  = 1'b1;
      op_flt.kind   = i_kind;
      op_flt.length = i_length;
      op_flt.index  = (i_kind == OP_HOST) ? cmd_r.index : i_index;
      if (i_kind == OP_DESC) begin
        flt_in.ats_valid = i_ats_valid;
        flt_in.ats_id = i_ats_id;
      end
    end
  end

  // REFERENCE
  // Configuration rows as the writes before each op left them, and what the
  // op at age 0 does to the state rows. The group rows are written and read
  // at the age of the unit's group stage, which every op passes in order.
  ats_cfg_t       cfg_ref  [SCHEDS];
  ats_group_cfg_t gcfg_ref [GROUPS];

  step_op_t       exp_step;
  logic           exp_rsp;
  cmd_err_e       exp_err;
  logic           cfg_we;
  ats_cfg_t       cmd_cfg;

  assign cmd_cfg = ats_cfg_t'(cmd_r.wdata[CFG_W-1:0]);

  always_comb begin
    logic on_cfg;
    logic on_gcfg;
    logic on_st;
    logic on_gst;
    int unsigned size;

    exp_step = '0;
    exp_rsp = 1'b0;
    exp_err = CERR_NONE;
    cfg_we = 1'b0;
    on_cfg = cmd_r.tbl == TBL_ATS_CFG;
    on_gcfg = cmd_r.tbl == TBL_ATS_GRP_CFG;
    on_st = cmd_r.tbl == TBL_ATS_ST;
    on_gst = cmd_r.tbl == TBL_ATS_GRP_ST;
    size = (on_cfg || on_st) ? SCHEDS : GROUPS;

    // frames on an enabled scheduler, which the group of its row serves
    if (issue && i_kind == OP_DESC && i_ats_valid && 32'(i_ats_id) < SCHEDS) begin
      exp_step.sched = S_IDX_W'(i_ats_id);
      exp_step.cfg = cfg_ref[exp_step.sched];
      exp_step.group = G_IDX_W'(exp_step.cfg.group_id);
      exp_step.length = i_length;
      if (exp_step.cfg.enable && i_act_pass) begin
        exp_step.frame  = 1'b1;
        exp_step.uses_s = 1'b1;
        exp_step.uses_g = 1'b1;
      end
    end

    // sweep visits and scrubs on the scheduler and group of their row
    if (issue && (i_kind == OP_SWEEP || i_kind == OP_SCRUB) && 32'(i_index) < ROWS) begin
      exp_step.sched   = S_IDX_W'(i_index);
      exp_step.group   = G_IDX_W'(i_index);
      exp_step.uses_s  = 32'(i_index) < SCHEDS;
      exp_step.uses_g  = 32'(i_index) < GROUPS;
      exp_step.raise_s = exp_step.uses_s && i_kind == OP_SWEEP;
      exp_step.raise_g = exp_step.uses_g && i_kind == OP_SWEEP;
    end

    // host commands on the four ATS tables
    if (host_issue && (on_cfg || on_gcfg || on_st || on_gst)) begin
      exp_rsp = 1'b1;
      if ((on_cfg || on_gcfg) && !(cmd_r.op inside {CMD_READ, CMD_WRITE})) begin
        exp_err = CERR_OP;
      end else if ((on_st || on_gst) && !(cmd_r.op inside {CMD_READ, CMD_RESET})) begin
        exp_err = CERR_OP;
      end else if (32'(cmd_r.index) >= size) begin
        exp_err = CERR_INDEX;
      end else if (on_cfg && cmd_r.op == CMD_WRITE && (32'(cmd_cfg.group_id) >= GROUPS ||
                   (cmd_cfg.enable && (cmd_cfg.byte_time < ATS_BYTE_TIME_MIN ||
                    cmd_cfg.byte_time > ATS_BYTE_TIME_MAX || cmd_cfg.cbs > BURST_MAX)))) begin
        exp_err = CERR_RANGE;
      end else begin
        exp_step.sched = S_IDX_W'(cmd_r.index);
        exp_step.group = G_IDX_W'(cmd_r.index);
        cfg_we = on_cfg && cmd_r.op == CMD_WRITE;
        exp_step.gcfg_write = on_gcfg && cmd_r.op == CMD_WRITE;
        if (on_st) begin
          exp_step.uses_s  = 1'b1;
          exp_step.read_s  = cmd_r.op == CMD_READ;
          exp_step.raise_s = cmd_r.op == CMD_READ;
          exp_step.reset_s = cmd_r.op == CMD_RESET;
          exp_step.inject  = (cmd_r.op == CMD_RESET) ? cmd_r.inject : 2'b00;
        end
        if (on_gst) begin
          exp_step.uses_g  = 1'b1;
          exp_step.read_g  = cmd_r.op == CMD_READ;
          exp_step.raise_g = cmd_r.op == CMD_READ;
          exp_step.reset_g = cmd_r.op == CMD_RESET;
          exp_step.inject  = (cmd_r.op == CMD_RESET) ? cmd_r.inject : 2'b00;
        end
      end
    end
  end

  // OPS IN FLIGHT
  // Age 0 is the cycle at the configuration stage
  logic           age_valid_r[          1:AT_WB];
  op_t            age_op_r   [          1:AT_WB];
  logic           age_pass_r [          1:AT_WB];
  step_op_t       age_step_r [          1:AT_WB];
  ats_group_cfg_t age_gcfg_r [AT_GCFG+1:AT_STEP];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int a = 1; a <= AT_WB; a++) begin
        age_valid_r[a] <= 1'b0;
        age_op_r[a] <= '0;
        age_pass_r[a] <= 1'b0;
        age_step_r[a] <= '0;
      end
    end else begin
      age_valid_r[1] <= issue;
      age_op_r[1] <= op_flt;
      age_pass_r[1] <= issue && (i_kind == OP_DESC) && i_act_pass;
      age_step_r[1] <= exp_step;
      for (int a = 2; a <= AT_WB; a++) begin
        age_valid_r[a] <= age_valid_r[a-1];
        age_op_r[a] <= age_op_r[a-1];
        age_pass_r[a] <= age_pass_r[a-1];
        age_step_r[a] <= age_step_r[a-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    age_gcfg_r[AT_GCFG+1] <= gcfg_ref[age_step_r[AT_GCFG].group];
    for (int a = AT_GCFG + 2; a <= AT_STEP; a++) age_gcfg_r[a] <= age_gcfg_r[a-1];
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
`ifndef FORMAL
      for (int s = 0; s < SCHEDS; s++) cfg_ref[s] <= '0;
      for (int g = 0; g < GROUPS; g++) gcfg_ref[g] <= '0;
`endif
    end else begin
      if (cfg_we) cfg_ref[S_IDX_W'(cmd_r.index)] <= cmd_cfg;
      if (age_step_r[AT_GCFG].gcfg_write) begin
        gcfg_ref[age_step_r[AT_GCFG].group] <= ats_group_cfg_t'(cmd_r.wdata[GCFG_W-1:0]);
      end
    end
  end

  // Expected response of the command in flight
  `FV_HOST_CMD_TRACK(exp_rsp, exp_err, NO_RSP_WAIT)

  // DUT
  assign op_act   = age_valid_r[AT_ACT] ? age_op_r[AT_ACT] : '0;
  assign act_pass = age_valid_r[AT_ACT] && age_pass_r[AT_ACT];

  hm_ats #(
      .SCHEDS(SCHEDS),
      .GROUPS(GROUPS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_init_busy     (init_busy),
      .i_init_idx      (init_idx),
      .i_op_lin        ('0),
      .i_op_flt        (op_flt),
      .i_flt           (flt_in),
      .i_op_act        (op_act),
      .i_act_pass      (act_pass),
      .i_cmd           (cmd_r),
      .i_ptp_step      (i_ptp_step),
      .i_ats_inc       (i_ats_inc),
      .i_ats_load      (i_ats_load),
      .i_ats_load_value(i_ats_load_value),
      .o_ats_time      (ats_time),
      .o_ats_ns        (ats_ns),
      .o_ats_busy      (ats_busy),
      .o_ats           (ats),
      .o_rsp           (rsp),
      .o_ecc           (ecc),
      .o_evt_discard   (discard)
  );

  // PROBES
  // The step's ports, the rows it names, and the state write-backs
  logic                step_frame;
  logic                step_raise_s;
  logic                step_raise_g;
  logic                step_reset_s;
  logic                step_reset_g;
  logic [       W-1:0] step_bet;
  logic [       W-1:0] step_get;
  logic [       W-1:0] step_next_bet;
  logic [       W-1:0] step_next_get;
  logic                step_residence;
  logic [ATS_NS_W-1:0] step_elig;
  logic [       W-1:0] step_d;
  logic [       W-1:0] step_d_neg;
  logic [       W-1:0] step_f;
  logic [       W-1:0] step_d_ceil;
  logic [       W-1:0] step_a;
  logic [       W-1:0] step_a_ceil;
  logic [       W-1:0] step_a_d;
  logic [       W-1:0] step_a_f;
  logic [       W-1:0] step_a_fd;
  logic [       W-1:0] step_fd;
  logic [       W-1:0] step_f2d;
  logic                step_f_ge_d;
  logic [       W-1:0] step_ar;
  logic [       W-1:0] step_ar_d;
  logic [       W-1:0] step_floor_s;
  logic [       W-1:0] step_floor_g;
  logic [ S_IDX_W-1:0] step_sched;
  logic [ G_IDX_W-1:0] step_group;
  logic                found_corr_s;
  logic                found_uncorr_s;
  logic                found_corr_g;
  logic                found_uncorr_g;
  logic [       W-1:0] dec_tau;
  logic                wb_we_s;
  logic [ S_IDX_W-1:0] wb_addr_s;
  logic [       W-1:0] wb_time_s;
  logic [         1:0] wb_inject_s;
  logic                wb_we_g;
  logic [ G_IDX_W-1:0] wb_addr_g;
  logic [       W-1:0] wb_time_g;
  logic [         1:0] wb_inject_g;

  assign step_frame = u_dut.u_step.i_frame;
  assign step_raise_s = u_dut.u_step.i_raise_s;
  assign step_raise_g = u_dut.u_step.i_raise_g;
  assign step_reset_s = u_dut.u_step.i_reset_s;
  assign step_reset_g = u_dut.u_step.i_reset_g;
  assign step_bet = u_dut.u_step.i_bet;
  assign step_get = u_dut.u_step.i_get;
  assign step_next_bet = u_dut.u_step.o_bet;
  assign step_next_get = u_dut.u_step.o_get;
  assign step_residence = u_dut.u_step.o_residence;
  assign step_elig = u_dut.u_step.o_elig;
  assign step_d = u_dut.u_step.i_d;
  assign step_d_neg = u_dut.u_step.i_d_neg;
  assign step_f = u_dut.u_step.i_f;
  assign step_d_ceil = u_dut.u_step.i_d_ceil;
  assign step_a = u_dut.u_step.i_a;
  assign step_a_ceil = u_dut.u_step.i_a_ceil;
  assign step_a_d = u_dut.u_step.i_a_d;
  assign step_a_f = u_dut.u_step.i_a_f;
  assign step_a_fd = u_dut.u_step.i_a_fd;
  assign step_fd = u_dut.u_step.i_fd;
  assign step_f2d = u_dut.u_step.i_f2d;
  assign step_f_ge_d = u_dut.u_step.i_f_ge_d;
  assign step_ar = u_dut.u_step.i_ar;
  assign step_ar_d = u_dut.u_step.i_ar_d;
  assign step_floor_s = u_dut.u_step.i_floor_s;
  assign step_floor_g = u_dut.u_step.i_floor_g;
  assign step_sched = u_dut.u_st_s.o_step_addr;
  assign step_group = u_dut.u_st_g.o_step_addr;
  assign found_corr_s = u_dut.u_st_s.o_corr;
  assign found_uncorr_s = u_dut.u_st_s.o_uncorr;
  assign found_corr_g = u_dut.u_st_g.o_corr;
  assign found_uncorr_g = u_dut.u_st_g.o_uncorr;
  assign dec_tau = u_dut.dec_tau;
  assign wb_we_s = u_dut.u_st_s.wb_we_r;
  assign wb_addr_s = u_dut.u_st_s.wb_addr_r;
  assign wb_time_s = u_dut.u_st_s.wb_time_r;
  assign wb_inject_s = u_dut.u_st_s.wb_inject_r;
  assign wb_we_g = u_dut.u_st_g.wb_we_r;
  assign wb_addr_g = u_dut.u_st_g.wb_addr_r;
  assign wb_time_g = u_dut.u_st_g.wb_time_r;
  assign wb_inject_g = u_dut.u_st_g.wb_inject_r;

  // SHADOW ROWS
  // Each state row as the last op on it left it, taken from the unit's own
  // step in the order the ops reach it, with the code bits it was written
  // with. An op's ATS time is taken as the unit carries it, and the time
  // task proves that it is the time of the op's dispatch.
  logic     [W-1:0] shadow_s    [SCHEDS];
  logic     [  1:0] shadow_inj_s[SCHEDS];
  logic     [W-1:0] shadow_g    [GROUPS];
  logic     [  1:0] shadow_inj_g[GROUPS];
  logic     [W-1:0] step_tau_r;
  step_op_t         at_step;
  step_op_t         at_wb;
  logic             lost_s;
  logic             lost_g;
  logic             corr_s;
  logic             corr_g;
  logic             exp_frame;

  assign at_step = age_step_r[AT_STEP];
  assign at_wb = age_step_r[AT_WB];
  assign lost_s = &shadow_inj_s[at_step.sched];
  assign lost_g = &shadow_inj_g[at_step.group];
  assign corr_s = ^shadow_inj_s[at_step.sched];
  assign corr_g = ^shadow_inj_g[at_step.group];
  assign exp_frame = at_step.frame && !lost_s && !lost_g;

  always_ff @(posedge i_clk) begin
    step_tau_r <= dec_tau;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
`ifndef FORMAL
      for (int s = 0; s < SCHEDS; s++) begin
        shadow_s[s] <= BET_FLOOR_OFS;
        shadow_inj_s[s] <= 2'b00;
      end
      for (int g = 0; g < GROUPS; g++) begin
        shadow_g[g] <= GET_FLOOR_OFS;
        shadow_inj_g[g] <= 2'b00;
      end
`endif
    end else begin
      if (at_step.uses_s) begin
        shadow_s[at_step.sched] <= step_next_bet;
        shadow_inj_s[at_step.sched] <= at_step.reset_s ? at_step.inject : 2'b00;
      end
      if (at_step.uses_g) begin
        shadow_g[at_step.group] <= step_next_get;
        shadow_inj_g[at_step.group] <= at_step.reset_g ? at_step.inject : 2'b00;
      end
    end
  end

  // Cycles since each row was last stepped, saturating, and the op stepped
  // in the cycle before, for the covers
  logic     [2:0] gap_s       [SCHEDS];
  logic     [2:0] gap_g       [GROUPS];
  step_op_t       prev_step_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SCHEDS; s++) gap_s[s] <= '1;
      for (int g = 0; g < GROUPS; g++) gap_g[g] <= '1;
      prev_step_r <= '0;
    end else begin
      for (int s = 0; s < SCHEDS; s++) begin
        if (at_step.uses_s && at_step.sched == S_IDX_W'(s)) gap_s[s] <= 3'd1;
        else if (gap_s[s] != '1) gap_s[s] <= gap_s[s] + 1'b1;
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (at_step.uses_g && at_step.group == G_IDX_W'(g)) gap_g[g] <= 3'd1;
        else if (gap_g[g] != '1) gap_g[g] <= gap_g[g] + 1'b1;
      end
      prev_step_r <= at_step;
    end
  end

  // Outcome of the step, one cycle on, as the result must carry it
  ats_res_t step_res;
  ats_res_t step_res_r;

  always_comb begin
    step_res = '0;
    if (at_step.frame && (lost_s || lost_g)) begin
      step_res.drop   = 1'b1;
      step_res.reason = REASON_ECC;
    end else if (at_step.frame) begin
      step_res.upd.valid = 1'b1;
      step_res.upd.sched = ATS_W'(at_step.sched);
      if (step_residence) begin
        step_res.drop = 1'b1;
        step_res.reason = REASON_RESIDENCE;
        step_res.upd.inc[ACNT_RESIDENCE] = 1'b1;
      end else begin
        step_res.elig_valid = 1'b1;
        step_res.elig_time = step_elig;
        step_res.upd.inc[ACNT_PASSED] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) step_res_r <= '0;
    else step_res_r <= step_res;
  end

  // ATS TIME OF AN OP
  // time_hist[k] is the ATS time of k + 1 cycles ago, so an op at the decode
  // stage was dispatched at time_hist[S_DEC - 1]. No op carries an age, so
  // every arrival is the dispatch time. The histories are zero up to the
  // reset, as the ATS time is.
  localparam int unsigned LAG = TIME_LAG;
  localparam int unsigned DEC_LAG = S_DEC - LAG;
  localparam int unsigned LOADS = TIME_LOADS;
  localparam int unsigned INCS = TIME_INCS;

  logic [        W-1:0] time_hist   [           S_DEC];
  logic [ATS_INC_W-1:0] inc_hist    [             LAG];
  logic                 load_hist   [             LAG];
  logic [        W-1:0] value_hist  [             LAG];
  logic [        W-1:0] late_dut    [        1:S_TIME];
  logic [    AGE_W-1:0] age_dut     [S_TIME+1:S_MUL-1];
  logic                 tau_ok;
  logic                 tau_line_ok;
  logic                 copy_ok;
  logic                 busy_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r <= 1'b0;
      for (int k = 0; k < S_DEC; k++) time_hist[k] <= '0;
      for (int k = 0; k < LAG; k++) begin
        inc_hist[k] <= '0;
        load_hist[k] <= 1'b0;
        value_hist[k] <= '0;
      end
    end else begin
      busy_r <= ats_busy;
      time_hist[0] <= ats_time;
      for (int k = 1; k < S_DEC; k++) time_hist[k] <= time_hist[k-1];
      inc_hist[0] <= i_ats_inc;
      load_hist[0] <= i_ats_load;
      value_hist[0] <= i_ats_load_value;
      for (int k = 1; k < LAG; k++) begin
        inc_hist[k] <= inc_hist[k-1];
        load_hist[k] <= load_hist[k-1];
        value_hist[k] <= value_hist[k-1];
      end
    end
  end

  assign late_dut = u_dut.u_time.late_r;
  assign age_dut  = u_dut.age_r;

  always_comb begin
    tau_ok = (32'(since_r) < S_DEC) || ((dec_tau == time_hist[S_DEC-1]) && (u_dut.u_terms.pre_a_r == dec_tau));
    tau_line_ok = 1'b1;
    for (int j = 1; j <= S_TIME; j++) begin
      tau_line_ok &= (32'(since_r) < j) || (late_dut[j] == time_hist[j-1]);
    end
    tau_line_ok &= (u_dut.u_time.copy_r == time_hist[LAG-1]);
    for (int j = 1; j <= DEC_LAG; j++) begin
      tau_line_ok &= (32'(since_r) < j) || (u_dut.u_time.dec_r[j] == time_hist[LAG+j-1]);
    end
    for (int j = S_TIME + 1; j < S_MUL; j++) begin
      tau_line_ok &= (32'(since_r) < j) || (age_dut[j] == '0);
    end
    tau_line_ok &= (32'(since_r) < S_MUL) || (u_dut.u_terms.a_r == time_hist[S_MUL-1]);
  end

  // The late copy of the ATS time: the ATS time of each cycle follows from
  // the one before and the inputs, and the lines and queues of the copy hold
  // exactly the changes of the last LAG cycles, oldest first
  always_comb begin
    int unsigned m;
    copy_ok = (u_dut.u_time.time_r ==
        (load_hist[0] ? value_hist[0] : time_hist[0] + W'(inc_hist[0])));
    for (int j = 0; j < LAG - 1; j++) begin
      copy_ok &= (time_hist[j] ==
          (load_hist[j+1] ? value_hist[j+1] : time_hist[j+1] + W'(inc_hist[j+1])));
    end
    copy_ok &= (u_dut.u_time.inc_prev_r == inc_hist[0]);
    copy_ok &= (u_dut.u_time.copy_inc_r == inc_hist[LAG-1]);
    for (int j = 1; j <= LAG; j++) begin
      copy_ok &= (u_dut.u_time.load_line_r[j] == load_hist[j-1]);
    end
    for (int j = 1; j < LAG; j++) begin
      copy_ok &= (u_dut.u_time.inc_line_r[j] == (inc_hist[j-1] != inc_hist[j]));
    end
    copy_ok &= (32'(u_dut.u_time.load_count_r) <= LOADS) && (32'(u_dut.u_time.inc_count_r) <= INCS);
    copy_ok &= busy_r || ((32'(u_dut.u_time.load_count_r) < LOADS) &&
        (32'(u_dut.u_time.inc_count_r) < INCS));
    copy_ok &= (32'(u_dut.u_time.load_count_r) == $countones(u_dut.u_time.load_line_r));
    copy_ok &= (32'(u_dut.u_time.inc_count_r) == $countones(u_dut.u_time.inc_line_r));
    copy_ok &= (32'(u_dut.u_time.load_wr_r) ==
        (32'(u_dut.u_time.load_rd_r) + 32'(u_dut.u_time.load_count_r)) % LOADS);
    copy_ok &= (32'(u_dut.u_time.inc_wr_r) ==
        (32'(u_dut.u_time.inc_rd_r) + 32'(u_dut.u_time.inc_count_r)) % INCS);
    m = 0;
    for (int j = LAG; j >= 1; j--) begin
      if (u_dut.u_time.load_line_r[j]) begin
        copy_ok &= (u_dut.u_time.load_q_r[(32'(u_dut.u_time.load_rd_r) + m) % LOADS] == value_hist[j-1]);
        m++;
      end
    end
    m = 0;
    for (int j = LAG - 1; j >= 1; j--) begin
      if (u_dut.u_time.inc_line_r[j]) begin
        copy_ok &= (u_dut.u_time.inc_q_r[(32'(u_dut.u_time.inc_rd_r) + m) % INCS] == inc_hist[j-1]);
        m++;
      end
    end
  end

  // CHECKS
  logic         step_op_ok;
  logic         bet_from_last;
  logic         get_from_last;
  logic         found_ok;
  logic         terms_ok;
  logic         write_back_s;
  logic         write_back_g;
  logic         ats_from_step;
  logic         discard_ok;
  logic         rsp_when_ok;
  logic         rsp_err_ok;
  logic         rsp_state_ok;
  logic         rsp_in_time;
  logic [W-1:0] exp_bet;
  logic [W-1:0] exp_get;
  logic [W-1:0] dec_res_r;
  logic         residence_ok;
  logic [W-1:0] shadow_rsp_r;

  always_ff @(posedge i_clk) begin
    if (at_step.read_s) shadow_rsp_r <= step_next_bet;
    else if (at_step.read_g) shadow_rsp_r <= step_next_get;
  end

  always_ff @(posedge i_clk) begin
    dec_res_r <= u_dut.dec_res;
  end

  // The residence time that the unit carries to the decode stage is that of
  // the frame's group, and the terms of the step add it as it stands
  assign residence_ok = !age_step_r[AT_ACT].frame ||
      (u_dut.residence_r[S_DEC] == age_gcfg_r[AT_ACT].max_residence);

  always_comb begin
    exp_bet = lost_s ? step_tau_r + BET_LOST_OFS : shadow_s[at_step.sched];
    exp_get = lost_g ? step_tau_r + GET_LOST_OFS : shadow_g[at_step.group];

    // the step holds the flags of its op and the rows it names
    step_op_ok = (step_frame == exp_frame) && (step_raise_s == at_step.raise_s) &&
        (step_raise_g == at_step.raise_g) && (step_reset_s == at_step.reset_s) &&
        (step_reset_g == at_step.reset_g);
    if (at_step.uses_s) step_op_ok = step_op_ok && (step_sched == at_step.sched);
    if (at_step.uses_g) step_op_ok = step_op_ok && (step_group == at_step.group);

    bet_from_last = !at_step.uses_s || (step_bet == exp_bet);
    get_from_last = !at_step.uses_g || (step_get == exp_get);
    found_ok = (!at_step.uses_s || (found_corr_s == corr_s && found_uncorr_s == lost_s)) &&
        (!at_step.uses_g || (found_corr_g == corr_g && found_uncorr_g == lost_g));

    // terms of a frame that steps, formed from its own d, f and a
    terms_ok = !exp_frame || ((step_d_neg == -step_d) && (step_d_ceil == step_d + CEIL_OFS) &&
        (step_a_ceil == step_a + CEIL_OFS) &&
        (step_a_d == step_a - step_d) && (step_a_f == step_a - step_f) &&
        (step_a_fd == step_a - step_f + step_d) && (step_fd == step_f - step_d) &&
        (step_f2d == step_f - step_d - step_d) && (step_f_ge_d == (step_f >= step_d)) &&
        (step_ar == step_a + dec_res_r) && (step_ar_d == step_a - step_d + dec_res_r));
    if (at_step.raise_s || at_step.reset_s) begin
      terms_ok = terms_ok && (step_floor_s == step_tau_r + BET_FLOOR_OFS);
    end
    if (at_step.raise_g || at_step.reset_g) begin
      terms_ok = terms_ok && (step_floor_g == step_tau_r + GET_FLOOR_OFS);
    end
`ifndef FORMAL
    // n x P and cbs x P, in simulation only
    if (exp_frame) begin
      terms_ok = terms_ok && (step_d == W'(at_step.length) * W'(at_step.cfg.byte_time)) &&
          (step_f == W'(at_step.cfg.cbs) * W'(at_step.cfg.byte_time));
    end
`endif

    // the write-back of the op one cycle past the step
    write_back_s = (wb_we_s == at_wb.uses_s) && (!at_wb.uses_s ||
        ((wb_addr_s == at_wb.sched) && (wb_time_s == shadow_s[at_wb.sched]) &&
         (wb_inject_s == shadow_inj_s[at_wb.sched])));
    write_back_g = (wb_we_g == at_wb.uses_g) && (!at_wb.uses_g ||
        ((wb_addr_g == at_wb.group) && (wb_time_g == shadow_g[at_wb.group]) &&
         (wb_inject_g == shadow_inj_g[at_wb.group])));

    ats_from_step = (ats == (age_valid_r[AT_WB] ? step_res_r : '0));
    discard_ok = (discard == (ats.reason == REASON_RESIDENCE));

    rsp_when_ok = rsp.valid ? (rsp_due_r && cmd_age_r == 6'(AT_WB - 1)) : (rsp == '0);
    rsp_err_ok = !rsp.valid || (rsp.err == rsp_err_r);
    rsp_state_ok = !rsp.valid || !(at_wb.read_s || at_wb.read_g) ||
        (rsp.rdata == DATA_W'(shadow_rsp_r));
    rsp_in_time = !rsp_due_r || (cmd_age_r < 6'(AT_WB));
  end

`ifdef FORMAL
  // ENVIRONMENT
  // A bounded task lets ops enter only as long as their write-back falls
  // within its depth. A filter row names an existing scheduler, and only a
  // reset of a state row flips code bits. No load or increment change comes
  // in the cycle after the unit was busy, as the host interface holds them.
  always_comb begin
    if (ISSUE_CYCLES != 0 && 32'(since_r) >= ISSUE_CYCLES) assume (!i_valid);
    if (i_ats_valid) assume (32'(i_ats_id) < SCHEDS);
    if (!(i_cmd.tbl inside {TBL_ATS_ST, TBL_ATS_GRP_ST})) assume (i_cmd.inject == 2'b00);
    if (rst_n && busy_r) assume (!i_ats_load && (i_ats_inc == inc_hist[0]));
  end

  // After the reset the rows hold any value with any injected code bits,
  // and every configuration row any row that a write accepts, with a good
  // code. The first cycle may write the RAMs, so this holds from the second.
  always_comb begin
    if (rst_n && since_r == '0) begin
      for (int s = 0; s < SCHEDS; s++) begin
        assume (u_dut.u_st_s.u_ram.g_array.mem[s] ==
                TIME_RAM_W'({6'b0, shadow_inj_s[s], shadow_s[s]}));
        assume (u_dut.u_cfg.g_one_port.u_ram.g_array.mem[s] == CFG_ROW_W'(cfg_ref[s]));
        assume (32'(cfg_ref[s].group_id) < GROUPS);
      end
      for (int g = 0; g < GROUPS; g++) begin
        assume (u_dut.u_st_g.u_ram.g_array.mem[g] ==
                TIME_RAM_W'({6'b0, shadow_inj_g[g], shadow_g[g]}));
        assume (u_dut.u_gcfg.g_two_port.u_ram.g_array.mem[g] == GCFG_RAM_W'(gcfg_ref[g]));
      end
    end
  end

`ifdef FV_CUT_STEP
  // The step's outputs are free, except that only a frame is dropped for
  // its residence time, which the step task proves of the step itself
  always_comb begin
    if (!step_frame) assume (!step_residence);
  end

`ifdef FV_NARROW
  // The unit only moves the rows, so row values of NARROW_W bits tell
  // apart every row in flight. The free rows and every step output keep
  // their upper bits clear.
  always_comb begin
    assume (step_next_bet[W-1:NARROW_W] == '0);
    assume (step_next_get[W-1:NARROW_W] == '0);
    if (rst_n && since_r == '0) begin
      for (int s = 0; s < SCHEDS; s++) assume (shadow_s[s][W-1:NARROW_W] == '0);
      for (int g = 0; g < GROUPS; g++) assume (shadow_g[g][W-1:NARROW_W] == '0);
    end
  end
`endif
`endif

  // PROPERTIES
  // The time task proves the ATS time of the ops alone
  always_comb begin
    if (rst_n) begin
`ifdef FV_TIME_ONLY
      f_tau : assert (tau_ok);
      f_tau_line : assert (tau_line_ok);
      f_copy : assert (copy_ok);
`else
      f_step_op : assert (step_op_ok);
      f_bet_from_last : assert (bet_from_last);
      f_get_from_last : assert (get_from_last);
      f_found : assert (found_ok);
      f_write_back_s : assert (write_back_s);
      f_write_back_g : assert (write_back_g);
      f_ats_from_step : assert (ats_from_step);
      f_terms : assert (terms_ok);
      f_residence : assert (residence_ok);
      f_rsp_when : assert (rsp_when_ok);
      f_rsp_err : assert (rsp_err_ok);
      f_rsp_state : assert (rsp_state_ok);
      f_rsp_in_time : assert (rsp_in_time);
      f_discard : assert (discard_ok);
`endif
    end
  end

  // COVERS
`ifdef FV_COVER
  always_comb begin
    if (rst_n) begin
      c_sched_gap_1 : cover (at_step.uses_s && gap_s[at_step.sched] == 3'd1 && exp_frame);
      c_sched_gap_2 : cover (at_step.uses_s && gap_s[at_step.sched] == 3'd2 && exp_frame);
      c_sched_gap_3 : cover (at_step.uses_s && gap_s[at_step.sched] == 3'd3 && exp_frame);
      c_sched_gap_4 : cover (at_step.uses_s && gap_s[at_step.sched] == 3'd4 && exp_frame);
      c_group_shared :
      cover (exp_frame && prev_step_r.frame && prev_step_r.group == at_step.group &&
             prev_step_r.sched != at_step.sched);
      c_visit_then_frame :
      cover (exp_frame && prev_step_r.raise_s && prev_step_r.sched == at_step.sched);
      c_reset_then_frame :
      cover (exp_frame && prev_step_r.reset_g && prev_step_r.group == at_step.group);
      c_lost_then_frame : cover (at_step.frame && lost_s && gap_s[at_step.sched] <= 3'd2);
      c_scrub_then_read :
      cover (at_step.read_s && prev_step_r.uses_s && !prev_step_r.raise_s &&
             prev_step_r.sched == at_step.sched && !prev_step_r.frame);
      c_state_read : cover (rsp.valid && at_wb.read_g && rsp.err == CERR_NONE);
    end
  end
`endif
`else
  // CONCURRENT FORM
  a_step_op :
  assert property (@(posedge i_clk) disable iff (!rst_n) step_op_ok);
  a_bet_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) bet_from_last);
  a_get_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) get_from_last);
  a_found :
  assert property (@(posedge i_clk) disable iff (!rst_n) found_ok);
  a_write_back_s :
  assert property (@(posedge i_clk) disable iff (!rst_n) write_back_s);
  a_write_back_g :
  assert property (@(posedge i_clk) disable iff (!rst_n) write_back_g);
  a_ats_from_step :
  assert property (@(posedge i_clk) disable iff (!rst_n) ats_from_step);
  a_terms :
  assert property (@(posedge i_clk) disable iff (!rst_n) terms_ok);
  a_residence :
  assert property (@(posedge i_clk) disable iff (!rst_n) residence_ok);
  a_rsp_when :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_when_ok);
  a_rsp_err :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_err_ok);
  a_rsp_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_state_ok);
  a_rsp_in_time :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_in_time);
  a_discard :
  assert property (@(posedge i_clk) disable iff (!rst_n) discard_ok);
  a_tau :
  assert property (@(posedge i_clk) disable iff (!rst_n) tau_ok);
  a_tau_line :
  assert property (@(posedge i_clk) disable iff (!rst_n) tau_line_ok);
  a_copy :
  assert property (@(posedge i_clk) disable iff (!rst_n) copy_ok);
`endif

endmodule
