// GATE RESTART BEFORE A TAKEN CHANGE
localparam int unsigned REACH_FIRST = 2;
localparam int unsigned REACH_STRIDE = 8;
localparam int unsigned REACH_COUNT = 16;
localparam int unsigned REACH_ROUNDS = 34;
localparam int unsigned REACH_VISIT = GATES > 16 ? GATES : 16;  // engine round, cycles
localparam int unsigned REACH_SWEEP = 4;  // cycles
localparam longint unsigned REACH_AHEAD = 64'd1 << 10;
localparam longint unsigned REACH_LEAD = 50_000;  // room for the commands before the change
localparam longint unsigned REACH_QUIET = 6_000;  // registers read before the errors
localparam longint unsigned REACH_OFFER = 45;  // offer to dispatch on an idle port, at most
localparam longint unsigned REACH_LATE = 400;
localparam longint unsigned REACH_CYCLE = 18_000;
localparam longint unsigned REACH_INTERVAL[3] = '{2_000, 6_000, 10_000};
localparam int unsigned REACH_PRINT_LIMIT = 40;

// Copy-back of the new list: GATE_LIST + 1 visits, plus one for each
// fetch of the schedule, of which lists of three entries in cycles of
// 16,000 ns or more make at most four per 16,000 ns. That is about 100
// visits (135 us), well inside the 0.40 ms that the specification gives
// for any list.
localparam longint unsigned REACH_COPY_SPAN = 160_000;

// The restart rewrites a bad window row within REACH_VISIT + 24 cycles
// after the finding frame reaches the gate, 16 cycles after its dispatch.
// A frame dispatched from 16 cycles before that rewrite on is decided after
// it, which a T_local REACH_AFTER_NS past the finding frame's guarantees.
localparam longint unsigned REACH_REWRITE_NS =
    ((16 + REACH_VISIT + 24) * CYCLE_PS + 999) / 1000 + 1;
localparam longint unsigned REACH_AFTER_NS = ((REACH_VISIT + 24 - 1) * CYCLE_PS + 999) / 1000 + 1;

// Spacing of the finding frames in the first rounds, back to back after
// them. The last one of each round comes as late as the rewrite bound
// allows, a few cycles behind the others so that it meets no queue.
// A C + 2,000 frame can find entry 1 missing only when that last frame
// reached its gate just after the gate's visit, so the change time moves
// by REACH_SWEEP cycles against the engine round from one round to the next
// and the rounds meet every wait for the visit.
localparam int unsigned REACH_SPREAD_ROUNDS = 2;
localparam longint unsigned REACH_SPREAD[REACH_SPREAD_ROUNDS] = '{100, 50};
localparam longint unsigned REACH_BACK_TO_BACK = 11;
localparam longint unsigned REACH_GAP = 33;

typedef enum int unsigned {
  REACH_FIND,
  REACH_HOLD,
  REACH_START,
  REACH_FIRST_END,
  REACH_SECOND,
  REACH_THIRD
} reach_case_e;
localparam int unsigned REACH_CASES = 6;
localparam longint signed REACH_OFFSET[REACH_CASES] = '{0, -1, 0, 1_999, 2_000, 8_000};
localparam int REACH_IPV[REACH_CASES] = '{-1, -1, 1, 1, 2, 3};  // -1 for a drop

bit              reach_watching;
int unsigned     reach_round;
longint unsigned reach_change;
int              reach_kind         [longint unsigned];  // case by stamp x 256 + gate
longint unsigned reach_offered      [int unsigned];  // finding frame by gate
longint unsigned reach_found_local  [int unsigned];
longint unsigned reach_found_cycle  [int unsigned];
int unsigned     reach_last_found;
int unsigned     reach_sent         [REACH_CASES];
int unsigned     reach_seen         [REACH_CASES];
int unsigned     reach_wrong        [REACH_CASES];
int unsigned     reach_round_wrong  [REACH_CASES];
longint signed   reach_slack_min;  // T_local past the earliest in range, at C + 2,000
longint signed   reach_slack_max;
int unsigned     reach_late_total;
longint unsigned reach_delay_min;  // offer to dispatch of the finding frames
longint unsigned reach_delay_max;
int unsigned     reach_printed;

