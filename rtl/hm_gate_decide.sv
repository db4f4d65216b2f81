// Gate decision of the pipeline: window resolve, interval octet count and closed latches.
module hm_gate_decide
  import hm_pkg::*;
  import hm_gate_pkg::*;
#(
    parameter int unsigned GATES = NUM_GATES,
    localparam int unsigned GATE_IDX_W = (GATES > 1) ? $clog2(GATES) : 1,
    localparam int unsigned SLOTS = WIN_SLOTS,
    localparam int unsigned SLOT_IDX_W = WIN_SLOT_IDX_W,
    localparam int unsigned STATE_W = 7
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_busy,
    input logic [INDEX_W-1:0] i_init_idx,

    // Only some fields of the op, filter result and command are read
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t      i_op,
    input flt_res_t i_flt,
    input cmd_t     i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // Window read
    output logic                  o_win_read,
    output logic [GATE_IDX_W-1:0] o_win_gate,
    input  logic [    TIME_W-1:0] i_win_time     [SLOTS],
    input  logic [   STATE_W-1:0] i_win_state    [SLOTS],
    input  logic [   OCTET_W-1:0] i_win_octet_max[SLOTS],
    input  logic [   STATE_W-1:0] i_win_before   [SLOTS],
    input  logic [SLOT_IDX_W-1:0] i_win_oldest,
    input  logic                  i_win_corr,
    input  logic                  i_win_uncorr,

    // Window scrub read
    output logic                  o_win_scrub,
    output logic [GATE_IDX_W-1:0] o_win_scrub_gate,
    output logic [SLOT_IDX_W-1:0] o_win_scrub_slot,

    // Slot rewritten by the engine: its run starts afresh
    input logic                  i_push,
    input logic [GATE_IDX_W-1:0] i_push_gate,
    input logic [SLOT_IDX_W-1:0] i_push_slot,
    input logic                  i_push_flush,

    // Gates with an uncorrectable configuration half
    input logic [GATES-1:0] i_cfg_bad,

    output gate_res_t             o_gate,
    output cmd_rsp_t              o_rsp,
    output ecc_rep_t              o_ecc,
    output logic                  o_evt_latch,
    output logic      [GATES-1:0] o_inv_rx_latched,
    output logic      [GATES-1:0] o_octets_latched
);

  // STAGES
  localparam int unsigned S_IN = ST_FLT_OUT;  // window read issued
  localparam int unsigned S_CNT = S_IN + 2;  // counter read issued
  localparam int unsigned S_WIN = S_IN + 3;  // window row decoded
  localparam int unsigned S_SEL = S_IN + 4;  // boundary compares done
  localparam int unsigned S_DEC = S_IN + 5;  // slot selected, counters decoded
  localparam int unsigned S_OUT = ST_GATE_OUT;
  localparam int unsigned FWD_DEPTH = S_DEC - S_CNT;

  // Slot state bits
  localparam int unsigned B_INV_EN = 6;
  localparam int unsigned B_OCT_EN = 5;
  localparam int unsigned B_OPEN = 4;
  localparam int unsigned B_IPV_VALID = 3;

  // COUNTER ROW LAYOUT
  localparam int unsigned COUNT_CODE_W = ecc_code_w(OCTET_W);
  localparam int unsigned COUNT_W = OCTET_W + COUNT_CODE_W;
  localparam int unsigned COUNT_ROW_W = SLOTS * COUNT_W;

  typedef struct packed {
    logic                  decide;
    logic                  clear;
    logic                  scrub;
    logic [SLOT_IDX_W-1:0] slot;
    logic [GATE_IDX_W-1:0] gate;
    logic [TIME_W-1:0]     t;
    logic [LEN_W-1:0]      length;
  } pipe_t;

  typedef struct packed {
    logic                  valid;
    logic [GATE_IDX_W-1:0] gate;
    logic [SLOT_IDX_W-1:0] slot;
    logic [OCTET_W-1:0]    count;
  } count_wr_t;

  pipe_t                  pipe_in;
  pipe_t                  pipe_r       [S_IN+1:S_OUT-1];
  logic  [GATE_IDX_W-1:0] scrub_gate_r;
  logic  [SLOT_IDX_W-1:0] scrub_slot_r;

  // STAGE IN: classify the op, read the window
  // Only descriptors that passed the filter stage reach the gate. A gate
  // number beyond the configured gates is treated as no gate.
  always_comb begin
    pipe_in.decide = i_op.valid && (i_op.kind == OP_DESC) && !i_op.malformed
        && i_flt.gate_valid && !i_flt.sdu_fail && !i_flt.blocked && !i_flt.ecc_err
        && (32'(i_flt.gate_id) < GATES);
    pipe_in.clear = i_op.valid && (i_op.kind == OP_HOST) && (i_cmd.op == CMD_CLEAR)
        && (i_cmd.tbl == TBL_GATE_ST);
    pipe_in.scrub = i_op.valid && (i_op.kind == OP_SCRUB);
    pipe_in.slot = scrub_slot_r;
    pipe_in.gate = GATE_IDX_W'(i_flt.gate_id);
    pipe_in.t = i_op.in_range ? i_op.time_ns : i_op.local_ns;
    pipe_in.length = i_op.length;
  end

  assign o_win_read = pipe_in.decide;
  assign o_win_gate = pipe_in.gate;

  // SCRUB POINTER
  // Every scrub op of the pipeline checks the next slot of the window and
  // of the counters, gate by gate and then slot by slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_gate_r <= '0;
      scrub_slot_r <= '0;
    end else if (pipe_in.scrub) begin
      if (32'(scrub_gate_r) == GATES - 1) begin
        scrub_gate_r <= '0;
        scrub_slot_r <= slot_after(scrub_slot_r);
      end else begin
        scrub_gate_r <= scrub_gate_r + 1'b1;
      end
    end
  end

  assign o_win_scrub = pipe_in.scrub;
  assign o_win_scrub_gate = scrub_gate_r;
  assign o_win_scrub_slot = scrub_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_IN + 1; s < S_OUT; s++) begin
        pipe_r[s].decide <= 1'b0;
        pipe_r[s].clear  <= 1'b0;
        pipe_r[s].scrub  <= 1'b0;
      end
    end else begin
      pipe_r[S_IN+1].decide <= pipe_in.decide;
      pipe_r[S_IN+1].clear  <= pipe_in.clear;
      pipe_r[S_IN+1].scrub  <= pipe_in.scrub;
      for (int s = S_IN + 2; s < S_OUT; s++) begin
        pipe_r[s].decide <= pipe_r[s-1].decide;
        pipe_r[s].clear  <= pipe_r[s-1].clear;
        pipe_r[s].scrub  <= pipe_r[s-1].scrub;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_r[S_IN+1].gate <= pipe_in.scrub ? scrub_gate_r : pipe_in.gate;
    pipe_r[S_IN+1].slot <= pipe_in.slot;
    pipe_r[S_IN+1].t <= pipe_in.t;
    pipe_r[S_IN+1].length <= pipe_in.length;
    for (int s = S_IN + 2; s < S_OUT; s++) begin
      pipe_r[s].gate <= pipe_r[s-1].gate;
      pipe_r[s].slot <= pipe_r[s-1].slot;
      pipe_r[s].t <= pipe_r[s-1].t;
      pipe_r[s].length <= pipe_r[s-1].length;
    end
  end

  // STAGE WIN: signed compare of t against every boundary
  logic [     SLOTS-1:0] at_or_after;
  logic [     SLOTS-1:0] at_or_after_r;
  logic [    TIME_W-1:0] sel_time_diff   [      SLOTS];
  logic [   STATE_W-1:0] slot_state_r    [      SLOTS];
  logic [   OCTET_W-1:0] slot_octet_max_r[      SLOTS];
  logic [     SLOTS-1:0] oldest_hot;
  logic [   STATE_W-1:0] oldest_before;
  logic [   STATE_W-1:0] before_r;
  logic [SLOT_IDX_W-1:0] oldest_r;
  logic                  win_corr_r;
  logic                  win_uncorr_r    [S_SEL:S_DEC];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      sel_time_diff[s] = pipe_r[S_WIN].t - i_win_time[s];
      at_or_after[s]   = !sel_time_diff[s][TIME_W-1];
    end
  end

  // Slot indexes have spare codes above SLOTS - 1, so every read by index
  // goes through a one-hot select, and a spare code reads zero.
  always_comb begin
    oldest_before = '0;
    for (int s = 0; s < SLOTS; s++) begin
      oldest_hot[s] = i_win_oldest == SLOT_IDX_W'(s);
      oldest_before = oldest_before | (i_win_before[s] & {STATE_W{oldest_hot[s]}});
    end
  end

  always_ff @(posedge i_clk) begin
    at_or_after_r <= at_or_after;
    for (int s = 0; s < SLOTS; s++) begin
      slot_state_r[s] <= i_win_state[s];
      slot_octet_max_r[s] <= i_win_octet_max[s];
    end
    before_r <= oldest_before;
    oldest_r <= i_win_oldest;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_corr_r <= 1'b0;
      win_uncorr_r[S_SEL] <= 1'b0;
      win_uncorr_r[S_DEC] <= 1'b0;
    end else begin
      win_corr_r <= pipe_r[S_WIN].decide && i_win_corr;
      win_uncorr_r[S_SEL] <= pipe_r[S_WIN].decide && i_win_uncorr;
      win_uncorr_r[S_DEC] <= win_uncorr_r[S_SEL];
    end
  end

  // STAGE SEL: latest boundary at or before t
  // The ring runs from the oldest slot to the top and on from slot 0, so a
  // match below the oldest slot is newer than every match at or above it.
  // Slots left behind by a step may hold later times; they sit at the old
  // end of the ring and lose to any newer match.
  logic [     SLOTS-1:0] match_wrapped;  // below the oldest slot
  logic [     SLOTS-1:0] match_upper;
  logic                  sel_found;
  logic [SLOT_IDX_W-1:0] sel_slot;
  logic [     SLOTS-1:0] sel_hot;
  logic [   STATE_W-1:0] sel_state;
  logic                  found_r;
  logic [SLOT_IDX_W-1:0] slot_r;
  logic [     SLOTS-1:0] slot_hot_r;
  logic [   STATE_W-1:0] state_r;
  logic                  limited_r;  // the run has an octet maximum
  logic [     OCTET_W:0] room_r;  // octet maximum less the frame length
  logic [   OCTET_W-1:0] sel_octet_max;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      match_wrapped[s] = at_or_after_r[s] && (SLOT_IDX_W'(s) < oldest_r);
      match_upper[s]   = at_or_after_r[s] && (SLOT_IDX_W'(s) >= oldest_r);
    end
    sel_found = at_or_after_r != '0;
    sel_slot  = '0;
    sel_hot   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (match_upper[s]) begin
        sel_slot = SLOT_IDX_W'(s);
        sel_hot  = SLOTS'(1) << s;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (match_wrapped[s]) begin
        sel_slot = SLOT_IDX_W'(s);
        sel_hot  = SLOTS'(1) << s;
      end
    end
    sel_octet_max = '0;
    sel_state = '0;
    for (int s = 0; s < SLOTS; s++) begin
      sel_octet_max = sel_octet_max | (slot_octet_max_r[s] & {OCTET_W{sel_hot[s]}});
      sel_state = sel_state | (slot_state_r[s] & {STATE_W{sel_hot[s]}});
    end
  end

  always_ff @(posedge i_clk) begin
    found_r <= sel_found;
    slot_r <= sel_slot;
    slot_hot_r <= sel_hot;
    state_r <= sel_found ? sel_state : before_r;
    limited_r <= sel_octet_max != '0;
    room_r <= {1'b0, sel_octet_max} - (OCTET_W + 1)'(pipe_r[S_SEL].length);
  end

  // COUNTER RAM
  logic                         cnt_we;
  logic      [  GATE_IDX_W-1:0] cnt_waddr;
  logic      [ COUNT_ROW_W-1:0] cnt_wdata;
  logic      [ COUNT_ROW_W-1:0] cnt_wmask;
  logic      [ COUNT_ROW_W-1:0] cnt_rdata;
  logic      [COUNT_CODE_W-1:0] cnt_wcode;
  count_wr_t                    hist_r    [1:FWD_DEPTH];
  logic                         fix_we;
  logic      [  GATE_IDX_W-1:0] fix_gate;
  logic      [  SLOT_IDX_W-1:0] fix_slot;
  logic      [     OCTET_W-1:0] fix_count;
  logic      [COUNT_CODE_W-1:0] fix_code;

  hm_ecc_enc #(
      .DATA_W(OCTET_W)
  ) u_fix_enc (
      .i_data(fix_count),
      .o_code(fix_code)
  );

  hm_ecc_enc #(
      .DATA_W(OCTET_W)
  ) u_cnt_enc (
      .i_data(hist_r[1].count),
      .o_code(cnt_wcode)
  );

  always_comb begin
    if (i_init_busy) begin
      cnt_we = 32'(i_init_idx) < GATES;
      cnt_waddr = GATE_IDX_W'(i_init_idx);
      cnt_wdata = '0;
      cnt_wmask = '1;
    end else if (hist_r[1].valid) begin
      cnt_we = 1'b1;
      cnt_waddr = hist_r[1].gate;
      cnt_wdata = {SLOTS{cnt_wcode, hist_r[1].count}};
      cnt_wmask = COUNT_ROW_W'({COUNT_W{1'b1}}) << (COUNT_W * hist_r[1].slot);
    end else begin
      cnt_we = fix_we;
      cnt_waddr = fix_gate;
      cnt_wdata = {SLOTS{fix_code, fix_count}};
      cnt_wmask = COUNT_ROW_W'({COUNT_W{1'b1}}) << (COUNT_W * fix_slot);
    end
  end

  hm_ram_2p #(
      .DEPTH(GATES),
      .WIDTH(COUNT_ROW_W)
  ) u_cnt_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (pipe_r[S_CNT].decide || pipe_r[S_CNT].scrub),
      .i_raddr(pipe_r[S_CNT].gate),
      .o_rdata(cnt_rdata),
      .i_we   (cnt_we),
      .i_waddr(cnt_waddr),
      .i_wdata(cnt_wdata),
      .i_wmask(cnt_wmask)
  );

  logic [OCTET_W-1:0] cnt_dec      [SLOTS];
  logic [  SLOTS-1:0] cnt_corr;
  logic [  SLOTS-1:0] cnt_uncorr;
  logic [OCTET_W-1:0] cnt_r        [SLOTS];
  logic [  SLOTS-1:0] cnt_corr_r;
  logic [  SLOTS-1:0] cnt_uncorr_r;

  for (genvar s = 0; s < SLOTS; s++) begin : g_cnt_dec
    hm_ecc_dec #(
        .DATA_W(OCTET_W)
    ) u_dec (
        .i_data  (cnt_rdata[s*COUNT_W+:OCTET_W]),
        .i_code  (cnt_rdata[s*COUNT_W+OCTET_W+:COUNT_CODE_W]),
        .o_data  (cnt_dec[s]),
        .o_corr  (cnt_corr[s]),
        .o_uncorr(cnt_uncorr[s])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      cnt_r[s] <= cnt_dec[s];
    end
    cnt_corr_r   <= cnt_corr;
    cnt_uncorr_r <= cnt_uncorr;
  end

  // FRESH FLAGS
  // Set when the engine writes a slot and cleared by the first frame counted
  // in it, so a run never inherits the count of the slot's previous run.
  // A frame sees the window as it stood in its read cycle, so the flags of an
  // engine write are set for the frames that read in that cycle or later.
  // Earlier frames keep counting in the old run.
  localparam int unsigned FRESH_DELAY = S_DEC - S_IN - 1;

  typedef struct packed {
    logic                  valid;
    logic                  flush;
    logic [GATE_IDX_W-1:0] gate;
    logic [SLOT_IDX_W-1:0] slot;
  } push_t;

  logic [SLOTS-1:0] fresh_r[GATES];
  push_t push_held_r[1:FRESH_DELAY];
  push_t push_due;  // flags set at the end of this cycle

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= FRESH_DELAY; k++) begin
        push_held_r[k] <= '0;
      end
    end else begin
      push_held_r[1].valid <= i_push;
      push_held_r[1].flush <= i_push_flush;
      push_held_r[1].gate  <= i_push_gate;
      push_held_r[1].slot  <= i_push_slot;
      for (int k = 2; k <= FRESH_DELAY; k++) begin
        push_held_r[k] <= push_held_r[k-1];
      end
    end
  end

  assign push_due = push_held_r[FRESH_DELAY];

  // STAGE DEC: count, octet limit, latches
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_t                   dec;  // t is not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    fresh;
  logic      [OCTET_W-1:0] count_read;
  logic                    count_corr;
  logic                    count_uncorr;
  logic                    fwd_hit;
  logic      [OCTET_W-1:0] fwd_count;
  logic      [OCTET_W-1:0] count;
  logic                    count_bad;
  logic                    ecc_drop;
  logic      [  OCTET_W:0] count_sum;
  logic                    over;
  logic                    latched;
  gate_res_t               res_nxt;
  count_wr_t               wr_nxt;
  logic                    set_inv;
  logic                    set_oct;
  logic      [  GATES-1:0] inv_latch_r;
  logic      [  GATES-1:0] oct_latch_r;

  assign dec = pipe_r[S_DEC];
  always_comb begin
    count_read = '0;
    for (int s = 0; s < SLOTS; s++) begin
      count_read = count_read | (cnt_r[s] & {OCTET_W{slot_hot_r[s]}});
    end
  end

  assign fresh = |(fresh_r[dec.gate] & slot_hot_r);
  assign count_corr = |(cnt_corr_r & slot_hot_r);
  assign count_uncorr = |(cnt_uncorr_r & slot_hot_r);
  assign latched = inv_latch_r[dec.gate] || oct_latch_r[dec.gate];

  // Writes still in flight to the counter RAM, newest first
  always_comb begin
    fwd_hit   = 1'b0;
    fwd_count = '0;
    for (int k = FWD_DEPTH; k >= 1; k--) begin
      if (hist_r[k].valid && (hist_r[k].gate == dec.gate) && (hist_r[k].slot == slot_r)) begin
        fwd_hit   = 1'b1;
        fwd_count = hist_r[k].count;
      end
    end
  end

  always_comb begin
    if (fresh) begin
      count = '0;
      count_bad = 1'b0;
    end else if (fwd_hit) begin
      count = fwd_count;
      count_bad = 1'b0;
    end else begin
      count_bad = count_uncorr;
      count = count_bad ? '0 : count_read;
    end
    count_sum = {1'b0, count} + (OCTET_W + 1)'(dec.length);
    // The limit is compared against the room left for this frame, worked out
    // a stage earlier, to keep the add off the count recurrence.
    over = limited_r && (room_r[OCTET_W] || ({1'b0, count} > room_r));
  end

  assign ecc_drop = win_uncorr_r[S_DEC] || i_cfg_bad[dec.gate];

  // An uncorrectable count is taken as zero and written back by the frame,
  // also when the frame is dropped, so it is reported once
  always_comb begin
    res_nxt = '0;
    res_nxt.pass = 1'b1;
    res_nxt.reason = REASON_NONE;
    wr_nxt = '0;
    wr_nxt.gate = dec.gate;
    wr_nxt.slot = slot_r;
    wr_nxt.count = '0;
    set_inv = 1'b0;
    set_oct = 1'b0;
    if (dec.decide) begin
      wr_nxt.valid = found_r && count_bad && !ecc_drop;
      if (ecc_drop) begin
        res_nxt.pass = 1'b0;
        res_nxt.reason = REASON_ECC;
        res_nxt.ecc_err = 1'b1;
      end else if (latched) begin
        res_nxt.pass   = 1'b0;
        res_nxt.reason = REASON_GATE_LATCH;
      end else if (!state_r[B_OPEN]) begin
        res_nxt.pass = 1'b0;
        res_nxt.reason = REASON_GATE_CLOSED;
        set_inv = state_r[B_INV_EN];
      end else if (over) begin
        res_nxt.pass = 1'b0;
        res_nxt.reason = REASON_OCTETS;
        set_oct = state_r[B_OCT_EN];
      end else begin
        res_nxt.ipv_valid = state_r[B_IPV_VALID];
        res_nxt.ipv = state_r[B_IPV_VALID] ? state_r[2:0] : 3'd0;
        wr_nxt.valid = found_r;
        wr_nxt.count = count_sum[OCTET_W] ? '1 : count_sum[OCTET_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= FWD_DEPTH; k++) begin
        hist_r[k] <= '0;
      end
      for (int g = 0; g < GATES; g++) begin
        fresh_r[g] <= '0;
      end
      inv_latch_r <= '0;
      oct_latch_r <= '0;
    end else begin
      hist_r[1] <= wr_nxt;
      for (int k = 2; k <= FWD_DEPTH; k++) begin
        hist_r[k] <= hist_r[k-1];
      end

      // A frame that clears a flag in the cycle of a due set read the row
      // before the write, so the set wins.
      if (wr_nxt.valid) begin
        fresh_r[wr_nxt.gate][wr_nxt.slot] <= 1'b0;
      end
      if (push_due.valid) begin
        fresh_r[push_due.gate][push_due.slot] <= 1'b1;
      end
      if (push_due.valid && push_due.flush) begin
        fresh_r[push_due.gate] <= '1;
      end

      if (set_inv) begin
        inv_latch_r[dec.gate] <= 1'b1;
      end
      if (set_oct) begin
        oct_latch_r[dec.gate] <= 1'b1;
      end
      if (dec.clear && (32'(i_cmd.index) < GATES)) begin
        inv_latch_r[GATE_IDX_W'(i_cmd.index)] <= 1'b0;
        oct_latch_r[GATE_IDX_W'(i_cmd.index)] <= 1'b0;
      end
    end
  end

  // OUTPUT STAGES
  gate_res_t res_r       [S_DEC+1:S_OUT];
  cmd_rsp_t  rsp_r;
  logic      evt_latch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_DEC + 1; s <= S_OUT; s++) begin
        res_r[s] <= '0;
        res_r[s].pass <= 1'b1;
      end
      rsp_r <= '0;
      evt_latch_r <= 1'b0;
    end else begin
      res_r[S_DEC+1] <= res_nxt;
      for (int s = S_DEC + 2; s <= S_OUT; s++) begin
        res_r[s] <= res_r[s-1];
      end
      rsp_r <= '0;
      if (dec.clear) begin
        rsp_r.valid <= 1'b1;
        rsp_r.err   <= (32'(i_cmd.index) < GATES) ? CERR_NONE : CERR_INDEX;
      end
      evt_latch_r <= (set_inv && !inv_latch_r[dec.gate]) || (set_oct && !oct_latch_r[dec.gate]);
    end
  end

  assign o_gate = res_r[S_OUT];
  assign o_rsp = rsp_r;
  assign o_evt_latch = evt_latch_r;
  assign o_inv_rx_latched = inv_latch_r;
  assign o_octets_latched = oct_latch_r;

  // ECC EVENTS
  ecc_evt_t win_evt_r;
  ecc_evt_t cnt_evt_r;
  logic     cnt_used;

  assign cnt_used = dec.decide && found_r && !fresh && !fwd_hit && !ecc_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_evt_r <= '0;
      cnt_evt_r <= '0;
    end else begin
      win_evt_r <= '0;
      // Uncorrectable window rows are reported by the window, once
      if (win_corr_r) begin
        win_evt_r.corr  <= 1'b1;
        win_evt_r.tbl   <= TBL_GATE_WIN;
        win_evt_r.index <= INDEX_W'(pipe_r[S_SEL].gate);
      end
      cnt_evt_r <= '0;
      if (cnt_used && (count_corr || count_uncorr)) begin
        cnt_evt_r.corr <= !count_uncorr;
        cnt_evt_r.uncorr <= count_uncorr;
        cnt_evt_r.tbl <= TBL_GATE_CNT;
        cnt_evt_r.index <= INDEX_W'(dec.gate);
      end
    end
  end

  // COUNTER SCRUB
  // A window flush leaves the count RAM alone. The fresh flags restart
  // every count of the row instead.
  ecc_rep_t frame_ecc;
  ecc_rep_t fix_ecc;

  hm_gate_slot_scrub #(
      .GATES (GATES),
      .SLOTS (SLOTS),
      .SLOT_W(OCTET_W),
      .LAG   (S_DEC - S_CNT),
      .TBL   (TBL_GATE_CNT),
      .ZERO_UNCORR(1'b1)
  ) u_cnt_scrub (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_check      (dec.scrub),
      .i_gate       (dec.gate),
      .i_slot       (dec.slot),
      .i_data       (cnt_r),
      .i_corr       (cnt_corr_r),
      .i_uncorr     (cnt_uncorr_r),
      .i_port_busy  (i_init_busy || hist_r[1].valid),
      .i_owner_write(hist_r[1].valid),
      .i_owner_row  (1'b0),
      .i_owner_gate (hist_r[1].gate),
      .i_owner_slot (hist_r[1].slot),
      .o_we         (fix_we),
      .o_gate       (fix_gate),
      .o_slot       (fix_slot),
      .o_data       (fix_count),
      .o_ecc        (fix_ecc)
  );

  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(win_evt_r)),
      .i_evt_b(ecc_rep_of(cnt_evt_r)),
      .o_evt  (frame_ecc)
  );

  hm_ecc_join u_ecc_scrub (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(frame_ecc),
      .i_evt_b(fix_ecc),
      .o_evt  (o_ecc)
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

  // Reference count of every run, kept from the decisions and the zero
  // write-backs of the scrub
  logic [OCTET_W-1:0] model_count_r[GATES][SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < GATES; g++) begin
        for (int s = 0; s < SLOTS; s++) begin
          model_count_r[g][s] <= '0;
        end
      end
    end else begin
      if (fix_we && (fix_count == '0)) begin
        model_count_r[fix_gate][fix_slot] <= '0;
      end
      if (wr_nxt.valid) begin
        model_count_r[wr_nxt.gate][wr_nxt.slot] <= wr_nxt.count;
      end
      if (push_due.valid) begin
        model_count_r[push_due.gate][push_due.slot] <= '0;
      end
      if (push_due.valid && push_due.flush) begin
        for (int s = 0; s < SLOTS; s++) begin
          model_count_r[push_due.gate][s] <= '0;
        end
      end
    end
  end

  initial begin
    assert (S_DEC < S_OUT)
    else $error("hm_gate_decide: decision stage past ST_GATE_OUT");
    // The window returns the row as the RAM held it in the read cycle, three
    // cycles before S_WIN, and the fresh flag delay counts from that cycle.
    assert ((S_WIN - S_IN == 3) && (S_IN + FRESH_DELAY + 1 == S_DEC))
    else $error("hm_gate_decide: fresh flag delay does not match the window read");
  end

  a_count_forwarded :
  assert property (@(posedge i_clk)
    (dec.decide && found_r && !count_bad && !ecc_drop)
        |-> (count == model_count_r[dec.gate][slot_r]));
  a_clear_alone :
  assert property (@(posedge i_clk) !(pipe_in.decide && pipe_in.clear));
  a_scrub_alone :
  assert property (@(posedge i_clk)
    pipe_in.scrub |-> !(pipe_in.decide || pipe_in.clear));
  a_scrub_pointer_range :
  assert property (@(posedge i_clk)
    (32'(scrub_gate_r) < GATES) && (32'(scrub_slot_r) < SLOTS));
  a_oldest_range :
  assert property (@(posedge i_clk)
    pipe_r[S_SEL].decide |-> (32'(oldest_r) < SLOTS));
  a_count_write_one_user :
  assert property (@(posedge i_clk)
    fix_we |-> !(hist_r[1].valid || i_init_busy));
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
  a_pass_or_reason :
  assert property (@(posedge i_clk)
    o_gate.pass == (o_gate.reason == REASON_NONE));
  // An op in the first cycle after init meets the last cycle of the
  // registered init. Its row is written already or forwarded by the RAM.
  a_no_read_ahead_of_init :
  assert property (@(posedge i_clk)
    (i_init_busy && pipe_in.decide) |-> (32'(pipe_in.gate) <= 32'(i_init_idx)));
  a_no_count_read_in_init :
  assert property (@(posedge i_clk)
    (i_init_busy && pipe_r[S_CNT].decide) |-> (32'(pipe_r[S_CNT].gate) <= 32'(i_init_idx)));
`endif

endmodule
