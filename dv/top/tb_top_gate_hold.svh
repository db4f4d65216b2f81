// GATE HOLD ACROSS PTP STEPS
// Gates 61 to 64 run lists from base times 2.5 s in the past while the time
// steps by +856 us, -856 us, -1 s and +1 s. Gate 61 holds closed and gate
// 62 open with IPV 1. Gate 63 has a change taken before each step, which a
// forward step completes at once and a backward step rewinds, and gate 64
// a change still pending, which the step recomputes. Once the re-sync round
// is over, frames stamped from almost 6 us before the step to 2.4 us after
// it must see the hold, and frames at the first boundaries after the hold
// the list that follows.
localparam int unsigned HOLD_CLOSED = 61;
localparam int unsigned HOLD_OPEN = 62;
localparam int unsigned HOLD_TAKEN = 63;
localparam int unsigned HOLD_PENDING = 64;
localparam int unsigned HOLD_FIRST = HOLD_CLOSED;
localparam int unsigned HOLD_COUNT = 4;
localparam longint unsigned HOLD_PAST = 64'd2_500_000_000;  // base times this far back
localparam longint unsigned HOLD_CHANGE_LEAD = 15_000;  // change time after the reference
localparam longint unsigned HOLD_AFTER = 2_400;  // last stamp of the burst after the step
localparam longint unsigned HOLD_SPACING = 400;
localparam longint unsigned HOLD_MARGIN = 300;  // inside the 6 us window at the gate
localparam longint unsigned HOLD_COPY_SPAN = 420_000;  // copy-back bound, and a round
localparam longint unsigned HOLD_SETTLE_REACH = 2_000_000;  // changes due later are not awaited

int unsigned hold_held_before[HOLD_COUNT];
int unsigned hold_held_changed[HOLD_COUNT];
int unsigned hold_listed_after[HOLD_COUNT];
int unsigned hold_aged[HOLD_COUNT];
int unsigned hold_changed_total;

// Three entries of 2,000 to 6,000 ns in a cycle of 16,000 to 21,000 ns
// that they never overrun. The base time puts the change time
// HOLD_CHANGE_LEAD after the reference of a change issued right after the
// write, and lies far enough back that the first boundary after a step of
// 1 s back still comes after it.
task automatic hold_admin(int unsigned g, bit open, int ipv, bit entry_open[3], int entry_ipv[3],
                          int unsigned interval_min = 2_000, int unsigned interval_max = 6_000,
                          int unsigned cycle_min = 16_000, int unsigned cycle_max = 21_000);
  gate_cfg_t       cfg;
  gate_entry_t     entry;
  longint unsigned sum;
  sum = 0;
  for (int i = 0; i < 3; i++) begin
    entry = gate_entry(entry_open[i], entry_ipv[i], $urandom_range(interval_min, interval_max), 0);
    sum += entry.interval;
    gate_entry_write(g, i, entry);
  end
  cfg = '0;
  cfg.enable = 1;
  cfg.admin_state = open;
  cfg.admin_ipv_valid = ipv >= 0;
  cfg.admin_ipv = ipv >= 0 ? 3'(ipv) : '0;
  cfg.list_len = 3;
  cfg.cycle_time = $urandom_range(sum > cycle_min ? sum : cycle_min, cycle_max);
  cfg.base_time = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + HOLD_CHANGE_LEAD;
  cfg.base_time -= hm_ref_gate::ceil_steps(HOLD_PAST, cfg.cycle_time) * cfg.cycle_time;
  gate_cfg_write(g, cfg);
endtask

