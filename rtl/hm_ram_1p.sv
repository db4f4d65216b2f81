// Single-port RAM wrapper.
//
// A read issued in cycle c (i_re high) shows its row on o_rdata in cycle c+2,
// and o_rdata holds it until the data of the next read arrives. A write
// (i_we high) changes the bits of the row selected by i_wmask. A read and a
// write in the same cycle are not allowed. The array is not initialized.
//
// In simulation, and for arrays of 4,096 bits or fewer, the array is
// behavioral (flops in synthesis). Defining HM_RAM_TILES in simulation
// builds the synthesis tiling from behavioral macro models. In synthesis a larger array is tiled in
// depth and width from IHP SG13G2 single-port macros, picking the shape of
// least total macro area. Every macro output is registered with nothing in
// front of the register; the bank select mux of a deep array follows the
// registers.
module hm_ram_1p #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_re,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic [WIDTH-1:0]  i_wmask,
  output logic [WIDTH-1:0]  o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
`ifdef SYNTHESIS
  logic unused_rst_n;
  assign unused_rst_n = i_rst_n;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);
`elsif HM_RAM_TILES
  // Simulation of the synthesis structure with behavioral macro models
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // MACRO CHOICE
  localparam int unsigned NUM_SHAPES = 17;
  localparam int unsigned SHAPE_WORDS [NUM_SHAPES] = '{
    64, 256, 256, 256, 256, 256, 512, 512, 512, 512,
    1024, 1024, 1024, 1024, 2048, 4096, 4096
  };
  localparam int unsigned SHAPE_BITS [NUM_SHAPES] = '{
    64, 8, 16, 32, 48, 64, 8, 16, 32, 64,
    8, 16, 32, 64, 64, 8, 16
  };
  // Macro area in square micrometres
  localparam longint unsigned SHAPE_AREA [NUM_SHAPES] = '{
    50489, 17547, 28127, 49489, 70850, 93181, 26138, 45309, 79720, 150102,
    49419, 79674, 140183, 263946, 491634, 146413, 257609
  };

  function automatic int unsigned pick_shape();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned tiles_d;
    int unsigned tiles_w;
    int unsigned best;
    best = 0;
    best_area = '1;
    for (int unsigned k = 0; k < NUM_SHAPES; k++) begin
      tiles_d = (DEPTH + SHAPE_WORDS[k] - 1) / SHAPE_WORDS[k];
      tiles_w = (WIDTH + SHAPE_BITS[k] - 1) / SHAPE_BITS[k];
      area = 64'(tiles_d * tiles_w) * SHAPE_AREA[k];
      if (area < best_area) begin
        best_area = area;
        best = k;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = pick_shape();
  localparam int unsigned M_WORDS = SHAPE_WORDS[SHAPE];
  localparam int unsigned M_BITS = SHAPE_BITS[SHAPE];
  localparam int unsigned M_ADDR_W = $clog2(M_WORDS);
  localparam int unsigned TILES_D = (DEPTH + M_WORDS - 1) / M_WORDS;
  localparam int unsigned TILES_W = (WIDTH + M_BITS - 1) / M_BITS;
  localparam int unsigned PAD_W = TILES_W * M_BITS;
  localparam int unsigned BANK_W = (TILES_D > 1) ? $clog2(TILES_D) : 1;
  localparam int unsigned EXT_W = (ADDR_W > M_ADDR_W) ? ADDR_W : M_ADDR_W;

  generate
    if (USE_MACRO) begin : g_macro
      logic [PAD_W-1:0]    wdata_pad;
      logic [PAD_W-1:0]    wmask_pad;
      logic [PAD_W-1:0]    dout   [TILES_D];
      logic [PAD_W-1:0]    dout_r [TILES_D];
      logic [BANK_W-1:0]   bank;
      logic [BANK_W-1:0]   bank_d1_r;
      logic [BANK_W-1:0]   bank_d2_r;

      logic [EXT_W-1:0] addr_ext;
      logic [M_ADDR_W-1:0] maddr;

      assign addr_ext = EXT_W'(i_addr);
      assign maddr = addr_ext[M_ADDR_W-1:0];
      assign wdata_pad = PAD_W'(i_wdata);
      assign wmask_pad = PAD_W'(i_wmask);

      if (TILES_D > 1) begin : g_bank
        assign bank = BANK_W'(addr_ext >> M_ADDR_W);
      end else begin : g_one_bank
        assign bank = '0;
      end

      for (genvar d = 0; d < TILES_D; d++) begin : g_depth
        logic sel;
        assign sel = (bank == BANK_W'(d));
        for (genvar w = 0; w < TILES_W; w++) begin : g_width
          hm_ram_1p_tile #(
            .WORDS(M_WORDS),
            .BITS (M_BITS)
          ) u_tile (
            .i_clk (i_clk),
            .i_men ((i_re | i_we) & sel),
            .i_wen (i_we & sel),
            .i_ren (i_re & sel),
            .i_addr(maddr),
            .i_din (wdata_pad[w*M_BITS +: M_BITS]),
            .i_bm  (wmask_pad[w*M_BITS +: M_BITS]),
            .o_dout(dout[d][w*M_BITS +: M_BITS])
          );
        end

        // Output register beside the macro, nothing in front of it
        always_ff @(posedge i_clk) begin
          dout_r[d] <= dout[d];
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          bank_d1_r <= bank;
        end
        bank_d2_r <= bank_d1_r;
      end

      // Bank select after the output registers
      always_comb begin
        logic [PAD_W-1:0] sel_q;
        sel_q = '0;
        for (int d = 0; d < TILES_D; d++) begin
          sel_q = sel_q | ((bank_d2_r == BANK_W'(d)) ? dout_r[d] : '0);
        end
        o_rdata = sel_q[WIDTH-1:0];
      end
    end else begin : g_array
      logic [WIDTH-1:0] mem [DEPTH];
      logic [WIDTH-1:0] q_r;
      logic [WIDTH-1:0] rdata_r;

      always_ff @(posedge i_clk) begin
        if (i_we) begin
          mem[i_addr] <= (mem[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
        end
        if (i_re) begin
          q_r <= mem[i_addr];
        end
        rdata_r <= q_r;
      end

      assign o_rdata = rdata_r;
    end
  endgenerate

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_read_and_write: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_re && i_we));
  a_addr_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_re || i_we) |-> (32'(i_addr) < DEPTH));
`endif

endmodule
