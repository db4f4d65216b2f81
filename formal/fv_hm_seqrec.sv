// Formal wrapper of sequence recovery against the one-op-at-a-time reference step.
`include "fv_common.svh"

module fv_hm_seqrec
  import hm_pkg::*;
  import seqrec_ref_pkg::*;
#(
    parameter int unsigned HANDLES = 4,
    parameter int unsigned FUNCS   = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_valid,
    input op_kind_e                  i_kind,
    input logic                      i_seq_valid,
    input logic     [ SEQ_NUM_W-1:0] i_seq_num,
    input logic     [   INDEX_W-1:0] i_index,
    input logic                      i_handle_valid,
    input logic     [  HANDLE_W-1:0] i_handle,
    input logic                      i_act_pass,
    input logic                      i_cmd_load,
    input cmd_t                      i_cmd,
    input logic     [TICK_DIV_W-1:0] i_tick_div
);

  localparam int unsigned INIT_ROWS = (HANDLES > FUNCS) ? HANDLES : FUNCS;
  localparam int unsigned AT_ACT = ST_ATS_OUT - ST_SID_OUT;  // age of an op at ST_ATS_OUT
  localparam int unsigned AT_STEP = AT_ACT + 1;  // age at which the unit's step holds the op
  localparam int unsigned AT_OUT = ST_SEQ_OUT - ST_SID_OUT;  // age of an op at ST_SEQ_OUT
  localparam int unsigned LAG = ST_ATS_OUT;  // cycles by which the late tick runs behind
  localparam int unsigned HIST = ST_ATS_OUT + 1;  // back to the dispatch of the op in the step
  localparam int unsigned TICK_JUMP_MAX = 1 << 20;
  localparam int unsigned NO_RSP_WAIT = AT_OUT + 4;
  localparam int unsigned MAP_W = $bits(seq_map_t);
  localparam int unsigned CFG_W = $bits(seq_cfg_t);
  localparam int unsigned ST_W = $bits(seq_state_t);
  localparam int unsigned FN_IDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int unsigned H_IDX_W = (HANDLES > 1) ? $clog2(HANDLES) : 1;


  // What the step of an op does, as the specification gives it
  typedef struct packed {
    logic                frame;  // descriptor that reaches recovery
    logic                visit;  // sweep visit
    logic                arm;    // configuration write
    logic                reset;  // CMD_RESET
    logic                clear;  // CMD_CLEAR
    logic                read;   // state read
    logic [FN_IDX_W-1:0] func;
  } step_op_t;

  // RESET
  logic rst_n;

  `FV_RESET_FIRST(rst_n, i_rst_n)
  `FV_SINCE_RESET

  // INIT AND ISSUE
  logic               init_busy;
  logic [INDEX_W-1:0] init_idx;
  logic               init_done;

  hm_init #(
      .ROWS(INIT_ROWS)
  ) u_init (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .o_busy (init_busy),
      .o_idx  (init_idx),
      .o_done (init_done)
  );

  // A host command is shown at stage 8 at least one cycle after its load
  `FV_HOST_CMD_STATE

  logic issue;
  logic host_issue;
  logic dispatched_after_reset;

  // An op shown at stage 8 was dispatched 8 cycles before, after the reset,
  // unless the tick is free and its history therefore does not matter
`ifdef FV_FREE_TICK
  assign dispatched_after_reset = 1'b1;
`elsif FV_NO_TICK
  assign dispatched_after_reset = 1'b1;
