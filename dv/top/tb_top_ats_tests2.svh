// ATS TESTS: REVIEW FINDINGS, ECC AND RECOVERY
task automatic ats_test2(string name);
  // verilog_format: off
  case (name)
    `ifdef TB_TEST_ats_review_sweep
    "ats_review_sweep":    fork test_ats_review_sweep(); join
    `endif
    `ifdef TB_TEST_ats_review_recovery
    "ats_review_recovery": fork test_ats_review_recovery(); join
    `endif
    `ifdef TB_TEST_ats_review_ptp
    "ats_review_ptp":      fork test_ats_review_ptp(); join
    `endif
    `ifdef TB_TEST_ats_review_ecc
    "ats_review_ecc":      fork test_ats_review_ecc(); join
    `endif
    `ifdef TB_TEST_ats_review_checks
    "ats_review_checks":   fork test_ats_review_checks(); join
    `endif
    `ifdef TB_TEST_ats_ecc
    "ats_ecc":             fork test_ats_ecc(); join
    `endif
    `ifdef TB_TEST_ats_recovery
    "ats_recovery":        fork test_ats_recovery(); join
    `endif
    `ifdef TB_TEST_ats_ecc_group
    "ats_ecc_group":       fork test_ats_ecc_group(); join
    `endif
    `ifdef TB_TEST_ats_load_traffic
    "ats_load_traffic":    fork test_ats_load_traffic(); join
    `endif
    default:               fail($sformatf("unknown test %s", name));
  endcase
  // verilog_format: on
endtask

function automatic bit ats_delayed(ats_frame_t frame);
  return frame.res.elig_valid && frame.res.elig_time != hm_ref_ats::round_up(frame.arrival);
endfunction

task automatic ats_wait_visit(int unsigned row, longint unsigned limit, output bit seen);
  int unsigned visits;
  visits = seq_visits_of(row);
  for (longint unsigned i = 0; i < limit && seq_visits_of(row) == visits; i++) @(posedge clk);
  seen = seq_visits_of(row) != visits;
endtask

// SWEEP RAISES
// Schedulers A and B lie half a sweep pass apart, and so do C and D. After
// a few frames all four stay idle for several sweep passes, so the visits
// raise their state to the floor again and again. Right after a visit of A
// the rate of A and B drops from 10 Gb/s to 100 Mb/s, which multiplies the
// full bucket by 100, and four frames of the burst size must still pass at
// their arrival on both while a fifth waits. Right after a visit of C, a
// frame longer than the CBS of C and D must pass at its arrival on both, and
// the next frame waits for its whole excess. The same outcome on the
// scheduler visited last and on the one visited half a pass before shows
// that the visits change nothing.
localparam int unsigned SWP_A = 100;
localparam int unsigned SWP_B = SWP_A + 512;
localparam int unsigned SWP_C = 200;
localparam int unsigned SWP_D = SWP_C + 512;
localparam int unsigned SWP_PASSES = 2;
localparam int unsigned SWP_BURST = 4;
localparam int unsigned SWP_PASS_CYCLES = NUM_ATS_SCHEDS * DEFAULT_SWEEP_PERIOD;

