// SEQUENCE RECOVERY TESTS: TIMER, LATENT ERRORS, HISTORY, ORDER, ECC AND RESET
task automatic seq_test2(string name);
  // verilog_format: off
  case (name)
    `ifdef TB_TEST_seq_timer
    "seq_timer":        fork test_seq_timer(); join
    `endif
    `ifdef TB_TEST_seq_latent
    "seq_latent":       fork test_seq_latent(1); join
    `endif
    `ifdef TB_TEST_sweep_seq_latent
    "sweep_seq_latent": fork test_seq_latent(0); join
    `endif
    `ifdef TB_TEST_seq_history
    "seq_history":      fork test_seq_history(); join
    `endif
    `ifdef TB_TEST_seq_order
    "seq_order":        fork test_seq_order(); join
    `endif
    `ifdef TB_TEST_seq_ecc
    "seq_ecc":          fork test_seq_ecc(); join
    `endif
    `ifdef TB_TEST_scrub_seq_ecc
    "scrub_seq_ecc":    fork test_scrub_seq_ecc(); join
    `endif
    `ifdef TB_TEST_seq_reset
    "seq_reset":        fork test_seq_reset(); join
    `endif
    `ifdef TB_TEST_seq_scrub_inject
    "seq_scrub_inject": fork test_seq_scrub_inject(); join
    `endif
    default:            fail($sformatf("unknown test %s", name));
  endcase
  // verilog_format: on
endtask

// RESET TIMER
// Five functions with the shortest timeout. Functions 0 and 4 (match) get a
// duplicate one tick before the timeout and the same number again at it,
// which is then accepted as the first after a reset. Function 2 is reset by
// the host halfway and takes a frame exactly at the timeout, function 3 is
// reset by the host and stays silent, and function 1 stays silent over
// several sweep passes.
localparam int unsigned TIMER_FUNCS = 5;
localparam int unsigned TIMER_PATHS = 7;
localparam int unsigned TIMER_PASSES = 4;
localparam int unsigned TIMER_LEAD = 20;  // ticks from the setup to the first frame
localparam int unsigned TIMER_HOST_RESET = 400;
localparam int unsigned TIMER_FIRST_HANDLE = 400;

function automatic int unsigned timer_handle(int unsigned path);
  /*verilator no_inline_task*/
  return TIMER_FIRST_HANDLE + path;
endfunction

// Scenario check on the model, so that the test fails when its stimulus
// misses the case it is written for
function automatic void timer_expect(int unsigned f, int unsigned passed, int unsigned discarded,
                                     int unsigned resets, string what);
  check(model.seq.counter(f, SCNT_PASSED) == passed &&
          model.seq.counter(f, SCNT_DISCARDED) == discarded &&
          model.seq.counter(f, SCNT_RESETS) == resets, $sformatf(
        "%s: the model counted %0d passed, %0d discarded and %0d resets on function %0d",
        what,
        model.seq.counter(f, SCNT_PASSED),
        model.seq.counter(f, SCNT_DISCARDED),
        model.seq.counter(f, SCNT_RESETS),
        f
        ));
endfunction

