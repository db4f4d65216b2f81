// One step of a recovery function: latent error points, reset timer, then the frame's verdict.
module hm_seqrec_step
  import hm_pkg::*;
  import hm_seqrec_pkg::*;
(
    input  logic                         i_clk,        // assertions only
    input  logic                         i_rst_n,
    input  seq_state_t                   i_state,      // row the op goes on from
    input  seq_cfg_t                     i_cfg,
    input  logic       [     TICK_W-1:0] i_tick,
    input  logic                         i_frame,      // descriptor that reaches recovery
    input  logic                         i_visit,      // sweep visit
    input  logic                         i_arm,        // configuration write
    input  logic       [     TICK_W-1:0] i_arm_test,   // tick plus the test period
    input  logic       [     TICK_W-1:0] i_arm_reset,  // tick plus the reset period
    input  logic                         i_reset,      // CMD_RESET
    input  logic                         i_clear,      // CMD_CLEAR
    input  logic                         i_seq_valid,
    input  logic       [  SEQ_NUM_W-1:0] i_seq_num,
    output seq_state_t                   o_state,
    output logic                         o_drop,
    output reason_e                      o_reason,
    output logic                         o_recovered,
    output logic       [NUM_SEQ_CNT-1:0] o_inc,
    output logic       [ SEQ_LOST_W-1:0] o_lost,
    output logic                         o_latent      // lat_flag goes from clear to set
);

  localparam int unsigned SUM_W = SEQ_ACC_W + 2;
  localparam int unsigned SHIFT_W = $clog2(SEQ_HIST_W);
  localparam logic signed [SUM_W-1:0] ACC_MAX = SUM_W'((64'(1) << (SEQ_ACC_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] ACC_MIN = -ACC_MAX;

  logic run;

  assign run = i_frame || i_visit;

  // LATENT ERROR POINTS
  logic [   TICK_W-1:0] test_gap;
  logic [   TICK_W-1:0] reset_gap;
  logic                 test_due;
  logic                 reset_due;
  logic [SEQ_ACC_W-1:0] acc_abs;
  logic                 acc_over;
  logic                 flag_set;

  assign test_gap  = i_tick - i_state.lat_test_tick;
  assign reset_gap = i_tick - i_state.lat_reset_tick;
  assign test_due  = run && i_state.lat_run && !test_gap[TICK_W-1];
  assign reset_due = run && i_state.lat_run && !reset_gap[TICK_W-1];
  // Unsigned, so that -2^31 still compares as 2^31
  assign acc_abs   = i_state.lat_acc[SEQ_ACC_W-1] ? SEQ_ACC_W'(-i_state.lat_acc) : i_state.lat_acc;
  assign acc_over  = (acc_abs > i_cfg.lat_diff);
  assign flag_set  = test_due && acc_over;

  // RESET TIMER
  logic [TICK_W-1:0] timer_gap;
  logic              timer_due;

  assign timer_gap = i_tick - i_state.timer_tick;
  assign timer_due = run && i_state.timer_run && (timer_gap >= TICK_W'(i_cfg.reset_ticks));

  // HISTORY WINDOW
  logic [SEQ_HIST_LEN_W-1:0] hist_len;
  logic [    SEQ_HIST_W-1:0] hist_mask;
  logic [    SEQ_HIST_W-1:0] hist;

  // A length above the history width can only come from a corrupted row
  assign hist_len = (i_cfg.hist_len > SEQ_HIST_LEN_W'(SEQ_HIST_W)) ? SEQ_HIST_LEN_W'(SEQ_HIST_W)
      : i_cfg.hist_len;
  assign hist_mask = ~({SEQ_HIST_W{1'b1}} << hist_len);
  assign hist = i_state.history & hist_mask;

  // DELTA
  // Both differences are taken at once, so the window shifts and the rogue
  // check do not wait for a negation. Each shift is used only on its side.
  logic [SEQ_NUM_W-1:0] delta;
  logic [SEQ_NUM_W-1:0] delta_back;  // -delta
  logic                 behind;  // delta <= 0
  logic [  SHIFT_W-1:0] ahead_shift;
  logic [  SHIFT_W-1:0] behind_shift;

  assign delta = i_seq_num - i_state.rec_seq;
  assign delta_back = i_state.rec_seq - i_seq_num;
  assign behind = delta[SEQ_NUM_W-1] || (delta == '0);
  assign ahead_shift = delta[SHIFT_W-1:0];
  assign behind_shift = delta_back[SHIFT_W-1:0];

  // VECTOR RECOVERY
  logic                  vec_rogue;
  logic                  vec_seen;
  logic [SEQ_HIST_W-1:0] hist_set;
  logic [SEQ_HIST_W-1:0] hist_shift;
  logic [SEQ_HIST_W-1:0] shift_out;
  logic [SEQ_LOST_W-1:0] lost;
  logic                  lost_any;

  // Behind, delta_back holds -delta also for -2^15
  assign vec_rogue = behind ? (delta_back >= SEQ_NUM_W'(hist_len))
      : (delta >= SEQ_NUM_W'(hist_len));
  assign vec_seen = hist[behind_shift];
  assign hist_set = hist | (SEQ_HIST_W'(1) << behind_shift);
  assign hist_shift = ((hist << ahead_shift) | SEQ_HIST_W'(1)) & hist_mask;
  // Bits hist_len - delta to hist_len - 1 leave the window
  assign shift_out = hist_mask & ~(hist_mask >> ahead_shift);

  always_comb begin
    lost = '0;
    for (int i = 0; i < SEQ_HIST_W; i++) begin
      lost += SEQ_LOST_W'(shift_out[i] && !hist[i]);
    end
  end

  // The lost counter bit is taken beside the count, not from it
  assign lost_any = |(shift_out & ~hist);

  // VERDICT
  // After a timeout the function is in its reset state, so the frame is
  // taken whatever its number.
  logic take;
  logic accept;
  logic duplicate;
  logic rogue;
  logic in_order;
  logic ahead;  // vector recovery, 0 < delta < hist_len

  assign take = timer_due || i_state.take_any;

  always_comb begin
    accept = 1'b0;
    duplicate = 1'b0;
    rogue = 1'b0;
    ahead = 1'b0;
    if (i_frame && i_seq_valid) begin
      if (take) begin
        accept = 1'b1;
      end else if (i_cfg.alg == SEQ_ALG_MATCH) begin
        duplicate = (delta == '0);
        accept = !duplicate;
      end else if (vec_rogue) begin
        rogue = 1'b1;
      end else if (behind) begin
        duplicate = vec_seen;
        accept = !vec_seen;
      end else begin
        accept = 1'b1;
        ahead  = 1'b1;
      end
    end
  end

  assign in_order = take || (delta == SEQ_NUM_W'(1));

  // LATENT ERROR DIFFERENCE
  // The sums are taken from the stored difference and from zero in
  // parallel, and the reset point and the verdict choose among them.
  logic signed [SUM_W-1:0] acc_stored;
  logic signed [SUM_W-1:0] acc_gain;  // lat_paths - 1
  logic signed [SUM_W-1:0] acc_up;
  logic signed [SUM_W-1:0] acc_down;
  logic signed [SUM_W-1:0] acc_new;

  function automatic logic signed [SUM_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    if (value > ACC_MAX) begin
      return ACC_MAX;
    end else if (value < ACC_MIN) begin
      return ACC_MIN;
    end
    return value;
  endfunction

  assign acc_stored = SUM_W'(i_state.lat_acc);
  assign acc_gain = SUM_W'(i_cfg.lat_paths) - SUM_W'(1);
  assign acc_up = saturate(acc_stored + acc_gain);
  assign acc_down = saturate(acc_stored - SUM_W'(1));

  always_comb begin
    acc_new = reset_due ? '0 : acc_stored;
    if (i_state.lat_run && accept) begin
      acc_new = reset_due ? acc_gain : acc_up;
    end else if (i_state.lat_run && duplicate) begin
      acc_new = reset_due ? -SUM_W'(1) : acc_down;
    end
  end

  // The sum is within the saturation bounds, so its upper bits are the sign
  logic unused_acc_sign;
  assign unused_acc_sign = ^acc_new[SUM_W-1:SEQ_ACC_W];

  // NEXT STATE
  always_comb begin
    o_state = i_state;

    if (test_due) begin
      o_state.lat_test_tick = i_state.lat_test_tick + TICK_W'(i_cfg.lat_test_ticks);
      o_state.lat_flag = i_state.lat_flag || acc_over;
    end
    if (reset_due) begin
      o_state.lat_reset_tick = i_state.lat_reset_tick + TICK_W'(i_cfg.lat_reset_ticks);
    end
    o_state.lat_acc = SEQ_ACC_W'(acc_new);

    if (timer_due) begin
      o_state.take_any  = 1'b1;
      o_state.rec_seq   = SEQ_NUM_RESET;
      o_state.history   = '0;
      o_state.timer_run = 1'b0;
    end

    if (accept) begin
      o_state.take_any   = 1'b0;
      o_state.timer_run  = 1'b1;
      o_state.timer_tick = i_tick;
      if (take || (i_cfg.alg == SEQ_ALG_MATCH) || ahead) begin
        o_state.rec_seq = i_seq_num;
      end
      if (i_cfg.alg == SEQ_ALG_VECTOR) begin
        if (take) begin
          o_state.history = hist_mask;
        end else if (ahead) begin
          o_state.history = hist_shift;
        end else begin
          o_state.history = hist_set;
        end
      end
    end

    if (i_arm) begin
      o_state.lat_run = i_cfg.lat_en;
      o_state.lat_acc = '0;
      o_state.lat_test_tick = i_arm_test;
      o_state.lat_reset_tick = i_arm_reset;
    end
    if (i_reset) begin
      o_state.take_any = 1'b1;
      o_state.rec_seq  = SEQ_NUM_RESET;
      o_state.history  = '0;
    end
    if (i_clear) begin
      o_state.lat_flag = 1'b0;
    end
  end

  // OUTCOME AND COUNTERS
  always_comb begin
    o_drop   = 1'b0;
    o_reason = REASON_NONE;
    if (i_frame) begin
      if (!i_seq_valid && !i_cfg.take_no_seq) begin
        o_drop   = 1'b1;
        o_reason = REASON_TAGLESS;
      end else if (duplicate) begin
        o_drop   = 1'b1;
        o_reason = REASON_DUPLICATE;
      end else if (rogue) begin
        o_drop   = 1'b1;
        o_reason = REASON_ROGUE;
      end
    end
  end

  assign o_recovered = accept;

  always_comb begin
    o_inc = '0;
    o_inc[SCNT_PASSED] = accept;
    o_inc[SCNT_DISCARDED] = duplicate;
    o_inc[SCNT_OUT_OF_ORDER] = accept && !in_order;
    o_inc[SCNT_ROGUE] = rogue;
    o_inc[SCNT_LOST] = ahead && lost_any;
    o_inc[SCNT_TAGLESS] = i_frame && !i_seq_valid;
    o_inc[SCNT_RESETS] = timer_due;
    o_inc[SCNT_LATENT_RESETS] = reset_due;
  end

  assign o_lost   = ahead ? lost : '0;
  assign o_latent = flag_set && !i_state.lat_flag;

  // ASSERTIONS
`ifdef SYNTHESIS
  logic unused_clock;
  assign unused_clock = i_clk ^ i_rst_n;
`else
  // Every concurrent assertion here is off while the reset is low and in the
  // cycle after it, see doc/verification.rst (Assertions and reset)
  logic assert_off;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  a_one_verdict :
  assert property (@(posedge i_clk) $onehot0({accept, duplicate, rogue}));
  a_verdict_needs_number :
  assert property (@(posedge i_clk)
    (accept || duplicate || rogue) |-> (i_frame && i_seq_valid));
  a_one_change :
  assert property (@(posedge i_clk) $onehot0(
      {i_frame, i_visit, i_arm, i_reset, i_clear}
  ));
  a_history_in_window :
  assert property (@(posedge i_clk)
    (accept && (i_cfg.alg == SEQ_ALG_VECTOR)) |-> ((o_state.history & ~hist_mask) == '0));
  a_lost_bound :
  assert property (@(posedge i_clk) ahead |-> (32'(lost) < 32'(hist_len)));
  a_frame_counts :
  assert property (@(posedge i_clk) i_frame |-> (o_inc != '0));
  a_visit_counts_resets :
  assert property (@(posedge i_clk)
    i_visit |-> ((o_inc & ~NUM_SEQ_CNT'((1 << SCNT_RESETS) | (1 << SCNT_LATENT_RESETS))) == '0));
  a_acc_in_range :
  assert property (@(posedge i_clk)
    (run && (SUM_W'(i_state.lat_acc) >= ACC_MIN)) |-> (SUM_W'(o_state.lat_acc) >= ACC_MIN));
`endif

endmodule
