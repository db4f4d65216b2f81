// ATS state table: SECDED time rows, write-back and forwarding from the older ops in flight.
module hm_ats_state
  import hm_pkg::*;
  import hm_ats_pkg::*;
#(
    parameter  int unsigned                  DEPTH  = NUM_ATS_SCHEDS,
    parameter  logic        [ATS_TIME_W-1:0] INIT   = '0,
    localparam int unsigned                  ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_init_busy,
    input  logic [   INDEX_W-1:0] i_init_idx,
    // read stage
    input  logic                  i_read,
    input  logic [    ADDR_W-1:0] i_addr,
    // decode stage
    input  logic [ATS_TIME_W-1:0] i_lost,         // what a lost row is rewritten with
    // step stage
    input  logic                  i_step_write,
    input  logic [           1:0] i_step_inject,
    input  logic [ATS_TIME_W-1:0] i_next,
    output logic [ATS_TIME_W-1:0] o_time,         // row the step goes on from
    output logic                  o_corr,         // errors of the row the op read
    output logic                  o_uncorr,
    output logic [    ADDR_W-1:0] o_step_addr
);

  localparam int unsigned CODE_W = ecc_code_w(ATS_TIME_W);

  // OP TRACKING
  logic              read_r[1:2];
  logic [ADDR_W-1:0] addr_r[1:3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r[1] <= 1'b0;
      read_r[2] <= 1'b0;
    end else begin
      read_r[1] <= i_read;
      read_r[2] <= read_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r[1] <= i_addr;
    addr_r[2] <= addr_r[1];
    addr_r[3] <= addr_r[2];
  end

  // WRITE-BACK
  logic                  wb_we_r;
  logic [    ADDR_W-1:0] wb_addr_r;
  logic [ATS_TIME_W-1:0] wb_time_r;
  logic [           1:0] wb_inject_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_we_r <= 1'b0;
      wb_inject_r <= '0;
    end else begin
      wb_we_r <= i_step_write;
      wb_inject_r <= i_step_write ? i_step_inject : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_addr_r <= addr_r[3];
    wb_time_r <= i_next;
  end

  // RAM
  logic                  init_wr;
  logic                  we;
  logic [    ADDR_W-1:0] waddr;
  logic [ATS_TIME_W-1:0] wtime;
  logic [    CODE_W-1:0] wcode;
  logic [TIME_RAM_W-1:0] wrow;
  logic [TIME_RAM_W-1:0] rrow;

  assign init_wr = i_init_busy && (32'(i_init_idx) < DEPTH);
  assign we = init_wr || wb_we_r;
  assign waddr = init_wr ? ADDR_W'(i_init_idx) : wb_addr_r;
  assign wtime = init_wr ? INIT : wb_time_r;

  hm_ecc_enc #(
      .DATA_W(ATS_TIME_W)
  ) u_enc (
      .i_data(wtime),
      .o_code(wcode)
  );

  assign wrow = TIME_RAM_W'({wcode ^ CODE_W'(init_wr ? 2'b00 : wb_inject_r), wtime});

  hm_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(TIME_RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (!i_init_busy && i_read),
      .i_raddr(i_addr),
      .o_rdata(rrow),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wrow),
      .i_wmask('1)
  );

  logic unused_pad;
  assign unused_pad = ^rrow[TIME_RAM_W-1:TIME_ROW_W];

  // DECODE
  logic [ATS_TIME_W-1:0] dec_time;
  logic                  dec_corr;
  logic                  dec_uncorr;

  hm_ecc_dec #(
      .DATA_W(ATS_TIME_W)
  ) u_dec (
      .i_data  (rrow[ATS_TIME_W-1:0]),
      .i_code  (rrow[TIME_ROW_W-1:ATS_TIME_W]),
      .o_data  (dec_time),
      .o_corr  (dec_corr),
      .o_uncorr(dec_uncorr)
  );

  // FORWARDING
  // A row written with flipped code bits looks to the op that takes it
  // exactly as the RAM row would: one bit is corrected, two are not.
  logic                  wb_corr;
  logic                  wb_uncorr;
  logic                  step_corr;
  logic                  step_uncorr;
  logic                  ovr_r;
  logic                  ovr_corr_r;
  logic                  ovr_uncorr_r;
  logic [ATS_TIME_W-1:0] ovr_time_r;

  assign wb_corr = ^wb_inject_r;
  assign wb_uncorr = &wb_inject_r;
  assign step_corr = ^i_step_inject;
  assign step_uncorr = &i_step_inject;

  // Write landing while the read is in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_r <= 1'b0;
    end else begin
      ovr_r <= wb_we_r && read_r[1] && (wb_addr_r == addr_r[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    ovr_corr_r   <= wb_corr;
    ovr_uncorr_r <= wb_uncorr;
    ovr_time_r   <= wb_time_r;
  end

  // MERGE
  // The youngest older op wins: the one stepping now, then the write landing
  // now, then the one captured while the read was in flight, then the RAM.
  // The step's own result enters last through one 2:1 mux with an early
  // select, so the loop is the step itself.
  logic                  hit;
  logic                  snoop;
  logic [ATS_TIME_W-1:0] early;
  logic                  early_corr;
  logic                  early_uncorr;
  logic [ATS_TIME_W-1:0] early_time;
  logic                  found_corr;
  logic                  found_uncorr;
  logic [ATS_TIME_W-1:0] time_nxt;

  assign hit   = i_step_write && read_r[2] && (addr_r[3] == addr_r[2]);
  assign snoop = wb_we_r && read_r[2] && (wb_addr_r == addr_r[2]);

  always_comb begin
    if (snoop) begin
      early = wb_time_r;
      early_corr = wb_corr;
      early_uncorr = wb_uncorr;
    end else if (ovr_r) begin
      early = ovr_time_r;
      early_corr = ovr_corr_r;
      early_uncorr = ovr_uncorr_r;
    end else begin
      early = dec_time;
      early_corr = dec_corr;
      early_uncorr = dec_uncorr;
    end
  end

  assign early_time   = early_uncorr ? i_lost : early;
  assign found_corr   = hit ? step_corr : early_corr;
  assign found_uncorr = hit ? step_uncorr : early_uncorr;

  always_comb begin
    if (hit && !step_uncorr) begin
      time_nxt = i_next;
    end else if (hit) begin
      time_nxt = i_lost;
    end else begin
      time_nxt = early_time;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_corr   <= 1'b0;
      o_uncorr <= 1'b0;
    end else begin
      o_corr   <= read_r[2] && found_corr;
      o_uncorr <= read_r[2] && found_uncorr;
    end
  end

  always_ff @(posedge i_clk) begin
    o_time <= time_nxt;
  end

  assign o_step_addr = addr_r[3];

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

  logic hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
    end else begin
      hit_r <= hit;
    end
  end

  a_no_read_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !(i_read || wb_we_r));
  a_hit_writes_back :
  assert property (@(posedge i_clk) hit_r |-> wb_we_r);
  a_one_kind :
  assert property (@(posedge i_clk) !(o_corr && o_uncorr));

  // Reference copy of what each row last had written, kept beside the RAM,
  // to check that the step sees exactly its older ops
  logic [ATS_TIME_W-1:0] ref_time    [DEPTH];
  logic [           1:0] ref_inject  [DEPTH];
  logic                  step_read_r;
  logic [ATS_TIME_W-1:0] expect_time;
  logic                  expect_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_read_r <= 1'b0;
    end else begin
      step_read_r <= read_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      ref_time[ADDR_W'(i_init_idx)]   <= INIT;
      ref_inject[ADDR_W'(i_init_idx)] <= '0;
    end else if (wb_we_r) begin
      ref_time[wb_addr_r]   <= wb_time_r;
      ref_inject[wb_addr_r] <= wb_inject_r;
    end
  end

  assign expect_lost = (wb_we_r && (wb_addr_r == addr_r[3])) ? (&wb_inject_r)
      : (&ref_inject[addr_r[3]]);
  assign expect_time = (wb_we_r && (wb_addr_r == addr_r[3])) ? wb_time_r : ref_time[addr_r[3]];

  a_step_sees_older :
  assert property (@(posedge i_clk)
    (step_read_r && !o_uncorr && !expect_lost) |-> (o_time == expect_time));

  c_hit :
  cover property (@(posedge i_clk) hit);
  c_snoop_and_ovr :
  cover property (@(posedge i_clk) snoop && ovr_r);
`endif

endmodule
