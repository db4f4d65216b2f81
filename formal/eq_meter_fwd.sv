// Miter of the meter forwarding merge and a copy with one planted fault.
`include "fv_common.svh"

module eq_meter_fwd
  import hm_pkg::*;
#(
    parameter int unsigned ADDR_W = 1,
    parameter int unsigned OLDER  = 7
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic         [  ADDR_W-1:0] i_rd_meter,
    input logic                        i_rd_st_op,
    input logic                        i_rd_cfg_op,
    input logic         [  ADDR_W-1:0] i_meter,
    input logic                        i_st_op,
    input logic                        i_cfg_op,
    input meter_state_t                i_dec_st,
    input logic                        i_dec_st_corr,
    input logic                        i_dec_st_uncorr,
    input meter_cfg_t                  i_dec_cfg,
    input logic                        i_dec_cfg_corr,
    input logic                        i_dec_cfg_uncorr,
    input logic         [  ADDR_W-1:0] i_older_meter   [  OLDER],
    input logic                        i_older_st_op   [  OLDER],
    input logic                        i_older_commit  [  OLDER],
    input logic                        i_older_inj     [  OLDER],
    input logic         [  TIME_W-1:0] i_older_t       [OLDER-1],
    input logic         [BUCKET_W-1:0] i_wb_c,
    input logic         [BUCKET_W-1:0] i_wb_e,
    input meter_cfg_t                  i_cmt_cfg,
    input logic         [         1:0] i_inject
);

  // OUTPUTS OF BOTH COPIES
  meter_state_t gold_state;
  logic         gold_st_corr;
  logic         gold_st_uncorr;
  meter_cfg_t   gold_cfg;
  logic         gold_cfg_corr;
  logic         gold_cfg_uncorr;
  logic         gold_hit;
  meter_state_t mutant_state;
  logic         mutant_st_corr;
  logic         mutant_st_uncorr;
  meter_cfg_t   mutant_cfg;
  logic         mutant_cfg_corr;
  logic         mutant_cfg_uncorr;
  logic         mutant_hit;

  `define EQ_FWD_COPY(MODULE, NAME) \
    MODULE #( \
        .ADDR_W(ADDR_W), \
        .OLDER (OLDER) \
    ) NAME ( \
        .i_clk           (i_clk), \
        .i_rst_n         (i_rst_n), \
        .i_rd_meter      (i_rd_meter), \
        .i_rd_st_op      (i_rd_st_op), \
        .i_rd_cfg_op     (i_rd_cfg_op), \
        .i_meter         (i_meter), \
        .i_st_op         (i_st_op), \
        .i_cfg_op        (i_cfg_op), \
        .i_dec_st        (i_dec_st), \
        .i_dec_st_corr   (i_dec_st_corr), \
        .i_dec_st_uncorr (i_dec_st_uncorr), \
        .i_dec_cfg       (i_dec_cfg), \
        .i_dec_cfg_corr  (i_dec_cfg_corr), \
        .i_dec_cfg_uncorr(i_dec_cfg_uncorr), \
        .i_older_meter   (i_older_meter), \
        .i_older_st_op   (i_older_st_op), \
        .i_older_commit  (i_older_commit), \
        .i_older_inj     (i_older_inj), \
        .i_older_t       (i_older_t), \
        .i_wb_c          (i_wb_c), \
        .i_wb_e          (i_wb_e), \
        .i_cmt_cfg       (i_cmt_cfg), \
        .i_inject        (i_inject), \
        .o_state         (NAME``_state), \
        .o_st_corr       (NAME``_st_corr), \
        .o_st_uncorr     (NAME``_st_uncorr), \
        .o_cfg           (NAME``_cfg), \
        .o_cfg_corr      (NAME``_cfg_corr), \
        .o_cfg_uncorr    (NAME``_cfg_uncorr), \
        .o_hit           (NAME``_hit) \
    );

  `EQ_FWD_COPY(hm_meter_fwd, gold)
  `EQ_FWD_COPY(hm_meter_fwd_mut, mutant)
  `undef EQ_FWD_COPY

  // ENVIRONMENT
  // hm_meter resets its configuration op flags, so no configuration op is
  // in the decode stage in the cycle after a reset (task eq_meter.m19_env).
  `FV_RESET_AT_START(i_rst_n)

  logic after_reset_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= !i_rst_n;
  end

  always_comb begin
    if (first_r) begin
      `include "eq_ties.svh"
    end
    if (after_reset_r) begin
      assume (!i_cfg_op);
    end
  end

  // REGISTER MATCH
  // Every register of one copy equals the same register of the other,
  // except the faulty one in the cycle after a reset.
  always_comb begin
    `include "eq_match.svh"
    if (!after_reset_r) begin
      assert (gold.ovr_cfg_r == mutant.ovr_cfg_r);
    end
  end

  // OUTPUTS
  always_comb begin
    assert (gold_state == mutant_state);
    assert (gold_st_corr == mutant_st_corr);
    assert (gold_st_uncorr == mutant_st_uncorr);
    assert (gold_cfg == mutant_cfg);
    assert (gold_cfg_corr == mutant_cfg_corr);
    assert (gold_cfg_uncorr == mutant_cfg_uncorr);
    assert (gold_hit == mutant_hit);
  end

endmodule
