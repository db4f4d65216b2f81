// GATE CHANGE AND STEP UNDER CHURN ON NEIGHBOURING GATES
// The host changes and cancels gates visited up to 34 cycles before a
// target, one change and one cancel per engine round, so that a divider job
// of a neighbour runs at nearly every visit of the target. Cases 0 and 1
// issue CMD_CHANGE on the target under the churn and case 2 steps the time.
localparam int unsigned CHURN_CASES = 3;
localparam int unsigned CHURN_STEP_CASE = 2;
localparam int unsigned CHURN_MAX = 7;  // neighbours of one target
localparam int unsigned CHURN_TARGET[CHURN_CASES] = '{64, 100, 20};
localparam int unsigned CHURN_COUNT[CHURN_CASES] = '{5, 7, 7};
localparam int unsigned CHURN_ROUND = GATES > 16 ? GATES : 16;
localparam longint unsigned CHURN_ROUND_PS = CHURN_ROUND * CYCLE_PS;
localparam longint unsigned CHURN_REF = 64'd1 << GATE_REF_ALLOW_LOG2;

// A neighbour visited at most this many cycles before the target is in the
// early group, and the host serves at most one early and one late command
// per round, because it needs 25 cycles from one answer to the visit that
// serves its next command
localparam int CHURN_EARLY_LAST = -26;
localparam int CHURN_GAP_MIN = 25;
localparam int CHURN_JOB_CYCLES = 36;
localparam longint unsigned CHURN_ISSUE_LEAD = 10;  // cycles after the visit before the planned one

// A change is cancelled at most 60 rounds (80 us) after it was issued, well
// before its earliest take 2^17 ns ahead of its change time
localparam int unsigned CHURN_AGE = 60;

// Target commands in rounds 4 and 4 + CHURN_READ_ROUNDS, the read about
// 12 us before the reference time
localparam int unsigned CHURN_WARM_ROUNDS = 4;
localparam longint unsigned CHURN_READ_AHEAD = 12_000;
localparam int unsigned CHURN_READ_ROUNDS = int'(
    (CHURN_REF - CHURN_READ_AHEAD) * PS_PER_NS / CHURN_ROUND_PS);
localparam int unsigned CHURN_LEAD_ROUNDS = 2;  // deeper queue before a target command

// Old schedule of the change targets, two entries in 16 us
localparam longint unsigned CHURN_OLD_CYCLE = 16_000;
localparam longint unsigned CHURN_OLD_INTERVAL = 8_000;

// New list of the change targets: open IPV 4, closed, open IPV 6 in 40 us,
// with C planned 20 us after the reference time
localparam longint unsigned CHURN_NEW_CYCLE = 40_000;
localparam int unsigned CHURN_NEW_ENTRIES = 3;
localparam longint unsigned CHURN_NEW_INTERVAL[CHURN_NEW_ENTRIES] = '{10_000, 10_000, 20_000};
localparam bit CHURN_NEW_OPEN[CHURN_NEW_ENTRIES] = '{1, 0, 1};
localparam int CHURN_NEW_IPV[CHURN_NEW_ENTRIES] = '{4, -1, 6};
localparam longint unsigned CHURN_C_AFTER_REF = 20_000;
localparam longint unsigned CHURN_PAST = 40_000 * 64'd1_000;  // admin base times this far back

// Step target: closed hold, four entries of 4 us in 16 us
localparam longint unsigned CHURN_STEP_CYCLE = 16_000;
localparam longint unsigned CHURN_STEP_INTERVAL = 4_000;
localparam int unsigned CHURN_STEP_ENTRIES = 4;
localparam bit CHURN_STEP_OPEN[CHURN_STEP_ENTRIES] = '{1, 0, 1, 1};
localparam int CHURN_STEP_IPV[CHURN_STEP_ENTRIES] = '{1, -1, 3, 4};
localparam int unsigned CHURN_STEP_ROUND = 16;
localparam longint signed CHURN_STEP_DELTA = -3_000;

// Frames from 20 us before the reference time (or the end of the re-sync
// round) to 50 us after C (or B), the churn up to 30 us after it
localparam longint unsigned CHURN_FRAMES_BEFORE = 20_000;
localparam longint unsigned CHURN_FRAMES_AFTER = 50_000;
localparam longint unsigned CHURN_RUN_AFTER = 30_000;
localparam int unsigned CHURN_FRAME_CYCLES = 40;
localparam int unsigned CHURN_PORT = 0;
localparam int unsigned CHURN_PRINT_LIMIT = 8;

// Setup change of every target, and its copy-back. At most four boundaries
// per 16 us take a third of the visits, so the 65 visits of a copy-back end
// within 100 visits (133 us).
localparam longint unsigned CHURN_SETUP = 50_000;
localparam longint unsigned CHURN_COPY_SPAN = 200_000;

