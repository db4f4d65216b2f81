// SECDED encoder of an extended Hamming code.
module hm_ecc_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = hm_pkg::ecc_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int unsigned HAM_W = CODE_W - 1;

  // Data bits covered by check bit j
  function automatic logic [DATA_W-1:0] check_mask(int unsigned j);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((hm_pkg::ecc_data_pos(i) >> j) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HAM_W-1:0] ham;

  // CHECK BITS
  for (genvar j = 0; j < HAM_W; j++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign ham[j] = ^(i_data & MASK);
  end

  // Overall parity last
  assign o_code = {(^i_data) ^ (^ham), ham};

endmodule
