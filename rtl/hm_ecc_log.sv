// Error counters and last error event of the ECC decoders.
module hm_ecc_log
  import hm_pkg::*;
#(
    parameter int unsigned SOURCES = 6
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  ecc_rep_t        i_evt         [SOURCES],
    output logic     [31:0] o_corr_count,
    output logic     [31:0] o_uncorr_count,
    output ecc_evt_t        o_last
);

  localparam int unsigned CNT_INC_W = ECC_COUNT_W + $clog2(SOURCES + 1);

  logic     [CNT_INC_W-1:0] corr_inc;
  logic     [CNT_INC_W-1:0] uncorr_inc;
  logic                     any_evt;
  ecc_evt_t                 first_evt;
  logic     [         31:0] corr_count_r;
  logic     [         31:0] uncorr_count_r;
  ecc_evt_t                 last_r;

  // Add the counts, lowest source logged
  always_comb begin
    corr_inc = '0;
    uncorr_inc = '0;
    any_evt = 1'b0;
    first_evt = '0;
    for (int i = SOURCES - 1; i >= 0; i--) begin
      corr_inc   = corr_inc + CNT_INC_W'(i_evt[i].corr);
      uncorr_inc = uncorr_inc + CNT_INC_W'(i_evt[i].uncorr);
      if (i_evt[i].corr != '0 || i_evt[i].uncorr != '0) begin
        any_evt   = 1'b1;
        first_evt = i_evt[i].last;
      end
    end
  end

  // COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_count_r <= '0;
      uncorr_count_r <= '0;
      last_r <= '0;
    end else begin
      corr_count_r   <= corr_count_r + 32'(corr_inc);
      uncorr_count_r <= uncorr_count_r + 32'(uncorr_inc);
      if (any_evt) begin
        last_r <= first_evt;
      end
    end
  end

  assign o_corr_count = corr_count_r;
  assign o_uncorr_count = uncorr_count_r;
  assign o_last = last_r;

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

  a_last_is_error :
  assert property (@(posedge i_clk)
    (last_r == '0) || last_r.corr || last_r.uncorr);
  a_last_is_one_kind :
  assert property (@(posedge i_clk) !(last_r.corr && last_r.uncorr));
`endif

endmodule
