// FRAMES IN FLIGHT AT THE RE-SYNC REWRITE
localparam int unsigned INFLIGHT_FIRST = 17;
localparam int unsigned INFLIGHT_COUNT = 2;
localparam int unsigned INFLIGHT_ENTRIES = 3;
localparam longint unsigned INFLIGHT_INTERVAL = 6_000;
localparam longint unsigned INFLIGHT_CYCLE = 18_000;
localparam int unsigned INFLIGHT_OCTET_MAX = 100;
localparam int unsigned INFLIGHT_IPV = 2;  // of entry 0, then one more per entry
localparam int unsigned INFLIGHT_ROUND = GATES > 16 ? GATES : 16;  // cycles between two visits
localparam int unsigned INFLIGHT_LEAD = 40;  // burst cycles before the strobe
localparam int unsigned INFLIGHT_TAIL = INFLIGHT_ROUND + 60;  // burst cycles after it
localparam longint unsigned INFLIGHT_FIRST_STAMP = 100;  // of the frame that fills the run
localparam longint unsigned INFLIGHT_EARLIEST = 150;  // earliest burst stamp in the run
localparam longint unsigned INFLIGHT_AGE = 500;  // burst stamps behind the local time
localparam int unsigned INFLIGHT_AGE_SPREAD = 300;
localparam longint unsigned INFLIGHT_STEP_AT = 2_000;  // burst start in the run
localparam longint unsigned INFLIGHT_RESTART_AT = 1_200;
localparam longint unsigned INFLIGHT_RESTART_CAP = 5_400;  // stamps stay in the run
localparam int unsigned INFLIGHT_STEPS = 8;
localparam int unsigned INFLIGHT_RESTARTS = 4;
localparam longint INFLIGHT_NEAR = 24;  // changeover this close to a limit
localparam longint INFLIGHT_TIGHT = 6;  // widest gap of a located changeover
localparam int unsigned INFLIGHT_RESULT_WAIT = 2_000;

// The strobes of the eight steps fall at eight phases of the engine round,
// 16 cycles apart, so the visits of the gates come early and late after
// them. Only the period is known, the phase is not read from the block.
localparam int unsigned INFLIGHT_PHASE_STRIDE = 48;
localparam int unsigned INFLIGHT_PHASE_FIRST = 7;

typedef struct {
  int unsigned   octets;
  int unsigned   closed;
  int unsigned   passed;
  int unsigned   other;
  int unsigned   changes;  // of reason between frames next in dispatch order
  bit            octets_seen;
  longint signed last_octets;  // dispatch cycle after the origin
  bit            closed_seen;
  longint signed first_closed;
} inflight_tally_t;

bit              inflight_feeding;
bit              inflight_fed;
longint unsigned inflight_run;
longint unsigned inflight_cap;
int unsigned     inflight_sent;
int unsigned     inflight_port;
int unsigned     inflight_gate;
int unsigned     inflight_octets_total;
int unsigned     inflight_closed_total;
int unsigned     inflight_near;
int unsigned     inflight_located;

// SCHEDULE
task automatic inflight_setup();
  gate_cfg_t       cfg;
  longint unsigned last;
  start_block();
  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    stream_setup(INFLIGHT_FIRST + k, 0, filter_cfg(0, 0, INFLIGHT_FIRST + k, -1));
    for (int i = 0; i < INFLIGHT_ENTRIES; i++) begin
      gate_entry_write(INFLIGHT_FIRST + k, i,
                       gate_entry(1, INFLIGHT_IPV + i, INFLIGHT_INTERVAL, INFLIGHT_OCTET_MAX));
    end
  end

  // One grid for both gates, far in the past
  cfg = '0;
  cfg.enable = 1;
  cfg.admin_state = 0;
  cfg.list_len = INFLIGHT_ENTRIES;
  cfg.cycle_time = INFLIGHT_CYCLE;
  cfg.base_time = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + HOLD_CHANGE_LEAD;
  cfg.base_time -= hm_ref_gate::ceil_steps(HOLD_PAST, INFLIGHT_CYCLE) * INFLIGHT_CYCLE;
  for (int k = 0; k < INFLIGHT_COUNT; k++) gate_cfg_write(INFLIGHT_FIRST + k, cfg);
  for (int k = 0; k < INFLIGHT_COUNT; k++) hold_change(INFLIGHT_FIRST + k);

  // Changes complete, copy-back over
  last = 0;
  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    if (model.gate.change_time(INFLIGHT_FIRST + k) > last) begin
      last = model.gate.change_time(INFLIGHT_FIRST + k);
    end
  end
  wait_gate_time(last + HOLD_COPY_SPAN);
  model.gate.advance(ptp_now());
  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    check(!model.gate.pending(INFLIGHT_FIRST + k), $sformatf(
          "gate %0d change still pending", INFLIGHT_FIRST + k));
  end

  inflight_octets_total = 0;
  inflight_closed_total = 0;
  inflight_near = 0;
  inflight_located = 0;
  inflight_port = 0;
  inflight_gate = 0;
