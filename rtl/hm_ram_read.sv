// Registered macro outputs and bank select of a tiled RAM read.
module hm_ram_read #(
    parameter  int unsigned TILES_D = 1,
    parameter  int unsigned PAD_W   = 32,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned BANK_W  = (TILES_D > 1) ? $clog2(TILES_D) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [BANK_W-1:0] i_bank,
    input  logic [ PAD_W-1:0] i_dout [TILES_D],
    output logic [ WIDTH-1:0] o_rdata
);

  logic [ PAD_W-1:0] dout_r    [TILES_D];
  logic [BANK_W-1:0] bank_d1_r;
  logic [BANK_W-1:0] bank_d2_r;

  // The macro output goes straight into this register with no logic in
  // front, because the macro's clock-to-output leaves no room for any.
  always_ff @(posedge i_clk) begin
    for (int d = 0; d < TILES_D; d++) begin
      dout_r[d] <= i_dout[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      bank_d1_r <= i_bank;
    end
    bank_d2_r <= bank_d1_r;
  end

  // BANK SELECT AFTER THE REGISTERS
  always_comb begin
    logic [PAD_W-1:0] selected;
    selected = '0;
    for (int d = 0; d < TILES_D; d++) begin
      selected = selected | ((bank_d2_r == BANK_W'(d)) ? dout_r[d] : '0);
    end
    o_rdata = selected[WIDTH-1:0];
  end

endmodule
