// Row sequencer for the table initialization after reset.
module hm_init
  import hm_pkg::*;
#(
    parameter int unsigned ROWS = 8192
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic               o_busy,
    output logic [INDEX_W-1:0] o_idx,
    output logic               o_done
);

  logic               busy_r;
  logic               done_r;
  logic [INDEX_W-1:0] idx_r;
  logic               last;

  assign last = (32'(idx_r) == ROWS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b1;
      done_r <= 1'b0;
      idx_r  <= '0;
    end else if (busy_r) begin
      if (last) begin
        busy_r <= 1'b0;
        done_r <= 1'b1;
      end else begin
        idx_r <= idx_r + 1'b1;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_idx  = idx_r;
  assign o_done = done_r;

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
    assert (ROWS >= 1 && ROWS <= (1 << INDEX_W))
    else $error("hm_init: ROWS out of range");
  end
  a_busy_done_exclusive :
  assert property (@(posedge i_clk) !(busy_r && done_r));
  a_idx_range :
  assert property (@(posedge i_clk) busy_r |-> (32'(idx_r) < ROWS));
  a_done_sticky :
  assert property (@(posedge i_clk) done_r |=> done_r);
`endif

endmodule