endtask

// Entry run starting at run on both gates, open with an octet maximum of 100
task automatic inflight_open_run(longint unsigned run);
  hm_ref_gate_point_t point;
  hm_ref_gate_point_t late;
  int unsigned        entry;
  gate_cfg_t          cfg;
  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    cfg = model.gate.oper_config(INFLIGHT_FIRST + k);
    entry = ((run - cfg.base_time) / INFLIGHT_INTERVAL) % INFLIGHT_ENTRIES;
    point = model.gate.point(INFLIGHT_FIRST + k, run + INFLIGHT_FIRST_STAMP);
    late = model.gate.point(INFLIGHT_FIRST + k, run + INFLIGHT_INTERVAL - 1);
    check(
        point.entry == int'(entry) && point.open && point.run_start == run &&
          point.octet_max == INFLIGHT_OCTET_MAX && point.ipv == INFLIGHT_IPV + entry &&
          late.run_start == run,
        $sformatf(
        "gate %0d: no open run of entry %0d from %0d in the model, entry %0d from %0d",
        INFLIGHT_FIRST + k,
        entry,
        run,
        point.entry,
        point.run_start
        ));
  end

  // 64 octets into the count of the run
  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    send(k, stream_desc(INFLIGHT_FIRST + k, 0), run + INFLIGHT_FIRST_STAMP, 100);
  end
endtask

task automatic inflight_hold_end();
  longint unsigned resume;
  longint unsigned b;
  resume = 0;
  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    b = model.gate.next_boundary(INFLIGHT_FIRST + k, ptp_now());
    if (b > resume) resume = b;
  end
  wait_gate_time(resume + 1_000);
endtask

// BURST
// Both gates in turn, each frame on the next port whose line is free. A
// frame is queued only when its port can offer it in the next cycle, so
// that its stamp stays close to the local time.
task automatic inflight_feed();
  tb_frame_t       frame;
  longint unsigned ts;
  int unsigned     p;
  while (inflight_feeding) begin
    @(negedge clk);
    for (int i = 0; i < NUM_PORTS; i++) begin
      p = (inflight_port + i) % NUM_PORTS;
      if (!inflight_feeding || ports[p].queue.size() != 0 ||
          ports[p].last_offer_ps + ports[p].wire_ps(MIN_FRAME) > now_ps + CYCLE_PS) begin
        continue;
      end
      ts = ptp_now() < inflight_cap ? ptp_now() : inflight_cap;
      ts = ts - INFLIGHT_AGE - $urandom_range(INFLIGHT_AGE_SPREAD);
      if (ts < inflight_run + INFLIGHT_EARLIEST) begin
        fail($sformatf("burst stamp %0d before its run %0d", ts, inflight_run));
      end
      frame.desc = stream_desc(INFLIGHT_FIRST + inflight_gate, 0);
      frame.desc.port = p;
      split_time(ts, frame.desc.ts_sec, frame.desc.ts_ns);
      frame.ts = ts;
      frame.ready_ps = now_ps;
      frame.check_bound = 1;
      ports[p].queue.push_back(frame);
      inflight_sent++;
      inflight_gate = (inflight_gate + 1) % INFLIGHT_COUNT;
      inflight_port = (p + 1) % NUM_PORTS;
    end
  end
  inflight_fed = 1;
endtask

task automatic inflight_burst_begin(longint unsigned run, longint unsigned cap);
  inflight_run = run;
  inflight_cap = cap;
  inflight_sent = 0;
  judged_results.delete();
  for (int k = 0; k < INFLIGHT_COUNT; k++) judged_handles[INFLIGHT_FIRST+k] = 1;
  inflight_feeding = 1;
  inflight_fed = 0;
  fork
    inflight_feed();
  join_none