// WINDOW ROWS OF THE MAIN BUILD
`ifdef HM_RAM_TILES
  `define TB_NO_REACH_RAM
`endif
`ifdef NETLIST
  `define TB_NO_REACH_RAM
`endif

`ifndef TB_NO_REACH_RAM
function automatic logic [GATE_ROW_MAX_W-1:0] reach_window_row(int unsigned g);
  return GATE_ROW_MAX_W'(u_dut.u_gate.u_window.u_ram.g_array.mem[g]);
endfunction

function automatic void reach_window_put(int unsigned g, logic [GATE_ROW_MAX_W-1:0] row);
  u_dut.u_gate.u_window.u_ram.g_array.mem[g] =
      row[$bits(u_dut.u_gate.u_window.u_ram.g_array.mem[0])-1:0];
endfunction
`else
function automatic logic [GATE_ROW_MAX_W-1:0] reach_window_row(int unsigned g);
  fail("gate window rows are not reachable in this build");
  return '0;
endfunction

function automatic void reach_window_put(int unsigned g, logic [GATE_ROW_MAX_W-1:0] row);
  fail("gate window rows are not reachable in this build");
endfunction
`endif
`undef TB_NO_REACH_RAM

// FRAMES
function automatic int unsigned reach_gate(int unsigned k);
  return REACH_FIRST + REACH_STRIDE * k;
endfunction

function automatic longint unsigned reach_key(int unsigned g, longint unsigned ts);
  return ts * 256 + g;
endfunction

function automatic string reach_at(longint unsigned t);
  if (t >= reach_change) return $sformatf("C+%0d", t - reach_change);
  return $sformatf("C-%0d", reach_change - t);
endfunction

// The port that can offer soonest, a fast one on a tie
function automatic int unsigned reach_port();
  longint unsigned best;
  longint unsigned free;
  int unsigned     pick;
  best = '1;
  pick = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    free = ports[p].last_offer_ps + ports[p].wire_ps(MIN_FRAME);
    if (free < now_ps) free = now_ps;
    free += ports[p].queue.size() * ports[p].wire_ps(MIN_FRAME);
    if (free < best) begin
      best = free;
      pick = p;
    end
  end
  return pick;
endfunction

// Every frame is offered from a falling edge, which keeps the delay to its
// dispatch the same for frames of an idle port
task automatic reach_wait(longint unsigned t);
  while (ptp_now() < t) @(negedge clk);
endtask

task automatic reach_send(int unsigned g, longint unsigned ts, reach_case_e kind);
  tb_frame_t   frame;
  int unsigned p;
  p = reach_port();
  frame.desc = stream_desc(g, 1);
  frame.desc.pcp = 0;
  frame.desc.port = p;
  split_time(ts, frame.desc.ts_sec, frame.desc.ts_ns);
  frame.ts = ts;
  frame.ready_ps = now_ps;
  frame.check_bound = 0;
  reach_kind[reach_key(g, ts)] = kind;
  reach_sent[kind]++;
  ports[p].queue.push_back(frame);
endtask

// Two bits in each of two slots, because an append in the cycles before
// the frame reads the row can rewrite one slot
task automatic reach_plant(int unsigned g, int unsigned slot);
  logic [GATE_ROW_MAX_W-1:0] row;
  int unsigned               first;
  model.gate.window_error(g);
  reach_offered[g] = ptp_now();
  reach_send(g, ptp_now(), REACH_FIND);
  row = reach_window_row(g);
  for (int s = 0; s < 2; s++) begin
    first = ((slot + s) % hm_gate_pkg::WIN_SLOTS) * GATE_WIN_SLOT_W + 9;
    row[first] = !row[first];
    row[first+1] = !row[first+1];
  end
  reach_window_put(g, row);
