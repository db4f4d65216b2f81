// Formal wrapper of the gate decision against a shadow of every interval octet count.
`include "fv_common.svh"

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
    input logic     [SLOT_IDX_W-1:0] i_push_slot,
    input logic                      i_push_flush,
    input logic     [     GATES-1:0] i_cfg_bad
);

  localparam int unsigned B_OPEN = 4;  // open bit of a window slot state
  localparam int unsigned COUNT_W = OCTET_W + ecc_code_w(OCTET_W);  // one slot of a count row
  localparam int unsigned RETIRE = ST_GATE_OUT - ST_FLT_OUT;  // op age at the gate result

  // Age of an op at the window data, the count RAM data, the decision and
  // its count write. The RAM read is issued at age 2, and a count written
  // at age 2 or before reaches the op through the RAM.
  localparam int unsigned AT_WIN = 3;
  localparam int unsigned AT_RAM = 4;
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
  logic rst_n;

  `FV_RESET_FIRST(rst_n, i_rst_n)

  // OPS
  `FV_OP_ISSUE(GATES, RETIRE)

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
      .i_push_flush    (i_push_flush),
      .i_cfg_bad       (i_cfg_bad),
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
  logic [GATE_IDX_W-1:0] age_gate_r  [ 1:AT_WR];
  logic [    TIME_W-1:0] age_time_r  [1:AT_WIN];
  logic [     LEN_W-1:0] age_len_r   [1:AT_DEC];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int a = 1; a <= RETIRE; a++) begin
        age_decide_r[a] <= 1'b0;
      end
    end else begin
      age_decide_r[1] <= decides;
      for (int a = 2; a <= RETIRE; a++) begin
        age_decide_r[a] <= age_decide_r[a-1];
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

  // ENGINE WRITES
  // A rewrite restarts the counts of the ops that read the window in its
  // cycle or later. The first of them decides AT_DEC cycles after it, so
  // the reference applies the rewrite at the end of the cycle before.
  localparam int unsigned AT_FRESH = AT_DEC - 1;

  typedef struct packed {
    logic                  valid;
    logic                  flush;
    logic [GATE_IDX_W-1:0] gate;
    logic [SLOT_IDX_W-1:0] slot;
  } push_t;

  push_t push_in;
  push_t push_q[1:AT_FRESH+1];

  always_comb begin
    push_in.valid = rst_n && i_push;
    push_in.flush = i_push_flush;
    push_in.gate  = i_push_gate;
    push_in.slot  = push_slot;
  end

  always_ff @(posedge i_clk) begin
    push_q[1] <= push_in;
    for (int k = 2; k <= AT_FRESH + 1; k++) begin
      push_q[k] <= push_q[k-1];
    end
  end

  // REFERENCE DECISION
  // The count of every gate and slot as a one-op-at-a-time reference holds
  // it after each decision, and the result the reference gives. A slot
  // rewritten by the engine, every slot of a flushed gate and a count read
  // as uncorrectable start again at zero. A frame dropped for a bad window
  // or configuration leaves its count alone.
  logic [OCTET_W-1:0] model[GATES][SLOTS];
  logic [GATE_IDX_W-1:0] dec_gate;
  logic [OCTET_W-1:0] dec_count;
  logic [OCTET_W:0] dec_sum;
  logic dec_latched;
  logic [OCTET_W:0] dec_room;
  logic dec_over;
  gate_res_t want;
  logic want_count_wr;
  logic want_count_zero;
  logic ecc_drop;
  logic taken_lost;
  logic zero_back;  // scrub write-back of a lost count
  logic [GATE_IDX_W-1:0] zero_gate;
  logic [SLOT_IDX_W-1:0] zero_slot;
  gate_res_t want_r[AT_DEC+1:RETIRE];

  assign dec_gate = age_gate_r[AT_DEC];
  assign dec_count = taken_lost ? '0 : model[dec_gate][slot_r];
  assign ecc_drop = win_bad_r || i_cfg_bad[dec_gate];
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
    want_count_zero = age_decide_r[AT_DEC] && taken_lost && !ecc_drop;
    if (age_decide_r[AT_DEC]) begin
      if (ecc_drop) begin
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
    if (rst_n && zero_back) begin
      model[zero_gate][zero_slot] <= '0;
    end
    if (rst_n && want_count_wr) begin
      model[dec_gate][slot_r] <= dec_sum[OCTET_W] ? '1 : dec_sum[OCTET_W-1:0];
    end else if (rst_n && want_count_zero) begin
      model[dec_gate][slot_r] <= '0;
    end
    if (rst_n && push_q[AT_FRESH].valid) begin
      model[push_q[AT_FRESH].gate][push_q[AT_FRESH].slot] <= '0;
    end
    if (rst_n && push_q[AT_FRESH].valid && push_q[AT_FRESH].flush) begin
      for (int s = 0; s < SLOTS; s++) begin
        model[push_q[AT_FRESH].gate][s] <= '0;
      end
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
  // restarts the counts from the first op that read the window in its
  // cycle, so it is applied here one cycle after the reference above, after
  // the write of the op decided with that one.
  logic                       cnt_we;
  logic [     GATE_IDX_W-1:0] cnt_waddr;
  logic [(SLOTS*COUNT_W)-1:0] cnt_wdata;
  logic [(SLOTS*COUNT_W)-1:0] cnt_wmask;
  logic [        OCTET_W-1:0] used_count;
  logic [        OCTET_W-1:0] left            [   GATES] [SLOTS];
  logic [        OCTET_W-1:0] got_count_r;
  logic                       wr_found_r;
  logic [     SLOT_IDX_W-1:0] wr_slot_r;
  logic                       lost_wr_r;
  logic                       init_wr;
  logic                       own_write;
  logic                       wrote_own_slot;
  logic                       count_ok;

  // COUNT RAM READS
  // Slots that the decoders found uncorrectable in the row an op read. A
  // decision takes such a count as zero unless a decision wrote the slot
  // after the read, which the unit forwards instead. The n-th scrub op
  // after reset reads gate n mod GATES, slot (n / GATES) mod SLOTS.
  logic [          SLOTS-1:0] ram_lost;
  logic [          SLOTS-1:0] lost_r;
  logic                       dec_write;
  logic                       dec_write_r     [     1:2];
  logic [     GATE_IDX_W-1:0] dec_write_gate_r[     1:2];
  logic [     SLOT_IDX_W-1:0] dec_write_slot_r[     1:2];
  logic                       written_since;
  logic [     GATE_IDX_W-1:0] scrub_gate_r;
  logic [     SLOT_IDX_W-1:0] scrub_slot_r;
  logic                       age_scrub_r     [1:AT_RAM];
  logic [     GATE_IDX_W-1:0] age_scrub_gate_r[1:AT_RAM];
  logic [     SLOT_IDX_W-1:0] age_scrub_slot_r[1:AT_RAM];

  assign ram_lost = u_dut.cnt_uncorr;

  always_ff @(posedge i_clk) begin
    lost_r <= ram_lost;
    dec_write_r[1] <= dec_write;
    dec_write_gate_r[1] <= age_gate_r[AT_WR];
    dec_write_slot_r[1] <= wr_slot_r;
    dec_write_r[2] <= dec_write_r[1];
    dec_write_gate_r[2] <= dec_write_gate_r[1];
    dec_write_slot_r[2] <= dec_write_slot_r[1];
  end

  always_comb begin
    written_since = dec_write && (age_gate_r[AT_WR] == dec_gate) && (wr_slot_r == slot_r);
    for (int k = 1; k <= 2; k++) begin
      written_since |= dec_write_r[k] && (dec_write_gate_r[k] == dec_gate)
          && (dec_write_slot_r[k] == slot_r);
    end
  end

  assign taken_lost = found_r && lost_r[slot_r] && !written_since;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      scrub_gate_r <= '0;
      scrub_slot_r <= '0;
      for (int a = 1; a <= AT_RAM; a++) begin
        age_scrub_r[a] <= 1'b0;
      end
    end else begin
      if (issue && (i_op.kind == OP_SCRUB)) begin
        if (32'(scrub_gate_r) == GATES - 1) begin
          scrub_gate_r <= '0;
          scrub_slot_r <= (32'(scrub_slot_r) == SLOTS - 1) ? '0 : scrub_slot_r + 1'b1;
        end else begin
          scrub_gate_r <= scrub_gate_r + 1'b1;
        end
      end
      age_scrub_r[1] <= issue && (i_op.kind == OP_SCRUB);
      for (int a = 2; a <= AT_RAM; a++) begin
        age_scrub_r[a] <= age_scrub_r[a-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    age_scrub_gate_r[1] <= scrub_gate_r;
    age_scrub_slot_r[1] <= scrub_slot_r;
    for (int a = 2; a <= AT_RAM; a++) begin
      age_scrub_gate_r[a] <= age_scrub_gate_r[a-1];
      age_scrub_slot_r[a] <= age_scrub_slot_r[a-1];
    end
  end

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
    lost_wr_r <= taken_lost;
  end

  assign own_write = age_decide_r[AT_WR] && wr_found_r;
  assign wrote_own_slot = (cnt_waddr == age_gate_r[AT_WR])
      && (cnt_wmask == ((SLOTS * COUNT_W)'({COUNT_W{1'b1}}) << (COUNT_W * wr_slot_r)));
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

  assign count_ok = same(got_count_r, lost_wr_r ? '0 : left[age_gate_r[AT_WR]][wr_slot_r]);

  // A scrub write-back of a corrected slot must leave the RAM as it is, and
  // one of a slot that the scrub read found uncorrectable writes zero. The
  // RAM copy differs from the counts above only in slots the engine rewrote,
  // which the unit masks with its fresh flags.
  logic [   OCTET_W-1:0] in_ram    [GATES][SLOTS];
  logic                  zero_ok   [GATES][SLOTS];
  logic [   OCTET_W-1:0] fix_data;
  logic                  fix_write;
  logic [SLOT_IDX_W-1:0] fix_slot;
  logic                  fix_keeps;

  assign fix_write = u_dut.u_cnt_scrub.o_we;
  assign fix_slot = u_dut.u_cnt_scrub.o_slot;
  assign fix_data = OCTET_W'(cnt_wdata >> (COUNT_W * fix_slot));
  assign fix_keeps = (cnt_wmask == ((SLOTS * COUNT_W)'({COUNT_W{1'b1}}) << (COUNT_W * fix_slot)))
      && (same(
      fix_data, in_ram[cnt_waddr][fix_slot]
  ) || (zero_ok[cnt_waddr][fix_slot] && (fix_data == '0)));
  assign dec_write = rst_n && cnt_we && !init_wr && !fix_write;
  assign zero_back = cnt_we && !init_wr && fix_write && (fix_data == '0);
  assign zero_gate = cnt_waddr;
  assign zero_slot = fix_slot;

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      for (int s = 0; s < SLOTS; s++) begin
        left[GATE_IDX_W'(init_idx)][s]    <= '0;
        in_ram[GATE_IDX_W'(init_idx)][s]  <= '0;
        zero_ok[GATE_IDX_W'(init_idx)][s] <= 1'b0;
      end
    end
    if (dec_write) begin
      left[age_gate_r[AT_WR]][wr_slot_r]    <= OCTET_W'(cnt_wdata >> (COUNT_W * wr_slot_r));
      in_ram[age_gate_r[AT_WR]][wr_slot_r]  <= OCTET_W'(cnt_wdata >> (COUNT_W * wr_slot_r));
      zero_ok[age_gate_r[AT_WR]][wr_slot_r] <= 1'b0;
    end
    // A zero written back restarts the run. Any other write-back equals the
    // RAM copy, which the count above already holds or masks.
    if (rst_n && cnt_we && !init_wr && fix_write) begin
      in_ram[cnt_waddr][fix_slot]  <= fix_data;
      zero_ok[cnt_waddr][fix_slot] <= 1'b0;
      if (fix_data == '0) begin
        left[cnt_waddr][fix_slot] <= '0;
      end
    end
    if (rst_n && age_scrub_r[AT_RAM] && ram_lost[age_scrub_slot_r[AT_RAM]]) begin
      zero_ok[age_scrub_gate_r[AT_RAM]][age_scrub_slot_r[AT_RAM]] <= 1'b1;
    end
    if (rst_n && push_q[AT_FRESH+1].valid) begin
      left[push_q[AT_FRESH+1].gate][push_q[AT_FRESH+1].slot] <= '0;
    end
    if (rst_n && push_q[AT_FRESH+1].valid && push_q[AT_FRESH+1].flush) begin
      for (int s = 0; s < SLOTS; s++) begin
        left[push_q[AT_FRESH+1].gate][s] <= '0;
      end
    end
  end

  // OPS IN THE UNIT
  // Stage ST_FLT_OUT + a of the unit holds the op of age a
  logic                  dut_decide[ 1:AT_WR];
  logic [GATE_IDX_W-1:0] dut_gate  [ 1:AT_WR];
  logic [    TIME_W-1:0] dut_time  [1:AT_WIN];
  logic                  pipe_ok;
  logic                  select_ok;
  logic                  write_ok;

  for (genvar a = 1; a <= AT_WR; a++) begin : g_dut_age
    assign dut_decide[a] = u_dut.pipe_r[ST_FLT_OUT+a].decide;
    assign dut_gate[a]   = u_dut.pipe_r[ST_FLT_OUT+a].gate;
  end

  for (genvar a = 1; a <= AT_WIN; a++) begin : g_dut_time
    assign dut_time[a] = u_dut.pipe_r[ST_FLT_OUT+a].t;
  end

  always_comb begin
    pipe_ok = 1'b1;
    for (int a = 1; a <= AT_WR; a++) begin
      pipe_ok &= (dut_decide[a] == age_decide_r[a]);
      pipe_ok &= !age_decide_r[a] || (dut_gate[a] == age_gate_r[a]);
    end
    for (int a = 1; a <= AT_WIN; a++) begin
      pipe_ok &= !age_decide_r[a] || (dut_time[a] == age_time_r[a]);
    end
  end

  assign select_ok = (!age_decide_r[AT_RAM]
      || ((u_dut.sel_found == hold_found_r) && (u_dut.sel_slot == hold_slot_r)))
      && (!age_decide_r[AT_DEC] || ((u_dut.found_r == found_r) && (u_dut.slot_r == slot_r)));

  assign write_ok = !u_dut.hist_r[1].valid || (age_decide_r[AT_WR] && wr_found_r
      && (u_dut.hist_r[1].gate == age_gate_r[AT_WR]) && (u_dut.hist_r[1].slot == wr_slot_r));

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
  // PERSISTENT UPSETS
  // The decoders' lost inputs are free on every read. A slot once read as
  // lost stays lost until it is written, as a double-bit RAM error does, so
  // a later read of it cannot return the old count. A read sees the writes
  // of its issue cycle, two cycles before its data, so a write clears the
  // upset one cycle late. A write between issue and data clears it after
  // that read has set it.
  logic                  rd_valid;
  logic [GATE_IDX_W-1:0] rd_gate;
  logic                  upset_r     [GATES][SLOTS];
  logic                  fix_write_r;
  logic [GATE_IDX_W-1:0] fix_gate_r;
  logic [SLOT_IDX_W-1:0] fix_slot_r;

  assign rd_valid = age_decide_r[AT_RAM] || age_scrub_r[AT_RAM];
  assign rd_gate  = age_scrub_r[AT_RAM] ? age_scrub_gate_r[AT_RAM] : age_gate_r[AT_RAM];

  always_ff @(posedge i_clk) begin
    fix_write_r <= rst_n && cnt_we && !init_wr && fix_write;
    fix_gate_r  <= cnt_waddr;
    fix_slot_r  <= fix_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int g = 0; g < GATES; g++) begin
        for (int s = 0; s < SLOTS; s++) begin
          upset_r[g][s] <= 1'b0;
        end
      end
    end else begin
      if (rd_valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (ram_lost[s]) begin
            upset_r[rd_gate][s] <= 1'b1;
          end
        end
      end
      if (init_wr) begin
        for (int s = 0; s < SLOTS; s++) begin
          upset_r[GATE_IDX_W'(init_idx)][s] <= 1'b0;
        end
      end
      if (dec_write_r[1]) begin
        upset_r[dec_write_gate_r[1]][dec_write_slot_r[1]] <= 1'b0;
      end
      if (fix_write_r) begin
        upset_r[fix_gate_r][fix_slot_r] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && rd_valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (upset_r[rd_gate][s]) begin
          assume (ram_lost[s]);
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      f_no_stray_write : assert (!stray_write);
      // Lemmas of the unbounded task
      f_pipe_state : assert (pipe_ok);
      f_select_state : assert (select_ok);
      f_write_state : assert (write_ok);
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
      c_lost_count : cover (age_decide_r[AT_DEC] && taken_lost && !ecc_drop);
      c_scrub_zero :
      cover (cnt_we && !init_wr && fix_write && (fix_data == '0)
          && (in_ram[cnt_waddr][fix_slot] != '0));
    end
  end
`else
  // CONCURRENT FORM
  a_count_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) own_write |-> count_ok);
  a_no_stray_write :
  assert property (@(posedge i_clk) disable iff (!rst_n) !stray_write);
  a_pipe_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) pipe_ok);
  a_select_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) select_ok);
  a_write_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) write_ok);
  a_scrub_keeps :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (cnt_we && !init_wr && fix_write) |-> fix_keeps);
  a_octet_result :
  assert property (@(posedge i_clk) disable iff (!rst_n) result_ok);
`endif

endmodule
