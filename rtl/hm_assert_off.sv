// Disable condition for the concurrent assertions of one module.
module hm_assert_off (
    input  logic i_clk,
    input  logic i_rst_n,  // the module's own copy of the internal reset
    output logic o_off
);

  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // Off while the reset is low and in the first cycle after it
  assign o_off = !(i_rst_n && rst_n_r);

endmodule
