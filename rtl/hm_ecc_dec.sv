// SECDED decoder for the code of hm_ecc_enc.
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

  localparam int unsigned HAM_W = CODE_W - 1;
  localparam int unsigned WORD_W = DATA_W + HAM_W;

  logic [CODE_W-1:0] code_calc;
  logic [ HAM_W-1:0] syndrome;
  logic              parity_err;
  logic              syndrome_nonzero;
  logic              syndrome_ok;
  logic [DATA_W-1:0] flip;

  hm_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_data),
      .o_code(code_calc)
  );

  // SYNDROME
  assign syndrome = code_calc[HAM_W-1:0] ^ i_code[HAM_W-1:0];
  // Overall parity of the stored word
  assign parity_err = code_calc[HAM_W] ^ i_code[HAM_W] ^ (^syndrome);
  assign syndrome_nonzero = |syndrome;
  // A syndrome past the last position can only come from a multi-bit error
  assign syndrome_ok = (32'(syndrome) <= WORD_W);

  // CORRECTION
  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    localparam logic [HAM_W-1:0] POS = HAM_W'(hm_pkg::ecc_data_pos(i));
    assign flip[i] = parity_err && (syndrome == POS);
  end

  assign o_data   = i_data ^ flip;
  assign o_corr   = parity_err && syndrome_ok;
  assign o_uncorr = (!parity_err && syndrome_nonzero) || (parity_err && !syndrome_ok);

endmodule