endtask

task automatic inflight_burst_end();
  int unsigned waited;
  inflight_feeding = 0;
  while (!inflight_fed) @(posedge clk);
  waited = 0;
  while (judged_results.size() < inflight_sent && waited < INFLIGHT_RESULT_WAIT) begin
    @(posedge clk);
    waited++;
  end
  check(judged_results.size() == inflight_sent, $sformatf(
        "%0d results of %0d burst frames", judged_results.size(), inflight_sent));
  judged_handles.delete();
endtask

// JUDGING
// Every burst frame is stamped in a run whose count already holds 64 of
// its 100 octets. Decided before the rewrite it is dropped for its octets,
// decided after it the closed hold drops it.
function automatic string inflight_offset(bit seen, longint signed offset);
  return seen ? $sformatf("%0d", offset) : "none";
endfunction

task automatic inflight_judge(string what, int unsigned round, int unsigned g,
                              longint unsigned origin, longint signed closed_min,
                              longint signed octets_max);
  inflight_tally_t tally;
  desc_t           own;
  tb_expect_t      e;
  result_t         exp;
  reason_e         last;
  reason_e         first;
  longint signed   offset;
  bit              shape;
  bit              near;
  bit              located;
  string           stimulus;

  tally = '{default: 0};
  own   = stream_desc(g, 0);
  first = REASON_NONE;
  last  = REASON_NONE;
  foreach (judged_results[i]) begin
    e = judged_results[i];
    if (e.desc.da != own.da) continue;
    offset = longint'(e.disp_cycle) - longint'(origin);
    stimulus = $sformatf(
        {
          "gate %0d, %s in cycle %0d, round %0d: frame on port %0d dispatched in cycle %0d ",
          "(%0d from it), stamp %0d, T_local %0d"
        },
        g, what, origin, round, e.desc.port, e.disp_cycle, offset,
        e.desc.ts_sec * NS_PER_S + e.desc.ts_ns, e.t_local);

    exp = '0;
    exp.valid = 1;
    exp.port = e.desc.port;
    exp.ipv = e.desc.pcp;
    exp.de = e.desc.dei;
    exp.handle_valid = 1;
    exp.handle = HANDLE_W'(g);
    exp.reason = e.res.reason;
    e.res.valid = 1;
    if (e.res != exp || !(e.res.reason inside {REASON_OCTETS, REASON_GATE_CLOSED})) begin
      if (e.res.pass) tally.passed++;
      else tally.other++;
      fail($sformatf(
           {
             "%s: pass %0d %s IPV %0d DE %0d handle %0d/%0d, expected a drop with REASON_OCTETS ",
             "(decided before the re-sync visit, 64 + 64 > 100) or REASON_GATE_CLOSED (after ",
             "it, the closed hold), IPV %0d DE %0d handle 1/%0d"
           },
           stimulus,
           e.res.pass,
           e.res.reason.name(),
           e.res.ipv,
           e.res.de,
           e.res.handle_valid,
           e.res.handle,
           exp.ipv,
           exp.de,
           g
           ));
    end else if (e.res.reason == REASON_OCTETS) begin
      tally.octets++;
      tally.octets_seen = 1;
      tally.last_octets = offset;
      if (tally.closed_seen) begin
        fail($sformatf("%s: REASON_OCTETS after the first REASON_GATE_CLOSED at %0d", stimulus,
                       tally.first_closed));
      end
      if (offset > octets_max) begin
        fail($sformatf(
             "%s: REASON_OCTETS, expected REASON_GATE_CLOSED from %0d cycles on (decided after the visit)",
             stimulus, octets_max + 1));
      end
    end else begin
      tally.closed++;
      if (!tally.closed_seen) tally.first_closed = offset;
      tally.closed_seen = 1;
      if (offset < closed_min) begin
        fail($sformatf(
             "%s: REASON_GATE_CLOSED, expected REASON_OCTETS up to %0d cycles (decided before the visit)",
             stimulus, closed_min - 1));
      end
    end

    // Reasons in dispatch order, a pass counting as its own
    if (tally.octets + tally.closed + tally.passed + tally.other == 1) first = e.res.reason;
    else if (e.res.reason != last) tally.changes++;
    last = e.res.reason;
  end

  shape = first == REASON_OCTETS && last == REASON_GATE_CLOSED && tally.changes == 1 &&
      tally.passed == 0 && tally.other == 0;
  check(shape, $sformatf(
        {
          "gate %0d, %s in cycle %0d, round %0d: reasons from %s to %s with %0d changes ",
          "(%0d passed, %0d other), expected one change from REASON_OCTETS to REASON_GATE_CLOSED"
        },
        g,
        what,
        origin,
        round,
        first.name(),
        last.name(),
        tally.changes,
        tally.passed,
        tally.other
        ));

  near = shape && (tally.first_closed <= closed_min + INFLIGHT_NEAR ||
                   tally.last_octets >= octets_max - INFLIGHT_NEAR);
  located = shape && tally.first_closed - tally.last_octets <= INFLIGHT_TIGHT;
  inflight_octets_total += tally.octets;
  inflight_closed_total += tally.closed;
  inflight_near += near;
  inflight_located += located;
  $display($sformatf({"MEASURE %s round=%0d gate=%0d octets=%0d closed=%0d passed=%0d other=%0d ",
                      "changes=%0d last_octets=%s first_closed=%s limits=%0d/%0d near=%0d located=%0d"},
                       test_name, round, g, tally.octets, tally.closed, tally.passed, tally.other,
                       tally.changes, inflight_offset(tally.octets_seen, tally.last_octets),
                       inflight_offset(tally.closed_seen, tally.first_closed), closed_min,
                       octets_max, near, located));
