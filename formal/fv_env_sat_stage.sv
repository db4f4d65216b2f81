// Lemmas of the saturation argument for one envelope bucket stage, at full width.
module fv_env_sat_stage
  import hm_pkg::*;
#(
    parameter  bit          SAT_SUMS = 1'b1,  // overflows and sums saturate at 2^61 too
    localparam int unsigned W        = 110    // exact products and sums stay below 2^105
) (
    input logic          i_clk,
    input logic [W-1:0]  i_bucket,
    input logic [W-1:0]  i_limit,
    input logic [W-1:0]  i_offer_exact,
    input logic [W-1:0]  i_offer_sat,
    input logic [W-1:0]  i_cap_exact,
    input logic [W-1:0]  i_cap_sat,
    input logic [W-1:0]  i_add_exact,    // a second flow joining the offer
    input logic [W-1:0]  i_add_sat,
    input logic [W-1:0]  i_margin        // K, the margin of the offer
);

  localparam logic [W-1:0] S = W'(BURST_MAX) * W'(64'd8_000_000_000);
  localparam logic [W-1:0] P = W'(1) << ENV_PRODUCT_LOG2;
  localparam logic [W-1:0] SAT_MIN = W'(ENV_RATE_MIN) * ((W'(1) << ENV_ELAPSED_W) - 1);

  function automatic logic [W-1:0] min2(logic [W-1:0] x, logic [W-1:0] y);
    return (x < y) ? x : y;
  endfunction

  // The two computations agree, or the saturated one has at least k and
  // the exact one no less
  function automatic logic related(logic [W-1:0] x, logic [W-1:0] y, logic [W-1:0] k);
    return (x == y) || (y >= k && x >= y);
  endfunction

  function automatic logic [W-1:0] overflow(logic [W-1:0] b, logic [W-1:0] o, logic [W-1:0] l);
    return (b + o > l) ? b + o - l : '0;
  endfunction

  logic [W-1:0] bucket_exact;
  logic [W-1:0] bucket_sat;
  logic [W-1:0] ovf_exact;
  logic [W-1:0] ovf_sat;
  logic [W-1:0] sum_sat;
  logic         legal;
  logic         stage_ok;
  logic         sum_ok;
  logic         bounds_ok;

  always_comb begin
    bucket_exact = min2(i_limit, i_bucket + min2(i_offer_exact, i_cap_exact));
    bucket_sat = min2(i_limit, i_bucket + min2(i_offer_sat, i_cap_sat));
    ovf_exact = overflow(i_bucket, i_offer_exact, i_limit);
    ovf_sat = overflow(i_bucket, i_offer_sat, i_limit);
    if (SAT_SUMS) ovf_sat = min2(ovf_sat, P);
    sum_sat = i_offer_sat + i_add_sat;
    if (SAT_SUMS) sum_sat = min2(sum_sat, P);

    // Flows below 2^104, a bucket within its limit, a margin of at least
    // S, offers related at that margin and caps at 9S
    legal = (i_offer_exact < (W'(1) << 104)) && (i_add_exact < (W'(1) << 104))
        && (i_cap_exact < (W'(1) << 104)) && (i_limit <= S) && (i_bucket <= i_limit)
        && (i_margin >= S) && (i_margin <= P)
        && related(i_offer_exact, i_offer_sat, i_margin)
        && related(i_add_exact, i_add_sat, i_margin)
        && related(i_cap_exact, i_cap_sat, W'(9) * S);

    // The bucket is the same, and the overflow passed on is related at a
    // margin one limit smaller
    stage_ok = (bucket_exact == bucket_sat) && related(ovf_exact, ovf_sat, i_margin - S);
    // Two related flows add to a related flow
    sum_ok = related(i_offer_exact + i_add_exact, sum_sat, i_margin);
    // A saturated product at least 1 kb/s is at least 9S and at most 2^61
    bounds_ok = (W'(9) * S < SAT_MIN) && (SAT_MIN < P);
  end

`ifdef FORMAL
  always_comb begin
    assume (legal);
    f_sat_stage : assert (stage_ok);
    f_sat_sum : assert (sum_ok);
    f_sat_bounds : assert (bounds_ok);
  end
`else
  // CONCURRENT FORM
  a_sat_stage :
  assert property (@(posedge i_clk) legal |-> stage_ok);
  a_sat_sum :
  assert property (@(posedge i_clk) legal |-> sum_ok);
  a_sat_bounds :
  assert property (@(posedge i_clk) bounds_ok);
`endif

endmodule
