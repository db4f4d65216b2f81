// Four SID way RAMs with their write encoder and SECDED decoders.
module hm_sid_ways
  import hm_pkg::*;
#(
    parameter  int unsigned ROWS     = SID_DEPTH,
    localparam int unsigned ROW_W    = $clog2(ROWS),
    localparam int unsigned WAY_W    = $clog2(SID_WAYS),
    localparam int unsigned ROW_BITS = $bits(sid_way_row_t)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_busy,
    input logic [INDEX_W-1:0] i_init_idx,
    input logic i_lookup,  // every way
    input logic i_host_read,
    input logic i_host_write,
    input logic [WAY_W-1:0] i_host_way,
    input sid_way_row_t i_host_row,
    input logic [1:0] i_inject,
    input logic i_scrub_read,
    input logic i_drain,
    input logic [WAY_W+ROW_W-1:0] i_drain_addr,
    input logic [ROW_BITS-1:0] i_drain_row,
    input logic [SID_WAYS-1:0][ROW_W-1:0] i_read_addr,
    input logic [SID_WAYS-1:0] i_data_read,  // read enables of the rows now out
    output logic [SID_WAYS-1:0] o_read,
    output sid_way_row_t o_row[SID_WAYS],
    output logic [SID_WAYS-1:0] o_corr,
    output logic [SID_WAYS-1:0] o_uncorr
);

  localparam int unsigned CODE_W = ecc_code_w(ROW_BITS);
  localparam int unsigned WORD_W = ROW_BITS + CODE_W;

  logic                        init_write;
  sid_way_row_t                write_row;
  logic         [  CODE_W-1:0] write_code;
  logic         [  CODE_W-1:0] empty_code;
  logic         [  WORD_W-1:0] ram_wdata;
  logic         [  WORD_W-1:0] ram_wmask;
  logic         [SID_WAYS-1:0] drain_way;
  logic         [SID_WAYS-1:0] ram_re;
  logic         [SID_WAYS-1:0] ram_we;
  logic         [   ROW_W-1:0] ram_addr   [SID_WAYS];
  logic         [  WORD_W-1:0] ram_rdata  [SID_WAYS];
  logic         [ROW_BITS-1:0] dec_data   [SID_WAYS];
  logic         [SID_WAYS-1:0] dec_corr;
  logic         [SID_WAYS-1:0] dec_uncorr;
  logic         [SID_WAYS-1:0] corr_r;
  logic         [SID_WAYS-1:0] uncorr_r;

  // WRITE DATA
  // Initialization runs before the first op, so it never meets a host or
  // scrub write.
  assign init_write = i_init_busy && (32'(i_init_idx) < ROWS);
  assign write_row  = i_drain ? sid_way_row_t'(i_drain_row) : i_host_row;

  hm_ecc_enc #(
      .DATA_W(ROW_BITS)
  ) u_enc (
      .i_data(write_row),
      .o_code(write_code)
  );

  hm_ecc_enc #(
      .DATA_W(ROW_BITS)
  ) u_enc_empty (
      .i_data(ROW_BITS'(0)),
      .o_code(empty_code)
  );

  // The init select comes last, after the encoder, to keep it off the XOR trees
  assign ram_wdata = init_write ? {empty_code, ROW_BITS'(0)}
    : {write_code ^ CODE_W'(i_drain ? 2'b00 : i_inject), write_row};
  assign ram_wmask = '1;

  // ENABLES AND ADDRESSES
  // A scrub op reads its row in every way. A row that an earlier scrub
  // corrected is written back in a cycle that leaves its way free.
  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      drain_way[w] = i_drain && (i_drain_addr[ROW_W+:WAY_W] == WAY_W'(w));
      ram_we[w] = init_write || (i_host_write && (i_host_way == WAY_W'(w))) || drain_way[w];
      ram_re[w] = !init_write && (i_lookup || (i_host_read && (i_host_way == WAY_W'(w)))
          || i_scrub_read);
      ram_addr[w] = init_write ? i_init_idx[ROW_W-1:0]
          : drain_way[w] ? i_drain_addr[ROW_W-1:0] : i_read_addr[w];
    end
  end

  assign o_read = ram_re;

  // WAYS
  for (genvar w = 0; w < SID_WAYS; w++) begin : g_way
    hm_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (ram_re[w]),
        .i_we   (ram_we[w]),
        .i_addr (ram_addr[w]),
        .i_wdata(ram_wdata),
        .i_wmask(ram_wmask),
        .o_rdata(ram_rdata[w])
    );

    hm_ecc_dec #(
        .DATA_W(ROW_BITS)
    ) u_dec (
        .i_data  (ram_rdata[w][ROW_BITS-1:0]),
        .i_code  (ram_rdata[w][WORD_W-1:ROW_BITS]),
        .o_data  (dec_data[w]),
        .o_corr  (dec_corr[w]),
        .o_uncorr(dec_uncorr[w])
    );
  end

  // DECODED ROWS
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < SID_WAYS; w++) begin
      o_row[w] <= sid_way_row_t'(dec_data[w]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r   <= '0;
      uncorr_r <= '0;
    end else begin
      corr_r   <= dec_corr & i_data_read;
      uncorr_r <= dec_uncorr & i_data_read;
    end
  end

  assign o_corr   = corr_r;
  assign o_uncorr = uncorr_r;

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

  a_way_port :
  assert property (@(posedge i_clk) (ram_re & ram_we) == '0);
  a_one_write_source :
  assert property (@(posedge i_clk) $onehot0(
      {init_write, i_host_write, i_drain}
  ));
  a_one_way_written :
  assert property (@(posedge i_clk) !init_write |-> $onehot0(ram_we));
  a_lookup_reads_all :
  assert property (@(posedge i_clk)
    (i_lookup && !init_write) |-> (ram_re == '1));
  a_flag_one_kind :
  assert property (@(posedge i_clk) (corr_r & uncorr_r) == '0);
`endif

endmodule
