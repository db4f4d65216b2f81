// One single-port SRAM macro of the IHP SG13G2 library.
module hm_ram_1p_tile #(
    parameter  int unsigned WORDS  = 1024,
    parameter  int unsigned BITS   = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_men,
    input  logic              i_wen,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [  BITS-1:0] i_din,
    input  logic [  BITS-1:0] i_bm,
    output logic [  BITS-1:0] o_dout
);

  `define HM_RAM_1P_MACRO(NAME) \
    NAME u_macro ( \
      .A_CLK      (i_clk), \
      .A_MEN      (i_men), \
      .A_WEN      (i_wen), \
      .A_REN      (i_ren), \
      .A_ADDR     (i_addr), \
      .A_DIN      (i_din), \
      .A_DLY      (1'b1), \
      .A_DOUT     (o_dout), \
      .A_BM       (i_bm), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0) \
    );

  // MACRO
  // Simulation takes the PDK's macro models in place of the behavioral one
  // when HM_RAM_MACROS is defined.
`ifdef SYNTHESIS
  `define HM_RAM_1P_PDK
`elsif HM_RAM_MACROS
  `define HM_RAM_1P_PDK
`endif

`ifdef HM_RAM_1P_PDK
  localparam int unsigned SHAPE = WORDS * 1000 + BITS;

  generate
    case (SHAPE)
      64 * 1000 + 64: begin : g_64x64
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
      end
      256 * 1000 + 8: begin : g_256x8
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
      end
      256 * 1000 + 16: begin : g_256x16
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
      end
      256 * 1000 + 32: begin : g_256x32
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
      end
      256 * 1000 + 48: begin : g_256x48
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
      end
      256 * 1000 + 64: begin : g_256x64
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
      end
      512 * 1000 + 8: begin : g_512x8
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
      end
      512 * 1000 + 16: begin : g_512x16
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
      end
      512 * 1000 + 32: begin : g_512x32
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
      end
      512 * 1000 + 64: begin : g_512x64
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
      end
      1024 * 1000 + 8: begin : g_1024x8
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
      end
      1024 * 1000 + 16: begin : g_1024x16
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
      end
      1024 * 1000 + 32: begin : g_1024x32
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
      end
      1024 * 1000 + 64: begin : g_1024x64
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
      end
      2048 * 1000 + 64: begin : g_2048x64
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
      end
      4096 * 1000 + 8: begin : g_4096x8
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
      end
      4096 * 1000 + 16: begin : g_4096x16
        `HM_RAM_1P_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
      end
      default:
      begin : g_none
        $error("hm_ram_1p_tile: no single-port macro of this shape");
      end
    endcase
  endgenerate
`else
  // BEHAVIORAL MODEL
  logic [BITS-1:0] mem[WORDS];
  logic [BITS-1:0] dout_r;

  always_ff @(posedge i_clk) begin
    if (i_men && i_wen) begin
      mem[i_addr] <= (mem[i_addr] & ~i_bm) | (i_din & i_bm);
      if (i_ren) begin
        dout_r <= (mem[i_addr] & ~i_bm) | (i_din & i_bm);
      end
    end else if (i_men && i_ren) begin
      dout_r <= mem[i_addr];
    end
  end

  assign o_dout = dout_r;
`endif

  `undef HM_RAM_1P_MACRO
  `undef HM_RAM_1P_PDK

endmodule
