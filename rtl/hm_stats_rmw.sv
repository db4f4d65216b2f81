// Read-modify-write pipeline over one counter table, forwarding between ops on a row.
module hm_stats_rmw
  import hm_pkg::*;
#(
    parameter int unsigned ROWS = NUM_FILTERS,
    parameter int unsigned COUNTERS = NUM_FILTER_CNT,
    // Counter that grows by i_add instead of by its i_inc bit, none by default
    parameter int unsigned ADD_SLOT = COUNTERS,
    parameter int unsigned ADD_W = 1,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned SEL_W = (COUNTERS > 1) ? $clog2(COUNTERS) : 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_init_busy,
    input  logic [ INDEX_W-1:0] i_init_idx,
    input  logic                i_valid,
    input  logic [   ROW_W-1:0] i_row,
    input  logic [COUNTERS-1:0] i_inc,
    input  logic [   ADD_W-1:0] i_add,
    input  logic [COUNTERS-1:0] i_clear,
    input  logic [   SEL_W-1:0] i_sel,
    input  logic [         1:0] i_inject,
    output logic [   CNT_W-1:0] o_count,      // selected counter as it was before the op
    output logic                o_corr,
    output logic                o_uncorr,
    output logic [   ROW_W-1:0] o_err_row
);

  // STAGES
  // Read in stage 0, RAM data in 2, decoded row in 3 where the add is,
  // write in 4. Stages 5 and 6 keep the rows written in the two cycles
  // before, which a read in flight at that time did not see.
  localparam int unsigned S_ECC = 3;
  localparam int unsigned S_WR = 4;
  localparam int unsigned S_LAST = 6;

  localparam int unsigned ROW_DATA_W = COUNTERS * CNT_W;
  localparam int unsigned CODE_W = ecc_code_w(ROW_DATA_W);
  localparam int unsigned WORD_W = ROW_DATA_W + CODE_W;

  logic                  valid_r      [   1:S_LAST];
  logic [     ROW_W-1:0] row_r        [   1:S_LAST];
  logic [  COUNTERS-1:0] inc_r        [    1:S_ECC];
  logic [     ADD_W-1:0] add_r        [    1:S_ECC];
  logic [  COUNTERS-1:0] clear_r      [    1:S_ECC];
  logic [     SEL_W-1:0] sel_r        [    1:S_ECC];
  logic [           1:0] inject_r     [     1:S_WR];
  logic [ROW_DATA_W-1:0] data_r       [S_WR:S_LAST];

  // RAM
  logic                  ram_we;
  logic [     ROW_W-1:0] ram_waddr;
  logic [    WORD_W-1:0] ram_wdata;
  logic [    WORD_W-1:0] ram_rdata;
  logic [ROW_DATA_W-1:0] enc_data;
  logic [    CODE_W-1:0] enc_code;

  // ECC AND FORWARDING
  logic [ROW_DATA_W-1:0] dec_data;
  logic                  dec_corr;
  logic                  dec_uncorr;
  logic [ROW_DATA_W-1:0] ram_row_r;
  logic                  ram_corr_r;
  logic                  ram_uncorr_r;
  logic [   S_LAST:S_WR] fwd_r;
  logic [   S_LAST:S_WR] fwd_nxt;
  logic [ROW_DATA_W-1:0] cur;
  logic [ROW_DATA_W-1:0] new_row;
  logic [     CNT_W-1:0] count_nxt;
  logic [     CNT_W-1:0] count_r;
  logic                  corr_r;
  logic                  uncorr_r;
  logic [     ROW_W-1:0] err_row_r;

  // CONTROL PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= S_LAST; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[1] <= i_valid;
      for (int s = 2; s <= S_LAST; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row_r[1] <= i_row;
    inc_r[1] <= i_inc;
    add_r[1] <= i_add;
    clear_r[1] <= i_clear;
    sel_r[1] <= i_sel;
    inject_r[1] <= i_inject;
    for (int s = 2; s <= S_LAST; s++) begin
      row_r[s] <= row_r[s-1];
    end
    for (int s = 2; s <= S_ECC; s++) begin
      inc_r[s]   <= inc_r[s-1];
      add_r[s]   <= add_r[s-1];
      clear_r[s] <= clear_r[s-1];
      sel_r[s]   <= sel_r[s-1];
    end
    for (int s = 2; s <= S_WR; s++) begin
      inject_r[s] <= inject_r[s-1];
    end
  end

  // COUNTER RAM
  assign enc_data = i_init_busy ? '0 : data_r[S_WR];

  hm_ecc_enc #(
      .DATA_W(ROW_DATA_W)
  ) u_enc (
      .i_data(enc_data),
      .o_code(enc_code)
  );

  assign ram_we = i_init_busy ? (32'(i_init_idx) < ROWS) : valid_r[S_WR];
  assign ram_waddr = i_init_busy ? ROW_W'(i_init_idx) : row_r[S_WR];

  always_comb begin
    ram_wdata = {enc_code, enc_data};
    if (!i_init_busy) begin
      ram_wdata[ROW_DATA_W+:2] = enc_code[1:0] ^ inject_r[S_WR];
    end
  end

  hm_ram_2p #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_valid),
      .i_raddr(i_row),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_wmask({WORD_W{1'b1}})
  );

  // ECC
  hm_ecc_dec #(
      .DATA_W(ROW_DATA_W)
  ) u_dec (
      .i_data  (ram_rdata[ROW_DATA_W-1:0]),
      .i_code  (ram_rdata[WORD_W-1:ROW_DATA_W]),
      .o_data  (dec_data),
      .o_corr  (dec_corr),
      .o_uncorr(dec_uncorr)
  );

  // HAZARD DETECT
  // Compared one stage early so that stage 3 only selects. An op in stage 2
  // finds in stages 3, 4 and 5 the ops that will write in the next three
  // cycles, after its read.
  always_comb begin
    fwd_nxt[S_WR]   = valid_r[2] && valid_r[3] && (row_r[3] == row_r[2]);
    fwd_nxt[S_WR+1] = valid_r[2] && valid_r[4] && (row_r[4] == row_r[2]);
    fwd_nxt[S_WR+2] = valid_r[2] && valid_r[5] && (row_r[5] == row_r[2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_r <= '0;
    end else begin
      fwd_r <= fwd_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_row_r <= dec_data;
    ram_corr_r <= dec_corr;
    ram_uncorr_r <= dec_uncorr;
  end

  // ADD
  // The newest older write wins. A row that cannot be corrected counts from
  // zero.
  always_comb begin
    if (fwd_r[S_WR]) begin
      cur = data_r[S_WR];
    end else if (fwd_r[S_WR+1]) begin
      cur = data_r[S_WR+1];
    end else if (fwd_r[S_WR+2]) begin
      cur = data_r[S_WR+2];
    end else if (ram_uncorr_r) begin
      cur = '0;
    end else begin
      cur = ram_row_r;
    end
    count_nxt = '0;
    for (int k = 0; k < COUNTERS; k++) begin
      new_row[k*CNT_W+:CNT_W] = (clear_r[S_ECC][k] ? '0 : cur[k*CNT_W+:CNT_W])
          + ((k == ADD_SLOT) ? CNT_W'(add_r[S_ECC]) : CNT_W'(inc_r[S_ECC][k]));
      if (32'(sel_r[S_ECC]) == k) begin
        count_nxt = cur[k*CNT_W+:CNT_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r[S_WR] <= new_row;
    for (int s = S_WR + 1; s <= S_LAST; s++) begin
      data_r[s] <= data_r[s-1];
    end
    count_r   <= count_nxt;
    err_row_r <= row_r[S_ECC];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r   <= 1'b0;
      uncorr_r <= 1'b0;
    end else begin
      corr_r   <= valid_r[S_ECC] && (fwd_r == '0) && ram_corr_r;
      uncorr_r <= valid_r[S_ECC] && (fwd_r == '0) && ram_uncorr_r;
    end
  end

  assign o_count = count_r;
  assign o_corr = corr_r;
  assign o_uncorr = uncorr_r;
  assign o_err_row = err_row_r;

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
    assert (COUNTERS >= 1 && (1 << SEL_W) >= COUNTERS && ADD_SLOT <= COUNTERS)
    else $error("hm_stats_rmw: bad COUNTERS or ADD_SLOT");
  end

  a_no_op_in_init :
  assert property (@(posedge i_clk)
    i_init_busy |-> !i_valid && !valid_r[S_WR]);
  a_row_range :
  assert property (@(posedge i_clk)
    i_valid |-> (32'(i_row) < ROWS) && (32'(i_sel) < COUNTERS));

  // Every older op on the row that has not yet written must be forwarded
  for (genvar s = S_WR; s <= S_LAST; s++) begin : g_fwd_check
    a_forward_hazard :
    assert property (@(posedge i_clk)
      (valid_r[S_ECC] && valid_r[s] && (row_r[s] == row_r[S_ECC])) |-> fwd_r[s]);
    a_forward_real :
    assert property (@(posedge i_clk)
      fwd_r[s] |-> (valid_r[S_ECC] && valid_r[s] && (row_r[s] == row_r[S_ECC])));
  end
`endif

endmodule
