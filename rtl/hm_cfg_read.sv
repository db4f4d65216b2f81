// Read side of a SECDED configuration table: registered row, decode, error flags and scrub write-back.
module hm_cfg_read
  import hm_pkg::*;
#(
    parameter  int unsigned ADDR_W = 10,
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned LAG    = 4,                         // read to the row out
    localparam int unsigned ROW_W  = WIDTH + ecc_code_w(WIDTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // RAM stage
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic              i_write,       // checked host write
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic              i_port_free,   // no op uses the RAM
    input  logic [ ROW_W-1:0] i_rdata,       // LAG-2 cycles after the read
    // row out stage
    input  logic              i_out_scrub,   // the op whose row is out is a scrub
    output logic [ WIDTH-1:0] o_data,
    output logic              o_corr,
    output logic              o_uncorr,
    // write-back
    output logic              o_drain,
    output logic [ADDR_W-1:0] o_fix_addr,
    output logic [ WIDTH-1:0] o_fix_data
);

  // READ PIPELINE
  logic              read_r[1:LAG-1];
  logic [ADDR_W-1:0] row_r [  1:LAG];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s < LAG; s++) begin
        read_r[s] <= 1'b0;
      end
    end else begin
      read_r[1] <= i_read;
      for (int s = 2; s < LAG; s++) begin
        read_r[s] <= read_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row_r[1] <= i_addr;
    for (int s = 2; s <= LAG; s++) begin
      row_r[s] <= row_r[s-1];
    end
  end

  // ROW REGISTER
  // The row is registered once more before the decoder. The bank select of
  // the RAM and the decoder in one cycle missed setup in the full-size layout.
  logic [ROW_W-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    rdata_r <= i_rdata;
  end

  // DECODE
  logic [WIDTH-1:0] dec_data;
  logic             dec_corr;
  logic             dec_uncorr;
  logic [WIDTH-1:0] data_r;
  logic             corr_r;
  logic             uncorr_r;

  hm_ecc_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .i_data  (rdata_r[WIDTH-1:0]),
      .i_code  (rdata_r[ROW_W-1:WIDTH]),
      .o_data  (dec_data),
      .o_corr  (dec_corr),
      .o_uncorr(dec_uncorr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r   <= 1'b0;
      uncorr_r <= 1'b0;
    end else begin
      corr_r   <= read_r[LAG-1] && dec_corr;
      uncorr_r <= read_r[LAG-1] && dec_uncorr;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= dec_data;
  end

  assign o_data   = data_r;
  assign o_corr   = corr_r;
  assign o_uncorr = uncorr_r;

  // SCRUB HOLD
  hm_scrub_hold #(
      .ADDR_W(ADDR_W),
      .DATA_W(WIDTH),
      .LAG   (LAG)
  ) u_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture     (i_out_scrub && corr_r),
      .i_capture_addr(row_r[LAG]),
      .i_capture_data(data_r),
      .i_write       (i_write),
      .i_write_addr  (i_write_addr),
      .i_port_free   (i_port_free),
      .o_drain       (o_drain),
      .o_addr        (o_fix_addr),
      .o_data        (o_fix_data)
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
    assert (LAG >= 3)
    else $error("hm_cfg_read: LAG must leave a cycle for the row register");
  end

  a_one_kind :
  assert property (@(posedge i_clk) !(corr_r && uncorr_r));
`endif

endmodule
