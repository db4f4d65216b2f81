// Converts a PTP timestamp to a 64-bit nanosecond count in two stages.
module hm_linearize
  import hm_pkg::*;
(
    input  logic                 i_clk,
    input  logic [PTP_SEC_W-1:0] i_sec,
    input  logic [ PTP_NS_W-1:0] i_ns,
    input  logic                 i_lag,
    output logic [   TIME_W-1:0] o_time,
    output logic [   TIME_W-1:0] o_time_next  // o_time of the next cycle
);

  localparam logic [TIME_W-1:0] LAG = TIME_W'(1) << REFRESH_LAG_LOG2;

  logic [TIME_W-1:0] sec;
  logic [TIME_W-1:0] part_hi;
  logic [TIME_W-1:0] part_lo;
  logic [TIME_W-1:0] part_hi_r;
  logic [TIME_W-1:0] part_lo_r;
  logic [TIME_W-1:0] time_nxt;
  logic [TIME_W-1:0] time_r;

  // PARTIAL SUMS
  // 10^9 = 2^30 - 2^26 - 2^23 + 2^21 - 2^18 - 2^16 - 2^14 + 2^11 + 2^9, so the
  // seconds are scaled by shifts and adds, split in two sums to meet the clock.
  assign sec = TIME_W'(i_sec);
  assign part_hi = (sec << 30) - (sec << 26) - (sec << 23) + (sec << 21) - (sec << 18);
  assign part_lo = (sec << 11) + (sec << 9) - (sec << 16) - (sec << 14) + TIME_W'(i_ns)
                 - (i_lag ? LAG : '0);

  // STAGES
  assign time_nxt = part_hi_r + part_lo_r;

  always_ff @(posedge i_clk) begin
    part_hi_r <= part_hi;
    part_lo_r <= part_lo;
    time_r <= time_nxt;
  end

  assign o_time = time_r;
  assign o_time_next = time_nxt;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((64'd1 << 30) - (64'd1 << 26) - (64'd1 << 23) + (64'd1 << 21) - (64'd1 << 18)
          - (64'd1 << 16) - (64'd1 << 14) + (64'd1 << 11) + (64'd1 << 9)
          == 64'(NS_PER_SEC))
    else $error("hm_linearize: shift-add terms do not sum to 10^9");
  end
`endif

endmodule
