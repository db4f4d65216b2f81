// TAKEN CHANGE UNDER A PTP STEP JUST BEFORE ITS CHANGE TIME
// Gates 1, 9, ... 121 take a change to the same ConfigChangeTime C, and the
// time then steps back to a landing point short of C. The hold must end at
// C whichever side of C each gate's re-sync visit falls on.
localparam int unsigned LATE_FIRST = 1;
localparam int unsigned LATE_STRIDE = 8;
localparam int unsigned LATE_COUNT = 16;
localparam longint unsigned LATE_CYCLE = 18_000;
localparam longint unsigned LATE_INTERVAL[3] = '{2_000, 6_000, 10_000};
localparam longint unsigned LATE_OLD_CYCLE = 16_000;
localparam longint unsigned LATE_OLD_INTERVAL = 8_000;
localparam longint unsigned LATE_SETUP = 100_000;  // configuration writes and commands
localparam longint unsigned LATE_TAKEN_BY = 2_500;  // before C
localparam longint unsigned LATE_AHEAD = 1_024;
localparam longint unsigned LATE_BEHIND = 6_000;
localparam longint unsigned LATE_TO_GATE = 146;  // 14 cycles
localparam int unsigned LATE_ROUND = GATES > 16 ? GATES : 16;
localparam int unsigned LATE_SYNC_FIRST = 10;  // cycles from the strobe to the rewrite
localparam int unsigned LATE_SYNC_LAST = LATE_ROUND + 9;
localparam int unsigned LATE_DECIDED = LATE_SYNC_LAST - 16;
localparam int unsigned LATE_OP_LAG = 3;  // local time of the ops behind the PTP input
localparam int unsigned LATE_CHANGE_BOUND = GATES + 16;
localparam int unsigned LATE_IRQ_WATCH = 4 * LATE_CHANGE_BOUND;

// Copy-back of either list. At most four fetches per 16,000 ns take a share
// f = 0.33 of the visits, and the 75 visits that the specification allows
// without fetches (300 at f = 0.75) then stretch to 113 visits (151 us).
localparam longint unsigned LATE_COPY_SPAN = 200_000;

typedef enum int unsigned {
  LATE_VISITS_BEFORE,
  LATE_VISITS_AFTER,
  LATE_VISITS_MIXED
} late_visits_e;

typedef struct {
  int unsigned     gate;
  int unsigned     port;
  longint unsigned stamp;
  logic [2:0]      pcp;
  int              ipv;  // -1 in the hold
  longint unsigned cycle;
  longint unsigned t_local;
} late_frame_t;

late_frame_t late_queued[NUM_PORTS][$];
late_frame_t late_flight[$];
bit late_watch;

// ROUND STATE
int unsigned late_round;
longint unsigned late_change;
longint unsigned late_strobe;  // cycle n with i_ptp_step high
longint unsigned late_landing;
longint unsigned late_landing_frac;  // of the PTP source, in ps
late_visits_e late_visits;
longint unsigned late_c_cycle;  // first cycle with the local time at C
int late_irq_rise;
bit late_irq_early;
longint unsigned late_irq_early_time;
int unsigned late_round_wrong[LATE_COUNT];
string late_round_first[LATE_COUNT];
int unsigned late_round_frames;
int unsigned late_send_count;

// TOTALS
int unsigned late_hits[4];  // hold, then entries 0 to 2
int unsigned late_ahead[4];  // stamped after their T_local
int unsigned late_by_visits[3];
int unsigned late_model_differs;
longint signed late_slack_min;

function automatic int unsigned late_gate(int unsigned k);
  return LATE_FIRST + LATE_STRIDE * k;
endfunction

function automatic string late_rel(longint unsigned t);
  if (t >= late_change) return $sformatf("C+%0d", t - late_change);
  return $sformatf("C-%0d", late_change - t);
endfunction

// IPV of the new list at t, or -1 for the hold
function automatic int late_expect(longint unsigned t);
  longint unsigned offset;
  if (t < late_change) return -1;
  offset = (t - late_change) % LATE_CYCLE;
  if (offset < LATE_INTERVAL[0]) return 1;
  if (offset < LATE_INTERVAL[0] + LATE_INTERVAL[1]) return 2;
  return 3;
