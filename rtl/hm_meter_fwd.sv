// Meter read merge: RAM rows overridden by older ops that have not written back.
module hm_meter_fwd
  import hm_pkg::*;
#(
    parameter int unsigned ADDR_W = 10,
    parameter int unsigned OLDER  = 7    // stages from the time step to the write-back
) (
    input logic i_clk,
    input logic i_rst_n,

    // Op with its RAM read in flight
    input logic [ADDR_W-1:0] i_rd_meter,
    input logic              i_rd_st_op,
    input logic              i_rd_cfg_op,

    // Op with its RAM data
    input logic         [ADDR_W-1:0] i_meter,
    input logic                      i_st_op,
    input logic                      i_cfg_op,
    input meter_state_t              i_dec_st,
    input logic                      i_dec_st_corr,
    input logic                      i_dec_st_uncorr,
    input meter_cfg_t                i_dec_cfg,
    input logic                      i_dec_cfg_corr,
    input logic                      i_dec_cfg_uncorr,

    // Older stages, youngest first; the last one is the write-back
    input logic [  ADDR_W-1:0] i_older_meter [  OLDER],
    input logic                i_older_st_op [  OLDER],
    input logic                i_older_commit[  OLDER],
    input logic                i_older_inj   [  OLDER],
    input logic [  TIME_W-1:0] i_older_t     [OLDER-1],  // from the stage after the time step
    input logic [BUCKET_W-1:0] i_wb_c,
    input logic [BUCKET_W-1:0] i_wb_e,

    // Command in flight
    input meter_cfg_t       i_cmt_cfg,
    input logic       [1:0] i_inject,

    output meter_state_t o_state,
    output logic         o_st_corr,
    output logic         o_st_uncorr,
    output meter_cfg_t   o_cfg,
    output logic         o_cfg_corr,
    output logic         o_cfg_uncorr,
    output logic         o_hit          // the op one stage ahead is on this meter
);

  localparam int unsigned WB = OLDER - 1;

  logic              wb_st;
  logic              wb_commit;
  logic [ADDR_W-1:0] wb_meter;
  logic [TIME_W-1:0] wb_t;

  assign wb_st = i_older_st_op[WB];
  assign wb_commit = i_older_commit[WB];
  assign wb_meter = i_older_meter[WB];
  assign wb_t = i_older_t[WB-1];

  // A forwarded row that was written with flipped code bits must look to the
  // reader exactly as the RAM row would: one bit is corrected, two are not.
  logic inj_corr;
  logic inj_uncorr;

  assign inj_corr   = ^i_inject;
  assign inj_uncorr = &i_inject;

  // WRITES LANDING WHILE THE READ IS IN FLIGHT
  logic                ovr_st_r;
  logic                ovr_cfg_r;
  logic                ovr_inj_r;
  logic [BUCKET_W-1:0] ovr_c_r;
  logic [BUCKET_W-1:0] ovr_e_r;
  logic [  TIME_W-1:0] ovr_t_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_st_r  <= 1'b0;
      ovr_cfg_r <= 1'b0;
    end else begin
      ovr_st_r  <= wb_st && i_rd_st_op && (wb_meter == i_rd_meter);
      ovr_cfg_r <= wb_commit && i_rd_cfg_op && (wb_meter == i_rd_meter);
    end
  end

  always_ff @(posedge i_clk) begin
    ovr_inj_r <= i_older_inj[WB];
    ovr_c_r   <= i_wb_c;
    ovr_e_r   <= i_wb_e;
    ovr_t_r   <= wb_t;
  end

  // STATE
  logic              snoop;
  logic [    WB-2:0] t_match;
  logic              tfwd_hit;
  logic              tfwd_inj;
  logic [TIME_W-1:0] tfwd_t;
  logic              inj;
  logic              from_ram;

  assign snoop = wb_st && i_st_op && (wb_meter == i_meter);

  // Last-update times of older ops that have stepped but not written back.
  // The op one stage ahead is still stepping and is taken in the next cycle.
  always_comb begin
    for (int k = 0; k < WB - 1; k++) begin
      t_match[k] = i_older_st_op[k+1] && (i_older_meter[k+1] == i_meter);
    end
    tfwd_inj = 1'b0;
    tfwd_t   = '0;
    for (int k = WB - 2; k >= 0; k--) begin
      if (t_match[k]) begin
        tfwd_inj = i_older_inj[k+1];
        tfwd_t   = i_older_t[k];
      end
    end
  end

  assign tfwd_hit = |t_match;

  always_comb begin
    inj = 1'b0;
    if (snoop) begin
      o_state.c_bucket = i_wb_c;
      o_state.e_bucket = i_wb_e;
      o_state.t_last = wb_t;
      inj = i_older_inj[WB];
    end else if (ovr_st_r) begin
      o_state.c_bucket = ovr_c_r;
      o_state.e_bucket = ovr_e_r;
      o_state.t_last = ovr_t_r;
      inj = ovr_inj_r;
    end else begin
      o_state = i_dec_st;
    end
    if (tfwd_hit) begin
      o_state.t_last = tfwd_t;
      inj = tfwd_inj;
    end
  end

  assign from_ram = !snoop && !ovr_st_r && !tfwd_hit;
  assign o_st_corr = from_ram ? i_dec_st_corr : (inj && inj_corr);
  assign o_st_uncorr = from_ram ? i_dec_st_uncorr : (inj && inj_uncorr);
  assign o_hit = i_older_st_op[0] && i_st_op && (i_older_meter[0] == i_meter);

  // CONFIGURATION
  // A commit installs its configuration for every younger op, so any commit
  // between this op's read and the write-back supersedes the RAM row.
  logic cfg_new;

  always_comb begin
    cfg_new = ovr_cfg_r;
    for (int k = 0; k <= WB; k++) begin
      cfg_new = cfg_new || (i_older_commit[k] && (i_older_meter[k] == i_meter));
    end
    cfg_new = cfg_new && i_cfg_op;
  end

  assign o_cfg = cfg_new ? i_cmt_cfg : i_dec_cfg;
  assign o_cfg_corr = cfg_new ? inj_corr : i_dec_cfg_corr;
  assign o_cfg_uncorr = cfg_new ? inj_uncorr : i_dec_cfg_uncorr;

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

  logic [OLDER:0] commit_any;
  logic [OLDER:0] commit_here;

  always_comb begin
    for (int k = 0; k < OLDER; k++) begin
      commit_any[k]  = i_older_commit[k];
      commit_here[k] = i_older_commit[k] && (i_older_meter[k] == i_meter);
    end
    commit_any[OLDER]  = ovr_cfg_r;
    commit_here[OLDER] = ovr_cfg_r;
  end

  // One register holds the command, so one commit at most may be in flight
  a_one_commit_in_flight :
  assert property (@(posedge i_clk) $onehot0(commit_any));
  a_cfg_from_one_commit :
  assert property (@(posedge i_clk) cfg_new |-> $onehot(commit_here));
  a_commit_writes_state :
  assert property (@(posedge i_clk)
    i_older_commit[WB] |-> i_older_st_op[WB]);
  a_inj_is_state_write :
  assert property (@(posedge i_clk)
    (i_older_inj[0] |-> i_older_st_op[0]) and (i_older_inj[WB] |-> i_older_st_op[WB]));
  a_state_reads_cfg :
  assert property (@(posedge i_clk)
    (i_rd_st_op |-> i_rd_cfg_op) and (i_st_op |-> i_cfg_op));

  c_snoop_and_ovr :
  cover property (@(posedge i_clk) snoop && ovr_st_r);
  c_two_time_sources :
  cover property (@(posedge i_clk) !$onehot0(t_match));
`endif

endmodule
