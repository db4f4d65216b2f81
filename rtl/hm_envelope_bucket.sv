// One envelope wavefront stage: refill, overflow, next offer, color and charge of one bucket.
module hm_envelope_bucket
  import hm_pkg::*;
  import hm_envelope_pkg::*;
(
    input  logic [    BUCKET_W-1:0] i_bucket,      // loop: previous update's bucket
    input  logic [ ENV_OFFER_W-1:0] i_offer,
    input  logic [ ENV_OFFER_W-1:0] i_take,
    input  logic [ ENV_LIMIT_W-1:0] i_limit,
    input  logic [ ENV_OFFER_W-1:0] i_next_base,
    input  logic [  ENV_PROD_W-1:0] i_next_cap,
    input  logic                    i_pass,
    input  logic [ENV_CHARGE_W-1:0] i_charge,      // T, or a new limit for clamp and fill
    input  logic                    i_decide,
    input  logic                    i_eligible,
    input  logic                    i_clamp,
    input  logic                    i_fill,
    input  logic                    i_hold,
    input  logic                    i_fresh,
    input  logic                    i_check,       // stage holds an op, for the checks only
    output logic [    BUCKET_W-1:0] o_bucket,      // written back, and fed back
    output logic [ ENV_OFFER_W-1:0] o_ovf,         // max(0, B + o - L), zero on hold
    output logic [ ENV_OFFER_W-1:0] o_next_offer,
    output logic [ ENV_OFFER_W-1:0] o_next_take,
    output logic                    o_covered
);

  localparam int unsigned SW = ENV_WORK_W;

  function automatic env_redundant_t csa(logic [SW-1:0] a, logic [SW-1:0] b, logic [SW-1:0] c,
                                         logic cin);
    env_redundant_t r;
    r.sum = a ^ b ^ c;
    r.carry = ((a & b) | (a & c) | (b & c)) << 1;
    r.carry[0] = cin;
    return r;
  endfunction

  function automatic logic [SW-1:0] add3(logic [SW-1:0] a, logic [SW-1:0] b, logic [SW-1:0] c,
                                         logic cin);
    env_redundant_t r;
    r = csa(a, b, c, cin);
    return r.sum + r.carry;
  endfunction

  // TERMS WITHOUT THE BUCKET
  // Offers, caps and limits are exact within ENV_OFFER_W (products arrive
  // saturated at 2^61 and D at 2^51 - 1), so nothing here saturates.
  logic           [         SW-1:0] offer;
  logic           [         SW-1:0] take;
  logic           [         SW-1:0] limit;
  logic           [         SW-1:0] next_base;
  logic           [         SW-1:0] next_cap;
  logic           [         SW-1:0] charge;
  env_redundant_t                   pass_terms;  // o + Pn - L
  env_redundant_t                   take_terms;  // o + Pn - L - Cn
  logic           [ENV_OFFER_W-1:0] base_take;  // min(Pn, Cn)
  logic                             limit_covers;  // L >= T
  logic           [         SW-1:0] limit_charged;  // L - T
  logic           [         SW-1:0] limit_clamped;  // min(L, T)

  assign offer = SW'(i_offer);
  assign take = SW'(i_take);
  assign limit = SW'(i_limit);
  assign next_base = SW'(i_next_base);
  assign next_cap = SW'(i_next_cap);
  assign charge = SW'(i_charge);

  assign pass_terms = csa(offer, next_base, ~limit, 1'b1);
  assign take_terms = csa(pass_terms.sum, pass_terms.carry, ~next_cap, 1'b1);

  assign base_take = (next_base <= next_cap) ? i_next_base : ENV_OFFER_W'(i_next_cap);
  assign limit_covers = (limit >= charge);
  assign limit_charged = limit - charge;
  assign limit_clamped = limit_covers ? charge : limit;

  // LOOP
  logic [BUCKET_W-1:0] base_bucket;
  logic [      SW-1:0] bucket;
  logic [      SW-1:0] refilled;  // B + a
  logic [      SW-1:0] over_full;  // B + a - L
  logic [      SW-1:0] over_offer;  // B + o - L
  logic [      SW-1:0] passed;  // B + o + Pn - L
  logic [      SW-1:0] over_cap;  // B + o + Pn - L - Cn
  logic [      SW-1:0] after_charge;  // B + a - T
  logic                full;
  logic                overflows;
  logic                pass_on;
  logic                refill_covers;
  logic [      SW-1:0] next_bucket;
  logic [      SW-1:0] charged;
  logic [      SW-1:0] clamped;
  logic                color;
  logic                covered;
  logic [      SW-1:0] bucket_out;

  assign base_bucket = i_fresh ? '0 : i_bucket;
  assign bucket = SW'(base_bucket);

  assign refilled = add3(bucket, take, '0, 1'b0);
  assign over_full = add3(bucket, take, ~limit, 1'b1);
  assign over_offer = add3(bucket, offer, ~limit, 1'b1);
  assign passed = add3(bucket, pass_terms.sum, pass_terms.carry, 1'b0);
  assign over_cap = add3(bucket, take_terms.sum, take_terms.carry, 1'b0);
  assign after_charge = add3(bucket, take, ~charge, 1'b1);

  // Fill and overflow
  assign full = !over_full[SW-1];
  assign overflows = !over_offer[SW-1] && !i_hold;
  assign pass_on = i_pass && overflows;
  assign next_bucket = full ? limit : refilled;

  // Charge and clamp
  assign refill_covers = !after_charge[SW-1];
  assign covered = full ? limit_covers : refill_covers;
  assign charged = full ? limit_charged : after_charge;
  assign clamped = full ? limit_clamped : (refill_covers ? charge : refilled);
  assign color = i_decide && i_eligible;

  always_comb begin
    if (i_hold) begin
      bucket_out = bucket;
    end else if (i_fill) begin
      bucket_out = charge;
    end else if (i_clamp) begin
      bucket_out = clamped;
    end else if (color && covered) begin
      bucket_out = charged;
    end else begin
      bucket_out = next_bucket;
    end
  end

  // OUTPUTS
  assign o_bucket = bucket_out[BUCKET_W-1:0];
  assign o_ovf = overflows ? over_offer[ENV_OFFER_W-1:0] : '0;
  assign o_next_offer = pass_on ? passed[ENV_OFFER_W-1:0] : i_next_base;
  assign o_next_take = !pass_on ? base_take :
      over_cap[SW-1] ? passed[ENV_OFFER_W-1:0] : next_cap[ENV_OFFER_W-1:0];
  assign o_covered = color && covered;

  // ASSERTIONS
`ifdef SYNTHESIS
  logic unused_check;
  assign unused_check = i_check;
`else
  // The module has no clock, so the checks are deferred to the end of the
  // time step. They hold only for a stage with an op, because an empty stage
  // carries whatever its registers held from a random start.
  logic [SW-1:0] over_ref;
  logic [SW-1:0] ovf_ref;
  logic [SW-1:0] next_offer_ref;
  logic [SW-1:0] bucket_limit;

  assign over_ref = bucket + offer - limit;
  assign ovf_ref = (over_ref[SW-1] || i_hold) ? '0 : over_ref;
  assign next_offer_ref = next_base + (i_pass ? ovf_ref : '0);
  assign bucket_limit = (i_clamp || i_fill) ? charge : limit;

  always_comb begin
    a_one_mode :
    assert final ($onehot0({i_hold, i_fill, i_clamp, color}) !== 1'b0)
    else $error("hm_envelope_bucket: more than one of hold, fill, clamp and color");
    a_within_limit :
    assert final ((!i_check || (i_hold || (bucket_out <= bucket_limit))) !== 1'b0)
    else $error("hm_envelope_bucket: bucket %0d above its limit %0d", bucket_out, bucket_limit);
    a_bucket_fits :
    assert final ((!i_check || (bucket_out < (SW'(1) << BUCKET_W))) !== 1'b0)
    else $error("hm_envelope_bucket: bucket %0d does not fit", bucket_out);
    a_hold_keeps :
    assert final ((!i_check || (!i_hold || ((o_bucket == base_bucket) && (o_ovf == '0)))) !== 1'b0)
    else $error("hm_envelope_bucket: hold changed the bucket or overflowed");
    a_ovf_exact :
    assert final ((!i_check || (SW'(o_ovf) == ovf_ref)) !== 1'b0)
    else $error("hm_envelope_bucket: overflow %0d, expected %0d", o_ovf, ovf_ref);
    a_next_offer_exact :
    assert final ((!i_check || (SW'(o_next_offer) == next_offer_ref)) !== 1'b0)
    else $error("hm_envelope_bucket: next offer %0d, expected %0d", o_next_offer, next_offer_ref);
    a_next_take_capped :
    assert final ((!i_check || ((o_next_take <= o_next_offer) && (SW'(o_next_take) <= next_cap)
        && ((o_next_take == o_next_offer) || (SW'(o_next_take) == next_cap)))) !== 1'b0)
    else
      $error(
          "hm_envelope_bucket: next take %0d is not min(%0d, %0d)",
          o_next_take,
          o_next_offer,
          next_cap
      );
    a_offer_fits :
    assert final ((!i_check || (passed[SW-1:ENV_OFFER_W] == '0 || !pass_on)) !== 1'b0)
    else $error("hm_envelope_bucket: next offer beyond ENV_OFFER_W");
    a_covered_only_colored :
    assert final ((!i_check || (!o_covered || color)) !== 1'b0)
    else $error("hm_envelope_bucket: covered without a decision");
  end
`endif

endmodule
