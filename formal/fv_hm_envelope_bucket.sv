// Formal wrapper of one envelope bucket stage against a reference stage written from the specification.
module fv_hm_envelope_bucket
  import hm_pkg::*;
  import hm_envelope_pkg::*;
(
    input logic                             i_clk,
    input logic [             BUCKET_W-1:0] i_bucket,
    input logic [          ENV_OFFER_W-1:0] i_offer,
    input logic [          ENV_OFFER_W-1:0] i_take,
    input logic [          ENV_LIMIT_W-1:0] i_limit,
    input logic [          ENV_OFFER_W-1:0] i_next_base,
    input logic [           ENV_PROD_W-1:0] i_next_cap,
    input logic                             i_pass,
    input logic [         ENV_CHARGE_W-1:0] i_charge,
    input logic                             i_decide,
    input logic                             i_eligible,
    input logic                             i_clamp,
    input logic                             i_fill,
    input logic                             i_hold,
    input logic                             i_fresh
);

  // Exact work width: every sum below stays under 2^70
  localparam int unsigned W = 72;

  logic [   BUCKET_W-1:0] bucket;
  logic [ENV_OFFER_W-1:0] ovf;
  logic [ENV_OFFER_W-1:0] next_offer;
  logic [ENV_OFFER_W-1:0] next_take;
  logic                   covered;

  hm_envelope_bucket u_bucket (
      .i_bucket    (i_bucket),
      .i_offer     (i_offer),
      .i_take      (i_take),
      .i_limit     (i_limit),
      .i_next_base (i_next_base),
      .i_next_cap  (i_next_cap),
      .i_pass      (i_pass),
      .i_charge    (i_charge),
      .i_decide    (i_decide),
      .i_eligible  (i_eligible),
      .i_clamp     (i_clamp),
      .i_fill      (i_fill),
      .i_hold      (i_hold),
      .i_fresh     (i_fresh),
      .i_check     (1'b1),
      .o_bucket    (bucket),
      .o_ovf       (ovf),
      .o_next_offer(next_offer),
      .o_next_take (next_take),
      .o_covered   (covered)
  );

  // REFERENCE STAGE
  logic [W-1:0] b;
  logic [W-1:0] limit;
  logic [W-1:0] charge;
  logic [W-1:0] refreshed;
  logic [W-1:0] want_bucket;
  logic [W-1:0] want_ovf;
  logic [W-1:0] want_next_offer;
  logic [W-1:0] want_next_take;
  logic         want_covered;
  logic         stage_ok;

  always_comb begin
    b = i_fresh ? '0 : W'(i_bucket);
    limit = W'(i_limit);
    charge = W'(i_charge);
    refreshed = (b + W'(i_take) >= limit) ? limit : b + W'(i_take);
    want_ovf = (b + W'(i_offer) > limit) ? b + W'(i_offer) - limit : '0;
    want_covered = 1'b0;
    want_bucket = refreshed;
    if (i_hold) begin
      want_bucket = b;
      want_ovf = '0;
    end else if (i_fill) begin
      want_bucket = charge;
    end else if (i_clamp) begin
      want_bucket = (refreshed < charge) ? refreshed : charge;
    end else if (i_decide && i_eligible && refreshed >= charge) begin
      want_covered = 1'b1;
      want_bucket  = refreshed - charge;
    end
    want_next_offer = W'(i_next_base) + (i_pass ? want_ovf : '0);
    want_next_take = (want_next_offer < W'(i_next_cap)) ? want_next_offer : W'(i_next_cap);

    stage_ok = (W'(bucket) == want_bucket) && (W'(ovf) == want_ovf)
        && (W'(next_offer) == want_next_offer) && (W'(next_take) == want_next_take)
        && (covered == want_covered);
  end

  // Inputs of a legal stage: offers and bases below 2^64 (the chain stays
  // below 2^65), a take no larger than its offer, a cap product at most
  // 2^61, a limit and a charge or new limit of at most 2^24 octets, at
  // most one of the commit modes, and no coloring with a commit mode
  logic legal;

  always_comb begin
    legal = (i_offer < (ENV_OFFER_W'(1) << 64)) && (i_next_base < (ENV_OFFER_W'(1) << 64))
        && (i_take <= i_offer) && (i_next_cap <= (ENV_PROD_W'(1) << ENV_PRODUCT_LOG2))
        && (W'(i_limit) <= W'(BURST_MAX) * W'(hm_meter_pkg::NB_PER_BYTE))
        && (W'(i_charge) <= W'(BURST_MAX) * W'(hm_meter_pkg::NB_PER_BYTE))
        && ($countones({i_clamp, i_fill, i_hold}) <= 1)
        && !(i_decide && (i_clamp || i_fill || i_hold));
  end

`ifdef FORMAL
  always_comb begin
    assume (legal);
    f_stage : assert (stage_ok);
  end
`else
  // CONCURRENT FORM
  a_stage :
  assert property (@(posedge i_clk) legal |-> stage_ok);
`endif

endmodule