localparam int unsigned CHURN_CHANGE_BOUND = GATES + 16;
localparam int unsigned CHURN_IRQ_WATCH = 4 * CHURN_CHANGE_BOUND;

typedef enum int unsigned {
  CHURN_IDLE,
  CHURN_QUEUED,
  CHURN_KNOWN
} churn_state_e;

// CASE STATE
int unsigned churn_case;
int unsigned churn_target;
int unsigned churn_gate[CHURN_MAX];
int churn_offset[CHURN_MAX];
int churn_since[CHURN_MAX];  // round of the pending change, -1 without one
int churn_change_round;  // -1 when the target takes no command
int churn_read_round;

// The host cannot see which neighbour holds the divider, so the plan keeps
// two views: jobs start only in visits without a write, change or cancel
// (view 0), or also in the visit that serves the change (view 1)
churn_state_e churn_view[2][CHURN_MAX];
int churn_started[2][CHURN_MAX];

bit churn_stop;
bit churn_done;
bit churn_requeue;
int unsigned churn_round_now;
longint signed churn_base;  // answer cycle of the target's visit in round 0

// Target commands
bit churn_change_done;
longint unsigned churn_change_local;  // local time at the gate
longint unsigned churn_ref;
longint unsigned churn_change;  // C
longint unsigned churn_read_local;
gate_status_t churn_read_status;
bit churn_read_done;

// Churn counts
int unsigned churn_changes;
int unsigned churn_cancels;
int unsigned churn_aged;
int unsigned churn_off_plan;
int unsigned churn_refused;
int unsigned churn_age_max;
int unsigned churn_gap_min;

// Schedules of the targets
longint unsigned churn_old_base[CHURN_CASES];
longint unsigned churn_new_base;
longint unsigned churn_step_base;
longint unsigned churn_step_after;  // local time after the step
longint unsigned churn_end;  // B

// Frames
bit churn_watching;
bit churn_judging;
bit churn_frames_done;
int unsigned churn_seen[2];  // before and from C or B
int unsigned churn_boundary_seen;
int unsigned churn_wrong;
int unsigned churn_model_differs;
int unsigned churn_printed;
int churn_irq_rise;
bit churn_irq_early;
longint unsigned churn_c_cycle;

function automatic int churn_offset_of(int unsigned c, int unsigned k);
  int narrow[5] = '{-33, -32, -6, -4, -2};
  int wide[7] = '{-34, -33, -32, -6, -5, -4, -3};
  return c == 0 ? narrow[k] : wide[k];
endfunction

function automatic bit churn_early(int unsigned k);
  return churn_offset[k] <= CHURN_EARLY_LAST;
endfunction

function automatic longint signed churn_answer(int unsigned n, int offset);
  return churn_base + longint'(n) * longint'(CHURN_ROUND) + longint'(offset);
endfunction

function automatic string churn_rel(longint unsigned t, longint unsigned mark, string name);
  if (t >= mark) return $sformatf("%s+%0d", name, t - mark);
  return $sformatf("%s-%0d", name, mark - t);
endfunction

// Against C or B
function automatic string churn_at(longint unsigned t);
  if (churn_case == CHURN_STEP_CASE) return churn_rel(t, churn_end, "B");
  return churn_rel(t, churn_change, "C");
endfunction

// Against the reference time of the change or the step
function automatic string churn_from_ref(longint unsigned t);
  if (churn_case == CHURN_STEP_CASE) return churn_rel(t, churn_step_after + CHURN_REF, "ref");
  return churn_rel(t, churn_ref, "ref");
endfunction

// EXPECTED STATE
// Open and IPV (-1 for the frame's PCP) of the target at t, and whether t
// lies at or after C (or B)
function automatic void churn_rule(longint unsigned t, output bit open, output int ipv,
                                   output bit after);
  longint unsigned offset;
  longint unsigned start;
  if (churn_case == CHURN_STEP_CASE) begin
    after = t >= churn_end;
    if (!after) begin
      open = 0;
      ipv  = -1;
      return;
    end
    offset = ((t - churn_end) % CHURN_STEP_CYCLE) / CHURN_STEP_INTERVAL;
    open = CHURN_STEP_OPEN[offset];
    ipv = CHURN_STEP_IPV[offset];
    return;
  end
  after = t >= churn_change;
  if (!after) begin
    offset = (t - churn_old_base[churn_case]) % CHURN_OLD_CYCLE;
    open = offset < CHURN_OLD_INTERVAL;
    ipv = open ? 1 : -1;
    return;
  end
  offset = (t - churn_change) % CHURN_NEW_CYCLE;
  start  = 0;
  for (int i = 0; i < CHURN_NEW_ENTRIES; i++) begin
    if (offset < start + CHURN_NEW_INTERVAL[i]) begin
      open = CHURN_NEW_OPEN[i];
      ipv  = CHURN_NEW_IPV[i];
      return;
    end
    start += CHURN_NEW_INTERVAL[i];
  end