endtask

task automatic inflight_totals(bit need_near);
  $display("MEASURE %s octets_total=%0d closed_total=%0d near_limit=%0d located=%0d", test_name,
           inflight_octets_total, inflight_closed_total, inflight_near, inflight_located);
  check(inflight_octets_total > 0 && inflight_closed_total > 0, $sformatf(
        "burst frames saw %0d octet drops and %0d closed drops, expected both",
        inflight_octets_total,
        inflight_closed_total
        ));
  check(inflight_located > 0, $sformatf(
        "no changeover with at most %0d cycles between its last REASON_OCTETS and first REASON_GATE_CLOSED",
        INFLIGHT_TIGHT));
  if (need_near) begin
    check(inflight_near > 0, $sformatf("no changeover within %0d cycles of a limit",
                                       INFLIGHT_NEAR));
  end
  for (int f = INFLIGHT_FIRST; f < INFLIGHT_FIRST + INFLIGHT_COUNT; f++) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, f * 8 + c);
  end
endtask

// STEP
// Frames stamped before the step and dispatched from before the strobe to
// well past the last possible rewrite. With the strobe in cycle n, the first
// REASON_GATE_CLOSED comes no earlier than n - 6 and the last REASON_OCTETS
// no later than n + max(GATES, 16) - 8.
task automatic inflight_step_round(int unsigned round, longint signed delta);
  longint unsigned run;
  longint unsigned strobe;
  longint unsigned local_before;
  int unsigned     phase;

  model.gate.advance(ptp_now());
  run = model.gate.next_boundary(INFLIGHT_FIRST, ptp_now() + 300);
  inflight_open_run(run);
  wait_gate_time(run + INFLIGHT_STEP_AT);

  // Strobe cycle at this round's phase
  @(negedge clk);
  phase  = (round * INFLIGHT_PHASE_STRIDE + INFLIGHT_PHASE_FIRST) % INFLIGHT_ROUND;
  strobe = cycle + INFLIGHT_LEAD + 2;
  strobe += (phase + INFLIGHT_ROUND - strobe % INFLIGHT_ROUND) % INFLIGHT_ROUND;

  while (cycle < strobe - INFLIGHT_LEAD) @(negedge clk);
  inflight_burst_begin(run, hm_ref_gate::NEVER);
  while (cycle < strobe - 1) @(negedge clk);
  local_before = ptp_now();
  inflight_cap = local_before;
  step_request = delta;
  while (cycle < strobe + INFLIGHT_TAIL) @(negedge clk);
  inflight_burst_end();
  check(last_step_cycle == strobe, $sformatf(
        "round %0d: strobe in cycle %0d, expected %0d", round, last_step_cycle, strobe));
  $display("round %0d: step by %0d ns, strobe in cycle %0d (phase %0d), local time %0d, run from %0d",
           round, delta, strobe, phase, local_before, run);

  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    inflight_judge("strobe", round, INFLIGHT_FIRST + k, strobe, -6, INFLIGHT_ROUND - 8);
  end
  judged_results.delete();
  inflight_hold_end();