task automatic hold_change(int unsigned g);
  simple_cmd(CMD_CHANGE, TBL_GATE_CFG, g, '0, 32, CERR_NONE);
endtask

// Offered at once, whatever the stamp
task automatic hold_send(int unsigned p, int unsigned g, longint unsigned ts);
  tb_frame_t frame;
  frame.desc = stream_desc(g, 1);
  frame.desc.port = p;
  split_time(ts, frame.desc.ts_sec, frame.desc.ts_ns);
  frame.ts = ts;
  frame.ready_ps = now_ps;
  frame.check_bound = 0;
  ports[p].queue.push_back(frame);
endtask

// Read again while a change recomputed by the step is not yet known
task automatic hold_status_check(int unsigned g, string when);
  logic         [DATA_W-1:0] rdata;
  gate_status_t              status;
  gate_status_t              exp;
  int unsigned               tries;
  bit                        ok;
  tries = 0;
  do begin
    if (tries > 0) run_cycles(100);
    table_read(TBL_GATE_ST, g, $bits(gate_status_t), rdata);
    status = rdata[$bits(gate_status_t)-1:0];
    tries++;
  end while (status.pending && !status.change_known && tries < 100);
  exp = model.gate.status(g);
  ok  = status.pending == exp.pending && status.oper_valid && status.oper == exp.oper;
  if (exp.pending) ok &= status.change_time == exp.change_time;
  check(ok, $sformatf(
        {
          "gate %0d %s: pending %0d change %0d oper cycle %0d admin %0b, ",
          "expected pending %0d change %0d oper cycle %0d admin %0b"
        },
        g,
        when,
        status.pending,
        status.change_time,
        status.oper.cycle_time,
        status.oper.admin_state,
        exp.pending,
        exp.change_time,
        exp.oper.cycle_time,
        exp.oper.admin_state
        ));
endtask

task automatic hold_counts_take();
  for (int k = 0; k < HOLD_COUNT; k++) begin
    hold_held_before[k]  = model.gate.held_before_q[HOLD_FIRST+k];
    hold_held_changed[k] = model.gate.held_changed_q[HOLD_FIRST+k];
    hold_listed_after[k] = model.gate.listed_after_q[HOLD_FIRST+k];
    hold_aged[k]         = model.gate.aged_q[HOLD_FIRST+k];
  end
endtask

task automatic hold_phase(int unsigned phase, longint signed delta);
  longint unsigned anchor;
  longint unsigned last_resync;
  longint unsigned t_step;
  longint unsigned first;
  longint unsigned b0;
  longint unsigned b1;
  longint unsigned probes      [$];
  longint unsigned applied;
  longint unsigned change;
  int unsigned     port;
  int unsigned     held;
  int unsigned     changed;
  int unsigned     listed;
  bit              fresh;
  bit              kept;

  // Nothing has moved the model since the last change came due
  model.gate.advance(ptp_now());

  // Changes on gates 63 and 64
  fresh = !model.gate.pending(HOLD_TAKEN);
  if (fresh) begin
    hold_admin(HOLD_TAKEN, phase % 2 == 0, 1 + (3 * phase) % 6, '{1, 0, 1},
               '{(phase + 2) % 7, -1, (phase + 5) % 7});
    hold_change(HOLD_TAKEN);
    anchor = model.gate.change_time(HOLD_TAKEN);
  end else begin
    anchor = ptp_now() + 60_000;
  end

  // The change of gate 64 falls about 250 us after the step, out of reach
  // of the take, while that of gate 63 is taken but not yet due
  wait_gate_time(anchor - 30_000);
  hold_admin(HOLD_PENDING, phase % 2 == 1, phase % 2 == 0 ? 2 + phase : -1, '{0, 1, 1},
             '{-1, 1 + phase, 6 - phase});
  hold_change(HOLD_PENDING);
  wait_gate_time(anchor - 700);
  check(model.gate.take_state(HOLD_TAKEN, ptp_now()) == hm_ref_gate::TAKE_YES, $sformatf(
        "step %0d: gate %0d has not surely taken its change", phase, HOLD_TAKEN));
  check(model.gate.take_state(HOLD_PENDING, ptp_now()) == hm_ref_gate::TAKE_NO, $sformatf(
        "step %0d: gate %0d may have taken its change", phase, HOLD_PENDING));
  hold_counts_take();

  // Step
  last_resync  = model.gate.resync_at(HOLD_FIRST);
  step_request = delta;
  do @(posedge clk); while (model.gate.resync_at(HOLD_FIRST) == last_resync);
  t_step = model.gate.resync_at(HOLD_FIRST);
  kept   = model.gate.pending(HOLD_TAKEN);
  check(kept == (delta < 0), $sformatf(
        "step %0d: gate %0d pending %0d after a step of %0d ns", phase, HOLD_TAKEN, kept, delta));
  change = model.gate.change_time(HOLD_TAKEN);
  $display("step %0d by %0d ns at local time %0d: gate %0d change %0d, gate %0d change %0d", phase,
           delta, t_step, HOLD_TAKEN, change, HOLD_PENDING, model.gate.change_time(HOLD_PENDING));

  // Burst after the re-sync round, oldest first on the fast ports
  wait_gate_time(model.gate.resync_by(HOLD_FIRST));
  first = ptp_now() + hm_ref_gate::REACH_NS + HOLD_MARGIN - hm_ref_gate::WINDOW_NS;
  first = hm_ref_gate::ceil_steps(first, 100) * 100;
  port  = 0;
  for (longint unsigned ts = first; ts <= t_step + HOLD_AFTER; ts += HOLD_SPACING) begin
    wait_gate_time(ts);
    for (int k = 0; k < HOLD_COUNT; k++) begin
      hold_send(port, HOLD_FIRST + k, ts);
      port = (port + 1) % FAST_PORTS;
    end
  end

  // Stamps from the other side of the step, resolved at the local time
  for (int k = 0; k < HOLD_COUNT; k++) begin
    hold_send(FAST_PORTS + k, HOLD_FIRST + k, longint'(t_step) - delta - 500);
  end
  hold_status_check(HOLD_TAKEN, $sformatf("after step %0d", phase));
  hold_status_check(HOLD_PENDING, $sformatf("after step %0d", phase));

  // Middle of the hold, first two boundaries after it, rewound change
  for (int k = 0; k < HOLD_COUNT; k++) begin
    b0 = model.gate.next_boundary(HOLD_FIRST + k, ptp_now() + 2_000);
    b1 = model.gate.next_boundary(HOLD_FIRST + k, b0);
    probes.push_back(((ptp_now() + b0) / 2) * HOLD_COUNT + k);
    probes.push_back((b0 - 1) * HOLD_COUNT + k);
    probes.push_back(b0 * HOLD_COUNT + k);
    probes.push_back((b1 - 1) * HOLD_COUNT + k);
    probes.push_back(b1 * HOLD_COUNT + k);
  end
  if (kept && change < ptp_now() + HOLD_SETTLE_REACH) begin
    probes.push_back((change - 1) * HOLD_COUNT + HOLD_TAKEN - HOLD_FIRST);
    probes.push_back(change * HOLD_COUNT + HOLD_TAKEN - HOLD_FIRST);
  end
  probes.sort();
  port = 0;
  foreach (probes[i]) begin
    wait_gate_time(probes[i] / HOLD_COUNT - 1_500);
    send(port, stream_desc(HOLD_FIRST + probes[i] % HOLD_COUNT, 1), probes[i] / HOLD_COUNT,
         300 + $urandom_range(1_500));
    port = (port + 1) % NUM_PORTS;
  end
  wait_gate_time(probes[$] / HOLD_COUNT + 6_000);

  // Changes due soon, then their copy-back
  for (int g = HOLD_TAKEN; g <= HOLD_PENDING; g++) begin
    change = model.gate.change_time(g);
    if (model.gate.pending(g) && change < ptp_now() + HOLD_SETTLE_REACH) begin
      wait_gate_time(change + 2_000);
    end
  end
  model.gate.advance(ptp_now());
  for (int g = HOLD_TAKEN; g <= HOLD_PENDING; g++) begin
    applied = model.gate.applied_time_q[g];
    if (!model.gate.pending(g) && applied >= t_step && applied != hm_ref_gate::NEVER) begin
      wait_gate_time(applied + HOLD_COPY_SPAN);
    end
  end
  hold_status_check(HOLD_TAKEN, $sformatf("at the end of step %0d", phase));
  hold_status_check(HOLD_PENDING, $sformatf("at the end of step %0d", phase));

  // Hold before the step, list after it
  for (int g = HOLD_FIRST; g < HOLD_FIRST + HOLD_COUNT; g++) begin
    held = model.gate.held_before_q[g] - hold_held_before[g-HOLD_FIRST];
    changed = model.gate.held_changed_q[g] - hold_held_changed[g-HOLD_FIRST];
    listed = model.gate.listed_after_q[g] - hold_listed_after[g-HOLD_FIRST];
    hold_changed_total += changed;
    $display("MEASURE %s step=%0d gate=%0d held_before_step=%0d list_differs=%0d listed_after=%0d",
             test_name, delta, g, held, changed, listed);
    check(held > 0, $sformatf(
          "step of %0d ns: no frame of gate %0d stamped before it saw the hold", delta, g));
    check(listed > 0, $sformatf(
          "step of %0d ns: no frame of gate %0d saw a list entry after it", delta, g));
    check(model.gate.aged_q[g] == hold_aged[g-HOLD_FIRST], $sformatf(
          "step of %0d ns: frames of gate %0d older than 6 us at the gate", delta, g));
  end
endtask

task automatic test_gate_step_hold();
  longint signed   steps[4] = '{856_000, -856_000, -longint'(NS_PER_S), longint'(NS_PER_S)};
  longint unsigned last;
  start_block();
  for (int k = 0; k < HOLD_COUNT; k++) begin
    stream_setup(HOLD_FIRST + k, 1, filter_cfg(0, 0, HOLD_FIRST + k, -1));
  end
  hold_admin(HOLD_CLOSED, 0, -1, '{1, 1, 1}, '{2, 3, 4});
  hold_change(HOLD_CLOSED);
  hold_admin(HOLD_OPEN, 1, 1, '{0, 1, 1}, '{-1, 3, 5});
  hold_change(HOLD_OPEN);
  hold_admin(HOLD_TAKEN, 0, 6, '{1, 0, 1}, '{0, -1, 6});
  hold_change(HOLD_TAKEN);
  hold_admin(HOLD_PENDING, 1, -1, '{1, 0, 1}, '{4, -1, 2});
  hold_change(HOLD_PENDING);
  last = model.gate.change_time(HOLD_PENDING);
  wait_gate_time(last + HOLD_COPY_SPAN);
  hold_changed_total = 0;

  foreach (steps[i]) hold_phase(i, steps[i]);
  drain();
  $display("MEASURE %s list_differs_total=%0d open_frames=%0d range=%0d", test_name,
           hold_changed_total, model.gate.open_decisions, model.range_count);
  check(hold_changed_total > 0,
        "no frame in the hold would have seen another state before the step");
  check(model.range_count > 0, "no frame stamped across the step was out of range");
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  for (int f = HOLD_FIRST; f < HOLD_FIRST + HOLD_COUNT; f++) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, f * 8 + c);
  end
endtask
