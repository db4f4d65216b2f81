// Formal wrapper of the ATS step alone against a reference step written from the specification.
module fv_hm_ats_step
  import hm_pkg::*;
  import hm_ats_pkg::*;
#(
    parameter logic [15:0] LEMMAS = '1  // the lemmas that the lemma task proves
) (
    input logic                         i_clk,
    input logic        [ATS_TIME_W-1:0] i_bet,
    input logic        [ATS_TIME_W-1:0] i_get,
    input logic        [ATS_TIME_W-1:0] i_tau,
    input logic signed [     AGE_W-1:0] i_age,        // ns
    input logic        [ ATS_DUR_W-1:0] i_d,
    input logic        [ATS_FULL_W-1:0] i_f,
    input logic        [ ATS_RES_W-1:0] i_residence,  // ns
    input logic        [           2:0] i_which
);

  localparam int unsigned W = ATS_TIME_W;
  localparam logic [2:0] DO_NONE = 3'd0;
  localparam logic [2:0] DO_FRAME = 3'd1;
  localparam logic [2:0] DO_VISIT = 3'd2;
  localparam logic [2:0] DO_VISIT_S = 3'd3;  // a sweep row with a scheduler and no group
  localparam logic [2:0] DO_READ_S = 3'd4;
  localparam logic [2:0] DO_READ_G = 3'd5;
  localparam logic [2:0] DO_RESET_S = 3'd6;
  localparam logic [2:0] DO_RESET_G = 3'd7;
  localparam logic [W-1:0] WINDOW = W'(1) << 69;
  localparam logic [W-1:0] NS = W'(1) << ATS_FRAC;

  // TERMS
  logic [W-1:0] d;
  logic [W-1:0] f;
  logic [W-1:0] a;
  logic [W-1:0] res;
  logic [W-1:0] floor_s;
  logic [W-1:0] floor_g;
  logic         frame;
  logic         raise_s;
  logic         raise_g;
  logic         reset_s;
  logic         reset_g;

  assign d = W'(i_d);
  assign f = W'(i_f);
  assign a = i_tau - (W'(i_age) << ATS_FRAC);
  assign res = W'(i_residence) << ATS_FRAC;
  assign floor_s = i_tau + BET_FLOOR_OFS;
  assign floor_g = i_tau + GET_FLOOR_OFS;
  assign frame = i_which == DO_FRAME;
  assign raise_s = i_which inside {DO_VISIT, DO_VISIT_S, DO_READ_S};
  assign raise_g = i_which inside {DO_VISIT, DO_READ_G};
  assign reset_s = i_which == DO_RESET_S;
  assign reset_g = i_which == DO_RESET_G;

  logic [       W-1:0] next_bet;
  logic [       W-1:0] next_get;
  logic                residence;
  logic [ATS_NS_W-1:0] elig;

  hm_ats_step u_step (
      .i_bet      (i_bet),
      .i_get      (i_get),
      .i_frame    (frame),
      .i_raise_s  (raise_s),
      .i_raise_g  (raise_g),
      .i_reset_s  (reset_s),
      .i_reset_g  (reset_g),
      .i_d        (d),
      .i_d_neg    (-d),
      .i_f        (f),
      .i_d_ceil   (d + CEIL_OFS),
      .i_a        (a),
      .i_a_ceil   (a + CEIL_OFS),
      .i_a_d      (a - d),
      .i_a_f      (a - f),
      .i_a_fd     (a - (f - d)),
      .i_fd       (f - d),
      .i_f2d      (f - (d << 1)),
      .i_f_ge_d   (f >= d),
      .i_ar       (a + res),
      .i_ar_d     (a + res - d),
      .i_floor_s  (floor_s),
      .i_floor_g  (floor_g),
      .o_bet      (next_bet),
      .o_get      (next_get),
      .o_residence(residence),
      .o_elig     (elig)
  );

  // REFERENCE
  // Times compare through their difference taken as a signed number
  function automatic logic later(logic [W-1:0] x, logic [W-1:0] y);
    logic [W-1:0] diff;
    diff = x - y;
    return !diff[W-1] && (diff != '0);
  endfunction

  function automatic logic [W-1:0] latest(logic [W-1:0] x, logic [W-1:0] y);
    return later(y, x) ? y : x;
  endfunction

  logic [       W-1:0] t;
  logic [       W-1:0] e;
  logic [       W-1:0] e_up;
  logic                want_residence;
  logic [       W-1:0] want_bet;
  logic [       W-1:0] want_get;
  logic [ATS_NS_W-1:0] want_elig;
  logic                rows_ok;
  logic                outcome_ok;
  logic                shape_ok;
  logic [        15:0] lemmas;

  always_comb begin
    t = i_bet + d;
    e = latest(latest(a, i_get), t);
    e_up = (e >> ATS_FRAC) + W'(e[ATS_FRAC-1:0] != '0);
    want_elig = e_up[ATS_NS_W-1:0];
    want_residence = frame && ((e - a) > res);
    want_bet = i_bet;
    want_get = i_get;
    if (frame && !want_residence) begin
      want_get = e;
      want_bet = latest(t, e - (f - d));
    end
    if (raise_s) want_bet = latest(i_bet, floor_s);
    if (raise_g) want_get = latest(i_get, floor_g);
    if (reset_s) want_bet = floor_s;
    if (reset_g) want_get = floor_g;

    // Each compare and sum of the step against the one the reference makes
    lemmas[0] = u_step.t_above_a == later(t, a);
    lemmas[1] = u_step.g_above_a == later(i_get, a);
    lemmas[2] = u_step.t_above_g == later(t, i_get);
    lemmas[3] = u_step.t_late == later(t, a + res);
    lemmas[4] = u_step.g_late == later(i_get, a + res);
    lemmas[5] = u_step.t_keeps_a == !later(a - (f - d), t);
    lemmas[6] = u_step.t_keeps_g == !later(i_get - (f - d), t);
    lemmas[7] = u_step.s_floor == later(floor_s, i_bet);
    lemmas[8] = u_step.g_floor == later(floor_g, i_get);
    lemmas[9] = later(t - (f - d), t) == (f < d);
    lemmas[10] = ((e - a) > res) == (later(t, a + res) || later(i_get, a + res));
    lemmas[11] = u_step.t_fd == t - (f - d);
    lemmas[12] = u_step.t_ceil[W-1:ATS_FRAC] == t[W-1:ATS_FRAC] + (t[ATS_FRAC-1:0] != '0);
    lemmas[13] = u_step.g_ceil[W-1:ATS_FRAC] == i_get[W-1:ATS_FRAC] + (i_get[ATS_FRAC-1:0] != '0);
    lemmas[14] = u_step.i_a_ceil[W-1:ATS_FRAC] == a[W-1:ATS_FRAC] + (a[ATS_FRAC-1:0] != '0);
    lemmas[15] = u_step.t == t;

    rows_ok = (next_bet == want_bet) && (next_get == want_get);
    outcome_ok = (residence == want_residence) && (!frame || want_residence || elig == want_elig);
    shape_ok = frame || !residence;
  end

`ifdef FORMAL
  // ENVIRONMENT
  // Every stored time is within 2^69 units of the op's time, and the
  // arrival, d, f and the residence time are within their ranges
  always_comb begin
    assume (i_age >= -(AGE_W'(1) << 10) && i_age <= (AGE_W'(1) << 13));
    assume (((i_bet - i_tau + WINDOW) < (WINDOW << 1)));
    assume (((i_get - i_tau + WINDOW) < (WINDOW << 1)));
  end

  // PROPERTIES
  // The lemma task proves each compare and sum of the step, and the step
  // task proves the rows and outcome from them
  always_comb begin
`ifdef FV_STEP_LEMMAS
    f_step_lemmas : assert (&(lemmas | ~LEMMAS));
`else
    assume (&lemmas);
    f_step_rows : assert (rows_ok);
    f_step_outcome : assert (outcome_ok);
    f_step_shape : assert (shape_ok);
`endif
  end
`else
  // CONCURRENT FORM
  a_step_rows :
  assert property (@(posedge i_clk) rows_ok);
  a_step_outcome :
  assert property (@(posedge i_clk) outcome_ok);
  a_step_shape :
  assert property (@(posedge i_clk) shape_ok);
  a_step_lemmas :
  assert property (@(posedge i_clk) &lemmas);
`endif

endmodule