endtask

// WATCH
function automatic string reach_rule(reach_case_e kind);
  case (kind)
    REACH_FIND: return "dropped with REASON_ECC until the restart";
    REACH_HOLD: return "closed in the hold up to C";
    REACH_START: return "IPV 1, entry 0 from C";
    REACH_FIRST_END: return "IPV 1, entry 0 up to C + 2,000";
    REACH_SECOND: return "IPV 2, entry 1 from C + 2,000";
    default: return "IPV 3, entry 2 from C + 8,000";
  endcase
endfunction

// The restart comes at the gate's next visit after the finding frame, so
// the model restarts the gate with that frame's local time
function automatic void reach_dispatched(tb_expect_t entry);
  longint unsigned ts;
  longint unsigned key;
  longint unsigned delay;
  int unsigned     g;
  if (!entry.res.handle_valid) return;
  g   = entry.res.handle;
  ts  = hm_ref_psfp::linearize(entry.desc.ts_sec, entry.desc.ts_ns);
  key = reach_key(g, ts);
  if (!reach_kind.exists(key) || reach_kind[key] != REACH_FIND) return;
  reach_found_local[g] = entry.t_local;
  reach_found_cycle[g] = entry.disp_cycle;
  delay = entry.t_local - reach_offered[g];
  if (delay < reach_delay_min) reach_delay_min = delay;
  if (delay > reach_delay_max) reach_delay_max = delay;
  reach_last_found = g;
  model.gate.restart(g, entry.t_local, 0, REACH_AFTER_NS);
endfunction

function automatic void reach_result(tb_expect_t entry);
  longint unsigned ts;
  longint unsigned key;
  longint signed   slack;
  int unsigned     g;
  reach_case_e     kind;
  bit              pass;
  reason_e         reason;
  logic            [2:0] ipv;
  if (!entry.res.handle_valid) return;
  g   = entry.res.handle;
  ts  = hm_ref_psfp::linearize(entry.desc.ts_sec, entry.desc.ts_ns);
  key = reach_key(g, ts);
  if (!reach_kind.exists(key)) return;
  kind = reach_case_e'(reach_kind[key]);
  pass = REACH_IPV[kind] >= 0;
  reason = kind == REACH_FIND ? REASON_ECC : kind == REACH_HOLD ? REASON_GATE_CLOSED : REASON_NONE;
  ipv = pass ? 3'(REACH_IPV[kind]) : entry.desc.pcp;
  reach_seen[kind]++;

  check(entry.res.pass == pass && entry.res.reason == reason && entry.res.ipv == ipv, $sformatf(
        "gate %0d stamped %s: the model gives pass %0d %s IPV %0d, the rule %s",
        g,
        reach_at(ts),
        entry.res.pass,
        entry.res.reason.name(),
        entry.res.ipv,
        reach_rule(kind)
        ));
  if (kind != REACH_FIND) begin
    check(entry.t_local + REACH_AHEAD >= ts, $sformatf(
          "gate %0d stamped %s dispatched out of range at %s",
          g,
          reach_at(ts),
          reach_at(entry.t_local)
          ));
  end
  if (kind == REACH_SECOND) begin
    slack = longint'(entry.t_local + REACH_AHEAD) - longint'(ts);
    if (slack < reach_slack_min) reach_slack_min = slack;
    if (slack > reach_slack_max) reach_slack_max = slack;
  end

  if (res_pass == pass && res_reason == reason && res_ipv == ipv) return;
  reach_wrong[kind]++;
  reach_round_wrong[kind]++;
  if (reach_printed >= REACH_PRINT_LIMIT) return;
  reach_printed++;
  $display($sformatf({"CASE round %0d gate %0d: error found by the frame of cycle %0d at T_local ",
                      "%s, frame of cycle %0d stamped %s at T_local %s: expected %s, seen pass ",
                      "%0d %s IPV %0d"}, reach_round, g, reach_found_cycle[g],
                       reach_at(reach_found_local[g]), entry.disp_cycle, reach_at(ts),
                       reach_at(entry.t_local), reach_rule(kind), res_pass, res_reason.name(),
                       res_ipv));
