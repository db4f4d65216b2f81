// Envelope wavefront: eight bucket stages C4 to E1, their offers, limits and charges, and the member's color.
module hm_envelope_wave
  import hm_pkg::*;
  import hm_envelope_pkg::*;
#(
    parameter  int unsigned METERS    = NUM_METERS,
    localparam int unsigned ENVELOPES = METERS / ENV_RANKS,
    localparam int unsigned ADDR_W    = (ENVELOPES > 1) ? $clog2(ENVELOPES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Product stage, registered by the top
    input logic                          i_st,           // op writes the state row
    input logic        [     ADDR_W-1:0] i_env,
    input logic        [            1:0] i_member,       // member of a frame or a commit
    input logic                          i_desc,         // descriptor on an enabled member
    input logic                          i_colorable,    // such a descriptor, rows usable
    input logic                          i_ecc_err,      // such a descriptor on a lost row
    input env_mode_e   [ENV_BUCKETS-1:0] i_mode,
    input logic        [ENV_BUCKETS-1:0] i_zero,         // filled to zero
    input logic                          i_new_limit,    // member clamped or filled to new limits
    input logic                          i_huge,         // limits no bucket reaches
    input logic                          i_fresh,        // lost row, buckets start empty
    input logic                          i_dei,
    input env_member_t [  ENV_RANKS-1:0] i_members,
    input logic                          i_cf0,
    input logic                          i_color_aware,
    input logic                          i_drop_yellow,
    input logic                          i_mark_red_en,

    // Command in flight
    input logic [ENV_LIMIT_W-1:0] i_new_cbs_nb,
    input logic [ENV_LIMIT_W-1:0] i_new_ebs_nb,

    // Products and charge
    input logic [             ENV_RANKS-1:0][ENV_RATES-1:0][ENV_PROD_W-1:0] i_product,
    input logic [hm_meter_pkg::CHARGE_W-1:0]                                i_charge,
    input logic                                                             i_colored,

    // Wavefront
    input  logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] i_bucket,      // bucket j in its stage
    input  logic [     METERS-1:0]               i_latch,
    output logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] o_result,      // bucket j in the stage after
    output logic [  ENV_RANKS-1:0]               o_latch_set,
    output logic [  ENV_RANKS-1:0][ METER_W-1:0] o_latch_meter,

    // Write-back stage
    output logic     [ENV_BUCKETS-1:0][BUCKET_W-1:0] o_wb_bucket,
    output mtr_res_t                                 o_mtr,
    output logic                                     o_mtr_valid
);

  localparam logic [ENV_LIMIT_W-1:0] LIMIT_HUGE = '1;
  localparam int unsigned METER_IDX_W = $clog2(METERS);

  // OP FLAGS
  logic                          st_r         [ S_MUL:S_WB];
  logic                          desc_r       [ S_MUL:S_WB];
  logic                          colorable_r  [S_MUL:S_PRE];
  logic                          ecc_r        [ S_MUL:S_WB];
  logic        [     ADDR_W-1:0] env_r        [ S_MUL:S_WB];
  logic        [            1:0] member_r     [ S_MUL:S_WB];
  env_mode_e   [ENV_BUCKETS-1:0] mode_r       [ S_MUL:S_WB];
  logic        [ENV_BUCKETS-1:0] zero_r       [ S_MUL:S_WB];
  logic                          new_limit_r  [ S_MUL:S_WB];
  logic                          huge_r       [ S_MUL:S_WB];
  logic                          fresh_r      [ S_MUL:S_WB];
  logic                          in_yellow_r  [ S_MUL:S_WB];
  logic                          drop_yellow_r[ S_MUL:S_WB];
  logic                          mark_red_r   [ S_MUL:S_WB];
  env_member_t [  ENV_RANKS-1:0] members_r    [ S_MUL:S_WB];
  logic                          cf0_r        [ S_MUL:S_WB];

  // The inputs are the registers of the product stage
  always_comb begin
    st_r[S_MUL] = i_st;
    desc_r[S_MUL] = i_desc;
    colorable_r[S_MUL] = i_colorable;
    ecc_r[S_MUL] = i_ecc_err;
    env_r[S_MUL] = i_env;
    member_r[S_MUL] = i_member;
    mode_r[S_MUL] = i_mode;
    zero_r[S_MUL] = i_zero;
    new_limit_r[S_MUL] = i_new_limit;
    huge_r[S_MUL] = i_huge;
    fresh_r[S_MUL] = i_fresh;
    in_yellow_r[S_MUL] = i_color_aware && i_dei;
    drop_yellow_r[S_MUL] = i_drop_yellow;
    mark_red_r[S_MUL] = i_mark_red_en;
    members_r[S_MUL] = i_members;
    cf0_r[S_MUL] = i_cf0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_MUL + 1; s <= S_WB; s++) begin
        st_r[s]   <= 1'b0;
        desc_r[s] <= 1'b0;
        ecc_r[s]  <= 1'b0;
      end
      for (int s = S_MUL + 1; s <= S_PRE; s++) begin
        colorable_r[s] <= 1'b0;
      end
    end else begin
      for (int s = S_MUL + 1; s <= S_WB; s++) begin
        st_r[s]   <= st_r[s-1];
        desc_r[s] <= desc_r[s-1];
        ecc_r[s]  <= ecc_r[s-1];
      end
      for (int s = S_MUL + 1; s <= S_PRE; s++) begin
        colorable_r[s] <= colorable_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = S_MUL + 1; s <= S_WB; s++) begin
      env_r[s] <= env_r[s-1];
      member_r[s] <= member_r[s-1];
      mode_r[s] <= mode_r[s-1];
      zero_r[s] <= zero_r[s-1];
      new_limit_r[s] <= new_limit_r[s-1];
      huge_r[s] <= huge_r[s-1];
      fresh_r[s] <= fresh_r[s-1];
      in_yellow_r[s] <= in_yellow_r[s-1];
      drop_yellow_r[s] <= drop_yellow_r[s-1];
      mark_red_r[s] <= mark_red_r[s-1];
      members_r[s] <= members_r[s-1];
      cf0_r[s] <= cf0_r[s-1];
    end
  end

  // PRODUCTS AND CHARGE
  logic [             ENV_RANKS-1:0][ENV_RATES-1:0][ENV_PROD_W-1:0] prod_r   [S_PRE:S_WB-2];
  logic [hm_meter_pkg::CHARGE_W-1:0]                                charge_r [S_PRE:S_WB-2];
  logic                                                             colored_r[  S_PRE:S_WB];

  always_comb begin
    prod_r[S_PRE]    = i_product;
    charge_r[S_PRE]  = i_charge;
    colored_r[S_PRE] = colorable_r[S_PRE] && i_colored;
  end

  always_ff @(posedge i_clk) begin
    for (int s = S_PRE + 1; s <= S_WB - 2; s++) begin
      prod_r[s]   <= prod_r[s-1];
      charge_r[s] <= charge_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_WAVE; s <= S_WB; s++) begin
        colored_r[s] <= 1'b0;
      end
    end else begin
      for (int s = S_WAVE; s <= S_WB; s++) begin
        colored_r[s] <= colored_r[s-1];
      end
    end
  end

  // STAGE INPUTS
  // Everything a stage needs besides its bucket is formed in the stage
  // before and registered, so the loop of a stage is the bucket step alone.
  logic [ENV_BUCKETS-1:0][ENV_OFFER_W-1:0] offer_r;
  logic [ENV_BUCKETS-1:0][ENV_OFFER_W-1:0] take_r;
  logic [ENV_BUCKETS-1:0][ENV_LIMIT_W-1:0] limit_r;
  logic [ENV_BUCKETS-1:0][ENV_OFFER_W-1:0] next_base_r;
  logic [ENV_BUCKETS-1:0][ENV_PROD_W-1:0] next_cap_r;
  logic [ENV_BUCKETS-1:0] pass_r;
  logic [ENV_BUCKETS-1:0][ENV_CHARGE_W-1:0] charge_in_r;
  logic [ENV_BUCKETS-1:0] decide_r;
  logic [ENV_BUCKETS-1:0] eligible_r;

  // Outputs of each stage, registered into the next
  logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] bucket_out;
  logic [ENV_BUCKETS-1:0][ENV_OFFER_W-1:0] ovf;
  logic [ENV_BUCKETS-1:0][ENV_OFFER_W-1:0] next_offer;
  logic [ENV_BUCKETS-1:0][ENV_OFFER_W-1:0] next_take;
  logic [ENV_BUCKETS-1:0] covered;
  logic [ENV_BUCKETS-1:0] latched;
  logic [ENV_RANKS-1:0][ENV_OFFER_W-1:0] oc_r;  // overflow of a committed stage, a stage later
  logic [ENV_RANKS-1:0][ENV_OFFER_W-1:0] oc_late_r;  // the same, two stages later

  // Color state of the op in each stage
  logic green_r[S_WAVE:S_WB];
  logic yellow_r[S_WAVE:S_WB];
  logic latched_r[S_WAVE:S_WB];

  for (genvar j = 0; j < ENV_BUCKETS; j++) begin : g_stage
    localparam int unsigned STAGE = S_WAVE + j;
    localparam int unsigned FORM = STAGE - 1;  // inputs formed here
    localparam int unsigned K = j % ENV_RANKS;  // member of the bucket
    localparam bit EXCESS = (j >= ENV_RANKS);

    // Limit, and the fill limit of the member's own row
    logic [BURST_W-1:0] burst;
    logic [ENV_LIMIT_W-1:0] plain_limit;
    logic [ENV_LIMIT_W-1:0] new_limit;
    logic own;
    logic [ENV_CHARGE_W-1:0] charge_in;

    assign burst = EXCESS ? members_r[FORM][K].ebs : members_r[FORM][K].cbs;
    assign plain_limit = ENV_LIMIT_W'(burst) * ENV_LIMIT_W'(hm_meter_pkg::NB_PER_BYTE);
    assign new_limit = EXCESS ? i_new_ebs_nb : i_new_cbs_nb;
    assign own = (member_r[FORM] == 2'(K));

    always_comb begin
      charge_in = '0;
      case (mode_r[FORM][j])
        ENV_MODE_FILL: begin
          if (zero_r[FORM][j]) begin
            charge_in = '0;
          end else if (new_limit_r[FORM] && own) begin
            charge_in = new_limit;
          end else begin
            charge_in = plain_limit;
          end
        end
        ENV_MODE_CLAMP: charge_in = new_limit;
        default: charge_in = ENV_CHARGE_W'(charge_r[FORM]);
      endcase
    end

    // Offer of the next stage: base and cap products, and whether this
    // stage's overflow is passed on
    logic [ENV_OFFER_W-1:0] next_base;
    logic [ ENV_PROD_W-1:0] next_cap;
    logic                   pass;

    if (j < ENV_RANKS - 1) begin : g_committed
      assign next_base = ENV_OFFER_W'(prod_r[FORM][K+1][ENV_RATE_CIR]);
      assign next_cap = prod_r[FORM][K+1][ENV_RATE_CIR_MAX];
      assign pass = !members_r[FORM][K].coupling;
    end else if (j == ENV_RANKS - 1) begin : g_to_excess
      assign next_base = ENV_OFFER_W'(prod_r[FORM][0][ENV_RATE_EIR])
          + (members_r[FORM][0].coupling ? oc_late_r[0] : '0);
      assign next_cap = prod_r[FORM][0][ENV_RATE_EIR_MAX];
      assign pass = cf0_r[FORM] && !members_r[FORM][ENV_RANKS-1].coupling;
    end else if (j < ENV_BUCKETS - 1) begin : g_excess
      assign next_base = ENV_OFFER_W'(prod_r[FORM][K+1][ENV_RATE_EIR])
          + (members_r[FORM][K+1].coupling ? oc_late_r[K+1] : '0);
      assign next_cap = prod_r[FORM][K+1][ENV_RATE_EIR_MAX];
      assign pass = 1'b1;
    end else begin : g_last
      assign next_base = '0;
      assign next_cap = '0;
      assign pass = 1'b0;
    end

    always_ff @(posedge i_clk) begin
      limit_r[j] <= huge_r[FORM] ? LIMIT_HUGE : plain_limit;
      charge_in_r[j] <= charge_in;
      next_base_r[j] <= next_base;
      next_cap_r[j] <= next_cap;
      pass_r[j] <= pass;
    end

    // Decision flags: the committed stage of the op's member decides green,
    // its excess stage yellow or red for a frame not already green
    logic decide;
    logic eligible;

    if (!EXCESS) begin : g_decide_c
      assign decide   = desc_r[FORM] && own;
      assign eligible = colored_r[FORM] && !in_yellow_r[FORM];
    end else begin : g_decide_e
      assign decide   = desc_r[FORM] && own && !green_r[FORM];
      assign eligible = colored_r[FORM] && !latched_r[FORM];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        decide_r[j]   <= 1'b0;
        eligible_r[j] <= 1'b0;
      end else begin
        decide_r[j]   <= decide;
        eligible_r[j] <= eligible;
      end
    end

    // The latch is tested in the committed stage itself, so that a red frame
    // deciding in the cycle before is seen
    if (!EXCESS) begin : g_latch
      logic [METER_IDX_W-1:0] meter;

      assign meter = METER_IDX_W'({env_r[STAGE], 2'(K)});
      assign latched[j] = decide_r[j] && i_latch[meter];
    end else begin : g_no_latch
      assign latched[j] = 1'b0;
    end

    // A stage without a state op, and every stage in reset, holds its bucket,
    // so the stage never works on the values of a register nothing has
    // written and its checks hold from a random start.
    env_mode_e mode;
    logic      active;

    assign active = i_rst_n && st_r[STAGE];
    assign mode   = active ? mode_r[STAGE][j] : ENV_MODE_HOLD;

    hm_envelope_bucket u_bucket (
        .i_bucket    (i_bucket[j]),
        .i_offer     (offer_r[j]),
        .i_take      (take_r[j]),
        .i_limit     (limit_r[j]),
        .i_next_base (next_base_r[j]),
        .i_next_cap  (next_cap_r[j]),
        .i_pass      (pass_r[j]),
        .i_charge    (charge_in_r[j]),
        .i_decide    (decide_r[j] && active),
        .i_eligible  (eligible_r[j] && !latched[j]),
        .i_clamp     (mode == ENV_MODE_CLAMP),
        .i_fill      (mode == ENV_MODE_FILL),
        .i_hold      (mode == ENV_MODE_HOLD),
        .i_fresh     (fresh_r[STAGE]),
        .i_check     (active),
        .o_bucket    (bucket_out[j]),
        .o_ovf       (ovf[j]),
        .o_next_offer(next_offer[j]),
        .o_next_take (next_take[j]),
        .o_covered   (covered[j])
    );

    always_ff @(posedge i_clk) begin
      o_result[j] <= bucket_out[j];
    end

    // A committed overflow feeds the excess offer of its member, formed two
    // stages after the one that registered it, so it travels with its op.
    if (!EXCESS) begin : g_oc_late
      always_ff @(posedge i_clk) begin
        oc_r[j] <= ovf[j];
        oc_late_r[j] <= oc_r[j];
      end
    end else begin : g_oc_none
      logic unused_ovf;
      assign unused_ovf = ^ovf[j];
    end

    // Stage outputs to the next stage
    if (j < ENV_BUCKETS - 1) begin : g_chain
      always_ff @(posedge i_clk) begin
        offer_r[j+1] <= next_offer[j];
        take_r[j+1]  <= next_take[j];
      end
    end else begin : g_chain_end
      logic unused_chain;
      assign unused_chain = ^{next_offer[j], next_take[j]};
    end

    // Result carried to the write-back
    logic [BUCKET_W-1:0] carry_r[STAGE+1:S_WB];

    always_comb begin
      carry_r[STAGE+1] = o_result[j];
    end

    if (STAGE + 1 < S_WB) begin : g_carry
      always_ff @(posedge i_clk) begin
        for (int s = STAGE + 2; s <= S_WB; s++) begin
          carry_r[s] <= carry_r[s-1];
        end
      end
    end

    assign o_wb_bucket[j] = carry_r[S_WB];
  end

  // FIRST STAGE
  logic [ENV_PROD_W-1:0] first_cir;
  logic [ENV_PROD_W-1:0] first_cap;

  assign first_cir = i_product[0][ENV_RATE_CIR];
  assign first_cap = i_product[0][ENV_RATE_CIR_MAX];

  always_ff @(posedge i_clk) begin
    offer_r[0] <= ENV_OFFER_W'(first_cir);
    take_r[0]  <= ENV_OFFER_W'((first_cir <= first_cap) ? first_cir : first_cap);
  end

  // COLOR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_WAVE; s <= S_WB; s++) begin
        green_r[s]   <= 1'b0;
        yellow_r[s]  <= 1'b0;
        latched_r[s] <= 1'b0;
      end
    end else begin
      green_r[S_WAVE]   <= 1'b0;
      yellow_r[S_WAVE]  <= 1'b0;
      latched_r[S_WAVE] <= 1'b0;
      for (int j = 0; j < ENV_BUCKETS; j++) begin
        green_r[S_WAVE+j+1]   <= green_r[S_WAVE+j] || ((j < ENV_RANKS) && covered[j]);
        yellow_r[S_WAVE+j+1]  <= yellow_r[S_WAVE+j] || ((j >= ENV_RANKS) && covered[j]);
        latched_r[S_WAVE+j+1] <= latched_r[S_WAVE+j] || latched[j];
      end
    end
  end

  // MARK-ALL-RED SETS
  // A frame red on its buckets sets its member's latch in its excess stage
  for (genvar k = 0; k < ENV_RANKS; k++) begin : g_set
    localparam int unsigned STAGE = S_WAVE + ENV_RANKS + k;

    assign o_latch_set[k] = st_r[STAGE] && decide_r[ENV_RANKS+k]
        && colored_r[STAGE] && mark_red_r[STAGE] && !latched_r[STAGE] && !covered[ENV_RANKS+k];
    assign o_latch_meter[k] = METER_W'({env_r[STAGE], 2'(k)});
  end

  // VERDICT
  logic     last_yellow;
  logic     red;
  mtr_res_t mtr_nxt;
  mtr_res_t mtr_r;
  logic     mtr_valid_r;

  assign last_yellow = yellow_r[S_WB-1] || covered[ENV_BUCKETS-1];
  assign red = !green_r[S_WB-1] && !last_yellow;

  always_comb begin
    mtr_nxt = '0;
    if (desc_r[S_WB-1]) begin
      mtr_nxt.metered = colored_r[S_WB-1];
      mtr_nxt.ecc_err = ecc_r[S_WB-1];
      if (colored_r[S_WB-1]) begin
        mtr_nxt.color = red ? COLOR_RED : last_yellow ? COLOR_YELLOW : COLOR_GREEN;
        mtr_nxt.drop  = red || (last_yellow && drop_yellow_r[S_WB-1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mtr_r <= '0;
      mtr_valid_r <= 1'b0;
    end else begin
      mtr_r <= mtr_nxt;
      mtr_valid_r <= desc_r[S_WB-1];
    end
  end

  assign o_mtr = mtr_r;
  assign o_mtr_valid = mtr_valid_r;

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

  localparam logic [ENV_PROD_W-1:0] PROD_MAX = ENV_PROD_W'(1) << ENV_PRODUCT_LOG2;

  logic [ENV_BUCKETS-1:0] st_at;
  logic [ENV_BUCKETS-1:0] updating;

  for (genvar j = 0; j < ENV_BUCKETS; j++) begin : g_check
    localparam int unsigned STAGE = S_WAVE + j;

    assign st_at[j] = st_r[STAGE];
    assign updating[j] = st_r[STAGE] && (mode_r[STAGE][j] == ENV_MODE_UPDATE);

    a_within_limit :
    assert property (@(posedge i_clk) updating[j] |-> (64'(bucket_out[j]) <= 64'(limit_r[j])));
    a_fill_within_limit :
    assert property (@(posedge i_clk)
      (st_r[STAGE] && (mode_r[STAGE][j] inside {ENV_MODE_CLAMP, ENV_MODE_FILL}))
          |-> (64'(bucket_out[j]) <= 64'(charge_in_r[j])));
    a_hold_keeps :
    assert property (@(posedge i_clk)
      (st_r[STAGE] && (mode_r[STAGE][j] == ENV_MODE_HOLD))
          |-> (bucket_out[j] == (fresh_r[STAGE] ? '0 : i_bucket[j])));
    a_cap_saturated :
    assert property (@(posedge i_clk) st_r[STAGE] |-> (next_cap_r[j] <= PROD_MAX));
    a_one_decision :
    assert property (@(posedge i_clk)
      (decide_r[j] && eligible_r[j]) |-> (mode_r[STAGE][j] == ENV_MODE_UPDATE));
  end

  for (genvar k = 0; k < ENV_RANKS; k++) begin : g_check_product
    for (genvar r = 0; r < ENV_RATES; r++) begin : g_rate
      a_product_saturated :
      assert property (@(posedge i_clk) i_product[k][r] <= PROD_MAX);
    end
  end

  a_verdict_is_member :
  assert property (@(posedge i_clk) o_mtr.metered |-> o_mtr_valid);
  a_verdict_idle_zero :
  assert property (@(posedge i_clk) !o_mtr_valid |-> (o_mtr == '0));
  a_lost_not_colored :
  assert property (@(posedge i_clk) o_mtr.ecc_err |-> !o_mtr.metered);
  a_one_color_stage :
  assert property (@(posedge i_clk) !(green_r[S_WB] && yellow_r[S_WB]));
  a_latch_set_red :
  assert property (@(posedge i_clk)
    (|o_latch_set) |-> (desc_r[S_WAVE+ENV_RANKS] || desc_r[S_WAVE+ENV_RANKS+1]
        || desc_r[S_WAVE+ENV_RANKS+2] || desc_r[S_WAVE+ENV_RANKS+3]));

  c_green :
  cover property (@(posedge i_clk) o_mtr.metered && (o_mtr.color == COLOR_GREEN));
  c_yellow :
  cover property (@(posedge i_clk) o_mtr.metered && (o_mtr.color == COLOR_YELLOW));
  c_red :
  cover property (@(posedge i_clk) o_mtr.metered && (o_mtr.color == COLOR_RED));
  c_latched :
  cover property (@(posedge i_clk) |latched);
  c_latch_set :
  cover property (@(posedge i_clk) |o_latch_set);
  c_all_stages_busy :
  cover property (@(posedge i_clk) &st_at);
`endif

endmodule