endfunction

// PTP input in cycle n + cycles, following the source from the strobe
function automatic longint unsigned late_input_at(int unsigned cycles);
  longint unsigned t;
  longint unsigned frac;
  t = late_landing;
  frac = late_landing_frac;
  for (int unsigned i = 0; i < cycles; i++) begin
    frac += CYCLE_PS;
    t += frac / PS_PER_NS;
    frac = frac % PS_PER_NS;
  end
  return t;
endfunction

function automatic string late_visits_name(late_visits_e visits);
  case (visits)
    LATE_VISITS_BEFORE: return "before";
    LATE_VISITS_AFTER: return "after";
    default: return "mixed";
  endcase
endfunction

// FRAMES
task automatic late_send(int unsigned p, int unsigned k, longint unsigned stamp);
  tb_frame_t   frame;
  late_frame_t record;
  frame.desc = stream_desc(late_gate(k), 1);
  frame.desc.pcp = 3'(5 * late_send_count);
  frame.desc.port = p;
  split_time(stamp, frame.desc.ts_sec, frame.desc.ts_ns);
  frame.ts = stamp;
  frame.ready_ps = now_ps;
  frame.check_bound = 0;
  ports[p].queue.push_back(frame);
  record.gate = late_gate(k);
  record.port = p;
  record.stamp = stamp;
  record.pcp = frame.desc.pcp;
  record.ipv = late_expect(stamp);
  record.cycle = 0;
  record.t_local = 0;
  late_queued[p].push_back(record);
  late_send_count++;
endtask

// At a falling edge, from push cycle n + from_cycles on and once a frame
// stamped last can be dispatched within its reach
task automatic late_push_when(int unsigned from_cycles, longint unsigned last);
  while (cycle < late_strobe + from_cycles || ptp_total + LATE_AHEAD < last) @(negedge clk);
endtask

