// Random inputs for the envelope wrappers, so that their properties run as concurrent assertions.

module tb_fv_env;
  import hm_pkg::*;
  import hm_envelope_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned LIMIT_W = hm_meter_pkg::LIMIT_W;
  localparam int unsigned FULL_W = 110;
  localparam int unsigned FULL_LIMIT_W = 57;
  localparam longint unsigned FULL_LIMIT_MAX = 64'd134_217_728_000_000_000;
  localparam longint unsigned FULL_D_MAX = (64'd1 << ENV_ELAPSED_W) - 1;
  localparam int unsigned FULL_PROD_W = 100;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // BUCKET STAGE
  logic [             BUCKET_W-1:0] bucket;
  logic [          ENV_OFFER_W-1:0] offer;
  logic [          ENV_OFFER_W-1:0] take;
  logic [              LIMIT_W-1:0] limit;
  logic [          ENV_OFFER_W-1:0] next_base;
  logic [           ENV_PROD_W-1:0] next_cap;
  logic                             pass;
  logic [              LIMIT_W-1:0] bucket_charge;
  logic                             decide;
  logic                             eligible;
  logic                             clamp;
  logic                             fill;
  logic                             hold;
  logic                             fresh;

  fv_hm_envelope_bucket u_bucket (
      .i_clk      (clk),
      .i_bucket   (bucket),
      .i_offer    (offer),
      .i_take     (take),
      .i_limit    (limit),
      .i_next_base(next_base),
      .i_next_cap (next_cap),
      .i_pass     (pass),
      .i_charge   (bucket_charge),
      .i_decide   (decide),
      .i_eligible (eligible),
      .i_clamp    (clamp),
      .i_fill     (fill),
      .i_hold     (hold),
      .i_fresh    (fresh)
  );

  // SATURATION, REDUCED WIDTHS WITH PRODUCTS
  logic [7:0] r_elapsed;
  logic [3:0][3:0][3:0] r_rate;
  logic [3:0][3:0] r_cbs;
  logic [3:0][3:0] r_ebs;
  logic [3:0][3:0] r_c;
  logic [3:0][3:0] r_e;
  logic [3:0] coupling;
  logic cf0;
  logic [1:0] op_member;
  logic op_colored;
  logic yellow_in;
  logic [4:0] r_charge;

  fv_env_saturation u_reduced (
      .i_clk        (clk),
      .i_elapsed    (r_elapsed),
      .i_rate       (r_rate),
      .i_d_saturates(1'b0),
      .i_zero       ('0),
      .i_exact      ('0),
      .i_saturated  ('0),
      .i_cbs        (r_cbs),
      .i_ebs        (r_ebs),
      .i_c          (r_c),
      .i_e          (r_e),
      .i_coupling   (coupling),
      .i_cf0        (cf0),
      .i_member     (op_member),
      .i_colored    (op_colored),
      .i_yellow_in  (yellow_in),
      .i_charge     (r_charge)
  );

  // SATURATION, FULL WIDTHS WITH PRODUCTS OF REAL RATES
  logic [3:0][3:0][FULL_PROD_W-1:0] f_exact;
  logic [3:0][3:0][FULL_PROD_W-1:0] f_sat;
  logic [3:0][3:0] f_zero;
  logic f_d_saturates;
  logic [3:0][FULL_LIMIT_W-1:0] f_cbs;
  logic [3:0][FULL_LIMIT_W-1:0] f_ebs;
  logic [3:0][FULL_LIMIT_W-1:0] f_c;
  logic [3:0][FULL_LIMIT_W-1:0] f_e;
  logic [FULL_LIMIT_W:0] f_charge;

  fv_env_saturation #(
      .FREE     (1'b1),
      .W        (FULL_W),
      .LIMIT_W  (FULL_LIMIT_W),
      .LIMIT_MAX(FULL_LIMIT_MAX),
      .RATE_MIN (1000),
      .D_MAX    (FULL_D_MAX),
      .PROD_W   (FULL_PROD_W),
      .P_LOG2   (ENV_PRODUCT_LOG2)
  ) u_full (
      .i_clk        (clk),
      .i_elapsed    ('0),
      .i_rate       ('0),
      .i_d_saturates(f_d_saturates),
      .i_zero       (f_zero),
      .i_exact      (f_exact),
      .i_saturated  (f_sat),
      .i_cbs        (f_cbs),
      .i_ebs        (f_ebs),
      .i_c          (f_c),
      .i_e          (f_e),
      .i_coupling   (coupling),
      .i_cf0        (cf0),
      .i_member     (op_member),
      .i_colored    (op_colored),
      .i_yellow_in  (yellow_in),
      .i_charge     (f_charge)
  );

  // SATURATION LEMMAS OF ONE STAGE
  localparam int unsigned STAGE_W = 110;
  logic [STAGE_W-1:0] s_bucket;
  logic [STAGE_W-1:0] s_limit;
  logic [STAGE_W-1:0] s_offer_exact;
  logic [STAGE_W-1:0] s_offer_sat;
  logic [STAGE_W-1:0] s_cap_exact;
  logic [STAGE_W-1:0] s_cap_sat;
  logic [STAGE_W-1:0] s_add_exact;
  logic [STAGE_W-1:0] s_add_sat;
  logic [STAGE_W-1:0] s_margin;

  fv_env_sat_stage u_stage (
      .i_clk        (clk),
      .i_bucket     (s_bucket),
      .i_limit      (s_limit),
      .i_offer_exact(s_offer_exact),
      .i_offer_sat  (s_offer_sat),
      .i_cap_exact  (s_cap_exact),
      .i_cap_sat    (s_cap_sat),
      .i_add_exact  (s_add_exact),
      .i_add_sat    (s_add_sat),
      .i_margin     (s_margin)
  );

  // STATE TABLE FORWARDING
  logic fwd_rst_n;
  logic fwd_init_busy;
  logic [INDEX_W-1:0] fwd_init_idx;
  logic fwd_valid;
  logic fwd_st;
  logic fwd_env;
  logic [BUCKET_W-1:0] fwd_t_step;
  logic [2*ENV_RANKS-1:0][BUCKET_W-1:0] fwd_result;

  fv_hm_envelope_state #(
      .ENVELOPES   (2),
      .ISSUE_CYCLES(CYCLES),
      .VALUE_W     (BUCKET_W)
  ) u_state (
      .i_clk   (clk),
      .i_rst_n (fwd_rst_n),
      .i_init_busy(fwd_init_busy),
      .i_init_idx(fwd_init_idx),
      .i_valid (fwd_valid),
      .i_st    (fwd_st),
      .i_env   (fwd_env),
      .i_t_step(fwd_t_step),
      .i_result(fwd_result)
  );

  // Ops on two envelopes in bursts, so that every distance occurs; a reset
  // and the init sweep of both rows now and then
  task automatic drive_state(int n);
    fwd_rst_n = (n % 25_000) >= 3;
    fwd_init_busy = fwd_rst_n && (n % 25_000) < 5;
    fwd_init_idx = INDEX_W'((n % 25_000) - 3);
    fwd_valid = !fwd_init_busy && ($urandom_range(3) != 0);
    fwd_st = ($urandom_range(5) != 0);
    fwd_env = ((n / 40) % 3 == 0) ? 1'b0 : 1'($urandom);
    fwd_t_step = {$urandom, $urandom};
    for (int j = 0; j < 2 * ENV_RANKS; j++) fwd_result[j] = {$urandom, $urandom};
  endtask

  function automatic logic [127:0] wide_random(int unsigned bits);
    logic [127:0] x;
    x = {$urandom, $urandom, $urandom, $urandom};
    return (bits >= 128) ? x : x & ((128'd1 << bits) - 1);
  endfunction

  function automatic logic [127:0] below(logic [127:0] top);
    return (top == '0) ? '0 : wide_random(128) % (top + 1);
  endfunction

  // An exact value often near the ends of the range
  function automatic logic [127:0] pick(logic [127:0] top);
    case ($urandom_range(5))
      0: return '0;
      1: return top;
      2: return below(top >> $urandom_range(60));
      default: return below(top);
    endcase
  endfunction

  localparam logic [127:0] NB_PER_BYTE = 128'd8_000_000_000;
  localparam logic [127:0] BURST_NB = 128'd134_217_728_000_000_000;
  localparam logic [127:0] P_SAT = 128'd1 << ENV_PRODUCT_LOG2;

  task automatic drive_bucket();
    bucket = wide_random(BUCKET_W);
    if ($urandom_range(3) != 0) bucket = below(BURST_NB);
    offer = pick((128'd1 << 64) - 1);
    take = below(offer);
    if ($urandom_range(3) == 0) take = offer;
    limit = pick(BURST_NB);
    next_base = pick((128'd1 << 64) - 1);
    next_cap = pick(P_SAT);
    pass = $urandom_range(1);
    bucket_charge = $urandom_range(1) ? pick(128'd16_383 * NB_PER_BYTE) : pick(BURST_NB);
    decide = 1'b0;
    eligible = $urandom_range(1);
    clamp = 1'b0;
    fill = 1'b0;
    hold = 1'b0;
    case ($urandom_range(5))
      0: clamp = 1'b1;
      1: fill = 1'b1;
      2: hold = 1'b1;
      3, 4: decide = 1'b1;
      default: ;
    endcase
    fresh = ($urandom_range(7) == 0);
  endtask

  task automatic drive_reduced();
    r_elapsed = $urandom_range(255);
    if ($urandom_range(1)) r_elapsed = $urandom_range(70);
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < 4; j++) r_rate[k][j] = ($urandom_range(3) == 0) ? 4'd0 : 4'(3 + $urandom_range(12));
      r_cbs[k] = $urandom_range(15);
      r_ebs[k] = $urandom_range(15);
      r_c[k] = $urandom_range(r_cbs[k]);
      r_e[k] = $urandom_range(r_ebs[k]);
    end
    r_charge = $urandom_range(31);
  endtask

  // Products of rates from 1 kb/s to 40 Gb/s and an elapsed time of up
  // to 2^63 ns, exact and saturated as the RTL saturates them
  task automatic drive_full();
    logic [127:0] d;
    logic [127:0] d_sat;
    logic [127:0] rate;
    d = pick((128'd1 << 63) - 1);
    f_d_saturates = d > FULL_D_MAX;
    d_sat = f_d_saturates ? 128'(FULL_D_MAX) : d;
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < 4; j++) begin
        rate = ($urandom_range(3) == 0) ? '0 : 128'd1000 + below(128'd39_999_999_000);
        f_zero[k][j] = rate == '0;
        f_exact[k][j] = FULL_PROD_W'(rate * d);
        f_sat[k][j] = FULL_PROD_W'((rate * d_sat > P_SAT) ? P_SAT : rate * d_sat);
      end
      f_cbs[k] = pick(BURST_NB);
      f_ebs[k] = pick(BURST_NB);
      f_c[k] = below(f_cbs[k]);
      f_e[k] = below(f_ebs[k]);
    end
    f_charge = pick(BURST_NB);
  endtask

  // A pair of flows: equal, or the saturated one at least the margin and
  // the exact one no smaller
  task automatic related_pair(logic [127:0] margin, output logic [STAGE_W-1:0] x,
                              output logic [STAGE_W-1:0] y);
    y = pick(P_SAT << 2);
    x = y;
    if ($urandom_range(1)) begin
      y = margin + below(P_SAT - margin);
      x = y + pick(128'd1 << 100);
    end
  endtask

  task automatic drive_stage();
    s_limit = pick(BURST_NB);
    s_bucket = below(s_limit);
    s_margin = BURST_NB + below(P_SAT - BURST_NB);
    related_pair(s_margin, s_offer_exact, s_offer_sat);
    related_pair(s_margin, s_add_exact, s_add_sat);
    related_pair(128'd9 * BURST_NB, s_cap_exact, s_cap_sat);
  endtask

  // Cases the run must reach
  localparam int unsigned FWD_GAPS = hm_envelope_pkg::S_WB - hm_envelope_pkg::S_RD + 2;
  int unsigned d_saturated;
  int unsigned product_saturated;
  int unsigned covered;
  int unsigned gap_seen[FWD_GAPS+1];
  int unsigned since[2];

  always @(posedge clk) begin
    if (u_full.d_saturates && u_full.legal) d_saturated++;
    if (!u_full.d_saturates && u_full.product_saturates && u_full.legal) product_saturated++;
    if (u_bucket.want_covered) covered++;
    if (!fwd_rst_n) begin
      since = '{0, 0};
    end else if (fwd_valid && fwd_st) begin
      if (since[fwd_env] >= 1 && since[fwd_env] <= FWD_GAPS) gap_seen[since[fwd_env]]++;
      since[fwd_env] = 0;
    end
    for (int e = 0; e < 2; e++) if (since[e] > 0 || !(fwd_valid && fwd_st && fwd_env == e)) since[e]++;
  end

  initial begin
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      drive_bucket();
      drive_reduced();
      drive_full();
      drive_stage();
      drive_state(n);
      coupling = $urandom;
      cf0 = $urandom;
      op_member = $urandom;
      op_colored = $urandom;
      yellow_in = ($urandom_range(3) == 0);
    end
    @(negedge clk);
    $display("saturated elapsed %0d, saturated product alone %0d, covered charges %0d", d_saturated,
             product_saturated, covered);
    for (int g = 1; g <= FWD_GAPS; g++) $display("state reads %0d cycles behind an op on the envelope %0d", g, gap_seen[g]);
    if (d_saturated == 0 || product_saturated == 0 || covered == 0) $error("the run missed a case it must reach");
    for (int g = 1; g <= FWD_GAPS; g++) if (gap_seen[g] == 0) $error("no state read %0d cycles behind", g);
    $finish;
  end

endmodule
