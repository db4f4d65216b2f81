// Synchronizer of one bit into the clock domain.
module hm_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic i_clk,
    input  logic i_d,
    output logic o_q
);

  // A library synchronizer cell can replace this chain. The stages have no
  // reset because the chain itself carries the reset into the block. They
  // start low in simulation so that the block starts in reset; synthesis
  // drops the start value.
  /* verilator lint_off PROCASSINIT */
  (* async_reg = "true" *) logic [STAGES-1:0] stage_r = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], i_d};
  end

  assign o_q = stage_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("hm_sync: at least two stages are needed");
  end
`endif

endmodule
