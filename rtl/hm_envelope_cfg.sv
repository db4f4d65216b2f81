// Envelope configuration table: SECDED rows, commit writes, forwarding and scrub write-back.
module hm_envelope_cfg
  import hm_pkg::*;
  import hm_envelope_pkg::*;
#(
    parameter  int unsigned ENVELOPES = NUM_ENVELOPES,
    localparam int unsigned ADDR_W    = (ENVELOPES > 1) ? $clog2(ENVELOPES) : 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_busy,
    input logic [INDEX_W-1:0] i_init_idx,

    // Read stage
    input logic              i_read,
    input logic [ADDR_W-1:0] i_read_env,

    // Time stage
    input logic i_scrub,  // the op is a scrub
    input logic i_fwd,  // an accepted commit on this envelope has not reached the RAM
    input env_cfg_t i_fwd_row,
    input logic [1:0] i_fwd_inject,
    output env_cfg_t o_row,
    output logic o_corr,
    output logic o_uncorr,

    // Commit write, stage after the time stage
    input logic                  i_write,
    input logic     [ADDR_W-1:0] i_write_env,
    input env_cfg_t              i_write_row,
    input logic     [       1:0] i_inject
);

  // READ PIPELINE
  logic              read_r[S_RD+1:S_TIME];
  logic [ADDR_W-1:0] env_r [S_RD+1:S_TIME];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_TIME; s++) begin
        read_r[s] <= 1'b0;
      end
    end else begin
      read_r[S_RD+1] <= i_read && !i_init_busy;
      for (int s = S_RD + 2; s <= S_TIME; s++) begin
        read_r[s] <= read_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    env_r[S_RD+1] <= i_read_env;
    for (int s = S_RD + 2; s <= S_TIME; s++) begin
      env_r[s] <= env_r[s-1];
    end
  end

  // WRITE PORT
  // A corrected row from a scrub waits for a cycle without a commit or init
  // write.
  logic                          init_wr;
  logic                          drain;
  logic     [        ADDR_W-1:0] fix_env;
  env_cfg_t                      fix_row;
  logic                          we;
  logic     [        ADDR_W-1:0] waddr;
  env_cfg_t                      wdata;
  logic     [ENV_CFG_CODE_W-1:0] wcode;
  logic     [ENV_CFG_CODE_W-1:0] wflip;
  logic     [ ENV_CFG_ROW_W-1:0] wrow;
  logic     [ ENV_CFG_ROW_W-1:0] rrow;

  assign init_wr = i_init_busy && (32'(i_init_idx) < ENVELOPES);
  assign we = init_wr || i_write || drain;
  assign waddr = init_wr ? ADDR_W'(i_init_idx) : i_write ? i_write_env : fix_env;

  // The zero row of init has the zero code, so init bypasses the encoder
  assign wdata = i_write ? i_write_row : fix_row;
  assign wflip = i_write ? ENV_CFG_CODE_W'(i_inject) : '0;

  hm_ecc_enc #(
      .DATA_W(ENV_CFG_W)
  ) u_enc (
      .i_data(wdata),
      .o_code(wcode)
  );

  assign wrow = init_wr ? '0 : {wcode ^ wflip, wdata};

  hm_ram_2p #(
      .DEPTH(ENVELOPES),
      .WIDTH(ENV_CFG_ROW_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_read && !i_init_busy),
      .i_raddr(i_read_env),
      .o_rdata(rrow),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wrow),
      .i_wmask('1)
  );

  // DECODE
  env_cfg_t dec_row;
  logic     dec_corr;
  logic     dec_uncorr;
  env_cfg_t row_r;
  logic     corr_r;
  logic     uncorr_r;

  hm_ecc_dec #(
      .DATA_W(ENV_CFG_W)
  ) u_dec (
      .i_data  (rrow[ENV_CFG_W-1:0]),
      .i_code  (rrow[ENV_CFG_ROW_W-1:ENV_CFG_W]),
      .o_data  (dec_row),
      .o_corr  (dec_corr),
      .o_uncorr(dec_uncorr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r   <= 1'b0;
      uncorr_r <= 1'b0;
    end else begin
      corr_r   <= read_r[S_DEC] && dec_corr;
      uncorr_r <= read_r[S_DEC] && dec_uncorr;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r <= dec_row;
  end

  // FORWARDING
  // A forwarded row written with flipped code bits looks to the reader as the
  // RAM row would: one bit is corrected, two are not.
  assign o_row    = i_fwd ? i_fwd_row : row_r;
  assign o_corr   = i_fwd ? (^i_fwd_inject) : corr_r;
  assign o_uncorr = i_fwd ? (&i_fwd_inject) : uncorr_r;

  // SCRUB WRITE-BACK
  // Commits land at the stage after the time stage, so a commit older than
  // the scrub by up to three cycles lands between its read and its capture,
  // and the hold refuses the capture.
  hm_scrub_hold #(
      .ADDR_W(ADDR_W),
      .DATA_W(ENV_CFG_W),
      .LAG   (S_TIME - S_RD)
  ) u_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture     (i_scrub && read_r[S_TIME] && corr_r),
      .i_capture_addr(env_r[S_TIME]),
      .i_capture_data(row_r),
      .i_write       (i_write),
      .i_write_addr  (i_write_env),
      .i_port_free   (!init_wr && !i_write),
      .o_drain       (drain),
      .o_addr        (fix_env),
      .o_data        (fix_row)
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

  // Reference copy of the last row committed, kept beside the RAM
  env_cfg_t ref_row[ENVELOPES];
  env_cfg_t expect_row;

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      ref_row[ADDR_W'(i_init_idx)] <= '0;
    end else if (i_write) begin
      ref_row[i_write_env] <= i_write_row;
    end
  end

  assign expect_row = (i_write && (i_write_env == env_r[S_TIME])) ? i_write_row
      : ref_row[env_r[S_TIME]];

  a_no_write_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !(i_read || i_write));
  a_env_range :
  assert property (@(posedge i_clk)
    (i_read |-> (32'(i_read_env) < ENVELOPES)) and (i_write |-> (32'(i_write_env) < ENVELOPES)));
  a_one_kind :
  assert property (@(posedge i_clk) !(o_corr && o_uncorr));
  a_read_sees_commits :
  assert property (@(posedge i_clk) (read_r[S_TIME] && !o_uncorr) |-> (o_row == expect_row));

  c_forward :
  cover property (@(posedge i_clk) read_r[S_TIME] && i_fwd);
  c_drain :
  cover property (@(posedge i_clk) drain);
`endif

endmodule
