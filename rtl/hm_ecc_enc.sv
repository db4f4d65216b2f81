// SECDED encoder of an extended Hamming code.
module hm_ecc_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = hm_pkg::ecc_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int unsigned HAM_W = CODE_W - 1;

  // Data bit positions, skipping powers of two
  function automatic logic [DATA_W*HAM_W-1:0] pos_table();
    logic [DATA_W*HAM_W-1:0] table_v;
    int unsigned pos;
    pos = 2;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) begin
        pos++;
      end
      table_v[i*HAM_W+:HAM_W] = HAM_W'(pos);
    end
    return table_v;
  endfunction

  localparam logic [DATA_W*HAM_W-1:0] POS_TABLE = pos_table();

  // Data bits covered by check bit j
  function automatic logic [DATA_W-1:0] check_mask(int unsigned j);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = POS_TABLE[i*HAM_W+j];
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