endfunction

// Boundaries of the rule after t
function automatic longint unsigned churn_next(longint unsigned t);
  longint unsigned next;
  longint unsigned start;
  longint unsigned cycle_start;
  if (churn_case == CHURN_STEP_CASE) begin
    if (t < churn_end) return churn_end;
    return t + CHURN_STEP_INTERVAL - (t - churn_end) % CHURN_STEP_INTERVAL;
  end
  if (t < churn_change) begin
    next = t + CHURN_OLD_INTERVAL - (t - churn_old_base[churn_case]) % CHURN_OLD_INTERVAL;
    return next < churn_change ? next : churn_change;
  end
  cycle_start = t - (t - churn_change) % CHURN_NEW_CYCLE;
  start = cycle_start;
  for (int i = 0; i < CHURN_NEW_ENTRIES; i++) begin
    start += CHURN_NEW_INTERVAL[i];
    if (start > t) return start;
  end
  return cycle_start + CHURN_NEW_CYCLE;
endfunction

// FRAMES
task automatic churn_send(longint unsigned ts);
  tb_frame_t frame;
  frame.desc = stream_desc(churn_target, 1);
  frame.desc.port = CHURN_PORT;
  split_time(ts, frame.desc.ts_sec, frame.desc.ts_ns);
  frame.ts = ts;
  frame.ready_ps = now_ps;
  frame.check_bound = 1;
  ports[CHURN_PORT].queue.push_back(frame);
endtask

// One frame every 40 cycles stamped at the local time, and frames 1 ns
// before and at every boundary of the rule, each sent once the local time
// reaches its stamp
task automatic churn_frames(longint unsigned first, longint unsigned last);
  longint unsigned probe;
  longint unsigned next;
  wait_gate_time(first);
  probe = churn_next(first);
  next  = cycle;
  while (ptp_now() < last) begin
    @(negedge clk);
    if (cycle >= next) begin
      churn_send(ptp_now());
      next = cycle + CHURN_FRAME_CYCLES;
    end
    if (ptp_now() >= probe) begin
      churn_send(probe - 1);
      churn_send(probe);
      probe = churn_next(probe);
    end
  end
  churn_frames_done = 1;
endtask

// Each result of the target against the rule, from the RTL and from the
// model, which the scoreboard also compares
function automatic void churn_result(tb_expect_t entry);
  longint unsigned       ts;
  bit                    open;
  int                    ipv_rule;
  bit                    after;
  reason_e               reason;
  logic            [2:0] ipv;
  bit                    model_ok;
  bit                    rtl_ok;
  longint unsigned       mark;
  string                 text;
  if (!churn_judging || !entry.res.handle_valid || entry.res.handle != churn_target) return;
  ts = hm_ref_psfp::linearize(entry.desc.ts_sec, entry.desc.ts_ns);
  churn_rule(ts, open, ipv_rule, after);
  reason = open ? REASON_NONE : REASON_GATE_CLOSED;
  ipv = open && ipv_rule >= 0 ? 3'(ipv_rule) : entry.desc.pcp;
  mark = churn_case == CHURN_STEP_CASE ? churn_end : churn_change;

  model_ok = entry.res.pass == open && entry.res.reason == reason && entry.res.ipv == ipv;
  if (!model_ok) churn_model_differs++;
  check(model_ok, $sformatf(
        "case %0d gate %0d stamped %s: the model gives pass %0d %s IPV %0d, the rule %0d IPV %0d",
        churn_case,
        churn_target,
        churn_at(ts),
        entry.res.pass,
        entry.res.reason.name(),
        entry.res.ipv,
        open,
        ipv
        ));

  rtl_ok = res_pass == open && res_reason == reason && res_ipv == ipv;
  text = $sformatf(
      "case %0d gate %0d stamped %s (%s): pass %0d %s IPV %0d, expected pass %0d %s IPV %0d",
      churn_case,
      churn_target,
      churn_at(ts),
      churn_from_ref(ts),
      res_pass,
      res_reason.name(),
      res_ipv,
      open,
      reason.name(),
      ipv
  );
  check(rtl_ok, text);
  if (!rtl_ok) begin
    churn_wrong++;
    if (churn_printed < CHURN_PRINT_LIMIT) begin
      churn_printed++;
      $display("CASE %s %s", test_name, text);
    end
    return;
  end
  churn_seen[after]++;
  if (ts == mark) churn_boundary_seen++;
