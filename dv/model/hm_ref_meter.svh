class hm_ref_meter;

  typedef logic [127:0] wide_t;
  typedef logic signed [127:0] swide_t;

  localparam longint unsigned NB_PER_BYTE = 64'd8_000_000_000;
  localparam longint unsigned ELAPSED_MAX = (64'd1 << ELAPSED_W) - 1;
  localparam longint unsigned REBASE_SPAN = 64'd1 << REBASE_LOG2;
  localparam longint unsigned LATCH_NONE = '1;
  localparam int unsigned LATCH_STAGE = ST_ENV_FIRST;  // standalone test and set
  localparam int unsigned DROP_REACH = ENV_RANKS;  // farthest red frame a clear can drop

  int unsigned num_meters;
  meter_cfg_t cfg_q[];
  wide_t c_q[];
  wide_t e_q[];
  longint unsigned t_last_q[];
  longint unsigned latch_at[];  // cycle in which the set reaches later ops, LATCH_NONE when clear
  longint unsigned op_cycle;  // dispatch cycle of the op being applied

  // Sets that a later clear may still drop, and the drops by lane (member k,
  // or ENV_RANKS for a meter outside an enabled group) and distance from the
  // red frame's dispatch to the clear's
  typedef struct {
    int unsigned     meter;
    longint unsigned disp;
    longint unsigned at;
    bit              raised;  // found the latch clear
  } latch_set_t;
  latch_set_t latch_sets[$];
  int unsigned dropped_raises;
  longint unsigned sets_dropped[ENV_RANKS+1][DROP_REACH+1];

  // GREEN-BYTES BOUND
  // One epoch per meter, restarted by a commit, a rebase and an ECC restart
  // that moves the time back.
  bit bound_open[];
  longint unsigned bound_t0[];
  wide_t bound_green[];  // charged green nano-bits so far in the epoch
  swide_t bound_min[];  // minimum of green_before - CIR x (t - t0)
  int unsigned bound_frames[];
  int unsigned bound_violations;
  int unsigned bound_checks;

  // Refreshes that rebased t_last or had their elapsed time capped
  int unsigned refresh_rebases;
  int unsigned refresh_caps;
  bit step_rebased;
  bit step_capped;

  function new(int unsigned meters);
    num_meters = meters;
    cfg_q = new[meters];
    c_q = new[meters];
    e_q = new[meters];
    t_last_q = new[meters];
    latch_at = new[meters];
    op_cycle = 0;
    foreach (sets_dropped[i, j]) sets_dropped[i][j] = 0;
    bound_open = new[meters];
    bound_t0 = new[meters];
    bound_green = new[meters];
    bound_min = new[meters];
    bound_frames = new[meters];
    bound_violations = 0;
    bound_checks = 0;
    refresh_rebases = 0;
    refresh_caps = 0;
    for (int unsigned m = 0; m < meters; m++) begin
      cfg_q[m] = '0;
      c_q[m] = '0;
      e_q[m] = '0;
      t_last_q[m] = 0;
      latch_at[m] = LATCH_NONE;
      bound_open[m] = 1'b0;
    end
  endfunction

  // LIMITS AND CHECKS
  static function wide_t burst_nb(logic [BURST_W-1:0] burst);
    return wide_t'(burst) * wide_t'(NB_PER_BYTE);
  endfunction

  static function cmd_err_e commit_err(meter_cfg_t cfg);
    if (cfg.cir > RATE_MAX || cfg.eir > RATE_MAX) return CERR_RANGE;
    if (cfg.cbs > BURST_MAX || cfg.ebs > BURST_MAX) return CERR_RANGE;
    return CERR_NONE;
  endfunction

  static function wide_t charge_nb(int unsigned length, logic signed [7:0] overhead);
    int signed bytes;
    bytes = int'(length) + int'(overhead);
    if (bytes < 0) bytes = 0;
    return wide_t'(bytes) * wide_t'(NB_PER_BYTE);
  endfunction

  // TIME STEP AND REFILL
  protected function longint unsigned time_step(int unsigned m, longint unsigned t, bit in_range);
    longint unsigned elapsed;
    elapsed = 0;
    step_rebased = 1'b0;
    step_capped = 1'b0;
    if (!in_range) return 0;

    if (t >= t_last_q[m]) begin
      elapsed = t - t_last_q[m];
      step_capped = elapsed > ELAPSED_MAX;
      if (elapsed > ELAPSED_MAX) elapsed = ELAPSED_MAX;
      t_last_q[m] = t;
    end else if (t_last_q[m] >= REBASE_SPAN && t < t_last_q[m] - REBASE_SPAN) begin
      t_last_q[m]   = t;
      bound_open[m] = 1'b0;
      step_rebased  = 1'b1;
    end
    return elapsed;
  endfunction

  protected function void refill(int unsigned m, longint unsigned elapsed);
    meter_cfg_t cfg;
    wide_t cbs_nb;
    wide_t ebs_nb;
    wide_t c_sum;
    wide_t e_sum;
    cfg = cfg_q[m];
    cbs_nb = burst_nb(cfg.cbs);
    ebs_nb = burst_nb(cfg.ebs);
    c_sum = c_q[m] + wide_t'(cfg.cir) * wide_t'(elapsed);
    e_sum = e_q[m] + wide_t'(cfg.eir) * wide_t'(elapsed);
    if (cfg.mode == MODE_MEF && cfg.coupling && c_sum > cbs_nb) e_sum += c_sum - cbs_nb;
    c_q[m] = (c_sum > cbs_nb) ? cbs_nb : c_sum;
    e_q[m] = (e_sum > ebs_nb) ? ebs_nb : e_sum;
  endfunction

  // OPS
  // A commit over a lost configuration row makes the time step but adds no
  // refill, because the old rates are unknown.
  function void commit(int unsigned m, meter_cfg_t cfg, bit refill_flag, longint unsigned t,
                       bit cfg_lost = 1'b0);
    wide_t cbs_nb;
    wide_t ebs_nb;
    longint unsigned elapsed;
    elapsed = time_step(m, t, 1'b1);
    if (!cfg_lost) refill(m, elapsed);
    cfg_q[m] = cfg;
    cbs_nb   = burst_nb(cfg.cbs);
    ebs_nb   = burst_nb(cfg.ebs);
    if (c_q[m] > cbs_nb) c_q[m] = cbs_nb;
    if (e_q[m] > ebs_nb) e_q[m] = ebs_nb;
    if (refill_flag) begin
      c_q[m] = cbs_nb;
      e_q[m] = ebs_nb;
    end
    bound_open[m] = 1'b0;
  endfunction

  function void refresh(int unsigned m, longint unsigned t);
    refill(m, time_step(m, t, 1'b1));
    refresh_rebases += step_rebased;
    refresh_caps += step_capped;
  endfunction

  function void frame(int unsigned m, longint unsigned t, bit in_range, bit colorable,
                      int unsigned length, bit dei, output color_e color, output bit colored,
                      output bit drop, output bit latch_set);
    meter_cfg_t cfg;
    wide_t charge;
    bit in_yellow;
    cfg = cfg_q[m];
    color = COLOR_GREEN;
    colored = 1'b0;
    drop = 1'b0;
    latch_set = 1'b0;

    refill(m, time_step(m, t, in_range));
    if (!colorable) return;

    colored = 1'b1;
    charge = charge_nb(length, cfg.overhead);
    in_yellow = cfg.color_aware && dei;

    if (latched(m, LATCH_STAGE)) begin
      color = COLOR_RED;
    end else if (cfg.mode == MODE_RFC2698) begin
      if (e_q[m] < charge) begin
        color = COLOR_RED;
      end else if (in_yellow || c_q[m] < charge) begin
        color = COLOR_YELLOW;
        e_q[m] -= charge;
      end else begin
        color = COLOR_GREEN;
        e_q[m] -= charge;
        c_q[m] -= charge;
      end
    end else begin
      if (!in_yellow && c_q[m] >= charge) begin
        color = COLOR_GREEN;
        c_q[m] -= charge;
      end else if (e_q[m] >= charge) begin
        color = COLOR_YELLOW;
        e_q[m] -= charge;
      end else begin
        color = COLOR_RED;
      end
    end

    if (color == COLOR_RED && cfg.mark_red_en && !latched(m, LATCH_STAGE)) begin
      latch_set = set_latch(m, LATCH_STAGE);
    end
    drop = (color == COLOR_RED) || (color == COLOR_YELLOW && cfg.drop_yellow);
    if (color == COLOR_GREEN) bound_green_frame(m, charge);
  endfunction

  // MARK-ALL-RED LATCH
  // A red frame dispatched in cycle a with its decision in stage s reaches
  // an op dispatched in cycle b that tests the latch in stage u when
  // a + s < b + u. Ops are applied in dispatch order, so a clear removes
  // every set of an op dispatched before it: those that land before the
  // clear acts are cleared by it and the others are dropped.
  function bit latched(int unsigned m, int unsigned stage);
    return latch_at[m] != LATCH_NONE && latch_at[m] < op_cycle + stage;
  endfunction

  // Returns whether the set found the latch clear. A clear dispatched later
  // may still drop it, and then the interrupt it raised is taken back.
  function bit set_latch(int unsigned m, int unsigned stage);
    bit was_clear;
    was_clear = latch_at[m] == LATCH_NONE;
    if (was_clear || op_cycle + stage < latch_at[m]) latch_at[m] = op_cycle + stage;
    prune_sets();
    latch_sets.push_back('{m, op_cycle, op_cycle + stage, was_clear});
    return was_clear;
  endfunction

  // Clear acting in cycle op_cycle + stage. Leaves in dropped_raises how
  // many of the sets it drops had found the latch clear.
  function void clear_latch(int unsigned m, int unsigned stage = LATCH_STAGE,
                            int unsigned lane = ENV_RANKS);
    longint unsigned distance;
    dropped_raises = 0;
    prune_sets();
    for (int i = latch_sets.size() - 1; i >= 0; i--) begin
      if (latch_sets[i].meter == m && latch_sets[i].at >= op_cycle + stage) begin
        distance = op_cycle - latch_sets[i].disp;
        if (distance <= DROP_REACH) sets_dropped[lane][distance]++;
        dropped_raises += latch_sets[i].raised;
        latch_sets.delete(i);
      end
    end
    latch_at[m] = LATCH_NONE;
  endfunction

  // A set that lands before any clear dispatched from now on can act stays
  protected function void prune_sets();
    while (latch_sets.size() > 0 && latch_sets[0].at < op_cycle + LATCH_STAGE) begin
      void'(latch_sets.pop_front());
    end
  endfunction

  // A lost state row restarts empty. A restart no earlier than the last
  // update adds no refill, so the green-bytes epoch runs on across it.
  function void ecc_reinit(int unsigned m, longint unsigned t);
    c_q[m] = '0;
    e_q[m] = '0;
    if (t < t_last_q[m]) bound_open[m] = 1'b0;
    t_last_q[m] = t;
  endfunction

  // READERS
  function meter_state_t state(int unsigned m);
    meter_state_t s;
    s.c_bucket = c_q[m][BUCKET_W-1:0];
    s.e_bucket = e_q[m][BUCKET_W-1:0];
    s.t_last   = t_last_q[m];
    return s;
  endfunction

  function bit latch(int unsigned m);
    return latch_at[m] != LATCH_NONE;
  endfunction

  function meter_cfg_t cfg(int unsigned m);
    return cfg_q[m];
  endfunction

  function wide_t c_bucket(int unsigned m);
    return c_q[m];
  endfunction

  function longint unsigned t_last(int unsigned m);
    return t_last_q[m];
  endfunction

  // Green charge in every window [a, b] of effective meter time must stay
  // within CBS + CIR x (b - a). A running minimum over the window starts
  // makes this one compare per green frame.
  protected function void bound_green_frame(int unsigned m, wide_t charge);
    longint unsigned t;
    swide_t offset;
    swide_t start_term;
    swide_t end_term;
    t = t_last_q[m];
    if (!bound_open[m]) begin
      bound_open[m] = 1'b1;
      bound_t0[m] = t;
      bound_green[m] = '0;
      bound_min[m] = '0;
      bound_frames[m] = 0;
    end

    offset = swide_t'(wide_t'(cfg_q[m].cir) * wide_t'(t - bound_t0[m]));
    start_term = swide_t'(bound_green[m]) - offset;
    if (bound_frames[m] == 0 || start_term < bound_min[m]) bound_min[m] = start_term;

    bound_green[m] += charge;
    bound_frames[m]++;
    end_term = swide_t'(bound_green[m]) - offset;
    bound_checks++;
    if (end_term - bound_min[m] > swide_t'(burst_nb(cfg_q[m].cbs))) begin
      bound_violations++;
      $display("hm_ref_meter: green bound exceeded on meter %0d at t=%0d", m, t);
    end
  endfunction

  function int unsigned violations();
    return bound_violations;
  endfunction

  function int unsigned green_checks();
    return bound_checks;
  endfunction

endclass
