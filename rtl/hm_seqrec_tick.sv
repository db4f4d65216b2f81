// Recovery tick prescaler and tick count, with a copy that runs a fixed number of cycles late.
module hm_seqrec_tick
  import hm_pkg::*;
#(
    parameter int unsigned LAG = 27
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TICK_DIV_W-1:0] i_tick_div,
    output logic [    TICK_W-1:0] o_tick,
    output logic [    TICK_W-1:0] o_tick_late  // tick count of the cycle LAG cycles ago
);

  // PRESCALER
  logic [TICK_DIV_W-1:0] count_r;
  logic                  strobe;
  logic [    TICK_W-1:0] tick_r;

  assign strobe = (count_r >= i_tick_div);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      tick_r  <= '0;
    end else begin
      count_r <= strobe ? '0 : count_r + 1'b1;
      tick_r  <= tick_r + TICK_W'(strobe);
    end
  end

  // LATE COPY
  // Only the increment strobe is delayed. Both counts start at zero in
  // reset, so the copy equals the count of LAG cycles ago also in the first
  // LAG cycles, when every earlier count was zero as well.
  logic [   LAG:1] strobe_r;
  logic [TICK_W-1:0] late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_r <= '0;
      late_r   <= '0;
    end else begin
      strobe_r <= {strobe_r[LAG-1:1], strobe};
      late_r   <= late_r + TICK_W'(strobe_r[LAG]);
    end
  end

  assign o_tick = tick_r;
  assign o_tick_late = late_r;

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

  initial begin
    assert (LAG >= 2)
    else $error("hm_seqrec_tick: LAG must be at least two");
  end

  int unsigned              cycles_r;
  logic        [TICK_W-1:0] tick_q   [1:LAG];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= 0;
    end else if (cycles_r < LAG) begin
      cycles_r <= cycles_r + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    tick_q[1] <= o_tick;
    for (int s = 2; s <= LAG; s++) begin
      tick_q[s] <= tick_q[s-1];
    end
  end

  a_late_copy :
  assert property (@(posedge i_clk)
    (cycles_r >= LAG) |-> (o_tick_late == tick_q[LAG]));
  a_early_copy_zero :
  assert property (@(posedge i_clk) (cycles_r < LAG) |-> (o_tick_late == '0));
  a_count_bound :
  assert property (@(posedge i_clk) (i_tick_div == $past(
      i_tick_div
  )) |-> (count_r <= i_tick_div));
`endif

endmodule
