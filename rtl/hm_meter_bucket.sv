// Meter bucket step: refill, clamp, coupling overflow, color and charge.
module hm_meter_bucket
  import hm_pkg::*;
#(
    parameter int unsigned LIMIT_W  = BUCKET_W + 1,  // bucket limit in nano-bits
    parameter int unsigned REFILL_W = LIMIT_W + 1,   // saturated refill product
    parameter int unsigned CHARGE_W = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stage before the step
    input logic                       i_valid,        // op writes the meter state
    input logic                       i_colored,
    input logic                       i_commit,
    input logic                       i_refill,
    input logic                       i_hold,         // keep the buckets, configuration unusable
    input logic                       i_clear,
    input logic                       i_bypass,       // op one stage ahead is on the same meter
    input logic                       i_fresh,        // buckets restart empty, ignore older ops
    input meter_mode_e                i_mode,
    input logic                       i_coupling,
    input logic                       i_color_aware,
    input logic                       i_drop_yellow,
    input logic                       i_mark_red_en,
    input logic                       i_dei,
    input logic        [REFILL_W-1:0] i_refill_c,
    input logic        [REFILL_W-1:0] i_refill_e,
    input logic        [ LIMIT_W-1:0] i_cbs_nb,
    input logic        [ LIMIT_W-1:0] i_ebs_nb,
    input logic        [CHARGE_W-1:0] i_charge,
    input logic        [ LIMIT_W-1:0] i_new_cbs_nb,
    input logic        [ LIMIT_W-1:0] i_new_ebs_nb,
    input logic        [BUCKET_W-1:0] i_c,
    input logic        [BUCKET_W-1:0] i_e,
    input logic                       i_latch,
    input logic                       i_lane,         // envelope set the latch in this cycle

    // Stage after the step
    output logic   [BUCKET_W-1:0] o_c,
    output logic   [BUCKET_W-1:0] o_e,
    output logic                  o_latch,
    output logic                  o_metered,
    output color_e                o_color,
    output logic                  o_drop,
    output logic                  o_latch_set
);

  // Signed width with room for sums of two buckets and two refills
  localparam int unsigned SW = REFILL_W + 3;
  localparam logic [SW-1:0] HUGE = SW'(1) << (REFILL_W);

  function automatic logic [SW-1:0] add3(logic [SW-1:0] a, logic [SW-1:0] b, logic [SW-1:0] c,
                                         logic cin);
    logic [SW-1:0] s;
    logic [SW-1:0] k;
    s = a ^ b ^ c;
    k = ((a & b) | (a & c) | (b & c)) << 1;
    k[0] = cin;
    return s + k;
  endfunction

  function automatic logic [SW-1:0] add4(logic [SW-1:0] a, logic [SW-1:0] b, logic [SW-1:0] c,
                                         logic [SW-1:0] d, logic [1:0] cin);
    logic [SW-1:0] s1;
    logic [SW-1:0] k1;
    logic [SW-1:0] s2;
    logic [SW-1:0] k2;
    s1 = a ^ b ^ c;
    k1 = ((a & b) | (a & c) | (b & c)) << 1;
    k1[0] = cin[0];
    s2 = s1 ^ k1 ^ d;
    k2 = ((s1 & k1) | (s1 & d) | (k1 & d)) << 1;
    k2[0] = cin[1];
    return s2 + k2;
  endfunction

  // PRECOMPUTE
  // Every constant the step compares against or adds is formed here, so the
  // step itself is one carry-save layer and one carry chain per result.
  logic [SW-1:0] pc;
  logic [SW-1:0] pe;
  logic [SW-1:0] cbs_e;
  logic [SW-1:0] ebs_e;
  logic [SW-1:0] chg;
  logic [SW-1:0] thr_c;
  logic [SW-1:0] thr_e;

  assign pc = SW'(i_refill_c);
  assign pe = SW'(i_refill_e);
  assign cbs_e = i_hold ? HUGE : SW'(i_cbs_nb);
  assign ebs_e = i_hold ? HUGE : SW'(i_ebs_nb);
  assign chg = SW'(i_charge);
  // A commit reuses the charge compares to clamp to its new limits
  assign thr_c = i_commit ? SW'(i_new_cbs_nb) : chg;
  assign thr_e = i_commit ? SW'(i_new_ebs_nb) : chg;

  logic [SW-1:0] n_csat_r;  // x >= CBS - Pc: committed bucket fills
  logic [SW-1:0] n_esat_n_r;  // y >= EBS - Pe: excess bucket fills, no overflow
  logic [SW-1:0] n_esat_o_r;  // x + y >= EBS - Q: excess bucket fills with overflow
  logic [SW-1:0] n_ct_r;  // x + Pc >= threshold
  logic [SW-1:0] n_et_n_r;  // y + Pe >= threshold
  logic [SW-1:0] n_et_o_r;  // x + y + Q >= threshold
  logic [SW-1:0] q_r;  // Pe + Pc - CBS
  logic [SW-1:0] pc_r;
  logic [SW-1:0] pe_r;
  logic [SW-1:0] cbs_r;
  logic [SW-1:0] ebs_r;
  logic [SW-1:0] d_cbs_r;
  logic [SW-1:0] d_ebs_r;
  logic [SW-1:0] d_pc_r;
  logic [SW-1:0] d_pe_r;
  logic [SW-1:0] d_q_r;
  logic [SW-1:0] thr_c_r;
  logic [SW-1:0] thr_e_r;
  logic          cbs_ge_t_r;
  logic          ebs_ge_t_r;

  always_ff @(posedge i_clk) begin
    n_csat_r <= add3(pc, ~cbs_e, '0, 1'b1);
    n_esat_n_r <= add3(pe, ~ebs_e, '0, 1'b1);
    n_esat_o_r <= add4(pe, pc, ~cbs_e, ~ebs_e, 2'b11);
    n_ct_r <= add3(pc, ~thr_c, '0, 1'b1);
    n_et_n_r <= add3(pe, ~thr_e, '0, 1'b1);
    n_et_o_r <= add4(pe, pc, ~cbs_e, ~thr_e, 2'b11);
    q_r <= add3(pe, pc, ~cbs_e, 1'b1);
    pc_r <= pc;
    pe_r <= pe;
    cbs_r <= cbs_e;
    ebs_r <= ebs_e;
    d_cbs_r <= add3(cbs_e, ~chg, '0, 1'b1);
    d_ebs_r <= add3(ebs_e, ~chg, '0, 1'b1);
    d_pc_r <= add3(pc, ~chg, '0, 1'b1);
    d_pe_r <= add3(pe, ~chg, '0, 1'b1);
    d_q_r <= add4(pe, pc, ~cbs_e, ~chg, 2'b11);
    thr_c_r <= thr_c;
    thr_e_r <= thr_e;
    cbs_ge_t_r <= (cbs_e >= thr_c);
    ebs_ge_t_r <= (ebs_e >= thr_e);
  end

  // Op flags of the step stage
  logic valid_r;
  logic colored_r;
  logic commit_r;
  logic refill_r;
  logic clear_r;
  logic bypass_r;
  logic latch_bypass_r;
  logic coupled_r;
  logic rfc_r;
  logic in_yellow_r;
  logic drop_yellow_r;
  logic mark_red_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      colored_r <= 1'b0;
      commit_r <= 1'b0;
      clear_r <= 1'b0;
      bypass_r <= 1'b0;
      latch_bypass_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      colored_r <= i_valid && i_colored;
      commit_r <= i_valid && i_commit;
      clear_r <= i_valid && i_clear;
      bypass_r <= i_valid && i_bypass && !i_fresh;
      latch_bypass_r <= i_valid && i_bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    refill_r <= i_refill;
    coupled_r <= (i_mode == MODE_MEF) && i_coupling;
    rfc_r <= (i_mode == MODE_RFC2698);
    in_yellow_r <= i_color_aware && i_dei;
    drop_yellow_r <= i_drop_yellow;
    mark_red_en_r <= i_mark_red_en;
  end

  logic [BUCKET_W-1:0] c_in_r;
  logic [BUCKET_W-1:0] e_in_r;
  logic                latch_in_r;
  logic                lane_in_r;

  always_ff @(posedge i_clk) begin
    c_in_r <= i_c;
    e_in_r <= i_e;
    latch_in_r <= i_latch;
    lane_in_r <= i_lane;
  end

  // STEP
  logic [BUCKET_W-1:0] c_out_r;
  logic [BUCKET_W-1:0] e_out_r;
  logic                latch_out_r;

  logic [      SW-1:0] x;
  logic [      SW-1:0] y;
  logic                latch;
  logic                c_sat;
  logic                ovf;
  logic                e_sat;
  logic                c_ge_t;
  logic                e_ge_t;
  logic [      SW-1:0] c_ref;
  logic [      SW-1:0] e_ref;
  logic [      SW-1:0] c_chg;
  logic [      SW-1:0] e_chg;
  logic                green;
  logic                yellow;
  logic                red;
  logic                take_c;
  logic                take_e;
  logic [      SW-1:0] c_fin;
  logic [      SW-1:0] e_fin;
  logic                latch_fin;
  logic                latch_set;

  // The only feedback is the previous op's result on the same meter. An
  // envelope set in the last cycle is missing from that result, so it is
  // added here.
  assign x = bypass_r ? SW'(c_out_r) : SW'(c_in_r);
  assign y = bypass_r ? SW'(e_out_r) : SW'(e_in_r);
  assign latch = (latch_bypass_r ? latch_out_r : latch_in_r) || lane_in_r;

  // Sums of the step, one carry-save layer and one carry chain each
  logic [SW-1:0] s_csat;
  logic [SW-1:0] s_esat_n;
  logic [SW-1:0] s_esat_o;
  logic [SW-1:0] s_ct;
  logic [SW-1:0] s_et_n;
  logic [SW-1:0] s_et_o;

  assign s_csat = add3(x, n_csat_r, '0, 1'b0);
  assign s_esat_n = add3(y, n_esat_n_r, '0, 1'b0);
  assign s_esat_o = add3(x, y, n_esat_o_r, 1'b0);
  assign s_ct = add3(x, n_ct_r, '0, 1'b0);
  assign s_et_n = add3(y, n_et_n_r, '0, 1'b0);
  assign s_et_o = add3(x, y, n_et_o_r, 1'b0);

  // Fill state
  assign c_sat = !s_csat[SW-1];
  assign ovf = coupled_r && c_sat;
  assign e_sat = ovf ? !s_esat_o[SW-1] : !s_esat_n[SW-1];

  // Buckets against the charge or the new limits
  assign c_ge_t = c_sat ? cbs_ge_t_r : !s_ct[SW-1];
  assign e_ge_t = e_sat ? ebs_ge_t_r : ovf ? !s_et_o[SW-1] : !s_et_n[SW-1];

  // Refilled and charged buckets
  assign c_ref = c_sat ? cbs_r : add3(x, pc_r, '0, 1'b0);
  assign e_ref = e_sat ? ebs_r : ovf ? add3(x, y, q_r, 1'b0) : add3(y, pe_r, '0, 1'b0);
  assign c_chg = c_sat ? d_cbs_r : add3(x, d_pc_r, '0, 1'b0);
  assign e_chg = e_sat ? d_ebs_r : ovf ? add3(x, y, d_q_r, 1'b0) : add3(y, d_pe_r, '0, 1'b0);

  // Color
  always_comb begin
    if (rfc_r) begin
      red = latch || !e_ge_t;
      yellow = !red && (in_yellow_r || !c_ge_t);
      green = !red && !yellow;
      take_c = green;
      take_e = green || yellow;
    end else begin
      green = !latch && !in_yellow_r && c_ge_t;
      yellow = !latch && !green && e_ge_t;
      red = !green && !yellow;
      take_c = green;
      take_e = yellow;
    end
  end

  // Results
  always_comb begin
    if (commit_r) begin
      c_fin = (refill_r || c_ge_t) ? thr_c_r : c_ref;
      e_fin = (refill_r || e_ge_t) ? thr_e_r : e_ref;
    end else if (colored_r) begin
      c_fin = take_c ? c_chg : c_ref;
      e_fin = take_e ? e_chg : e_ref;
    end else begin
      c_fin = c_ref;
      e_fin = e_ref;
    end
  end

  assign latch_set = colored_r && mark_red_en_r && red && !latch;
  assign latch_fin = !clear_r && (latch || latch_set);

  always_ff @(posedge i_clk) begin
    c_out_r <= c_fin[BUCKET_W-1:0];
    e_out_r <= e_fin[BUCKET_W-1:0];
    latch_out_r <= latch_fin;
  end

  logic   metered_r;
  color_e color_r;
  logic   drop_r;
  logic   latch_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metered_r <= 1'b0;
      color_r <= COLOR_GREEN;
      drop_r <= 1'b0;
      latch_set_r <= 1'b0;
    end else begin
      metered_r <= colored_r;
      color_r <= !colored_r ? COLOR_GREEN : red ? COLOR_RED : yellow ? COLOR_YELLOW : COLOR_GREEN;
      drop_r <= colored_r && (red || (yellow && drop_yellow_r));
      latch_set_r <= latch_set;
    end
  end

  assign o_c = c_out_r;
  assign o_e = e_out_r;
  assign o_latch = latch_out_r;
  assign o_metered = metered_r;
  assign o_color = color_r;
  assign o_drop = drop_r;
  assign o_latch_set = latch_set_r;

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

  logic [SW-1:0] limit_c;
  logic [SW-1:0] limit_e;

  assign limit_c = commit_r ? thr_c_r : cbs_r;
  assign limit_e = commit_r ? thr_e_r : ebs_r;

  a_c_within_limit :
  assert property (@(posedge i_clk)
    valid_r |-> (!c_fin[SW-1] && (c_fin <= limit_c)));
  a_e_within_limit :
  assert property (@(posedge i_clk)
    valid_r |-> (!e_fin[SW-1] && (e_fin <= limit_e)));
  a_c_fits :
  assert property (@(posedge i_clk)
    valid_r |-> (c_fin < (SW'(1) << BUCKET_W)));
  a_e_fits :
  assert property (@(posedge i_clk)
    valid_r |-> (e_fin < (SW'(1) << BUCKET_W)));
  a_one_color :
  assert property (@(posedge i_clk) colored_r |-> $onehot(
      {green, yellow, red}
  ));
  a_commit_not_colored :
  assert property (@(posedge i_clk) !(commit_r && colored_r));
  a_latch_set_once :
  assert property (@(posedge i_clk) latch_set |-> !latch);
`endif

endmodule
