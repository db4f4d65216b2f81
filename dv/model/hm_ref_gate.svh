// One stretch of a gate's schedule, from start until the next epoch starts
class hm_ref_gate_epoch;
  longint unsigned start;
  bit run;  // clear: the gate holds its admin state and IPV
  bit live_admin;  // hold the admin configuration as written
  gate_cfg_t cfg;
  gate_entry_t list[];
  bit has_end;  // set when a change ends the epoch at end_time
  longint unsigned end_time;
  longint unsigned final_start;  // start of the cycle that ends at end_time
  int unsigned octets[longint unsigned];  // passed octets by run start

  function new(longint unsigned start, bit run, gate_cfg_t cfg, gate_entry_t list[]);
    this.start = start;
    this.run = run;
    this.cfg = cfg;
    this.list = list;
    this.live_admin = 1'b0;
    this.has_end = 1'b0;
    this.end_time = 0;
    this.final_start = 0;
  endfunction
endclass

class hm_ref_gate_sched;
  hm_ref_gate_epoch epochs[$];
  hm_ref_gate_epoch change_epoch;  // epoch of the pending change
  hm_ref_gate_epoch change_prev;  // epoch that the pending change ends
  hm_ref_gate_epoch change_removed[$];  // epochs the pending change replaced
endclass

// A gate as it stood just before a PTP step
class hm_ref_gate_snap;
  bit oper_valid;
  gate_cfg_t oper_cfg;
  gate_entry_t oper_list[];
  gate_entry_t admin_list[];
  bit pending;
  longint unsigned change_time;
  longint unsigned accept;
  longint unsigned applied_time;
  gate_cfg_t change_cfg;
  gate_entry_t change_list[];
  bit completed;  // the step completed a taken change
  bit kept;
endclass

// What a gate does at one instant
typedef struct {
  bit              open;
  bit              ipv_valid;
  logic [2:0]      ipv;
  longint unsigned octet_max;
  bit              limited;
  longint unsigned run_start;
  int              entry;
} hm_ref_gate_point_t;