task automatic test_ats_review_sweep();
  int unsigned scheds   [$] = '{SWP_A, SWP_B, SWP_C, SWP_D};
  int unsigned groups   [$] = '{40, 41, 42, 43};
  int unsigned visits   [$];
  int unsigned visits_b;
  ats_frame_t  got      [$];
  ats_frame_t  pair_a   [$];
  ats_frame_t  pair_b   [$];
  bit          seen;
  bit          ok;
  ats_start();
  foreach (scheds[i]) begin
    ats_group_write(groups[i], 1_000_000);
    ats_stream(i, 1, scheds[i]);
  end
  ats_sched_write(SWP_A, ats_cfg(1, 40, 10 * GBPS, SWP_BURST * MAX_FRAME));
  ats_sched_write(SWP_B, ats_cfg(1, 41, 10 * GBPS, SWP_BURST * MAX_FRAME));
  ats_sched_write(SWP_C, ats_cfg(1, 42, GBPS, MIN_FRAME));
  ats_sched_write(SWP_D, ats_cfg(1, 43, GBPS, MIN_FRAME));
  for (int i = 0; i < SWP_BURST; i++) begin
    ats_together('{0, 1, 2, 3}, '{0, 1, 2, 3}, '{MAX_FRAME, MAX_FRAME, MAX_FRAME, MIN_FRAME}, got,
                 ok);
    run_cycles(150);
  end
  drain();

  // Idle over the passes
  foreach (scheds[i]) visits.push_back(seq_visits_of(scheds[i]));
  run_cycles(SWP_PASSES * SWP_PASS_CYCLES);
  foreach (scheds[i]) begin
    check(seq_visits_of(scheds[i]) - visits[i] >= SWP_PASSES, $sformatf(
          "scheduler %0d visited %0d times while idle",
          scheds[i],
          seq_visits_of(
              scheds[i]
          ) - visits[i]
          ));
  end

  // Rate decrease right after a visit of A
  ats_wait_visit(SWP_A, SWP_PASS_CYCLES + 200, seen);
  check(seen, "no visit of scheduler A");
  visits_b = seq_visits_of(SWP_B);
  ats_sched_write(SWP_A, ats_cfg(1, 40, 100 * MBPS, SWP_BURST * MAX_FRAME));
  ats_sched_write(SWP_B, ats_cfg(1, 41, 100 * MBPS, SWP_BURST * MAX_FRAME));
  pair_a.delete();
  pair_b.delete();
  for (int i = 0; i <= SWP_BURST; i++) begin
    ats_together('{0, 1}, '{0, 1}, '{MAX_FRAME, MAX_FRAME}, got, ok);
    foreach (got[k]) begin
      if (got[k].port == 0) pair_a.push_back(got[k]);
      else pair_b.push_back(got[k]);
    end
    run_cycles(130);
  end
  check(seq_visits_of(SWP_B) == visits_b, "scheduler B was visited during its burst");
  check(pair_a.size() == SWP_BURST + 1 && pair_b.size() == SWP_BURST + 1, "burst frames missing");
  for (int i = 0; i < pair_a.size() && i < pair_b.size(); i++) begin
    check(pair_a[i].res.elig_valid && pair_b[i].res.elig_valid, $sformatf(
          "burst frame %0d not passed on both", i));
    check(ats_delayed(pair_a[i]) == (i == SWP_BURST) && ats_delayed(pair_b[i]) == (i == SWP_BURST),
          $sformatf(
          "burst frame %0d held back %0b on A and %0b on B, expected %0b",
          i,
          ats_delayed(
              pair_a[i]
          ),
          ats_delayed(
              pair_b[i]
          ),
          i == SWP_BURST
          ));
  end

  // Frame longer than the CBS right after a visit of C
  ats_wait_visit(SWP_C, SWP_PASS_CYCLES + 200, seen);
  check(seen, "no visit of scheduler C");
  ats_together('{2, 3}, '{2, 3}, '{MAX_FRAME, MAX_FRAME}, pair_a, ok);
  ats_together('{2, 3}, '{2, 3}, '{MIN_FRAME, MIN_FRAME}, pair_b, ok);
  check(pair_a.size() == 2 && pair_b.size() == 2, "long frames missing");
  foreach (pair_a[i])
    check(pair_a[i].res.elig_valid && !ats_delayed(pair_a[i]), $sformatf(
          "long frame on port %0d held back after a visit", pair_a[i].port));
  foreach (pair_b[i])
    check(ats_delayed(pair_b[i]), $sformatf(
          "frame after the long frame on port %0d not held back", pair_b[i].port));
  drain();
  ats_check_all(scheds, groups);
  ats_report();
  ats_require(hm_ref_ats::OUT_VISIT_RAISE, "state raised by a visit");
  ats_require(hm_ref_ats::OUT_LONG, "frame longer than CBS");
endtask

// ATS BEFORE RECOVERY
// Function 0 takes path A on port 0 through scheduler 80, 1 Mb/s with a CBS
// of 64 octets in group 50 with a residence time of 10 us, and path B on
// port 4 through scheduler 81, 10 Gb/s in group 51. A passes only right
// after a reset of its scheduler and is otherwise discarded for its
// residence time, while B always passes ATS. Each number goes over both
// paths, either path first, and must be delivered exactly once. The resets
// fall before numbers that A sends first and before numbers that B sends
// first, so A also passes ATS with a copy that recovery then discards.
localparam int unsigned REC_NUMBERS = 48;

task automatic test_ats_review_recovery();
  int unsigned             scheds   [$] = '{80, 81};
  int unsigned             groups   [$] = '{50, 51};
  int unsigned             delivered[int unsigned];
  int unsigned             a_passes;
  int unsigned             a_held;
  int unsigned             twice;
  logic        [CNT_W-1:0] value;
  ats_start();
  seq_cfg_write(0, seq_cfg(SEQ_ALG_VECTOR, 16, 0, 1_000_000));
  ats_group_write(50, 10_000);
  ats_group_write(51, 10_000);
  ats_sched_write(80, ats_cfg(1, 50, MBPS, MIN_FRAME));
  ats_sched_write(81, ats_cfg(1, 51, 10 * GBPS, 3_000));
  seq_stream(0, 1, 1, filter_cfg(0, 0, -1, -1, 80), 0);
  seq_stream(1, 2, 1, filter_cfg(0, 0, -1, -1, 81), 0);
  for (int n = 0; n < REC_NUMBERS; n++) begin
    if (n % 8 == 0 || n % 8 == 5) ats_sched_reset(80);
    send(n % 2 ? 4 : 0, seq_desc(n % 2 ? 1 : 0, 1, 16'(n)), ptp_now(), 0);
    send(n % 2 ? 0 : 4, seq_desc(n % 2 ? 0 : 1, 1, 16'(n)), ptp_now(), 700);
    run_cycles(250);
  end
  drain();

  a_passes = 0;
  a_held = 0;
  twice = 0;
  foreach (ats_log[i]) begin
    if (!ats_log[i].desc.seq_valid) continue;
    if (ats_log[i].sched == 80 && ats_log[i].res.reason == REASON_RESIDENCE) a_held++;
    if (ats_log[i].sched == 80 && ats_log[i].res.elig_valid) a_passes++;
    if (ats_log[i].res.pass) begin
      if (delivered.exists(ats_log[i].desc.seq_num)) twice++;
      delivered[ats_log[i].desc.seq_num] = 1;
    end
  end
  $display("MEASURE %s numbers=%0d delivered=%0d twice=%0d a_passed=%0d a_held=%0d", test_name,
           REC_NUMBERS, delivered.num(), twice, a_passes, a_held);
  check(delivered.num() == REC_NUMBERS && twice == 0, $sformatf(
        "%0d of %0d numbers delivered, %0d twice", delivered.num(), REC_NUMBERS, twice));
  check(a_held > REC_NUMBERS / 2 && a_passes > 0, $sformatf(
        "path A passed %0d and was held %0d times", a_passes, a_held));
  seq_counter_read(0, SCNT_PASSED, 0, value);
  check(value == REC_NUMBERS, $sformatf("recovery passed %0d", value));
  seq_function_check(0);
  ats_check_all(scheds, groups);
  ats_report();
  seq_report();
  seq_require(hm_ref_seqrec::OUT_DUPLICATE, "duplicate");
endtask

// PTP STEPS
// Four schedulers in two groups under traffic on every port while the PTP
// time steps by +7 us, -5 us, +2 s and -2 s. The ATS time does not move, so
// the model's checks on the eligibility times (burst, order, residence) must
// hold across every step, and the frames dispatched right after each step
// take their arrival at dispatch.
task automatic test_ats_review_ptp();
  int unsigned scheds[$] = '{110, 111, 112, 113};
  int unsigned groups[$] = '{60, 61};
  longint signed steps[$] = '{7_000, -5_000, 2 * longint'(NS_PER_S), -2 * longint'(NS_PER_S)};
  longint unsigned window_before;
  longint unsigned range_before;
  ats_start();
  ats_group_write(60, 40_000);
  ats_group_write(61, 40_000);
  foreach (scheds[i]) begin
    ats_sched_write(scheds[i], ats_cfg(1, groups[i/2], (2 + i) * GBPS, 3_000));
    ats_stream(i, 1 + i % 2, scheds[i]);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic_on(p, p % 4, 1, 1, MIN_FRAME, p < FAST_PORTS ? 300 : 1_522, 0);
  end
  ports[1].lag_ns = 3_000;
  run_cycles(3_000);
  foreach (steps[i]) begin
    window_before = model.ats.outcomes[hm_ref_ats::OUT_WINDOW];
    range_before  = model.range_count;
    step_request  = steps[i];
    run_cycles(3_000);
    check(model.ats.outcomes[hm_ref_ats::OUT_WINDOW] > window_before, $sformatf(
          "no arrival taken at dispatch after the step of %0d ns", steps[i]));
    if (steps[i] > 1_000_000 || steps[i] < -1_000_000) begin
      check(model.range_count > range_before, $sformatf(
            "no descriptor out of range after the step of %0d ns", steps[i]));
    end
    ats_check_all(scheds, groups);
  end
  drain();
  ats_check_all(scheds, groups);
  ats_report();
  ats_require(hm_ref_ats::OUT_DELAYED, "frame held back");
  check(
      model.ats.checked[hm_ref_ats::CHECK_BURST] > 0 && model.ats.checked[hm_ref_ats::CHECK_ORDER] > 0,
      "the model checked no eligibility time");
endtask

// LOST STATE ROWS IN A BURST
// Scheduler 120 takes ports 0 and 1 at line rate, scheduler 121 of the same
// group port 2, and scheduler 122 of another group port 3. A reset of 120
// with both code bits flipped loses its state row in the middle of the
// burst, and later a reset of the group does the same to the group's row.
// The op that finds a lost row rewrites it with the latest time it could
// have held, so no later frame of that scheduler or group passes, and none
// early or out of order, until the host resets the row with a good code.
// Waits until no sweep visit or scrub of the rows falls within the cycles
task automatic ats_quiet_rows(int unsigned rows[$], longint unsigned cycles);
  bit quiet;
  for (int i = 0; i < 200; i++) begin
    quiet = 1;
    foreach (rows[r]) begin
      quiet &= seq_cycles_to_visit(rows[r]) > longint'(cycles) && ecc_scrub_clear(rows[r], cycles);
    end
    if (quiet) return;
    run_cycles(500);
  end
  fail("the rows never stayed clear of the sweep and the scrubber");
endtask

task automatic ecc_lost_phase(int unsigned victims[$], bit group_row);
  longint unsigned lost_cycle;
  longint unsigned reset_cycle;
  int unsigned     passed;
  int unsigned     ecc;
  int unsigned     others;
  ats_quiet_rows('{120, 70}, 3_000);
  inject(INJECT_DOUBLE);
  if (group_row) ats_group_reset(70);
  else ats_sched_reset(120);
  lost_cycle = ats_cmd_cycle;
  inject(0);
  run_cycles(2_000);
  if (group_row) ats_group_reset(70);
  else ats_sched_reset(120);
  reset_cycle = ats_cmd_cycle;
  ecc_expect(0, 1, group_row ? "lost group state row" : "lost scheduler state row");
  ecc_last_expect(1, group_row ? TBL_ATS_GRP_ST : TBL_ATS_ST, group_row ? 70 : 120,
                  group_row ? "lost group state row" : "lost scheduler state row");
  passed = 0;
  ecc = 0;
  others = 0;
  foreach (ats_log[i]) begin
    if (ats_log[i].cycle <= lost_cycle || ats_log[i].cycle >= reset_cycle) continue;
    if (!ats_log[i].reached) continue;
    if (ats_log[i].sched inside {victims}) begin
      passed += ats_log[i].res.elig_valid;
      ecc += ats_log[i].res.reason == REASON_ECC;
    end else begin
      others += ats_log[i].res.elig_valid;
    end
  end
  $display("MEASURE %s %s passed=%0d ecc=%0d others_passed=%0d", test_name,
           group_row ? "group_row" : "sched_row", passed, ecc, others);
  check(passed == 0, $sformatf("%0d frames passed on a row rewritten with the latest time", passed
        ));
  check(ecc == 1, $sformatf("%0d frames dropped for the lost row, expected one", ecc));
  check(others > 0, "the other schedulers passed nothing");
  run_cycles(2_000);
endtask

task automatic test_ats_review_ecc();
  int unsigned scheds[$] = '{120, 121, 122};
  int unsigned groups[$] = '{70, 71};
  longint unsigned passed_after;
  ats_start();
  reg_write(REG_INT_ENABLE, ECC_IRQ_BITS);
  ecc_counts(corr_seen, uncorr_seen);
  ats_group_write(70, 20_000);
  ats_group_write(71, 20_000);
  ats_sched_write(120, ats_cfg(1, 70, 5 * GBPS, 3_000));
  ats_sched_write(121, ats_cfg(1, 70, 2 * GBPS, 3_000));
  ats_sched_write(122, ats_cfg(1, 71, 2 * GBPS, 3_000));
  ats_stream(0, 1, 120);
  ats_stream(1, 2, 120);
  ats_stream(2, 1, 121);
  ats_stream(3, 1, 122);
  traffic_on(0, 0, 1, 1, MIN_FRAME, 200, 0);
  traffic_on(1, 1, 1, 2, MIN_FRAME, 200, 0);
  traffic_on(2, 2, 1, 1, MIN_FRAME, 300, 0);
  traffic_on(3, 3, 1, 1, MIN_FRAME, 300, 0);
  run_cycles(2_000);
  ecc_lost_phase('{120}, 0);
  passed_after = ats_passed_of(120);
  run_cycles(1_000);
  check(ats_passed_of(120) > passed_after, "scheduler 120 passed nothing after its reset");
  ecc_lost_phase('{120, 121}, 1);
  drain();
  irq_expect(0, 1, "lost state rows");
  ats_check_all(scheds, groups);
  ats_report();
  ats_require(hm_ref_ats::OUT_RESTART, "lost state row rewritten");
  ats_require(hm_ref_ats::OUT_ECC_STATE, "frame on a lost state row");
endtask

// THE MODEL'S CHECKS
// Scheduler 130 at 40 Gb/s with a CBS of 64 octets and a residence time of
// 30 ns takes minimum frames from every port, where each frame lasts
// 12.8 ns and the eligibility time is rounded up to the ns. Scheduler 131
// at 2 Gb/s with a CBS of 100 octets
// takes frames of 64 to 1,522 octets, most of them longer than its CBS.
// The model checks every eligibility time of both (burst bound, order,
// residence, rounding), and none may fail.
task automatic test_ats_review_checks();
  int unsigned     scheds      [$] = '{130, 131};
  int unsigned     groups      [$] = '{80, 81};
  longint unsigned long_before;
  ats_start();
  ats_group_write(80, 30);
  ats_group_write(81, 30_000);
  ats_sched_write(130, ats_cfg(1, 80, ATS_RATE_MAX, MIN_FRAME));
  ats_sched_write(131, ats_cfg(1, 81, 2 * GBPS, 100));
  for (int p = 0; p < NUM_PORTS; p++) ats_stream(p, 1 + p % 2, 130);
  ats_stream(20, 1, 131);
  ats_stream(21, 2, 131);
  for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, p, 1, 1, MIN_FRAME, MIN_FRAME, 0);
  run_cycles(5_000);
  drain();
  ats_check_all(scheds, groups);
  long_before = model.ats.outcomes[hm_ref_ats::OUT_LONG];
  traffic_on(0, 20, 1, 1, MIN_FRAME, MAX_FRAME, 500);
  traffic_on(1, 21, 1, 2, MIN_FRAME, MAX_FRAME, 500);
  run_cycles(20_000);
  drain();
  ats_check_all(scheds, groups);
  ats_report();
  check(model.ats.outcomes[hm_ref_ats::OUT_LONG] > long_before + 20,
        "too few frames longer than CBS");
  ats_require(hm_ref_ats::OUT_DELAYED, "frame held back");
  ats_require(hm_ref_ats::OUT_RESIDENCE, "residence discard");
  for (int k = 0; k < hm_ref_ats::CHECK_KINDS; k++) begin
    check(model.ats.checked[k] > 100, $sformatf(
          "the model made %0d checks of kind %0d", model.ats.checked[k], k));
  end
  check(ats_same_sched > 0, "no two frames of one scheduler dispatched in consecutive cycles");
endtask

// ECC IN THE ATS TABLES
// One and two flipped code bits in each of the five tables, written by the
// host with ECC_INJECT while ports 0 and 1 send frames of the scheduler
// under test: a configuration write for the two configuration tables, a
// reset for the two state tables and a read-and-clear for the counters.
// Each case takes a scheduler and a group whose sweep visit and scrub lie
// beyond it, so only frames and the host read the rows.
localparam longint unsigned AECC_CASE = 4_000;

int unsigned aecc_used[$];

function automatic bit aecc_clear(int unsigned row, int unsigned counter_rows);
  if (seq_cycles_to_visit(row) < longint'(AECC_CASE) + 2_000) return 0;
  if (!ecc_scrub_clear(row, AECC_CASE)) return 0;
  for (int c = 0; c < counter_rows; c++) begin
    if (!ecc_scrub_clear(row * NUM_ATS_CNT + c, AECC_CASE)) return 0;
  end
  return 1;
endfunction

function automatic int unsigned aecc_pick(int unsigned first, int unsigned last,
                                          int unsigned counter_rows);
  for (int unsigned r = last; r >= first; r--) begin
    if (!(r inside {aecc_used}) && aecc_clear(r, counter_rows)) begin
      aecc_used.push_back(r);
      return r;
    end
  end
  fail($sformatf("no row from %0d to %0d free of the sweep and the scrubber", first, last));
  return last;
endfunction

function automatic int unsigned aecc_frames(int unsigned s, longint unsigned from);
  int unsigned n;
  n = 0;
  foreach (ats_log[i]) n += ats_log[i].cycle >= from && ats_log[i].reached && ats_log[i].sched == s;
  return n;
endfunction

function automatic int unsigned aecc_reason(int unsigned s, longint unsigned from, reason_e r);
  int unsigned n;
  n = 0;
  foreach (ats_log[i]) begin
    n += ats_log[i].cycle >= from && ats_log[i].reached && ats_log[i].sched == s &&
        ats_log[i].res.reason == r;
  end
  return n;
endfunction

task automatic aecc_case(table_e tbl, bit uncorr);
  int unsigned                  s;
  int unsigned                  g;
  int unsigned                  frames;
  int unsigned                  index;
  longint unsigned              start;
  string                        what;
  logic            [ CNT_W-1:0] value;
  logic            [DATA_W-1:0] rdata;
  ats_cfg_t                     c;
  what = $sformatf("%s %s", uncorr ? "double-bit" : "single-bit", tbl.name());
  s = aecc_pick(700, NUM_ATS_SCHEDS - 1, NUM_ATS_CNT);
  g = aecc_pick(120, NUM_ATS_GROUPS - 1, 0);
  c = ats_cfg(1, g, 3 * GBPS, 2_000);
  ats_group_write(g, 30_000);
  ats_sched_write(s, c);
  filter_write(0, filter_cfg(0, 0, -1, -1, s));
  filter_write(1, filter_cfg(0, 0, -1, -1, s));
  traffic_on(0, 0, 1, 1, MIN_FRAME, 300, 200);
  traffic_on(1, 1, 1, 2, MIN_FRAME, 300, 200);
  run_cycles(500);
  ecc_expect(0, 0, {what, ": set up"});

  // A frame that takes the counter row from the read-and-clear in flight
  // would count nothing, so the counters are cleared in a pause
  if (tbl == TBL_ATS_CNT) begin
    stop_traffic();
    drain();
  end
  inject(uncorr ? INJECT_DOUBLE : INJECT_SINGLE);
  case (tbl)
    TBL_ATS_CFG:     ats_sched_write(s, c);
    TBL_ATS_ST:      ats_sched_reset(s);
    TBL_ATS_GRP_CFG: ats_group_write(g, 30_000);
    TBL_ATS_GRP_ST:  ats_group_reset(g);
    default:         counter_read(TBL_ATS_CNT, s * NUM_ATS_CNT + ACNT_PASSED, 1, value);
  endcase
  start = ats_cmd_cycle + 1;
  inject(0);
  if (tbl == TBL_ATS_CNT) begin
    run_cycles(100);
    traffic_on(0, 0, 1, 1, MIN_FRAME, 300, 200);
    traffic_on(1, 1, 1, 2, MIN_FRAME, 300, 200);
  end
  run_cycles(1_500);
  stop_traffic();
  drain();
  frames = aecc_frames(s, start);
  index = tbl == TBL_ATS_CNT ? s * NUM_ATS_CNT : tbl inside {TBL_ATS_GRP_CFG, TBL_ATS_GRP_ST} ? g : s;
  $display("MEASURE %s %s frames=%0d ecc_drops=%0d", test_name, what, frames, aecc_reason(
           s, start, REASON_ECC));
  check(frames > 20, $sformatf("%s: only %0d frames reached the scheduler", what, frames));
  if (uncorr && tbl inside {TBL_ATS_ST, TBL_ATS_GRP_ST, TBL_ATS_CNT}) ecc_rise(0, 0, 1, 1, what);
  else if (uncorr) ecc_rise(0, 0, 1, frames, what);
  else ecc_rise(1, frames, 0, 0, what);
  ecc_last_expect(uncorr, tbl, index, what);
  if (uncorr && tbl inside {TBL_ATS_CFG, TBL_ATS_GRP_CFG}) begin
    check(aecc_reason(s, start, REASON_ECC) == frames, $sformatf(
          "%s: %0d of %0d frames dropped with REASON_ECC",
          what,
          aecc_reason(
              s, start, REASON_ECC
          ),
          frames
          ));
  end else if (uncorr && tbl != TBL_ATS_CNT) begin
    check(aecc_reason(s, start, REASON_ECC) == 1, $sformatf(
          "%s: %0d frames dropped with REASON_ECC, expected one",
          what,
          aecc_reason(
              s, start, REASON_ECC
          )
          ));
  end else begin
    check(aecc_reason(s, start, REASON_ECC) == 0, {what, ": frames dropped with REASON_ECC"});
  end
  irq_expect(!uncorr, uncorr, what);

  // Rewritten with a good code, after which the host reads find nothing
  ats_sched_write(s, c);
  ats_group_write(g, 30_000);
  ats_sched_reset(s);
  ats_group_reset(g);
  counter_read(TBL_ATS_CNT, s * NUM_ATS_CNT + ACNT_RESIDENCE, 1, value);
  ats_check_all('{s}, '{g});
  table_read(TBL_ATS_CFG, s, $bits(ats_cfg_t), rdata);
  ecc_expect(0, 0, {what, ": rows rewritten"});
endtask

task automatic test_ats_ecc();
  table_e tables[$] = '{TBL_ATS_CFG, TBL_ATS_ST, TBL_ATS_GRP_CFG, TBL_ATS_GRP_ST, TBL_ATS_CNT};
  ats_start();
  reg_write(REG_INT_ENABLE, ECC_IRQ_BITS);
  aecc_used.delete();
  ats_stream(0, 1, -1);
  ats_stream(1, 2, -1);
  ecc_counts(corr_seen, uncorr_seen);
  foreach (tables[i]) begin
    aecc_case(tables[i], 0);
    aecc_case(tables[i], 1);
  end
  ats_report();
  ats_require(hm_ref_ats::OUT_ECC_CFG, "frame on a lost configuration row");
  ats_require(hm_ref_ats::OUT_ECC_GROUP_CFG, "frame on a lost group configuration row");
  ats_require(hm_ref_ats::OUT_ECC_STATE, "frame on a lost state row");
  ats_require(hm_ref_ats::OUT_COUNTERS_LOST, "counter row lost");
endtask

// Two schedulers of one group on a group configuration row written with
// both code bits flipped, with frames of both in consecutive cycles. Every
// frame of either scheduler must be dropped with REASON_ECC.
task automatic test_ats_ecc_group();
  int unsigned     scheds  [$];
  int unsigned     g;
  longint unsigned start;
  int unsigned     frames;
  int unsigned     dropped;
  ats_start();
  aecc_used.delete();
  scheds.push_back(aecc_pick(700, NUM_ATS_SCHEDS - 1, NUM_ATS_CNT));
  scheds.push_back(aecc_pick(700, NUM_ATS_SCHEDS - 1, NUM_ATS_CNT));
  g = aecc_pick(120, NUM_ATS_GROUPS - 1, 0);
  ats_group_write(g, 30_000);
  foreach (scheds[k]) ats_sched_write(scheds[k], ats_cfg(1, g, 3 * GBPS, 2_000));
  ats_stream(0, 1, scheds[0]);
  ats_stream(1, 2, scheds[1]);

  inject(INJECT_DOUBLE);
  ats_group_write(g, 30_000);
  start = ats_cmd_cycle + 1;
  inject(0);
  traffic_on(0, 0, 1, 1, MIN_FRAME, MIN_FRAME, 0);
  traffic_on(1, 1, 1, 2, MIN_FRAME, MIN_FRAME, 0);
  run_cycles(3_000);
  stop_traffic();
  drain();

  frames  = 0;
  dropped = 0;
  foreach (scheds[k]) begin
    frames += aecc_frames(scheds[k], start);
    dropped += aecc_reason(scheds[k], start, REASON_ECC);
  end
  $display("MEASURE %s frames=%0d ecc_drops=%0d same_group=%0d", test_name, frames, dropped,
           ats_same_group);
  check(frames > 100, $sformatf("only %0d frames reached the two schedulers", frames));
  check(dropped == frames, $sformatf("%0d of %0d frames dropped with REASON_ECC", dropped, frames));
  check(ats_same_group > 0, "no frames of the two schedulers in consecutive cycles");

  ats_group_write(g, 30_000);
  ats_check_all(scheds, '{g});
  ats_report();
  ats_require(hm_ref_ats::OUT_ECC_GROUP_CFG, "frame on a lost group configuration row");
endtask

// RECOVERY AND ATS TOGETHER
// Four functions, each with path A on a fast port through a 50 Mb/s
// scheduler with a CBS of two frames and a residence time of 20 us, and
// path B on a slow port through a 10 Gb/s scheduler. Numbers come every
// 2 us over both paths with random lags, so A is held past its residence
// time in most rounds and B always passes ATS. Every number must reach the
// egress exactly once.
localparam int unsigned RA_FUNCS = 4;
localparam int unsigned RA_ROUNDS = 150;

task automatic test_ats_recovery();
  int unsigned             scheds   [$];
  int unsigned             groups   [$];
  int unsigned             delivered[int unsigned];
  int unsigned             twice;
  int unsigned             via_a;
  int unsigned             held_a;
  int unsigned             key;
  logic        [CNT_W-1:0] value;
  ats_start();
  for (int f = 0; f < RA_FUNCS; f++) begin
    seq_cfg_write(f, seq_cfg(seq_alg_e'(f % 2), 8, 0, 1_000_000));
    ats_group_write(90 + f, 20_000);
    ats_group_write(94, 20_000);
    ats_sched_write(140 + f, ats_cfg(1, 90 + f, 50 * MBPS, 2 * MAX_FRAME));
    ats_sched_write(150 + f, ats_cfg(1, 94, 10 * GBPS, 6_000));
    seq_stream(2 * f, 1, 1, filter_cfg(0, 0, -1, -1, 140 + f), f);
    seq_stream(2 * f + 1, 2, 1, filter_cfg(0, 0, -1, -1, 150 + f), f);
    scheds.push_back(140 + f);
    scheds.push_back(150 + f);
    groups.push_back(90 + f);
  end
  groups.push_back(94);
  for (int r = 0; r < RA_ROUNDS; r++) begin
    for (int f = 0; f < RA_FUNCS; f++) begin
      send(f, seq_desc(2 * f, 1, 16'(r)), ptp_now(), $urandom_range(800));
      send(FAST_PORTS + f, seq_desc(2 * f + 1, 1, 16'(r)), ptp_now(), $urandom_range(800));
    end
    run_cycles(200);
  end
  drain();

  twice  = 0;
  via_a  = 0;
  held_a = 0;
  foreach (ats_log[i]) begin
    if (!ats_log[i].desc.seq_valid || !ats_log[i].reached) continue;
    key = (ats_log[i].sched % 10) * 65_536 + ats_log[i].desc.seq_num;
    if (ats_log[i].sched < 150 && ats_log[i].res.reason == REASON_RESIDENCE) held_a++;
    if (ats_log[i].res.pass) begin
      via_a += ats_log[i].sched < 150;
      if (delivered.exists(key)) twice++;
      delivered[key] = 1;
    end
  end
  $display("MEASURE %s delivered=%0d of %0d twice=%0d via_a=%0d held_a=%0d", test_name,
           delivered.num(), RA_FUNCS * RA_ROUNDS, twice, via_a, held_a);
  check(delivered.num() == RA_FUNCS * RA_ROUNDS && twice == 0, $sformatf(
        "%0d of %0d numbers delivered, %0d twice", delivered.num(), RA_FUNCS * RA_ROUNDS, twice));
  check(held_a > 0 && via_a > 0, "path A was never held or never delivered");
  for (int f = 0; f < RA_FUNCS; f++) begin
    seq_counter_read(f, SCNT_PASSED, 0, value);
    check(value == RA_ROUNDS, $sformatf("function %0d passed %0d", f, value));
    seq_function_check(f);
  end
  ats_check_all(scheds, groups);
  ats_report();
  seq_report();
endtask

// LOADS UNDER TRAFFIC
// Every port sends minimum frames at line rate on six schedulers in three
// groups, two of them shaped below the rate they are offered. The host runs
// reads, writes and resets of the ATS rows of those schedulers and groups,
// and resets and reads of a scheduler and a group without frames. The
// burst of each command goes on with a load of the ATS time after none to
// four repeated writes of ATS_TIME_MID, and every eighth round loads the
// time on its own instead. The loads go forward and back in turn, so they
// take hold in cycles with a frame and now and then in the cycle in which
// the command enters the pipeline, and the model must apply both at the
// loaded time. A read of an idle row returns a floor, which shows the ATS
// time of the read or of the reset before it. The rounds go on until a load
// has met a command, up to a limit. Pauses without loads let the arrival
// window close.
localparam int unsigned ALT_SCHED_FIRST = 400;
localparam int unsigned ALT_SCHEDS = 6;
localparam int unsigned ALT_GROUP_FIRST = 60;
localparam int unsigned ALT_GROUPS = 3;
localparam int unsigned ALT_IDLE_SCHED = ALT_SCHED_FIRST + ALT_SCHEDS;
localparam int unsigned ALT_IDLE_GROUP = ALT_GROUP_FIRST + ALT_GROUPS;
localparam int unsigned ALT_ROUNDS = 60;
localparam int unsigned ALT_ROUNDS_MAX = 240;
localparam int unsigned ALT_PAUSE_EVERY = 20;
localparam int unsigned ALT_PAUSE_CYCLES = 1_000;
localparam int unsigned ALT_PAD_MAX = 4;
localparam int unsigned ALT_SHIFT_MIN_NS = 64;
localparam int unsigned ALT_SHIFT_MAX_NS = 16_000;

function automatic ats_cfg_t alt_cfg(int unsigned k, bit slow);
  /*verilator no_inline_task*/
  longint unsigned rate;
  rate = k < 2 ? (4 + k) * GBPS : (12 + 4 * k) * GBPS;
  if (slow) rate = rate / 2;
  return ats_cfg(1, ALT_GROUP_FIRST + k % ALT_GROUPS, rate, 1_000 + 600 * k);
endfunction

function automatic int unsigned alt_residence(int unsigned g, bit short_stay);
  /*verilator no_inline_task*/
  return short_stay ? 3_000 + 1_000 * g : 40_000 + 10_000 * g;
endfunction

function automatic logic [ATS_TIME_W-1:0] alt_target(bit back);
  logic [ATS_TIME_W-1:0] shift;
  shift = ATS_TIME_W'($urandom_range(ALT_SHIFT_MIN_NS, ALT_SHIFT_MAX_NS)) << ATS_FRAC;
  return back ? ats_now() - shift : ats_now() + shift;
endfunction

// The load follows the CMD write closely, because a command enters the
// pipeline within a few cycles of it
task automatic alt_load_cmd(bit back, cmd_op_e op, table_e tbl, int unsigned index,
                            logic [DATA_W-1:0] wdata, int unsigned bits);
  logic        [ATS_TIME_W-1:0] target;
  logic        [          15:0] tail_addr[$];
  logic        [          31:0] tail_data[$];
  int unsigned                  pads;
  cmd_err_e                     err;
  logic        [    DATA_W-1:0] rdata;

  target = alt_target(back);
  reg_write(REG_ATS_TIME_LO, target[31:0]);
  reg_write(REG_ATS_TIME_MID, target[63:32]);
  pads = $urandom_range(ALT_PAD_MAX);
  repeat (pads) begin
    tail_addr.push_back(REG_ATS_TIME_MID);
    tail_data.push_back(target[63:32]);
  end
  tail_addr.push_back(REG_ATS_TIME_HI);
  tail_data.push_back(32'(target[71:64]));
  host_cmd_tail(op, tbl, index, wdata, words_of(bits), tail_addr, tail_data, err, rdata);
  check(err == CERR_NONE, $sformatf(
        "%s on %s[%0d] gave %s", op.name(), tbl.name(), index, err.name()));
endtask

// One round of commands, each with its load. An idle row is read after a
// reset or on its own. A read raises the row to its floor, so after a load
// back in time a read returns what an earlier read left, above the floor.
task automatic alt_round(int unsigned round, output int unsigned loads);
  int unsigned    k;
  int unsigned    s;
  int unsigned    g;
  bit             back;
  ats_cfg_t       sched_cfg;
  ats_group_cfg_t group_cfg;
  int unsigned    choice;

  k = $urandom_range(ALT_SCHEDS - 1);
  s = ALT_SCHED_FIRST + k;
  g = ALT_GROUP_FIRST + k % ALT_GROUPS;
  back = round % 2;
  choice = $urandom_range(10);
  loads = choice inside {7, 8} ? 2 : 1;
  case (choice)
    0: alt_load_cmd(back, CMD_READ, TBL_ATS_ST, s, '0, $bits(ats_state_t));
    1: alt_load_cmd(back, CMD_READ, TBL_ATS_GRP_ST, g, '0, $bits(ats_group_state_t));
    2: begin
      alt_load_cmd(back, CMD_READ, TBL_ATS_CNT, s * NUM_ATS_CNT + $urandom_range(NUM_ATS_CNT - 1),
                   '0, CNT_W);
    end
    3: begin
      sched_cfg = alt_cfg(k, $urandom_range(1));
      alt_load_cmd(back, CMD_WRITE, TBL_ATS_CFG, s, DATA_W'(sched_cfg), $bits(ats_cfg_t));
    end
    4: begin
      group_cfg.max_residence = ATS_RES_W'(alt_residence(k % ALT_GROUPS, $urandom_range(3) == 0));
      alt_load_cmd(back, CMD_WRITE, TBL_ATS_GRP_CFG, g, DATA_W'(group_cfg), $bits(ats_group_cfg_t));
    end
    5: alt_load_cmd(back, CMD_RESET, TBL_ATS_ST, s, '0, 0);
    6: alt_load_cmd(back, CMD_RESET, TBL_ATS_GRP_ST, g, '0, 0);
    7: begin
      alt_load_cmd(back, CMD_RESET, TBL_ATS_ST, ALT_IDLE_SCHED, '0, 0);
      alt_load_cmd(!back, CMD_READ, TBL_ATS_ST, ALT_IDLE_SCHED, '0, $bits(ats_state_t));
    end
    8: begin
      alt_load_cmd(back, CMD_RESET, TBL_ATS_GRP_ST, ALT_IDLE_GROUP, '0, 0);
      alt_load_cmd(!back, CMD_READ, TBL_ATS_GRP_ST, ALT_IDLE_GROUP, '0, $bits(ats_group_state_t));
    end
    9: alt_load_cmd(back, CMD_READ, TBL_ATS_ST, ALT_IDLE_SCHED, '0, $bits(ats_state_t));
    default: begin
      alt_load_cmd(back, CMD_READ, TBL_ATS_GRP_ST, ALT_IDLE_GROUP, '0, $bits(ats_group_state_t));
    end
  endcase
endtask

task automatic test_ats_load_traffic();
  int unsigned scheds[$];
  int unsigned groups[$];
  longint unsigned loads_before;
  int unsigned loads_issued;
  int unsigned loads;
  int unsigned round;
  ats_start();
  for (int g = 0; g < ALT_GROUPS; g++) begin
    ats_group_write(ALT_GROUP_FIRST + g, alt_residence(g, 0));
    groups.push_back(ALT_GROUP_FIRST + g);
  end
  for (int k = 0; k < ALT_SCHEDS; k++) begin
    ats_sched_write(ALT_SCHED_FIRST + k, alt_cfg(k, 0));
    scheds.push_back(ALT_SCHED_FIRST + k);
  end
  for (int s = 0; s < 2 * NUM_PORTS; s++) begin
    ats_stream(s, 1 + (s / 2) % 2, ALT_SCHED_FIRST + s % ALT_SCHEDS);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    ports[p].round_robin = 1;
    traffic_on(p, 2 * p, 2, 1 + p % 2, MIN_FRAME, MIN_FRAME, 0);
  end
  run_cycles(2_000);

  loads_before = ats_loads;
  loads_issued = 0;
  round = 0;
  while (round < ALT_ROUNDS || (ats_loads_ats_command == 0 && round < ALT_ROUNDS_MAX)) begin
    if (round % 8 == 7) begin
      ats_time_load(alt_target(round % 2));
      loads_issued++;
    end else begin
      alt_round(round, loads);
      loads_issued += loads;
    end
    if (round % ALT_PAUSE_EVERY == ALT_PAUSE_EVERY - 1) begin
      run_cycles(ALT_PAUSE_CYCLES);
      ats_state_check(ALT_SCHED_FIRST + round % ALT_SCHEDS);
    end
    round++;
  end
  drain();
  ats_check_all(scheds, groups);
  ats_report();
  $display("MEASURE %s loads_issued=%0d loads_on_frame=%0d loads_on_command=%0d", test_name,
           loads_issued, ats_loads_frame, ats_loads_command);
  check(ats_loads - loads_before == loads_issued, $sformatf(
        "%0d loads answered, %0d issued", ats_loads - loads_before, loads_issued));
  check(ats_loads_frame > 0, "no load took hold in the cycle of a frame on a scheduler");
  check(ats_loads_ats_command > 0, "no load took hold in the cycle of a command on an ATS row");
  ats_require(hm_ref_ats::OUT_DELAYED, "frame held back");
  ats_require(hm_ref_ats::OUT_RESIDENCE, "residence discard");
  ats_require(hm_ref_ats::OUT_WINDOW, "arrival taken at dispatch after a load");
endtask
