// Scrub of the filter-index rows: all eight entry codes, held write-back of corrected entries.
module hm_filter_scrub
  import hm_pkg::*;
#(
    parameter int unsigned HANDLES = NUM_HANDLES,
    localparam int unsigned ADDR_W = (HANDLES > 1) ? $clog2(HANDLES) : 1,
    localparam int unsigned ENTRY_DATA_W = $bits(filter_idx_t),
    localparam int unsigned CODE_W = ecc_code_w(ENTRY_DATA_W),
    localparam int unsigned ENTRY_W = ENTRY_DATA_W + CODE_W,
    localparam int unsigned ROW_W = NUM_PRIOS * ENTRY_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_scrub,       // scrub op in the RAM stage
    input  logic     [INDEX_W-1:0] i_index,
    input  logic                   i_host_write,
    input  logic     [ ADDR_W-1:0] i_host_addr,
    input  logic                   i_port_free,   // no frame or command uses the RAM
    output logic                   o_read,
    output logic                   o_write,
    output logic     [ ADDR_W-1:0] o_addr,
    output logic     [  ROW_W-1:0] o_wdata,
    output logic     [  ROW_W-1:0] o_wmask,
    input  logic     [  ROW_W-1:0] i_rdata,
    output ecc_evt_t               o_evt          // for the row out of the RAM
);

  localparam int unsigned LAG = 3;  // read to capture
  localparam int unsigned HOLD_W = NUM_PRIOS * (ENTRY_DATA_W + 1);

  logic [   ADDR_W-1:0]                   fix_addr;
  logic [   HOLD_W-1:0]                   fix_data;
  logic [NUM_PRIOS-1:0]                   fix_mask;
  logic [NUM_PRIOS-1:0][ENTRY_DATA_W-1:0] fix_entry;
  logic [NUM_PRIOS-1:0][      CODE_W-1:0] fix_code;
  logic                                   read_r     [1:LAG-1];
  logic [   ADDR_W-1:0]                   row_r      [  1:LAG];
  logic [NUM_PRIOS-1:0][ENTRY_DATA_W-1:0] dec_data;
  logic [NUM_PRIOS-1:0]                   dec_corr;
  logic [NUM_PRIOS-1:0]                   dec_uncorr;
  logic [NUM_PRIOS-1:0][ENTRY_DATA_W-1:0] entry_r;
  logic [NUM_PRIOS-1:0]                   corr_r;

  // ACCESS
  // A scrub op always reads its row. The entries that an earlier scrub
  // corrected are written back in a cycle in which no op uses the RAM.
  assign o_read = i_scrub && (32'(i_index) < HANDLES);
  assign o_addr = o_write ? fix_addr : ADDR_W'(i_index);

  always_comb begin
    for (int e = 0; e < NUM_PRIOS; e++) begin
      o_wdata[e*ENTRY_W+:ENTRY_W] = {fix_code[e], fix_entry[e]};
      o_wmask[e*ENTRY_W+:ENTRY_W] = {ENTRY_W{fix_mask[e]}};
    end
  end

  for (genvar e = 0; e < NUM_PRIOS; e++) begin : g_enc
    hm_ecc_enc #(
        .DATA_W(ENTRY_DATA_W)
    ) u_enc (
        .i_data(fix_entry[e]),
        .o_code(fix_code[e])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s < LAG; s++) begin
        read_r[s] <= 1'b0;
      end
    end else begin
      read_r[1] <= o_read;
      for (int s = 2; s < LAG; s++) begin
        read_r[s] <= read_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row_r[1] <= ADDR_W'(i_index);
    for (int s = 2; s <= LAG; s++) begin
      row_r[s] <= row_r[s-1];
    end
  end

  // DECODE
  for (genvar e = 0; e < NUM_PRIOS; e++) begin : g_dec
    hm_ecc_dec #(
        .DATA_W(ENTRY_DATA_W)
    ) u_dec (
        .i_data  (i_rdata[e*ENTRY_W+:ENTRY_DATA_W]),
        .i_code  (i_rdata[e*ENTRY_W+ENTRY_DATA_W+:CODE_W]),
        .o_data  (dec_data[e]),
        .o_corr  (dec_corr[e]),
        .o_uncorr(dec_uncorr[e])
    );
  end

  // One event per row: an uncorrectable entry ahead of a corrected one, then
  // the lowest entry
  always_comb begin
    o_evt = '0;
    if (read_r[LAG-1]) begin
      for (int e = NUM_PRIOS - 1; e >= 0; e--) begin
        if (dec_corr[e] && !(|dec_uncorr)) begin
          o_evt.corr  = 1'b1;
          o_evt.index = INDEX_W'({row_r[LAG-1], 3'(e)});
        end
      end
      for (int e = NUM_PRIOS - 1; e >= 0; e--) begin
        if (dec_uncorr[e]) begin
          o_evt.corr   = 1'b0;
          o_evt.uncorr = 1'b1;
          o_evt.index  = INDEX_W'({row_r[LAG-1], 3'(e)});
        end
      end
      o_evt.tbl = TBL_FILTER_IDX;
    end
  end

  // CORRECTED ENTRIES
  // Entries that cannot be corrected are left as they are.
  always_ff @(posedge i_clk) begin
    entry_r <= dec_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r <= '0;
    end else begin
      corr_r <= read_r[LAG-1] ? dec_corr : '0;
    end
  end

  hm_scrub_hold #(
      .ADDR_W(ADDR_W),
      .DATA_W(HOLD_W),
      .LAG   (LAG)
  ) u_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture     (|corr_r),
      .i_capture_addr(row_r[LAG]),
      .i_capture_data({corr_r, entry_r}),
      .i_write       (i_host_write),
      .i_write_addr  (i_host_addr),
      .i_port_free   (i_port_free && !o_read),
      .o_drain       (o_write),
      .o_addr        (fix_addr),
      .o_data        (fix_data)
  );

  assign fix_mask  = fix_data[NUM_PRIOS*ENTRY_DATA_W+:NUM_PRIOS];
  assign fix_entry = fix_data[NUM_PRIOS*ENTRY_DATA_W-1:0];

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

  a_one_access :
  assert property (@(posedge i_clk) !(o_read && o_write));
  a_host_not_with_scrub :
  assert property (@(posedge i_clk) !(i_scrub && i_host_write));
`endif

endmodule
