// One two-port SRAM macro of the IHP SG13G2 library.
module hm_ram_2p_tile #(
    parameter  int unsigned WORDS  = 1024,
    parameter  int unsigned BITS   = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [  BITS-1:0] i_din,
    input  logic [  BITS-1:0] i_bm,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [  BITS-1:0] o_dout
);

  logic [BITS-1:0] unused_a_dout;

  `define HM_RAM_2P_MACRO(NAME) \
    NAME u_macro ( \
      .A_CLK      (i_clk), \
      .A_MEN      (i_wen), \
      .A_WEN      (i_wen), \
      .A_REN      (1'b0), \
      .A_ADDR     (i_waddr), \
      .A_DIN      (i_din), \
      .A_DLY      (1'b1), \
      .A_DOUT     (unused_a_dout), \
      .A_BM       (i_bm), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0), \
      .B_CLK      (i_clk), \
      .B_MEN      (i_ren), \
      .B_WEN      (1'b0), \
      .B_REN      (i_ren), \
      .B_ADDR     (i_raddr), \
      .B_DIN      ('0), \
      .B_DLY      (1'b1), \
      .B_DOUT     (o_dout), \
      .B_BM       ('0), \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR('0), \
      .B_BIST_DIN ('0), \
      .B_BIST_BM  ('0) \
    );

  // MACRO
  // Simulation takes the PDK's macro models in place of the behavioral one
  // when HM_RAM_MACROS is defined.
`ifdef SYNTHESIS
  `define HM_RAM_2P_PDK
`elsif HM_RAM_MACROS
  `define HM_RAM_2P_PDK
`endif

`ifdef HM_RAM_2P_PDK
  localparam int unsigned SHAPE = WORDS * 1000 + BITS;

  generate
    case (SHAPE)
      256 * 1000 + 8: begin : g_256x8
        `HM_RAM_2P_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist)
      end
      256 * 1000 + 16: begin : g_256x16
        `HM_RAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
      end
      256 * 1000 + 32: begin : g_256x32
        `HM_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
      end
      512 * 1000 + 8: begin : g_512x8
        `HM_RAM_2P_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist)
      end
      512 * 1000 + 16: begin : g_512x16
        `HM_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
      end
      512 * 1000 + 32: begin : g_512x32
        `HM_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
      end
      1024 * 1000 + 16: begin : g_1024x16
        `HM_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
      end
      1024 * 1000 + 32: begin : g_1024x32
        `HM_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
      end
      default:
      begin : g_none
        $error("hm_ram_2p_tile: no two-port macro of this shape");
      end
    endcase
  endgenerate
`else
  // BEHAVIORAL MODEL
  // A read of the row written in the same cycle returns the old contents. The
  // macros have no collision logic, so the wrapper forwards the write itself.
  logic [BITS-1:0] mem[WORDS];
  logic [BITS-1:0] dout_r;

  assign unused_a_dout = '0;

  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      mem[i_waddr] <= (mem[i_waddr] & ~i_bm) | (i_din & i_bm);
    end
    if (i_ren) begin
      dout_r <= mem[i_raddr];
    end
  end

  assign o_dout = dout_r;
`endif

  `undef HM_RAM_2P_MACRO
  `undef HM_RAM_2P_PDK

endmodule
