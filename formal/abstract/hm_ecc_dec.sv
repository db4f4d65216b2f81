// Stand-in SECDED decoder for the forwarding proofs, paired with the all-zero stand-in encoder.
module hm_ecc_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = hm_pkg::ecc_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_corr,
    output logic              o_uncorr
);

  // The code bits that arrive are the flipped ones. One flipped low bit is a
  // corrected error and two an uncorrectable one, as with the real code, and
  // in both cases the real decoder returns the data bits unchanged. The
  // proofs make a free input of upset, a single-bit RAM error that the real
  // decoder would correct, so a clean row can also read as corrected.
  logic one_low;
  logic upset;

  assign upset    = 1'b0;
  assign one_low  = (i_code[CODE_W-1:2] == '0) && (i_code[1] != i_code[0]);
  assign o_data   = i_data;
  assign o_corr   = one_low || (upset && (i_code == '0));
  assign o_uncorr = (i_code != '0) && !one_low;

endmodule
