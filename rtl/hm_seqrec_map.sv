// Recovery map: handle to function table, SECDED, host access and scrub write-back.
module hm_seqrec_map
  import hm_pkg::*;
  import hm_seqrec_pkg::*;
#(
    parameter  int unsigned HANDLES = NUM_HANDLES,
    localparam int unsigned ADDR_W  = (HANDLES > 1) ? $clog2(HANDLES) : 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_init_busy,
    input  logic     [ INDEX_W-1:0] i_init_idx,
    // map stage
    input  logic                    i_lookup,       // descriptor with a handle
    input  logic     [HANDLE_W-1:0] i_handle,
    input  logic                    i_host_read,    // checked command
    input  logic                    i_host_write,   // checked command
    input  logic     [ INDEX_W-1:0] i_cmd_index,
    input  seq_map_t                i_cmd_row,
    input  logic     [         1:0] i_inject,
    input  logic                    i_scrub,
    input  logic     [ INDEX_W-1:0] i_scrub_index,
    // map result stage
    output seq_map_t                o_row,
    output logic                    o_uncorr,
    output ecc_evt_t                o_evt
);

  localparam int unsigned LAG = S_MAP_OUT - S_MAP;  // read to capture

  // Commands beyond the table never reach this module
  logic unused_index;
  assign unused_index = ^i_cmd_index[INDEX_W-1:ADDR_W];

  // ACCESS
  // A corrected row waits in the hold and is written in the first cycle in
  // which no op uses the RAM. A scrub op always reads its own row.
  logic [    ADDR_W-1:0] fix_addr;
  logic [     MAP_W-1:0] fix_data;
  logic                  scrub_in;
  logic                  busy;
  logic                  drain;
  logic                  scrub_read;
  logic                  re;
  logic                  we;
  logic [    ADDR_W-1:0] addr;
  logic [     MAP_W-1:0] enc_data;
  logic [MAP_CODE_W-1:0] enc_code;
  logic [ MAP_ROW_W-1:0] wdata;
  logic [ MAP_ROW_W-1:0] rdata;

  assign scrub_in = i_scrub && (32'(i_scrub_index) < HANDLES);
  assign busy = i_lookup || i_host_read || i_host_write;
  assign scrub_read = scrub_in;
  assign re = !i_init_busy && (i_lookup || i_host_read || scrub_read);
  assign we = i_init_busy ? (32'(i_init_idx) < HANDLES) : (i_host_write || drain);

  always_comb begin
    if (i_init_busy) begin
      addr = ADDR_W'(i_init_idx);
    end else if (drain) begin
      addr = fix_addr;
    end else if (i_host_read || i_host_write) begin
      addr = ADDR_W'(i_cmd_index);
    end else if (i_lookup) begin
      addr = ADDR_W'(i_handle);
    end else begin
      addr = ADDR_W'(i_scrub_index);
    end
  end

  always_comb begin
    enc_data = MAP_W'(i_cmd_row);
    if (i_init_busy) begin
      enc_data = '0;
    end else if (drain) begin
      enc_data = fix_data;
    end
  end

  hm_ecc_enc #(
      .DATA_W(MAP_W)
  ) u_enc (
      .i_data(enc_data),
      .o_code(enc_code)
  );

  always_comb begin
    wdata = {enc_code, enc_data};
    if (!i_init_busy && !drain) begin
      wdata[MAP_W+:2] = enc_code[1:0] ^ i_inject;
    end
  end

  hm_ram_1p #(
      .DEPTH(HANDLES),
      .WIDTH(MAP_ROW_W)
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

  // READ PIPELINE
  logic              read_r [S_MAP+1:S_MAP_DEC];
  logic              scrub_r[S_MAP+1:S_MAP_OUT];
  logic [ADDR_W-1:0] row_r  [S_MAP+1:S_MAP_OUT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_MAP + 1; s <= S_MAP_DEC; s++) begin
        read_r[s] <= 1'b0;
      end
      for (int s = S_MAP + 1; s <= S_MAP_OUT; s++) begin
        scrub_r[s] <= 1'b0;
      end
    end else begin
      read_r[S_MAP+1]  <= re;
      scrub_r[S_MAP+1] <= re && scrub_read;
      for (int s = S_MAP + 2; s <= S_MAP_DEC; s++) begin
        read_r[s] <= read_r[s-1];
      end
      for (int s = S_MAP + 2; s <= S_MAP_OUT; s++) begin
        scrub_r[s] <= scrub_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row_r[S_MAP+1] <= addr;
    for (int s = S_MAP + 2; s <= S_MAP_OUT; s++) begin
      row_r[s] <= row_r[s-1];
    end
  end

  // DECODE
  logic     [MAP_W-1:0] dec_data;
  logic                 dec_corr;
  logic                 dec_uncorr;
  seq_map_t             row_r_out;
  logic                 uncorr_r;
  logic                 corr_r;
  ecc_evt_t             evt_nxt;
  ecc_evt_t             evt_r;

  hm_ecc_dec #(
      .DATA_W(MAP_W)
  ) u_dec (
      .i_data  (rdata[MAP_W-1:0]),
      .i_code  (rdata[MAP_ROW_W-1:MAP_W]),
      .o_data  (dec_data),
      .o_corr  (dec_corr),
      .o_uncorr(dec_uncorr)
  );

  always_comb begin
    evt_nxt = '0;
    if (read_r[S_MAP_DEC]) begin
      evt_nxt.corr = dec_corr;
      evt_nxt.uncorr = dec_uncorr;
      evt_nxt.tbl = TBL_SEQ_MAP;
      evt_nxt.index = INDEX_W'(row_r[S_MAP_DEC]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r  <= '0;
      corr_r <= 1'b0;
    end else begin
      evt_r  <= evt_nxt;
      corr_r <= read_r[S_MAP_DEC] && dec_corr;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r_out <= seq_map_t'(dec_data);
    uncorr_r  <= dec_uncorr;
  end

  // SCRUB HOLD
  hm_scrub_hold #(
      .ADDR_W(ADDR_W),
      .DATA_W(MAP_W),
      .LAG   (LAG)
  ) u_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture     (scrub_r[S_MAP_OUT] && corr_r),
      .i_capture_addr(row_r[S_MAP_OUT]),
      .i_capture_data(MAP_W'(row_r_out)),
      .i_write       (!i_init_busy && i_host_write),
      .i_write_addr  (addr),
      .i_port_free   (!i_init_busy && !busy && !scrub_in),
      .o_drain       (drain),
      .o_addr        (fix_addr),
      .o_data        (fix_data)
  );

  assign o_row = row_r_out;
  assign o_uncorr = uncorr_r;
  assign o_evt = evt_r;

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
    assert (S_MAP_OUT == S_MAP_DEC + 1 && S_MAP_DEC == S_MAP + 2)
    else $error("hm_seqrec_map: the row is decoded two cycles after the read");
  end

  a_ram_single_user :
  assert property (@(posedge i_clk) !(re && we));
  a_one_user :
  assert property (@(posedge i_clk) $onehot0(
      {i_lookup, i_host_read, i_host_write}
  ));
  a_no_scrub_with_host :
  assert property (@(posedge i_clk)
    i_scrub |-> !(i_lookup || i_host_read || i_host_write));
  a_drain_idle :
  assert property (@(posedge i_clk) drain |-> !(busy || scrub_read));
  a_event_kind :
  assert property (@(posedge i_clk) !(evt_r.corr && evt_r.uncorr));
  c_drain :
  cover property (@(posedge i_clk) drain);
`endif

endmodule
