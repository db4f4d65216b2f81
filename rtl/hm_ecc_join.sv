// Adds the error reports of two sources into one report port.
module hm_ecc_join
  import hm_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  ecc_rep_t i_evt_a,
    input  ecc_rep_t i_evt_b,
    output ecc_rep_t o_evt
);

  logic     a_valid;
  logic     b_valid;
  logic     keep_b;
  ecc_rep_t out_nxt;
  ecc_rep_t out_r;

  assign a_valid = (i_evt_a.corr != '0) || (i_evt_a.uncorr != '0);
  assign b_valid = (i_evt_b.corr != '0) || (i_evt_b.uncorr != '0);

  // The log keeps an uncorrectable row ahead of a corrected one
  assign keep_b = b_valid && (!a_valid || (i_evt_b.uncorr != '0 && i_evt_a.uncorr == '0));

  // COUNTS
  always_comb begin
    out_nxt.corr = i_evt_a.corr + i_evt_b.corr;
    out_nxt.uncorr = i_evt_a.uncorr + i_evt_b.uncorr;
    out_nxt.last = keep_b ? i_evt_b.last : i_evt_a.last;
    if (!a_valid && !b_valid) begin
      out_nxt.last = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else begin
      out_r <= out_nxt;
    end
  end

  assign o_evt = out_r;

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

  a_no_count_wrap :
  assert property (@(posedge i_clk)
    ({1'b0, i_evt_a.corr} + {1'b0, i_evt_b.corr} <= (ECC_COUNT_W + 1)'(2 ** ECC_COUNT_W - 1))
    && ({1'b0, i_evt_a.uncorr} + {1'b0, i_evt_b.uncorr}
        <= (ECC_COUNT_W + 1)'(2 ** ECC_COUNT_W - 1)));
  a_last_with_count :
  assert property (@(posedge i_clk)
    (o_evt.corr != '0 || o_evt.uncorr != '0) == (o_evt.last.corr || o_evt.last.uncorr));
  c_both_report :
  cover property (@(posedge i_clk) a_valid && b_valid);
`endif

endmodule
