class hm_ref_psfp;

  localparam longint unsigned NS_PER_S = 64'd1_000_000_000;
  localparam longint unsigned NB_PER_BYTE = 64'd8_000_000_000;
  localparam int unsigned CLEAR_REACH = 3;

  int unsigned                streams;
  int unsigned                sid_rows;
  int unsigned                filters;
  int unsigned                meters;
  int unsigned                gates;
  int unsigned                list_len;
  int unsigned                seq_funcs;
  int unsigned                ats_scheds;
  int unsigned                ats_groups;

  hm_ref_sid                  sid;
  hm_ref_filter               filter;
  hm_ref_stats                stats;
  hm_ref_meter                meter;
  hm_ref_gate                 gate;
  hm_ref_seqrec               seq;
  hm_ref_ats                  ats;
  hm_ref_env                  env;

  // Dispatch cycle and local time of the op being applied, set by the
  // monitor, for the reach of mark-all-red and for scrubs
  longint unsigned            op_cycle;
  longint unsigned            op_local;

  // Last red frame that set a meter's latch, for the reach counts
  longint unsigned            red_cycle       [];
  bit                         red_valid       [];
  bit                         red_member      [];

  // Sets that raised IRQ_MARK_RED since the host last cleared it, less
  // those that a clear dropped
  int unsigned                mark_red_raises;

  // Colored frames of the last few cycles, and the frames that a clear of
  // their latch found 1 to CLEAR_REACH cycles before it, by lane (member k,
  // or ENV_RANKS outside an enabled group), distance and whether latched
  typedef struct {
    int unsigned     meter;
    longint unsigned disp;
    bit              latched;
  } recent_frame_t;
  recent_frame_t              recent_frames   [$];
  longint unsigned            last_clear_cycle;
  longint unsigned            clear_behind    [ENV_RANKS+1][CLEAR_REACH+1][2];

  // ECC errors found in meter and envelope rows, and the rows with a
  // correctable error (the uncorrectable ones are the poison bits)
  int unsigned                ecc_corr;
  int unsigned                ecc_uncorr;
  bit                         meter_cfg_single[];
  bit                         meter_st_single [];
  bit                         env_cfg_single  [];
  bit                         env_st_single   [];

  // Registers
  logic         [NUM_IRQ-1:0] int_status;
  logic         [NUM_IRQ-1:0] int_enable;
  logic         [       31:0] malformed_count;
  logic         [       31:0] range_count;
  logic         [       31:0] multi_hit_count;
  logic         [        1:0] ecc_inject;
  bit                         meter_cfg_poison[];
  bit                         meter_st_poison [];

  // Filter row and time of the last descriptor, for its ATS step
  bit                         ats_named;
  logic         [  ATS_W-1:0] ats_named_id;
  bit                         ats_range_ok;
  longint                     ats_age;

  function new(int unsigned streams, int unsigned sid_rows, int unsigned filters,
               int unsigned meters, int unsigned gates, int unsigned list_len,
               int unsigned seq_funcs, int unsigned ats_scheds = NUM_ATS_SCHEDS,
               int unsigned ats_groups = NUM_ATS_GROUPS);
    this.streams = streams;
    this.sid_rows = sid_rows;
    this.filters = filters;
    this.meters = meters;
    this.gates = gates;
    this.list_len = list_len;
    this.seq_funcs = seq_funcs;
    this.ats_scheds = ats_scheds;
    this.ats_groups = ats_groups;
    reset();
  endfunction

  // Reset and initialization give every table its empty value.
  function void reset();
    sid = new(sid_rows);
    filter = new(streams, filters);
    stats = new(filters, meters);
    meter = new(meters);
    gate = new(gates, list_len);
    seq = new(streams, seq_funcs);
    ats = new(ats_scheds, ats_groups);
    env = new(meters / ENV_RANKS);
    op_cycle = 0;
    op_local = 0;
    ats_named = 0;
    int_status = '0;
    int_enable = '0;
    malformed_count = '0;
    range_count = '0;
    multi_hit_count = '0;
    ecc_inject = '0;
    meter_cfg_poison = new[meters];
    meter_st_poison = new[meters];
    red_cycle = new[meters];
    red_valid = new[meters];
    red_member = new[meters];
    mark_red_raises = 0;
    recent_frames.delete();
    last_clear_cycle = 0;
    foreach (clear_behind[i, j, l]) clear_behind[i][j][l] = 0;
    ecc_corr = 0;
    ecc_uncorr = 0;
    meter_cfg_single = new[meters];
    meter_st_single = new[meters];
    env_cfg_single = new[meters / ENV_RANKS];
    env_st_single = new[meters / ENV_RANKS];
  endfunction

  // Host write of INT_STATUS, one to clear
  function void int_status_write(logic [NUM_IRQ-1:0] mask);
    int_status &= ~mask;
    if (mask[IRQ_MARK_RED]) mark_red_raises = 0;
  endfunction

  function void mark_red_raise();
    int_status[IRQ_MARK_RED] = 1;
    mark_red_raises++;
  endfunction

  // A copy that runs on independently of this model
  function hm_ref_psfp copy();
    hm_ref_psfp self;
    hm_ref_psfp c;
    hm_ref_sid old_sid;
    hm_ref_filter old_filter;
    hm_ref_stats old_stats;
    hm_ref_meter old_meter;
    self = this;
    c = new self;
    old_sid = sid;
    old_filter = filter;
    old_stats = stats;
    old_meter = meter;
    c.sid = new old_sid;
    c.filter = new old_filter;
    c.stats = new old_stats;
    c.meter = new old_meter;
    c.gate = gate.copy();
    c.seq = seq.copy();
    c.ats = ats.copy();
    c.env = env.copy();
    return c;
  endfunction

  // TIME
  static function logic [TIME_W-1:0] linearize(logic [PTP_SEC_W-1:0] sec, logic [PTP_NS_W-1:0] ns);
    return sec * NS_PER_S + ns;
  endfunction

  static function bit in_range(logic [TIME_W-1:0] t, logic [TIME_W-1:0] t_local);
    logic [TIME_W+1:0] wide_t;
    logic [TIME_W+1:0] wide_local;
    wide_t = t;
    wide_local = t_local;
    return wide_t + (1 << RANGE_BEHIND_LOG2) >= wide_local &&
      wide_t <= wide_local + (1 << RANGE_AHEAD_LOG2);
  endfunction

  function bit malformed(int unsigned port, desc_t d);
    return d.port != port || d.ts_ns >= NS_PER_SEC || d.ts_sec >= (48'd1 << SEC_LIMIT_W) ||
      d.length == 0;
  endfunction

  // DESCRIPTOR
  // Policing, then ATS at the op's ATS time, then sequence recovery at the
  // op's tick
  function result_t descriptor(int unsigned port, desc_t d, logic [TIME_W-1:0] t_local,
                               logic [TICK_W-1:0] tick);
    result_t  res;
    seq_res_t out;
    ats_res_t shaped;
    ats_named = 0;
    res = police(port, d, t_local);
    seq.last_reached = 0;
    ats.last_reached = 0;
    if (!res.handle_valid) return res;
    shaped = '0;
    if (res.pass && ats_named) begin
      shaped = ats.frame(ats_named_id, d.length, ats.arrival(ats_age, ats_range_ok));
      if (ats.discard_raised) int_status[IRQ_ATS_DISCARD] = 1;
      if (shaped.drop) begin
        res.pass   = 0;
        res.reason = shaped.reason;
      end
    end
    out = seq.frame(res.handle, res.pass, d.seq_valid, d.seq_num, tick);
    if (seq.latent_raised) int_status[IRQ_LATENT] = 1;
    if (out.drop) begin
      res.pass   = 0;
      res.reason = out.reason;
    end
    res.recovered  = out.recovered;

    // Only a passing result carries the eligibility time
    res.elig_valid = res.pass && shaped.elig_valid;
    res.elig_time  = res.elig_valid ? shaped.elig_time : '0;
    return res;
  endfunction

  // Result of every stage before recovery
  function result_t police(int unsigned port, desc_t d, logic [TIME_W-1:0] t_local);
    result_t                    res;
    stats_upd_t                 upd;
    logic        [  TIME_W-1:0] t;
    bit                         range_ok;
    sid_lookup_t                lookup;
    sid_fn_e                    fn;
    logic        [   KEY_W-1:0] key;
    bit                         handle_valid;
    logic        [HANDLE_W-1:0] handle;
    filter_idx_t                entry;
    filter_cfg_t                fcfg;
    int unsigned                f;
    int unsigned                row;
    reason_e                    reason;
    reason_e                    filter_reason;
    bit                         filter_pass;
    bit                         sdu_ok;
    bit                         latch_set;
    bit                         gate_pass;
    reason_e                    gate_reason;
    bit                         ipv_valid;
    logic        [         2:0] ipv;
    color_e                     color;
    bit                         colored;
    bit                         meter_drop;

    res = '0;
    res.valid = 1;
    res.port = port;
    res.pass = 1;
    res.reason = REASON_NONE;
    res.ipv = d.pcp;
    res.de = d.dei;
    upd = '0;
    meter.op_cycle = op_cycle;
    env.op_cycle = op_cycle;
    gate.advance(t_local);

    if (malformed(port, d)) begin
      res.pass   = 0;
      res.reason = REASON_MALFORMED;
      malformed_count++;
      int_status[IRQ_MALFORMED] = 1;
      return res;
    end

    t = linearize(d.ts_sec, d.ts_ns);
    range_ok = in_range(t, t_local);
    ats_range_ok = range_ok;
    ats_age = longint'(t_local - t);
    if (!range_ok) begin
      range_count++;
      int_status[IRQ_RANGE] = 1;
    end

    // Stream identification
    key = hm_ref_sid::build_key(d, sid.port_cfg[port], fn);
    lookup = sid.identify(port, d, handle_valid, handle);
    if (lookup.multi_hit) begin
      multi_hit_count++;
      int_status[IRQ_MULTI_HIT] = 1;
    end
    if (fn != SID_FN_OFF && sid.reads_poison(key)) return ecc_drop(res);
    res.handle_valid = handle_valid;
    res.handle = handle_valid ? handle : '0;
    if (!handle_valid) return res;

    // Filter
    row = handle * NUM_PRIOS + d.pcp;
    if (filter.idx_poison[row]) return ecc_drop(res);
    entry = filter.idx[row];
    if (!entry.valid) return res;
    f = entry.filter_id;
    upd.valid = 1;
    upd.filter_valid = 1;
    upd.filter_id = f;
    upd.filter_inc[FCNT_MATCH] = 1;
    if (filter.cfg_poison[f]) begin
      stats.update(upd);
      return ecc_drop(res);
    end
    fcfg = filter.cfg[f];
    ats_named = fcfg.ats_valid;
    ats_named_id = fcfg.ats_id;
    if (fcfg.meter_valid) ecc_meter_op(fcfg.meter_id, 1);
    if (fcfg.meter_valid && meter_restart(fcfg.meter_id, t_local)) begin
      if (env.enable[fcfg.meter_id/ENV_RANKS]) begin
        void'(member_frame(fcfg.meter_id, t, range_ok, t_local, 0, d, color, colored, meter_drop,
                           1));
      end
      stats.update(upd);
      return ecc_drop(res);
    end
    if (fcfg.meter_valid && meter_cfg_poison[fcfg.meter_id]) begin
      if (env.enable[fcfg.meter_id/ENV_RANKS]) begin
        void'(member_frame(fcfg.meter_id, t, range_ok, t_local, 0, d, color, colored, meter_drop,
                           1));
      end
      stats.update(upd);
      return ecc_drop(res);
    end

    // The envelope finds its lost rows where the meter finds its own, so such
    // a frame counts only as matching
    if (fcfg.meter_valid && env.enable[fcfg.meter_id/ENV_RANKS] &&
        member_lost(fcfg.meter_id, t, range_ok, t_local, d)) begin
      stats.update(upd);
      return ecc_drop(res);
    end

    filter_pass = filter.check(f, d.length, filter_reason, sdu_ok, latch_set);
    if (latch_set) int_status[IRQ_BLOCKED] = 1;
    upd.filter_inc[FCNT_SDU_PASS] = sdu_ok;
    upd.filter_inc[FCNT_SDU_FAIL] = !sdu_ok;
    reason = filter_reason;

    // Gate at the frame's time, or at the local time when out of range
    gate_pass = 1;
    if (filter_pass && fcfg.gate_valid) begin
      gate.decide_at(fcfg.gate_id, range_ok ? t : t_local, t_local, d.length, gate_pass,
                     gate_reason, ipv_valid, ipv, latch_set);
      if (latch_set) int_status[IRQ_GATE_LATCH] = 1;
      if (!gate_pass) reason = gate_reason;
      else if (ipv_valid) res.ipv = ipv;
    end
    if (filter_pass) begin
      upd.filter_inc[FCNT_PASS] = gate_pass;
      upd.filter_inc[FCNT_NOT_PASS] = !gate_pass;
    end

    // Meter, or the envelope of an enabled group
    meter.op_cycle = op_cycle;
    env.op_cycle = op_cycle;
    if (fcfg.meter_valid && env.enable[fcfg.meter_id/ENV_RANKS]) begin
      if (!member_frame(fcfg.meter_id, t, range_ok, t_local, filter_pass && gate_pass, d, color,
                        colored, meter_drop)) begin
        stats.update(upd);
        return ecc_drop(res);
      end
    end else if (fcfg.meter_valid) begin
      if (filter_pass && gate_pass) begin
        red_reach(fcfg.meter_id, 0, meter.latched(fcfg.meter_id, hm_ref_meter::LATCH_STAGE));
      end
      meter.frame(fcfg.meter_id, t, range_ok, filter_pass && gate_pass, d.length, d.dei, color,
                  colored, meter_drop, latch_set);
      if (latch_set) begin
        mark_red_raise();
        red_seen(fcfg.meter_id, 0);
      end
      if (colored) begin
        frame_seen(fcfg.meter_id, meter.latched(fcfg.meter_id, hm_ref_meter::LATCH_STAGE));
      end
    end
    if (fcfg.meter_valid) begin
      if (colored) begin
        upd.meter_valid = 1;
        upd.meter_id = fcfg.meter_id;
        upd.color = color;
        upd.filter_inc[FCNT_RED] = color == COLOR_RED;
        if (color == COLOR_YELLOW) res.de = 1;
        if (meter_drop && reason == REASON_NONE) begin
          reason = color == COLOR_RED ? REASON_RED : REASON_YELLOW;
        end
      end
    end

    stats.update(upd);
    res.reason = reason;
    res.pass   = reason == REASON_NONE;
    return res;
  endfunction

  // A lost meter state row is rewritten empty by the op that finds it
  function bit meter_restart(int unsigned m, logic [TIME_W-1:0] t_local);
    if (!meter_st_poison[m]) return 0;
    meter_st_poison[m] = 0;
    meter.ecc_reinit(m, t_local + (64'd1 << 10));
    return 1;
  endfunction

  // ECC COUNTS
  // An op counts every bad row it reads from the RAM, once. Configuration
  // rows keep their error until a commit or a scrub rewrites them. A state
  // row is written back with a good code by the op that reads it, so later
  // ops count it no more.
  function void ecc_found(bit single, bit uncorr);
    if (uncorr) ecc_uncorr++;
    else if (single) ecc_corr++;
  endfunction

  function void ecc_meter_st(int unsigned m);
    ecc_found(meter_st_single[m], meter_st_poison[m]);
    meter_st_single[m] = 0;
  endfunction

  function void ecc_env_st(int unsigned e, bit rewrite);
    ecc_found(env_st_single[e], env.st_poison[e]);
    if (rewrite) env_st_single[e] = 0;
  endfunction

  function void ecc_members(int unsigned e);
    for (int k = 0; k < ENV_RANKS; k++) begin
      ecc_found(meter_cfg_single[e*ENV_RANKS+k], meter_cfg_poison[e*ENV_RANKS+k]);
    end
  endfunction

  // A descriptor or an accepted meter commit. On a member of an enabled
  // group it reads the four member rows, the envelope row and the state
  // row, and the meter state row of its own meter. A descriptor that finds
  // a group row lost leaves the envelope state row as it is.
  function void ecc_meter_op(int unsigned m, bit descriptor);
    int unsigned e;
    bit          any_lost;
    e = m / ENV_RANKS;
    if (env.enable[e]) begin
      any_lost = env.cfg_poison[e];
      for (int k = 0; k < ENV_RANKS; k++) any_lost |= meter_cfg_poison[e*ENV_RANKS+k];
      ecc_members(e);
      ecc_found(env_cfg_single[e], env.cfg_poison[e]);
      ecc_env_st(e, !(descriptor && any_lost));
    end else begin
      ecc_found(meter_cfg_single[m], meter_cfg_poison[m]);
    end
    ecc_meter_st(m);
  endfunction

  // ENVELOPES
  function void group_rows(int unsigned e, output meter_cfg_t rows[ENV_RANKS],
                           output bit lost[ENV_RANKS], output bit any_lost);
    any_lost = env.cfg_poison[e];
    for (int k = 0; k < ENV_RANKS; k++) begin
      rows[k] = meter.cfg(e * ENV_RANKS + k);
      lost[k] = meter_cfg_poison[e*ENV_RANKS+k];
      any_lost |= lost[k];
    end
  endfunction

  // A member's own row is stepped as for a frame that is not colored, and
  // the envelope colors the frame. Returns 0 for a drop with reason ECC.
  function bit member_frame(int unsigned m, logic [TIME_W-1:0] t, bit range_ok,
                            logic [TIME_W-1:0] t_local, bit colorable, desc_t d,
                            output color_e color, output bit colored, output bit drop,
                            input bit own_lost = 0);
    meter_cfg_t             rows    [ENV_RANKS];
    bit                     lost    [ENV_RANKS];
    bit                     any_lost;
    bit                     own_colored;
    bit                     own_drop;
    bit                     latch_set;
    bit                     latched;
    bit                     red;
    int unsigned            e;
    int unsigned            k;
    hm_ref_env::wide_t      charge;
    e = m / ENV_RANKS;
    k = m % ENV_RANKS;
    colored = 0;
    drop = 0;
    if (!own_lost) begin
      meter.frame(m, t, range_ok, 0, d.length, d.dei, color, own_colored, own_drop, latch_set);
    end

    if (env.restart_if_lost(e, t_local)) return 0;
    group_rows(e, rows, lost, any_lost);
    if (any_lost) begin
      env.count(hm_ref_env::OUT_ECC_CFG, k);
      return 0;
    end
    if (own_lost) begin
      env.update(e, env.desc_time(t, range_ok, t_local), rows, k, 0, 0, '0, d.dei, color, red);
      return 0;
    end

    latched = colorable && meter.latched(m, ST_ENV_FIRST + k);
    if (colorable) red_reach(m, 1, latched);
    charge = hm_ref_env::wide_t'(hm_ref_meter::charge_nb(d.length, rows[k].overhead));
    env.update(e, env.desc_time(t, range_ok, t_local), rows, k, colorable, latched, charge, d.dei,
               color, red);
    if (red && rows[k].mark_red_en) begin
      env.count(hm_ref_env::OUT_LATCH_SET, k);
      if (meter.set_latch(m, ST_ENV_FIRST + ENV_RANKS + k)) begin
        mark_red_raise();
        red_seen(m, 1);
      end
    end
    if (colorable) frame_seen(m, latched);
    colored = colorable;
    drop = color == COLOR_RED || (color == COLOR_YELLOW && rows[k].drop_yellow);
    return 1;
  endfunction

  function void frame_seen(int unsigned m, bit latched);
    while (recent_frames.size() > 0 && recent_frames[0].disp + CLEAR_REACH < op_cycle) begin
      void'(recent_frames.pop_front());
    end
    recent_frames.push_back('{m, op_cycle, latched});
  endfunction

  // A clear acts in the test stage of its meter, so that ops dispatched
  // before it test the latch before it acts. Sets that land in or after
  // that cycle are dropped.
  function void latch_clear(int unsigned m);
    int unsigned     lane;
    longint unsigned distance;
    lane = env.enable[m/ENV_RANKS] ? m % ENV_RANKS : ENV_RANKS;
    last_clear_cycle = op_cycle;
    foreach (recent_frames[i]) begin
      distance = op_cycle - recent_frames[i].disp;
      if (recent_frames[i].meter == m && distance >= 1 && distance <= CLEAR_REACH) begin
        clear_behind[lane][distance][recent_frames[i].latched]++;
      end
    end
    meter.clear_latch(m, ST_ENV_FIRST + (lane < ENV_RANKS ? lane : 0), lane);
    if (meter.dropped_raises > 0) begin
      mark_red_raises = mark_red_raises > meter.dropped_raises ?
          mark_red_raises - meter.dropped_raises : 0;
      if (mark_red_raises == 0) int_status[IRQ_MARK_RED] = 0;
    end
    red_valid[m] = 0;
  endfunction

  function void red_seen(int unsigned m, bit member);
    red_cycle[m]  = op_cycle;
    red_valid[m]  = 1;
    red_member[m] = member;
  endfunction

  function void red_reach(int unsigned m, bit member, bit latched);
    longint unsigned distance;
    int unsigned     path;
    if (!red_valid[m]) return;
    distance = op_cycle - red_cycle[m];
    if (distance < 1 || distance > 8) return;
    path = red_member[m] ? (member ? 0 : 1) : 2;
    env.behind[path][distance][latched]++;
  endfunction

  // A lost envelope state row or group row drops the frame, after the
  // member's own row has made its step
  function bit member_lost(int unsigned m, logic [TIME_W-1:0] t, bit range_ok,
                           logic [TIME_W-1:0] t_local, desc_t d);
    meter_cfg_t rows    [ENV_RANKS];
    bit         lost    [ENV_RANKS];
    bit         any_lost;
    color_e     color;
    bit         own_colored;
    bit         own_drop;
    bit         latch_set;
    int unsigned e;
    e = m / ENV_RANKS;
    group_rows(e, rows, lost, any_lost);
    if (!st_lost_peek(e) && !any_lost) return 0;
    meter.frame(m, t, range_ok, 0, d.length, d.dei, color, own_colored, own_drop, latch_set);
    void'(env.restart_if_lost(e, t_local));
    if (any_lost) env.count(hm_ref_env::OUT_ECC_CFG, m % ENV_RANKS);
    return 1;
  endfunction

  function bit st_lost_peek(int unsigned e);
    return env.st_poison[e];
  endfunction

  function cmd_err_e env_command(cmd_t c, logic [TIME_W-1:0] t_local,
                                 output logic [DATA_W-1:0] rdata, output bit rdata_valid);
    meter_cfg_t               rows    [ENV_RANKS];
    bit                       lost    [ENV_RANKS];
    bit                       any_lost;
    int unsigned              e;
    bit                       enable_bit;
    rdata = '0;
    rdata_valid = 0;
    if (c.tbl == TBL_ENV_CFG) begin
      e = c.index;
      ecc_found(env_cfg_single[e], env.cfg_poison[e]);
      if (c.op == CMD_READ) begin
        rdata_valid = env.read_cfg(e, rdata);
        return CERR_NONE;
      end
      enable_bit = c.wdata[$bits(env_cfg_t)];
      group_rows(e, rows, lost, any_lost);
      if (enable_bit) begin
        ecc_members(e);
        for (int k = 0; k < ENV_RANKS; k++) begin
          if (lost[k] || !hm_ref_env::member_ok(rows[k])) begin
            ecc_env_st(e, 0);
            env.count(hm_ref_env::OUT_REFUSED);
            return CERR_RANGE;
          end
        end
        ecc_env_st(e, 1);
      end
      env.commit_row(e, env_cfg_t'(c.wdata[$bits(env_cfg_t)-1:0]), enable_bit,
                     c.wdata[COMMIT_REFILL_BIT], double_inject(), t_local, rows);
      env_cfg_single[e] = single_inject();
      return CERR_NONE;
    end

    e = c.index / 2;
    ecc_env_st(e, 1);
    if (c.op == CMD_READ) begin
      rdata_valid = env.read_state(e, c.index % 2, t_local, rdata);
    end else begin
      ecc_members(e);
      group_rows(e, rows, lost, any_lost);
      env.reset_state(e, t_local, rows, lost, double_inject());
      env_st_single[e] = single_inject();
    end
    return CERR_NONE;
  endfunction

  // The envelope steps with the old member row before the meter installs
  // the new one
  function void env_member_commit(cmd_t c, meter_cfg_t row, logic [TIME_W-1:0] t_local);
    meter_cfg_t rows[ENV_RANKS];
    bit         lost[ENV_RANKS];
    bit         any_lost;
    group_rows(c.index / ENV_RANKS, rows, lost, any_lost);
    env.member_commit(c.index / ENV_RANKS, c.index % ENV_RANKS, rows, row,
                      c.wdata[COMMIT_REFILL_BIT], any_lost, t_local);
  endfunction

  static function result_t ecc_drop(result_t res);
    res.pass   = 0;
    res.reason = REASON_ECC;
    return res;
  endfunction

  // SWEEP AND SCRUB
  // The refresh of row r, dispatched at local time t_local, refreshes meter r
  // one refresh lag earlier and visits recovery function r, ATS scheduler r
  // and ATS group r.
  function void sweep_visit(int unsigned row, longint unsigned t_local,
                            logic [TICK_W-1:0] tick);
    if (row < meters) begin
      ecc_found(meter_cfg_single[row], meter_cfg_poison[row]);
      ecc_meter_st(row);
      void'(meter_restart(row, t_local));
      meter.refresh(row, t_local - (64'd1 << REFRESH_LAG_LOG2));
    end
    seq.visit(row, tick);
    if (seq.latent_raised) int_status[IRQ_LATENT] = 1;
    ats.visit(row);
  endfunction

  // A scrub restarts a lost state row and writes back a corrected
  // configuration row
  function void scrub(int unsigned row, logic [TICK_W-1:0] tick);
    if (row < env.envelopes) begin
      ecc_found(env_cfg_single[row], env.cfg_poison[row]);
      env_cfg_single[row] = 0;
      ecc_env_st(row, 1);
      void'(env.restart_if_lost(row, op_local));
    end
    if (row < meters) begin
      ecc_found(meter_cfg_single[row], meter_cfg_poison[row]);
      meter_cfg_single[row] = 0;
      ecc_meter_st(row);
      void'(meter_restart(row, op_local));
    end
    seq.scrub(row, tick);
    ats.scrub(row);
  endfunction

  // HOST COMMANDS
  function int unsigned sweep_rows();
    int unsigned rows;
    rows = meters > seq_funcs ? meters : seq_funcs;
    return rows > ats_scheds ? rows : ats_scheds;
  endfunction

  function int unsigned table_rows(table_e tbl);
    case (tbl)
      TBL_SID_WAY:     return SID_WAYS * sid_rows;
      TBL_SID_CAM:     return SID_CAM_DEPTH;
      TBL_FILTER_IDX:  return streams * NUM_PRIOS;
      TBL_FILTER:      return filters;
      TBL_METER_CFG:   return meters;
      TBL_METER_ST:    return meters;
      TBL_GATE_ADMIN:  return gates * list_len;
      TBL_GATE_OPER:   return gates * list_len;
      TBL_GATE_CFG:    return gates;
      TBL_GATE_ST:     return gates;
      TBL_FILTER_CNT:  return filters * 8;
      TBL_METER_CNT:   return meters * 4;
      TBL_SEQ_MAP:     return seq.rows(tbl);
      TBL_SEQ_CFG:     return seq.rows(tbl);
      TBL_SEQ_ST:      return seq.rows(tbl);
      TBL_SEQ_CNT:     return seq.rows(tbl);
      TBL_ATS_CFG:     return ats.rows(tbl);
      TBL_ATS_ST:      return ats.rows(tbl);
      TBL_ATS_GRP_CFG: return ats.rows(tbl);
      TBL_ATS_GRP_ST:  return ats.rows(tbl);
      TBL_ATS_CNT:     return ats.rows(tbl);
      TBL_ENV_CFG:     return env.envelopes;
      TBL_ENV_ST:      return 2 * env.envelopes;
      default:         return 0;
    endcase
  endfunction

  static function bit op_allowed(table_e tbl, cmd_op_e op);
    case (tbl)
      TBL_SID_WAY: return op inside {CMD_READ, CMD_WRITE, CMD_LOOKUP};
      TBL_SID_CAM: return op inside {CMD_READ, CMD_WRITE};
      TBL_FILTER_IDX: return op inside {CMD_READ, CMD_WRITE};
      TBL_FILTER: return op inside {CMD_READ, CMD_WRITE, CMD_CLEAR};
      TBL_METER_CFG: return op inside {CMD_READ, CMD_COMMIT};
      TBL_METER_ST: return op inside {CMD_READ, CMD_CLEAR};
      TBL_GATE_ADMIN: return op inside {CMD_READ, CMD_WRITE};
      TBL_GATE_OPER: return op inside {CMD_READ};
      TBL_GATE_CFG: return op inside {CMD_READ, CMD_WRITE, CMD_CHANGE, CMD_CANCEL};
      TBL_GATE_ST: return op inside {CMD_READ, CMD_CLEAR};
      TBL_FILTER_CNT: return op inside {CMD_READ, CMD_READ_CLEAR};
      TBL_METER_CNT: return op inside {CMD_READ, CMD_READ_CLEAR};
      TBL_SEQ_MAP, TBL_SEQ_CFG, TBL_SEQ_ST, TBL_SEQ_CNT: return hm_ref_seqrec::op_allowed(tbl, op);
      TBL_ATS_CFG, TBL_ATS_ST, TBL_ATS_GRP_CFG, TBL_ATS_GRP_ST, TBL_ATS_CNT:
      return hm_ref_ats::op_allowed(tbl, op);
      TBL_ENV_CFG: return op inside {CMD_READ, CMD_COMMIT};
      TBL_ENV_ST: return op inside {CMD_READ, CMD_RESET};
      default: return 0;
    endcase
  endfunction

  // Errors found from the command alone, before any table is touched
  // Checked in the order table, op, index; a lookup's index is its port.
  function cmd_err_e static_error(cmd_t c);
    if (c.tbl inside {TBL_GATE_WIN, TBL_GATE_CNT, TBL_GATE_ENG} || c.tbl > TBL_ENV_ST) begin
      return CERR_TABLE;
    end
    if (!op_allowed(c.tbl, c.op)) return CERR_OP;
    if (c.op == CMD_LOOKUP) return CERR_NONE;
    if (c.index >= table_rows(c.tbl)) return CERR_INDEX;
    if (c.tbl inside {TBL_FILTER_CNT, TBL_METER_CNT} && !stats.exists(c.tbl, c.index)) begin
      return CERR_INDEX;
    end
    return CERR_NONE;
  endfunction

  // Filter-index, filter and recovery map rows may only name configured units,
  // and recovery and ATS configurations must lie within their ranges
  function bit row_range_ok(cmd_t c);
    filter_idx_t entry;
    filter_cfg_t cfg;
    if (c.tbl == TBL_ENV_CFG && c.op == CMD_COMMIT) begin
      return hm_ref_env::caps_ok(env_cfg_t'(c.wdata[$bits(env_cfg_t)-1:0]));
    end
    if (c.op != CMD_WRITE) return 1;
    if (c.tbl == TBL_FILTER_IDX) begin
      entry = filter_idx_t'(c.wdata);
      return !entry.valid || entry.filter_id < filters;
    end
    if (c.tbl == TBL_FILTER) begin
      cfg = filter_cfg_t'(c.wdata);
      return (!cfg.gate_valid || cfg.gate_id < gates) && (!cfg.meter_valid || cfg.meter_id < meters) &&
        (!cfg.ats_valid || cfg.ats_id < ats_scheds);
    end
    if (c.tbl == TBL_ATS_CFG) return ats.row_ok(c);
    return seq.row_ok(c);
  endfunction

  static function bit meter_cfg_ok(meter_cfg_t cfg);
    return cfg.cir <= RATE_MAX && cfg.eir <= RATE_MAX && cfg.cbs <= BURST_MAX && cfg.ebs <= BURST_MAX;
  endfunction

  // Poison a written row when both code bits are flipped
  function bit double_inject();
    return ecc_inject == 2'b11;
  endfunction

  function bit single_inject();
    return ecc_inject == 2'b01 || ecc_inject == 2'b10;
  endfunction

  // Applies a command at its completion. rdata_valid is clear where the model
  // holds no expected read data (rows with a double-bit error).
  function cmd_err_e command(cmd_t c, logic [TIME_W-1:0] t_local, logic [TICK_W-1:0] tick,
                             output logic [DATA_W-1:0] rdata, output bit rdata_valid);
    cmd_err_e                   err;
    meter_cfg_t                 mcfg;
    gate_entry_t                entry;
    gate_cfg_t                  gcfg;
    desc_t                      d;
    bit                         handle_valid;
    logic        [HANDLE_W-1:0] handle;
    int unsigned                way;
    int unsigned                row;

    rdata = '0;
    rdata_valid = 0;
    meter.op_cycle = op_cycle;
    env.op_cycle = op_cycle;
    err = static_error(c);
    if (err == CERR_NONE && !row_range_ok(c)) err = CERR_RANGE;
    if (err == CERR_NONE) begin
      case (c.tbl)
        TBL_SID_WAY: begin
          way = c.index / sid_rows;
          row = c.index % sid_rows;
          if (c.op == CMD_READ) begin
            rdata = DATA_W'(sid.way_row[way][row]);
            rdata_valid = !sid.way_poison[way][row];
          end else if (c.op == CMD_WRITE) begin
            sid.way_row[way][row] = sid_way_row_t'(c.wdata);
            sid.way_poison[way][row] = double_inject();
          end else begin
            // The data holds desc_t without its port; CMD_INDEX names the port.
            d = desc_t'(c.wdata);
            d.port = c.index[PORT_W-1:0];
            rdata = DATA_W'(sid.identify(d.port, d, handle_valid, handle));
            rdata_valid = 1;
          end
        end
        TBL_SID_CAM: begin
          if (c.op == CMD_READ) begin
            rdata = DATA_W'(sid.cam[c.index]);
            rdata_valid = 1;
          end else begin
            sid.cam[c.index] = sid_cam_row_t'(c.wdata);
          end
        end
        TBL_FILTER_IDX: begin
          if (c.op == CMD_READ) begin
            rdata = DATA_W'(filter.idx[c.index]);
            rdata_valid = !filter.idx_poison[c.index];
          end else begin
            filter.idx[c.index] = filter_idx_t'(c.wdata);
            filter.idx_poison[c.index] = double_inject();
          end
        end
        TBL_FILTER: begin
          if (c.op == CMD_READ) begin
            rdata = DATA_W'({filter.blocked[c.index], filter.cfg[c.index]});
            rdata_valid = !filter.cfg_poison[c.index];
          end else if (c.op == CMD_WRITE) begin
            filter.cfg[c.index] = filter_cfg_t'(c.wdata);
            filter.cfg_poison[c.index] = double_inject();
          end else begin
            filter.blocked[c.index] = 0;
          end
        end
        TBL_METER_CFG: begin
          if (c.op == CMD_READ) begin
            ecc_found(meter_cfg_single[c.index], meter_cfg_poison[c.index]);
            rdata = DATA_W'(meter.cfg(c.index));
            rdata_valid = !meter_cfg_poison[c.index];
          end else begin
            mcfg = meter_cfg_t'(c.wdata);
            if (!meter_cfg_ok(mcfg)) begin
              err = CERR_RANGE;
            end else if (env.enable[c.index/ENV_RANKS] && !hm_ref_env::member_ok(mcfg)) begin
              err = CERR_RANGE;
              env.count(hm_ref_env::OUT_REFUSED);
            end else begin
              ecc_meter_op(c.index, 0);
              void'(meter_restart(c.index, t_local));
              if (env.enable[c.index/ENV_RANKS]) env_member_commit(c, mcfg, t_local);
              meter.commit(c.index, mcfg, c.wdata[COMMIT_REFILL_BIT],
                           t_local - (1 << REFRESH_LAG_LOG2), meter_cfg_poison[c.index]);
              meter_cfg_poison[c.index] = double_inject();
              meter_st_poison[c.index] = double_inject();
              meter_cfg_single[c.index] = single_inject();
              meter_st_single[c.index] = single_inject();
            end
          end
        end
        TBL_METER_ST: begin
          ecc_meter_st(c.index);
          void'(meter_restart(c.index, t_local));
          if (c.op == CMD_READ) begin
            rdata = DATA_W'({meter.latched(c.index, hm_ref_meter::LATCH_STAGE), meter.state(c.index)});
            rdata_valid = 1;
          end else begin
            latch_clear(c.index);
          end
        end
        TBL_GATE_ADMIN, TBL_GATE_OPER: begin
          gate.advance(t_local);
          if (c.op == CMD_READ) begin
            entry = c.tbl == TBL_GATE_ADMIN ?
                gate.admin_entry(c.index / list_len, c.index % list_len) :
                gate.oper_entry(c.index / list_len, c.index % list_len);
            rdata = DATA_W'(entry);
            rdata_valid = 1;
          end else begin
            entry = gate_entry_t'(c.wdata);
            err   = hm_ref_gate::entry_err(entry);
            if (err == CERR_NONE) err = gate.admin_write_err(c.index / list_len);
            if (err == CERR_NONE)
              gate.write_admin_entry(c.index / list_len, c.index % list_len, entry);
          end
        end
        TBL_GATE_CFG: begin
          gate.advance(t_local);
          if (c.op == CMD_READ) begin
            rdata = DATA_W'(gate.admin_config(c.index));
            rdata_valid = 1;
          end else if (c.op == CMD_WRITE) begin
            gcfg = gate_cfg_t'(c.wdata);
            err  = gate.cfg_err(gcfg);
            if (err == CERR_NONE) err = gate.admin_write_err(c.index);
            if (err == CERR_NONE) gate.write_admin_cfg(c.index, gcfg);
          end else if (c.op == CMD_CHANGE) begin
            err = gate.change(c.index, t_local);
          end else begin
            err = gate.cancel(c.index, t_local);
          end
        end
        TBL_GATE_ST: begin
          gate.advance(t_local);
          if (c.op == CMD_READ) begin
            rdata = DATA_W'(gate.status(c.index));
            rdata_valid = 1;
          end else begin
            gate.clear_latches(c.index);
          end
        end
        TBL_FILTER_CNT, TBL_METER_CNT: begin
          rdata = DATA_W'(stats.read(c.tbl, c.index, c.op == CMD_READ_CLEAR));
          rdata_valid = 1;
        end
        TBL_SEQ_MAP, TBL_SEQ_CFG, TBL_SEQ_ST, TBL_SEQ_CNT: begin
          seq.command(c, tick, double_inject(), single_inject(), rdata, rdata_valid);
        end
        TBL_ATS_CFG, TBL_ATS_ST, TBL_ATS_GRP_CFG, TBL_ATS_GRP_ST, TBL_ATS_CNT: begin
          ats.command(c, double_inject(), rdata, rdata_valid);
        end
        TBL_ENV_CFG, TBL_ENV_ST: err = env_command(c, t_local, rdata, rdata_valid);
        default: ;
      endcase
    end
    int_status[IRQ_CMD_DONE] = 1;
    if (err != CERR_NONE) int_status[IRQ_CMD_ERR] = 1;
    return err;
  endfunction

endclass