function automatic void late_dispatched(late_frame_t f);
  hm_ref_gate_point_t point;
  bit                 reach;
  bit                 agree;
  reach = f.stamp <= f.t_local + LATE_AHEAD && f.stamp + LATE_BEHIND >= f.t_local + LATE_TO_GATE;
  check(f.cycle >= late_strobe + LATE_DECIDED && reach, $sformatf(
        "round %0d gate %0d: frame stamped %s dispatched in cycle n + %0d at T_local %s, outside the rule",
        late_round,
        f.gate,
        late_rel(f.stamp),
        f.cycle - late_strobe,
        late_rel(f.t_local)
        ));
  if (f.stamp > f.t_local) begin
    if (longint'(f.t_local) + longint'(LATE_AHEAD) - longint'(f.stamp) < late_slack_min) begin
      late_slack_min = longint'(f.t_local) + longint'(LATE_AHEAD) - longint'(f.stamp);
    end
  end

  point = model.gate.point(f.gate, f.stamp);
  agree = f.ipv < 0 ? !point.open : point.open && point.ipv_valid && point.ipv == 3'(f.ipv);
  if (!agree) late_model_differs++;
  check(agree, $sformatf(
        "round %0d gate %0d: the reference model shows open %0d IPV %0d/%0d at %s, the rule gives %s",
        late_round,
        f.gate,
        point.open,
        point.ipv_valid,
        point.ipv,
        late_rel(f.stamp),
        f.ipv < 0 ? "the closed hold" : $sformatf("IPV %0d", f.ipv)
        ));
endfunction

function automatic void late_result(late_frame_t f);
  bit          ok;
  int unsigned kind;
  int unsigned k;
  string       text;
  if (f.ipv < 0) ok = !res_pass && res_reason == REASON_GATE_CLOSED && res_ipv == f.pcp;
  else ok = res_pass && res_reason == REASON_NONE && res_ipv == 3'(f.ipv);
  ok &= res_port == f.port;
  kind = f.ipv < 0 ? 0 : f.ipv;
  late_hits[kind]++;
  if (f.stamp > f.t_local) late_ahead[kind]++;
  late_by_visits[late_visits]++;
  late_round_frames++;
  text = $sformatf(
      "stamp %s dispatched in cycle n + %0d at T_local %s: pass %0d %s IPV %0d, expected %s",
      late_rel(f.stamp),
      f.cycle - late_strobe,
      late_rel(f.t_local),
      res_pass,
      res_reason.name(),
      res_ipv,
      f.ipv < 0 ? $sformatf("GATE_CLOSED IPV %0d (pcp)", f.pcp) : $sformatf("pass IPV %0d", f.ipv)
  );
  check(ok, $sformatf("round %0d gate %0d: %s", late_round, f.gate, text));
  if (!ok) begin
    k = (f.gate - LATE_FIRST) / LATE_STRIDE;
    if (late_round_wrong[k] == 0) late_round_first[k] = text;
    late_round_wrong[k]++;
  end
endfunction

// Frames of this test only are on the ports, so each port's dispatches and
// the results come in the order the frames were queued
task automatic late_monitor();
  late_frame_t f;
  while (late_watch) begin
    @(negedge clk);
    if (disp_valid === 1'b1) begin
      if (late_queued[disp_port].size() == 0) begin
        fail($sformatf("dispatch on port %0d with no frame of the test", disp_port));
      end else begin
        f = late_queued[disp_port].pop_front();
        f.cycle = cycle;
        f.t_local = ptp_now();
        late_dispatched(f);
        late_flight.push_back(f);
      end
    end
    if (res_valid === 1'b1) begin
      if (late_flight.size() == 0) fail("result with no dispatched frame of the test");
      else late_result(late_flight.pop_front());
    end
  end
endtask

// CHANGES
task automatic late_issue(bit open_list, bit write_list);
  gate_cfg_t       cfg;
  longint unsigned change;
  for (int k = 0; k < LATE_COUNT && write_list; k++) begin
    if (open_list) begin
      for (int i = 0; i < 3; i++) begin
        gate_entry_write(late_gate(k), i, gate_entry(1, i + 1, LATE_INTERVAL[i], 0));
      end
    end else begin
      for (int i = 0; i < 2; i++) begin
        gate_entry_write(late_gate(k), i, gate_entry(0, -1, LATE_OLD_INTERVAL, 0));
      end
    end
  end

  change = ptp_now() + (64'd1 << GATE_REF_ALLOW_LOG2) + LATE_SETUP;
  cfg = '0;
  cfg.enable = 1;
  cfg.list_len = open_list ? 3 : 2;
  cfg.cycle_time = open_list ? LATE_CYCLE : LATE_OLD_CYCLE;
  cfg.base_time = change;
  for (int k = 0; k < LATE_COUNT; k++) begin
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, late_gate(k), DATA_W'(cfg), $bits(gate_cfg_t), CERR_NONE);
  end
  for (int k = 0; k < LATE_COUNT; k++) hold_change(late_gate(k));
  for (int k = 0; k < LATE_COUNT; k++) begin
    check(model.gate.change_time(late_gate(k)) == change, $sformatf(
          "gate %0d: the change reached the gate too late for AdminBaseTime %0d", late_gate(k), change
          ));
  end
  late_change = change;
endtask

task automatic late_status_pending();
  logic         [DATA_W-1:0] rdata;
  gate_status_t              status;
  int unsigned               tries;
  for (int k = 0; k < LATE_COUNT; k++) begin
    tries = 0;
    do begin
      if (tries > 0) run_cycles(100);
      table_read(TBL_GATE_ST, late_gate(k), $bits(gate_status_t), rdata);
      status = rdata[$bits(gate_status_t)-1:0];
      tries++;
    end while (status.pending && !status.change_known && tries < 100);
    check(status.pending && status.change_known && status.change_time == late_change, $sformatf(
          "round %0d gate %0d after CMD_CHANGE: pending %0d known %0d change %0d, expected C %0d",
          late_round,
          late_gate(k),
          status.pending,
          status.change_known,
          status.change_time,
          late_change
          ));
  end
endtask

// Read from GATES + 16 cycles after the local time reached C, a different
// gate first in each round
task automatic late_status_done();
  logic         [DATA_W-1:0] rdata;
  gate_status_t              status;
  int unsigned               g;
  longint unsigned           issued;
  while (late_c_cycle == 0 || cycle < late_c_cycle + LATE_CHANGE_BOUND) @(negedge clk);
  for (int i = 0; i < LATE_COUNT; i++) begin
    g = late_gate((i + 7 * late_round) % LATE_COUNT);
    issued = cycle - late_c_cycle;
    table_read(TBL_GATE_ST, g, $bits(gate_status_t), rdata);
    status = rdata[$bits(gate_status_t)-1:0];
    check(!status.pending && !status.change_known && status.change_time == 0 &&
            status.oper_valid && status.oper.enable && status.oper.list_len == 3 &&
            status.oper.cycle_time == LATE_CYCLE && status.oper.base_time == late_change,
          $sformatf(
          {
            "round %0d gate %0d status read from %0d cycles after C: pending %0d known %0d ",
            "oper valid %0d cycle %0d base %s, expected the change complete"
          },
          late_round,
          g,
          issued,
          status.pending,
          status.change_known,
          status.oper_valid,
          status.oper.cycle_time,
          late_rel(status.oper.base_time)
          ));
  end
endtask

task automatic late_irq_watch();
  late_irq_rise  = -1;
  late_irq_early = 0;
  while (late_c_cycle == 0 || cycle < late_c_cycle + LATE_IRQ_WATCH) begin
    @(negedge clk);
    if (late_c_cycle == 0 && ptp_now() >= late_change) late_c_cycle = cycle;
    if (irq === 1'b1 && late_irq_rise < 0 && !late_irq_early) begin
      if (late_c_cycle == 0) begin
        late_irq_early = 1;
        late_irq_early_time = ptp_now();
      end else begin
        late_irq_rise = int'(cycle - late_c_cycle);
      end
    end
  end
endtask

// STEP
// The PTP time steps back from a point between the landing and C. Close to
// C the last local time before C can lie at or below the planned landing,
// and the landing then moves to 1 ns before that time.
task automatic late_step(longint unsigned depth);
  longint unsigned landing;
  longint unsigned target;
  longint unsigned next;
  landing = late_change - depth;
  target  = landing + (depth + 1) / 2;
  do begin
    @(negedge clk);
    next = ptp_total + (ptp_frac_ps + CYCLE_PS) / PS_PER_NS;
  end while (ptp_total < target && next < late_change);
  check(ptp_total < late_change, $sformatf(
        "round %0d: local time %s already at C before the step", late_round, late_rel(ptp_total)));
  if (landing >= ptp_total) landing = ptp_total - 1;
  step_request = longint'(landing) - longint'(next);
  @(negedge clk);
  check(last_step_cycle == cycle && ptp_total == landing, $sformatf(
        "round %0d: step strobe in cycle %0d to %s, planned in cycle %0d to %s",
        late_round,
        last_step_cycle,
        late_rel(ptp_total),
        cycle,
        late_rel(landing)
        ));
  late_strobe = cycle;
  late_landing = ptp_total;
  late_landing_frac = ptp_frac_ps;
endtask

// The model waits GATES + 16 cycles for the re-sync visit, where the
// specification decides every frame dispatched from cycle n +
// max(GATES, 16) - 7 on after it. Its wait is cut to that cycle for these
// gates, so that it fixes their outcome as the specification does.
task automatic late_resync();
  longint unsigned decided;
  longint unsigned first;
  longint unsigned last;
  int unsigned     g;
  while (cycle < late_strobe + 2) @(negedge clk);
  decided = late_input_at(LATE_DECIDED - 1);
  for (int k = 0; k < LATE_COUNT; k++) begin
    g = late_gate(k);
    check(model.gate.resync_at(g) == late_landing && model.gate.pending(g) &&
            model.gate.change_time(g) == late_change, $sformatf(
          "round %0d gate %0d: the model re-synchronized at %s with pending %0d change %s",
          late_round,
          g,
          late_rel(model.gate.resync_at(g)),
          model.gate.pending(g),
          late_rel(model.gate.change_time(g))
          ));
    if (decided < model.gate.resync_by_q[g]) model.gate.resync_by_q[g] = decided;
  end

  // Which side of C the rewrites fall on, from their cycle bounds alone
  first = late_input_at(LATE_SYNC_FIRST - LATE_OP_LAG);
  last  = late_input_at(LATE_SYNC_LAST - 1);
  if (last < late_change) late_visits = LATE_VISITS_BEFORE;
  else if (first >= late_change) late_visits = LATE_VISITS_AFTER;
  else late_visits = LATE_VISITS_MIXED;
endtask

// FRAME PLANS
// Every stamp from C - 1 to C + 2,000 once the re-sync round is surely
// over, then the second boundary as soon as it is within reach
task automatic late_frames_late();
  longint signed first[6] = '{0, 1, -1, 1_000, 1_999, 2_000};
  longint signed second[2] = '{7_999, 8_000};
  int unsigned   port;
  port = 0;
  late_push_when(LATE_SYNC_LAST - 2, late_change + 2_000);
  foreach (first[j]) begin
    for (int k = 0; k < LATE_COUNT; k++) begin
      late_send(port, k, longint'(late_change) + first[j]);
      port = (port + 1) % FAST_PORTS;
    end
  end
  late_push_when(0, late_change + 8_000);
  foreach (second[j]) begin
    for (int k = 0; k < LATE_COUNT; k++) begin
      late_send(port, k, longint'(late_change) + second[j]);
      port = (port + 1) % FAST_PORTS;
    end
  end
endtask

// The first boundary after C from the earliest dispatch that the re-sync
// rule and the reach allow, one frame per port first and the gates in a
// different order each round. The second boundary likewise.
task automatic late_frames_reach();
  longint unsigned boundaries[2] = '{2_000, 8_000};
  int unsigned     k;
  foreach (boundaries[b]) begin
    late_push_when(b == 0 ? LATE_DECIDED - 2 : 0, late_change + boundaries[b]);
    for (int i = 0; i < LATE_COUNT; i++) begin
      k = (i + 5 * late_round) % LATE_COUNT;
      late_send(i % NUM_PORTS, k, late_change + boundaries[b]);
    end
    for (int i = 0; i < LATE_COUNT; i++) begin
      k = (i + 5 * late_round) % LATE_COUNT;
      late_send(i % FAST_PORTS, k, late_change + boundaries[b] - 1);
    end
  end
endtask

// ROUND
task automatic late_round_run(int unsigned r, longint unsigned depth, bit reach);
  int unsigned hits_before[4];
  late_round = r;
  late_round_frames = 0;
  foreach (late_round_wrong[k]) late_round_wrong[k] = 0;
  foreach (hits_before[i]) hits_before[i] = late_hits[i];

  // Fresh change, surely taken before the step. The copy-back of the
  // last one left the open list in the admin bank.
  late_issue(1, r == 0);
  late_status_pending();
  while (ptp_total < late_change - LATE_TAKEN_BY) @(negedge clk);
  for (int k = 0; k < LATE_COUNT; k++) begin
    check(model.gate.take_state(late_gate(k), ptp_now()) == hm_ref_gate::TAKE_YES, $sformatf(
          "round %0d gate %0d: the change is not surely taken at %s", r, late_gate(k), late_rel(
          ptp_now())));
  end
  reg_write(REG_INT_STATUS, 32'd1 << IRQ_GATE_CHANGE);
  late_c_cycle = 0;

  fork
    late_irq_watch();
    begin
      late_step(depth);
      late_resync();
      if (reach) late_frames_reach();
      else late_frames_late();
    end
    late_status_done();
  join
  drain();

  $display("round %0d: step in cycle %0d lands at C-%0d (C %0d), re-sync visits %s C", r,
           late_strobe, late_change - late_landing, late_change, late_visits_name(late_visits));
  check(!late_irq_early, $sformatf(
        "round %0d: IRQ_GATE_CHANGE on the line at local time %s", r, late_rel(late_irq_early_time)));
  check(late_irq_rise >= 0 && late_irq_rise <= LATE_CHANGE_BOUND, $sformatf(
        "round %0d: IRQ_GATE_CHANGE rose %0d cycles after the local time reached C, bound %0d",
        r,
        late_irq_rise,
        LATE_CHANGE_BOUND
        ));
  for (int k = 0; k < LATE_COUNT; k++) begin
    if (late_round_wrong[k] > 0) begin
      $display("CASE %s round=%0d landing=C-%0d visits=%s gate=%0d wrong=%0d first: %s", test_name,
               r, late_change - late_landing, late_visits_name(late_visits), late_gate(k),
               late_round_wrong[k], late_round_first[k]);
    end
  end
  $display($sformatf({"MEASURE %s round=%0d landing=C-%0d visits=%s frames=%0d hold=%0d ",
                      "entry0=%0d entry1=%0d entry2=%0d irq_cycles=%0d"}, test_name, r,
                       late_change - late_landing, late_visits_name(late_visits),
                       late_round_frames, late_hits[0] - hits_before[0],
                       late_hits[1] - hits_before[1], late_hits[2] - hits_before[2],
                       late_hits[3] - hits_before[3], late_irq_rise));

  // Copy-back before the next writes
  wait_gate_time(late_change + LATE_COPY_SPAN);
endtask

task automatic late_test(longint unsigned depths[$], bit reach);
  start_block();
  late_watch = 0;
  late_send_count = 0;
  late_model_differs = 0;
  late_slack_min = longint'(LATE_AHEAD);
  foreach (late_hits[i]) late_hits[i] = 0;
  foreach (late_ahead[i]) late_ahead[i] = 0;
  foreach (late_by_visits[i]) late_by_visits[i] = 0;
  reg_write(REG_INT_ENABLE, 32'd1 << IRQ_GATE_CHANGE);
  for (int k = 0; k < LATE_COUNT; k++) begin
    stream_setup(late_gate(k), 1, filter_cfg(0, 0, late_gate(k), -1));
  end

  // Two closed entries on every gate
  late_issue(0, 1);
  wait_gate_time(late_change + LATE_COPY_SPAN);

  late_watch = 1;
  fork
    late_monitor();
  join_none
  foreach (depths[r]) late_round_run(r, depths[r], reach);
  drain();
  late_watch = 0;
  @(negedge clk);

  foreach (late_queued[p]) check(late_queued[p].size() == 0, $sformatf(
        "port %0d: %0d frames of the test never dispatched", p, late_queued[p].size()));
  check(late_flight.size() == 0, $sformatf("%0d frames without a result", late_flight.size()));
  $display($sformatf({"MEASURE %s hold=%0d entry0=%0d entry1=%0d entry2=%0d ahead0=%0d ",
                      "ahead1=%0d ahead2=%0d visits_before=%0d visits_after=%0d ",
                      "visits_mixed=%0d reach_slack_min=%0d model_differs=%0d"}, test_name,
                       late_hits[0], late_hits[1], late_hits[2], late_hits[3], late_ahead[1],
                       late_ahead[2], late_ahead[3], late_by_visits[LATE_VISITS_BEFORE],
                       late_by_visits[LATE_VISITS_AFTER], late_by_visits[LATE_VISITS_MIXED],
                       late_slack_min, late_model_differs));
  if (!reach) check(late_hits[0] > 0, "no frame in the hold");
  for (int i = 1; i < 4; i++) check(late_hits[i] > 0, $sformatf("no frame on entry %0d", i - 1));
  if (reach) begin
    check(late_ahead[1] > 0 && late_ahead[2] > 0 && late_ahead[3] > 0,
          "no frame stamped after its T_local on each side of the boundaries");
  end
  check(late_by_visits[LATE_VISITS_BEFORE] > 0,
        "no frame in a round whose re-sync visits all came before C");
  check(late_by_visits[LATE_VISITS_AFTER] > 0,
        "no frame in a round whose re-sync visits all came after C");
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  for (int k = 0; k < LATE_COUNT; k++) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, late_gate(k) * 8 + c);
  end
endtask

// Landings from 1,450 ns before C, where every rewrite comes before C, to
// the last cycle before C, where every rewrite comes after it
task automatic test_gate_step_late();
  longint unsigned landings[8] = '{1_333, 2, 500, 1_450, 40, 1_100, 250, 800};
  longint unsigned depths  [$];
  foreach (landings[i]) depths.push_back(landings[i]);
  late_test(depths, 0);
endtask

task automatic test_gate_step_reach();
  longint unsigned landings[10] = '{1_600, 1_450, 1_300, 1_000, 700, 550, 400, 250, 120, 30};
  longint unsigned depths  [$];
  foreach (landings[i]) depths.push_back(landings[i]);
  late_test(depths, 1);
endtask