`else
  assign dispatched_after_reset = since_r >= 6'(ST_SID_OUT + 1);
`endif

  assign issue = i_valid && init_done && !init_busy && dispatched_after_reset &&
      ((i_kind != OP_HOST) || (cmd_loaded_r && !cmd_busy_r));
  assign host_issue = issue && (i_kind == OP_HOST);

  op_t      op_sid;
  sid_res_t sid_in;
  op_t      op_act;
  logic     act_pass;
  seq_res_t seq;
  cmd_rsp_t rsp;
  ecc_rep_t ecc;
  logic     latent;

  // Inputs are zero in a cycle without an op
  always_comb begin
    op_sid = '0;
    sid_in = '0;
    if (issue) begin
      op_sid.valid = 1'b1;
      op_sid.kind = i_kind;
      op_sid.seq_valid = i_seq_valid;
      op_sid.seq_num = i_seq_num;
      op_sid.index = (i_kind == OP_HOST) ? cmd_r.index : i_index;
      sid_in.handle_valid = i_handle_valid;
      sid_in.handle = i_handle;
    end
  end


  // TICKS
  // tick_hist[k] is o_tick of the cycle k + 1 cycles ago
  logic [TICK_W-1:0] tick;
  logic [TICK_W-1:0] tick_late;
  logic [TICK_W-1:0] tick_hist [HIST];
  logic [TICK_W-1:0] op_tick;
  logic [TICK_W-1:0] step_tick;

  always_ff @(posedge i_clk) begin
    tick_hist[0] <= tick;
    for (int k = 1; k < HIST; k++) tick_hist[k] <= tick_hist[k-1];
  end

  // An op's tick is that of its dispatch cycle, 8 cycles before stage 8
  assign op_tick   = tick_hist[ST_SID_OUT-1];
  assign step_tick = tick_hist[AT_STEP+ST_SID_OUT-1];

  // REFERENCE
  seq_map_t                  map_ref    [HANDLES];
  seq_cfg_t                  cfg_ref    [  FUNCS];
  seq_state_t                st_ref     [  FUNCS];

  // Outcome of the op shown at stage 8 this cycle
  seq_res_t                  exp_res;
  logic                      exp_latent;
  step_op_t                  exp_step;
  logic                      exp_rsp;
  cmd_err_e                  exp_err;
  logic                      exp_check;
  logic       [    ST_W-1:0] exp_data;
  logic       [    ST_W-1:0] exp_care;
  logic                      map_we;
  logic                      cfg_we;
  logic                      st_we;
  logic       [ H_IDX_W-1:0] map_idx;
  logic       [FN_IDX_W-1:0] fn_idx;
  seq_map_t                  map_new;
  seq_cfg_t                  cfg_new;
  seq_state_t                st_new;

  always_comb begin
    seq_step_t result;
    seq_map_t row;
    seq_cfg_t cfg;
    seq_state_t st;
    seq_state_t free_bits;
    int unsigned size;
    logic op_ok;

    exp_res = '0;
    exp_latent = 1'b0;
    exp_step = '0;
    exp_rsp = 1'b0;
    exp_err = CERR_NONE;
    exp_check = 1'b0;
    exp_data = '0;
    exp_care = '1;
    map_we = 1'b0;
    cfg_we = 1'b0;
    st_we = 1'b0;
    map_idx = '0;
    fn_idx = '0;
    map_new = '0;
    cfg_new = '0;
    st_new = '0;
    result = '0;
    row = '0;
    size = 0;
    op_ok = 1'b0;
    free_bits = '0;

    if (issue && i_kind == OP_DESC && i_handle_valid) begin
      row = map_ref[H_IDX_W'(i_handle)];
      if (row.valid && i_act_pass) begin
        fn_idx = FN_IDX_W'(row.func);
        exp_step.frame = 1'b1;
      end
    end
    if (issue && i_kind == OP_SWEEP && int'(i_index) < FUNCS) begin
      fn_idx = FN_IDX_W'(i_index);
      exp_step.visit = 1'b1;
    end
    cfg = cfg_ref[fn_idx];
    st  = st_ref[fn_idx];

    // frames that reach the step and sweep visits
    if (exp_step.frame || exp_step.visit) begin
      result = seq_step(cfg, st, exp_step.frame, i_seq_valid, i_seq_num, op_tick);
      exp_res.drop = result.drop;
      exp_res.reason = result.reason;
      exp_res.recovered = result.recovered;
      exp_res.upd.valid = (result.inc != '0);
      exp_res.upd.func = SEQ_FN_W'(fn_idx);
      exp_res.upd.inc = result.inc;
      exp_res.upd.lost = result.lost;
      exp_latent = result.latent;
      st_we = 1'b1;
      st_new = result.st;
    end

    // host commands on the three recovery tables
    if (host_issue && cmd_r.tbl inside {TBL_SEQ_MAP, TBL_SEQ_CFG, TBL_SEQ_ST}) begin
      exp_rsp = 1'b1;
      size = (cmd_r.tbl == TBL_SEQ_MAP) ? HANDLES : FUNCS;
      op_ok = (cmd_r.tbl == TBL_SEQ_ST) ? (cmd_r.op inside {CMD_READ, CMD_CLEAR, CMD_RESET}) :
          (cmd_r.op inside {CMD_READ, CMD_WRITE});
      map_idx = H_IDX_W'(cmd_r.index);
      fn_idx = FN_IDX_W'(cmd_r.index);
      map_new = cmd_r.wdata[MAP_W-1:0];
      cfg_new = cmd_r.wdata[CFG_W-1:0];
      st = st_ref[fn_idx];
      if (!op_ok) begin
        exp_err = CERR_OP;
      end else if (int'(cmd_r.index) >= size) begin
        exp_err = CERR_INDEX;
      end else if (cmd_r.op == CMD_WRITE && cmd_r.tbl == TBL_SEQ_MAP && !seq_map_ok(
              map_new, FUNCS
          )) begin
        exp_err = CERR_RANGE;
      end else if (cmd_r.op == CMD_WRITE && cmd_r.tbl == TBL_SEQ_CFG && !seq_cfg_ok(cfg_new)) begin
        exp_err = CERR_RANGE;
      end else begin
        exp_step.func = fn_idx;
        case ({
          cmd_r.tbl, cmd_r.op
        })
          {
            TBL_SEQ_MAP, CMD_READ
          } : begin
            exp_check = 1'b1;
            exp_data  = ST_W'(map_ref[map_idx]);
          end
          {TBL_SEQ_MAP, CMD_WRITE} : map_we = 1'b1;
          {
            TBL_SEQ_CFG, CMD_READ
          } : begin
            exp_check = 1'b1;
            exp_data  = ST_W'(cfg_ref[fn_idx]);
          end
          {
            TBL_SEQ_CFG, CMD_WRITE
          } : begin
            cfg_we = 1'b1;
            st_we = 1'b1;
            st_new = seq_arm(cfg_new, st, op_tick);
            exp_step.arm = 1'b1;
          end
          {
            TBL_SEQ_ST, CMD_READ
          } : begin
            exp_check = 1'b1;
            exp_data = st;
            free_bits.history = st.history & ~hist_mask(cfg_ref[fn_idx].hist_len);
            exp_care = ~free_bits;
            exp_step.read = 1'b1;
          end
          {
            TBL_SEQ_ST, CMD_RESET
          } : begin
            st_we = 1'b1;
            st_new = seq_recovery_reset(st);
            exp_step.reset = 1'b1;
          end
          {
            TBL_SEQ_ST, CMD_CLEAR
          } : begin
            st_we = 1'b1;
            st_new = st;
            st_new.lat_flag = 1'b0;
            exp_step.clear = 1'b1;
          end
          default: ;
        endcase
      end
    end
    if (exp_step.frame || exp_step.visit) exp_step.func = fn_idx;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int h = 0; h < HANDLES; h++) map_ref[h] <= '0;
      for (int f = 0; f < FUNCS; f++) begin
        cfg_ref[f] <= '0;
        st_ref[f]  <= seq_init_state();
      end
    end else begin
      if (map_we) map_ref[map_idx] <= map_new;
      if (cfg_we) cfg_ref[fn_idx] <= cfg_new;
      if (st_we) st_ref[fn_idx] <= st_new;
    end
  end

  // EXPECTED OUTCOMES IN FLIGHT
  // Age 0 is the cycle at stage 8, and age a holds the op shown a cycles
  // ago, with the configuration that its step must use
  logic     age_valid_r [ 1:AT_OUT];
  seq_res_t age_res_r   [ 1:AT_OUT];
  logic     age_latent_r[ 1:AT_OUT];
  op_t      age_op_r    [ 1:AT_OUT];
  logic     age_pass_r  [ 1:AT_OUT];
  step_op_t age_step_r  [1:AT_STEP];
  seq_cfg_t age_cfg_r   [1:AT_STEP];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int a = 1; a <= AT_OUT; a++) begin
        age_valid_r[a] <= 1'b0;
        age_res_r[a] <= '0;
        age_latent_r[a] <= 1'b0;
        age_op_r[a] <= '0;
        age_pass_r[a] <= 1'b0;
      end
      for (int a = 1; a <= AT_STEP; a++) begin
        age_step_r[a] <= '0;
        age_cfg_r[a]  <= '0;
      end
    end else begin
      age_valid_r[1] <= issue;
      age_res_r[1] <= exp_res;
      age_latent_r[1] <= exp_latent;
      age_op_r[1] <= op_sid;
      age_pass_r[1] <= issue && (i_kind == OP_DESC) && i_act_pass;
      age_step_r[1] <= exp_step;
      age_cfg_r[1] <= exp_step.arm ? cfg_new : cfg_ref[exp_step.func];
      for (int a = 2; a <= AT_OUT; a++) begin
        age_valid_r[a] <= age_valid_r[a-1];
        age_res_r[a] <= age_res_r[a-1];
        age_latent_r[a] <= age_latent_r[a-1];
        age_op_r[a] <= age_op_r[a-1];
        age_pass_r[a] <= age_pass_r[a-1];
      end
      for (int a = 2; a <= AT_STEP; a++) begin
        age_step_r[a] <= age_step_r[a-1];
        age_cfg_r[a]  <= age_cfg_r[a-1];
      end
    end
  end

  // Expected response of the command in flight
  logic            rsp_check_r;
  logic            rsp_state_r;
  logic [ST_W-1:0] rsp_data_r;
  logic [ST_W-1:0] rsp_care_r;
  logic [ST_W-1:0] rsp_shadow_r;  // state row the read's step saw
  logic [ST_W-1:0] rsp_shadow_care_r;

  `FV_HOST_CMD_TRACK(exp_rsp, exp_err, NO_RSP_WAIT)

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rsp_check_r <= 1'b0;
      rsp_state_r <= 1'b0;
      rsp_data_r  <= '0;
      rsp_care_r  <= '0;
    end else if (host_issue) begin
      rsp_check_r <= exp_check;
      rsp_state_r <= exp_step.read;
      rsp_data_r  <= exp_data;
      rsp_care_r  <= exp_care;
    end
  end

  // DUT
  assign op_act   = age_valid_r[AT_ACT] ? age_op_r[AT_ACT] : '0;
  assign act_pass = age_valid_r[AT_ACT] && age_pass_r[AT_ACT];

  hm_seqrec #(
      .HANDLES(HANDLES),
      .FUNCS  (FUNCS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_init_busy (init_busy),
      .i_init_idx  (init_idx),
      .i_op_sid    (op_sid),
      .i_sid       (sid_in),
      .i_op_ats    (op_act),
      .i_ats_pass  (act_pass),
      .i_cmd       (cmd_r),
      .i_tick_div  (i_tick_div),
      .o_tick      (tick),
      .o_seq       (seq),
      .o_rsp       (rsp),
      .o_ecc       (ecc),
      .o_evt_latent(latent)
  );

  // PROBES
  // The late tick copy, and the step with the function it works on
  logic                         step_frame;
  logic                         step_visit;
  logic                         step_arm;
  logic                         step_reset;
  logic                         step_clear;
  logic       [   SEQ_FN_W-1:0] step_func;
  seq_state_t                   step_state;
  seq_cfg_t                     step_cfg;
  logic       [     TICK_W-1:0] step_in_tick;
  logic       [     TICK_W-1:0] step_arm_test;
  logic       [     TICK_W-1:0] step_arm_reset;
  logic                         step_seq_valid;
  logic       [  SEQ_NUM_W-1:0] step_seq_num;
  seq_state_t                   step_next;
  logic                         step_drop;
  reason_e                      step_reason;
  logic                         step_recovered;
  logic       [NUM_SEQ_CNT-1:0] step_inc;
  logic       [ SEQ_LOST_W-1:0] step_lost;
  logic                         step_latent;

  assign tick_late = u_dut.u_tick.o_tick_late;
  assign step_frame = u_dut.u_step.i_frame;
  assign step_visit = u_dut.u_step.i_visit;
  assign step_arm = u_dut.u_step.i_arm;
  assign step_reset = u_dut.u_step.i_reset;
  assign step_clear = u_dut.u_step.i_clear;
  assign step_func = u_dut.u_fwd.i_step_func;
  assign step_state = u_dut.u_step.i_state;
  assign step_cfg = u_dut.u_step.i_cfg;
  assign step_in_tick = u_dut.u_step.i_tick;
  assign step_arm_test = u_dut.u_step.i_arm_test;
  assign step_arm_reset = u_dut.u_step.i_arm_reset;
  assign step_seq_valid = u_dut.u_step.i_seq_valid;
  assign step_seq_num = u_dut.u_step.i_seq_num;
  assign step_next = u_dut.u_step.o_state;
  assign step_drop = u_dut.u_step.o_drop;
  assign step_reason = u_dut.u_step.o_reason;
  assign step_recovered = u_dut.u_step.o_recovered;
  assign step_inc = u_dut.u_step.o_inc;
  assign step_lost = u_dut.u_step.o_lost;
  assign step_latent = u_dut.u_step.o_latent;

  // FORWARDING SHADOW
  // The state each function was left in by the last step that changed it,
  // taken from the unit's own step, and the outcome of the step two cycles
  // before the result
  seq_state_t shadow_r       [           FUNCS];
  step_op_t   at_step;
  op_t        at_step_op;
  seq_cfg_t   at_step_cfg;
  logic       at_step_writes;
  seq_res_t   step_res;
  seq_res_t   step_res_r     [AT_STEP+1:AT_OUT];
  logic       step_lat_r     [AT_STEP+1:AT_OUT];

  assign at_step = age_step_r[AT_STEP];
  assign at_step_op = age_op_r[AT_STEP];
  assign at_step_cfg = age_cfg_r[AT_STEP];
  assign at_step_writes = at_step.frame || at_step.visit || at_step.arm || at_step.reset ||
      at_step.clear;

  always_comb begin
    step_res = '0;
    if (at_step.frame || at_step.visit) begin
      step_res.drop = step_drop;
      step_res.reason = step_reason;
      step_res.recovered = step_recovered;
      step_res.upd.valid = (upd_effect(step_inc, step_lost) != '0);
      step_res.upd.func = SEQ_FN_W'(at_step.func);
      step_res.upd.inc = step_inc;
      step_res.upd.lost = step_lost;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNCS; f++) shadow_r[f] <= seq_init_state();
      for (int a = AT_STEP + 1; a <= AT_OUT; a++) begin
        step_res_r[a] <= '0;
        step_lat_r[a] <= 1'b0;
      end
      rsp_shadow_r <= '0;
      rsp_shadow_care_r <= '1;
    end else begin
      if (at_step_writes) shadow_r[at_step.func] <= step_next;
      step_res_r[AT_STEP+1] <= step_res;
      step_lat_r[AT_STEP+1] <= (at_step.frame || at_step.visit) && step_latent;
      for (int a = AT_STEP + 2; a <= AT_OUT; a++) begin
        step_res_r[a] <= step_res_r[a-1];
        step_lat_r[a] <= step_lat_r[a-1];
      end
      if (at_step.read) begin
        seq_state_t free_bits;
        free_bits = '0;
        free_bits.history = shadow_r[at_step.func].history & ~hist_mask(at_step_cfg.hist_len);
        rsp_shadow_r <= shadow_r[at_step.func];
        rsp_shadow_care_r <= ~free_bits;
      end
    end
  end

  // Independent tick count of the specification
  logic [    TICK_W-1:0] tick_ref_r;
  logic [TICK_DIV_W-1:0] presc_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tick_ref_r <= '0;
      presc_r <= '0;
    end else if (presc_r >= i_tick_div) begin
      tick_ref_r <= tick_ref_r + 1'b1;
      presc_r <= '0;
    end else begin
      presc_r <= presc_r + 1'b1;
    end
  end

  // TICK COUNTER STATE
  // Every count recorded since reset equals the late copy plus the strobes
  // of its age and newer that the delay line still holds
  logic [TICK_DIV_W-1:0] presc_dut;
  logic [         LAG:1] strobe_line;
  logic [    TICK_W-1:0] late_dut;
  logic                  presc_ok;
  logic                  line_ok;
  logic                  hist_ok;

  assign presc_dut = u_dut.u_tick.count_r;
  assign strobe_line = u_dut.u_tick.strobe_r;
  assign late_dut = u_dut.u_tick.late_r;
  assign presc_ok = (presc_dut == presc_r);

  always_comb begin
    logic [TICK_W-1:0] pending;
    pending = '0;
    hist_ok = 1'b1;
    for (int j = LAG; j >= 1; j--) begin
      hist_ok &= (32'(since_r) < j) || (tick_hist[j-1] == late_dut + pending);
      pending += TICK_W'(strobe_line[j]);
    end
    line_ok = (tick == late_dut + pending);
  end

  // CHECKS
  logic     late_known;
  logic     same_fn_next;
  seq_res_t out_res;
  seq_res_t out_step_res;
  logic     seq_ok;
  logic     seq_step_ok;
  logic     rsp_when_ok;
  logic     rsp_data_ok;
  logic     rsp_state_ok;
  logic     rsp_in_time;
  logic     latent_ok;
  logic     latent_step_ok;
  logic     tick_ok;
  logic     late_ok;
  logic     step_op_ok;
  logic     step_from_last;
  logic     no_ecc;

  assign late_known = since_r > 6'(LAG);

  // Two outcomes in a row on one function
  assign same_fn_next = age_valid_r[AT_OUT] && age_valid_r[AT_OUT-1] && out_res.upd.valid &&
      age_res_r[AT_OUT-1].upd.valid && (age_res_r[AT_OUT-1].upd.func == out_res.upd.func);

  function automatic logic same_res(seq_res_t seen, seq_res_t want);
    logic same;
    same = (seen.drop == want.drop) && (seen.reason == want.reason) &&
        (seen.recovered == want.recovered) && (seen.upd.valid == want.upd.valid);
    if (want.upd.valid) begin
      same = same && (seen.upd.func == want.upd.func) &&
          (upd_effect(seen.upd.inc, seen.upd.lost) == upd_effect(want.upd.inc, want.upd.lost));
    end
    return same;
  endfunction

  always_comb begin
    out_res = age_valid_r[AT_OUT] ? age_res_r[AT_OUT] : '0;
    out_step_res = age_valid_r[AT_OUT] ? step_res_r[AT_OUT] : '0;
    seq_ok = same_res(seq, out_res);
    seq_step_ok = same_res(seq, out_step_res);
    rsp_when_ok = rsp.valid ? rsp_due_r : (rsp == '0);
    rsp_data_ok = !rsp.valid || ((rsp.err == rsp_err_r) &&
        (!rsp_check_r || rsp.err != CERR_NONE ||
         ((((rsp.rdata[ST_W-1:0] ^ rsp_data_r) & rsp_care_r) == '0) &&
          (rsp.rdata[DATA_W-1:ST_W] == '0))));
    rsp_state_ok = !rsp.valid || !rsp_state_r || rsp.err != CERR_NONE ||
        (((rsp.rdata[ST_W-1:0] ^ rsp_shadow_r) & rsp_shadow_care_r) == '0);
    rsp_in_time = !rsp_due_r || (cmd_age_r <= 6'(AT_OUT));
    latent_ok = (latent == (age_valid_r[AT_OUT] && age_latent_r[AT_OUT]));
    latent_step_ok = (latent == (age_valid_r[AT_OUT] && step_lat_r[AT_OUT]));
    tick_ok = (tick == tick_ref_r);
    late_ok = !late_known || (tick_late == tick_hist[LAG-1]);
    no_ecc = (ecc.corr == '0) && (ecc.uncorr == '0);

    // the step holds the op of its age, with the tick and configuration of
    // that op, and for a configuration write the new configuration
    step_op_ok = (step_frame == at_step.frame) && (step_visit == at_step.visit) &&
        (step_arm == at_step.arm) && (step_reset == at_step.reset) &&
        (step_clear == at_step.clear);
    if (at_step_writes) begin
      step_op_ok = step_op_ok && (step_func == SEQ_FN_W'(at_step.func)) &&
          (step_cfg == at_step_cfg);
`ifndef FV_NO_TICK
      step_op_ok = step_op_ok && (step_in_tick == step_tick);
`endif
    end
    if (at_step.frame) begin
      step_op_ok = step_op_ok && (step_seq_valid == at_step_op.seq_valid) &&
          (!at_step_op.seq_valid || step_seq_num == at_step_op.seq_num);
    end
`ifndef FV_NO_TICK
    if (at_step.arm) begin
      step_op_ok = step_op_ok &&
          (step_arm_test == step_tick + TICK_W'(at_step_cfg.lat_test_ticks)) &&
          (step_arm_reset == step_tick + TICK_W'(at_step_cfg.lat_reset_ticks));
    end
`endif
    step_from_last = !at_step_writes || (step_state == shadow_r[at_step.func]);
  end

`ifdef FORMAL
  // ENVIRONMENT
  always_comb begin
    assume (i_tick_div >= TICK_DIV_MIN);
    assume (int'(i_handle) < HANDLES);
    assume (i_cmd.inject == 2'b00);
  end

`ifdef FV_FREE_TICK
  // The tick count is free and moves forward by up to 2^20 per cycle. Its
  // late copy is the count LAG cycles ago, also across a reset, since the
  // counts before it are free as well.
  always_comb begin
    if (rst_n && since_r != '0) assume ((tick - tick_hist[0]) <= TICK_W'(TICK_JUMP_MAX));
    if (rst_n) assume (tick_late == tick_hist[LAG-1]);
  end
`endif

`ifdef FV_CUT_STEP
  // The step outputs are free, except for the shape of the outcome and an
  // op without any step flag keeping the row, which the step task proves
  // of the step itself
  always_comb begin
    assume (seq_outcome_shape(
        step_frame,
        step_visit,
        step_drop,
        step_reason,
        step_recovered,
        step_inc,
        step_lost,
        step_latent
    ));
    if (!step_frame && !step_visit && !step_arm && !step_reset && !step_clear) begin
      assume (step_next == step_state);
    end
  end
`endif

  // PROPERTIES
  // The tick task proves the tick properties alone, since the others do not
  // close unbounded
  always_comb begin
    if (rst_n) begin
`ifndef FV_FREE_TICK
`ifndef FV_NO_TICK
      f_tick : assert (tick_ok);
      f_tick_late : assert (late_ok);
      // Lemmas of the tick task
      f_tick_presc : assert (presc_ok);
      f_tick_line : assert (line_ok);
      f_tick_hist : assert (hist_ok);
`endif
`endif
`ifndef FV_TICK_ONLY
      f_rsp_when : assert (rsp_when_ok);
      f_rsp_in_time : assert (rsp_in_time);
      f_no_ecc : assert (no_ecc);
      f_step_op : assert (step_op_ok);
      f_step_from_last : assert (step_from_last);
      f_seq_from_step : assert (seq_step_ok);
      f_latent_from_step : assert (latent_step_ok);
      f_rsp_state : assert (rsp_state_ok);
`ifndef FV_CUT_STEP
      f_seq : assert (seq_ok);
      f_latent : assert (latent_ok);
      f_rsp_data : assert (rsp_data_ok);
`endif
`endif
    end
  end

  // COVERS
  // Only in the cover task, because they reach back into the whole reference
`ifdef FV_COVER
  always_comb begin
    if (rst_n) begin
      c_back_to_back : cover (same_fn_next);
      c_step_back_to_back :
      cover (at_step_writes && age_step_r[AT_STEP-1].func == at_step.func &&
             (age_step_r[AT_STEP-1].frame || age_step_r[AT_STEP-1].visit) && at_step.frame);
      c_arm_then_visit :
      cover (at_step.arm && age_step_r[AT_STEP-1].visit &&
             age_step_r[AT_STEP-1].func == at_step.func);
      c_timeout : cover (age_valid_r[AT_OUT] && out_res.upd.inc[SCNT_RESETS]);
      c_latent_reset : cover (age_valid_r[AT_OUT] && out_res.upd.inc[SCNT_LATENT_RESETS]);
      c_state_read : cover (rsp.valid && rsp_state_r && rsp.rdata[ST_W-1:0] != '0);
    end
  end
`endif
`else
  // CONCURRENT FORM
  a_rsp_when :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_when_ok);
  a_rsp_in_time :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_in_time);
  a_no_ecc :
  assert property (@(posedge i_clk) disable iff (!rst_n) no_ecc);
  a_tick :
  assert property (@(posedge i_clk) disable iff (!rst_n) tick_ok);
  a_tick_late :
  assert property (@(posedge i_clk) disable iff (!rst_n) late_ok);
  a_tick_presc :
  assert property (@(posedge i_clk) disable iff (!rst_n) presc_ok);
  a_tick_line :
  assert property (@(posedge i_clk) disable iff (!rst_n) line_ok);
  a_tick_hist :
  assert property (@(posedge i_clk) disable iff (!rst_n) hist_ok);
  a_step_op :
  assert property (@(posedge i_clk) disable iff (!rst_n) step_op_ok);
  a_step_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) step_from_last);
  a_seq_from_step :
  assert property (@(posedge i_clk) disable iff (!rst_n) seq_step_ok);
  a_latent_from_step :
  assert property (@(posedge i_clk) disable iff (!rst_n) latent_step_ok);
  a_rsp_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_state_ok);
  a_seq :
  assert property (@(posedge i_clk) disable iff (!rst_n) seq_ok);
  a_latent :
  assert property (@(posedge i_clk) disable iff (!rst_n) latent_ok);
  a_rsp_data :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_data_ok);
`endif

endmodule
