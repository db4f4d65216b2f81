// Recovery configuration table: one-port RAM, SECDED, writes in the op's own slot and scrub write-back.
module hm_seqrec_cfg
  import hm_pkg::*;
  import hm_seqrec_pkg::*;
#(
    parameter  int unsigned FUNCS  = NUM_SEQ_FUNCS,
    localparam int unsigned ADDR_W = (FUNCS > 1) ? $clog2(FUNCS) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_init_busy,
    input  logic     [INDEX_W-1:0] i_init_idx,
    // configuration stage
    input  logic                   i_read,
    input  logic                   i_write,      // checked configuration write
    input  logic     [ ADDR_W-1:0] i_addr,
    input  seq_cfg_t               i_cmd_cfg,
    input  logic     [        1:0] i_inject,
    // configuration out stage
    input  logic                   i_out_scrub,  // the op whose row is out is a scrub
    output seq_cfg_t               o_cfg,
    output logic                   o_corr,
    output logic                   o_uncorr
);

  localparam int unsigned LAG = S_CFG_OUT - S_CFG;  // read to capture

  // ACCESS
  // Every op uses the RAM in the same stage, so a write in the op's own slot
  // is seen by exactly the ops dispatched after it. A corrected row from a
  // scrub is written in a cycle that leaves the port free.
  logic [    ADDR_W-1:0] fix_addr;
  logic [     CFG_W-1:0] fix_data;
  logic                  init_wr;
  logic                  drain;
  logic                  re;
  logic                  we;
  logic [    ADDR_W-1:0] addr;
  logic [     CFG_W-1:0] enc_data;
  logic [CFG_CODE_W-1:0] enc_code;
  logic [ CFG_ROW_W-1:0] wdata;
  logic [ CFG_ROW_W-1:0] rdata;

  assign init_wr = i_init_busy && (32'(i_init_idx) < FUNCS);
  assign re = !i_init_busy && i_read;
  assign we = i_init_busy ? init_wr : (i_write || drain);
  assign addr = i_init_busy ? ADDR_W'(i_init_idx) : drain ? fix_addr : i_addr;

  always_comb begin
    enc_data = CFG_W'(i_cmd_cfg);
    if (i_init_busy) begin
      enc_data = '0;
    end else if (drain) begin
      enc_data = fix_data;
    end
  end

  hm_ecc_enc #(
      .DATA_W(CFG_W)
  ) u_enc (
      .i_data(enc_data),
      .o_code(enc_code)
  );

  always_comb begin
    wdata = {enc_code, enc_data};
    if (!i_init_busy && !drain) begin
      wdata[CFG_W+:2] = enc_code[1:0] ^ i_inject;
    end
  end

  hm_ram_1p #(
      .DEPTH(FUNCS),
      .WIDTH(CFG_ROW_W)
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

  // READ AND DECODE
  logic [CFG_W-1:0] cfg_data;

  hm_cfg_read #(
      .ADDR_W(ADDR_W),
      .WIDTH (CFG_W),
      .LAG   (LAG)
  ) u_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_read      (re),
      .i_addr      (addr),
      .i_write     (!i_init_busy && i_write),
      .i_write_addr(i_addr),
      .i_port_free (!i_init_busy && !i_read && !i_write),
      .i_rdata     (rdata),
      .i_out_scrub (i_out_scrub),
      .o_data      (cfg_data),
      .o_corr      (o_corr),
      .o_uncorr    (o_uncorr),
      .o_drain     (drain),
      .o_fix_addr  (fix_addr),
      .o_fix_data  (fix_data)
  );

  assign o_cfg = seq_cfg_t'(cfg_data);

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
    assert (S_CFG_OUT == S_CFG + 4)
    else $error("hm_seqrec_cfg: the row is registered four cycles after the read");
  end

  a_ram_single_user :
  assert property (@(posedge i_clk) !(re && we));
  a_read_or_write :
  assert property (@(posedge i_clk) !(i_read && i_write));
  a_drain_idle :
  assert property (@(posedge i_clk) drain |-> !(i_read || i_write));

  // Reference copy of the last row written, kept beside the RAM
  seq_cfg_t ref_cfg [            FUNCS];
  seq_cfg_t read_q  [S_CFG+1:S_CFG_OUT];
  logic     was_read;

  hm_assert_track #(
      .DEPTH(S_CFG_OUT - S_CFG)
  ) u_read_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (re),
      .o_delayed(was_read)
  );

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      ref_cfg[ADDR_W'(i_init_idx)] <= '0;
    end else if (!i_init_busy && i_write) begin
      ref_cfg[i_addr] <= i_cmd_cfg;
    end
    read_q[S_CFG+1] <= ref_cfg[i_addr];
    for (int s = S_CFG + 2; s <= S_CFG_OUT; s++) begin
      read_q[s] <= read_q[s-1];
    end
  end

  a_read_sees_writes :
  assert property (@(posedge i_clk)
    (was_read && !o_uncorr) |-> (o_cfg == read_q[S_CFG_OUT]));

  c_drain :
  cover property (@(posedge i_clk) drain);
  c_capture :
  cover property (@(posedge i_clk) i_out_scrub && o_corr);
`endif

endmodule
