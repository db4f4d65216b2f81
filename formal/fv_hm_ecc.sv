// Formal check that the SECDED code behaves as its stand-in on every row the units write.
module fv_hm_ecc
  import hm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            i_clk,    // samples the concurrent form only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [$bits(meter_state_t)-1:0] i_st,
    input logic [  $bits(meter_cfg_t)-1:0] i_cfg,
    input logic [             OCTET_W-1:0] i_count,
    input logic [   NUM_SEQ_CNT*CNT_W-1:0] i_stats,  // counter row, widest table
    input logic [                     1:0] i_flip
);

  // One codec per row width of the forwarding proofs and the counter tables
  localparam int unsigned NUM_W = 7;
  localparam int unsigned WIDTHS[NUM_W] = '{
      $bits(meter_state_t),
      $bits(meter_cfg_t),
      OCTET_W,
      NUM_FILTER_CNT * CNT_W,
      NUM_METER_CNT * CNT_W,
      NUM_SEQ_CNT * CNT_W,
      NUM_ATS_CNT * CNT_W
  };

  logic [NUM_W-1:0] data_ok;
  logic [NUM_W-1:0] corr_ok;
  logic [NUM_W-1:0] uncorr_ok;

  for (genvar w = 0; w < NUM_W; w++) begin : g_width
    localparam int unsigned DATA_W = WIDTHS[w];
    localparam int unsigned CODE_W = ecc_code_w(DATA_W);

    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    logic [DATA_W-1:0] dec_data;
    logic              dec_corr;
    logic              dec_uncorr;

    assign data = (w == 0) ? DATA_W'(i_st) : (w == 1) ? DATA_W'(i_cfg) :
        (w == 2) ? DATA_W'(i_count) : DATA_W'(i_stats);

    hm_ecc_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .i_data(data),
        .o_code(code)
    );

    // Flipped low code bits, as the error injection writes them
    hm_ecc_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .i_data  (data),
        .i_code  (code ^ CODE_W'(i_flip)),
        .o_data  (dec_data),
        .o_corr  (dec_corr),
        .o_uncorr(dec_uncorr)
    );

    assign data_ok[w]   = (dec_data == data);
    assign corr_ok[w]   = (dec_corr == (i_flip[1] != i_flip[0]));
    assign uncorr_ok[w] = (dec_uncorr == (i_flip == 2'b11));
  end

`ifdef FORMAL
  always_comb begin
    f_data : assert (&data_ok);
    f_corr : assert (&corr_ok);
    f_uncorr : assert (&uncorr_ok);
  end
`else
  // CONCURRENT FORM
  a_data :
  assert property (@(posedge i_clk) &data_ok);
  a_corr :
  assert property (@(posedge i_clk) &corr_ok);
  a_uncorr :
  assert property (@(posedge i_clk) &uncorr_ok);
`endif

endmodule
