// Corrected row held for write-back until a cycle that leaves its RAM free.
module hm_scrub_hold #(
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned DATA_W = 32,
    parameter int unsigned LAG    = 3  // cycles from the scrub read to the capture
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_capture,
    input  logic [ADDR_W-1:0] i_capture_addr,
    input  logic [DATA_W-1:0] i_capture_data,
    input  logic              i_write,         // host write in the RAM stage
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic              i_port_free,     // no op uses the RAM of the held row
    output logic              o_drain,         // the held row is written this cycle
    output logic [ADDR_W-1:0] o_addr,
    output logic [DATA_W-1:0] o_data
);

  // HOST WRITES SINCE THE READ
  // A capture comes LAG cycles after its read. Host writes in the cycles
  // after the read already changed the row, so the capture is refused.
  logic              seen_write_r[1:LAG-1];
  logic [ADDR_W-1:0] seen_addr_r [1:LAG-1];
  logic              stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s < LAG; s++) begin
        seen_write_r[s] <= 1'b0;
      end
    end else begin
      seen_write_r[1] <= i_write;
      for (int s = 2; s < LAG; s++) begin
        seen_write_r[s] <= seen_write_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    seen_addr_r[1] <= i_write_addr;
    for (int s = 2; s < LAG; s++) begin
      seen_addr_r[s] <= seen_addr_r[s-1];
    end
  end

  always_comb begin
    stale = i_write && (i_write_addr == i_capture_addr);
    for (int s = 1; s < LAG; s++) begin
      stale |= seen_write_r[s] && (seen_addr_r[s] == i_capture_addr);
    end
  end

  // BUFFER
  // A new capture replaces a row still held, so a row that keeps failing
  // cannot hold the buffer against the rows read after it. The replaced row
  // keeps its error and is found again on the next pass.
  logic              valid_r;
  logic              valid_nxt;
  logic [ADDR_W-1:0] addr_r;
  logic [DATA_W-1:0] data_r;
  logic              take;

  assign take = i_capture && !stale;
  assign o_drain = valid_r && i_port_free;

  always_comb begin
    valid_nxt = valid_r;
    if (o_drain || (i_write && (i_write_addr == addr_r))) begin
      valid_nxt = 1'b0;
    end
    if (take) begin
      valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      addr_r <= i_capture_addr;
      data_r <= i_capture_data;
    end
  end

  assign o_addr = addr_r;
  assign o_data = data_r;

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
    else $error("hm_scrub_hold: LAG must be at least two");
  end

  a_no_write_with_drain :
  assert property (@(posedge i_clk) !(o_drain && i_write));
`endif

endmodule