endfunction

// Seen at the falling edge: a dispatch of the edge before, and the result
// that the scoreboard takes at the next edge
task automatic reach_watch();
  int leaving;
  while (reach_watching) begin
    @(negedge clk);
    if (expected.size() > 0 && expected[$].disp_cycle == cycle - 1) reach_dispatched(expected[$]);
    leaving = leaving_entry();
    if (leaving >= 0) reach_result(expected[leaving]);
  end
endtask

// ROUND
// First cycle at or after earliest at the given place in an engine round
function automatic longint unsigned reach_change_time(longint unsigned earliest,
                                                      int unsigned residue);
  longint unsigned at;
  at = cycle + ((earliest - ptp_now()) * PS_PER_NS + CYCLE_PS - 1) / CYCLE_PS;
  at += (residue + REACH_VISIT - at % REACH_VISIT) % REACH_VISIT;
  return ptp_now() + (at - cycle) * CYCLE_PS / PS_PER_NS;
endfunction

task automatic reach_round_run(int unsigned r);
  gate_cfg_t       cfg;
  longint unsigned change;
  longint unsigned last;
  longint unsigned step;
  longint unsigned lead;
  longint unsigned offer;
  longint unsigned deadline;
  longint unsigned keys         [$];
  int unsigned     probe_gate   [$];
  longint unsigned probe_ts     [$];
  reach_case_e     probe_kind   [$];
  int unsigned     by_found     [$];
  int unsigned     g;
  int unsigned     late;
  longint unsigned found_first;
  longint unsigned found_last;

  reach_round = r;
  reach_offered.delete();
  reach_found_local.delete();
  reach_found_cycle.delete();
  foreach (reach_round_wrong[c]) reach_round_wrong[c] = 0;

  // Open list, the same change time on every gate
  @(negedge clk);
  offer = ptp_now() + (64'd1 << GATE_REF_ALLOW_LOG2) + (r == 0 ? 2 : 1) * REACH_LEAD;
  change = reach_change_time(offer, (r * REACH_SWEEP) % REACH_VISIT);
  reach_change = change;
  for (int k = 0; k < REACH_COUNT; k++) begin
    g = reach_gate(k);
    if (r == 0) begin
      for (int i = 0; i < 3; i++) begin
        gate_entry_write(g, i, gate_entry(1, i + 1, REACH_INTERVAL[i], 0));
      end
    end
    cfg = '0;
    cfg.enable = 1;
    cfg.admin_state = 0;
    cfg.list_len = 3;
    cfg.cycle_time = REACH_CYCLE;
    cfg.base_time = change;
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(cfg), $bits(gate_cfg_t), CERR_NONE);
    hold_change(g);
    check(model.gate.change_time(g) == change, $sformatf(
          "round %0d: gate %0d change at %0d, expected %0d",
          r,
          g,
          model.gate.change_time(g),
          change
          ));
  end

  // Taken on every gate
  wait_gate_time(change - REACH_QUIET);
  ecc_counts(corr_seen, uncorr_seen);
  reg_write(REG_INT_STATUS, ECC_IRQ_BITS);
  step = r < REACH_SPREAD_ROUNDS ? REACH_SPREAD[r] : REACH_BACK_TO_BACK;
  last = change - REACH_REWRITE_NS - 1 - REACH_OFFER;
  wait_gate_time(last - (REACH_COUNT - 1) * step - REACH_GAP);
  for (int k = 0; k < REACH_COUNT; k++) begin
    g = reach_gate(k);
    check(model.gate.take_state(g, ptp_now()) == hm_ref_gate::TAKE_YES, $sformatf(
          "round %0d: gate %0d has not surely taken its change at %s", r, g, reach_at(ptp_now())));
  end

  // Errors, found one gate after the other
  for (int k = 0; k < REACH_COUNT; k++) begin
    offer = last - (REACH_COUNT - 1 - k) * step;
    if (k < REACH_COUNT - 1 && step < REACH_GAP) offer -= REACH_GAP - step;
    reach_wait(offer);
    reach_plant(reach_gate((k + r) % REACH_COUNT), (k + r) % hm_gate_pkg::WIN_SLOTS);
  end
  deadline = cycle + 4_000;
  while (reach_found_local.num() < REACH_COUNT && cycle < deadline) @(posedge clk);
  check(reach_found_local.num() == REACH_COUNT, $sformatf(
        "round %0d: %0d finding frames dispatched, expected %0d",
        r,
        reach_found_local.num(),
        REACH_COUNT
        ));

  // Each restart before C, and those that can fall in its last 400 ns
  late = 0;
  found_first = '1;
  found_last = 0;
  foreach (reach_found_local[gate]) begin
    longint unsigned found;
    found = reach_found_local[gate];
    check(found + REACH_REWRITE_NS < change, $sformatf(
          "round %0d: gate %0d found its error at %s, so its restart can come after C",
          r,
          gate,
          reach_at(found)
          ));
    if (found + REACH_REWRITE_NS + REACH_LATE >= change) late++;
    if (found < found_first) found_first = found;
    if (found > found_last) found_last = found;
    keys.push_back((change - found) * 128 + gate);
  end
  reach_late_total += late;
  keys.sort();
  foreach (keys[i]) by_found.push_back(keys[i] % 128);
  keys.delete();

  // Latest finding frames first at C + 2,000, one cycle apart, then the
  // rest, each as early as the range and the rewrite allow. Offers lead by
  // the shortest delay from offer to dispatch of the finding frames.
  foreach (by_found[i]) begin
    probe_gate.push_back(by_found[i]);
    probe_kind.push_back(REACH_SECOND);
  end
  foreach (by_found[i]) begin
    probe_gate.push_back(by_found[i]);
    probe_kind.push_back(REACH_FIRST_END);
  end
  foreach (by_found[i]) begin
    probe_gate.push_back(by_found[i]);
    probe_kind.push_back(REACH_HOLD);
    probe_gate.push_back(by_found[i]);
    probe_kind.push_back(REACH_START);
  end
  foreach (by_found[i]) begin
    probe_gate.push_back(by_found[i]);
    probe_kind.push_back(REACH_THIRD);
  end
  lead = reach_delay_min;
  foreach (probe_gate[i]) begin
    longint unsigned ts;
    ts = change + REACH_OFFSET[probe_kind[i]];
    probe_ts.push_back(ts);
    offer = ts - REACH_AHEAD;
    if (probe_kind[i] inside {REACH_SECOND, REACH_FIRST_END}) begin
      offer = change + REACH_OFFSET[REACH_SECOND] - REACH_AHEAD + i * REACH_BACK_TO_BACK;
    end
    if (offer < model.gate.resync_by(probe_gate[i])) offer = model.gate.resync_by(probe_gate[i]);
    keys.push_back((offer - lead) * 128 + i);
  end
  keys.sort();
  foreach (keys[j]) begin
    int unsigned i;
    i = keys[j] % 128;
    reach_wait(keys[j] / 128);
    reach_send(probe_gate[i], probe_ts[i], probe_kind[i]);
  end
  wait_gate_time(change + REACH_OFFSET[REACH_THIRD] + 2_000);
  drain();

  // Reports, status after the change
  ecc_expect(0, REACH_COUNT, $sformatf("round %0d", r));
  ecc_last_expect(1, TBL_GATE_WIN, reach_last_found, $sformatf("round %0d", r));
  irq_expect(0, 1, $sformatf("round %0d", r));
  model.gate.advance(ptp_now());
  for (int k = 0; k < REACH_COUNT; k++) begin
    hold_status_check(reach_gate(k), $sformatf("after round %0d", r));
  end
  $display($sformatf({"MEASURE %s round=%0d change=%0d found=%s..%s late_possible=%0d wrong ",
                      "hold=%0d start=%0d first_end=%0d second=%0d third=%0d find=%0d"},
                       test_name, r, change, reach_at(found_first), reach_at(found_last), late,
                       reach_round_wrong[REACH_HOLD], reach_round_wrong[REACH_START],
                       reach_round_wrong[REACH_FIRST_END], reach_round_wrong[REACH_SECOND],
                       reach_round_wrong[REACH_THIRD], reach_round_wrong[REACH_FIND]));