class hm_ref_gate;

  localparam longint unsigned REF_ALLOW = 64'd1 << GATE_REF_ALLOW_LOG2;
  localparam longint unsigned TAKE_LEAD = 64'd1 << 17;
  localparam longint unsigned TAKE_EDGE = 64'd50;
  localparam longint unsigned PS_PER_CYCLE = 64'd10_417;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef enum {
    TAKE_NO,
    TAKE_YES,
    TAKE_OPEN
  } take_e;

  int unsigned num_gates;
  int unsigned list_len;

  gate_cfg_t admin_cfg_q[];
  gate_entry_t admin_list_q[][];
  bit oper_valid_q[];
  gate_cfg_t oper_cfg_q[];
  gate_entry_t oper_list_q[][];
  bit pending_q[];
  longint unsigned change_time_q[];
  longint unsigned accept_q[];  // time the change time was last computed
  longint unsigned take_q[];  // earliest take, NEVER until computed
  bit take_lead_q[];  // the earliest take comes from the append lead
  bit kept_q[];  // taken before a backward step, which it stays
  longint unsigned applied_time_q[];
  longint unsigned copy_sure_q[];  // admin writes surely refused before this time, 0 when none
  bit inv_latch_q[];
  bit oct_latch_q[];
  bit admin_bad_q[];  // configuration half with an uncorrectable error
  bit oper_bad_q[];
  bit window_bad_q[];  // window slot with an uncorrectable error, until the restart
  hm_ref_gate_sched sched[];
  int unsigned changes_applied;
  longint unsigned round_ns;  // one engine round, GATES + 16 cycles
  longint unsigned lead_ns;  // append lead of the engine
  longint unsigned copy_min_ns;  // shortest copy-back less one visit
  longint unsigned t_now_q;  // local time of the last advance

  // PTP step outcome, open where the take falls within a round of the step
  hm_ref_gate_snap snap[];
  bit step_open_q[];
  longint unsigned step_after_q;
  bit step_forward_q;

  // Re-synchronization by a step or a restart. Until its visit has surely
  // come, a frame may still meet one of the prior schedules.
  localparam longint unsigned WINDOW_NS = 64'd6_000;
  localparam longint unsigned REACH_NS = (14 * PS_PER_CYCLE + 999) / 1000;
  hm_ref_gate_sched prior_q[][$];
  longint unsigned resync_at_q[];  // local time of the last step or restart
  longint unsigned resync_by_q[];  // local time by which its visit has come
  int unsigned open_decisions;  // frames that may have come before that visit

  // Frames decided after that visit, by what they saw
  int unsigned held_before_q[];  // stamped before resync_at, saw the hold
  int unsigned held_changed_q[];  // of those, where the prior schedule differs
  int unsigned listed_after_q[];  // stamped at or after resync_at, saw a list entry
  int unsigned aged_q[];  // in range, older than the 6 us window at the gate

  function new(int unsigned gates, int unsigned list_len);
    gate_entry_t empty_list[];
    num_gates = gates;
    this.list_len = list_len;
    admin_cfg_q = new[gates];
    admin_list_q = new[gates];
    oper_valid_q = new[gates];
    oper_cfg_q = new[gates];
    oper_list_q = new[gates];
    pending_q = new[gates];
    change_time_q = new[gates];
    accept_q = new[gates];
    take_q = new[gates];
    take_lead_q = new[gates];
    kept_q = new[gates];
    snap = new[gates];
    step_open_q = new[gates];
    prior_q = new[gates];
    resync_at_q = new[gates];
    resync_by_q = new[gates];
    held_before_q = new[gates];
    held_changed_q = new[gates];
    listed_after_q = new[gates];
    aged_q = new[gates];
    open_decisions = 0;
    applied_time_q = new[gates];
    copy_sure_q = new[gates];
    inv_latch_q = new[gates];
    oct_latch_q = new[gates];
    admin_bad_q = new[gates];
    oper_bad_q = new[gates];
    window_bad_q = new[gates];
    sched = new[gates];
    changes_applied = 0;
    round_ns = ((gates + 16) * PS_PER_CYCLE + 999) / 1000;
    lead_ns = 1024 + ((3 * (gates > 16 ? gates : 16) + 16) * PS_PER_CYCLE + 999) / 1000;
    copy_min_ns = (list_len - 1) * (gates > 16 ? gates : 16) * PS_PER_CYCLE / 1000;
    t_now_q = 0;
    step_after_q = 0;
    step_forward_q = 1'b1;
    empty_list = new[list_len];
    foreach (empty_list[i]) empty_list[i] = '0;
    for (int unsigned g = 0; g < gates; g++) begin
      hm_ref_gate_epoch idle;
      admin_cfg_q[g] = '0;
      admin_list_q[g] = empty_list;
      oper_valid_q[g] = 1'b0;
      oper_cfg_q[g] = '0;
      oper_list_q[g] = empty_list;
      pending_q[g] = 1'b0;
      change_time_q[g] = 0;
      accept_q[g] = 0;
      take_q[g] = NEVER;
      take_lead_q[g] = 1'b0;
      kept_q[g] = 1'b0;
      snap[g] = new();
      step_open_q[g] = 1'b0;
      resync_at_q[g] = NEVER;
      resync_by_q[g] = 0;
      held_before_q[g] = 0;
      held_changed_q[g] = 0;
      listed_after_q[g] = 0;
      aged_q[g] = 0;
      applied_time_q[g] = NEVER;
      copy_sure_q[g] = 0;
      inv_latch_q[g] = 1'b0;
      oct_latch_q[g] = 1'b0;
      admin_bad_q[g] = 1'b0;
      oper_bad_q[g] = 1'b0;
      window_bad_q[g] = 1'b0;
      sched[g] = new();
      idle = new(0, 1'b0, '0, empty_list);
      idle.live_admin = 1'b1;
      sched[g].epochs.push_back(idle);
    end
  endfunction

  // COPY
  // Epochs, snapshots and the pending change are copied, so that the copy
  // runs on independently.
  function hm_ref_gate copy();
    hm_ref_gate self;
    hm_ref_gate c;
    hm_ref_gate_snap old_snap;
    self = this;
    c = new self;
    c.sched = new[num_gates];
    c.snap = new[num_gates];
    for (int unsigned g = 0; g < num_gates; g++) begin
      old_snap   = snap[g];
      c.snap[g]  = new old_snap;
      c.sched[g] = copy_sched(sched[g]);
    end
    return c;
  endfunction

  static function hm_ref_gate_epoch copy_epoch(hm_ref_gate_epoch ep);
    hm_ref_gate_epoch c;
    if (ep == null) return null;
    c = new ep;
    return c;
  endfunction

  static function hm_ref_gate_sched copy_sched(hm_ref_gate_sched s);
    hm_ref_gate_sched c;
    hm_ref_gate_epoch ep;
    c = new();
    foreach (s.epochs[i]) begin
      ep = copy_epoch(s.epochs[i]);
      c.epochs.push_back(ep);
      if (s.epochs[i] == s.change_epoch) c.change_epoch = ep;
      if (s.epochs[i] == s.change_prev) c.change_prev = ep;
    end
    foreach (s.change_removed[i]) c.change_removed.push_back(copy_epoch(s.change_removed[i]));
    if (c.change_epoch == null) c.change_epoch = copy_epoch(s.change_epoch);
    if (c.change_prev == null) c.change_prev = copy_epoch(s.change_prev);
    return c;
  endfunction

  // ARITHMETIC
  static function longint unsigned ceil_steps(longint unsigned span, longint unsigned step);
    return (span + step - 1) / step;
  endfunction

  // First time at or after ref that lies on base + N x cycle, N >= 0
  static function longint unsigned change_time_for(gate_cfg_t cfg, longint unsigned ref_time);
    if (cfg.base_time >= ref_time) return cfg.base_time;
    return cfg.base_time + ceil_steps(ref_time - cfg.base_time, cfg.cycle_time) * cfg.cycle_time;
  endfunction

  // First boundary at or after ref on the grid base + k x cycle, any integer k
  static function longint unsigned grid_at_or_after(longint unsigned base, longint unsigned cycle,
                                                    longint unsigned ref_time);
    if (ref_time >= base) return base + ceil_steps(ref_time - base, cycle) * cycle;
    return base - ((base - ref_time) / cycle) * cycle;
  endfunction

  static function cmd_err_e entry_err(gate_entry_t e);
    if (e.interval < 2_000) return CERR_RANGE;
    return CERR_NONE;
  endfunction

  function cmd_err_e cfg_err(gate_cfg_t c);
    if (c.cycle_time < 16_000) return CERR_RANGE;
    if (c.list_len == 0 || c.list_len > list_len) return CERR_RANGE;
    return CERR_NONE;
  endfunction

  // Entries that run in each cycle. An entry of interval zero ends the list,
  // so with entry 0 at zero the cycle runs on the admin state and IPV.
  static function int unsigned run_len(hm_ref_gate_epoch ep);
    for (int unsigned i = 0; i < ep.cfg.list_len; i++) begin
      if (ep.list[i].interval == 0) return i;
    end
    return ep.cfg.list_len;
  endfunction

  // SCHEDULE LOOKUP
  static function int epoch_in(hm_ref_gate_sched s, longint unsigned t);
    int found;
    found = 0;
    foreach (s.epochs[i]) begin
      if (s.epochs[i].start <= t) found = i;
    end
    return found;
  endfunction

  protected function int epoch_index(int unsigned g, longint unsigned t);
    return epoch_in(sched[g], t);
  endfunction

  // A gate that never had an operational configuration holds the admin
  // configuration as written, otherwise the admin state and IPV of the
  // operational configuration in force.
  protected function gate_cfg_t hold_cfg(int unsigned g, hm_ref_gate_epoch ep);
    return ep.live_admin ? admin_cfg_q[g] : ep.cfg;
  endfunction

  // Start of the cycle in force at t and the offset into it
  protected function void cycle_at(
      hm_ref_gate_epoch ep, longint unsigned t, output longint unsigned cycle_start,
      output longint unsigned offset, output longint unsigned cycle_end);
    longint unsigned cycle;
    cycle = ep.cfg.cycle_time;
    if (ep.has_end && t >= ep.final_start) begin
      cycle_start = ep.final_start;
      offset = t - cycle_start;
      cycle_end = ep.end_time;
      // Extension keeps the entry in force at the nominal cycle end
      if (offset >= cycle) offset = cycle - 1;
    end else begin
      cycle_start = ep.start + ((t - ep.start) / cycle) * cycle;
      offset = t - cycle_start;
      cycle_end = cycle_start + cycle;
    end
  endfunction

  function hm_ref_gate_point_t point(int unsigned g, longint unsigned t);
    return point_in(g, sched[g], t);
  endfunction

  protected function hm_ref_gate_point_t point_in(int unsigned g, hm_ref_gate_sched s,
                                                  longint unsigned t);
    hm_ref_gate_point_t p;
    hm_ref_gate_epoch ep;
    gate_cfg_t hold;
    longint unsigned cycle_start;
    longint unsigned offset;
    longint unsigned cycle_end;
    longint unsigned acc;
    int unsigned len;

    ep = s.epochs[epoch_in(s, t)];
    p.limited = 1'b0;
    p.octet_max = 0;
    p.run_start = ep.start;
    p.entry = -1;
    if (!ep.run || !ep.cfg.enable) begin
      hold = hold_cfg(g, ep);
      p.open = hold.admin_state;
      p.ipv_valid = hold.admin_ipv_valid;
      p.ipv = hold.admin_ipv;
      return p;
    end

    cycle_at(ep, t, cycle_start, offset, cycle_end);
    len = run_len(ep);
    if (len == 0) begin
      p.run_start = cycle_start;
      p.open = ep.cfg.admin_state;
      p.ipv_valid = ep.cfg.admin_ipv_valid;
      p.ipv = ep.cfg.admin_ipv;
      return p;
    end
    acc = 0;
    for (int unsigned i = 0; i < len; i++) begin
      if (offset < acc + ep.list[i].interval || i == len - 1) begin
        p.entry = i;
        p.run_start = cycle_start + acc;
        p.open = ep.list[i].state;
        p.ipv_valid = ep.list[i].ipv_valid;
        p.ipv = ep.list[i].ipv;
        p.octet_max = ep.list[i].octet_max;
        p.limited = (ep.list[i].octet_max != 0);
        break;
      end
      acc += ep.list[i].interval;
    end
    return p;
  endfunction

  // Next transition (entry run start, cycle start or epoch start) after t
  function longint unsigned next_boundary(int unsigned g, longint unsigned t);
    hm_ref_gate_epoch ep;
    int index;
    longint unsigned next_epoch;
    longint unsigned cycle_start;
    longint unsigned offset;
    longint unsigned cycle_end;
    longint unsigned acc;
    longint unsigned best;

    index = epoch_index(g, t);
    ep = sched[g].epochs[index];
    next_epoch = NEVER;
    for (int i = index + 1; i < sched[g].epochs.size(); i++) begin
      if (sched[g].epochs[i].start > t && sched[g].epochs[i].start < next_epoch) begin
        next_epoch = sched[g].epochs[i].start;
      end
    end
    if (!ep.run || !ep.cfg.enable) return next_epoch;

    cycle_at(ep, t, cycle_start, offset, cycle_end);
    best = cycle_end;
    acc  = 0;
    for (int unsigned i = 0; i + 1 < run_len(ep); i++) begin
      acc += ep.list[i].interval;
      if (acc >= ep.cfg.cycle_time) break;
      if (cycle_start + acc > t && cycle_start + acc < best) begin
        best = cycle_start + acc;
        break;
      end
    end
    if (next_epoch < best) best = next_epoch;
    return best;
  endfunction

  // HOST ACCESS
  function void write_admin_entry(int unsigned g, int unsigned i, gate_entry_t e);
    admin_list_q[g][i] = e;
  endfunction

  function void write_admin_cfg(int unsigned g, gate_cfg_t c);
    admin_cfg_q[g] = c;
    admin_bad_q[g] = 1'b0;
  endfunction

  // Error of an admin list or configuration write, CERR_NONE when it takes
  // effect. Of the copy-back only the part that surely runs is refused here,
  // and a caller decides the rest with copy_may_run.
  function cmd_err_e admin_write_err(int unsigned g);
    if (pending_q[g] || t_now_q < copy_sure_q[g]) return CERR_PENDING;
    return CERR_NONE;
  endfunction

  // The copy-back after a change may still refuse an admin write
  function bit copy_may_run(int unsigned g, longint unsigned t_now, longint unsigned copy_span);
    return applied_time_q[g] != NEVER && t_now < applied_time_q[g] + copy_span;
  endfunction

  // Cycle rule: the epoch's first cycle, from the one in force at t_known,
  // whose end plus extension reaches the change time ends at it.
  protected function void end_epoch(hm_ref_gate_epoch ep, longint unsigned change_time,
                                    longint unsigned t_known);
    longint unsigned cycle;
    longint unsigned reach;
    longint unsigned first;
    ep.has_end = 1'b1;
    ep.end_time = change_time;
    ep.final_start = ep.start;
    if (!ep.run || !ep.cfg.enable) return;

    cycle = ep.cfg.cycle_time;
    reach = cycle + ep.cfg.cycle_ext;
    first = 0;
    if (t_known > ep.start) first = (t_known - ep.start) / cycle;
    if (change_time > ep.start + reach) begin
      longint unsigned k;
      k = ceil_steps(change_time - ep.start - reach, cycle);
      if (k > first) first = k;
    end
    ep.final_start = ep.start + first * cycle;
  endfunction

  protected function void install_change(int unsigned g, longint unsigned t_known);
    hm_ref_gate_epoch next;
    hm_ref_gate_epoch prev;
    longint unsigned  change_time;
    change_time = change_time_q[g];
    next = new(change_time, 1'b1, admin_cfg_q[g], admin_list_q[g]);
    sched[g].change_removed.delete();
    while (sched[g].epochs.size() > 1 && sched[g].epochs[$].start >= change_time) begin
      sched[g].change_removed.push_front(sched[g].epochs.pop_back());
    end
    prev = sched[g].epochs[$];
    end_epoch(prev, change_time, t_known);
    sched[g].epochs.push_back(next);
    sched[g].change_epoch = next;
    sched[g].change_prev = prev;
    take_q[g] = NEVER;
  endfunction

  function cmd_err_e change(int unsigned g, longint unsigned t_accept);
    advance(t_accept);
    if (pending_q[g]) return CERR_PENDING;
    if (cfg_err(admin_cfg_q[g]) != CERR_NONE || admin_bad_q[g]) return CERR_RANGE;
    pending_q[g] = 1'b1;
    kept_q[g] = 1'b0;
    change_time_q[g] = change_time_for(admin_cfg_q[g], t_accept + REF_ALLOW);
    accept_q[g] = t_accept;
    install_change(g, t_accept);
    return CERR_NONE;
  endfunction

  // TAKING THE CHANGE
  // The engine takes the change at its first visit with the change less
  // than 2^17 ns ahead and either at most two other boundaries before it or
  // the boundary just before it less than the append lead ahead. The
  // earliest such time follows from the schedule, and the visit comes
  // within one engine round after it, or two when the lead decides, because
  // the boundaries before the change are then appended one per visit.
  function longint unsigned take_time(int unsigned g);
    longint unsigned change_time;
    longint unsigned first;
    longint unsigned x;
    longint unsigned near;
    longint unsigned last[$];
    if (!pending_q[g]) return NEVER;
    if (take_q[g] != NEVER) return take_q[g];

    change_time = change_time_q[g];
    first = change_time > TAKE_LEAD ? change_time - TAKE_LEAD + 1 : 0;
    if (first < accept_q[g]) first = accept_q[g];
    x = first;
    forever begin
      x = next_boundary(g, x);
      if (x >= change_time) break;
      last.push_back(x);
      if (last.size() > 3) void'(last.pop_front());
    end
    take_q[g] = (last.size() == 3 && last[0] > first) ? last[0] : first;
    take_lead_q[g] = 1'b0;
    if (last.size() > 0) begin
      near = last[last.size()-1] >= lead_ns ? last[last.size()-1] - lead_ns + 1 : 0;
      if (near < first) near = first;
      if (near < take_q[g]) begin
        take_q[g] = near;
        take_lead_q[g] = 1'b1;
      end
    end
    return take_q[g];
  endfunction

  static function bit zero_ended(hm_ref_gate_epoch ep);
    if (ep == null || !ep.run || !ep.cfg.enable) return 1'b0;
    return run_len(ep) < ep.cfg.list_len;
  endfunction

  // Whether the change is taken at t. Within one round after the earliest
  // take (span, 0 for one engine round) either outcome is allowed.
  function take_e take_state(int unsigned g, longint unsigned t, longint unsigned span = 0);
    longint unsigned earliest;
    if (!pending_q[g]) return TAKE_NO;
    if (kept_q[g]) return TAKE_YES;
    if (span == 0) span = round_ns;
    // The visit that finds a zero entry ending the list makes no other step
    if (zero_ended(sched[g].change_prev)) span += round_ns;
    earliest = take_time(g);
    if (take_lead_q[g]) span += round_ns;
    if (t + TAKE_EDGE < earliest) return TAKE_NO;
    if (t > earliest + span + TAKE_EDGE) return TAKE_YES;
    return TAKE_OPEN;
  endfunction

  // Outcome of a cancel at t_now is fixed outside the take window
  function bit cancel_fixed(int unsigned g, longint unsigned t_now, longint unsigned reach);
    return take_state(g, t_now, reach) != TAKE_OPEN;
  endfunction

  // A cancel inside the take window succeeds here. The caller decides
  // from the unit's answer whether to call it at all.
  function cmd_err_e cancel(int unsigned g, longint unsigned t_now);
    if (!pending_q[g]) return CERR_TOO_LATE;
    if (take_state(g, t_now) == TAKE_YES) return CERR_TOO_LATE;
    void'(sched[g].epochs.pop_back());
    sched[g].change_prev.has_end = 1'b0;
    foreach (sched[g].change_removed[i]) sched[g].epochs.push_back(sched[g].change_removed[i]);
    sched[g].change_removed.delete();
    pending_q[g] = 1'b0;
    take_q[g] = NEVER;
    return CERR_NONE;
  endfunction

  protected function void complete(int unsigned g, longint unsigned t_done);
    pending_q[g] = 1'b0;
    oper_bad_q[g] = admin_bad_q[g];
    kept_q[g] = 1'b0;
    oper_valid_q[g] = 1'b1;
    oper_cfg_q[g] = sched[g].change_epoch.cfg;
    oper_list_q[g] = sched[g].change_epoch.list;
    admin_list_q[g] = sched[g].change_epoch.list;
    applied_time_q[g] = t_done;
    take_q[g] = NEVER;
    changes_applied++;
  endfunction

  // Changes whose time has come become operational. The copy-back starts at
  // the visit that completes the change, at the change time or later, and
  // writes its last entry GATE_LIST_LEN visits after that visit at the
  // earliest, so a write served a visit before that is surely refused. A
  // step moves the local time against the visits, so this is kept only for
  // a change completed by the time alone and dropped at the next step.
  function void advance(longint unsigned t_now);
    if (t_now > t_now_q) t_now_q = t_now;
    for (int unsigned g = 0; g < num_gates; g++) begin
      if (pending_q[g] && t_now >= change_time_q[g]) begin
        complete(g, change_time_q[g]);
        copy_sure_q[g] = change_time_q[g] + copy_min_ns;
      end
      while (sched[g].epochs.size() > 2 && sched[g].epochs[1].start + 64'd2_000_000 < t_now) begin
        void'(sched[g].epochs.pop_front());
      end
    end
  endfunction

  // PTP step: hold the admin state up to the first boundary of the
  // operational schedule at or after the reference, then rerun the list.
  // The hold also covers every time before the step, so that a frame
  // decided after the re-sync visit sees it whatever its stamp. A change
  // not yet taken is recomputed from the step reference. A taken change
  // keeps its time, so after a forward step it completes at once.
  function void step(longint unsigned t_local_after);
    longint unsigned t_before;
    t_before = t_now_q;
    step_after_q = t_local_after;
    step_forward_q = t_local_after >= t_before;
    for (int unsigned g = 0; g < num_gates; g++) begin
      take_e state;
      bit taken;
      copy_sure_q[g] = 0;
      state = take_state(g, t_before);
      taken = state == TAKE_YES || (state == TAKE_OPEN && t_before >= take_time(g));
      step_open_q[g] = state == TAKE_OPEN;
      save_snap(g);
      resync_mark(g, t_before, t_local_after, round_ns);
      step_gate(g, t_local_after, taken);
    end
    t_now_q = t_local_after;
  endfunction

  // Keeps the schedule in force for the round in which the re-sync visit
  // can come. A second re-sync inside that round adds its own.
  protected function void resync_mark(int unsigned g, longint unsigned t_now,
                                      longint unsigned t_from, longint unsigned span);
    if (t_now >= resync_by_q[g]) prior_q[g].delete();
    prior_q[g].push_back(copy_sched(sched[g]));
    resync_at_q[g] = t_from;
    resync_by_q[g] = t_from + span + TAKE_EDGE;
  endfunction

  protected function void save_snap(int unsigned g);
    snap[g].oper_valid = oper_valid_q[g];
    snap[g].oper_cfg = oper_cfg_q[g];
    snap[g].oper_list = oper_list_q[g];
    snap[g].admin_list = admin_list_q[g];
    snap[g].pending = pending_q[g];
    snap[g].change_time = change_time_q[g];
    snap[g].accept = accept_q[g];
    snap[g].applied_time = applied_time_q[g];
    snap[g].completed = 1'b0;
    snap[g].kept = kept_q[g];
    if (pending_q[g]) begin
      snap[g].change_cfg  = sched[g].change_epoch.cfg;
      snap[g].change_list = sched[g].change_epoch.list;
    end
  endfunction

  protected function void step_gate(int unsigned g, longint unsigned t_after, bit taken);
    longint unsigned ref_time;
    gate_entry_t empty_list[];
    hm_ref_gate_epoch hold;
    ref_time   = t_after + REF_ALLOW;
    empty_list = new[list_len];
    foreach (empty_list[i]) empty_list[i] = '0;

    if (pending_q[g] && taken && t_after >= change_time_q[g]) begin
      complete(g, t_after);
      snap[g].completed = 1'b1;
    end

    sched[g].epochs.delete();
    hold = new(0, 1'b0, oper_cfg_q[g], empty_list);
    hold.live_admin = !oper_valid_q[g];
    sched[g].epochs.push_back(hold);
    if (oper_valid_q[g]) begin
      hm_ref_gate_epoch resume;
      longint unsigned  first;
      first  = grid_at_or_after(oper_cfg_q[g].base_time, oper_cfg_q[g].cycle_time, ref_time);
      resume = new(first, 1'b1, oper_cfg_q[g], oper_list_q[g]);
      sched[g].epochs.push_back(resume);
    end
    if (pending_q[g]) begin
      if (!taken) begin
        change_time_q[g] = change_time_for(admin_cfg_q[g], ref_time);
        accept_q[g] = t_after;
      end else begin
        kept_q[g] = 1'b1;
      end
      install_change(g, 0);
    end
  endfunction

  // The unit showed whether an open gate had taken its change at the step
  function void resolve_step(int unsigned g, bit taken);
    hm_ref_gate_epoch pending_epoch;
    if (!step_open_q[g]) return;
    if (snap[g].completed) changes_applied--;
    oper_valid_q[g] = snap[g].oper_valid;
    oper_cfg_q[g] = snap[g].oper_cfg;
    oper_list_q[g] = snap[g].oper_list;
    admin_list_q[g] = snap[g].admin_list;
    pending_q[g] = snap[g].pending;
    change_time_q[g] = snap[g].change_time;
    accept_q[g] = snap[g].accept;
    applied_time_q[g] = snap[g].applied_time;
    kept_q[g] = snap[g].kept;
    if (pending_q[g]) begin
      pending_epoch = new(change_time_q[g], 1'b1, snap[g].change_cfg, snap[g].change_list);
      sched[g].change_epoch = pending_epoch;
    end
    step_gate(g, step_after_q, taken);
    step_open_q[g] = 1'b0;
    advance(t_now_q);
  endfunction

  function bit step_open(int unsigned g);
    return step_open_q[g];
  endfunction

  function bit step_forward();
    return step_forward_q;
  endfunction

  function longint unsigned step_old_change(int unsigned g);
    return snap[g].change_time;
  endfunction

  // Operational reads switch to the new configuration once it is taken,
  // and status may lag a completion by one round.
  function bit oper_read_open(int unsigned g);
    if (take_state(g, t_now_q) == TAKE_OPEN) return 1'b1;
    return completion_open(g);
  endfunction

  function bit completion_open(int unsigned g);
    return applied_time_q[g] != NEVER && t_now_q <= applied_time_q[g] + round_ns + TAKE_EDGE;
  endfunction

  // UNCORRECTABLE ERRORS
  // An engine state row or window row that cannot be corrected restarts the
  // gate at the visit that finds it, as a step to t_visit would. When the
  // state row was lost (lost set), a change already taken completes at once.
  // Frames stay open for two rounds, because the rewrite of the window can
  // wait a round for a visit that serves a command and callers give the
  // time the error was planted or seen, up to a round before the visit.
  // A caller that gives the local time of the frame that found a window
  // error can pass the specified rewrite bound as span instead.
  function void restart(int unsigned g, longint unsigned t_visit, bit lost,
                        longint unsigned span = 0);
    bit taken;
    taken = pending_q[g] && take_state(g, t_visit) != TAKE_NO;
    resync_mark(g, t_visit, t_visit, span != 0 ? span : 2 * round_ns);
    if (taken && lost) begin
      complete(g, t_visit);
      taken = 1'b0;
    end
    step_gate(g, t_visit, taken);
    step_open_q[g] = 1'b0;
    window_bad_q[g] = 1'b0;
    advance(t_visit);
  endfunction

  // What a restart at t gives: the take, the first boundary of the resumed
  // schedule and the change time. Empty while the take is open.
  function string restart_key(int unsigned g, longint unsigned t, bit lost);
    take_e take;
    gate_cfg_t cfg;
    bit valid;
    longint unsigned resume;
    longint unsigned chg;
    take = pending_q[g] ? take_state(g, t) : TAKE_NO;
    if (take == TAKE_OPEN) return "";
    cfg = oper_cfg_q[g];
    valid = oper_valid_q[g];
    if (take == TAKE_YES && lost) begin
      cfg = sched[g].change_epoch.cfg;
      valid = 1'b1;
    end
    resume = 0;
    if (valid && cfg.enable) resume = grid_at_or_after(cfg.base_time, cfg.cycle_time, t + REF_ALLOW);
    chg = change_time_q[g];
    if (pending_q[g] && take == TAKE_NO) chg = change_time_for(admin_cfg_q[g], t + REF_ALLOW);
    return $sformatf("%0d %0d %0d", take, resume, chg);
  endfunction

  // A bad octet count restarts at zero. Every count of the gate is
  // cleared, for a test that spoils every slot of the row.
  function void counts_lost(int unsigned g);
    foreach (sched[g].epochs[i]) sched[g].epochs[i].octets.delete();
  endfunction

  function void admin_error(int unsigned g);
    admin_bad_q[g] = 1'b1;
  endfunction

  function void oper_error(int unsigned g);
    oper_bad_q[g] = 1'b1;
  endfunction

  function void window_error(int unsigned g);
    window_bad_q[g] = 1'b1;
  endfunction

  function bit config_bad(int unsigned g);
    return admin_bad_q[g] || oper_bad_q[g];
  endfunction

  // DECISION
  function void decide(int unsigned g, longint unsigned t, int unsigned length, output bit pass,
                       output reason_e reason, output bit ipv_valid, output logic [2:0] ipv,
                       output bit latch_set);
    hm_ref_gate_point_t p;
    hm_ref_gate_epoch ep;
    gate_cfg_t cfg;
    longint unsigned count;

    p = point(g, t);
    ep = sched[g].epochs[epoch_index(g, t)];
    cfg = hold_cfg(g, ep);
    pass = 1'b0;
    reason = REASON_NONE;
    ipv_valid = p.ipv_valid;
    ipv = p.ipv;
    latch_set = 1'b0;

    if (window_bad_q[g] || admin_bad_q[g] || oper_bad_q[g]) begin
      reason = REASON_ECC;
      return;
    end

    if (inv_latch_q[g] || oct_latch_q[g]) begin
      reason = REASON_GATE_LATCH;
      return;
    end

    if (!p.open) begin
      reason = REASON_GATE_CLOSED;
      if (cfg.inv_rx_en) begin
        inv_latch_q[g] = 1'b1;
        latch_set = 1'b1;
      end
      return;
    end

    count = 0;
    if (ep.octets.exists(p.run_start)) count = ep.octets[p.run_start];
    if (p.limited && count + length > p.octet_max) begin
      reason = REASON_OCTETS;
      if (cfg.octets_en) begin
        oct_latch_q[g] = 1'b1;
        latch_set = 1'b1;
      end
      return;
    end

    if (p.limited) ep.octets[p.run_start] = count + length;
    pass = 1'b1;
  endfunction

  static function bit same_state(bit open, bit ipv_valid, logic [2:0] ipv, hm_ref_gate_point_t p);
    return open == p.open && ipv_valid == p.ipv_valid && (!ipv_valid || ipv == p.ipv);
  endfunction

  // Whether every state that schedule s can show is that of p, with no
  // octet maximum
  protected function bit shows_only(int unsigned g, hm_ref_gate_sched s, hm_ref_gate_point_t p);
    gate_cfg_t hold;
    if (p.limited) return 1'b0;
    foreach (s.epochs[i]) begin
      hm_ref_gate_epoch ep;
      ep = s.epochs[i];
      if (!ep.run || !ep.cfg.enable || run_len(ep) == 0) begin
        hold = ep.run && ep.cfg.enable ? ep.cfg : hold_cfg(g, ep);
        if (!same_state(hold.admin_state, hold.admin_ipv_valid, hold.admin_ipv, p)) return 1'b0;
      end else begin
        for (int unsigned k = 0; k < run_len(ep); k++) begin
          if (ep.list[k].octet_max != 0) return 1'b0;
          if (!same_state(ep.list[k].state, ep.list[k].ipv_valid, ep.list[k].ipv, p)) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // A frame of the top level, decided with local time t_local. Before the
  // re-sync visit has surely come the gate may still run a prior schedule,
  // and the frame's outcome is then open unless that schedule can only show
  // the same state. The model gives the outcome after the visit and counts
  // the open frames.
  function void decide_at(int unsigned g, longint unsigned t, longint unsigned t_local,
                          int unsigned length, output bit pass, output reason_e reason,
                          output bit ipv_valid, output logic [2:0] ipv, output bit latch_set);
    hm_ref_gate_point_t p;
    hm_ref_gate_point_t was;
    hm_ref_gate_epoch ep;
    hm_ref_gate_sched prior;
    bit open;

    p = point(g, t);
    if (t_local < resync_by_q[g]) begin
      open = 1'b0;
      for (int k = 0; k < prior_q[g].size(); k++) begin
        if (!shows_only(g, prior_q[g][k], p)) open = 1'b1;
      end
      if (open) open_decisions++;
    end else if (resync_at_q[g] != NEVER) begin
      ep = sched[g].epochs[epoch_index(g, t)];
      prior = prior_q[g][0];
      if (t < resync_at_q[g] && !(ep.run && ep.cfg.enable)) begin
        held_before_q[g]++;
        // Times before the prior schedule's first epoch are not known to it
        if (t >= prior.epochs[0].start) begin
          was = point_in(g, prior, t);
          if (!same_state(was.open, was.ipv_valid, was.ipv, p)) held_changed_q[g]++;
        end
      end
      if (t >= resync_at_q[g] && p.entry >= 0) listed_after_q[g]++;
    end
    if (t + WINDOW_NS < t_local + REACH_NS) aged_q[g]++;
    decide(g, t, length, pass, reason, ipv_valid, ipv, latch_set);
  endfunction

  function longint unsigned resync_at(int unsigned g);
    return resync_at_q[g];
  endfunction

  function longint unsigned resync_by(int unsigned g);
    return resync_by_q[g];
  endfunction

  function void clear_latches(int unsigned g);
    inv_latch_q[g] = 1'b0;
    oct_latch_q[g] = 1'b0;
  endfunction

  // READERS
  function gate_entry_t admin_entry(int unsigned g, int unsigned i);
    return admin_list_q[g][i];
  endfunction

  function gate_entry_t oper_entry(int unsigned g, int unsigned i);
    if (take_state(g, t_now_q) == TAKE_YES) return sched[g].change_epoch.list[i];
    return oper_list_q[g][i];
  endfunction

  // Operational entry before the change was taken
  function gate_entry_t prior_oper_entry(int unsigned g, int unsigned i);
    return oper_list_q[g][i];
  endfunction

  function gate_cfg_t admin_config(int unsigned g);
    return admin_cfg_q[g];
  endfunction

  function gate_cfg_t oper_config(int unsigned g);
    if (take_state(g, t_now_q) == TAKE_YES) return sched[g].change_epoch.cfg;
    return oper_cfg_q[g];
  endfunction

  function gate_cfg_t prior_oper_config(int unsigned g);
    return oper_cfg_q[g];
  endfunction

  function gate_cfg_t taken_config(int unsigned g);
    return pending_q[g] ? sched[g].change_epoch.cfg : oper_cfg_q[g];
  endfunction

  function gate_entry_t taken_entry(int unsigned g, int unsigned i);
    return pending_q[g] ? sched[g].change_epoch.list[i] : oper_list_q[g][i];
  endfunction

  function gate_status_t status(int unsigned g);
    gate_status_t s;
    s = '0;
    s.pending = pending_q[g];
    s.change_known = pending_q[g];
    s.change_time = pending_q[g] ? change_time_q[g] : '0;
    s.inv_rx_latched = inv_latch_q[g];
    s.octets_latched = oct_latch_q[g];
    s.oper_valid = oper_valid_q[g];
    s.oper = oper_config(g);
    return s;
  endfunction

  // Schedule of a gate, for error reports
  function string describe(int unsigned g);
    string text;
    text = $sformatf(
        "gate %0d pending %0b change %0d admin %0b/%0b/%0d oper %0b/%0b/%0d base %0d:",
        g,
        pending_q[g],
        change_time_q[g],
        admin_cfg_q[g].admin_state,
        admin_cfg_q[g].admin_ipv_valid,
        admin_cfg_q[g].admin_ipv,
        oper_cfg_q[g].admin_state,
        oper_cfg_q[g].admin_ipv_valid,
        oper_cfg_q[g].admin_ipv,
        oper_cfg_q[g].base_time
    );
    for (int unsigned i = 0; i < oper_cfg_q[g].list_len; i++) begin
      text = {
        text,
        $sformatf(
            " %0b/%0b/%0d/%0d",
            oper_list_q[g][i].state,
            oper_list_q[g][i].ipv_valid,
            oper_list_q[g][i].ipv,
            oper_list_q[g][i].interval
        )
      };
    end
    foreach (sched[g].epochs[i]) begin
      hm_ref_gate_epoch ep;
      ep = sched[g].epochs[i];
      text = {
        text,
        $sformatf(
            " [start %0d run %0b en %0b cycle %0d ext %0d len %0d",
            ep.start,
            ep.run,
            ep.cfg.enable,
            ep.cfg.cycle_time,
            ep.cfg.cycle_ext,
            ep.cfg.list_len
        )
      };
      if (ep.has_end) text = {text, $sformatf(" final %0d end %0d", ep.final_start, ep.end_time)};
      text = {text, "]"};
    end
    return text;
  endfunction

  function bit pending(int unsigned g);
    return pending_q[g];
  endfunction

  function longint unsigned change_time(int unsigned g);
    return change_time_q[g];
  endfunction

endclass
