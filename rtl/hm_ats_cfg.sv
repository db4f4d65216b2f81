// ATS configuration table: SECDED rows read and written in the op's own slot, with scrub write-back.
module hm_ats_cfg
  import hm_pkg::*;
#(
    parameter  int unsigned DEPTH    = NUM_ATS_SCHEDS,
    parameter  int unsigned WIDTH    = 77,
    parameter  int unsigned RAM_W    = WIDTH + ecc_code_w(WIDTH),
    parameter  bit          TWO_PORT = 1'b0,
    localparam int unsigned ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_init_busy,
    input  logic [INDEX_W-1:0] i_init_idx,
    // access stage
    input  logic               i_read,
    input  logic               i_write,      // checked host write
    input  logic [ ADDR_W-1:0] i_addr,
    input  logic [  WIDTH-1:0] i_wdata,
    input  logic [        1:0] i_inject,
    // four cycles later
    input  logic               i_out_scrub,  // the op whose row is out is a scrub
    output logic [  WIDTH-1:0] o_data,
    output logic               o_corr,
    output logic               o_uncorr
);

  localparam int unsigned CODE_W = ecc_code_w(WIDTH);
  localparam int unsigned ROW_W = WIDTH + CODE_W;
  localparam int unsigned LAG = 4;

  // ACCESS
  // A corrected row from a scrub waits for a cycle in which no op reads or
  // writes the table.
  logic [ADDR_W-1:0] fix_addr;
  logic [ WIDTH-1:0] fix_data;
  logic              init_wr;
  logic              drain;
  logic              re;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] enc_data;
  logic [CODE_W-1:0] enc_code;
  logic [ RAM_W-1:0] wdata;
  logic [ RAM_W-1:0] rdata;

  assign init_wr = i_init_busy && (32'(i_init_idx) < DEPTH);
  assign re = !i_init_busy && i_read;
  assign we = i_init_busy ? init_wr : (i_write || drain);
  assign addr = i_init_busy ? ADDR_W'(i_init_idx) : drain ? fix_addr : i_addr;

  always_comb begin
    enc_data = i_wdata;
    if (i_init_busy) begin
      enc_data = '0;
    end else if (drain) begin
      enc_data = fix_data;
    end
  end

  hm_ecc_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .i_data(enc_data),
      .o_code(enc_code)
  );

  always_comb begin
    wdata = RAM_W'({enc_code, enc_data});
    if (!i_init_busy && !drain) begin
      wdata[WIDTH+:2] = enc_code[1:0] ^ i_inject;
    end
  end

  if (TWO_PORT) begin : g_two_port
    hm_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (re),
        .i_raddr(addr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(addr),
        .i_wdata(wdata),
        .i_wmask('1)
    );
  end else begin : g_one_port
    hm_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (re),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .i_wmask('1),
        .o_rdata(rdata)
    );
  end

  if (RAM_W > ROW_W) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata[RAM_W-1:ROW_W];
  end

  // READ AND DECODE
  hm_cfg_read #(
      .ADDR_W(ADDR_W),
      .WIDTH (WIDTH),
      .LAG   (LAG)
  ) u_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_read      (re),
      .i_addr      (addr),
      .i_write     (!i_init_busy && i_write),
      .i_write_addr(i_addr),
      .i_port_free (!i_init_busy && !i_read && !i_write),
      .i_rdata     (rdata[ROW_W-1:0]),
      .i_out_scrub (i_out_scrub),
      .o_data      (o_data),
      .o_corr      (o_corr),
      .o_uncorr    (o_uncorr),
      .o_drain     (drain),
      .o_fix_addr  (fix_addr),
      .o_fix_data  (fix_data)
  );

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

  initial begin
    assert (RAM_W >= ROW_W)
    else $error("hm_ats_cfg: RAM_W is narrower than the row and its code");
  end

  a_read_or_write :
  assert property (@(posedge i_clk) !(i_read && i_write));
  a_drain_idle :
  assert property (@(posedge i_clk) drain |-> !(i_read || i_write));
  a_addr_range :
  assert property (@(posedge i_clk)
    (i_read || i_write) |-> (32'(i_addr) < DEPTH));

  // Reference copy of the last row written, kept beside the RAM
  logic [WIDTH-1:0] ref_row [DEPTH];
  logic [WIDTH-1:0] read_q  [1:LAG];
  logic             was_read;

  hm_assert_track #(
      .DEPTH(LAG)
  ) u_read_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (re),
      .o_delayed(was_read)
  );

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      ref_row[ADDR_W'(i_init_idx)] <= '0;
    end else if (!i_init_busy && i_write) begin
      ref_row[i_addr] <= i_wdata;
    end
    read_q[1] <= ref_row[i_addr];
    for (int s = 2; s <= LAG; s++) begin
      read_q[s] <= read_q[s-1];
    end
  end

  a_read_sees_writes :
  assert property (@(posedge i_clk)
    (was_read && !o_uncorr) |-> (o_data == read_q[LAG]));

  c_drain :
  cover property (@(posedge i_clk) drain);
  c_capture :
  cover property (@(posedge i_clk) i_out_scrub && o_corr);
`endif

endmodule
