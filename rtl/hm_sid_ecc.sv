// Error report of the SID way rows and the scrub write-back of a corrected row.
module hm_sid_ecc
  import hm_pkg::*;
#(
    parameter  int unsigned ROWS      = SID_DEPTH,
    parameter  int unsigned SCRUB_LAG = 3,                    // scrub read to decoded row
    localparam int unsigned ROW_W     = $clog2(ROWS),
    localparam int unsigned WAY_W     = $clog2(SID_WAYS),
    localparam int unsigned ROW_BITS  = $bits(sid_way_row_t)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SID_WAYS-1:0] i_corr,
    input logic [SID_WAYS-1:0] i_uncorr,
    input sid_way_row_t i_row[SID_WAYS],
    input logic [SID_WAYS-1:0][ROW_W-1:0] i_addr,
    input logic i_scrub,  // the rows are a scrub read
    input logic [SID_WAYS-1:0] i_way_busy,  // ways that the op in the RAM stage uses
    input logic i_host_write,
    input logic [WAY_W+ROW_W-1:0] i_host_addr,
    output logic o_drain,
    output logic [WAY_W+ROW_W-1:0] o_drain_addr,
    output logic [ROW_BITS-1:0] o_drain_row,
    output ecc_rep_t o_ecc
);

  ecc_evt_t                   ecc_nxt;
  logic     [ECC_COUNT_W-1:0] count_corr;
  logic     [ECC_COUNT_W-1:0] count_uncorr;
  logic                       fix_capture;
  logic     [      WAY_W-1:0] fix_way;

  // REPORT
  // Every bad row is counted. The log keeps an uncorrectable row ahead of a
  // corrected one, then the lowest way.
  always_comb begin
    ecc_nxt = '0;
    count_corr = '0;
    count_uncorr = '0;
    for (int w = 0; w < SID_WAYS; w++) begin
      count_corr   = count_corr + ECC_COUNT_W'(i_corr[w]);
      count_uncorr = count_uncorr + ECC_COUNT_W'(i_uncorr[w]);
    end
    for (int w = SID_WAYS - 1; w >= 0; w--) begin
      if (i_corr[w] && !(|i_uncorr)) begin
        ecc_nxt.corr   = 1'b1;
        ecc_nxt.uncorr = 1'b0;
        ecc_nxt.index  = INDEX_W'({WAY_W'(w), i_addr[w]});
      end
    end
    for (int w = SID_WAYS - 1; w >= 0; w--) begin
      if (i_uncorr[w]) begin
        ecc_nxt.corr   = 1'b0;
        ecc_nxt.uncorr = 1'b1;
        ecc_nxt.index  = INDEX_W'({WAY_W'(w), i_addr[w]});
      end
    end
    if (ecc_nxt.corr || ecc_nxt.uncorr) begin
      ecc_nxt.tbl = TBL_SID_WAY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc <= '0;
    end else begin
      o_ecc.corr   <= count_corr;
      o_ecc.uncorr <= count_uncorr;
      o_ecc.last   <= ecc_nxt;
    end
  end

  // SCRUB WRITE-BACK
  // The row of the reported event is kept until a cycle that leaves its way
  // free.
  assign fix_capture = i_scrub && ecc_nxt.corr;

  always_comb begin
    fix_way = '0;
    for (int w = SID_WAYS - 1; w >= 0; w--) begin
      if (i_corr[w]) begin
        fix_way = WAY_W'(w);
      end
    end
  end

  hm_scrub_hold #(
      .ADDR_W(WAY_W + ROW_W),
      .DATA_W(ROW_BITS),
      .LAG   (SCRUB_LAG)
  ) u_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture     (fix_capture),
      .i_capture_addr({fix_way, i_addr[fix_way]}),
      .i_capture_data(i_row[fix_way]),
      .i_write       (i_host_write),
      .i_write_addr  (i_host_addr),
      .i_port_free   (!i_way_busy[o_drain_addr[ROW_W+:WAY_W]]),
      .o_drain       (o_drain),
      .o_addr        (o_drain_addr),
      .o_data        (o_drain_row)
  );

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
    assert (SID_WAYS < (1 << ECC_COUNT_W))
    else $error("hm_sid_ecc: ECC_COUNT_W too narrow for every way");
  end

  a_count_corr :
  assert property (@(posedge i_clk)
    o_ecc.corr == ECC_COUNT_W'($countones($past(i_corr))));
  a_count_uncorr :
  assert property (@(posedge i_clk)
    o_ecc.uncorr == ECC_COUNT_W'($countones($past(i_uncorr))));
  a_logged_with_count :
  assert property (@(posedge i_clk)
    ((o_ecc.corr != '0) || (o_ecc.uncorr != '0)) == (o_ecc.last.corr || o_ecc.last.uncorr));
  a_logged_kind :
  assert property (@(posedge i_clk)
    o_ecc.last.corr |-> (o_ecc.uncorr == '0));
  a_capture_corrected :
  assert property (@(posedge i_clk) fix_capture |-> i_corr[fix_way]);
`endif

endmodule
