// Formal wrapper of the gate decision against a shadow of every interval octet count.
module fv_hm_gate_octets
  import hm_pkg::*;
#(
    parameter  int unsigned GATES      = 2,
    localparam int unsigned GATE_IDX_W = (GATES > 1) ? $clog2(GATES) : 1,
    localparam int unsigned SLOTS      = hm_gate_pkg::WIN_SLOTS,
    localparam int unsigned SLOT_IDX_W = hm_gate_pkg::WIN_SLOT_IDX_W
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_valid,
    input op_t                       i_op,
    input flt_res_t                  i_flt,
    input cmd_t                      i_cmd,
    input logic     [    TIME_W-1:0] i_win_time     [SLOTS],
    input logic     [           6:0] i_win_state    [SLOTS],
    input logic     [   OCTET_W-1:0] i_win_octet_max[SLOTS],
    input logic     [           6:0] i_win_before   [SLOTS],
    input logic     [SLOT_IDX_W-1:0] i_win_oldest,
    input logic                      i_win_corr,
    input logic                      i_win_uncorr,
    input logic                      i_push,
    input logic     [GATE_IDX_W-1:0] i_push_gate,
    input logic     [SLOT_IDX_W-1:0] i_push_slot
);

  localparam int unsigned B_OPEN = 4;  // open bit of a window slot state
  localparam int unsigned COUNT_W = OCTET_W + ecc_code_w(OCTET_W);  // one slot of a count row
  localparam int unsigned RETIRE = ST_GATE_OUT - ST_FLT_OUT;  // op age at the gate result

  // Age of an op at the window data, at the decision and at its count write
  localparam int unsigned AT_WIN = 3;
  localparam int unsigned AT_DEC = 5;
  localparam int unsigned AT_WR = 6;

  // SLOT INDEXES
  // The window never shows a slot index past the ring, so the free inputs
  // are folded into it.
  logic [SLOT_IDX_W-1:0] win_oldest;
  logic [SLOT_IDX_W-1:0] push_slot;

  assign win_oldest = (32'(i_win_oldest) < SLOTS) ? i_win_oldest : '0;
  assign push_slot  = (32'(i_push_slot) < SLOTS) ? i_push_slot : '0;

  // RESET
  // The first cycle is a reset by construction rather than by an assumption,
  // so that the solvers see one start state for the unit and the shadow.
  logic rst_n;

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign rst_n = i_rst_n && !first_r;
`else
  assign rst_n = i_rst_n;
`endif

  // OPS
  logic               init_busy;
  logic [INDEX_W-1:0] init_idx;
  logic               init_done;
  logic               host_busy;
  logic               issue;
  op_t                op;

  hm_init #(
      .ROWS(GATES)
  ) u_init (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .o_busy (init_busy),
      .o_idx  (init_idx),
      .o_done (init_done)
  );

  // No op during initialization, and one host command at a time
  assign issue = i_valid && !init_busy && !((i_op.kind == OP_HOST) && host_busy);

  always_comb begin
    op = i_op;
    op.valid = issue;
  end

  logic                       win_read;
  logic      [GATE_IDX_W-1:0] win_gate;
  gate_res_t                  res;
  cmd_rsp_t                   rsp;
  logic                       evt_latch;
  logic      [     GATES-1:0] inv_rx_latched;
  logic      [     GATES-1:0] octets_latched;

  hm_gate_decide #(
      .GATES(GATES)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_init_busy     (init_busy),
      .i_init_idx      (init_idx),
      .i_op            (op),
      .i_flt           (i_flt),
      .i_cmd           (i_cmd),
      .o_win_read      (win_read),
      .o_win_gate      (win_gate),
      .i_win_time      (i_win_time),
      .i_win_state     (i_win_state),
      .i_win_octet_max (i_win_octet_max),
      .i_win_before    (i_win_before),
      .i_win_oldest    (win_oldest),
      .i_win_corr      (i_win_corr),
      .i_win_uncorr    (i_win_uncorr),
      .o_win_scrub     (),
      .o_win_scrub_gate(),
      .o_win_scrub_slot(),
      .i_push          (i_push),
      .i_push_gate     (i_push_gate),
      .i_push_slot     (push_slot),
      .o_gate          (res),
      .o_rsp           (rsp),
      .o_ecc           (),
      .o_evt_latch     (evt_latch),
      .o_inv_rx_latched(inv_rx_latched),
      .o_octets_latched(octets_latched)
  );

  // OP CLASSES
  logic decides;

  assign decides = issue && (i_op.kind == OP_DESC) && !i_op.malformed && i_flt.gate_valid
      && !i_flt.sdu_fail && !i_flt.blocked && !i_flt.ecc_err && (32'(i_flt.gate_id) < GATES);

  // OPS IN FLIGHT
  logic                  age_decide_r[1:RETIRE];
  logic                  age_host_r  [1:RETIRE];
  logic [GATE_IDX_W-1:0] age_gate_r  [ 1:AT_WR];
  logic [    TIME_W-1:0] age_time_r  [1:AT_WIN];
  logic [     LEN_W-1:0] age_len_r   [1:AT_DEC];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int a = 1; a <= RETIRE; a++) begin
        age_decide_r[a] <= 1'b0;
        age_host_r[a]   <= 1'b0;
      end
    end else begin
      age_decide_r[1] <= decides;
      age_host_r[1]   <= issue && (i_op.kind == OP_HOST);
      for (int a = 2; a <= RETIRE; a++) begin
        age_decide_r[a] <= age_decide_r[a-1];
        age_host_r[a]   <= age_host_r[a-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    age_gate_r[1] <= GATE_IDX_W'(i_flt.gate_id);
    age_len_r[1]  <= i_op.length;
    // An out-of-range frame is resolved at the local time
    age_time_r[1] <= i_op.in_range ? i_op.time_ns : i_op.local_ns;
    for (int a = 2; a <= AT_WR; a++) begin
      age_gate_r[a] <= age_gate_r[a-1];
    end
    for (int a = 2; a <= AT_DEC; a++) begin
      age_len_r[a] <= age_len_r[a-1];
    end
    for (int a = 2; a <= AT_WIN; a++) begin
      age_time_r[a] <= age_time_r[a-1];
    end
  end

  always_comb begin
    host_busy = 1'b0;
    for (int a = 1; a <= RETIRE; a++) begin
      host_busy |= age_host_r[a];
    end
  end

  // WINDOW RESOLVED FOR THE OP
  // The latest boundary at or before the op time, taken in ring order from
  // the oldest slot. Times compare as signed differences.
  logic                  win_found;
  logic [SLOT_IDX_W-1:0] win_slot;
  logic [     SLOTS-1:0] at_or_after;
  logic [    TIME_W-1:0] win_diff    [SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      win_diff[s] = age_time_r[AT_WIN] - i_win_time[s];
      at_or_after[s] = !win_diff[s][TIME_W-1];
    end
    win_found = 1'b0;
    win_slot  = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (at_or_after[(32'(win_oldest)+k)%SLOTS]) begin
        win_found = 1'b1;
        win_slot  = SLOT_IDX_W'((32'(win_oldest) + k) % SLOTS);
      end
    end
  end

  // Held from the window stage to the decision
  logic                  found_r;
  logic [SLOT_IDX_W-1:0] slot_r;
  logic                  open_r;
  logic [   OCTET_W-1:0] max_r;
  logic                  win_bad_r;
  logic                  hold_found_r;
  logic [SLOT_IDX_W-1:0] hold_slot_r;
  logic                  hold_open_r;
  logic [   OCTET_W-1:0] hold_max_r;
  logic                  hold_bad_r;

  always_ff @(posedge i_clk) begin
    hold_found_r <= win_found;
    hold_slot_r <= win_slot;
    hold_open_r <= win_found ? i_win_state[win_slot][B_OPEN] : i_win_before[win_oldest][B_OPEN];
    hold_max_r <= win_found ? i_win_octet_max[win_slot] : '0;
    hold_bad_r <= i_win_uncorr;
    found_r <= hold_found_r;
    slot_r <= hold_slot_r;
    open_r <= hold_open_r;
    max_r <= hold_max_r;
    win_bad_r <= hold_bad_r;
  end

  // REFERENCE DECISION
  // The count of every gate and slot as a one-op-at-a-time reference holds
  // it after each decision, and the result the reference gives. A slot
  // rewritten by the engine starts again at zero for every later decision.
  logic      [   OCTET_W-1:0] model         [          GATES] [SLOTS];
  logic      [GATE_IDX_W-1:0] dec_gate;
  logic      [   OCTET_W-1:0] dec_count;
  logic      [     OCTET_W:0] dec_sum;
  logic                       dec_latched;
  logic      [     OCTET_W:0] dec_room;
  logic                       dec_over;
  gate_res_t                  want;
  logic                       want_count_wr;
  gate_res_t                  want_r        [AT_DEC+1:RETIRE];

  assign dec_gate = age_gate_r[AT_DEC];
  assign dec_count = model[dec_gate][slot_r];
  assign dec_sum = {1'b0, dec_count} + (OCTET_W + 1)'(age_len_r[AT_DEC]);
  assign dec_latched = inv_rx_latched[dec_gate] || octets_latched[dec_gate];
  // Count plus length above the maximum, written as count above the room left
  assign dec_room = {1'b0, max_r} - (OCTET_W + 1)'(age_len_r[AT_DEC]);
  assign dec_over = (max_r != '0) && (dec_room[OCTET_W] || ({1'b0, dec_count} > dec_room));

  always_comb begin
    want = '0;
    want.pass = 1'b1;
    want.reason = REASON_NONE;
    want_count_wr = 1'b0;
    if (age_decide_r[AT_DEC]) begin
      if (win_bad_r) begin
        want.pass = 1'b0;
        want.reason = REASON_ECC;
        want.ecc_err = 1'b1;
      end else if (dec_latched) begin
        want.pass   = 1'b0;
        want.reason = REASON_GATE_LATCH;
      end else if (!open_r) begin
        want.pass   = 1'b0;
        want.reason = REASON_GATE_CLOSED;
      end else if (dec_over) begin
        want.pass   = 1'b0;
        want.reason = REASON_OCTETS;
      end else begin
        want_count_wr = found_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (init_busy && (32'(init_idx) < GATES)) begin
      for (int s = 0; s < SLOTS; s++) begin
        model[GATE_IDX_W'(init_idx)][s] <= '0;
      end
    end
    if (rst_n && want_count_wr) begin
      model[dec_gate][slot_r] <= dec_sum[OCTET_W] ? '1 : dec_sum[OCTET_W-1:0];
    end
    if (rst_n && i_push) begin
      model[i_push_gate][push_slot] <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    want_r[AT_DEC+1] <= want;
    for (int a = AT_DEC + 2; a <= RETIRE; a++) begin
      want_r[a] <= want_r[a-1];
    end
  end

  // COUNTS LEFT BY EACH OP
  // What the unit wrote for every gate and slot, taken from the count RAM
  // write port. Each op checks the count it used against this one cycle
  // after its decision, when every older op has written. A slot rewrite
  // lands between the decisions of its own cycle and the next, so it is
  // applied here one cycle late, after the write of the op decided with it.
  logic                   cnt_we;
  logic [ GATE_IDX_W-1:0] cnt_waddr;
  logic [(8*COUNT_W)-1:0] cnt_wdata;
  logic [(8*COUNT_W)-1:0] cnt_wmask;
  logic [    OCTET_W-1:0] used_count;
  logic [    OCTET_W-1:0] left           [GATES][SLOTS];
  logic [    OCTET_W-1:0] got_count_r;
  logic                   wr_found_r;
  logic [ SLOT_IDX_W-1:0] wr_slot_r;
  logic                   push_r;
  logic [ GATE_IDX_W-1:0] push_gate_r;
  logic [ SLOT_IDX_W-1:0] push_slot_r;
  logic                   init_wr;
  logic                   own_write;
  logic                   wrote_own_slot;
  logic                   count_ok;

  // Probes: the count the decision uses and the RAM write port
  assign used_count = u_dut.count;
  assign cnt_we = u_dut.u_cnt_ram.i_we;
  assign cnt_waddr = u_dut.u_cnt_ram.i_waddr;
  assign cnt_wdata = u_dut.u_cnt_ram.i_wdata;
  assign cnt_wmask = u_dut.u_cnt_ram.i_wmask;

  assign init_wr = init_busy && (32'(init_idx) < GATES);

  always_ff @(posedge i_clk) begin
    got_count_r <= used_count;
    wr_found_r <= found_r;
    wr_slot_r <= slot_r;
    push_r <= rst_n && i_push;
    push_gate_r <= i_push_gate;
    push_slot_r <= push_slot;
  end

  assign own_write = age_decide_r[AT_WR] && wr_found_r;
  assign wrote_own_slot = (cnt_waddr == age_gate_r[AT_WR])
      && (cnt_wmask == ((8 * COUNT_W)'({COUNT_W{1'b1}}) << (COUNT_W * wr_slot_r)));
  // With FV_SAMPLED the proof compares the two lowest, the middle and the
  // top bit of a count, which moves as one vector through the RAM and the
  // forwarding. The written counts are free there, so any wrong source shows.
  function automatic logic same(logic [OCTET_W-1:0] a, logic [OCTET_W-1:0] b);
`ifdef FV_SAMPLED
    return {a[0], a[1], a[OCTET_W/2], a[OCTET_W-1]} == {b[0], b[1], b[OCTET_W/2], b[OCTET_W-1]};
`else
    return a == b;
`endif
  endfunction

  assign count_ok = same(got_count_r, left[age_gate_r[AT_WR]][wr_slot_r]);

  // A scrub write-back of a corrected slot must leave the RAM as it is. The
  // RAM copy differs from the counts above only in slots the engine rewrote,
  // which the unit masks with its fresh flags.
  logic [   OCTET_W-1:0] in_ram    [GATES][SLOTS];
  logic                  fix_write;
  logic [SLOT_IDX_W-1:0] fix_slot;
  logic                  fix_keeps;

  assign fix_write = u_dut.u_cnt_scrub.o_we;
  assign fix_slot = u_dut.u_cnt_scrub.o_slot;
  assign fix_keeps = (cnt_wmask == ((8 * COUNT_W)'({COUNT_W{1'b1}}) << (COUNT_W * fix_slot)))
      && same(
      OCTET_W'(cnt_wdata >> (COUNT_W * fix_slot)), in_ram[cnt_waddr][fix_slot]
  );

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      for (int s = 0; s < SLOTS; s++) begin
        left[GATE_IDX_W'(init_idx)][s]   <= '0;
        in_ram[GATE_IDX_W'(init_idx)][s] <= '0;
      end
    end
    if (rst_n && cnt_we && !init_wr && !fix_write) begin
      left[age_gate_r[AT_WR]][wr_slot_r]   <= OCTET_W'(cnt_wdata >> (COUNT_W * wr_slot_r));
      in_ram[age_gate_r[AT_WR]][wr_slot_r] <= OCTET_W'(cnt_wdata >> (COUNT_W * wr_slot_r));
    end
    if (rst_n && push_r) begin
      left[push_gate_r][push_slot_r] <= '0;
    end
  end

  // CHECK TERMS
  logic result_ok;
  logic stray_write;
  logic forwarded;  // a decision on the slot the previous decision is writing

  assign forwarded = cnt_we && !init_wr && age_decide_r[AT_DEC] && found_r
      && (dec_gate == age_gate_r[AT_WR]) && (slot_r == wr_slot_r);

  assign stray_write = cnt_we && !init_wr && !fix_write && !(own_write && wrote_own_slot);

  assign result_ok = !age_decide_r[RETIRE] || ((res.pass == want_r[RETIRE].pass)
      && (res.reason == want_r[RETIRE].reason) && (res.ecc_err == want_r[RETIRE].ecc_err));

`ifdef FORMAL
  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      f_no_stray_write : assert (!stray_write);
      // Left out of the unbounded task, where PDR does not close them
`ifndef FV_NO_DATA
      f_scrub_keeps : assert (!(cnt_we && !init_wr && fix_write) || fix_keeps);
      f_count_from_last : assert (!own_write || count_ok);
`endif
`ifdef FV_RESULT
      f_octet_result : assert (result_ok);
`endif
    end
  end

  // COVERS
  always_comb begin
    if (rst_n) begin
      c_octets_drop :
      cover (age_decide_r[RETIRE] && (res.reason == REASON_OCTETS) && age_decide_r[RETIRE-1]);
      c_back_to_back : cover (forwarded);
      c_scrub_write : cover (cnt_we && !init_wr && fix_write);
    end
  end
`else
  // CONCURRENT FORM
  a_count_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) own_write |-> count_ok);
  a_no_stray_write :
  assert property (@(posedge i_clk) disable iff (!rst_n) !stray_write);
  a_scrub_keeps :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (cnt_we && !init_wr && fix_write) |-> fix_keeps);
  a_octet_result :
  assert property (@(posedge i_clk) disable iff (!rst_n) result_ok);
`endif

endmodule
