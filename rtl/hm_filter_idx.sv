// Filter-index stage: the index table, entry select, SECDED and row scrub.
module hm_filter_idx
  import hm_pkg::*;
#(
    parameter  int unsigned HANDLES    = NUM_HANDLES,
    parameter  int unsigned S_IN       = ST_SID_OUT,                          // index read issued
    parameter  int unsigned S_IDX      = S_IN + 3,                            // entry decoded
    localparam int unsigned IDX_DATA_W = $bits(filter_idx_t),
    localparam int unsigned IDX_ADDR_W = (HANDLES > 1) ? $clog2(HANDLES) : 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_init_busy,
    input  logic        [ INDEX_W-1:0] i_init_idx,
    input  logic                       i_lookup,
    input  logic                       i_host_read,   // checked command
    input  logic                       i_host_write,  // checked command
    input  logic                       i_op_host,
    input  logic                       i_op_scrub,
    input  logic        [ INDEX_W-1:0] i_op_index,
    input  logic        [         2:0] i_op_pcp,
    input  logic        [HANDLE_W-1:0] i_handle,
    input  logic        [ INDEX_W-1:0] i_cmd_index,
    input  filter_idx_t                i_cmd_entry,
    input  logic        [         1:0] i_inject,
    input  logic                       i_out_scrub,   // the op whose row is out of the RAM
    input  logic                       i_out_host,
    input  logic        [ INDEX_W-1:0] i_out_index,   // handle x 8 + pcp of that op
    output filter_idx_t                o_entry,
    output logic                       o_uncorr,
    output ecc_evt_t                   o_evt
);

  localparam int unsigned IDX_CODE_W = ecc_code_w(IDX_DATA_W);
  localparam int unsigned IDX_ENTRY_W = IDX_DATA_W + IDX_CODE_W;
  localparam int unsigned IDX_ROW_W = NUM_PRIOS * IDX_ENTRY_W;

  logic idx_read_r[S_IN+1:S_IDX-1];
  logic [2:0] idx_sel_r[S_IN+1:S_IDX-1];  // entry of the row: pcp or command

  logic idx_re;
  logic idx_we;
  logic [IDX_ADDR_W-1:0] idx_addr;
  logic [IDX_ROW_W-1:0] idx_wdata;
  logic [IDX_ROW_W-1:0] idx_wmask;
  logic [IDX_ROW_W-1:0] idx_rdata;
  logic [IDX_DATA_W-1:0] idx_enc_data;
  logic [IDX_CODE_W-1:0] idx_enc_code;
  logic [IDX_ENTRY_W-1:0] idx_entry_word;
  logic [2:0] idx_wsel;
  logic [2:0] idx_rsel;
  logic [IDX_ENTRY_W-1:0] idx_rd_entry;
  logic [IDX_DATA_W-1:0] idx_dec_data;
  logic idx_dec_corr;
  logic idx_dec_uncorr;
  filter_idx_t idx_entry_r;
  logic idx_uncorr_r;
  ecc_evt_t idx_evt_nxt;
  ecc_evt_t idx_evt_r;

  logic idx_scrub;
  logic idx_drain;
  logic [IDX_ADDR_W-1:0] idx_fix_addr;
  logic [IDX_ROW_W-1:0] idx_fix_wdata;
  logic [IDX_ROW_W-1:0] idx_fix_wmask;
  ecc_evt_t scrub_evt;

  // READ PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_IN + 1; s < S_IDX; s++) begin
        idx_read_r[s] <= 1'b0;
      end
    end else begin
      idx_read_r[S_IN+1] <= idx_re && !i_init_busy;
      for (int s = S_IN + 2; s < S_IDX; s++) begin
        idx_read_r[s] <= idx_read_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    idx_sel_r[S_IN+1] <= i_op_host ? i_cmd_index[2:0] : i_op_pcp;
    for (int s = S_IN + 2; s < S_IDX; s++) begin
      idx_sel_r[s] <= idx_sel_r[s-1];
    end
  end

  // TABLE ACCESS
  // Each of the eight entries of a row has its own code, so a host write is
  // a masked write of one entry and never reads the row.
  assign idx_re   = !i_init_busy && (i_lookup || idx_scrub || i_host_read);
  assign idx_we   = i_init_busy ? (32'(i_init_idx) < HANDLES) : (i_host_write || idx_drain);
  assign idx_wsel = i_cmd_index[2:0];

  always_comb begin
    if (i_init_busy) begin
      idx_addr = IDX_ADDR_W'(i_init_idx);
    end else if (i_op_scrub || idx_drain) begin
      idx_addr = idx_fix_addr;
    end else if (i_op_host) begin
      idx_addr = IDX_ADDR_W'(i_cmd_index >> 3);
    end else begin
      idx_addr = IDX_ADDR_W'(i_handle);
    end
  end

  assign idx_enc_data = i_init_busy ? '0 : IDX_DATA_W'(i_cmd_entry);

  hm_ecc_enc #(
      .DATA_W(IDX_DATA_W)
  ) u_idx_enc (
      .i_data(idx_enc_data),
      .o_code(idx_enc_code)
  );

  always_comb begin
    idx_entry_word = {idx_enc_code, idx_enc_data};
    if (!i_init_busy) begin
      idx_entry_word[IDX_DATA_W+:2] = idx_enc_code[1:0] ^ i_inject;
    end
    idx_wdata = {NUM_PRIOS{idx_entry_word}};
    idx_wmask = '0;
    if (i_init_busy) begin
      idx_wmask = '1;
    end else if (idx_drain) begin
      idx_wdata = idx_fix_wdata;
      idx_wmask = idx_fix_wmask;
    end else begin
      idx_wmask[idx_wsel*IDX_ENTRY_W+:IDX_ENTRY_W] = '1;
    end
  end

  hm_ram_1p #(
      .DEPTH(HANDLES),
      .WIDTH(IDX_ROW_W)
  ) u_idx_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (idx_re),
      .i_we   (idx_we),
      .i_addr (idx_addr),
      .i_wdata(idx_wdata),
      .i_wmask(idx_wmask),
      .o_rdata(idx_rdata)
  );

  // ENTRY SELECT AND ECC
  assign idx_rsel = idx_sel_r[S_IDX-1];
  assign idx_rd_entry = idx_rdata[idx_rsel*IDX_ENTRY_W+:IDX_ENTRY_W];

  hm_ecc_dec #(
      .DATA_W(IDX_DATA_W)
  ) u_idx_dec (
      .i_data  (idx_rd_entry[IDX_DATA_W-1:0]),
      .i_code  (idx_rd_entry[IDX_ENTRY_W-1:IDX_DATA_W]),
      .o_data  (idx_dec_data),
      .o_corr  (idx_dec_corr),
      .o_uncorr(idx_dec_uncorr)
  );

  // ROW SCRUB
  hm_filter_scrub #(
      .HANDLES(HANDLES)
  ) u_idx_scrub (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_scrub     (i_op_scrub && !i_init_busy),
      .i_index     (i_op_index),
      .i_host_write(i_host_write),
      .i_host_addr (idx_addr),
      .i_port_free (!i_init_busy && !i_lookup && !i_host_read && !i_host_write),
      .o_read      (idx_scrub),
      .o_write     (idx_drain),
      .o_addr      (idx_fix_addr),
      .o_wdata     (idx_fix_wdata),
      .o_wmask     (idx_fix_wmask),
      .i_rdata     (idx_rdata),
      .o_evt       (scrub_evt)
  );

  // ERROR EVENT
  always_comb begin
    idx_evt_nxt = '0;
    if (i_out_scrub) begin
      idx_evt_nxt = scrub_evt;
    end else if (idx_read_r[S_IDX-1]) begin
      idx_evt_nxt.corr = idx_dec_corr;
      idx_evt_nxt.uncorr = idx_dec_uncorr;
      idx_evt_nxt.tbl = TBL_FILTER_IDX;
      if (i_out_host) begin
        idx_evt_nxt.index = i_cmd_index;
      end else begin
        idx_evt_nxt.index = i_out_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idx_evt_r <= '0;
    end else begin
      idx_evt_r <= idx_evt_nxt;
    end
  end

  // DECODED ENTRY
  always_ff @(posedge i_clk) begin
    idx_entry_r  <= filter_idx_t'(idx_dec_data);
    idx_uncorr_r <= idx_dec_uncorr;
  end

  assign o_entry = idx_entry_r;
  assign o_uncorr = idx_uncorr_r;
  assign o_evt = idx_evt_r;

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
    assert (S_IDX == S_IN + 3)
    else $error("hm_filter_idx: the entry is decoded three cycles after the read");
  end

  a_ram_single_user :
  assert property (@(posedge i_clk) !(idx_re && idx_we));
  a_one_write_source :
  assert property (@(posedge i_clk) !i_init_busy |-> $onehot0(
      {i_host_write, idx_drain}
  ));
  a_one_read_source :
  assert property (@(posedge i_clk) $onehot0(
      {i_lookup, idx_scrub, i_host_read}
  ));
  a_event_kind :
  assert property (@(posedge i_clk) !(idx_evt_r.corr && idx_evt_r.uncorr));
`endif

endmodule