task automatic test_seq_timer();
  int unsigned       path_func   [TIMER_PATHS] = '{0, 0, 1, 2, 3, 4, 4};
  logic [TICK_W-1:0] first       [TIMER_FUNCS];
  logic [TICK_W-1:0] base;
  logic [ CNT_W-1:0] value;
  logic [      31:0] data;
  longint unsigned   pass_cycles;
  seq_alg_e          alg;
  start_block();

  // A tick length below the minimum reads back as the minimum
  seq_tick_write(16'd10);
  reg_expect(REG_SEQ_TICK, 32'(TICK_DIV_MIN), "SEQ_TICK written below the minimum");
  reg_read(REG_SEQ_TICK_COUNT, data);

  for (int f = 0; f < TIMER_FUNCS; f++) begin
    alg = (f == 1 || f == 4) ? SEQ_ALG_MATCH : SEQ_ALG_VECTOR;
    seq_cfg_write(f, seq_cfg(alg, 8, 0, SEQ_PERIOD_MIN));
  end
  for (int j = 0; j < TIMER_PATHS; j++) begin
    seq_stream(timer_handle(j), 1 + j % 2, 0, filter_cfg(0, 0, -1, -1), path_func[j]);
  end

  // First accepted frame of every function
  base = seq_tick + TIMER_LEAD;
  first = '{base, base + 4, base + 6, base + 8, base + 2};
  seq_send_at(first[0], 0, timer_handle(0), 1, 16'd100);
  seq_send_at(first[4], 1, timer_handle(5), 1, 16'd7);
  seq_send_at(first[1], 2, timer_handle(2), 1, 16'd500);
  seq_send_at(first[2], 3, timer_handle(3), 1, 16'd40);
  seq_send_at(first[3], 0, timer_handle(4), 1, 16'd60);
  run_cycles(LATENCY + 8);
  for (int f = 0; f < TIMER_FUNCS; f++) seq_state_check(f);

  // Host resets halfway through the timeouts of functions 2 and 3
  seq_wait_tick(base + TIMER_HOST_RESET);
  seq_reset(2);
  seq_reset(3);
  seq_state_check(2);
  seq_state_check(3);
  reg_read(REG_SEQ_TICK_COUNT, data);

  // One tick before the timeout and exactly at it
  seq_send_at(first[0] + SEQ_PERIOD_MIN - 1, 1, timer_handle(1), 1, 16'd100);
  seq_send_at(first[0] + SEQ_PERIOD_MIN, 0, timer_handle(0), 1, 16'd100);
  seq_send_at(first[4] + SEQ_PERIOD_MIN - 1, 2, timer_handle(6), 1, 16'd7);
  seq_send_at(first[4] + SEQ_PERIOD_MIN, 1, timer_handle(5), 1, 16'd7);
  seq_send_at(first[2] + SEQ_PERIOD_MIN, 3, timer_handle(3), 1, 16'd9_000);
  drain();
  for (int f = 0; f < TIMER_FUNCS; f += 2) seq_function_check(f);
  timer_expect(0, 2, 1, 1, "vector function around its timeout");
  timer_expect(4, 2, 1, 1, "match function around its timeout");
  timer_expect(2, 2, 0, 1, "host reset, then a frame at the timeout");

  // Silent functions 1 and 3 over several sweep passes
  pass_cycles = model.sweep_rows() * sweep_period;
  for (int pass = 0; pass < TIMER_PASSES; pass++) begin
    run_cycles(pass_cycles);
    seq_counter_read(1, SCNT_RESETS, 0, value);
    seq_counter_read(3, SCNT_RESETS, 0, value);
    reg_read(REG_SEQ_TICK_COUNT, data);
  end
  seq_state_check(1);
  seq_state_check(3);
  timer_expect(1, 1, 0, 1, "silent function");
  timer_expect(3, 1, 0, 1, "host reset, then silence");
  check(seq_visits_of(1) >= TIMER_PASSES && seq_visits_of(3) >= TIMER_PASSES, $sformatf(
        "functions 1 and 3 were visited %0d and %0d times", seq_visits_of(1), seq_visits_of(3)));

  // After the silence any number is accepted as the first after a reset
  seq_send_at(seq_tick + 3, 2, timer_handle(2), 1, 16'd20_000);
  seq_send_at(seq_tick + 3, 0, timer_handle(4), 1, 16'd30_000);
  drain();
  for (int f = 0; f < TIMER_FUNCS; f++) seq_function_check(f);
  timer_expect(1, 2, 0, 1, "first frame after the silence");
  timer_expect(3, 2, 0, 1, "first frame after the silence");

  seq_report();
  $display("MEASURE %s first_tick=%0d timeout_ticks=%0d visits_f1=%0d visits_f3=%0d", test_name,
           base, SEQ_PERIOD_MIN, seq_visits_of(1), seq_visits_of(3));
  seq_require(hm_ref_seqrec::OUT_TIMEOUT_FRAME, "timeout served by a frame");
  seq_require(hm_ref_seqrec::OUT_TIMEOUT_VISIT, "timeout served by a sweep visit");
endtask

// LATENT ERROR DETECTION
// Function 6 gets every number over path A and, while both paths work, the
// same number over path B one tick later. With path B cut the difference
// grows by one per number, so the first test point raises the flag. Frames
// are aimed at ticks counted from the configuration write. A second run
// starts the same traffic later after reset, so the sweep visits fall on
// other ticks, and must give the same flag, interrupt, state and counters.
localparam int unsigned LAT_FUNC = 6;
localparam int unsigned LAT_PATH_A = 420;
localparam int unsigned LAT_PATH_B = 421;
localparam int unsigned LAT_PORT_A = 0;
localparam int unsigned LAT_PORT_B = 1;
localparam int unsigned LAT_TEST = SEQ_PERIOD_MIN;
localparam int unsigned LAT_RESET = 3 * SEQ_PERIOD_MIN / 2;
localparam int unsigned LAT_DIFF = 10;
localparam int unsigned LAT_DIFF_REARMED = 20;
localparam int unsigned LAT_STEP = 16;  // ticks between numbers
localparam int unsigned LAT_SHIFT = 23_917;  // cycles by which the second run starts later
localparam int unsigned LAT_RUNS = 2;

logic [63:0] lat_seen[LAT_RUNS][$];  // what each run read, ticks taken from the arming
logic [TICK_W-1:0] lat_visits[LAT_RUNS][$];
logic [SEQ_NUM_W-1:0] lat_next;
logic [TICK_W-1:0] lat_armed;

function automatic seq_cfg_t lat_cfg(int unsigned diff);
  /*verilator no_inline_task*/
  return seq_latent(seq_cfg(SEQ_ALG_VECTOR, 16, 0, 100_000), 2, diff, LAT_TEST, LAT_RESET);
endfunction

task automatic lat_one(longint unsigned t);
  seq_send_at(TICK_W'(t), LAT_PORT_A, LAT_PATH_A, 1, lat_next);
  lat_next++;
endtask

// A number every LAT_STEP ticks from first on, before last
task automatic lat_traffic(longint unsigned first, longint unsigned last, bit both);
  for (longint unsigned t = first; t < last; t += LAT_STEP) begin
    seq_send_at(TICK_W'(t), LAT_PORT_A, LAT_PATH_A, 1, lat_next);
    if (both) seq_send_at(TICK_W'(t + 1), LAT_PORT_B, LAT_PATH_B, 1, lat_next);
    lat_next++;
  end
endtask

// The latent error bit of INT_STATUS and the interrupt line, once the last
// frame has passed the recovery stage
task automatic lat_irq(int unsigned run, bit raised, string what);
  logic [31:0] status;
  run_cycles(LATENCY + 8);
  reg_read(REG_INT_STATUS, status);
  check(status[IRQ_LATENT] == model.int_status[IRQ_LATENT], $sformatf(
        "%s: INT_STATUS latent error bit %0b, model %0b",
        what,
        status[IRQ_LATENT],
        model.int_status[IRQ_LATENT]
        ));
  check(irq == status[IRQ_LATENT], $sformatf("%s: interrupt line %0b", what, irq));
  check(model.int_status[IRQ_LATENT] == raised, $sformatf(
        "%s: the test needs the latent error bit %s", what, raised ? "set" : "clear"));
  lat_seen[run].push_back(64'(status[IRQ_LATENT]));
  lat_visits[run].push_back(seq_visit_tick.exists(LAT_FUNC) ?
                              seq_visit_tick[LAT_FUNC] - lat_armed : '0);
endtask

task automatic lat_state(int unsigned run, bit flag, string what);
  seq_state_t s;
  seq_state_read(LAT_FUNC, s);
  check(model.seq.st[LAT_FUNC].lat_flag == flag, $sformatf(
        "%s: the test needs the latent error flag %s", what, flag ? "set" : "clear"));
  lat_seen[run].push_back({s.take_any, s.timer_run, s.lat_run, s.lat_flag, 12'd0, s.rec_seq, 32'(
                          s.lat_acc)});
  lat_seen[run].push_back({s.lat_test_tick - lat_armed, s.lat_reset_tick - lat_armed});
endtask

task automatic lat_counters(int unsigned run);
  logic [CNT_W-1:0] value;
  for (int c = 0; c < NUM_SEQ_CNT; c++) begin
    seq_counter_read(LAT_FUNC, seq_cnt_e'(c), 0, value);
    lat_seen[run].push_back(64'(value));
  end
endtask

task automatic lat_run(int unsigned run, longint unsigned shift);
  longint unsigned a;
  start_block();
  run_cycles(shift);
  reg_write(REG_INT_ENABLE, 32'd1 << IRQ_LATENT);
  seq_stream(LAT_PATH_A, 1, 0, filter_cfg(0, 0, -1, -1), LAT_FUNC);
  seq_stream(LAT_PATH_B, 2, 0, filter_cfg(0, 0, -1, -1), LAT_FUNC);
  lat_next = 16'd65_500;
  seq_cfg_write(LAT_FUNC, lat_cfg(LAT_DIFF));
  lat_armed = model.seq.st[LAT_FUNC].lat_test_tick - LAT_TEST;
  a = lat_armed;

  // Path B cut: the flag and the interrupt rise at the first test point
  lat_traffic(a + LAT_STEP, a + LAT_TEST - 8, 0);
  seq_wait_tick(TICK_W'(a + LAT_TEST - 6));
  lat_state(run, 0, "before the first test point");
  lat_one(a + LAT_TEST - 1);
  lat_irq(run, 0, "one tick before the first test point");
  lat_one(a + LAT_TEST);
  lat_irq(run, 1, "at the first test point");
  lat_state(run, 1, "at the first test point");

  // Both paths: the reset point clears the difference, the host clears the
  // flag, and the next test passes
  lat_traffic(a + LAT_TEST + LAT_STEP, a + LAT_RESET + 8, 1);
  lat_state(run, 1, "after the reset point");
  seq_flag_clear(LAT_FUNC);
  reg_write(REG_INT_STATUS, 32'd1 << IRQ_LATENT);
  lat_irq(run, 0, "flag cleared");
  lat_traffic(a + LAT_RESET + LAT_STEP, a + 2 * LAT_TEST + 1, 1);
  lat_irq(run, 0, "second test point with both paths");
  lat_state(run, 0, "second test point with both paths");
  lat_counters(run);

  // Path B cut again: the test and the reset point fall on one tick, and the
  // test sees the difference from before the reset
  lat_traffic(a + 2 * LAT_TEST + LAT_STEP, a + 3 * LAT_TEST + 1, 0);
  lat_irq(run, 1, "test and reset point together");
  lat_state(run, 1, "test and reset point together");

  // A configuration write re-arms both points at its own tick
  seq_flag_clear(LAT_FUNC);
  reg_write(REG_INT_STATUS, 32'd1 << IRQ_LATENT);
  seq_cfg_write(LAT_FUNC, lat_cfg(LAT_DIFF_REARMED));
  lat_armed = model.seq.st[LAT_FUNC].lat_test_tick - LAT_TEST;
  a = lat_armed;
  lat_state(run, 0, "configuration rewritten");
  lat_traffic(a + LAT_STEP, a + LAT_TEST - 8, 0);
  lat_one(a + LAT_TEST - 1);
  lat_irq(run, 0, "one tick before the re-armed test point");
  lat_one(a + LAT_TEST);
  lat_irq(run, 1, "at the re-armed test point");
  lat_state(run, 1, "at the re-armed test point");
  drain();
  lat_counters(run);
  seq_function_check(LAT_FUNC);
  check(model.seq.counter(LAT_FUNC, SCNT_LATENT_RESETS) == 2, $sformatf(
        "the model served %0d latent error reset points, the test needs 2",
        model.seq.counter(LAT_FUNC, SCNT_LATENT_RESETS)
        ));
  seq_report();
endtask

task automatic test_seq_latent(bit rerun);
  int unsigned runs;
  int unsigned differ;
  bit          shifted;
  runs = rerun ? LAT_RUNS : 1;
  for (int run = 0; run < runs; run++) begin
    lat_seen[run].delete();
    lat_visits[run].delete();
    lat_run(run, run == 0 ? 0 : LAT_SHIFT);
  end
  seq_require(hm_ref_seqrec::OUT_LAT_PASS, "latent error test within the threshold");
  seq_require(hm_ref_seqrec::OUT_LAT_FAIL, "latent error test above the threshold");
  seq_require(hm_ref_seqrec::OUT_LAT_FLAG, "latent error flag raised");
  seq_require(hm_ref_seqrec::OUT_LAT_RESET, "latent error reset point");
  if (runs < 2) return;

  // Same observations, sweep visits at other ticks
  check(lat_seen[0].size() == lat_seen[1].size(), $sformatf(
        "the runs read %0d and %0d values", lat_seen[0].size(), lat_seen[1].size()));
  differ = 0;
  for (int i = 0; i < lat_seen[0].size() && i < lat_seen[1].size(); i++) begin
    if (lat_seen[0][i] != lat_seen[1][i]) begin
      differ++;
      fail($sformatf("reading %0d differs between the runs: 0x%016h and 0x%016h", i, lat_seen[0][i],
                     lat_seen[1][i]));
    end
  end
  shifted = lat_visits[0].size() != lat_visits[1].size();
  for (int i = 0; i < lat_visits[0].size() && i < lat_visits[1].size(); i++) begin
    shifted |= lat_visits[0][i] != lat_visits[1][i];
  end
  check(shifted, "the sweep visited the function at the same ticks in both runs");
  $display("MEASURE %s readings=%0d differing=%0d", test_name, lat_seen[0].size(), differ);
endtask

// HISTORY LENGTH CHANGES
// Function 8 with a history of 16 accepts 100 and then 110, which leaves
// bits 0 and 10 to 15 set. Shortened to 4, the state read still shows the
// upper bits, and once the length is raised again with no history write
// between, the step uses them: 100 is a duplicate and 105 is accepted late.
// The second round lets a frame write the history under the short length,
// which clears the upper bits, so after the raise 100 is accepted late.
localparam int unsigned HIST_FUNC = 8;
localparam int unsigned HIST_HANDLE = 440;
localparam int unsigned HIST_LONG = 16;
localparam int unsigned HIST_SHORT = 4;

task automatic hist_frame(logic [SEQ_NUM_W-1:0] n);
  send(0, seq_desc(HIST_HANDLE, 1, n), ptp_now(), 100);
  run_cycles(200);
endtask

task automatic hist_length(int unsigned len);
  seq_cfg_write(HIST_FUNC, seq_cfg(SEQ_ALG_VECTOR, len, 0, 100_000));
endtask

task automatic test_seq_history();
  longint unsigned duplicates;
  longint unsigned late;
  start_block();
  hist_length(HIST_LONG);
  seq_stream(HIST_HANDLE, 1, 0, filter_cfg(0, 0, -1, -1), HIST_FUNC);
  hist_frame(16'd100);
  hist_frame(16'd110);
  seq_state_check(HIST_FUNC);
  check(model.seq.st[HIST_FUNC].history == 32'h0000_FC01, $sformatf(
        "the model holds history %08h after 100 and 110", model.seq.st[HIST_FUNC].history));

  // Shorter, then longer again with no history write between
  hist_length(HIST_SHORT);
  seq_state_check(HIST_FUNC);
  hist_frame(16'd100);
  hist_length(HIST_LONG);
  duplicates = seq_outcome(hm_ref_seqrec::OUT_DUPLICATE);
  late = seq_outcome(hm_ref_seqrec::OUT_LATE);
  hist_frame(16'd100);
  hist_frame(16'd105);
  seq_state_check(HIST_FUNC);
  check(seq_outcome(hm_ref_seqrec::OUT_DUPLICATE) == duplicates + 1 &&
          seq_outcome(hm_ref_seqrec::OUT_LATE) == late + 1,
        "the kept upper bits did not decide the two frames in the model");

  // A history write under the short length clears the upper bits
  hist_length(HIST_SHORT);
  hist_frame(16'd109);
  seq_state_check(HIST_FUNC);
  hist_length(HIST_LONG);
  late = seq_outcome(hm_ref_seqrec::OUT_LATE);
  hist_frame(16'd101);
  hist_frame(16'd100);
  drain();
  seq_function_check(HIST_FUNC);
  check(seq_outcome(hm_ref_seqrec::OUT_LATE) == late + 2,
        "the model did not accept both numbers late after the upper bits were cleared");
  seq_report();
  seq_require(hm_ref_seqrec::OUT_ROGUE, "rogue frame under the short history");
endtask

// ORDER UNDER TRAFFIC
// Function 0 takes the copies of one stream from ports 0 to 2 at line rate,
// the paths a few numbers apart. A host reset turns a duplicate into a first
// frame, a read-and-clear splits the passed count, a configuration write
// between vector and match recovery decides whether a late copy is a
// duplicate or accepted, and a map write moves path B between function 0,
// where its frames are mostly duplicates, and function 1, where every frame
// is new. Each probe shows that applying the command at its issue or at its
// completion changes a result.
localparam int unsigned ORDER_HANDLE = 460;
localparam int unsigned ORDER_PATHS = 3;
localparam int unsigned ORDER_ROUNDS = 12;
localparam int unsigned ORDER_MAP_ROUNDS = 8;
localparam int unsigned ORDER_PASSES = 8;
localparam int unsigned ORDER_LAG_NS = 400;

task automatic test_seq_order();
  logic        [CNT_W-1:0] value;
  int unsigned             passes;
  int unsigned             map_passes;
  start_block();
  seq_cfg_write(0, seq_cfg(SEQ_ALG_VECTOR, 32, 0, 100_000));
  seq_cfg_write(1, seq_cfg(SEQ_ALG_VECTOR, 32, 0, 100_000));
  for (int p = 0; p < ORDER_PATHS; p++) begin
    seq_stream(ORDER_HANDLE + p, 1 + p % 2, 0, filter_cfg(0, 0, -1, -1), 0);
    ports[p].round_robin = 1;
    ports[p].seq_on = 1;
    ports[p].lag_max_ns = ORDER_LAG_NS;
    ports[p].seq_next.delete();
    ports[p].seq_next.push_back(16'd65_000);
    traffic_on(p, ORDER_HANDLE + p, 1, 1, MIN_FRAME, MIN_FRAME, 0);
  end
  run_cycles(2_000);

  // A command shows its dispatch point only when a frame whose result it
  // changes lands between its issue and its dispatch, and a pass holds only
  // four commands of each kind. A pass that leaves a probed table without
  // both differences is repeated, a bounded number of times.
  probe_start(TBL_SEQ_ST, TBL_SEQ_CNT, TBL_SEQ_CFG);
  passes = 0;
  do begin
    for (int i = 0; i < ORDER_ROUNDS; i++) begin
      case (i % 3)
        0: seq_reset(0);
        1: seq_counter_read(0, SCNT_PASSED, 1, value);
        default:
        seq_cfg_write(0, seq_cfg((i / 3) % 2 ? SEQ_ALG_VECTOR : SEQ_ALG_MATCH, 32, 0, 100_000));
      endcase
      run_cycles($urandom_range(100, 400));
    end
    passes++;
  end while (!probe_shown() && passes < ORDER_PASSES);
  probe_check("recovery commands");

  probe_start(TBL_SEQ_MAP);
  map_passes = 0;
  do begin
    for (int i = 0; i < ORDER_MAP_ROUNDS; i++) begin
      seq_map_write(ORDER_HANDLE + 1, i % 2 ? 0 : 1);
      run_cycles($urandom_range(100, 400));
    end
    map_passes++;
  end while (!probe_shown() && map_passes < ORDER_PASSES);
  probe_check("map write");
  $display("MEASURE %s passes recovery_commands=%0d map_write=%0d", test_name, passes, map_passes);
  drain();
  seq_function_check(0);
  seq_function_check(1);
  seq_report();
  seq_require(hm_ref_seqrec::OUT_DUPLICATE, "duplicate");
  seq_require(hm_ref_seqrec::OUT_LATE, "late copy accepted");
endtask

// ECC IN THE RECOVERY TABLES
// Paths A and B of the function under test, a stream of another function,
// and a stream that fails its filter's SDU check. Each case takes a
// function whose next sweep visit and scrub lie beyond the case, so that
// only the ops of the test read its rows, except where a case counts the
// visits. The handles lie far above the scrubber's position.
localparam int unsigned ECC_PATH_A = 3_100;
localparam int unsigned ECC_PATH_B = 3_101;
localparam int unsigned ECC_OTHER = 3_102;
localparam int unsigned ECC_SHORT = 3_103;
localparam int unsigned ECC_PORT_A = 4;
localparam int unsigned ECC_PORT_B = 5;
localparam int unsigned ECC_PORT_OTHER = 6;
localparam int unsigned ECC_PORT_SHORT = 7;
localparam int unsigned ECC_SHORT_FILTER = 1_000;
localparam int unsigned ECC_SHORT_SDU = 60;
localparam int unsigned ECC_SCRUB_PERIOD = 256;  // the block's default
localparam int unsigned ECC_FUNC_FIRST = 256;
localparam int unsigned ECC_FRAME_CYCLES = 150;
localparam longint unsigned ECC_QUIET = 40_000;
localparam longint unsigned ECC_TIMER_CYCLES = 200_000;
localparam longint unsigned ECC_VISIT_SOON = 12_000;

typedef enum {
  SWEEP_QUIET,  // no visit within the cycles
  SWEEP_SOON,   // a visit within ECC_VISIT_SOON, after the first quarter of it
  SWEEP_ANY
} ecc_sweep_e;

int unsigned ecc_used[$];
logic [SEQ_NUM_W-1:0] ecc_next;

// Cycles to the next sweep visit of a function
function automatic longint seq_cycles_to_visit(int unsigned f);
  int unsigned rows;
  int unsigned ahead;
  rows  = model.sweep_rows();
  ahead = (f + rows - sweep_last) % rows;
  if (ahead == 0) ahead = rows;
  return longint'(sweep_last_cycle) + longint'(ahead) * sweep_period - longint'(cycle);
endfunction

function automatic seq_cfg_t ecc_cfg();
  /*verilator no_inline_task*/
  return seq_latent(seq_cfg(SEQ_ALG_VECTOR, 8, 0, SEQ_PERIOD_MIN), 2, 1_000, 5_000, 6_000);
endfunction

// A row the default scrubber does not read within the cycles: one behind it
// in this pass, or far enough ahead
function automatic bit ecc_scrub_clear(int unsigned row, longint unsigned cycles);
  if (scrub_seen && row <= scrub_last) return 1;
  return longint'(row - (scrub_seen ? scrub_last : 0)) * ECC_SCRUB_PERIOD > cycles + 1_000;
endfunction

// Counter rows are taken to lie at the function or at function x 8
function automatic bit ecc_rows_clear(int unsigned f, longint unsigned cycles);
  if (!ecc_scrub_clear(f, cycles)) return 0;
  for (int c = 0; c < NUM_SEQ_CNT; c++) begin
    if (!ecc_scrub_clear(f * NUM_SEQ_CNT + c, cycles)) return 0;
  end
  return 1;
endfunction

function automatic int unsigned ecc_func(longint unsigned cycles, ecc_sweep_e sweep);
  longint to_visit;
  bit     used;
  for (int f = SEQ_FUNCS - 1; f >= int'(ECC_FUNC_FIRST); f--) begin
    used = 0;
    foreach (ecc_used[i]) used |= ecc_used[i] == f;
    to_visit = seq_cycles_to_visit(f);
    if (used || !ecc_rows_clear(f, cycles)) continue;
    if (sweep == SWEEP_QUIET && to_visit < longint'(cycles) + 2_000) continue;
    if (sweep == SWEEP_SOON && (to_visit < ECC_VISIT_SOON / 4 || to_visit > ECC_VISIT_SOON)) continue;
    ecc_used.push_back(f);
    return f;
  end
  fail($sformatf("no function free of the sweep and the scrubber for %0d cycles", cycles));
  return SEQ_FUNCS - 1;
endfunction

task automatic ecc_frame(int unsigned port, int unsigned handle, logic [SEQ_NUM_W-1:0] n);
  send(port, seq_desc(handle, 1, n), ptp_now(), 100);
  run_cycles(ECC_FRAME_CYCLES);
endtask

// Paths A and B of function f, each number once over each path
task automatic ecc_attach(int unsigned f);
  seq_cfg_write(f, ecc_cfg());
  seq_map_write(ECC_PATH_A, f);
  seq_map_write(ECC_PATH_B, f);
endtask

task automatic ecc_pair();
  ecc_frame(ECC_PORT_A, ECC_PATH_A, ecc_next);
  ecc_frame(ECC_PORT_B, ECC_PATH_B, ecc_next);
  ecc_next++;
endtask

task automatic ecc_rise(int unsigned corr_low, int unsigned corr_high, int unsigned uncorr_low,
                        int unsigned uncorr_high, string what);
  int unsigned corr;
  int unsigned uncorr;
  ecc_counts(corr, uncorr);
  check(
      corr - corr_seen >= corr_low && corr - corr_seen <= corr_high &&
        uncorr - uncorr_seen >= uncorr_low && uncorr - uncorr_seen <= uncorr_high,
      $sformatf(
      "%s: counts rose by %0d and %0d, expected %0d to %0d and %0d to %0d",
      what,
      corr - corr_seen,
      uncorr - uncorr_seen,
      corr_low,
      corr_high,
      uncorr_low,
      uncorr_high
      ));
  corr_seen   = corr;
  uncorr_seen = uncorr;
endtask

// A counter row is named by one of its function's counter indexes
task automatic ecc_last_counter(bit uncorr, int unsigned f, string what);
  logic [31:0] value;
  reg_read(REG_ECC_LAST, value);
  if (value[31] || value[30]) ecc_cover.sample(table_e'(value[20:16]), value[31]);
  check(
      value[31] == uncorr && value[30] == !uncorr && value[20:16] == TBL_SEQ_CNT &&
        value[15:0] / NUM_SEQ_CNT == f,
      $sformatf(
      "%s: ECC_LAST 0x%08h, expected %s in TBL_SEQ_CNT[%0d..%0d]",
      what,
      value,
      uncorr ? "uncorrectable" : "correctable",
      f * NUM_SEQ_CNT,
      f * NUM_SEQ_CNT + NUM_SEQ_CNT - 1
      ));
endtask

// Map rows: every identified frame of the handle reads its row, and a frame
// that fails an earlier stage keeps its reason
task automatic ecc_map_case(bit uncorr);
  logic        [       1:0] code;
  string                    kind;
  int unsigned              f;
  logic        [DATA_W-1:0] rdata;
  code = uncorr ? INJECT_DOUBLE : INJECT_SINGLE;
  kind = uncorr ? "double-bit" : "single-bit";
  f = ecc_func(ECC_QUIET, SWEEP_QUIET);
  ecc_attach(f);
  seq_map_write(ECC_SHORT, f);
  ecc_pair();
  drain();
  ecc_expect(0, 0, {kind, " map case set up"});

  inject(code);
  seq_map_write(ECC_PATH_A, f);
  if (uncorr) seq_map_write(ECC_SHORT, f);
  inject(0);
  ecc_expect(0, 0, {kind, " map rows written"});
  if (uncorr) begin
    ecc_frame(ECC_PORT_SHORT, ECC_SHORT, ecc_next);
    ecc_frame(ECC_PORT_SHORT, ECC_SHORT, ecc_next);
  end
  for (int i = 0; i < 3; i++) ecc_pair();
  drain();
  ecc_expect(uncorr ? 0 : 3, uncorr ? 5 : 0, {kind, " map row read by frames"});
  ecc_last_expect(uncorr, TBL_SEQ_MAP, ECC_PATH_A, {kind, " map row read by frames"});
  irq_expect(!uncorr, uncorr, {kind, " map row read by frames"});
  table_read(TBL_SEQ_MAP, ECC_PATH_A, $bits(seq_map_t), rdata);
  ecc_expect(uncorr ? 0 : 1, uncorr ? 1 : 0, {kind, " map row read by the host"});
  irq_expect(!uncorr, uncorr, {kind, " map row read by the host"});

  seq_map_write(ECC_PATH_A, f);
  if (uncorr) seq_map_write(ECC_SHORT, f);
  ecc_pair();
  drain();
  seq_function_check(f);
  ecc_expect(0, 0, {kind, " map rows rewritten"});
  irq_expect(0, 0, {kind, " map rows rewritten"});
endtask

// Configuration row with a single-bit error: read by every frame that
// reaches recovery, by visits and by host commands on the configuration or
// the state, and never written back by them
task automatic ecc_cfg_single_case();
  int unsigned              f;
  int unsigned              visits;
  logic        [DATA_W-1:0] rdata;
  f = ecc_func(ECC_QUIET, SWEEP_QUIET);
  ecc_attach(f);
  ecc_pair();
  drain();
  ecc_expect(0, 0, "single-bit configuration case set up");

  inject(INJECT_SINGLE);
  seq_cfg_write(f, ecc_cfg());
  inject(0);
  ecc_expect(0, 0, "single-bit configuration row written");
  visits = seq_visits_of(f);
  for (int i = 0; i < 3; i++) ecc_pair();
  drain();
  table_read(TBL_SEQ_CFG, f, $bits(seq_cfg_t), rdata);
  seq_state_check(f);
  ecc_expect(8 + seq_visits_of(f) - visits, 0, "single-bit configuration row read");
  ecc_last_expect(0, TBL_SEQ_CFG, f, "single-bit configuration row read");
  irq_expect(1, 0, "single-bit configuration row read");

  seq_cfg_write(f, ecc_cfg());
  ecc_pair();
  drain();
  seq_function_check(f);
  ecc_expect(0, 0, "configuration row rewritten");
endtask

// Configuration row lost: frames of that function are dropped with
// REASON_ECC and change nothing, frames of another function pass, and the
// function goes on from its old state once the row is rewritten
task automatic ecc_cfg_double_case();
  int unsigned              f;
  int unsigned              g;
  int unsigned              visits;
  int unsigned              other_passed;
  longint unsigned          ecc_drops;
  logic        [DATA_W-1:0] rdata;
  logic        [ CNT_W-1:0] value;
  logic        [SEQ_NUM_W-1:0] m;
  f = ecc_func(ECC_QUIET, SWEEP_QUIET);
  g = ecc_func(ECC_QUIET, SWEEP_QUIET);
  ecc_attach(f);
  seq_cfg_write(g, ecc_cfg());
  seq_map_write(ECC_OTHER, g);
  m = 16'd200;
  ecc_pair();
  ecc_frame(ECC_PORT_OTHER, ECC_OTHER, m);
  m++;
  drain();
  ecc_expect(0, 0, "double-bit configuration case set up");

  inject(INJECT_DOUBLE);
  seq_cfg_write(f, ecc_cfg());
  inject(0);
  ecc_expect(0, 0, "double-bit configuration row written");
  visits = seq_visits_of(f);
  ecc_drops = seq_outcome(hm_ref_seqrec::OUT_ECC_CFG);
  other_passed = model.seq.counter(g, SCNT_PASSED);
  for (int i = 0; i < 3; i++) begin
    ecc_pair();
    ecc_frame(ECC_PORT_OTHER, ECC_OTHER, m);
    m++;
  end
  drain();
  for (int c = 0; c < NUM_SEQ_CNT; c++) seq_counter_read(f, seq_cnt_e'(c), 0, value);
  table_read(TBL_SEQ_CFG, f, $bits(seq_cfg_t), rdata);
  ecc_expect(0, 7 + seq_visits_of(f) - visits, "double-bit configuration row read");
  ecc_last_expect(1, TBL_SEQ_CFG, f, "double-bit configuration row read");
  irq_expect(0, 1, "double-bit configuration row read");
  check(seq_outcome(hm_ref_seqrec::OUT_ECC_CFG) - ecc_drops == 6, $sformatf(
        "the model dropped %0d frames on the lost configuration row, the test sent 6",
        seq_outcome(hm_ref_seqrec::OUT_ECC_CFG) - ecc_drops
        ));
  check(model.seq.counter(g, SCNT_PASSED) - other_passed == 3,
        "the model did not pass the frames of the other function");

  // The state was kept, so the next number is judged against it
  seq_cfg_write(f, ecc_cfg());
  ecc_pair();
  drain();
  seq_function_check(f);
  seq_function_check(g);
  ecc_expect(0, 0, "configuration row rewritten");
  irq_expect(0, 0, "configuration row rewritten");
endtask

// Configuration row lost while the reset timer runs out: sweep visits read
// the row and do nothing, and the first frame after the rewrite serves the
// timeout
task automatic ecc_cfg_visit_case();
  int unsigned       f;
  int unsigned       visits;
  logic [TICK_W-1:0] started;
  logic [ CNT_W-1:0] value;
  f = ecc_func(ECC_TIMER_CYCLES, SWEEP_ANY);
  ecc_attach(f);
  ecc_frame(ECC_PORT_A, ECC_PATH_A, ecc_next);
  ecc_next++;
  drain();
  started = model.seq.st[f].timer_tick;
  inject(INJECT_DOUBLE);
  seq_cfg_write(f, ecc_cfg());
  inject(0);
  ecc_expect(0, 0, "configuration row lost with the timer running");
  visits = seq_visits_of(f);

  while (!hm_ref_seqrec::at_or_after(seq_tick, started + SEQ_PERIOD_MIN + 1)) @(posedge clk);
  begin
    int unsigned due;
    due = seq_visits_of(f);
    while (seq_visits_of(f) == due) @(posedge clk);
  end
  run_cycles(LATENCY + 8);
  seq_counter_read(f, SCNT_RESETS, 0, value);
  seq_state_check(f);
  ecc_expect(0, seq_visits_of(f) - visits + 1, "visits to a function with a lost configuration row");
  check(model.seq.counter(f, SCNT_RESETS) == 0 && model.seq.st[f].timer_run,
        "the model served the timeout of a function with a lost configuration row");

  seq_cfg_write(f, ecc_cfg());
  ecc_frame(ECC_PORT_A, ECC_PATH_A, ecc_next + 16'd1_000);
  drain();
  seq_function_check(f);
  ecc_expect(0, 0, "configuration row rewritten after the timeout");
  irq_expect(0, 1, "visits to a function with a lost configuration row");
  check(model.seq.counter(f, SCNT_RESETS) == 1,
        "the model did not serve the timeout once the row was rewritten");
endtask

// State row with a single-bit error, written by a clear or a reset
task automatic ecc_state_single_case();
  int unsigned f;
  f = ecc_func(ECC_QUIET, SWEEP_QUIET);
  ecc_attach(f);
  ecc_pair();
  drain();
  ecc_expect(0, 0, "single-bit state case set up");

  // Found by a frame, which writes the row back
  inject(INJECT_SINGLE);
  seq_flag_clear(f);
  inject(0);
  ecc_expect(0, 0, "single-bit state row written by a clear");
  ecc_pair();
  ecc_pair();
  drain();
  ecc_expect(1, 0, "single-bit state row read by frames");
  ecc_last_expect(0, TBL_SEQ_ST, f, "single-bit state row read by frames");

  // Found by a read, which may leave it for the next frame
  inject(INJECT_SINGLE);
  seq_reset(f);
  inject(0);
  ecc_expect(0, 0, "single-bit state row written by a reset");
  seq_state_check(f);
  ecc_expect(1, 0, "single-bit state row read by the host");
  ecc_pair();
  drain();
  ecc_rise(0, 1, 0, 0, "state row after the host read");
  seq_function_check(f);
  ecc_expect(0, 0, "state row written back");
  irq_expect(1, 0, "single-bit state rows");
endtask

// State row lost: the op that finds it rewrites it and goes on from there
typedef enum {
  FOUND_BY_FRAME,
  FOUND_BY_READ,
  FOUND_BY_RESET,
  FOUND_BY_CLEAR,
  FOUND_BY_CFG_WRITE,
  FOUND_BY_CFG_READ,
  FOUND_KINDS
} ecc_finder_e;

task automatic ecc_state_double_case();
  int unsigned                 f;
  ecc_finder_e                 finder;
  logic        [DATA_W-1:0]    rdata;
  logic        [SEQ_NUM_W-1:0] old;
  f = ecc_func(ECC_QUIET, SWEEP_QUIET);
  ecc_attach(f);
  for (int i = 0; i < 4; i++) ecc_pair();
  drain();
  ecc_expect(0, 0, "double-bit state case set up");

  for (int k = 0; k < FOUND_KINDS; k++) begin
    finder = ecc_finder_e'(k);
    inject(INJECT_DOUBLE);
    seq_flag_clear(f);
    inject(0);
    ecc_expect(0, 0, {finder.name(), ": state row lost"});
    case (finder)
      FOUND_BY_FRAME: begin
        // A number the old state holds as a duplicate is the first after a restart
        old = model.seq.st[f].rec_seq - 16'd2;
        ecc_frame(ECC_PORT_B, ECC_PATH_B, old);
        drain();
        check(model.seq.st[f].rec_seq == old && model.seq.counter(f, SCNT_RESETS) == 0,
              "the model did not restart the function at the frame");
      end
      FOUND_BY_READ: seq_state_check(f);
      FOUND_BY_RESET: seq_reset(f);
      FOUND_BY_CLEAR: seq_flag_clear(f);
      FOUND_BY_CFG_WRITE: seq_cfg_write(f, ecc_cfg());
      default: table_read(TBL_SEQ_CFG, f, $bits(seq_cfg_t), rdata);
    endcase
    ecc_expect(0, 1, {finder.name(), ": lost state row found"});
    ecc_last_expect(1, TBL_SEQ_ST, f, {finder.name(), ": lost state row found"});
    seq_state_check(f);
    ecc_pair();
    drain();
    seq_function_check(f);
    ecc_expect(0, 0, {finder.name(), ": state row rewritten"});
  end
  irq_expect(0, 1, "lost state rows");
endtask

// State row lost by a visit, and state and configuration rows lost together
task automatic ecc_state_visit_case();
  int unsigned f;
  int unsigned visits;
  f = ecc_func(ECC_VISIT_SOON + 4_000, SWEEP_SOON);
  ecc_attach(f);
  visits = seq_visits_of(f);
  inject(INJECT_DOUBLE);
  seq_flag_clear(f);
  inject(0);
  check(visits == seq_visits_of(f), "a visit came before the state row was lost");
  while (seq_visits_of(f) == visits) @(posedge clk);
  run_cycles(LATENCY + 8);
  ecc_expect(0, 1, "lost state row found by a visit");
  ecc_last_expect(1, TBL_SEQ_ST, f, "lost state row found by a visit");
  seq_state_check(f);
  ecc_pair();
  drain();
  seq_function_check(f);
  ecc_expect(0, 0, "state row rewritten by a visit");
  irq_expect(0, 1, "lost state row found by a visit");
endtask

task automatic ecc_both_lost_case();
  int unsigned f;
  f = ecc_func(ECC_QUIET, SWEEP_QUIET);
  ecc_attach(f);
  ecc_pair();
  drain();

  // The configuration write would rewrite a lost state row, so it comes first
  inject(INJECT_DOUBLE);
  seq_cfg_write(f, ecc_cfg());
  seq_flag_clear(f);
  inject(0);
  ecc_expect(0, 1, "configuration row lost, then the state row");
  count_bad.delete();
  ecc_frame(ECC_PORT_A, ECC_PATH_A, ecc_next);
  ecc_next++;
  drain();
  ecc_expect(0, 2, "both rows found by a frame");
  count_bad.push_back('{1, TBL_SEQ_CFG, f});
  count_bad.push_back('{1, TBL_SEQ_ST, f});
  count_last_expect("both rows found by a frame");
  seq_state_check(f);
  ecc_expect(0, 1, "state read with the configuration row lost");
  seq_cfg_write(f, ecc_cfg());
  ecc_pair();
  drain();
  seq_function_check(f);
  ecc_expect(0, 0, "both rows rewritten");
  irq_expect(0, 1, "both rows lost");
endtask

// Counter rows, written by a read-and-clear
task automatic ecc_counter_case();
  int unsigned             f;
  logic        [CNT_W-1:0] value;
  f = ecc_func(ECC_QUIET, SWEEP_QUIET);
  ecc_attach(f);
  for (int i = 0; i < 3; i++) ecc_pair();
  drain();
  ecc_expect(0, 0, "counter case set up");

  // Single-bit: a read may write the row back, a frame's update does
  inject(INJECT_SINGLE);
  seq_counter_read(f, SCNT_PASSED, 1, value);
  inject(0);
  ecc_expect(0, 0, "single-bit counter row written");
  seq_counter_read(f, SCNT_PASSED, 0, value);
  ecc_expect(1, 0, "single-bit counter row read");
  ecc_last_counter(0, f, "single-bit counter row read");
  ecc_pair();
  drain();
  ecc_rise(0, 1, 0, 0, "counter row after the read");
  seq_counter_read(f, SCNT_PASSED, 0, value);
  ecc_expect(0, 0, "counter row written back");
  irq_expect(1, 0, "single-bit counter row");

  // Double-bit, found by a frame: every counter of the function restarts
  inject(INJECT_DOUBLE);
  seq_counter_read(f, SCNT_DISCARDED, 1, value);
  inject(0);
  ecc_expect(0, 0, "double-bit counter row written");
  ecc_pair();
  drain();
  ecc_expect(0, 1, "double-bit counter row found by a frame");
  ecc_last_counter(1, f, "double-bit counter row found by a frame");
  seq_function_check(f);

  // Double-bit, found by a read
  for (int i = 0; i < 2; i++) ecc_pair();
  drain();
  inject(INJECT_DOUBLE);
  seq_counter_read(f, SCNT_PASSED, 1, value);
  inject(0);
  seq_counter_read(f, SCNT_PASSED, 0, value);
  ecc_expect(0, 1, "double-bit counter row found by a read");
  ecc_last_counter(1, f, "double-bit counter row found by a read");
  seq_function_check(f);
  ecc_expect(0, 0, "counter row cleared");
  irq_expect(0, 1, "double-bit counter rows");
  seq_require(hm_ref_seqrec::OUT_COUNTERS_LOST, "counter row lost");
endtask

// Frames of one function in consecutive cycles: only the first reads a
// lost state or counter row from the RAM, the others take the row from it,
// while every frame reads the configuration row
task automatic ecc_seq_burst();
  for (int p = 0; p < FAST_PORTS; p++) begin
    send(p, seq_desc(p % 2 ? ECC_PATH_B : ECC_PATH_A, 1, ecc_next + SEQ_NUM_W'(p / 2)), ptp_now(),
         200);
  end
  ecc_next += 2;
  run_cycles(300);
  drain();
endtask

task automatic ecc_burst_case();
  int unsigned             f;
  int unsigned             runs;
  logic        [CNT_W-1:0] value;
  f = ecc_func(ECC_QUIET, SWEEP_QUIET);
  ecc_attach(f);
  ecc_seq_burst();
  ecc_expect(0, 0, "burst case set up");
  runs = seq_back_to_back;

  inject(INJECT_DOUBLE);
  seq_flag_clear(f);
  inject(0);
  ecc_seq_burst();
  ecc_expect(0, 1, "lost state row read by a burst");
  seq_function_check(f);

  inject(INJECT_DOUBLE);
  seq_counter_read(f, SCNT_PASSED, 1, value);
  inject(0);
  ecc_seq_burst();
  ecc_expect(0, 1, "lost counter row read by a burst");
  seq_function_check(f);

  inject(INJECT_DOUBLE);
  seq_cfg_write(f, ecc_cfg());
  inject(0);
  ecc_seq_burst();
  ecc_expect(0, FAST_PORTS, "lost configuration row read by a burst");
  seq_cfg_write(f, ecc_cfg());
  ecc_seq_burst();
  seq_function_check(f);
  ecc_expect(0, 0, "burst rows rewritten");
  irq_expect(0, 1, "bursts on lost rows");
  check(seq_back_to_back - runs >= 3 * (FAST_PORTS - 1), $sformatf(
        "%0d frames of the function followed another in the next cycle, the bursts need %0d",
        seq_back_to_back - runs,
        3 * (FAST_PORTS - 1)
        ));
endtask

task automatic test_seq_ecc();
  start_block();
  reg_write(REG_INT_ENABLE, ECC_IRQ_BITS);
  ecc_used.delete();
  ecc_next = 16'd65_530;
  seq_stream(ECC_PATH_A, 1, 0, filter_cfg(0, 0, -1, -1), 0);
  seq_stream(ECC_PATH_B, 2, 0, filter_cfg(0, 0, -1, -1), 0);
  seq_stream(ECC_OTHER, 1, 0, filter_cfg(0, 0, -1, -1), 0);
  seq_stream(ECC_SHORT, 1, 0, filter_cfg(0, 0, -1, -1), 0);
  filter_idx_all(ECC_SHORT, ECC_SHORT_FILTER);
  filter_write(ECC_SHORT_FILTER, filter_cfg(ECC_SHORT_SDU, 0, -1, -1));
  ecc_counts(corr_seen, uncorr_seen);
  ecc_expect(0, 0, "clean setup");

  // The longest case first, while the scrubber is low
  ecc_cfg_visit_case();
  ecc_map_case(0);
  ecc_map_case(1);
  ecc_cfg_single_case();
  ecc_cfg_double_case();
  ecc_state_single_case();
  ecc_state_double_case();
  ecc_state_visit_case();
  ecc_both_lost_case();
  ecc_counter_case();
  ecc_burst_case();

  seq_report();
  $display("MEASURE %s cycles=%0d functions=%0d", test_name, cycle, ecc_used.size());
  seq_require(hm_ref_seqrec::OUT_ECC_MAP, "frame dropped on a lost map row");
  seq_require(hm_ref_seqrec::OUT_ECC_CFG, "frame dropped on a lost configuration row");
  seq_require(hm_ref_seqrec::OUT_RESTART_FRAME, "state row restarted by a frame");
  seq_require(hm_ref_seqrec::OUT_RESTART_VISIT, "state row restarted by a visit");
  seq_require(hm_ref_seqrec::OUT_RESTART_COMMAND, "state row restarted by a command");
endtask

// SCRUBBER ON THE RECOVERY TABLES
// The fast-scrub build. Rows of a function just ahead of the scrubber and
// far from the sweep get errors, and the stream of that function has the
// function's number as its handle, so its map row is scrubbed at the same
// op. Counts include every sweep visit and scrub of a row that keeps its
// error.
localparam int unsigned SCRUB_SEQ_AHEAD_MIN = 800;  // rows ahead of the scrubber at the choice
localparam int unsigned SCRUB_SEQ_AHEAD_MAX = 1_000;
localparam longint unsigned SCRUB_SEQ_QUIET = 12_000;

function automatic int unsigned scrub_seq_func(int unsigned avoid[$]);
  bit taken;
  for (int f = 0; f < SEQ_FUNCS; f++) begin
    taken = 0;
    foreach (avoid[i]) taken |= avoid[i] == f;
    if (taken || f <= scrub_last) continue;
    if (f - scrub_last < SCRUB_SEQ_AHEAD_MIN || f - scrub_last > SCRUB_SEQ_AHEAD_MAX) continue;
    if (seq_cycles_to_visit(f) < SCRUB_SEQ_QUIET) continue;
    return f;
  end
  return SEQ_FUNCS;
endfunction

task automatic scrub_seq_pick(output int unsigned f, input int unsigned avoid[$]);
  f = scrub_seq_func(avoid);
  while (f == SEQ_FUNCS) begin
    run_cycles(64);
    f = scrub_seq_func(avoid);
  end
endtask

task automatic test_scrub_seq_ecc();
  int unsigned             f;
  int unsigned             lost;
  int unsigned             kept;
  int unsigned             scrubs;
  int unsigned             visits;
  int unsigned             corr;
  int unsigned             uncorr;
  int unsigned             first_corr;
  int unsigned             none       [$];
  int unsigned             taken      [$];
  logic        [CNT_W-1:0] value;
  logic       [DATA_W-1:0] rdata;
  start_block();
  reg_write(REG_INT_ENABLE, ECC_IRQ_BITS);

  // Single-bit errors in the four rows of one function. The clear reads the
  // configuration row written just before it.
  scrub_seq_pick(f, none);
  seq_stream(f, 1, 0, filter_cfg(0, 0, -1, -1), f);
  seq_cfg_write(f, ecc_cfg());
  send(4, seq_desc(f, 1, 16'd5), ptp_now(), 100);
  drain();
  scrubs = seq_scrubs_of(f);
  visits = seq_visits_of(f);
  ecc_counts(corr_seen, uncorr_seen);
  first_corr = corr_seen;
  inject(INJECT_SINGLE);
  seq_map_write(f, f);
  seq_cfg_write(f, ecc_cfg());
  seq_flag_clear(f);
  seq_counter_read(f, SCNT_PASSED, 1, value);
  inject(0);
  check(seq_scrubs_of(f) == scrubs && seq_visits_of(f) == visits,
        "the scrubber or the sweep reached the rows while they were written");
  ecc_expect(1, 0, "single-bit rows written");
  while (seq_scrubs_of(f) == scrubs) @(posedge clk);
  run_cycles(200);
  check(seq_visits_of(f) == visits, "the sweep visited the function before the scrubber");
  ecc_rise(3, 4, 0, 0, "scrub of the function's rows");
  run_cycles(SCRUB_PASS);
  ecc_counts(corr, uncorr);
  check(corr - first_corr == 5 && uncorr == uncorr_seen, $sformatf(
        "single-bit rows over a pass: counts rose by %0d and %0d, expected 5 and 0",
        corr - first_corr,
        uncorr - uncorr_seen
        ));
  corr_seen = corr;
  count_bad.delete();
  count_bad.push_back('{0, TBL_SEQ_MAP, f});
  count_bad.push_back('{0, TBL_SEQ_CFG, f});
  count_bad.push_back('{0, TBL_SEQ_ST, f});
  for (int c = 0; c < NUM_SEQ_CNT; c++) count_bad.push_back('{0, TBL_SEQ_CNT, f * NUM_SEQ_CNT + c});
  count_last_expect("single-bit rows scrubbed");
  irq_expect(1, 0, "single-bit rows scrubbed");
  run_cycles(SCRUB_PASS);
  ecc_expect(0, 0, "second pass over the corrected rows");
  table_read(TBL_SEQ_MAP, f, $bits(seq_map_t), rdata);
  table_read(TBL_SEQ_CFG, f, $bits(seq_cfg_t), rdata);
  seq_function_check(f);
  ecc_expect(0, 0, "host reads of the corrected rows");

  // Double-bit errors: a lost state and counter row of one function are
  // rewritten once, a lost map and configuration row of another are found
  // by every scrub and visit
  taken.push_back(f);
  scrub_seq_pick(lost, taken);
  taken.push_back(lost);
  scrub_seq_pick(kept, taken);
  seq_stream(lost, 1, 0, filter_cfg(0, 0, -1, -1), lost);
  seq_stream(kept, 2, 0, filter_cfg(0, 0, -1, -1), kept);
  seq_cfg_write(lost, ecc_cfg());
  send(4, seq_desc(lost, 1, 16'd9), ptp_now(), 100);
  drain();
  scrubs = seq_scrubs_of(kept);
  visits = seq_visits_of(kept);
  inject(INJECT_DOUBLE);
  seq_flag_clear(lost);
  seq_counter_read(lost, SCNT_PASSED, 1, value);
  seq_map_write(kept, kept);
  seq_cfg_write(kept, ecc_cfg());
  inject(0);
  ecc_expect(0, 0, "double-bit rows written");
  run_cycles(SCRUB_PASS + 1_000);
  ecc_expect(0, 2 + 2 * (seq_scrubs_of(kept) - scrubs) + seq_visits_of(kept) - visits,
             "double-bit rows over a pass");
  irq_expect(0, 1, "double-bit rows scrubbed");
  seq_function_check(lost);
  ecc_expect(0, 0, "state and counters rewritten");
  table_read(TBL_SEQ_CFG, kept, $bits(seq_cfg_t), rdata);
  ecc_expect(0, 1, "lost configuration row read by the host");

  // A sweep visit or scrub of the function before its rows are rewritten
  // still finds them lost, and only those are counted.
  scrubs = seq_scrubs_of(kept);
  visits = seq_visits_of(kept);
  seq_map_write(kept, kept);
  seq_cfg_write(kept, ecc_cfg());
  run_cycles(LATENCY + 8);
  ecc_counts(corr, uncorr);
  check(corr == corr_seen && uncorr - uncorr_seen <= 2 * (seq_scrubs_of(kept) - scrubs)
        + seq_visits_of(kept) - visits, $sformatf(
        "rows being rewritten: counts rose by %0d and %0d with %0d scrubs and %0d visits",
        corr - corr_seen,
        uncorr - uncorr_seen,
        seq_scrubs_of(kept) - scrubs,
        seq_visits_of(kept) - visits
        ));
  corr_seen   = corr;
  uncorr_seen = uncorr;
  run_cycles(SCRUB_PASS);
  ecc_expect(0, 0, "rows rewritten");
  seq_report();
  seq_require(hm_ref_seqrec::OUT_RESTART_SCRUB, "state row restarted by a scrub");
  seq_require(hm_ref_seqrec::OUT_COUNTERS_LOST, "counter row lost");
endtask

// BLOCK RESET WITH RECOVERY ACTIVE
// Eight ports carry two paths each of four functions with running timers
// and latent error detection. The block is reset in mid-traffic while port
// 11 holds a descriptor, which is then dispatched in the first cycles after
// initialization, with the port's default handle mapped by a command that
// was issued during initialization. Every function must come back in the
// reset state, with zero counters and a tick count from zero.
localparam int unsigned RESET_FUNCS = 4;
localparam int unsigned RESET_PORTS = 8;
localparam int unsigned RESET_HANDLE = 480;
localparam int unsigned RESET_HELD_PORT = 11;
localparam int unsigned RESET_DEFAULT_HANDLE = 490;
localparam int unsigned RESET_RUN_CYCLES = 20_000;

function automatic seq_cfg_t reset_cfg(int unsigned f);
  /*verilator no_inline_task*/
  return seq_latent(seq_cfg(seq_alg_e'(f % 2), 16, 0, SEQ_PERIOD_MIN), 2, 3, SEQ_PERIOD_MIN,
                    2 * SEQ_PERIOD_MIN);
endfunction

task automatic reset_streams();
  for (int p = 0; p < RESET_PORTS; p++) begin
    seq_stream(RESET_HANDLE + p, 1 + p % 2, 0, filter_cfg(0, 0, -1, -1), p / 2);
  end
endtask

task automatic test_seq_reset();
  port_cfg_t   pcfg;
  logic [31:0] data;
  int unsigned held_frames;
  start_block();
  seq_tick_write(16'd300);
  for (int f = 0; f < RESET_FUNCS; f++) seq_cfg_write(f, reset_cfg(f));
  reset_streams();
  for (int p = 0; p < RESET_PORTS; p++) begin
    ports[p].round_robin = 1;
    ports[p].seq_on = 1;
    ports[p].lag_max_ns = 500;
    ports[p].seq_next.delete();
    ports[p].seq_next.push_back(16'(1_000 * (p / 2)));
    traffic_on(p, RESET_HANDLE + p, 1, 1, MIN_FRAME, MIN_FRAME, p < FAST_PORTS ? 200 : 2_000);
  end
  run_cycles(RESET_RUN_CYCLES);
  for (int f = 0; f < RESET_FUNCS; f++) seq_state_check(f);
  check(model.seq.st[0].timer_run && model.seq.st[0].lat_run,
        "function 0 has no running timer or latent error detection before the reset");

  // Reset, with port 11 offering a descriptor in the first cycle after the
  // internal reset and holding it through initialization. One offered before
  // would be taken in the reset delay and lost.
  held_frames = seq_frames_of(RESET_DEFAULT_HANDLE);
  first_offer[RESET_HELD_PORT].desc = seq_desc(RESET_DEFAULT_HANDLE, 1, 16'd5);
  first_offer[RESET_HELD_PORT].desc.port = RESET_HELD_PORT;
  first_offer[RESET_HELD_PORT].check_bound = 0;
  first_offer_ports = 1 << RESET_HELD_PORT;
  first_offer_step = 0;
  first_offer_armed = 1;
  rst_n <= 0;
  run_cycles(3);
  rst_n <= 1;
  to_first_cycle();

  // Registers from the first cycle after the internal reset, and commands
  // that wait for the end of initialization
  reg_read(REG_SEQ_TICK_COUNT, data);
  reg_expect(REG_SEQ_TICK, 32'(TICK_DIV_MIN), "SEQ_TICK after the reset");
  reg_read(REG_STATUS, data);
  check(!data[0], "initialization over before the port configuration was written");
  pcfg = default_port_cfg();
  pcfg.default_valid = 1;
  pcfg.default_handle = RESET_DEFAULT_HANDLE;
  for (int p = 0; p < NUM_PORTS; p++) set_port_cfg(p, p == RESET_HELD_PORT ? pcfg : default_port_cfg());
  seq_cfg_write(0, reset_cfg(0));
  seq_map_write(RESET_DEFAULT_HANDLE, 0);
  for (int f = 1; f < RESET_FUNCS; f++) seq_state_check(f);
  wait_init();
  reg_read(REG_SEQ_TICK_COUNT, data);
  check(seq_frames_of(RESET_DEFAULT_HANDLE) == held_frames + 1,
        "the descriptor held through the reset was not dispatched with the default handle");

  // Back under traffic
  for (int f = 1; f < RESET_FUNCS; f++) seq_cfg_write(f, reset_cfg(f));
  reset_streams();
  run_cycles(2 * model.sweep_rows() * sweep_period);
  drain();
  for (int f = 0; f < 2 * RESET_FUNCS; f++) seq_function_check(f);
  reg_read(REG_SEQ_TICK_COUNT, data);
  seq_report();
  $display("MEASURE %s tick_count=%0d", test_name, data);
  seq_require(hm_ref_seqrec::OUT_FIRST, "first frame after the reset");
endtask
