class hm_ref_env;

  typedef logic [191:0] wide_t;
  typedef logic signed [191:0] swide_t;

  localparam longint unsigned NB_PER_BYTE = 64'd8_000_000_000;
  localparam int unsigned WINDOW_LOG2 = 13;
  localparam longint unsigned WINDOW_SPAN = 64'd1 << WINDOW_LOG2;
  localparam longint unsigned HOST_LAG = 64'd1 << REFRESH_LAG_LOG2;
  localparam longint unsigned REBASE_SPAN = 64'd1 << REBASE_LOG2;
  localparam longint unsigned RESTART_LEAD = 64'd1 << 10;
  localparam int unsigned BUCKETS = 2 * ENV_RANKS;
  localparam int unsigned NOTE_LIMIT = 20;

  // Bound trackers of one envelope: green of each member, green and yellow
  // of each member, green of the envelope, green and yellow of the envelope
  localparam int unsigned TRACK_GREEN = 0;
  localparam int unsigned TRACK_BOTH = ENV_RANKS;
  localparam int unsigned TRACK_ENV_GREEN = 2 * ENV_RANKS;
  localparam int unsigned TRACK_ENV_BOTH = 2 * ENV_RANKS + 1;
  localparam int unsigned TRACKS = 2 * ENV_RANKS + 2;

  typedef enum int unsigned {
    OUT_UPDATE,
    OUT_GREEN,
    OUT_YELLOW,
    OUT_RED,
    OUT_LATCHED,
    OUT_LATCH_SET,
    OUT_ZERO_OCTET,
    OUT_EXACT_GREEN,  // charge equal to the refreshed committed bucket
    OUT_EXACT_YELLOW,  // charge equal to the refreshed excess bucket
    OUT_CAP_C,  // the cap withheld tokens that would have fitted
    OUT_CAP_E,
    OUT_FULL_C,  // the bucket overflowed
    OUT_FULL_E,
    OUT_PASS_C,  // committed overflow handed to the next rank's committed bucket
    OUT_PASS_CF,  // committed overflow handed to the own excess bucket
    OUT_CF0_ON,  // rank 1 committed overflow handed to rank 4 excess
    OUT_CF0_OFF,  // rank 1 committed overflow lost
    OUT_LOST_E,  // rank 1 excess overflow lost
    OUT_OLDER,
    OUT_REBASE,
    OUT_WINDOW,  // in range, but timed at dispatch in the step window
    OUT_AT_DISPATCH,  // out of range, timed at dispatch
    OUT_ECC_STATE,
    OUT_ECC_CFG,
    OUT_ENABLE,
    OUT_DISABLE,
    OUT_ROW_COMMIT,
    OUT_MEMBER_COMMIT,
    OUT_RESET,
    OUT_REFUSED,
    OUT_NEXT_SAME,  // a frame of the same member in the cycle before
    OUT_NEXT_OTHER,  // a frame of another member in the cycle before
    OUT_IN_FLIGHT,  // a member commit behind a frame of that member still in the pipeline
    OUT_KINDS
  } outcome_e;

  int unsigned envelopes;
  bit trace;

  // TABLES
  bit enable[];
  env_cfg_t cfg[];
  bit cfg_poison[];
  bit st_poison[];
  longint unsigned t_last[];
  wide_t c_q[];
  wide_t e_q[];

  // TIMELINE
  longint unsigned jump;
  bit window_on;
  longint unsigned window_start;

  // DISPATCH HISTORY
  longint unsigned op_cycle;  // dispatch cycle of the op being applied
  longint unsigned desc_cycle[];  // last frame of each member
  bit desc_seen[];
  longint unsigned commit_cycle[];  // last commit of the envelope row

  // Frames on a meter 1 to 8 cycles behind a red frame that set its latch,
  // by path (envelope behind envelope, standalone behind envelope,
  // standalone behind standalone), distance and whether they were latched
  longint unsigned behind[3][9][2];

  // SELF-CHECKS
  bit track_open[];
  longint unsigned track_t0[];
  wide_t track_sum[];
  swide_t track_min[];
  wide_t track_limit[];
  wide_t track_rate[];
  bit track_started[];
  longint unsigned bound_checks;
  longint unsigned flow_checks;
  longint unsigned violations;
  string notes[$];

  longint unsigned outcomes[OUT_KINDS][ENV_RANKS];

  // Flows of the last refill, recorded for the token balance
  wide_t flow_before[BUCKETS];
  wide_t flow_after[BUCKETS];
  wide_t flow_over[BUCKETS];

  function new(int unsigned envelopes);
    this.envelopes = envelopes;
    enable = new[envelopes];
    cfg = new[envelopes];
    cfg_poison = new[envelopes];
    st_poison = new[envelopes];
    t_last = new[envelopes];
    c_q = new[envelopes * ENV_RANKS];
    e_q = new[envelopes * ENV_RANKS];
    track_open = new[envelopes * TRACKS];
    track_t0 = new[envelopes * TRACKS];
    track_sum = new[envelopes * TRACKS];
    track_min = new[envelopes * TRACKS];
    track_limit = new[envelopes * TRACKS];
    track_rate = new[envelopes * TRACKS];
    track_started = new[envelopes * TRACKS];
    desc_cycle = new[envelopes * ENV_RANKS];
    desc_seen = new[envelopes * ENV_RANKS];
    commit_cycle = new[envelopes];
    op_cycle = 0;
    foreach (behind[i, j, l]) behind[i][j][l] = 0;
    for (int unsigned e = 0; e < envelopes; e++) begin
      enable[e] = 0;
      cfg[e] = '0;
      cfg_poison[e] = 0;
      st_poison[e] = 0;
      t_last[e] = 0;
      for (int k = 0; k < ENV_RANKS; k++) begin
        c_q[e*ENV_RANKS+k] = '0;
        e_q[e*ENV_RANKS+k] = '0;
      end
      for (int j = 0; j < TRACKS; j++) track_open[e*TRACKS+j] = 0;
      for (int k = 0; k < ENV_RANKS; k++) desc_seen[e*ENV_RANKS+k] = 0;
    end
    foreach (outcomes[i, k]) outcomes[i][k] = 0;
    bound_checks = 0;
    flow_checks = 0;
    violations = 0;
    trace = 0;
    jump = 0;
    window_on = 0;
    window_start = 0;
  endfunction

  function hm_ref_env copy();
    hm_ref_env self;
    hm_ref_env c;
    self = this;
    c = new self;
    return c;
  endfunction

  function void note(string text);
    violations++;
    if (notes.size() < NOTE_LIMIT) notes.push_back(text);
    $display("hm_ref_env: %s", text);
  endfunction

  function void count(outcome_e kind, int unsigned k = 0);
    outcomes[kind][k]++;
  endfunction

  function longint unsigned total(outcome_e kind);
    longint unsigned sum;
    sum = 0;
    for (int k = 0; k < ENV_RANKS; k++) sum += outcomes[kind][k];
    return sum;
  endfunction

  // LIMITS
  static function wide_t burst_nb(logic [BURST_W-1:0] burst);
    return wide_t'(burst) * wide_t'(NB_PER_BYTE);
  endfunction

  static function wide_t min_of(wide_t a, wide_t b);
    return a < b ? a : b;
  endfunction

  static function bit rate_ok(logic [RATE_W-1:0] rate);
    return rate == 0 || (rate >= ENV_RATE_MIN && rate <= RATE_MAX);
  endfunction

  // Caps are checked from the command alone
  static function bit caps_ok(env_cfg_t row);
    for (int k = 0; k < ENV_RANKS; k++) begin
      if (!rate_ok(row.member[k].cir_max) || !rate_ok(row.member[k].eir_max)) return 0;
    end
    return 1;
  endfunction

  // A member of an enabled group runs the CIR/EIR mode with usable rates
  static function bit member_ok(meter_cfg_t row);
    return row.mode == MODE_MEF && rate_ok(row.cir) && rate_ok(row.eir);
  endfunction

  // TIMELINE
  // The strobe cycle s adds T(s) - T(s - 1) to the jumps, so the envelope
  // time stands still for that cycle.
  function void strobe(longint unsigned t_now, longint unsigned t_before);
    jump = jump + (t_now - t_before);
    window_on = 1;
    window_start = t_now - jump;
  endfunction

  function bit window(longint unsigned t_local);
    if (window_on && (t_local - jump) - window_start >= WINDOW_SPAN) window_on = 0;
    return window_on;
  endfunction

  function longint unsigned desc_time(longint unsigned t, bit range_ok, longint unsigned t_local);
    bit open;
    open = window(t_local);
    if (!range_ok) begin
      count(OUT_AT_DISPATCH);
      return t_local - jump;
    end
    if (open) begin
      count(OUT_WINDOW);
      return t_local - jump;
    end
    return t - jump;
  endfunction

  function longint unsigned host_time(longint unsigned t_local);
    return t_local - HOST_LAG - jump;
  endfunction

  // TIME STEP
  protected function longint unsigned time_step(int unsigned e, longint unsigned t);
    longint signed diff;
    diff = longint'(t - t_last[e]);
    if (diff >= 0) begin
      t_last[e] = t;
      return longint'(diff);
    end
    if (diff >= -longint'(REBASE_SPAN)) begin
      count(OUT_OLDER);
      return 0;
    end
    count(OUT_REBASE);
    t_last[e] = t;
    restart_bounds(e);
    return 0;
  endfunction

  // REFILL
  // Overflow is counted before the cap, so a cap only discards tokens that
  // would have fitted in its own bucket.
  protected function void refill(int unsigned e, longint unsigned elapsed,
                                 meter_cfg_t rows[ENV_RANKS]);
    wide_t d;
    wide_t offer;
    wide_t take;
    wide_t limit;
    wide_t pass;
    wide_t over_c[ENV_RANKS];
    wide_t over_e[ENV_RANKS];
    d = wide_t'(elapsed);
    for (int k = 0; k < ENV_RANKS; k++) begin
      flow_before[k] = c_q[e*ENV_RANKS+k];
      flow_before[ENV_RANKS+k] = e_q[e*ENV_RANKS+k];
    end

    // Committed chain, rank 4 first
    pass = '0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      offer = wide_t'(rows[k].cir) * d + pass;
      take = min_of(offer, wide_t'(cfg[e].member[k].cir_max) * d);
      limit = burst_nb(rows[k].cbs);
      over_c[k] = c_q[e*ENV_RANKS+k] + offer > limit ? c_q[e*ENV_RANKS+k] + offer - limit : '0;
      if (take < offer && c_q[e*ENV_RANKS+k] + take < limit) count(OUT_CAP_C, k);
      if (over_c[k] != 0) count(OUT_FULL_C, k);
      c_q[e*ENV_RANKS+k] = min_of(limit, c_q[e*ENV_RANKS+k] + take);
      if (over_c[k] != 0) count(rows[k].coupling ? OUT_PASS_CF : OUT_PASS_C, k);
      pass = rows[k].coupling ? '0 : over_c[k];
    end

    // Excess chain, rank 4 first
    pass = '0;
    if (!rows[ENV_RANKS-1].coupling && over_c[ENV_RANKS-1] != 0) begin
      count(cfg[e].cf0 ? OUT_CF0_ON : OUT_CF0_OFF);
      if (cfg[e].cf0) pass = over_c[ENV_RANKS-1];
    end
    for (int k = 0; k < ENV_RANKS; k++) begin
      offer = wide_t'(rows[k].eir) * d + pass + (rows[k].coupling ? over_c[k] : '0);
      take = min_of(offer, wide_t'(cfg[e].member[k].eir_max) * d);
      limit = burst_nb(rows[k].ebs);
      over_e[k] = e_q[e*ENV_RANKS+k] + offer > limit ? e_q[e*ENV_RANKS+k] + offer - limit : '0;
      if (take < offer && e_q[e*ENV_RANKS+k] + take < limit) count(OUT_CAP_E, k);
      if (over_e[k] != 0) count(OUT_FULL_E, k);
      e_q[e*ENV_RANKS+k] = min_of(limit, e_q[e*ENV_RANKS+k] + take);
      pass = over_e[k];
    end
    if (pass != 0) count(OUT_LOST_E);

    for (int k = 0; k < ENV_RANKS; k++) begin
      flow_after[k] = c_q[e*ENV_RANKS+k];
      flow_after[ENV_RANKS+k] = e_q[e*ENV_RANKS+k];
      flow_over[k] = over_c[k];
      flow_over[ENV_RANKS+k] = over_e[k];
    end
    check_flows(e, d, rows);
  endfunction

  // TOKEN BALANCE
  // Each bucket is a node that receives its rate and what the routing hands
  // it, keeps some, passes its overflow on and discards the rest. The routing
  // is rebuilt here from the coupling flags alone. Every node must discard a
  // nonnegative amount and keep no more than its cap allows, and the rates
  // must equal what was kept, discarded and lost at the ends of the chains.
  protected function void check_flows(int unsigned e, wide_t d, meter_cfg_t rows[ENV_RANKS]);
    swide_t inflow    [BUCKETS];
    swide_t kept;
    swide_t discarded;
    swide_t lost;
    swide_t offered;
    swide_t balance;
    wide_t  cap;
    wide_t  limit;
    int     to;
    flow_checks++;
    foreach (inflow[n]) inflow[n] = '0;
    offered = '0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      inflow[k] += swide_t'(wide_t'(rows[k].cir) * d);
      inflow[ENV_RANKS+k] += swide_t'(wide_t'(rows[k].eir) * d);
      offered += swide_t'(wide_t'(rows[k].cir) * d + wide_t'(rows[k].eir) * d);
    end

    // Where each overflow goes; -1 for lost
    lost = '0;
    for (int n = 0; n < BUCKETS; n++) begin
      if (n < ENV_RANKS) begin
        if (rows[n].coupling) to = ENV_RANKS + n;
        else if (n + 1 < ENV_RANKS) to = n + 1;
        else if (cfg[e].cf0) to = ENV_RANKS;
        else to = -1;
      end else begin
        to = n + 1 < BUCKETS ? n + 1 : -1;
      end
      if (to < 0) lost += swide_t'(flow_over[n]);
      else inflow[to] += swide_t'(flow_over[n]);
    end

    kept = '0;
    discarded = '0;
    for (int n = 0; n < BUCKETS; n++) begin
      int unsigned k;
      k = n % ENV_RANKS;
      cap = n < ENV_RANKS ? wide_t'(cfg[e].member[k].cir_max) * d :
          wide_t'(cfg[e].member[k].eir_max) * d;
      limit = n < ENV_RANKS ? burst_nb(rows[k].cbs) : burst_nb(rows[k].ebs);
      if (flow_after[n] < flow_before[n] || flow_after[n] - flow_before[n] > cap ||
          flow_after[n] > limit) begin
        note($sformatf(
             "envelope %0d bucket %0d went from %0d to %0d, cap %0d limit %0d",
             e,
             n,
             flow_before[n],
             flow_after[n],
             cap,
             limit
             ));
      end
      kept += swide_t'(flow_after[n]) - swide_t'(flow_before[n]);
      balance = inflow[n] - (swide_t'(flow_after[n]) - swide_t'(flow_before[n])) -
          swide_t'(flow_over[n]);
      if (balance < 0) begin
        note($sformatf(
             "envelope %0d bucket %0d gained %0d nano-bits it was not offered", e, n, -balance));
      end
      discarded += balance;
    end
    if (offered != kept + discarded + lost) begin
      note($sformatf(
           "envelope %0d: rates offered %0d, kept %0d, discarded %0d, lost %0d",
           e,
           offered,
           kept,
           discarded,
           lost
           ));
    end
  endfunction

  // GREEN AND YELLOW BOUNDS
  // Charge at the updates in every window [a, b] of update times must stay
  // within the burst sizes plus the rates times (b - a). A running minimum
  // over the window starts makes each check one compare per update. An
  // epoch ends at every change of rows, fill, clamp, restart or rebase.
  function void restart_bounds(int unsigned e);
    for (int j = 0; j < TRACKS; j++) track_open[e*TRACKS+j] = 0;
  endfunction

  protected function void open_bounds(int unsigned e, meter_cfg_t rows[ENV_RANKS]);
    wide_t cbs_sum;
    wide_t both_sum;
    wide_t cir_sum;
    wide_t both_rate;
    cbs_sum   = '0;
    both_sum  = '0;
    cir_sum   = '0;
    both_rate = '0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      track_limit[e*TRACKS+TRACK_GREEN+k] = burst_nb(rows[k].cbs);
      track_rate[e*TRACKS+TRACK_GREEN+k] = wide_t'(cfg[e].member[k].cir_max);
      track_limit[e*TRACKS+TRACK_BOTH+k] = burst_nb(rows[k].cbs) + burst_nb(rows[k].ebs);
      track_rate[e*TRACKS+TRACK_BOTH+k] =
          wide_t'(cfg[e].member[k].cir_max) + wide_t'(cfg[e].member[k].eir_max);
      cbs_sum += burst_nb(rows[k].cbs);
      both_sum += burst_nb(rows[k].cbs) + burst_nb(rows[k].ebs);
      cir_sum += wide_t'(rows[k].cir);
      both_rate += wide_t'(rows[k].cir) + wide_t'(rows[k].eir);
    end
    track_limit[e*TRACKS+TRACK_ENV_GREEN] = cbs_sum;
    track_rate[e*TRACKS+TRACK_ENV_GREEN]  = cir_sum;
    track_limit[e*TRACKS+TRACK_ENV_BOTH]  = both_sum;
    track_rate[e*TRACKS+TRACK_ENV_BOTH]   = both_rate;
    for (int j = 0; j < TRACKS; j++) begin
      track_open[e*TRACKS+j] = 1;
      track_t0[e*TRACKS+j] = t_last[e];
      track_sum[e*TRACKS+j] = '0;
      track_min[e*TRACKS+j] = '0;
      track_started[e*TRACKS+j] = 0;
    end
  endfunction

  protected function void track(int unsigned e, int unsigned j, longint unsigned t, wide_t charge);
    swide_t offset;
    swide_t start_term;
    swide_t end_term;
    offset = swide_t'(track_rate[e*TRACKS+j] * wide_t'(t - track_t0[e*TRACKS+j]));
    start_term = swide_t'(track_sum[e*TRACKS+j]) - offset;
    if (!track_started[e*TRACKS+j] || start_term < track_min[e*TRACKS+j])
      track_min[e*TRACKS+j] = start_term;
    track_started[e*TRACKS+j] = 1;
    track_sum[e*TRACKS+j] += charge;
    end_term = swide_t'(track_sum[e*TRACKS+j]) - offset;
    bound_checks++;
    if (end_term - track_min[e*TRACKS+j] > swide_t'(track_limit[e*TRACKS+j])) begin
      note($sformatf(
           "envelope %0d bound %0d exceeded at t=%0d by %0d nano-bits",
           e,
           j,
           t,
           end_term - track_min[e*TRACKS+j] - swide_t'(track_limit[e*TRACKS+j])
           ));
    end
  endfunction

  protected function void bounds(int unsigned e, meter_cfg_t rows[ENV_RANKS], int member,
                                 color_e color, wide_t charge);
    wide_t green;
    wide_t both;
    if (!track_open[e*TRACKS+0]) open_bounds(e, rows);
    green = color == COLOR_GREEN ? charge : '0;
    both  = color == COLOR_RED ? '0 : charge;
    for (int k = 0; k < ENV_RANKS; k++) begin
      track(e, TRACK_GREEN + k, t_last[e], k == member ? green : '0);
      track(e, TRACK_BOTH + k, t_last[e], k == member ? both : '0);
    end
    track(e, TRACK_ENV_GREEN, t_last[e], member >= 0 ? green : '0);
    track(e, TRACK_ENV_BOTH, t_last[e], member >= 0 ? both : '0);
  endfunction

  // OPS
  // A lost state row is rewritten empty, timed 2^10 ns after the op's
  // dispatch on the envelope timeline.
  function bit restart_if_lost(int unsigned e, longint unsigned t_local);
    if (!st_poison[e]) return 0;
    st_poison[e] = 0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      c_q[e*ENV_RANKS+k] = '0;
      e_q[e*ENV_RANKS+k] = '0;
    end
    t_last[e] = t_local - jump + RESTART_LEAD;
    restart_bounds(e);
    count(OUT_ECC_STATE);
    return 1;
  endfunction

  // Update of an enabled envelope and, for a colored frame of member k, its
  // color. Latched frames are red and charge nothing.
  function void update(int unsigned e, longint unsigned t, meter_cfg_t rows[ENV_RANKS], int member,
                       bit colored, bit latched, wide_t charge, bit dei, output color_e color,
                       output bit red_by_buckets);
    meter_cfg_t      row;
    bit              in_yellow;
    longint unsigned elapsed;
    color = COLOR_GREEN;
    red_by_buckets = 0;
    count(OUT_UPDATE);
    if (member >= 0) desc_seen_at(e, member);
    elapsed = time_step(e, t);
    refill(e, elapsed, rows);
    if (trace) begin
      $display(
          "ENV cycle %0d envelope %0d member %0d t %0d D %0d C %0d %0d %0d %0d E %0d %0d %0d %0d",
          op_cycle, e, member, t, elapsed, c_q[e*ENV_RANKS], c_q[e*ENV_RANKS+1],
          c_q[e*ENV_RANKS+2], c_q[e*ENV_RANKS+3], e_q[e*ENV_RANKS], e_q[e*ENV_RANKS+1],
          e_q[e*ENV_RANKS+2], e_q[e*ENV_RANKS+3]);
    end
    if (member < 0) begin
      bounds(e, rows, -1, COLOR_RED, '0);
      return;
    end
    if (!colored) begin
      count(OUT_ZERO_OCTET, member);
      bounds(e, rows, member, COLOR_RED, '0);
      return;
    end

    row = rows[member];
    in_yellow = row.color_aware && dei;
    if (latched) begin
      color = COLOR_RED;
      count(OUT_LATCHED, member);
    end else if (!in_yellow && c_q[e*ENV_RANKS+member] >= charge) begin
      color = COLOR_GREEN;
      if (c_q[e*ENV_RANKS+member] == charge) count(OUT_EXACT_GREEN, member);
      c_q[e*ENV_RANKS+member] -= charge;
    end else if (e_q[e*ENV_RANKS+member] >= charge) begin
      color = COLOR_YELLOW;
      if (e_q[e*ENV_RANKS+member] == charge) count(OUT_EXACT_YELLOW, member);
      e_q[e*ENV_RANKS+member] -= charge;
    end else begin
      color = COLOR_RED;
      red_by_buckets = 1;
    end
    case (color)
      COLOR_GREEN: count(OUT_GREEN, member);
      COLOR_YELLOW: count(OUT_YELLOW, member);
      default: count(OUT_RED, member);
    endcase
    bounds(e, rows, member, color, color == COLOR_RED ? '0 : charge);
    if (trace)
      $display(
          "ENV cycle %0d envelope %0d member %0d %s charge %0d",
          op_cycle,
          e,
          member,
          color.name(),
          charge
      );
  endfunction

  protected function void desc_seen_at(int unsigned e, int unsigned member);
    for (int k = 0; k < ENV_RANKS; k++) begin
      if (desc_seen[e*ENV_RANKS+k] && desc_cycle[e*ENV_RANKS+k] + 1 == op_cycle) begin
        count(k == member ? OUT_NEXT_SAME : OUT_NEXT_OTHER, member);
      end
    end
    desc_seen[e*ENV_RANKS+member]  = 1;
    desc_cycle[e*ENV_RANKS+member] = op_cycle;
  endfunction

  // Update with the old rows, or only the time step while a row is lost
  protected function void catch_up(int unsigned e, longint unsigned t, meter_cfg_t rows[ENV_RANKS],
                                   bit rows_lost);
    color_e color;
    bit     red;
    if (rows_lost) begin
      void'(time_step(e, t));
      count(OUT_ECC_CFG);
    end else begin
      update(e, t, rows, -1, 0, 0, '0, 0, color, red);
    end
  endfunction

  protected function void fill(int unsigned e, int unsigned k, meter_cfg_t row, bit row_lost);
    c_q[e*ENV_RANKS+k] = row_lost ? '0 : burst_nb(row.cbs);
    e_q[e*ENV_RANKS+k] = row_lost ? '0 : burst_nb(row.ebs);
  endfunction

  // Commit of the envelope row. The member checks have been made by the
  // caller for a commit that leaves the group enabled.
  function void commit_row(int unsigned e, env_cfg_t row, bit enable_bit, bit refill_flag,
                           bit poison, longint unsigned t_local, meter_cfg_t rows[ENV_RANKS]);
    longint unsigned t;
    t = host_time(t_local);
    count(OUT_ROW_COMMIT);
    commit_cycle[e] = op_cycle;
    if (enable[e] && enable_bit) begin
      void'(restart_if_lost(e, t_local));
      catch_up(e, t, rows, cfg_poison[e]);
      cfg[e] = row;
      if (refill_flag) for (int k = 0; k < ENV_RANKS; k++) fill(e, k, rows[k], 0);
    end else if (!enable[e] && enable_bit) begin
      count(OUT_ENABLE);
      cfg[e] = row;
      st_poison[e] = 0;
      for (int k = 0; k < ENV_RANKS; k++) fill(e, k, rows[k], 0);
      t_last[e] = t;
    end else begin
      if (enable[e]) count(OUT_DISABLE);
      cfg[e] = row;
    end
    enable[e] = enable_bit;
    cfg_poison[e] = poison;
    restart_bounds(e);
  endfunction

  // Commit of member k's meter row in an enabled group: the update with the
  // old row, then the new row's limits
  function void member_commit(int unsigned e, int unsigned k, meter_cfg_t old_rows[ENV_RANKS],
                              meter_cfg_t row, bit refill_flag, bit rows_lost,
                              longint unsigned t_local);
    wide_t cbs_nb;
    wide_t ebs_nb;
    count(OUT_MEMBER_COMMIT, k);
    if (desc_seen[e*ENV_RANKS+k] && op_cycle < desc_cycle[e*ENV_RANKS+k] + LATENCY)
      count(OUT_IN_FLIGHT, k);
    void'(restart_if_lost(e, t_local));
    catch_up(e, host_time(t_local), old_rows, rows_lost);
    cbs_nb = burst_nb(row.cbs);
    ebs_nb = burst_nb(row.ebs);
    if (refill_flag) begin
      c_q[e*ENV_RANKS+k] = cbs_nb;
      e_q[e*ENV_RANKS+k] = ebs_nb;
    end else begin
      c_q[e*ENV_RANKS+k] = min_of(c_q[e*ENV_RANKS+k], cbs_nb);
      e_q[e*ENV_RANKS+k] = min_of(e_q[e*ENV_RANKS+k], ebs_nb);
    end
    restart_bounds(e);
  endfunction

  function void reset_state(int unsigned e, longint unsigned t_local, meter_cfg_t rows[ENV_RANKS],
                            bit rows_lost[ENV_RANKS], bit poison);
    count(OUT_RESET);
    for (int k = 0; k < ENV_RANKS; k++) fill(e, k, rows[k], rows_lost[k]);
    t_last[e] = host_time(t_local);
    st_poison[e] = poison;
    restart_bounds(e);
  endfunction

  // Stored row as the host reads it; a lost row is read as the read itself
  // rewrites it
  function bit read_state(int unsigned e, int unsigned part, longint unsigned t_local,
                          output logic [DATA_W-1:0] data);
    data = '0;
    void'(restart_if_lost(e, t_local));
    if (part == 0) begin
      for (int k = 0; k < ENV_RANKS; k++) begin
        data[64*k+:64] = 64'(c_q[e*ENV_RANKS+k]);
        data[64*(ENV_RANKS+k)+:64] = 64'(e_q[e*ENV_RANKS+k]);
      end
    end else begin
      data[63:0] = t_last[e];
    end
    return 1;
  endfunction

  // A lost row reads back its stored data bits, which injection leaves alone
  function bit read_cfg(int unsigned e, output logic [DATA_W-1:0] data);
    data = '0;
    data[$bits(env_cfg_t)-1:0] = cfg[e];
    data[$bits(env_cfg_t)] = enable[e];
    return 1;
  endfunction

  function wide_t c_bucket(int unsigned e, int unsigned k);
    return c_q[e*ENV_RANKS+k];
  endfunction

  function wide_t e_bucket(int unsigned e, int unsigned k);
    return e_q[e*ENV_RANKS+k];
  endfunction

endclass
