// Merges the unit results of a descriptor into its result and counter update.
module hm_action
  import hm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  op_t        i_op,
    input  sid_res_t   i_sid,
    input  flt_res_t   i_flt,
    input  gate_res_t  i_gate,
    input  mtr_res_t   i_mtr,
    output op_t        o_op_act,
    output logic       o_act_pass,
    input  ats_res_t   i_ats,
    output op_t        o_op_ats,
    output logic       o_ats_pass,
    input  seq_res_t   i_seq,
    output result_t    o_result,
    output stats_upd_t o_stats,
    output op_t        o_op
);

  localparam int unsigned DEPTH = LATENCY - ST_MTR_OUT;

  // MERGE
  logic       desc;
  logic       any_ecc;
  logic       filter_pass;
  logic       gate_used;
  logic       gate_pass;
  logic       colored;
  logic       red;
  logic       yellow;
  logic       counted;
  reason_e    reason;
  result_t    result_nxt;
  stats_upd_t stats_nxt;

  // ATS AND RECOVERY MERGE
  result_t    ats_nxt;
  stats_upd_t ats_stats_nxt;
  result_t    final_nxt;
  stats_upd_t final_stats_nxt;

  // PIPELINE
  logic       valid_r         [ST_ACT_OUT:LATENCY];
  op_t        op_r            [ST_ACT_OUT:LATENCY];  // valid bit unused
  result_t    result_r        [ST_ACT_OUT:LATENCY];
  stats_upd_t stats_r         [ST_ACT_OUT:LATENCY];

  // Multi-hit is reported by identification, and the gate and scheduler are
  // known to their units
  logic       unused_inputs;
  assign unused_inputs = ^{i_sid.multi_hit, i_flt.gate_id, i_flt.ats_valid, i_flt.ats_id};

  assign desc = i_op.valid && (i_op.kind == OP_DESC);
  assign any_ecc = i_sid.ecc_err || i_flt.ecc_err || i_gate.ecc_err || i_mtr.ecc_err;

  // A frame reaches the gate only when it passed the filter stage, and the
  // meter only when it also passed the gate (or has none).
  assign filter_pass = i_flt.filter_valid && !i_flt.blocked && !i_flt.sdu_fail;
  assign gate_used = filter_pass && i_flt.gate_valid;
  assign gate_pass = !i_flt.gate_valid || i_gate.pass;
  assign colored = filter_pass && gate_pass && i_flt.meter_valid && i_mtr.metered;
  assign red = colored && (i_mtr.color == COLOR_RED);
  assign yellow = colored && (i_mtr.color == COLOR_YELLOW);
  assign counted = !i_op.malformed && !any_ecc && i_flt.filter_valid;

  // DROP REASON
  always_comb begin
    if (i_op.malformed) begin
      reason = REASON_MALFORMED;
    end else if (any_ecc) begin
      reason = REASON_ECC;
    end else if (i_flt.filter_valid && i_flt.blocked) begin
      reason = REASON_BLOCKED;
    end else if (i_flt.filter_valid && i_flt.sdu_fail) begin
      reason = REASON_SDU;
    end else if (gate_used && !i_gate.pass) begin
      reason = i_gate.reason;
    end else if (red) begin
      reason = REASON_RED;
    end else if (yellow && i_mtr.drop) begin
      reason = REASON_YELLOW;
    end else begin
      reason = REASON_NONE;
    end
  end

  // RESULT
  always_comb begin
    result_nxt = '0;
    if (desc) begin
      result_nxt.valid = 1'b1;
      result_nxt.port = i_op.port;
      result_nxt.reason = reason;
      result_nxt.pass = (reason == REASON_NONE);
      result_nxt.ipv = i_op.pcp;
      if (!i_op.malformed && !any_ecc && gate_used && i_gate.pass && i_gate.ipv_valid) begin
        result_nxt.ipv = i_gate.ipv;
      end
      result_nxt.de = (!i_op.malformed && !any_ecc && yellow) ? 1'b1 : i_op.dei;
      result_nxt.handle_valid = !i_op.malformed && i_sid.handle_valid;
      result_nxt.handle = result_nxt.handle_valid ? i_sid.handle : '0;
    end
  end

  // COUNTER UPDATE
  // A frame dropped for ECC counts only as matching, and only when its
  // filter is known.
  always_comb begin
    stats_nxt = '0;
    if (desc) begin
      stats_nxt.valid = 1'b1;
      if (!i_op.malformed && i_flt.filter_valid) begin
        stats_nxt.filter_valid = 1'b1;
        stats_nxt.filter_id = i_flt.filter_id;
        stats_nxt.filter_inc[FCNT_MATCH] = 1'b1;
      end
      if (counted) begin
        stats_nxt.filter_inc[FCNT_PASS] = filter_pass && gate_pass;
        stats_nxt.filter_inc[FCNT_NOT_PASS] = filter_pass && !gate_pass;
        stats_nxt.filter_inc[FCNT_SDU_PASS] = !i_flt.sdu_fail && !i_flt.blocked;
        stats_nxt.filter_inc[FCNT_SDU_FAIL] = i_flt.sdu_fail || i_flt.blocked;
        stats_nxt.filter_inc[FCNT_RED] = red;
        if (colored) begin
          stats_nxt.meter_valid = 1'b1;
          stats_nxt.meter_id = i_flt.meter_id;
          stats_nxt.color = i_mtr.color;
        end
      end
    end
  end

  // ATS MERGE
  // ATS and recovery only judge frames that pass every earlier stage, so
  // their drops can only replace a pass, and the filter and meter counts stay
  // those of a passed frame.
  always_comb begin
    ats_nxt = result_r[ST_ATS_OUT];
    if (ats_nxt.pass && i_ats.drop) begin
      ats_nxt.pass   = 1'b0;
      ats_nxt.reason = i_ats.reason;
    end
    if (ats_nxt.pass && i_ats.elig_valid) begin
      ats_nxt.elig_valid = 1'b1;
      ats_nxt.elig_time  = i_ats.elig_time;
    end
    ats_stats_nxt = stats_r[ST_ATS_OUT];
    ats_stats_nxt.ats = i_ats.upd;
  end

  // RECOVERY MERGE
  // A frame that recovery drops keeps its ATS counts but loses its
  // eligibility time.
  always_comb begin
    final_nxt = result_r[ST_SEQ_OUT];
    if (final_nxt.pass && i_seq.drop) begin
      final_nxt.pass       = 1'b0;
      final_nxt.reason     = i_seq.reason;
      final_nxt.elig_valid = 1'b0;
      final_nxt.elig_time  = '0;
    end
    final_nxt.recovered = final_nxt.valid && i_seq.recovered;
    final_stats_nxt = stats_r[ST_SEQ_OUT];
    final_stats_nxt.seq = i_seq.upd;
  end

  // PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = ST_ACT_OUT; s <= LATENCY; s++) begin
        valid_r[s]  <= 1'b0;
        result_r[s] <= '0;
        stats_r[s]  <= '0;
      end
    end else begin
      valid_r[ST_ACT_OUT]  <= i_op.valid;
      result_r[ST_ACT_OUT] <= result_nxt;
      stats_r[ST_ACT_OUT]  <= stats_nxt;
      for (int s = ST_ACT_OUT + 1; s <= ST_SEQ_OUT; s++) begin
        valid_r[s]  <= valid_r[s-1];
        result_r[s] <= result_r[s-1];
        stats_r[s]  <= stats_r[s-1];
      end
      result_r[ST_ATS_OUT+1] <= ats_nxt;
      stats_r[ST_ATS_OUT+1] <= ats_stats_nxt;
      valid_r[LATENCY] <= valid_r[ST_SEQ_OUT];
      result_r[LATENCY] <= final_nxt;
      stats_r[LATENCY] <= final_stats_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[ST_ACT_OUT] <= i_op;
    for (int s = ST_ACT_OUT + 1; s <= LATENCY; s++) begin
      op_r[s] <= op_r[s-1];
    end
  end

  // Op and pass bit for recovery
  always_comb begin
    o_op_act = op_r[ST_ACT_OUT];
    o_op_act.valid = valid_r[ST_ACT_OUT];
  end

  assign o_act_pass = result_r[ST_ACT_OUT].pass;

  // Op and verdict after ATS for recovery
  always_comb begin
    o_op_ats = op_r[ST_ATS_OUT];
    o_op_ats.valid = valid_r[ST_ATS_OUT];
  end

  assign o_ats_pass = result_r[ST_ATS_OUT].pass && !i_ats.drop;

  always_comb begin
    o_op = op_r[LATENCY];
    o_op.valid = valid_r[LATENCY];
  end

  assign o_result = result_r[LATENCY];
  assign o_stats  = stats_r[LATENCY];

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

  initial begin
    assert (ST_ACT_OUT == ST_MTR_OUT + 1 && ST_ATS_OUT > ST_ACT_OUT
        && ST_SEQ_OUT > ST_ATS_OUT + 1 && LATENCY == ST_SEQ_OUT + 1)
    else $error("hm_action: stage numbers do not fit the merge registers");
  end

  a_result_for_descriptor :
  assert property (@(posedge i_clk)
    o_result.valid == (o_op.valid && (o_op.kind == OP_DESC)));
  a_stats_with_result :
  assert property (@(posedge i_clk) o_stats.valid == o_result.valid);
  a_op_per_cycle :
  assert property (@(posedge i_clk)
    i_op.valid |-> ##DEPTH o_op.valid);
  a_pass_means_none :
  assert property (@(posedge i_clk)
    o_result.valid |-> (o_result.pass == (o_result.reason == REASON_NONE)));
  a_meter_needs_filter :
  assert property (@(posedge i_clk)
    o_stats.meter_valid |-> (o_stats.filter_valid && (o_stats.color != 2'd3)));
  a_one_pass_count :
  assert property (@(posedge i_clk)
    !(o_stats.filter_inc[FCNT_PASS] && o_stats.filter_inc[FCNT_NOT_PASS])
        && !(o_stats.filter_inc[FCNT_SDU_PASS] && o_stats.filter_inc[FCNT_SDU_FAIL]));
  a_result_idle_zero :
  assert property (@(posedge i_clk) !o_result.valid |-> (o_result == '0));
  a_act_pass_is_descriptor :
  assert property (@(posedge i_clk)
    o_act_pass |-> (o_op_act.valid && (o_op_act.kind == OP_DESC)));
  a_ats_drops_a_pass :
  assert property (@(posedge i_clk)
    (i_ats.drop || i_ats.elig_valid) |-> (valid_r[ST_ATS_OUT] && result_r[ST_ATS_OUT].pass));
  a_ats_reason :
  assert property (@(posedge i_clk)
    i_ats.drop |-> (i_ats.reason inside {REASON_ECC, REASON_RESIDENCE}));
  a_ats_update_source :
  assert property (@(posedge i_clk)
    i_ats.upd.valid |-> (valid_r[ST_ATS_OUT] && (op_r[ST_ATS_OUT].kind == OP_DESC)));
  a_elig_only_on_pass :
  assert property (@(posedge i_clk)
    !(o_result.valid && o_result.pass) |-> (!o_result.elig_valid && o_result.elig_time == '0));
  a_ats_pass_is_descriptor :
  assert property (@(posedge i_clk)
    o_ats_pass |-> (o_op_ats.valid && (o_op_ats.kind == OP_DESC)));
  a_recovery_drops_a_pass :
  assert property (@(posedge i_clk)
    i_seq.drop |-> (valid_r[ST_SEQ_OUT] && result_r[ST_SEQ_OUT].pass));
  a_recovery_reason :
  assert property (@(posedge i_clk)
    i_seq.drop |-> (i_seq.reason inside {REASON_ECC, REASON_DUPLICATE, REASON_ROGUE,
        REASON_TAGLESS}));
  a_recovered_passes :
  assert property (@(posedge i_clk) o_result.recovered |-> o_result.pass);
  a_recovery_update_source :
  assert property (@(posedge i_clk)
    o_stats.seq.valid |-> (o_op.valid && (o_op.kind inside {OP_DESC, OP_SWEEP})));
`endif

endmodule
