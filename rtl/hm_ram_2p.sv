// Two-port RAM wrapper with one write port and one registered read port.
module hm_ram_2p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          FORWARD = 1'b1,  // merge a write of the read's cycle into its data
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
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

  // Two-port shapes with bit masks
  // verilog_format: off
  localparam int unsigned NUM_SHAPES = 8;
  localparam int unsigned SHAPE_WORDS[NUM_SHAPES] = '{
    256, 256, 256, 512, 512, 512, 1024, 1024
  };
  localparam int unsigned SHAPE_BITS[NUM_SHAPES] = '{
    8, 16, 32, 8, 16, 32, 16, 32
  };
  localparam longint unsigned SHAPE_AREA[NUM_SHAPES] = '{  // square micrometres
    38148, 57521, 96267, 57397, 88482, 150650, 155154, 264167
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

  // WRITE FORWARDING
  // The macros have no collision logic. A write to the row being read in the
  // same cycle is carried beside the read and merged after the output
  // register. A user whose rows hold few distinct values can forward in
  // fewer flops itself and clears FORWARD, which leaves these registers
  // without a load.
  logic             collide;
  logic             fwd_d1_r;
  logic             fwd_d2_r;
  logic [WIDTH-1:0] fwd_data_d1_r;
  logic [WIDTH-1:0] fwd_data_d2_r;
  logic [WIDTH-1:0] fwd_mask_d1_r;
  logic [WIDTH-1:0] fwd_mask_d2_r;
  logic [WIDTH-1:0] array_q;

  assign collide = i_we && (i_waddr == i_raddr);

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      fwd_d1_r <= collide;
      fwd_data_d1_r <= i_wdata;
      fwd_mask_d1_r <= i_wmask;
    end
    fwd_d2_r <= fwd_d1_r;
    fwd_data_d2_r <= fwd_data_d1_r;
    fwd_mask_d2_r <= fwd_mask_d1_r;
  end

  assign o_rdata = (FORWARD && fwd_d2_r) ?
      ((array_q & ~fwd_mask_d2_r) | (fwd_data_d2_r & fwd_mask_d2_r)) : array_q;

  // STORAGE
  generate
    if (USE_MACRO) begin : g_macro
      logic [       PAD_W-1:0] wdata_pad;
      logic [       PAD_W-1:0] wmask_pad;
      logic [       PAD_W-1:0] dout        [TILES_D];
      logic [      BANK_W-1:0] write_bank;
      logic [      BANK_W-1:0] read_bank;
      logic [       EXT_W-1:0] waddr_ext;
      logic [       EXT_W-1:0] raddr_ext;
      logic [MACRO_ADDR_W-1:0] macro_waddr;
      logic [MACRO_ADDR_W-1:0] macro_raddr;

      assign waddr_ext   = EXT_W'(i_waddr);
      assign macro_waddr = waddr_ext[MACRO_ADDR_W-1:0];
      assign raddr_ext   = EXT_W'(i_raddr);
      assign macro_raddr = raddr_ext[MACRO_ADDR_W-1:0];
      assign wdata_pad   = PAD_W'(i_wdata);
      assign wmask_pad   = PAD_W'(i_wmask);

      if (TILES_D > 1) begin : g_bank
        assign write_bank = BANK_W'(waddr_ext >> MACRO_ADDR_W);
        assign read_bank  = BANK_W'(raddr_ext >> MACRO_ADDR_W);
      end else begin : g_one_bank
        assign write_bank = '0;
        assign read_bank  = '0;
      end

      for (genvar d = 0; d < TILES_D; d++) begin : g_depth
        logic write_sel;
        logic read_sel;
        assign write_sel = (write_bank == BANK_W'(d));
        assign read_sel  = (read_bank == BANK_W'(d));

        for (genvar w = 0; w < TILES_W; w++) begin : g_width
          hm_ram_2p_tile #(
              .WORDS(MACRO_WORDS),
              .BITS (MACRO_BITS)
          ) u_tile (
              .i_clk  (i_clk),
              .i_wen  (i_we & write_sel),
              .i_waddr(macro_waddr),
              .i_din  (wdata_pad[w*MACRO_BITS+:MACRO_BITS]),
              .i_bm   (wmask_pad[w*MACRO_BITS+:MACRO_BITS]),
              .i_ren  (i_re & read_sel),
              .i_raddr(macro_raddr),
              .o_dout (dout[d][w*MACRO_BITS+:MACRO_BITS])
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
          .i_bank (read_bank),
          .i_dout (dout),
          .o_rdata(array_q)
      );
    end else begin : g_array
      logic [WIDTH-1:0] mem     [DEPTH];
      logic [WIDTH-1:0] q_r;
      logic [WIDTH-1:0] rdata_r;

      always_ff @(posedge i_clk) begin
        if (i_we) begin
          mem[i_waddr] <= (mem[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
        end
        if (i_re) begin
          q_r <= mem[i_raddr];
        end
        rdata_r <= q_r;
      end

      assign array_q = rdata_r;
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

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
`endif

endmodule
