// Register slice of one AXI4-Lite channel with one transfer per cycle.
module hm_axil_slice #(
    parameter int unsigned WIDTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_next_n,

    // Source side
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    // Sink side
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             ready_r;
  logic             valid_r;
  logic             valid_nxt;
  logic [WIDTH-1:0] data_r;
  logic             skid_r;
  logic             skid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic             take;
  logic             out_free;

  // HANDSHAKE
  assign take = i_valid && ready_r;
  assign out_free = !valid_r || i_ready;

  always_comb begin
    if (out_free) begin
      valid_nxt = skid_r || take;
      skid_nxt  = 1'b0;
    end else begin
      valid_nxt = 1'b1;
      skid_nxt  = skid_r || take;
    end
  end

  // Ready and valid load from the early reset as well, so that both are low
  // in every cycle of reset while the rest of the slice resets as usual.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= i_rst_next_n;
      valid_r <= 1'b0;
      skid_r  <= 1'b0;
    end else begin
      ready_r <= i_rst_next_n && !skid_nxt;
      valid_r <= i_rst_next_n && valid_nxt;
      skid_r  <= skid_nxt;
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (!skid_r) begin
      skid_data_r <= i_data;
    end
    if (out_free) begin
      data_r <= skid_r ? skid_data_r : i_data;
    end
  end

  assign o_ready = ready_r;
  assign o_valid = valid_r;
  assign o_data  = data_r;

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

  // The held payload is compared with a copy, as $stable in a |=> consequent
  // is sampled a cycle early in Verilator.
  logic [WIDTH-1:0] data_last_r;

  always_ff @(posedge i_clk) data_last_r <= data_r;

  // Checks of the reset itself, never disabled
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_next_n |=> !o_ready);
  a_valid_low_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_next_n |=> !o_valid);
  a_ready_after_reset :
  assert property (@(posedge i_clk) disable iff (1'b0)
    (!i_rst_n && i_rst_next_n) |=> o_ready);
  a_skid_only_when_held :
  assert property (@(posedge i_clk)
    skid_r |-> (valid_r && !ready_r));
  a_valid_held :
  assert property (@(posedge i_clk) (valid_r && !i_ready) |=> (valid_r && data_r == data_last_r));
`endif

endmodule
