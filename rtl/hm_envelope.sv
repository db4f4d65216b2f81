// Envelopes with token sharing: op classes, commands, enables, the tables and the wavefront.
module hm_envelope
  import hm_pkg::*;
  import hm_envelope_pkg::*;
#(
    parameter  int unsigned METERS    = NUM_METERS,
    localparam int unsigned ENVELOPES = METERS / ENV_RANKS
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_busy,
    input logic [INDEX_W-1:0] i_init_idx,

    // Stage ST_OP
    input logic [TIME_W-1:0] i_env_jump,
    input logic              i_env_window,

    // Stage ST_FLT_OUT, as the meter sees them
    input op_t      i_op,
    input sid_res_t i_sid,
    input flt_res_t i_flt,
    input cmd_t     i_cmd,

    // From the meter at its time stage
    input meter_cfg_t [ENV_RANKS-1:0] i_grp_cfg,
    input logic       [ENV_RANKS-1:0] i_grp_cfg_bad,
    input logic                       i_mtr_commit,

    // From the meter at the gate stage
    input logic [hm_meter_pkg::CHARGE_W-1:0] i_charge,
    input logic                              i_colored,

    // Mark-all-red latches, and the sets of the excess stages (lane k is the
    // excess stage of member k)
    input  logic [   METERS-1:0]              i_latch,
    output logic [ENV_RANKS-1:0]              o_latch_set,
    output logic [ENV_RANKS-1:0][METER_W-1:0] o_latch_meter,

    // To the meter
    output logic     [ENVELOPES-1:0] o_enable,
    output logic                     o_member,     // time stage
    output mtr_res_t                 o_mtr,        // write-back stage
    output logic                     o_mtr_valid,
    output cmd_rsp_t                 o_rsp,
    output ecc_rep_t                 o_ecc
);

  localparam int unsigned ADDR_W = (ENVELOPES > 1) ? $clog2(ENVELOPES) : 1;
  localparam logic [TIME_W-1:0] RESTART_AHEAD = TIME_W'(1) << RANGE_AHEAD_LOG2;

  if ((METERS % ENV_RANKS) != 0 || ENVELOPES < 1) begin : g_size_check
    $error("hm_envelope: METERS must be a positive multiple of ENV_RANKS");
  end

  if (S_PRE != ST_GATE_OUT || S_WAVE != S_PRE + 1) begin : g_stage_check
    $error("envelope stages do not line up with the pipeline stages of hm_pkg");
  end

  // Fields that other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_sid, i_flt.filter_valid, i_flt.filter_id, i_flt.gate_valid,
      i_flt.gate_id, i_flt.ats_valid, i_flt.ats_id, i_flt.sdu_fail, i_flt.blocked, i_flt.ecc_err,
      i_op.port, i_op.length, i_op.pcp, i_op.seq_valid, i_op.seq_num,
      i_cmd.wdata[DATA_W-2:ENV_ENABLE_BIT+1]};

  // STEP WINDOW AND JUMPS
  // The sum of the jumps comes with the op at ST_OP and travels with it
  logic [TIME_W-1:0] jump_r  [ST_OP+1:S_RD];
  logic              window_r[ST_OP+1:S_RD];

  always_ff @(posedge i_clk) begin
    jump_r[ST_OP+1]   <= i_env_jump;
    window_r[ST_OP+1] <= i_env_window;
    for (int s = ST_OP + 2; s <= S_RD; s++) begin
      jump_r[s]   <= jump_r[s-1];
      window_r[s] <= window_r[s-1];
    end
  end

  // OP CLASSES
  // The command bus is held from issue to response, so later stages read it
  // directly and only the decode travels with the op.
  meter_cfg_t              cmd_mtr_cfg;
  env_cfg_t                cmd_env_cfg;
  logic                    cmd_enable;
  logic                    cmd_refill;
  logic                    desc_in;
  logic                    mtr_commit_in;
  logic                    scrub_in;
  logic                    host_mine;
  logic                    caps_ok;
  cmd_err_e                host_err;
  env_kind_e               kind_in;
  logic       [ADDR_W-1:0] env_in;
  logic       [       1:0] member_in;
  logic       [TIME_W-1:0] time_in;
  logic       [TIME_W-1:0] restart_in;

  assign cmd_mtr_cfg = meter_cfg_t'(i_cmd.wdata[$bits(meter_cfg_t)-1:0]);
  assign cmd_env_cfg = env_cfg_t'(i_cmd.wdata[ENV_CFG_W-1:0]);
  assign cmd_enable = i_cmd.wdata[ENV_ENABLE_BIT];
  assign cmd_refill = i_cmd.wdata[COMMIT_REFILL_BIT];

  assign desc_in = i_op.valid && (i_op.kind == OP_DESC) && !i_op.malformed && i_flt.meter_valid
      && (32'(i_flt.meter_id) < METERS);
  assign mtr_commit_in = i_op.valid && (i_op.kind == OP_HOST) && (i_cmd.tbl == TBL_METER_CFG)
      && (i_cmd.op == CMD_COMMIT) && (32'(i_cmd.index) < METERS);
  assign scrub_in = i_op.valid && (i_op.kind == OP_SCRUB) && (32'(i_op.index) < ENVELOPES);
  assign host_mine = i_op.valid && (i_op.kind == OP_HOST)
      && ((i_cmd.tbl == TBL_ENV_CFG) || (i_cmd.tbl == TBL_ENV_ST));

  function automatic logic rate_ok(logic [RATE_W-1:0] rate);
    return (rate == '0) || ((rate >= ENV_RATE_MIN) && (rate <= RATE_MAX));
  endfunction

  always_comb begin
    caps_ok = 1'b1;
    for (int k = 0; k < ENV_RANKS; k++) begin
      caps_ok &= rate_ok(cmd_env_cfg.member[k].cir_max) && rate_ok(cmd_env_cfg.member[k].eir_max);
    end
  end

  // The host interface checks these too; a refused command changes nothing
  always_comb begin
    host_err = CERR_NONE;
    if (i_cmd.tbl == TBL_ENV_CFG) begin
      if ((i_cmd.op != CMD_READ) && (i_cmd.op != CMD_COMMIT)) begin
        host_err = CERR_OP;
      end else if (32'(i_cmd.index) >= ENVELOPES) begin
        host_err = CERR_INDEX;
      end else if ((i_cmd.op == CMD_COMMIT) && !caps_ok) begin
        host_err = CERR_RANGE;
      end
    end else begin
      if ((i_cmd.op != CMD_READ) && (i_cmd.op != CMD_RESET)) begin
        host_err = CERR_OP;
      end else if (32'(i_cmd.index) >= 2 * ENVELOPES) begin
        host_err = CERR_INDEX;
      end
    end
  end

  always_comb begin
    kind_in = ENV_KIND_NONE;
    env_in = ADDR_W'(i_cmd.index);
    member_in = i_cmd.index[1:0];
    if (desc_in) begin
      kind_in = ENV_KIND_DESC;
      env_in = ADDR_W'(i_flt.meter_id >> 2);
      member_in = i_flt.meter_id[1:0];
    end else if (mtr_commit_in) begin
      kind_in = ENV_KIND_MTR_COMMIT;
      env_in  = ADDR_W'(i_cmd.index >> 2);
    end else if (scrub_in) begin
      kind_in = ENV_KIND_SCRUB;
      env_in  = ADDR_W'(i_op.index);
    end else if (host_mine && (host_err == CERR_NONE)) begin
      if (i_cmd.tbl == TBL_ENV_CFG) begin
        kind_in = (i_cmd.op == CMD_COMMIT) ? ENV_KIND_CFG_COMMIT : ENV_KIND_CFG_READ;
      end else begin
        kind_in = (i_cmd.op == CMD_RESET) ? ENV_KIND_ST_RESET : ENV_KIND_ST_READ;
        env_in  = ADDR_W'(i_cmd.index >> 1);
      end
    end
  end

  // Envelope time: a descriptor dispatched with the window closed takes its
  // timestamp, every other descriptor its dispatch time, and every other op
  // its time_ns, all less the jumps of its dispatch cycle
  always_comb begin
    time_in = i_op.time_ns - jump_r[S_RD];
    if ((i_op.kind == OP_DESC) && (!i_op.in_range || window_r[S_RD])) begin
      time_in = i_op.local_ns - jump_r[S_RD];
    end
  end

  assign restart_in = i_op.local_ns - jump_r[S_RD] + RESTART_AHEAD;

  // OP PIPELINE
  env_kind_e              kind_r     [  S_RD+1:S_WB];
  logic                   host_r     [  S_RD+1:S_WB];
  logic      [ADDR_W-1:0] env_r      [  S_RD+1:S_WB];
  logic      [       1:0] member_r   [S_RD+1:S_TIME];
  logic      [TIME_W-1:0] time_r     [S_RD+1:S_TIME];
  logic      [TIME_W-1:0] restart_r  [S_RD+1:S_TIME];
  logic                   dei_r      [S_RD+1:S_TIME];
  cmd_err_e               host_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_WB; s++) begin
        kind_r[s] <= ENV_KIND_NONE;
        host_r[s] <= 1'b0;
      end
    end else begin
      kind_r[S_RD+1] <= kind_in;
      host_r[S_RD+1] <= host_mine;
      for (int s = S_RD + 2; s <= S_WB; s++) begin
        kind_r[s] <= kind_r[s-1];
        host_r[s] <= host_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    env_r[S_RD+1] <= env_in;
    member_r[S_RD+1] <= member_in;
    time_r[S_RD+1] <= time_in;
    restart_r[S_RD+1] <= restart_in;
    dei_r[S_RD+1] <= i_op.dei;
    for (int s = S_RD + 2; s <= S_WB; s++) begin
      env_r[s] <= env_r[s-1];
    end
    for (int s = S_RD + 2; s <= S_TIME; s++) begin
      member_r[s] <= member_r[s-1];
      time_r[s] <= time_r[s-1];
      restart_r[s] <= restart_r[s-1];
      dei_r[s] <= dei_r[s-1];
    end
  end

  // One command runs at a time, so its error waits here for the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_err_r <= CERR_NONE;
    end else if (host_mine) begin
      host_err_r <= host_err;
    end
  end

  // ENABLES
  // An accepted commit writes its enable in the stage after its checks. The
  // ops one and two stages behind it take the enable from the command
  // instead, so every op dispatched after the commit sees it. The enable of
  // an op is registered into its time stage.
  logic [ENVELOPES-1:0] enable_q;
  logic [   S_WB:S_MUL] cfg_ok_r;  // accepted commit of the envelope row
  logic                 cfg_write;
  logic                 accept;
  logic                 commit_ahead;
  logic                 write_ahead;
  logic                 enable_nxt;
  logic                 enabled;
  logic                 member_desc_r;  // o_member, formed a stage early

  assign cfg_write = (kind_r[S_MUL] == ENV_KIND_CFG_COMMIT) && cfg_ok_r[S_MUL];
  assign commit_ahead = accept && (env_r[S_TIME] == env_r[S_DEC]);
  assign write_ahead = cfg_write && (env_r[S_MUL] == env_r[S_DEC]);
  assign enable_nxt = (commit_ahead || write_ahead) ? cmd_enable : enable_q[env_r[S_DEC]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_q <= '0;
      enabled <= 1'b0;
      member_desc_r <= 1'b0;
    end else begin
      enabled <= enable_nxt;
      member_desc_r <= (kind_r[S_DEC] == ENV_KIND_DESC) && enable_nxt;
      if (cfg_write) begin
        enable_q[env_r[S_MUL]] <= cmd_enable;
      end
    end
  end

  assign o_enable = enable_q;

  // CONFIGURATION TABLE
  logic     cfg_fwd;
  env_cfg_t env_cfg;
  logic     env_cfg_corr;
  logic     env_cfg_uncorr;

  always_comb begin
    cfg_fwd = 1'b0;
    for (int s = S_MUL; s <= S_MUL + 2; s++) begin
      cfg_fwd |= (kind_r[s] == ENV_KIND_CFG_COMMIT) && cfg_ok_r[s] && (env_r[s] == env_r[S_TIME]);
    end
  end

  hm_envelope_cfg #(
      .ENVELOPES(ENVELOPES)
  ) u_cfg (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_busy (i_init_busy),
      .i_init_idx  (i_init_idx),
      .i_read      (kind_in != ENV_KIND_NONE),
      .i_read_env  (env_in),
      .i_scrub     (kind_r[S_TIME] == ENV_KIND_SCRUB),
      .i_fwd       (cfg_fwd),
      .i_fwd_row   (cmd_env_cfg),
      .i_fwd_inject(i_cmd.inject),
      .o_row       (env_cfg),
      .o_corr      (env_cfg_corr),
      .o_uncorr    (env_cfg_uncorr),
      .i_write     (cfg_write),
      .i_write_env (env_r[S_MUL]),
      .i_write_row (cmd_env_cfg),
      .i_inject    (i_cmd.inject)
  );

  // CHECKS AND CLASSES AT THE TIME STAGE
  env_kind_e                   kind;
  logic                        grp_bad;
  logic                        cfg_bad;
  logic                        members_ok;
  logic                        member;
  logic                        st;
  logic                        set;
  logic                        update;
  logic                        lost;
  logic                        fresh;
  logic                        desc;
  env_mode_e [ENV_BUCKETS-1:0] mode;
  logic      [ENV_BUCKETS-1:0] zero;
  logic                        st_corr;
  logic                        st_uncorr;

  assign kind = kind_r[S_TIME];
  assign grp_bad = |i_grp_cfg_bad;
  assign cfg_bad = grp_bad || env_cfg_uncorr;

  always_comb begin
    members_ok = 1'b1;
    for (int k = 0; k < ENV_RANKS; k++) begin
      members_ok &= !i_grp_cfg_bad[k] && (i_grp_cfg[k].mode == MODE_MEF)
          && ((i_grp_cfg[k].cir == '0) || (i_grp_cfg[k].cir >= ENV_RATE_MIN))
          && ((i_grp_cfg[k].eir == '0) || (i_grp_cfg[k].eir >= ENV_RATE_MIN));
    end
  end

  assign member = ((kind == ENV_KIND_DESC) && enabled)
      || ((kind == ENV_KIND_MTR_COMMIT) && enabled && i_mtr_commit);
  assign accept = (kind == ENV_KIND_CFG_COMMIT) && (!cmd_enable || members_ok);
  assign desc = (kind == ENV_KIND_DESC) && member;
  assign set = (accept && cmd_enable && !enabled) || (kind == ENV_KIND_ST_RESET);
  assign update = (desc && !cfg_bad) || ((kind == ENV_KIND_MTR_COMMIT) && member)
      || (accept && cmd_enable && enabled);
  assign st = member || (accept && cmd_enable)
      || (kind inside {ENV_KIND_ST_READ, ENV_KIND_ST_RESET, ENV_KIND_SCRUB});
  assign lost = st && st_uncorr;
  // An enable or a reset rewrites the whole row, so a lost row is no restart
  assign fresh = lost && !set;

  always_comb begin
    for (int j = 0; j < ENV_BUCKETS; j++) begin
      mode[j] = ENV_MODE_HOLD;
      zero[j] = 1'b0;
      case (kind)
        ENV_KIND_DESC: begin
          if (!cfg_bad) begin
            mode[j] = ENV_MODE_UPDATE;
          end
        end
        ENV_KIND_MTR_COMMIT: begin
          if (member_r[S_TIME] == 2'(j % ENV_RANKS)) begin
            mode[j] = cmd_refill ? ENV_MODE_FILL : ENV_MODE_CLAMP;
          end else if (!cfg_bad) begin
            mode[j] = ENV_MODE_UPDATE;
          end
        end
        ENV_KIND_CFG_COMMIT: begin
          if (!enabled || cmd_refill) begin
            mode[j] = ENV_MODE_FILL;
          end else if (!cfg_bad) begin
            mode[j] = ENV_MODE_UPDATE;
          end
        end
        ENV_KIND_ST_RESET: begin
          mode[j] = ENV_MODE_FILL;
          zero[j] = i_grp_cfg_bad[j%ENV_RANKS];
        end
        default: ;
      endcase
      if (!st) begin
        mode[j] = ENV_MODE_HOLD;
      end
    end
  end

  assign o_member = member_desc_r;

  // STATE TABLE AND TIME STEP
  logic [       S_WB:S_MUL]               st_r;
  logic [       S_WB:S_MUL][         1:0] inj_r;
  logic [       S_WB:S_MUL]               fresh_r;
  logic [      S_WB:S_RD+1][  ADDR_W-1:0] env_flags;
  logic [       TIME_W-1:0]               t_base;
  logic                                   t_hit;
  logic [       TIME_W-1:0]               t_step;
  logic [       TIME_W-1:0]               t_wb;
  logic [ENV_ELAPSED_W-1:0]               elapsed;
  logic [  ENV_BUCKETS-1:0][BUCKET_W-1:0] result;
  logic [  ENV_BUCKETS-1:0][BUCKET_W-1:0] bucket_in;
  logic [  ENV_BUCKETS-1:0][BUCKET_W-1:0] wb_bucket;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_MUL; s <= S_WB; s++) begin
        st_r[s] <= 1'b0;
        inj_r[s] <= '0;
        fresh_r[s] <= 1'b0;
        cfg_ok_r[s] <= 1'b0;
      end
    end else begin
      st_r[S_MUL] <= st;
      inj_r[S_MUL] <= (kind == ENV_KIND_ST_RESET) ? i_cmd.inject : '0;
      fresh_r[S_MUL] <= fresh;
      cfg_ok_r[S_MUL] <= accept;
      for (int s = S_MUL + 1; s <= S_WB; s++) begin
        st_r[s] <= st_r[s-1];
        inj_r[s] <= inj_r[s-1];
        fresh_r[s] <= fresh_r[s-1];
        cfg_ok_r[s] <= cfg_ok_r[s-1];
      end
    end
  end

  always_comb begin
    for (int s = S_RD + 1; s <= S_WB; s++) begin
      env_flags[s] = env_r[s];
    end
  end

  hm_envelope_state #(
      .ENVELOPES(ENVELOPES)
  ) u_state (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx (i_init_idx),
      .i_read     (!(kind_in inside {ENV_KIND_NONE, ENV_KIND_CFG_READ})),
      .i_read_env (env_in),
      .i_env      (env_flags),
      .i_st       (st_r),
      .i_inj      (inj_r),
      .i_fresh    (fresh_r),
      .i_st_now   (st),
      .o_t_base   (t_base),
      .o_hit      (t_hit),
      .o_corr     (st_corr),
      .o_uncorr   (st_uncorr),
      .i_t_step   (t_step),
      .i_result   (result),
      .o_bucket   (bucket_in),
      .i_wb_bucket(wb_bucket),
      .o_wb_t     (t_wb)
  );

  hm_envelope_time u_time (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (update),
      .i_hit         (t_hit),
      .i_restart     (fresh),
      .i_zero        (cfg_bad),
      .i_set         (set),
      .i_t_base      (t_base),
      .i_time        (time_r[S_TIME]),
      .i_restart_time(restart_r[S_TIME]),
      .o_t_last      (t_step),
      .o_elapsed     (elapsed)
  );

  // PRODUCTS
  logic [ENV_RANKS-1:0][ENV_RATES-1:0][    RATE_W-1:0] rate_r;
  logic [ENV_RANKS-1:0][ENV_RATES-1:0][ENV_PROD_W-1:0] product;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      rate_r[k][ENV_RATE_CIR] <= i_grp_cfg[k].cir;
      rate_r[k][ENV_RATE_CIR_MAX] <= env_cfg.member[k].cir_max;
      rate_r[k][ENV_RATE_EIR] <= i_grp_cfg[k].eir;
      rate_r[k][ENV_RATE_EIR_MAX] <= env_cfg.member[k].eir_max;
    end
  end

  hm_envelope_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rate   (rate_r),
      .i_elapsed(elapsed),
      .o_product(product)
  );

  // WAVEFRONT
  env_member_t [  ENV_RANKS-1:0] members;
  meter_cfg_t                    own_cfg;
  logic                          st_q;
  logic        [     ADDR_W-1:0] env_q;
  logic        [            1:0] member_q;
  logic                          desc_q;
  logic                          colorable_q;
  logic                          ecc_err_q;
  env_mode_e   [ENV_BUCKETS-1:0] mode_q;
  logic        [ENV_BUCKETS-1:0] zero_q;
  logic                          new_limit_q;
  logic                          huge_q;
  logic                          fresh_q;
  logic                          dei_q;
  env_member_t [  ENV_RANKS-1:0] members_q;
  logic                          cf0_q;
  logic                          color_aware_q;
  logic                          drop_yellow_q;
  logic                          mark_red_en_q;
  logic        [ENV_LIMIT_W-1:0] new_cbs_nb_r;
  logic        [ENV_LIMIT_W-1:0] new_ebs_nb_r;

  always_comb begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      members[k].coupling = i_grp_cfg[k].coupling;
      members[k].cbs = i_grp_cfg[k].cbs;
      members[k].ebs = i_grp_cfg[k].ebs;
    end
  end

  assign own_cfg = i_grp_cfg[member_r[S_TIME]];

  logic unused_cfg;
  assign unused_cfg = ^{own_cfg.cir, own_cfg.cbs, own_cfg.eir, own_cfg.ebs, own_cfg.mode,
      own_cfg.coupling, own_cfg.overhead, cmd_mtr_cfg.cir, cmd_mtr_cfg.eir, cmd_mtr_cfg.mode,
      cmd_mtr_cfg.coupling, cmd_mtr_cfg.color_aware, cmd_mtr_cfg.drop_yellow,
      cmd_mtr_cfg.mark_red_en, cmd_mtr_cfg.overhead};

  always_ff @(posedge i_clk) begin
    env_q <= env_r[S_TIME];
    member_q <= member_r[S_TIME];
    mode_q <= mode;
    zero_q <= zero;
    new_limit_q <= (kind == ENV_KIND_MTR_COMMIT);
    huge_q <= cfg_bad;
    fresh_q <= fresh;
    dei_q <= dei_r[S_TIME];
    members_q <= members;
    cf0_q <= env_cfg.cf0;
    color_aware_q <= own_cfg.color_aware;
    drop_yellow_q <= own_cfg.drop_yellow;
    mark_red_en_q <= own_cfg.mark_red_en;
    new_cbs_nb_r <= ENV_LIMIT_W'(cmd_mtr_cfg.cbs) * ENV_LIMIT_W'(hm_meter_pkg::NB_PER_BYTE);
    new_ebs_nb_r <= ENV_LIMIT_W'(cmd_mtr_cfg.ebs) * ENV_LIMIT_W'(hm_meter_pkg::NB_PER_BYTE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_q <= 1'b0;
      desc_q <= 1'b0;
      colorable_q <= 1'b0;
      ecc_err_q <= 1'b0;
    end else begin
      st_q <= st;
      desc_q <= desc;
      colorable_q <= desc && !cfg_bad && !lost;
      ecc_err_q <= desc && (cfg_bad || lost);
    end
  end

  hm_envelope_wave #(
      .METERS(METERS)
  ) u_wave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_st         (st_q),
      .i_env        (env_q),
      .i_member     (member_q),
      .i_desc       (desc_q),
      .i_colorable  (colorable_q),
      .i_ecc_err    (ecc_err_q),
      .i_mode       (mode_q),
      .i_zero       (zero_q),
      .i_new_limit  (new_limit_q),
      .i_huge       (huge_q),
      .i_fresh      (fresh_q),
      .i_dei        (dei_q),
      .i_members    (members_q),
      .i_cf0        (cf0_q),
      .i_color_aware(color_aware_q),
      .i_drop_yellow(drop_yellow_q),
      .i_mark_red_en(mark_red_en_q),
      .i_new_cbs_nb (new_cbs_nb_r),
      .i_new_ebs_nb (new_ebs_nb_r),
      .i_product    (product),
      .i_charge     (i_charge),
      .i_colored    (i_colored),
      .i_bucket     (bucket_in),
      .i_latch      (i_latch),
      .o_result     (result),
      .o_latch_set  (o_latch_set),
      .o_latch_meter(o_latch_meter),
      .o_wb_bucket  (wb_bucket),
      .o_mtr        (o_mtr),
      .o_mtr_valid  (o_mtr_valid)
  );

  // ECC REPORTS
  ecc_evt_t cfg_evt_nxt;
  ecc_evt_t st_evt_nxt;
  ecc_evt_t cfg_evt_r;
  ecc_evt_t st_evt_r;

  always_comb begin
    cfg_evt_nxt = '0;
    st_evt_nxt  = '0;
    // The envelope row counts for the ops that use it, which a state read
    // and a reset do not
    if ((st && (kind inside {ENV_KIND_DESC, ENV_KIND_MTR_COMMIT}))
        || (kind inside {ENV_KIND_CFG_READ, ENV_KIND_CFG_COMMIT, ENV_KIND_SCRUB})) begin
      cfg_evt_nxt.corr = env_cfg_corr;
      cfg_evt_nxt.uncorr = env_cfg_uncorr;
      cfg_evt_nxt.tbl = TBL_ENV_CFG;
      cfg_evt_nxt.index = INDEX_W'(env_r[S_TIME]);
    end
    if (st) begin
      st_evt_nxt.corr = st_corr;
      st_evt_nxt.uncorr = st_uncorr;
      st_evt_nxt.tbl = TBL_ENV_ST;
      st_evt_nxt.index = INDEX_W'(env_r[S_TIME]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_evt_r <= '0;
      st_evt_r  <= '0;
    end else begin
      cfg_evt_r <= (cfg_evt_nxt.corr || cfg_evt_nxt.uncorr) ? cfg_evt_nxt : '0;
      st_evt_r  <= (st_evt_nxt.corr || st_evt_nxt.uncorr) ? st_evt_nxt : '0;
    end
  end

  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(st_evt_r)),
      .i_evt_b(ecc_rep_of(cfg_evt_r)),
      .o_evt  (o_ecc)
  );

  // RESPONSE
  // A commit refused on its member rows answers CERR_RANGE. A read of the
  // configuration returns the row and the enable that the op saw, a read of
  // the state the row it writes back.
  cmd_err_e               range_err_r;
  logic     [ENV_CFG_W:0] rsp_cfg_r;
  cmd_rsp_t               rsp_nxt;
  cmd_rsp_t               rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_err_r <= CERR_NONE;
    end else if (host_r[S_TIME]) begin
      range_err_r <= ((kind == ENV_KIND_CFG_COMMIT) && !accept) ? CERR_RANGE : host_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (kind == ENV_KIND_CFG_READ) begin
      rsp_cfg_r <= {enabled, env_cfg};
    end
  end

  always_comb begin
    rsp_nxt = '0;
    if (host_r[S_WB]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = range_err_r;
      case (kind_r[S_WB])
        ENV_KIND_CFG_READ: rsp_nxt.rdata = DATA_W'(rsp_cfg_r);
        ENV_KIND_ST_READ: begin
          if (i_cmd.index[0]) begin
            rsp_nxt.rdata = DATA_W'(t_wb);
          end else begin
            for (int j = 0; j < ENV_BUCKETS; j++) begin
              rsp_nxt.rdata[j*ENV_LANE_W+:ENV_LANE_W] = ENV_LANE_W'(wb_bucket[j]);
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_rsp = rsp_r;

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

  logic rsp_due;
  logic verdict_due;
  logic host_in_flight;

  hm_assert_track #(
      .DEPTH(S_OUT - S_RD)
  ) u_rsp_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (host_mine),
      .o_delayed(rsp_due)
  );

  hm_assert_track #(
      .DEPTH(S_WB - S_TIME)
  ) u_verdict_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (desc),
      .o_delayed(verdict_due)
  );

  always_comb begin
    host_in_flight = o_rsp.valid;
    for (int s = S_RD + 1; s <= S_WB; s++) begin
      host_in_flight |= host_r[s];
    end
  end

  a_no_op_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !i_op.valid);
  a_one_class :
  assert property (@(posedge i_clk) $onehot0({desc_in, mtr_commit_in, scrub_in, host_mine}));
  a_one_command :
  assert property (@(posedge i_clk) (host_mine || mtr_commit_in) |-> !host_in_flight);
  a_rsp_per_command :
  assert property (@(posedge i_clk) o_rsp.valid == rsp_due);
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
  a_verdict_per_update :
  assert property (@(posedge i_clk) o_mtr_valid == verdict_due);
  logic [ENVELOPES-1:0] enable_was;
  logic                 cfg_write_q;
  logic [   ADDR_W-1:0] write_env_q;

  always_ff @(posedge i_clk) begin
    enable_was  <= enable_q;
    cfg_write_q <= cfg_write;
    write_env_q <= env_r[S_MUL];
  end

  a_enable_by_commit :
  assert property (@(posedge i_clk)
    (enable_q != enable_was) |-> (cfg_write_q
        && ((enable_q ^ enable_was) == (ENVELOPES'(1) << write_env_q))));
  // Every commit older than the op has written its enable, but the one a
  // stage ahead, which writes it now
  logic enable_expect;

  assign enable_expect = (cfg_write && (env_r[S_MUL] == env_r[S_TIME])) ? cmd_enable
      : enable_q[env_r[S_TIME]];

  a_enable_in_order :
  assert property (@(posedge i_clk) (kind != ENV_KIND_NONE) |-> (enabled == enable_expect));
  a_member_register :
  assert property (@(posedge i_clk) o_member == desc);
  a_member_commit_accepted :
  assert property (@(posedge i_clk) i_mtr_commit |-> (kind == ENV_KIND_MTR_COMMIT));
  a_state_row_in_range :
  assert property (@(posedge i_clk) (kind_in != ENV_KIND_NONE) |-> (32'(env_in) < ENVELOPES));
  a_set_not_restart :
  assert property (@(posedge i_clk) !(set && fresh));
  // Elapsed time of a forward step, saturated
  localparam logic [TIME_W-1:0] ELAPSED_MAX = TIME_W'((64'd1 << ENV_ELAPSED_W) - 1);

  logic [TIME_W-1:0] prev_q;
  logic              forward_q;
  logic [TIME_W-1:0] advance;

  always_ff @(posedge i_clk) begin
    prev_q <= t_hit ? t_step : t_base;
    forward_q <= update && !cfg_bad && !fresh && !set;
  end

  assign advance = t_step - prev_q;

  a_elapsed_saturates :
  assert property (@(posedge i_clk)
    (forward_q && !advance[TIME_W-1])
        |-> (TIME_W'(elapsed) == ((advance > ELAPSED_MAX) ? ELAPSED_MAX : advance)));

  c_enable :
  cover property (@(posedge i_clk) cfg_write && cmd_enable && !enable_q[env_r[S_MUL]]);
  c_disable :
  cover property (@(posedge i_clk) cfg_write && !cmd_enable && enable_q[env_r[S_MUL]]);
  c_enable_forward :
  cover property (@(posedge i_clk) commit_ahead && (kind_r[S_DEC] == ENV_KIND_DESC));
  c_refused :
  cover property (@(posedge i_clk) (kind == ENV_KIND_CFG_COMMIT) && !accept);
  c_lost_row :
  cover property (@(posedge i_clk) lost);
  c_lost_cfg_commit :
  cover property (@(posedge i_clk) cfg_bad && (kind == ENV_KIND_MTR_COMMIT) && member);
`endif

endmodule
