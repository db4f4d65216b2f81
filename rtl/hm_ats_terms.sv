// Products and terms of the ATS step, from the configuration row to the step registers.
module hm_ats_terms
  import hm_pkg::*;
  import hm_ats_pkg::*;
#(
    localparam int unsigned W = ATS_TIME_W
) (
    input  logic                       i_clk,
    // At S_CFG_OUT
    input  logic [ATS_BYTE_TIME_W-1:0] i_p,
    input  logic [        BURST_W-1:0] i_cbs,
    input  logic [          LEN_W-1:0] i_n,
    // At S_MUL - 1
    input  logic [              W-1:0] i_tau,      // ATS time of the op
    input  logic [          AGE_W-1:0] i_age,
    // At S_DEC
    input  logic [              W-1:0] i_dec_tau,
    input  logic [              W-1:0] i_dec_res,  // max_residence x 2^20
    // Terms at S_STEP
    output logic [              W-1:0] o_d,
    output logic [              W-1:0] o_d_neg,
    output logic [              W-1:0] o_f,
    output logic [              W-1:0] o_d_ceil,
    output logic [              W-1:0] o_a,
    output logic [              W-1:0] o_a_ceil,
    output logic [              W-1:0] o_a_d,
    output logic [              W-1:0] o_a_f,
    output logic [              W-1:0] o_a_fd,
    output logic [              W-1:0] o_fd,
    output logic [              W-1:0] o_f2d,
    output logic                       o_f_ge_d,
    output logic [              W-1:0] o_ar,
    output logic [              W-1:0] o_ar_d,
    output logic [              W-1:0] o_floor_s,
    output logic [              W-1:0] o_floor_g
);

  // PRODUCTS
  // d = n x P and f = cbs x P, each from two partial products.
  localparam int unsigned N_LO_W = LEN_W / 2;
  localparam int unsigned CBS_LO_W = BURST_W / 2;
  localparam int unsigned S_PP = S_MUL - 1;

  logic [ATS_BYTE_TIME_W-1:0] p_r    [S_CFG_OUT+1:S_PP-1];
  logic [        BURST_W-1:0] cbs_r  [S_CFG_OUT+1:S_PP-1];
  logic [          LEN_W-1:0] n_r    [S_CFG_OUT+1:S_PP-1];
  logic [      ATS_DUR_W-1:0] d_lo_r;
  logic [      ATS_DUR_W-1:0] d_hi_r;
  logic [       ATS_FULL_W:0] f_lo_r;
  logic [       ATS_FULL_W:0] f_hi_r;
  logic [              W-1:0] d_r;
  logic [              W-1:0] f_r;

  always_ff @(posedge i_clk) begin
    p_r[S_CFG_OUT+1]   <= i_p;
    cbs_r[S_CFG_OUT+1] <= i_cbs;
    n_r[S_CFG_OUT+1]   <= i_n;
    for (int s = S_CFG_OUT + 2; s < S_PP; s++) begin
      p_r[s]   <= p_r[s-1];
      cbs_r[s] <= cbs_r[s-1];
      n_r[s]   <= n_r[s-1];
    end
    d_lo_r <= ATS_DUR_W'(n_r[S_PP-1][N_LO_W-1:0]) * ATS_DUR_W'(p_r[S_PP-1]);
    d_hi_r <= ATS_DUR_W'(n_r[S_PP-1][LEN_W-1:N_LO_W]) * ATS_DUR_W'(p_r[S_PP-1]);
    f_lo_r <= (ATS_FULL_W + 1)'(cbs_r[S_PP-1][CBS_LO_W-1:0]) * (ATS_FULL_W + 1)'(p_r[S_PP-1]);
    f_hi_r <= (ATS_FULL_W + 1)'(cbs_r[S_PP-1][BURST_W-1:CBS_LO_W]) * (ATS_FULL_W + 1)'(p_r[S_PP-1]);
    d_r <= W'(d_lo_r) + (W'(d_hi_r) << N_LO_W);
    f_r <= W'(f_lo_r) + (W'(f_hi_r) << CBS_LO_W);
  end

  // FIRST TERM STAGE
  // The terms are formed over two stages, one two-input add each, and
  // registered into the step.
  logic [W-1:0] a_r;
  logic [W-1:0] pre_a_r;
  logic [W-1:0] pre_d_r;
  logic [W-1:0] pre_f_r;
  logic [W-1:0] pre_d_neg_r;
  logic [W-1:0] pre_d_ceil_r;
  logic [W-1:0] pre_a_ceil_r;
  logic [W-1:0] pre_a_d_r;
  logic [W-1:0] pre_a_f_r;
  logic [W-1:0] pre_fd_r;
  logic         pre_f_ge_d_r;

  always_ff @(posedge i_clk) begin
    a_r <= i_tau - (W'($signed(i_age)) << ATS_FRAC);
    pre_a_r <= a_r;
    pre_d_r <= d_r;
    pre_f_r <= f_r;
    pre_d_neg_r <= -d_r;
    pre_d_ceil_r <= d_r + CEIL_OFS;
    pre_a_ceil_r <= a_r + CEIL_OFS;
    pre_a_d_r <= a_r - d_r;
    pre_a_f_r <= a_r - f_r;
    pre_fd_r <= f_r - d_r;
    pre_f_ge_d_r <= (f_r >= d_r);
  end

  // SECOND TERM STAGE
  logic [W-1:0] step_d_r;
  logic [W-1:0] step_d_neg_r;
  logic [W-1:0] step_f_r;
  logic [W-1:0] step_d_ceil_r;
  logic [W-1:0] step_a_r;
  logic [W-1:0] step_a_ceil_r;
  logic [W-1:0] step_a_d_r;
  logic [W-1:0] step_a_f_r;
  logic [W-1:0] step_a_fd_r;
  logic [W-1:0] step_fd_r;
  logic [W-1:0] step_f2d_r;
  logic         step_f_ge_d_r;
  logic [W-1:0] step_ar_r;
  logic [W-1:0] step_ar_d_r;
  logic [W-1:0] step_floor_s_r;
  logic [W-1:0] step_floor_g_r;

  always_ff @(posedge i_clk) begin
    step_d_r <= pre_d_r;
    step_d_neg_r <= pre_d_neg_r;
    step_f_r <= pre_f_r;
    step_d_ceil_r <= pre_d_ceil_r;
    step_a_r <= pre_a_r;
    step_a_ceil_r <= pre_a_ceil_r;
    step_a_d_r <= pre_a_d_r;
    step_a_f_r <= pre_a_f_r;
    step_a_fd_r <= pre_a_f_r + pre_d_r;
    step_fd_r <= pre_fd_r;
    step_f2d_r <= pre_fd_r - pre_d_r;
    step_f_ge_d_r <= pre_f_ge_d_r;
    step_ar_r <= pre_a_r + i_dec_res;
    step_ar_d_r <= pre_a_d_r + i_dec_res;
    step_floor_s_r <= i_dec_tau + BET_FLOOR_OFS;
    step_floor_g_r <= i_dec_tau + GET_FLOOR_OFS;
  end

  assign o_d = step_d_r;
  assign o_d_neg = step_d_neg_r;
  assign o_f = step_f_r;
  assign o_d_ceil = step_d_ceil_r;
  assign o_a = step_a_r;
  assign o_a_ceil = step_a_ceil_r;
  assign o_a_d = step_a_d_r;
  assign o_a_f = step_a_f_r;
  assign o_a_fd = step_a_fd_r;
  assign o_fd = step_fd_r;
  assign o_f2d = step_f2d_r;
  assign o_f_ge_d = step_f_ge_d_r;
  assign o_ar = step_ar_r;
  assign o_ar_d = step_ar_d_r;
  assign o_floor_s = step_floor_s_r;
  assign o_floor_g = step_floor_g_r;

endmodule