endtask

task automatic test_gate_restart_reach();
  gate_cfg_t       cfg;
  longint unsigned base;
  int unsigned     g;
  start_block();
  reg_write(REG_INT_ENABLE, ECC_IRQ_BITS);
  for (int k = 0; k < REACH_COUNT; k++) begin
    stream_setup(reach_gate(k), 1, filter_cfg(0, 0, reach_gate(k), -1));
  end

  // Two closed entries in force
  base = ptp_now() + (64'd1 << GATE_REF_ALLOW_LOG2) + 2 * REACH_LEAD;
  for (int k = 0; k < REACH_COUNT; k++) begin
    g = reach_gate(k);
    gate_entry_write(g, 0, gate_entry(0, -1, 8_000, 0));
    gate_entry_write(g, 1, gate_entry(0, -1, 8_000, 0));
    cfg = '0;
    cfg.enable = 1;
    cfg.admin_state = 0;
    cfg.list_len = 2;
    cfg.cycle_time = 16_000;
    cfg.base_time = base;
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(cfg), $bits(gate_cfg_t), CERR_NONE);
  end
  for (int k = 0; k < REACH_COUNT; k++) begin
    hold_change(reach_gate(k));
    check(model.gate.change_time(reach_gate(k)) == base, $sformatf(
          "gate %0d change at %0d, expected %0d",
          reach_gate(k),
          model.gate.change_time(reach_gate(k)),
          base
          ));
  end

  foreach (reach_sent[c]) begin
    reach_sent[c]  = 0;
    reach_seen[c]  = 0;
    reach_wrong[c] = 0;
  end
  reach_slack_min = 64'h7FFF_FFFF_FFFF_FFFF;
  reach_slack_max = 0;
  reach_late_total = 0;
  reach_delay_min = '1;
  reach_delay_max = 0;
  reach_printed = 0;
  reach_watching = 1;
  fork
    reach_watch();
  join_none

  // Each round once the copy-back of the change before it has ended
  for (int r = 0; r < REACH_ROUNDS; r++) begin
    wait_gate_time((r == 0 ? base : reach_change) + REACH_COPY_SPAN);
    reach_round_run(r);
  end
  reach_watching = 0;

  // Every case seen, and each as its rule gives
  for (int c = 0; c < REACH_CASES; c++) begin
    reach_case_e kind;
    kind = reach_case_e'(c);
    $display("MEASURE %s case=%s sent=%0d seen=%0d wrong=%0d", test_name, kind.name(),
             reach_sent[c], reach_seen[c], reach_wrong[c]);
    check(reach_seen[c] > 0 && reach_seen[c] == reach_sent[c], $sformatf(
          "%s: %0d frames sent, %0d results seen", kind.name(), reach_sent[c], reach_seen[c]));
    check(reach_wrong[c] == 0, $sformatf(
          "%s: %0d of %0d frames not %s",
          kind.name(),
          reach_wrong[c],
          reach_seen[c],
          reach_rule(kind)
          ));
  end
  $display("MEASURE %s late_possible=%0d second_slack_ns=%0d..%0d offer_delay_ns=%0d..%0d",
           test_name, reach_late_total, reach_slack_min, reach_slack_max, reach_delay_min,
           reach_delay_max);
  check(reach_late_total > 0, "no restart could fall within 400 ns before its change");
  check(model.range_count == 0, "a frame was out of range");
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
endtask
