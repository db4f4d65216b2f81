// Reference of one envelope update in exact wide integers, with no saturation.
package env_ref_pkg;
  import hm_pkg::*;

  typedef logic signed [127:0] big_t;

  localparam big_t NB_PER_BYTE = 128'sd8_000_000_000;
  localparam longint unsigned REBASE = 64'd1 << REBASE_LOG2;
  localparam big_t ELAPSED_MAX = (big_t'(1) <<< ENV_ELAPSED_W) - 1;
  localparam big_t PRODUCT_MAX = big_t'(1) <<< ENV_PRODUCT_LOG2;

  // Member k at index k
  typedef struct {
    big_t c[ENV_RANKS];
    big_t e[ENV_RANKS];
    logic [TIME_W-1:0] t_last;
  } env_ref_t;

  // What an update did, for the cover points
  typedef struct {
    bit c_cap[ENV_RANKS];      // the cap changed the committed bucket
    bit e_cap[ENV_RANKS];
    bit c_full[ENV_RANKS];
    bit e_full[ENV_RANKS];
    bit to_excess[ENV_RANKS];  // CF passed a committed overflow to the excess bucket
    bit down[ENV_RANKS];       // committed overflow passed to the next rank
    bit cf0_fed;               // rank 1's committed overflow fed rank 4's excess bucket
    bit e1_lost;
    bit d_saturates;
    bit product_saturates;
  } env_ref_info_t;

  function automatic big_t cbs_nb(meter_cfg_t row);
    return big_t'(row.cbs) * NB_PER_BYTE;
  endfunction

  function automatic big_t ebs_nb(meter_cfg_t row);
    return big_t'(row.ebs) * NB_PER_BYTE;
  endfunction

  function automatic big_t charge_nb(meter_cfg_t row, int unsigned length);
    int signed octets;
    octets = int'(length) + int'(row.overhead);
    return (octets > 0) ? big_t'(octets) * NB_PER_BYTE : big_t'(0);
  endfunction

  function automatic big_t min_big(big_t x, big_t y);
    return (x < y) ? x : y;
  endfunction

  function automatic big_t max_zero(big_t x);
    return (x > 0) ? x : big_t'(0);
  endfunction

  // Time step on t_last at time t: the elapsed time, exact
  function automatic big_t elapsed(ref env_ref_t s, input logic [TIME_W-1:0] t);
    longint signed diff;
    diff = longint'(t - s.t_last);
    if (diff >= 0) begin
      s.t_last = t;
      return big_t'(diff);
    end
    if (diff < -longint'(REBASE)) s.t_last = t;
    return big_t'(0);
  endfunction

  // Both chains over elapsed time d with the buckets the last update left
  function automatic void refill(ref env_ref_t s, input env_cfg_t env,
                                 input meter_cfg_t row[ENV_RANKS], input big_t d,
                                 ref env_ref_info_t info);
    big_t o_c[ENV_RANKS];
    big_t offer;
    big_t carry;
    big_t cap;
    big_t limit;
    big_t level;

    info = '{default: 0};
    info.d_saturates = d > ELAPSED_MAX;
    for (int k = 0; k < ENV_RANKS; k++) begin
      if (big_t'(row[k].cir) * d > PRODUCT_MAX || big_t'(row[k].eir) * d > PRODUCT_MAX
          || big_t'(env.member[k].cir_max) * d > PRODUCT_MAX
          || big_t'(env.member[k].eir_max) * d > PRODUCT_MAX)
        info.product_saturates = 1'b1;
    end

    // Committed chain, rank 4 first
    carry = 0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      offer = big_t'(row[k].cir) * d + carry;
      cap = big_t'(env.member[k].cir_max) * d;
      limit = cbs_nb(row[k]);
      level = s.c[k] + min_big(offer, cap);
      o_c[k] = max_zero(s.c[k] + offer - limit);
      info.c_cap[k] = (cap < offer) && (s.c[k] + cap < limit);
      info.c_full[k] = level >= limit;
      s.c[k] = min_big(level, limit);
      carry = row[k].coupling ? big_t'(0) : o_c[k];
      info.down[k] = !row[k].coupling && (o_c[k] > 0) && (k < ENV_RANKS - 1);
      info.to_excess[k] = row[k].coupling && (o_c[k] > 0);
    end

    // Excess chain, fed from rank 1's committed overflow with CF0
    carry = (env.cf0 && !row[ENV_RANKS-1].coupling) ? o_c[ENV_RANKS-1] : big_t'(0);
    info.cf0_fed = carry > 0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      offer = big_t'(row[k].eir) * d + carry + (row[k].coupling ? o_c[k] : big_t'(0));
      cap = big_t'(env.member[k].eir_max) * d;
      limit = ebs_nb(row[k]);
      level = s.e[k] + min_big(offer, cap);
      carry = max_zero(s.e[k] + offer - limit);
      info.e_cap[k] = (cap < offer) && (s.e[k] + cap < limit);
      info.e_full[k] = level >= limit;
      s.e[k] = min_big(level, limit);
    end
    info.e1_lost = carry > 0;
  endfunction

  // Coloring of member k on its refreshed buckets: CIR/EIR rules, a
  // latched frame is red and charges nothing
  function automatic color_e color(ref env_ref_t s, input int unsigned k, input big_t charge,
                                   input bit yellow_in, input bit latched);
    if (latched) return COLOR_RED;
    if (!yellow_in && s.c[k] >= charge) begin
      s.c[k] -= charge;
      return COLOR_GREEN;
    end
    if (s.e[k] >= charge) begin
      s.e[k] -= charge;
      return COLOR_YELLOW;
    end
    return COLOR_RED;
  endfunction

  // Every bucket full, zero for a member whose row is lost
  function automatic void fill(ref env_ref_t s, input meter_cfg_t row[ENV_RANKS],
                               input bit bad[ENV_RANKS]);
    for (int k = 0; k < ENV_RANKS; k++) begin
      s.c[k] = bad[k] ? big_t'(0) : cbs_nb(row[k]);
      s.e[k] = bad[k] ? big_t'(0) : ebs_nb(row[k]);
    end
  endfunction

  function automatic env_ref_t empty(logic [TIME_W-1:0] t_last);
    env_ref_t s;
    for (int k = 0; k < ENV_RANKS; k++) begin
      s.c[k] = 0;
      s.e[k] = 0;
    end
    s.t_last = t_last;
    return s;
  endfunction

endpackage
