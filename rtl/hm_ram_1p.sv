// Single-port RAM wrapper with a registered read.
module hm_ram_1p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_re,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  // MACRO CHOICE
  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit TILED = 1'b1;

  // Reset only feeds the assertions
  logic unused_rst_n;
  assign unused_rst_n = i_rst_n;
`elsif HM_RAM_TILES
  localparam bit TILED = 1'b1;  // macro models in simulation
`else
  localparam bit TILED = 1'b0;
`endif

  localparam bit USE_MACRO = TILED && (DEPTH * WIDTH > FLOP_MAX_BITS);

  // Single-port shapes with bit masks
  // verilog_format: off
  localparam int unsigned NUM_SHAPES = 17;
  localparam int unsigned SHAPE_WORDS[NUM_SHAPES] = '{
    64, 256, 256, 256, 256, 256, 512, 512, 512, 512,
    1024, 1024, 1024, 1024, 2048, 4096, 4096
  };
  localparam int unsigned SHAPE_BITS[NUM_SHAPES] = '{
    64, 8, 16, 32, 48, 64, 8, 16, 32, 64,
    8, 16, 32, 64, 64, 8, 16
  };
  localparam longint unsigned SHAPE_AREA[NUM_SHAPES] = '{  // square micrometres
    50489, 17547, 28127, 49489, 70850, 93181, 26138, 45309, 79720, 150102,
    49419, 79674, 140183, 263946, 491634, 146413, 257609
  };
  // verilog_format: on

  // Shape of least total macro area
  function automatic int unsigned pick_shape();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     tiles_deep;
    int unsigned     tiles_wide;
    int unsigned     best;
    best = 0;
    best_area = '1;
    for (int unsigned k = 0; k < NUM_SHAPES; k++) begin
      tiles_deep = (DEPTH + SHAPE_WORDS[k] - 1) / SHAPE_WORDS[k];
      tiles_wide = (WIDTH + SHAPE_BITS[k] - 1) / SHAPE_BITS[k];
      area = 64'(tiles_deep * tiles_wide) * SHAPE_AREA[k];
      if (area < best_area) begin
        best_area = area;
        best = k;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = pick_shape();
  localparam int unsigned MACRO_WORDS = SHAPE_WORDS[SHAPE];
  localparam int unsigned MACRO_BITS = SHAPE_BITS[SHAPE];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned TILES_D = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned TILES_W = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned PAD_W = TILES_W * MACRO_BITS;
  localparam int unsigned BANK_W = (TILES_D > 1) ? $clog2(TILES_D) : 1;
  localparam int unsigned EXT_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

  // STORAGE
  generate
    if (USE_MACRO) begin : g_macro
      logic [       PAD_W-1:0] wdata_pad;
      logic [       PAD_W-1:0] wmask_pad;
      logic [       PAD_W-1:0] dout       [TILES_D];
      logic [      BANK_W-1:0] bank;
      logic [       EXT_W-1:0] addr_ext;
      logic [MACRO_ADDR_W-1:0] macro_addr;

      assign addr_ext   = EXT_W'(i_addr);
      assign macro_addr = addr_ext[MACRO_ADDR_W-1:0];
      assign wdata_pad  = PAD_W'(i_wdata);
      assign wmask_pad  = PAD_W'(i_wmask);

      if (TILES_D > 1) begin : g_bank
        assign bank = BANK_W'(addr_ext >> MACRO_ADDR_W);
      end else begin : g_one_bank
        assign bank = '0;
      end

      for (genvar d = 0; d < TILES_D; d++) begin : g_depth
        logic sel;
        assign sel = (bank == BANK_W'(d));

        for (genvar w = 0; w < TILES_W; w++) begin : g_width
          hm_ram_1p_tile #(
              .WORDS(MACRO_WORDS),
              .BITS (MACRO_BITS)
          ) u_tile (
              .i_clk (i_clk),
              .i_men ((i_re | i_we) & sel),
              .i_wen (i_we & sel),
              .i_ren (i_re & sel),
              .i_addr(macro_addr),
              .i_din (wdata_pad[w*MACRO_BITS+:MACRO_BITS]),
              .i_bm  (wmask_pad[w*MACRO_BITS+:MACRO_BITS]),
              .o_dout(dout[d][w*MACRO_BITS+:MACRO_BITS])
          );
        end
      end

      hm_ram_read #(
          .TILES_D(TILES_D),
          .PAD_W  (PAD_W),
          .WIDTH  (WIDTH)
      ) u_read (
          .i_clk  (i_clk),
          .i_re   (i_re),
          .i_bank (bank),
          .i_dout (dout),
          .o_rdata(o_rdata)
      );
    end else begin : g_array
      logic [WIDTH-1:0] mem     [DEPTH];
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
  // Every concurrent assertion here is off while the reset is low and in the
  // cycle after it, see doc/verification.rst (Assertions and reset)
  logic assert_off;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  a_no_read_and_write :
  assert property (@(posedge i_clk) !(i_re && i_we));
  a_addr_range :
  assert property (@(posedge i_clk) (i_re || i_we) |-> (32'(i_addr) < DEPTH));
`endif

endmodule
