// Mark-all-red latches set by meter write-backs and envelope excess stages.
module hm_meter_latch
  import hm_pkg::*;
  import hm_meter_pkg::*;
#(
    parameter int unsigned METERS = NUM_METERS,
    parameter int unsigned ADDR_W = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // Gate stage
    input  logic [ADDR_W-1:0] i_pre_meter,
    output logic              o_pre_latch,
    output logic              o_pre_lane,   // lane set on this meter in this cycle

    // Bucket stage
    input logic              i_bkt_clear,
    input logic              i_bkt_member,  // the clear is on a member of an enabled group
    input logic [ADDR_W-1:0] i_bkt_meter,

    // Write-back stage
    input logic              i_wb_set,
    input logic [ADDR_W-1:0] i_wb_meter,

    // Envelope excess stages, lane k from stage S_LANE + k
    input logic [ENV_RANKS-1:0]              i_lane_set,
    input logic [ENV_RANKS-1:0][METER_W-1:0] i_lane_meter,

    output logic [   METERS-1:0] o_latch,
    output logic [ENV_RANKS-1:0] o_lane_event  // lane set found the latch clear
);

  // CLEAR ACTION
  // A clear on member k of an enabled group acts k cycles after its bucket
  // stage, in the committed stage of that member. Member ops dispatched
  // before the clear test the latch there, and must still find the sets that
  // reached it before them. Every other clear acts in its bucket stage. Only
  // one host command is in flight, so one register holds a waiting clear.
  localparam int unsigned BANK_W = $clog2(ENV_RANKS);

  logic              bkt_wait;
  logic              wait_r;
  logic [BANK_W-1:0] wait_left_r;
  logic [ADDR_W-1:0] wait_meter_r;
  logic              act;
  logic              act_member;
  logic [ADDR_W-1:0] act_meter;

  assign bkt_wait = i_bkt_clear && i_bkt_member && (BANK_W'(i_bkt_meter) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
      wait_left_r <= '0;
    end else if (bkt_wait) begin
      wait_r <= 1'b1;
      wait_left_r <= BANK_W'(i_bkt_meter) - BANK_W'(1);
    end else if (wait_r) begin
      wait_r <= (wait_left_r != '0);
      wait_left_r <= wait_left_r - BANK_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (bkt_wait) begin
      wait_meter_r <= i_bkt_meter;
    end
  end

  assign act = (i_bkt_clear && !bkt_wait) || (wait_r && (wait_left_r == '0));
  assign act_member = wait_r || i_bkt_member;
  assign act_meter = wait_r ? wait_meter_r : i_bkt_meter;

  // CLEAR TRACKING
  // A lane set reaches the latch four to seven cycles after its op passed
  // the bucket stage, so sets from ops dispatched before a clear keep
  // arriving for a few cycles after the clear has acted. Lane k carries
  // member k only, so a delayed clear shortens its window by k.
  localparam int unsigned LAST_AGE = S_LANE + ENV_RANKS - 1 - S_BKT - 2;
  localparam int unsigned AGE_W = $clog2(LAST_AGE + 1);

  logic              clr_live_r;
  logic [ AGE_W-1:0] clr_age_r;
  logic [ADDR_W-1:0] clr_meter_r;
  logic              clr_member_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_live_r <= 1'b0;
      clr_age_r  <= '0;
    end else if (act) begin
      clr_live_r <= 1'b1;
      clr_age_r  <= '0;
    end else if (clr_live_r) begin
      clr_live_r <= (32'(clr_age_r) < LAST_AGE);
      clr_age_r  <= clr_age_r + AGE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (act) begin
      clr_meter_r  <= act_meter;
      clr_member_r <= act_member;
    end
  end

  // LANES
  logic [ENV_RANKS-1:0] lane_drop;
  logic [ENV_RANKS-1:0] lane_ok;

  always_comb begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      lane_drop[k] = (act && (32'(i_lane_meter[k]) == 32'(act_meter)))
          || (clr_live_r && (32'(i_lane_meter[k]) == 32'(clr_meter_r))
          && (32'(clr_age_r) + 1 < S_LANE - S_BKT + (clr_member_r ? 0 : k)));
      lane_ok[k] = i_lane_set[k] && !lane_drop[k];
    end
  end

  // LATCHES
  // A clear wins over every set in its cycle, because each of them comes
  // from an older op.
  logic [METERS-1:0] latch_q;
  logic [METERS-1:0] latch_nxt;

  always_comb begin
    for (int m = 0; m < METERS; m++) begin
      latch_nxt[m] = latch_q[m] || (i_wb_set && (32'(i_wb_meter) == m));
      for (int k = 0; k < ENV_RANKS; k++) begin
        latch_nxt[m] = latch_nxt[m] || (lane_ok[k] && (32'(i_lane_meter[k]) == m));
      end
      if (act && (32'(act_meter) == m)) begin
        latch_nxt[m] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latch_q <= '0;
    end else begin
      latch_q <= latch_nxt;
    end
  end

  assign o_latch = latch_q;

  // GATE STAGE VIEW
  always_comb begin
    o_pre_latch = latch_q[i_pre_meter] || (i_wb_set && (i_wb_meter == i_pre_meter));
    o_pre_lane  = 1'b0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      o_pre_lane = o_pre_lane || (lane_ok[k] && (32'(i_lane_meter[k]) == 32'(i_pre_meter)));
    end
  end

  // EVENTS
  // Lane k only ever names member k of a group, so the latch is looked up
  // among the members k alone. The lookup over every meter, selected by the
  // late lane input, missed the clock in layout.
  localparam int unsigned RANK_W = $clog2(ENV_RANKS);

  logic [ENV_RANKS-1:0][ADDR_W-1:0] lane_member;

  always_comb begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      lane_member[k] = ADDR_W'({32'(i_lane_meter[k]) >> RANK_W, RANK_W'(k)});
      o_lane_event[k] = lane_ok[k] && !latch_q[lane_member[k]]
          && !(i_wb_set && (32'(i_wb_meter) == 32'(i_lane_meter[k])));
    end
  end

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

  // Clears at the bucket stage in the last cycles, kept apart from the
  // action and tracking registers
  localparam int unsigned HISTORY = S_LANE + ENV_RANKS - S_BKT;

  logic              hist_clear_q [HISTORY];
  logic              hist_member_q[HISTORY];
  logic [ADDR_W-1:0] hist_meter_q [HISTORY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < HISTORY; d++) begin
        hist_clear_q[d] <= 1'b0;
      end
    end else begin
      hist_clear_q[0] <= i_bkt_clear;
      for (int d = 1; d < HISTORY; d++) begin
        hist_clear_q[d] <= hist_clear_q[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hist_member_q[0] <= i_bkt_member;
    hist_meter_q[0]  <= i_bkt_meter;
    for (int d = 1; d < HISTORY; d++) begin
      hist_member_q[d] <= hist_member_q[d-1];
      hist_meter_q[d]  <= hist_meter_q[d-1];
    end
  end

  function automatic int unsigned delay_of(logic member, logic [ADDR_W-1:0] meter);
    return member ? 32'(meter) % ENV_RANKS : 0;
  endfunction

  // Lane k in this cycle comes from an op older than a clear that reached
  // the bucket stage d cycles ago when d < S_LANE + k - S_BKT, and that
  // clear has acted when d is at least its delay.
  for (genvar k = 0; k < ENV_RANKS; k++) begin : g_lane_check
    logic older_clear;

    always_comb begin
      older_clear = i_bkt_clear && (32'(i_bkt_meter) == 32'(i_lane_meter[k])) &&
          (delay_of(i_bkt_member, i_bkt_meter) == 0);
      for (int d = 1; d < S_LANE + k - S_BKT; d++) begin
        older_clear = older_clear || (hist_clear_q[d-1]
            && (32'(hist_meter_q[d-1]) == 32'(i_lane_meter[k]))
            && (delay_of(hist_member_q[d-1], hist_meter_q[d-1]) <= d));
      end
    end

    a_lane_after_clear_dropped :
    assert property (@(posedge i_clk) (i_lane_set[k] && older_clear) |-> !lane_ok[k]);
    a_lane_kept :
    assert property (@(posedge i_clk) (i_lane_set[k] && !older_clear) |-> lane_ok[k]);
    a_lane_meter_in_range :
    assert property (@(posedge i_clk) i_lane_set[k] |-> (32'(i_lane_meter[k]) < METERS));
    a_lane_own_bank :
    assert property (@(posedge i_clk) i_lane_set[k] |-> (32'(i_lane_meter[k]) % ENV_RANKS == k));
    a_lane_stored :
    assert property (@(posedge i_clk) lane_ok[k] |=> latch_q[$past(ADDR_W'(i_lane_meter[k]))]);
  end

  // A clear acts exactly its delay after the bucket stage, and a set latch
  // stays set while its clear waits
  for (genvar d = 0; d < ENV_RANKS; d++) begin : g_clear_check
    logic              due;
    logic              waiting;
    logic [ADDR_W-1:0] due_meter;

    if (d == 0) begin : g_now
      assign due = i_bkt_clear && (delay_of(i_bkt_member, i_bkt_meter) == 0);
      assign waiting = i_bkt_clear && (delay_of(i_bkt_member, i_bkt_meter) > 0);
      assign due_meter = i_bkt_meter;
    end else begin : g_past
      assign due = hist_clear_q[d-1] && (delay_of(hist_member_q[d-1], hist_meter_q[d-1]) == d);
      assign waiting = hist_clear_q[d-1] && (delay_of(hist_member_q[d-1], hist_meter_q[d-1]) > d);
      assign due_meter = hist_meter_q[d-1];
    end

    a_clear_acts :
    assert property (@(posedge i_clk) due |=> !latch_q[$past(due_meter)]);
    a_set_kept_while_waiting :
    assert property (@(posedge i_clk) (waiting && latch_q[due_meter]) |=> latch_q[$past(
        due_meter
    )]);
  end

  a_wb_set_stored :
  assert property (@(posedge i_clk)
    (i_wb_set && !(act && (act_meter == i_wb_meter))) |=> latch_q[$past(
      i_wb_meter
  )]);
  a_one_clear_waiting :
  assert property (@(posedge i_clk) i_bkt_clear |-> !wait_r);
  a_no_own_set_while_waiting :
  assert property (@(posedge i_clk) wait_r |-> !(i_wb_set && (i_wb_meter == wait_meter_r)));
`endif

endmodule