endfunction

// At the falling edge, the result that the scoreboard takes at the next edge
task automatic churn_watch();
  int leaving;
  while (churn_watching) begin
    @(negedge clk);
    leaving = leaving_entry();
    if (leaving >= 0) churn_result(expected[leaving]);
  end
endtask

task automatic churn_irq_watch();
  churn_irq_rise  = -1;
  churn_irq_early = 0;
  churn_c_cycle   = 0;
  while (churn_c_cycle == 0 || cycle < churn_c_cycle + CHURN_IRQ_WATCH) begin
    @(negedge clk);
    if (churn_c_cycle == 0 && ptp_now() >= churn_change) churn_c_cycle = cycle;
    if (irq === 1'b1 && churn_irq_rise < 0 && !churn_irq_early) begin
      if (churn_c_cycle == 0) churn_irq_early = 1;
      else churn_irq_rise = int'(cycle - churn_c_cycle);
    end
  end
endtask

// PLAN
function automatic int unsigned churn_queued();
  int unsigned count[2];
  for (int w = 0; w < 2; w++) begin
    count[w] = 0;
    for (int k = 0; k < CHURN_COUNT[churn_case]; k++) count[w] += churn_view[w][k] == CHURN_QUEUED;
  end
  return count[0] < count[1] ? count[0] : count[1];
endfunction

// One command for the early or the late group: a change that has grown
// old is cancelled first, then a change is issued while fewer than
// threshold changes wait for the divider in either view, else a change
// that both views have started in an earlier round is cancelled
function automatic void churn_pick(int unsigned n, bit early, int unsigned threshold,
                                   inout int unsigned queued, output int pick, output cmd_op_e op);
  int aged;
  int idle;
  int known;
  pick  = -1;
  op    = CMD_READ;
  aged  = -1;
  idle  = -1;
  known = -1;
  for (int k = 0; k < CHURN_COUNT[churn_case]; k++) begin
    if (churn_early(k) != early) continue;
    if (churn_since[k] < 0) begin
      if (idle < 0 || churn_offset[k] > churn_offset[idle]) idle = k;
      continue;
    end
    if (churn_stop || n - churn_since[k] >= CHURN_AGE) begin
      if (aged < 0 || churn_since[k] < churn_since[aged]) aged = k;
    end
    if (churn_view[0][k] == CHURN_KNOWN && churn_view[1][k] == CHURN_KNOWN &&
        churn_started[0][k] < n && churn_started[1][k] < n) begin
      if (known < 0 || churn_since[k] < churn_since[known]) known = k;
    end
  end
  if (aged >= 0) begin
    pick = aged;
    op   = CMD_CANCEL;
    if (!churn_stop) churn_aged++;
  end else if (churn_stop) begin
    return;
  end else if (idle >= 0 && (queued < threshold || known < 0)) begin
    pick = idle;
    op   = CMD_CHANGE;
    queued++;
  end else if (known >= 0) begin
    pick = known;
    op   = CMD_CANCEL;
  end
endfunction

// The visits of one round in order, in both views
function automatic void churn_views_step(int unsigned n, cmd_op_e ops[CHURN_MAX]);
  int busy;
  for (int w = 0; w < 2; w++) begin
    busy = -int'(CHURN_ROUND);
    for (int k = 0; k < CHURN_COUNT[churn_case]; k++) begin
      if (ops[k] == CMD_CANCEL) begin
        churn_view[w][k] = CHURN_IDLE;
      end else if (ops[k] == CMD_CHANGE) begin
        churn_view[w][k] = CHURN_QUEUED;
        if (w == 1 && churn_offset[k] >= busy) begin
          churn_view[w][k] = CHURN_KNOWN;
          churn_started[w][k] = n;
          busy = churn_offset[k] + CHURN_JOB_CYCLES;
        end
      end else if (churn_view[w][k] == CHURN_QUEUED && churn_offset[k] >= busy) begin
        churn_view[w][k] = CHURN_KNOWN;
        churn_started[w][k] = n;
        busy = churn_offset[k] + CHURN_JOB_CYCLES;
      end
    end
  end
endfunction

// COMMANDS
// A command is issued once the visit before the planned one has passed,
// and must be answered exactly in the planned visit. The first one sets
// the plan.
task automatic churn_issue(int unsigned n, int unsigned k, cmd_op_e op, ref longint unsigned last);
  cmd_err_e                   err;
  logic          [DATA_W-1:0] rdata;
  longint signed              planned;
  planned = churn_answer(n, churn_offset[k]);
  if (churn_changes + churn_cancels > 0) begin
    while (longint'(cycle) + longint'(CHURN_ROUND) < planned + longint'(CHURN_ISSUE_LEAD)) begin
      @(negedge clk);
    end
  end
  host_cmd(op, TBL_GATE_CFG, churn_gate[k], '0, 0, err, rdata);
  if (churn_changes + churn_cancels == 0) begin
    churn_base = longint'(cycle) - churn_offset[k];
    planned = longint'(cycle);
  end
  if (op == CMD_CHANGE) begin
    churn_changes++;
    churn_since[k] = n;
  end else begin
    churn_cancels++;
    if (n - churn_since[k] > churn_age_max) churn_age_max = n - churn_since[k];
    churn_since[k] = -1;
  end
  if (err != CERR_NONE) churn_refused++;
  check(err == CERR_NONE, $sformatf(
        "case %0d round %0d: %s of neighbour %0d refused with %s",
        churn_case,
        n,
        op.name(),
        churn_gate[k],
        err.name()
        ));
  if (longint'(cycle) != planned) churn_off_plan++;
  check(longint'(cycle) == planned, $sformatf(
        "case %0d round %0d: %s of neighbour %0d answered in cycle %0d, planned %0d",
        churn_case,
        n,
        op.name(),
        churn_gate[k],
        cycle,
        planned
        ));
  if (last != 0 && int'(planned - longint'(last)) < churn_gap_min) begin
    churn_gap_min = int'(planned - longint'(last));
  end
  last = longint'(planned);
endtask

task automatic churn_target_change(int unsigned n);
  cmd_err_e                   err;
  logic          [DATA_W-1:0] rdata;
  longint signed              planned;
  planned = churn_answer(n, 0);
  while (longint'(cycle) + longint'(CHURN_ROUND) < planned + longint'(CHURN_ISSUE_LEAD)) begin
    @(negedge clk);
  end
  host_cmd(CMD_CHANGE, TBL_GATE_CFG, churn_target, '0, 0, err, rdata);
  churn_change_local = cmd_ref_local;
  check(err == CERR_NONE, $sformatf(
        "case %0d: CMD_CHANGE of gate %0d refused with %s", churn_case, churn_target, err.name()));
  check(longint'(cycle) == planned, $sformatf(
        "case %0d: CMD_CHANGE of gate %0d answered in cycle %0d, planned %0d",
        churn_case,
        churn_target,
        cycle,
        planned
        ));
  churn_change_done = 1;
endtask

// The read loads more data words after the answer, so it must only end
// before the next visit of the target
task automatic churn_target_read(int unsigned n);
  logic          [DATA_W-1:0] rdata;
  longint signed              planned;
  planned = churn_answer(n, 0);
  while (longint'(cycle) + longint'(CHURN_ROUND) < planned + longint'(CHURN_ISSUE_LEAD)) begin
    @(negedge clk);
  end
  table_read(TBL_GATE_ST, churn_target, $bits(gate_status_t), rdata);
  churn_read_local  = ptp_now();
  churn_read_status = rdata[$bits(gate_status_t)-1:0];
  check(longint'(cycle) >= planned && longint'(cycle) < planned + longint'(CHURN_ROUND / 2),
        $sformatf(
        "case %0d: status read of gate %0d ended in cycle %0d, planned from %0d",
        churn_case,
        churn_target,
        cycle,
        planned
        ));
  churn_read_done = 1;
endtask

// CHURN
task automatic churn_run();
  int unsigned     n;
  int unsigned     queued;
  int unsigned     threshold;
  bit              target_round;
  bit              pending;
  int              early_pick;
  int              late_pick;
  cmd_op_e         early_op;
  cmd_op_e         late_op;
  cmd_op_e         ops          [CHURN_MAX];
  longint unsigned last;
  n = 0;
  last = 0;
  forever begin
    pending = 0;
    for (int k = 0; k < CHURN_COUNT[churn_case]; k++) pending |= churn_since[k] >= 0;
    if (churn_stop && !pending) break;
    churn_round_now = n;

    // A step gives every pending change back to the divider
    if (churn_requeue) begin
      churn_requeue = 0;
      for (int w = 0; w < 2; w++) begin
        for (int k = 0; k < CHURN_COUNT[churn_case]; k++) begin
          if (churn_view[w][k] != CHURN_IDLE) churn_view[w][k] = CHURN_QUEUED;
        end
      end
    end

    // Plan
    target_round = int'(n) == churn_change_round || int'(n) == churn_read_round;
    threshold = 1;
    if (n > CHURN_WARM_ROUNDS && churn_read_round >= int'(n) &&
        churn_read_round <= int'(n + CHURN_LEAD_ROUNDS)) begin
      threshold = 2;
    end
    queued = churn_queued();
    churn_pick(n, 1, threshold, queued, early_pick, early_op);
    late_pick = -1;
    late_op   = CMD_READ;
    if (!target_round) churn_pick(n, 0, threshold, queued, late_pick, late_op);

    // Commands in visit order
    foreach (ops[k]) ops[k] = CMD_READ;
    if (early_pick >= 0) begin
      churn_issue(n, early_pick, early_op, last);
      ops[early_pick] = early_op;
    end
    if (late_pick >= 0) begin
      churn_issue(n, late_pick, late_op, last);
      ops[late_pick] = late_op;
    end
    if (int'(n) == churn_change_round) churn_target_change(n);
    if (int'(n) == churn_read_round) churn_target_read(n);
    churn_views_step(n, ops);

    // On to the next round once the target's visit of this one has passed
    if (churn_changes + churn_cancels > 0) begin
      while (longint'(cycle) < churn_answer(n, 0)) @(negedge clk);
    end
    n++;
  end
  churn_done = 1;
endtask

task automatic churn_start(int unsigned c, int change_round, int read_round);
  churn_case   = c;
  churn_target = CHURN_TARGET[c];
  for (int k = 0; k < CHURN_MAX; k++) begin
    churn_offset[k] = k < CHURN_COUNT[c] ? churn_offset_of(c, k) : 0;
    churn_gate[k]   = (churn_target + CHURN_ROUND + churn_offset[k]) % CHURN_ROUND;
    churn_since[k]  = -1;
    for (int w = 0; w < 2; w++) begin
      churn_view[w][k] = CHURN_IDLE;
      churn_started[w][k] = 0;
    end
  end
  churn_change_round = change_round;
  churn_read_round = read_round;
  churn_stop = 0;
  churn_done = 0;
  churn_requeue = 0;
  churn_round_now = 0;
  churn_base = 0;
  churn_change_done = 0;
  churn_read_done = 0;
  churn_changes = 0;
  churn_cancels = 0;
  churn_aged = 0;
  churn_off_plan = 0;
  churn_refused = 0;
  churn_age_max = 0;
  churn_gap_min = CHURN_ROUND;
  churn_seen = '{0, 0};
  churn_boundary_seen = 0;
  churn_wrong = 0;
  churn_model_differs = 0;
  churn_printed = 0;
  churn_frames_done = 0;
  fork
    churn_run();
  join_none
endtask

task automatic churn_finish();
  while (!churn_done) @(posedge clk);
  while (!churn_frames_done) @(posedge clk);
  drain();
  churn_judging = 0;
  check(churn_gap_min >= CHURN_GAP_MIN, $sformatf(
        "case %0d: two churn commands planned %0d cycles apart", churn_case, churn_gap_min));
  check(churn_changes >= churn_round_now / 2 && churn_cancels == churn_changes, $sformatf(
        "case %0d: %0d changes and %0d cancels in %0d rounds",
        churn_case,
        churn_changes,
        churn_cancels,
        churn_round_now
        ));
  check(churn_seen[0] > 0 && churn_seen[1] > 0 && churn_boundary_seen > 0, $sformatf(
        "case %0d: frames before %0d, after %0d, at the boundary %0d",
        churn_case,
        churn_seen[0],
        churn_seen[1],
        churn_boundary_seen
        ));
endtask

// CHANGE UNDER CHURN
task automatic churn_change_case(int unsigned c);
  gate_cfg_t       cfg;
  longint unsigned predicted;
  longint unsigned spec_change;
  bit              read_ok;
  string           read_text;
  int unsigned     g;
  g = CHURN_TARGET[c];

  // New list and configuration, the base time far back and C planned 20 us
  // after the reference time of a change in round 4
  for (int i = 0; i < CHURN_NEW_ENTRIES; i++) begin
    gate_entry_write(g, i, gate_entry(CHURN_NEW_OPEN[i], CHURN_NEW_IPV[i], CHURN_NEW_INTERVAL[i],
                                      0));
  end
  predicted = ptp_now() + (CHURN_WARM_ROUNDS + 3) * CHURN_ROUND_PS / PS_PER_NS + CHURN_REF;
  cfg = '0;
  cfg.enable = 1;
  cfg.list_len = CHURN_NEW_ENTRIES;
  cfg.cycle_time = CHURN_NEW_CYCLE;
  cfg.base_time = predicted + CHURN_C_AFTER_REF - CHURN_PAST;
  simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(cfg), $bits(gate_cfg_t), CERR_NONE);
  churn_new_base = cfg.base_time;
  reg_write(REG_INT_STATUS, 32'd1 << IRQ_GATE_CHANGE);

  churn_start(c, CHURN_WARM_ROUNDS, CHURN_WARM_ROUNDS + CHURN_READ_ROUNDS);
  while (!churn_change_done) @(posedge clk);

  // C from the reference time of the command
  churn_ref = churn_change_local + CHURN_REF;
  spec_change = churn_new_base +
      hm_ref_gate::ceil_steps(churn_ref - churn_new_base, CHURN_NEW_CYCLE) * CHURN_NEW_CYCLE;
  churn_change = spec_change;
  check(model.gate.change_time(g) == spec_change, $sformatf(
        "case %0d gate %0d: the model has C at %s, the rule at %s",
        c,
        g,
        churn_from_ref(model.gate.change_time(g)),
        churn_from_ref(spec_change)
        ));
  churn_judging = 1;
  fork
    churn_frames(churn_ref - CHURN_FRAMES_BEFORE, churn_change + CHURN_FRAMES_AFTER);
    churn_irq_watch();
  join_none

  // Status before the reference time
  while (!churn_read_done) @(posedge clk);
  read_ok = churn_read_status.pending && churn_read_status.change_known &&
      churn_read_status.change_time == churn_change;
  read_text = $sformatf(
      "case %0d gate %0d read at %s: pending %0d known %0d change %s",
      c,
      g,
      churn_from_ref(churn_read_local),
      churn_read_status.pending,
      churn_read_status.change_known,
      churn_read_status.change_known ? churn_at(churn_read_status.change_time) : "none"
  );
  check(read_ok, {read_text, ", expected the change known at C"});
  check(churn_read_local < churn_ref, {read_text, ", planned before the reference time"});

  wait_gate_time(churn_change + CHURN_RUN_AFTER);
  churn_stop = 1;
  churn_finish();
  while (churn_c_cycle == 0 || cycle < churn_c_cycle + CHURN_IRQ_WATCH) @(posedge clk);
  check(!churn_irq_early, $sformatf("case %0d: IRQ_GATE_CHANGE on the line before C", c));
  check(churn_irq_rise >= 0 && churn_irq_rise <= CHURN_CHANGE_BOUND, $sformatf(
        "case %0d: IRQ_GATE_CHANGE rose %0d cycles after the local time reached C, bound %0d",
        c,
        churn_irq_rise,
        CHURN_CHANGE_BOUND
        ));
  hold_status_check(g, "after its change");

  $display($sformatf({"MEASURE %s case=%0d target=%0d neighbours=%0d rounds=%0d changes=%0d ",
                      "cancels=%0d aged=%0d age_max=%0d gap_min=%0d off_plan=%0d refused=%0d ",
                      "c_after_ref=%0d read=%s known=%0d old=%0d new=%0d at_c=%0d wrong=%0d ",
                      "model_differs=%0d irq_cycles=%0d"}, test_name, c, g, CHURN_COUNT[c],
                       churn_round_now, churn_changes, churn_cancels, churn_aged, churn_age_max,
                       churn_gap_min, churn_off_plan, churn_refused, churn_change - churn_ref,
                       churn_from_ref(churn_read_local), churn_read_status.change_known,
                       churn_seen[0], churn_seen[1], churn_boundary_seen, churn_wrong,
                       churn_model_differs, churn_irq_rise));
endtask

// STEP UNDER CHURN
task automatic churn_step_case();
  longint unsigned last_resync;
  int unsigned     g;
  g = CHURN_TARGET[CHURN_STEP_CASE];
  churn_start(CHURN_STEP_CASE, -1, -1);
  while (churn_round_now < CHURN_STEP_ROUND) @(posedge clk);
  while (longint'(cycle) < churn_answer(CHURN_STEP_ROUND, 0)) @(negedge clk);

  last_resync  = model.gate.resync_at(g);
  step_request = CHURN_STEP_DELTA;
  do @(posedge clk); while (model.gate.resync_at(g) == last_resync);
  churn_requeue = 1;
  churn_step_after = model.gate.resync_at(g);
  churn_end = churn_step_base + hm_ref_gate::ceil_steps(
      churn_step_after + CHURN_REF - churn_step_base, CHURN_STEP_CYCLE) * CHURN_STEP_CYCLE;
  check(model.gate.next_boundary(g, churn_step_after) == churn_end, $sformatf(
        "case %0d gate %0d: the model ends the hold at %s",
        CHURN_STEP_CASE,
        g,
        churn_at(model.gate.next_boundary(g, churn_step_after))
        ));

  // Hold frames from the end of the re-sync round, then the list from B
  churn_judging = 1;
  wait_gate_time(model.gate.resync_by(g));
  churn_frames(ptp_now(), ptp_now() + 3_000);
  churn_frames_done = 0;
  fork
    churn_frames(churn_end - CHURN_FRAMES_BEFORE, churn_end + CHURN_FRAMES_AFTER);
  join_none
  wait_gate_time(churn_end + CHURN_RUN_AFTER);
  churn_stop = 1;
  churn_finish();
  hold_status_check(g, "after the step");

  $display($sformatf({"MEASURE %s case=%0d target=%0d neighbours=%0d rounds=%0d changes=%0d ",
                      "cancels=%0d aged=%0d age_max=%0d gap_min=%0d off_plan=%0d refused=%0d ",
                      "step=%0d b_after_ref=%0d hold=%0d list=%0d at_b=%0d wrong=%0d ",
                      "model_differs=%0d"}, test_name, CHURN_STEP_CASE, g,
                       CHURN_COUNT[CHURN_STEP_CASE], churn_round_now, churn_changes, churn_cancels,
                       churn_aged, churn_age_max, churn_gap_min, churn_off_plan, churn_refused,
                       CHURN_STEP_DELTA, churn_end - churn_step_after - CHURN_REF, churn_seen[0],
                       churn_seen[1], churn_boundary_seen, churn_wrong, churn_model_differs));
endtask

// SETUP
// Every target runs its first schedule from a change, and every neighbour
// has a valid admin configuration with a base time far back
task automatic churn_setup();
  gate_cfg_t       cfg;
  longint unsigned base;
  longint unsigned last;
  int unsigned     g;
  for (int c = 0; c < CHURN_CASES; c++) begin
    stream_setup(CHURN_TARGET[c], 1, filter_cfg(0, 0, CHURN_TARGET[c], -1));
  end
  base = ptp_now() + CHURN_REF + CHURN_SETUP;
  for (int c = 0; c < CHURN_CASES; c++) begin
    g = CHURN_TARGET[c];
    cfg = '0;
    cfg.enable = 1;
    if (c == CHURN_STEP_CASE) begin
      for (int i = 0; i < CHURN_STEP_ENTRIES; i++) begin
        gate_entry_write(g, i, gate_entry(
                         CHURN_STEP_OPEN[i], CHURN_STEP_IPV[i], CHURN_STEP_INTERVAL, 0));
      end
      cfg.list_len = CHURN_STEP_ENTRIES;
      cfg.cycle_time = CHURN_STEP_CYCLE;
      cfg.base_time = base - CHURN_PAST + 1_111;
      churn_step_base = cfg.base_time;
    end else begin
      gate_entry_write(g, 0, gate_entry(1, 1, CHURN_OLD_INTERVAL, 0));
      gate_entry_write(g, 1, gate_entry(0, -1, CHURN_OLD_INTERVAL, 0));
      cfg.list_len = 2;
      cfg.cycle_time = CHURN_OLD_CYCLE;
      cfg.base_time = base + 3_333 * c;
      churn_old_base[c] = cfg.base_time;
    end
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(cfg), $bits(gate_cfg_t), CERR_NONE);
    hold_change(g);
  end
  for (int c = 0; c < CHURN_CASES; c++) begin
    for (int k = 0; k < CHURN_COUNT[c]; k++) begin
      g = (CHURN_TARGET[c] + CHURN_ROUND + churn_offset_of(c, k)) % CHURN_ROUND;
      cfg = '0;
      cfg.enable = 1;
      cfg.list_len = 1;
      cfg.cycle_time = 16_000 + 1_000 * k;
      cfg.base_time = base - CHURN_PAST + 777 * k;
      simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(cfg), $bits(gate_cfg_t), CERR_NONE);
    end
  end
  last = 0;
  for (int c = 0; c < CHURN_CASES; c++) begin
    g = CHURN_TARGET[c];
    if (model.gate.change_time(g) > last) last = model.gate.change_time(g);
  end
  wait_gate_time(last + CHURN_COPY_SPAN);
  model.gate.advance(ptp_now());
  for (int c = 0; c < CHURN_CASES; c++) hold_status_check(CHURN_TARGET[c], "before the churn");
endtask

task automatic test_gate_cmd_churn();
  start_block();
  reg_write(REG_INT_ENABLE, 32'd1 << IRQ_GATE_CHANGE);
  churn_setup();
  churn_judging  = 0;
  churn_watching = 1;
  fork
    churn_watch();
  join_none
  for (int c = 0; c < CHURN_CASES; c++) begin
    if (c == CHURN_STEP_CASE) churn_step_case();
    else churn_change_case(c);
  end
  churn_watching = 0;
  @(negedge clk);
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  for (int c = 0; c < CHURN_CASES; c++) begin
    for (int f = 0; f < NUM_FILTER_CNT; f++) begin
      counter_check(TBL_FILTER_CNT, CHURN_TARGET[c] * 8 + f);
    end
  end
endtask
