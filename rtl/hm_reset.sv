// Reset synchronizer with one registered copy per unit.
module hm_reset #(
    parameter int unsigned UNITS = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    output logic             o_rst_next_n,
    output logic [UNITS-1:0] o_rst_n
);

  logic rst_sync;

  hm_sync #(
      .STAGES(2)
  ) u_sync (
      .i_clk(i_clk),
      .i_d  (i_rst_n),
      .o_q  (rst_sync)
  );

  // UNIT COPIES
  // Every copy loads the same value, so they are kept from being joined. They
  // start low in simulation like the synchronizer.
  /* verilator lint_off PROCASSINIT */
  (* keep = "true" *) logic [UNITS-1:0] copy_r = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    copy_r <= {UNITS{rst_sync}};
  end

  assign o_rst_next_n = rst_sync;
  assign o_rst_n = copy_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_copies_equal :
  assert property (@(posedge i_clk) 1'b1 |=> (copy_r == '0 || copy_r == '1));
  a_copy_follows :
  assert property (@(posedge i_clk) 1'b1 |=> copy_r[0] == $past(rst_sync));
`endif

endmodule