endtask

task automatic test_gate_step_inflight();
  longint signed steps[INFLIGHT_STEPS] = '{300, -400, 550, -250, 420, -600, 180, -350};
  inflight_setup();
  foreach (steps[i]) inflight_step_round(i, steps[i]);
  inflight_totals(1);
endtask

// RESTART
// The engine state row of each gate is spoiled right after its visit, so
// the next visit, within a round, restarts the gate. Its rewrite is taken to
// come within 24 cycles of that visit, the margin given for a bad window
// row, so the frames of a gate change over between 16 cycles before the
// error and max(GATES, 16) + 8 cycles after it.
function automatic bit inflight_stable(longint unsigned t, longint unsigned span);
  string key;
  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    key = model.gate.restart_key(INFLIGHT_FIRST + k, t, 1);
    if (key == "" || key != model.gate.restart_key(INFLIGHT_FIRST + k, t + span, 1)) return 0;
  end
  return 1;
endfunction

task automatic inflight_restart_round(int unsigned round);
  longint unsigned run;
  longint unsigned span;
  longint unsigned planted[INFLIGHT_COUNT];
  logic     [31:0] value;
  bit              ok;
  int unsigned     tries;

  // A run in which a restart at any visit resumes the same way
  model.gate.advance(ptp_now());
  span = 3 * model.gate.round_ns + 2_000;
  run  = model.gate.next_boundary(INFLIGHT_FIRST, ptp_now() + 300);
  tries = 0;
  while (!inflight_stable(run + INFLIGHT_RESTART_AT, span) && tries < 6) begin
    run = model.gate.next_boundary(INFLIGHT_FIRST, run);
    tries++;
  end
  check(tries < 6, $sformatf("round %0d: no run where the restart is fixed", round));
  wait_gate_time(run - 2_000);
  ecc_counts(corr_seen, uncorr_seen);
  reg_write(REG_INT_STATUS, ECC_IRQ_BITS);
  inflight_open_run(run);
  wait_gate_time(run + INFLIGHT_RESTART_AT);

  // Errors under the burst
  inflight_burst_begin(run, run + INFLIGHT_RESTART_CAP);
  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    gate_ram_flip(TBL_GATE_ENG, INFLIGHT_FIRST + k, 2);
    planted[k] = cycle;
    model.gate.restart(INFLIGHT_FIRST + k, ptp_now(), 1);
  end
  while (cycle < planted[INFLIGHT_COUNT-1] + INFLIGHT_TAIL) @(negedge clk);
  inflight_burst_end();
  $display("round %0d: engine state rows spoiled in cycles %0d and %0d, run from %0d", round,
           planted[0], planted[1], run);

  for (int k = 0; k < INFLIGHT_COUNT; k++) begin
    inflight_judge("engine state error", round, INFLIGHT_FIRST + k, planted[k], -16,
                   INFLIGHT_ROUND + 7);
  end
  judged_results.delete();

  // One report per row
  ecc_expect(0, INFLIGHT_COUNT, $sformatf("round %0d", round));
  reg_read(REG_ECC_LAST, value);
  ok = value[31] && !value[30] && value[20:16] == TBL_GATE_ENG &&
      value[15:0] >= INFLIGHT_FIRST && value[15:0] < INFLIGHT_FIRST + INFLIGHT_COUNT;
  check(ok, $sformatf("round %0d: ECC_LAST 0x%08h, expected uncorrectable in TBL_GATE_ENG[%0d to %0d]",
                      round, value, INFLIGHT_FIRST, INFLIGHT_FIRST + INFLIGHT_COUNT - 1));
  irq_expect(0, 1, $sformatf("round %0d", round));
  inflight_hold_end();
endtask

task automatic test_gate_restart_inflight();
  inflight_setup();
  reg_write(REG_INT_ENABLE, ECC_IRQ_BITS);
  for (int i = 0; i < INFLIGHT_RESTARTS; i++) inflight_restart_round(i);
  inflight_totals(0);
endtask
