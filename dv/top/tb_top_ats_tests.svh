// ATS TESTS
task automatic ats_test(string name);
  // verilog_format: off
  case (name)
    `ifdef TB_TEST_line_rate_ats
    "line_rate_ats":    fork test_line_rate_ats(); join
    `endif
    `ifdef TB_TEST_ats_back_to_back
    "ats_back_to_back": fork test_ats_back_to_back(); join
    `endif
    `ifdef TB_TEST_ats_bucket_full
    "ats_bucket_full":  fork test_ats_bucket_full(); join
    `endif
    `ifdef TB_TEST_ats_residence
    "ats_residence":    fork test_ats_residence(); join
    `endif
    `ifdef TB_TEST_ats_ranges
    "ats_ranges":       fork test_ats_ranges(); join
    `endif
    `ifdef TB_TEST_ats_order
    "ats_order":        fork test_ats_order(); join
    `endif
    `ifdef TB_TEST_ats_wrap
    "ats_wrap":         fork test_ats_wrap(); join
    `endif
    default:            ats_test2(name);
  endcase
  // verilog_format: on
endtask

// CONSTANTS
localparam longint unsigned ATS_RATE_MAX = 40 * GBPS;
localparam longint unsigned ATS_RATE_MIN = 1_000;
localparam int unsigned ATS_CBS_MAX = 1 << 24;
localparam logic [ATS_TIME_W-1:0] ATS_NS = 72'd1 << ATS_FRAC;
localparam logic [ATS_TIME_W-1:0] ATS_WINDOW = 72'd1 << ATS_STEP_WIN_LOG2;
localparam int unsigned ATS_FIND_LIMIT = 400;
localparam int unsigned ATS_TRIES = 4;

// DISPATCH LOG
// Every dispatched descriptor with the model's result and the ATS time of
// its dispatch cycle. The watcher runs 1 ns after each edge, when the
// monitor has applied the cycle that the edge closed, so the model's
// now_last is the ATS time of that cycle.
typedef struct {
  longint unsigned       cycle;
  int unsigned           port;
  desc_t                 desc;
  longint unsigned       ts;
  longint unsigned       t_local;
  logic [ATS_TIME_W-1:0] a_time;   // A in the dispatch cycle
  logic [ATS_TIME_W-1:0] arrival;
  bit                    window;
  bit                    reached;  // the frame reached the ATS step
  int unsigned           sched;
  int unsigned           group;
  result_t               res;
} ats_frame_t;

ats_frame_t ats_log[$];
bit ats_watch_on;
longint unsigned ats_cmds_seen;
longint unsigned ats_cmd_cycle;  // dispatch cycle of the last pipeline command
longint unsigned ats_same_sched;  // frames of one scheduler in consecutive cycles
longint unsigned ats_same_group;  // frames of two schedulers of one group in consecutive cycles
longint unsigned ats_overtaken;  // frames that arrived before the frame of their scheduler dispatched ahead
longint unsigned ats_seen_reason[int unsigned];
longint unsigned ats_sched_passed[int unsigned];
longint unsigned ats_sched_dropped[int unsigned];

covergroup cg_ats with function sample (int unsigned outcome, int unsigned spacing, bit fast);
  cp_outcome: coverpoint outcome {
    bins pass_at_arrival = {0};
    bins pass_delayed = {1};
    bins pass_disabled = {2};
    bins residence = {3};
    bins ecc = {4};
    bins later_stage = {5};
  }
  cp_spacing: coverpoint spacing {bins alone = {0}; bins same_sched = {1}; bins same_group = {2};}
  cp_fast: coverpoint fast;
  x_outcome_spacing: cross cp_outcome, cp_spacing{
    ignore_bins rare = binsof (cp_outcome) intersect {2, 5};
  }
endgroup

cg_ats ats_cover = new();

function automatic logic [ATS_TIME_W-1:0] ats_arrival_of(
    logic [ATS_TIME_W-1:0] a_time, longint unsigned t_local, longint unsigned ts, bit window);
  if (window || !hm_ref_psfp::in_range(ts, t_local)) return a_time;
  return a_time - ((ATS_TIME_W)'(t_local - ts) << ATS_FRAC);
endfunction

function automatic bit ats_later(logic [ATS_TIME_W-1:0] x, logic [ATS_TIME_W-1:0] y);
  return hm_ref_ats::later(x, y);
endfunction

function automatic ats_frame_t ats_frame_of(tb_expect_t entry);
  ats_frame_t frame;
  frame.cycle = entry.disp_cycle;
  frame.port = entry.res.port;
  frame.desc = entry.desc;
  frame.ts = hm_ref_psfp::linearize(entry.desc.ts_sec, entry.desc.ts_ns);
  frame.t_local = entry.t_local;
  frame.a_time = model.ats.now_last;
  frame.window = model.ats.window_on && (model.ats.now_last - model.ats.window_start) < ATS_WINDOW;
  frame.arrival = ats_arrival_of(frame.a_time, frame.t_local, frame.ts, frame.window);
  frame.reached = model.ats.last_reached;
  frame.sched = model.ats.last_sched;
  frame.group = frame.reached && frame.sched < model.ats.scheds ?
      model.ats.cfg[frame.sched].group_id : 0;
  frame.res = entry.res;
  return frame;
endfunction

function automatic void ats_tally(ats_frame_t frame, longint delta);
  ats_seen_reason[frame.res.reason] = ats_reasons(frame.res.reason) + delta;
  if (!frame.reached) return;
  if (frame.res.elig_valid) ats_sched_passed[frame.sched] = ats_passed_of(frame.sched) + delta;
  else ats_sched_dropped[frame.sched] = ats_dropped_of(frame.sched) + delta;
endfunction

function automatic void ats_log_entry(tb_expect_t entry);
  ats_frame_t  frame;
  ats_frame_t  prev;
  int unsigned outcome;
  int unsigned spacing;
  frame   = ats_frame_of(entry);

  spacing = 0;
  if (frame.reached && ats_log.size() > 0) begin
    prev = ats_log[$];
    if (prev.reached && prev.cycle + 1 == frame.cycle) begin
      if (prev.sched == frame.sched) begin
        spacing = 1;
        ats_same_sched++;
      end else if (prev.group == frame.group) begin
        spacing = 2;
        ats_same_group++;
      end
    end
  end
  if (frame.reached) begin
    for (int i = ats_log.size() - 1; i >= 0 && i + 8 >= ats_log.size(); i--) begin
      if (ats_log[i].reached && ats_log[i].sched == frame.sched) begin
        if (ats_later(ats_log[i].arrival, frame.arrival)) ats_overtaken++;
        break;
      end
    end
  end
  ats_log.push_back(frame);

  ats_tally(frame, 1);
  if (!frame.reached) return;
  if (frame.res.elig_valid) begin
    outcome = frame.res.elig_time != hm_ref_ats::round_up(frame.arrival);
  end else if (frame.res.pass) begin
    outcome = 2;
  end else if (frame.res.reason == REASON_RESIDENCE) begin
    outcome = 3;
  end else if (frame.res.reason == REASON_ECC) begin
    outcome = 4;
  end else begin
    outcome = 5;
  end
  ats_cover.sample(outcome, spacing, frame.port < FAST_PORTS);
endfunction

// The entry of a frame that the monitor applied again after a load. The
// watcher logged it a cycle before, and its spacing and cover sample stay.
function automatic void ats_log_redo(longint unsigned disp_cycle);
  ats_frame_t frame;
  if (!ats_watch_on || ats_log.size() == 0 || ats_log[$].cycle != disp_cycle) return;
  if (expected.size() == 0 || expected[$].disp_cycle != disp_cycle) return;
  ats_tally(ats_log[$], -1);
  frame = ats_frame_of(expected[$]);
  ats_log[$] = frame;
  ats_tally(frame, 1);
endfunction

function automatic longint unsigned ats_reasons(reason_e r);
  return ats_seen_reason.exists(r) ? ats_seen_reason[r] : 0;
endfunction

function automatic longint unsigned ats_passed_of(int unsigned s);
  return ats_sched_passed.exists(s) ? ats_sched_passed[s] : 0;
endfunction

function automatic longint unsigned ats_dropped_of(int unsigned s);
  return ats_sched_dropped.exists(s) ? ats_sched_dropped[s] : 0;
endfunction

task automatic ats_watch();
  ats_watch_on = 1;
  while (ats_watch_on) begin
    @(posedge clk);
    #1;
    if (rst_int !== 1'b1) continue;
    if (commands_dispatched != ats_cmds_seen) begin
      ats_cmds_seen = commands_dispatched;
      ats_cmd_cycle = cycle - 1;
    end
    foreach (expected[i]) begin
      if (expected[i].disp_cycle + 1 == cycle) ats_log_entry(expected[i]);
    end
  end
endtask

task automatic ats_start();
  start_block();
  ats_log.delete();
  ats_seen_reason.delete();
  ats_sched_passed.delete();
  ats_sched_dropped.delete();
  ats_same_sched = 0;
  ats_same_group = 0;
  ats_overtaken  = 0;
  ats_cmds_seen  = commands_dispatched;
  ats_cmd_cycle  = 0;
  fork
    ats_watch();
  join_none
endtask

function automatic void ats_report();
  $display(
      "MEASURE %s ats frames=%0d same_sched=%0d same_group=%0d overtaken=%0d passed=%0d residence=%0d ecc=%0d",
      test_name, ats_log.size(), ats_same_sched, ats_same_group, ats_overtaken, ats_reasons(
      REASON_NONE), ats_reasons(REASON_RESIDENCE), ats_reasons(REASON_ECC));
endfunction

// The model must have decided frames of this kind
function automatic void ats_require(hm_ref_ats::outcome_e k, string what);
  check(model.ats.outcomes[k] + ats_outcomes[k] > 0, $sformatf(
        "no %s among the frames (%s)", what, k.name()));
endfunction

// STREAMS AND FRAMES
// Stream id gets handle id and filter id, which names scheduler sched
task automatic ats_stream(int unsigned id, int unsigned kind, int sched, int meter = -1);
  stream_setup(id, kind, filter_cfg(0, 0, -1, meter, sched));
endtask

function automatic desc_t ats_desc(int unsigned id, int unsigned length);
  /*verilator no_inline_task*/
  desc_t d;
  d = stream_desc(id, stream_kind.exists(id) ? stream_kind[id] : 1);
  d.length = LEN_W'(length);
  return d;
endfunction

task automatic ats_send(int unsigned port, int unsigned id, int unsigned length,
                        longint unsigned ts, longint unsigned lag);
  send(port, ats_desc(id, length), ts, lag);
endtask

// The log entry of the frame offered on port with timestamp ts
task automatic ats_find(int unsigned port, longint unsigned ts, output ats_frame_t frame,
                        output bit found);
  found = 0;
  for (int wait_cycles = 0; wait_cycles < ATS_FIND_LIMIT && !found; wait_cycles++) begin
    for (int i = ats_log.size() - 1; i >= 0 && !found; i--) begin
      if (ats_log[i].port == port && ats_log[i].ts == ts) begin
        frame = ats_log[i];
        found = 1;
      end
    end
    if (!found) @(posedge clk);
  end
endtask

// Frames offered in one cycle on the given ports, with distinct
// timestamps. They are returned in dispatch order, and ok tells whether
// they left in consecutive cycles, all within the arrival window.
task automatic ats_together(int unsigned port_list[$], int unsigned id_list[$],
                            int unsigned len_list[$], output ats_frame_t got[$], output bit ok);
  longint unsigned ts    [$];
  ats_frame_t      frame;
  bit              found;
  ts.delete();
  got.delete();
  foreach (port_list[i]) begin
    ts.push_back(ptp_now() - 64'(i));
    ats_send(port_list[i], id_list[i], len_list[i], ts[i], 0);
  end
  ok = 1;
  foreach (port_list[i]) begin
    ats_find(port_list[i], ts[i], frame, found);
    check(found, $sformatf("frame on port %0d was not dispatched", port_list[i]));
    if (!found) begin
      ok = 0;
      return;
    end
    got.push_back(frame);
  end
  got.sort(x) with (x.cycle);
  foreach (got[i]) begin
    ok &= got[i].window;
    if (i > 0) ok &= got[i].cycle == got[i-1].cycle + 1;
  end
endtask

function automatic logic [ATS_TIME_W-1:0] ats_duration(int unsigned octets,
                                                       longint unsigned byte_time);
  return (ATS_TIME_W)'(octets) * (ATS_TIME_W)'(byte_time);
endfunction

function automatic longint signed ats_diff(logic [ATS_TIME_W-1:0] x, logic [ATS_TIME_W-1:0] y);
  logic [ATS_TIME_W-1:0] d;
  d = x - y;
  return longint'($signed(d));
endfunction

task automatic ats_irq_expect(bit raised, string what);
  logic [31:0] value;
  reg_read(REG_INT_STATUS, value);
  check(value[IRQ_ATS_DISCARD] == raised, $sformatf(
        "%s: INT_STATUS 0x%08h, expected the ATS discard bit %0b", what, value, raised));
  reg_write(REG_INT_STATUS, 32'd1 << IRQ_ATS_DISCARD);
endtask

task automatic ats_check_all(int unsigned scheds[$], int unsigned groups[$]);
  foreach (scheds[i]) begin
    ats_state_check(scheds[i]);
    ats_counters_check(scheds[i]);
  end
  foreach (groups[i]) ats_group_check(groups[i]);
endtask

// LINE RATE
// The line-rate shape with every frame on a scheduler: ports 2k and 2k+1
// share two schedulers, so frames of one scheduler come in consecutive
// cycles, 12 schedulers in 6 groups. The fast-port schedulers are shaped
// below their offered rate, so that frames wait and some outstay their
// group's residence time. The host rewrites configuration rows of the
// schedulers and groups in use back to back, with state and counter reads
// among them.
localparam int unsigned LRA_STREAMS = 2 * NUM_PORTS;
localparam int unsigned LRA_SCHEDS = NUM_PORTS;
localparam int unsigned LRA_GROUPS = 6;
localparam int unsigned LRA_SCHED_FIRST = 300;

function automatic int unsigned lra_sched(int unsigned s);
  /*verilator no_inline_task*/
  return LRA_SCHED_FIRST + 2 * (s / 4) + s % 2;
endfunction

function automatic ats_cfg_t lra_cfg(int unsigned k);
  /*verilator no_inline_task*/
  longint unsigned rate;
  rate = k < 4 ? (4 + k % 3) * GBPS : (400 + 100 * (k % 4)) * MBPS;
  return ats_cfg(1, k % LRA_GROUPS, rate, 1_000 + 500 * (k % 5));
endfunction

function automatic int unsigned lra_residence(int unsigned g);
  /*verilator no_inline_task*/
  return 4_000 + 3_000 * g;
endfunction

task automatic test_line_rate_ats();
  int unsigned             cycles;
  bit                      host_run;
  int unsigned             offered;
  int unsigned             lost;
  int unsigned             scheds   [$];
  int unsigned             groups   [$];
  logic        [CNT_W-1:0] value;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100_000;
  ats_start();
  for (int g = 0; g < LRA_GROUPS; g++) begin
    ats_group_write(g, lra_residence(g));
    groups.push_back(g);
  end
  for (int k = 0; k < LRA_SCHEDS; k++) begin
    ats_sched_write(LRA_SCHED_FIRST + k, lra_cfg(k));
    scheds.push_back(LRA_SCHED_FIRST + k);
  end
  for (int s = 0; s < LRA_STREAMS; s++) begin
    ats_stream(s, 1 + (s / 2) % 2, lra_sched(s), s);
    meter_commit(s, meter_cfg(MODE_RFC2698, 5 * GBPS, 20_000, 10 * GBPS, 40_000), 1);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    ports[p].round_robin = 1;
    traffic_on(p, 2 * p, 2, 1 + p % 2, MIN_FRAME, MIN_FRAME, 0);
  end
  run_cycles(2_000);
  window_start();
  host_run = 1;
  fork
    begin
      int unsigned step;
      int unsigned s;
      step = 0;
      while (host_run) begin
        s = step % LRA_SCHEDS;
        case (step % 6)
          0: ats_sched_write(LRA_SCHED_FIRST + s, lra_cfg(s));
          1: ats_group_write(s % LRA_GROUPS, lra_residence(s % LRA_GROUPS));
          2: ats_state_check(LRA_SCHED_FIRST + s);
          3: ats_group_check(s % LRA_GROUPS);
          4:
          counter_read(TBL_ATS_CNT, (LRA_SCHED_FIRST + s) * NUM_ATS_CNT + step % NUM_ATS_CNT, 0,
                       value);
          default: filter_idx_write(100 + step % 900, step % NUM_PRIOS, FILTERS - 1 - step % 16);
        endcase
        step++;
      end
    end
    begin
      run_cycles(cycles);
      window_end();
      host_run = 0;
    end
  join
  drain();
  offered = 0;
  foreach (ports[p]) offered += ports[p].offered;
  lost = offered > results ? offered - results : 0;
  check(measured_mpps >= 71.4, $sformatf("sustained %0.2f Mpps", measured_mpps));
  check(lost == 0 && offered == dispatched, $sformatf(
        "%0d offered, %0d dispatched, %0d results", offered, dispatched, results));
  check(latency_min == LATENCY && latency_max == LATENCY, $sformatf(
        "latency from %0d to %0d", latency_min, latency_max));
  check_all_counters(LRA_STREAMS, LRA_STREAMS);
  ats_check_all(scheds, groups);
  ats_report();
  ats_require(hm_ref_ats::OUT_DELAYED, "frame held back");
  ats_require(hm_ref_ats::OUT_RESIDENCE, "residence discard");
  check(ats_same_sched > 0, "no two frames of one scheduler dispatched in consecutive cycles");
  check(ats_same_group > 0, "no two schedulers of one group served in consecutive cycles");
endtask

// BACK TO BACK
// Ports 0 and 1 send scheduler 5 at line rate with lags that wander apart,
// so frames of one scheduler come in consecutive cycles and their arrivals
// interleave. Ports 2 and 3 send schedulers 6 and 7 of group 3 in the same
// way, and the slow ports send schedulers 8 and 9 of group 3 as well. The
// host reads states and counters while the frames run.
task automatic test_ats_back_to_back();
  int unsigned scheds   [$] = '{5, 6, 7, 8, 9};
  int unsigned groups   [$] = '{2, 3};
  bit          host_run;
  ats_start();
  ats_group_write(2, 6_000);
  ats_group_write(3, 9_000);
  ats_sched_write(5, ats_cfg(1, 2, 5 * GBPS, 4_000));
  ats_sched_write(6, ats_cfg(1, 3, 3 * GBPS, 1_600));
  ats_sched_write(7, ats_cfg(1, 3, 4 * GBPS, 3_000));
  ats_sched_write(8, ats_cfg(1, 3, 300 * MBPS, 1_522));
  ats_sched_write(9, ats_cfg(1, 3, 500 * MBPS, 200));
  ats_stream(0, 1, 5);
  ats_stream(1, 2, 5);
  ats_stream(2, 1, 6);
  ats_stream(3, 0, 7);
  ats_stream(4, 1, 8);
  ats_stream(5, 2, 9);
  traffic_on(0, 0, 1, 1, MIN_FRAME, 400, 0);
  traffic_on(1, 1, 1, 2, MIN_FRAME, 400, 0);
  traffic_on(2, 2, 1, 1, MIN_FRAME, 200, 0);
  traffic_on(3, 3, 1, 0, MIN_FRAME, 200, 0);
  for (int p = 4; p < NUM_PORTS; p++) traffic_on(p, 4 + p % 2, 1, 1, MIN_FRAME, 1_522, 0);
  ports[1].lag_ns = 2_000;
  ports[3].lag_ns = 1_500;
  host_run = 1;
  fork
    begin
      run_cycles(25_000);
      host_run = 0;
    end
    while (host_run) begin
      run_cycles(1_000);
      ats_state_check(scheds[$urandom_range(scheds.size()-1)]);
      ats_group_check(3);
      ats_counters_check(scheds[$urandom_range(scheds.size()-1)]);
    end
  join
  drain();
  ats_check_all(scheds, groups);
  ats_report();
  ats_require(hm_ref_ats::OUT_DELAYED, "frame held back");
  ats_require(hm_ref_ats::OUT_RESIDENCE, "residence discard");
  check(ats_same_sched > 0, "no two frames of one scheduler dispatched in consecutive cycles");
  check(ats_same_group > 0, "no two schedulers of one group served in consecutive cycles");
  check(ats_overtaken > 0,
        "no frame arrived before the frame of its scheduler dispatched ahead of it");
endtask

// BUCKET FULL TIME
// Frames 1 and 2 of 64 octets on a 40 Gb/s scheduler with a CBS of 128
// octets leave in consecutive cycles of the window after a load, so they
// arrive exactly ATS_INC apart. Frame 1 finds a full bucket, so frame 2 is
// at BucketFullTime when ATS_INC is the frame's duration, and 1 unit before
// and after it when ATS_INC is one less and one more. A frame of 1,522
// octets then waits for the bucket, so its eligibility time shows where
// frame 2 left it.
localparam int unsigned BFT_CBS = 128;
localparam int unsigned BFT_RESIDENCE = 1_000_000;

task automatic bft_case(int offset);
  int unsigned                  s;
  int unsigned                  g;
  int unsigned                  id;
  logic        [ATS_TIME_W-1:0] d;
  logic        [ATS_TIME_W-1:0] bucket_full;
  logic        [ATS_TIME_W-1:0] load;
  ats_cfg_t                     c;
  ats_frame_t                   got         [$];
  ats_frame_t                   long_frame  [$];
  bit                           ok;
  bit                           together;
  s  = 20 + offset + 1;
  g  = 10 + offset + 1;
  id = 3 * (offset + 1);
  d  = ats_duration(MIN_FRAME, ATS_BYTE_TIME_MIN);
  ats_inc_write(32'(d + ATS_TIME_W'(offset)));
  ats_group_write(g, BFT_RESIDENCE);
  c = ats_cfg(1, g, ATS_RATE_MAX, BFT_CBS);
  check(c.byte_time == ATS_BYTE_TIME_MIN, "40 Gb/s does not give the shortest octet time");
  ats_sched_write(s, c);
  ats_stream(id, 1, s);
  ats_stream(id + 1, 2, s);
  ats_stream(id + 2, 1, s);

  together = 0;
  for (int attempt = 0; attempt < ATS_TRIES && !together; attempt++) begin
    load = {8'(offset + 2), 24'(attempt), 40'h12_3456_789A};
    ats_time_load(load);
    ats_sched_reset(s);
    ats_group_reset(g);
    ats_together('{0, 1}, '{id, id + 1}, '{MIN_FRAME, MIN_FRAME}, got, together);
  end
  check(together, $sformatf("offset %0d: frames 1 and 2 never left in consecutive cycles", offset));
  if (!together) return;

  // Frame 1 takes a full bucket, so BucketFullTime is its arrival plus d
  bucket_full = got[0].arrival + d;
  check(ats_diff(got[1].arrival, bucket_full) == offset, $sformatf(
        "frame 2 arrived %0d units from BucketFullTime, the case needs %0d",
        ats_diff(
            got[1].arrival, bucket_full
        ),
        offset
        ));
  check(got[0].res.elig_valid && got[1].res.elig_valid, "frames 1 and 2 were not both passed");
  check(got[0].res.elig_time == hm_ref_ats::round_up(got[0].arrival),
        "frame 1 did not pass at its arrival");

  ats_together('{2}, '{id + 2}, '{MAX_FRAME}, long_frame, ok);
  check(long_frame.size() == 1 && long_frame[0].res.elig_valid, "the long frame was not passed");
  ats_state_check(s);
  ats_group_check(g);
  ats_counters_check(s);
  $display("MEASURE %s offset=%0d frame2_from_bucket_full=%0d long_frame_elig=%0d", test_name,
           offset, ats_diff(got[1].arrival, bucket_full),
           long_frame.size() > 0 ? long_frame[0].res.elig_time : 0);
endtask

task automatic test_ats_bucket_full();
  ats_start();
  for (int offset = -1; offset <= 1; offset++) bft_case(offset);
  drain();
  ats_report();
  ats_require(hm_ref_ats::OUT_WINDOW, "arrival taken in the window");
  ats_require(hm_ref_ats::OUT_LONG, "frame longer than CBS");
endtask

// RESIDENCE
// A frame of 1,522 and one of 64 octets on a 40 Gb/s scheduler with a CBS of
// 64 octets, in consecutive cycles of the window. Whichever leaves first
// takes the full bucket, so the second is eligible d(1,522) after the first
// arrival, which is d(1,522) - ATS_INC after its own. ATS_INC puts that
// exactly at MaxResidenceTime, and 1 unit past it.
localparam int unsigned RES_NS = 290;

task automatic res_case(int unsigned past);
  int unsigned                  s;
  int unsigned                  g;
  int unsigned                  id;
  logic        [ATS_TIME_W-1:0] d_long;
  logic        [ATS_TIME_W-1:0] inc;
  logic        [ATS_TIME_W-1:0] elig;
  logic        [ATS_TIME_W-1:0] limit;
  ats_frame_t                   got      [$];
  bit                           together;
  s = 40 + past;
  g = 20 + past;
  id = 10 + 2 * past;
  d_long = ats_duration(MAX_FRAME, ATS_BYTE_TIME_MIN);
  limit = ATS_TIME_W'(RES_NS) << ATS_FRAC;
  inc = d_long - limit - ATS_TIME_W'(past);
  ats_inc_write(32'(inc));
  ats_group_write(g, RES_NS);
  ats_sched_write(s, ats_cfg(1, g, ATS_RATE_MAX, MIN_FRAME));
  ats_stream(id, 1, s);
  ats_stream(id + 1, 2, s);

  together = 0;
  for (int attempt = 0; attempt < ATS_TRIES && !together; attempt++) begin
    ats_time_load({8'(past + 7), 24'(attempt), 40'h0F_0000_0001});
    ats_sched_reset(s);
    ats_group_reset(g);
    ats_together('{0, 1}, '{id, id + 1}, '{MAX_FRAME, MIN_FRAME}, got, together);
  end
  check(together, $sformatf("past %0d: the two frames never left in consecutive cycles", past));
  if (!together) return;

  elig = got[0].arrival + d_long;
  check(ats_diff(elig - got[1].arrival, limit) == longint'(past), $sformatf(
        "second frame eligible %0d units after its arrival, the case needs %0d",
        ats_diff(
            elig, got[1].arrival
        ),
        limit + ATS_TIME_W'(past)
        ));
  check(got[0].res.elig_valid, "first frame not passed");
  if (past == 0) begin
    check(got[1].res.elig_valid && got[1].res.elig_time == hm_ref_ats::round_up(elig),
          "frame exactly at MaxResidenceTime not passed at it");
  end else begin
    check(!got[1].res.pass && got[1].res.reason == REASON_RESIDENCE,
          "frame 1 unit past MaxResidenceTime not discarded");
  end
  run_cycles(LATENCY + 8);
  ats_irq_expect(past != 0, past ? "1 unit past" : "exactly at MaxResidenceTime");
  ats_state_check(s);
  ats_group_check(g);
  ats_counters_check(s);
endtask

task automatic test_ats_residence();
  ats_start();
  reg_write(REG_INT_ENABLE, 32'd1 << IRQ_ATS_DISCARD);
  res_case(0);
  res_case(1);
  drain();
  ats_report();
  check(ats_reasons(REASON_RESIDENCE) == 1, $sformatf(
        "%0d residence discards, the test makes one", ats_reasons(REASON_RESIDENCE)));
endtask

// RANGES
// Static errors of the five ATS tables, configuration writes at and just
// outside every range, ATS_INC clamping and ATS_TIME reads, then frames of
// 64 and 1,522 octets on schedulers at 1 kb/s and 40 Gb/s with the smallest
// and the largest bursts, and on a disabled scheduler.
task automatic ats_cmd_errors();
  ats_cfg_t              c;
  ats_cfg_t              good;
  logic     [DATA_W-1:0] rdata;
  simple_cmd(CMD_READ, table_e'(TBL_ENV_ST + 1), 0, '0, 32, CERR_TABLE);
  simple_cmd(CMD_COMMIT, TBL_ATS_CFG, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_RESET, TBL_ATS_CFG, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_WRITE, TBL_ATS_ST, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_CLEAR, TBL_ATS_ST, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_RESET, TBL_ATS_GRP_CFG, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_WRITE, TBL_ATS_GRP_ST, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_CLEAR, TBL_ATS_CNT, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_WRITE, TBL_ATS_ST, NUM_ATS_SCHEDS, '0, 32, CERR_OP);
  simple_cmd(CMD_READ, TBL_ATS_CFG, NUM_ATS_SCHEDS, '0, 32, CERR_INDEX);
  simple_cmd(CMD_RESET, TBL_ATS_ST, NUM_ATS_SCHEDS, '0, 32, CERR_INDEX);
  simple_cmd(CMD_READ, TBL_ATS_GRP_CFG, NUM_ATS_GROUPS, '0, 32, CERR_INDEX);
  simple_cmd(CMD_RESET, TBL_ATS_GRP_ST, NUM_ATS_GROUPS, '0, 32, CERR_INDEX);
  simple_cmd(CMD_READ, TBL_ATS_CNT, NUM_ATS_SCHEDS * NUM_ATS_CNT, '0, 64, CERR_INDEX);

  // Octet times of the range ends, then just outside them
  good = ats_cfg(1, 4, 10 * GBPS, 3_000);
  ats_sched_write(60, good);
  c = good;
  c.byte_time = ATS_BYTE_TIME_MIN - 1;
  ats_sched_write(60, c, CERR_RANGE);
  c.byte_time = ATS_BYTE_TIME_MAX + 1;
  ats_sched_write(60, c, CERR_RANGE);
  c = good;
  c.cbs = BURST_W'(ATS_CBS_MAX + 1);
  ats_sched_write(60, c, CERR_RANGE);
  c.cbs = '1;
  ats_sched_write(60, c, CERR_RANGE);
  table_read(TBL_ATS_CFG, 60, $bits(ats_cfg_t), rdata);
  check(ats_cfg_t'(rdata[$bits(ats_cfg_t)-1:0]) == good, "refused write changed the row");
  c = ats_cfg(1, NUM_ATS_GROUPS - 1, ATS_RATE_MAX, ATS_CBS_MAX);
  check(c.byte_time == 43'd209_716, $sformatf("40 Gb/s gives %0d", c.byte_time));
  ats_sched_write(61, c);
  c = ats_cfg(1, 0, ATS_RATE_MIN, 0);
  check(c.byte_time == 43'd8_388_608_000_000, $sformatf("1 kb/s gives %0d", c.byte_time));
  ats_sched_write(62, c);
  c.enable = 0;
  c.byte_time = '0;
  c.cbs = '1;
  ats_sched_write(63, c);
  ats_group_write(NUM_ATS_GROUPS - 1, 0);
  ats_group_write(NUM_ATS_GROUPS - 2, 32'hFFFF_FFFF);
  for (int s = 60; s < 64; s++) table_read(TBL_ATS_CFG, s, $bits(ats_cfg_t), rdata);
  table_read(TBL_ATS_GRP_CFG, NUM_ATS_GROUPS - 1, $bits(ats_group_cfg_t), rdata);
  table_read(TBL_ATS_GRP_CFG, NUM_ATS_GROUPS - 2, $bits(ats_group_cfg_t), rdata);
  filter_write(900, filter_cfg(0, 0, -1, -1, NUM_ATS_SCHEDS - 1));
  ats_state_check(NUM_ATS_SCHEDS - 1);
  ats_group_check(NUM_ATS_GROUPS - 1);
  ats_counters_check(NUM_ATS_SCHEDS - 1);
endtask

task automatic ats_registers();
  logic [31:0] value;
  reg_expect(REG_ATS_INC, ATS_INC_RESET, "ATS_INC after reset");
  ats_inc_write(32'd5);
  reg_expect(REG_ATS_INC, ATS_INC_MIN, "ATS_INC written below the minimum");
  ats_inc_write(32'hFFFF_FFFF);
  reg_expect(REG_ATS_INC, ATS_INC_MAX, "ATS_INC written above the maximum");
  ats_inc_write(ATS_INC_MAX);
  reg_expect(REG_ATS_INC, ATS_INC_MAX, "ATS_INC at the maximum");
  ats_inc_write(ATS_INC_MIN);
  reg_expect(REG_ATS_INC, ATS_INC_MIN, "ATS_INC at the minimum");
  for (int i = 0; i < 3; i++) begin
    reg_read(REG_ATS_TIME_LO, value);
    reg_read(REG_ATS_TIME_MID, value);
    reg_read(REG_ATS_TIME_HI, value);
    run_cycles($urandom_range(20, 200));
  end
  ats_time_load({8'hA5, 32'hFFFF_FFFF, 32'hFFF0_0000});
  for (int i = 0; i < 3; i++) begin
    reg_read(REG_ATS_TIME_LO, value);
    reg_read(REG_ATS_TIME_HI, value);
    reg_read(REG_ATS_TIME_MID, value);
  end
  ats_inc_write(ATS_INC_RESET);
endtask

localparam int unsigned RNG_SLOW_BIG = 70;
localparam int unsigned RNG_SLOW_SMALL = 71;
localparam int unsigned RNG_FAST_SMALL = 72;
localparam int unsigned RNG_FAST_BIG = 73;

task automatic test_ats_ranges();
  int unsigned scheds[$] = '{RNG_SLOW_BIG, RNG_SLOW_SMALL, RNG_FAST_SMALL, RNG_FAST_BIG};
  int unsigned groups[$] = '{4, 5, 6, 7};
  ats_start();
  ats_cmd_errors();
  ats_registers();

  // The load above left the stored times of these rows far from the ATS
  // time, so they are reset as software must after a load.
  ats_group_write(4, 32'd4_000_000_000);
  ats_group_write(5, 32'd4_000_000_000);
  ats_group_write(6, 30);
  ats_group_write(7, 1_000_000);
  ats_sched_write(RNG_SLOW_BIG, ats_cfg(1, 5, ATS_RATE_MIN, ATS_CBS_MAX));
  ats_sched_write(RNG_SLOW_SMALL, ats_cfg(1, 4, ATS_RATE_MIN, MIN_FRAME));
  ats_sched_write(RNG_FAST_SMALL, ats_cfg(1, 6, ATS_RATE_MAX, MIN_FRAME));
  ats_sched_write(RNG_FAST_BIG, ats_cfg(1, 7, ATS_RATE_MAX, ATS_CBS_MAX));
  foreach (scheds[i]) ats_sched_reset(scheds[i]);
  foreach (groups[i]) ats_group_reset(groups[i]);
  for (int p = 0; p < NUM_PORTS; p++) ats_stream(20 + p, 1, RNG_FAST_SMALL);
  ats_stream(40, 1, RNG_SLOW_BIG);
  ats_stream(41, 2, RNG_SLOW_SMALL);
  ats_stream(42, 1, RNG_FAST_BIG);
  ats_stream(43, 2, 63);

  // 1 kb/s: the big bucket passes every frame at once; the small one passes
  // one, delays the next by 0.5 s and discards the long one
  for (int i = 0; i < 4; i++) begin
    ats_send(4, 40, i % 2 ? MAX_FRAME : MIN_FRAME, ptp_now(), 100);
    ats_send(5, 41, i < 2 ? MIN_FRAME : MAX_FRAME, ptp_now(), 100);
    ats_send(6, 43, MAX_FRAME, ptp_now(), 100);
    run_cycles(1_300);
  end

  // 40 Gb/s: minimum frames from every port into one scheduler, then frames
  // of 1,522 octets, longer than its CBS, with and without a large burst
  for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, 20 + p, 1, 1, MIN_FRAME, MIN_FRAME, 0);
  run_cycles(3_000);
  stop_traffic();
  drain();
  run_cycles(1_300);
  for (int i = 0; i < 40; i++) begin
    ats_send(i % FAST_PORTS, 42, i % 3 ? MAX_FRAME : MIN_FRAME, ptp_now(), 50);
    if (i % FAST_PORTS == FAST_PORTS - 1) begin
      ats_send(FAST_PORTS + i % 8, 20 + FAST_PORTS + i % 8, MAX_FRAME, ptp_now(), 50);
      run_cycles(1_300);
    end
  end
  drain();
  ats_check_all(scheds, groups);
  ats_report();
  ats_require(hm_ref_ats::OUT_DELAYED, "frame held back");
  ats_require(hm_ref_ats::OUT_RESIDENCE, "residence discard");
  ats_require(hm_ref_ats::OUT_LONG, "frame longer than CBS");
  ats_require(hm_ref_ats::OUT_DISABLED, "frame on a disabled scheduler");
  check(ats_passed_of(RNG_SLOW_BIG) == 4, $sformatf(
        "%0d of 4 frames passed the 16 MB bucket at 1 kb/s", ats_passed_of(RNG_SLOW_BIG)));
  check(ats_passed_of(RNG_SLOW_SMALL) == 2 && ats_dropped_of(RNG_SLOW_SMALL) == 2, $sformatf(
        "1 kb/s with a CBS of 64: %0d passed, %0d dropped, expected 2 and 2",
        ats_passed_of(
            RNG_SLOW_SMALL
        ),
        ats_dropped_of(
            RNG_SLOW_SMALL
        )
        ));
  check(ats_passed_of(RNG_FAST_BIG) == 40, $sformatf(
        "%0d of 40 frames passed the 16 MB bucket at 40 Gb/s", ats_passed_of(RNG_FAST_BIG)));
  check(ats_dropped_of(RNG_FAST_SMALL) > 0 && ats_passed_of(RNG_FAST_SMALL) > 0,
        "the 40 Gb/s scheduler with a CBS of 64 did not both pass and discard");
endtask

// ORDER
// Scheduler 30 of group 8 gets ports 0 and 1 at line rate, three times its
// rate, so its bucket stays empty and the group's residence time of 3 us
// decides between pass and discard. Scheduler 31 of the same group, at
// 40 Gb/s, gets port 2, so only the group's eligibility time holds its
// frames back. Rewrites of the rate and the burst, and
// resets of the scheduler and the group, fall among the frames. The order
// probes apply every command also at its issue and at its completion, and
// both must change some frame's outcome.
task automatic test_ats_order();
  int unsigned             scheds[$] = '{30, 31};
  int unsigned             groups[$] = '{8};
  logic        [CNT_W-1:0] value;
  ats_start();
  ats_group_write(8, 3_000);
  ats_sched_write(30, ats_cfg(1, 8, 2 * GBPS, 1_600));
  ats_sched_write(31, ats_cfg(1, 8, ATS_RATE_MAX, 20_000));
  ats_stream(0, 1, 30);
  ats_stream(1, 2, 30);
  ats_stream(2, 1, 31);
  traffic_on(0, 0, 1, 1, MIN_FRAME, 200, 0);
  traffic_on(1, 1, 1, 2, MIN_FRAME, 200, 0);
  traffic_on(2, 2, 1, 1, MIN_FRAME, 300, 0);
  run_cycles(2_000);

  probe_start(TBL_ATS_CFG, TBL_ATS_ST, TBL_ATS_GRP_ST);
  for (int i = 0; i < 12; i++) begin
    case (i % 4)
      0: ats_sched_write(30, ats_cfg(1, 8, (i % 8 ? 1 : 4) * GBPS, 1_600));
      1: ats_sched_write(30, ats_cfg(1, 8, 2 * GBPS, i % 8 == 1 ? 64 : 6_000));
      2: ats_sched_reset(30);
      default: ats_group_reset(8);
    endcase
    run_cycles(300 + $urandom_range(200));
  end
  probe_check("rate, burst and reset");

  probe_start(TBL_ATS_GRP_CFG, TBL_ATS_CNT);
  for (int i = 0; i < 10; i++) begin
    if (i % 2) ats_group_write(8, i % 4 == 1 ? 500 : 8_000);
    else counter_read(TBL_ATS_CNT, 30 * NUM_ATS_CNT + i / 2 % 2, 1, value);
    run_cycles(300 + $urandom_range(200));
  end
  probe_check("residence and read-and-clear");
  drain();
  ats_check_all(scheds, groups);
  ats_report();
  ats_require(hm_ref_ats::OUT_RESIDENCE, "residence discard");
  check(ats_same_sched > 0, "no two frames of one scheduler dispatched in consecutive cycles");
endtask

// MODULAR TIME
// The ATS time is loaded 3,000 cycles before its wrap at 2^72, and the
// schedulers and the group are reset after the load. Frames run across the
// wrap while ATS_INC moves to its maximum and then its minimum, and the
// state is read on both sides of the wrap. A second load goes back to just
// before the wrap with ATS_INC at its maximum, and the frames cross it once
// more.
task automatic test_ats_wrap();
  int unsigned                  scheds      [$] = '{50, 51};
  int unsigned                  groups      [$] = '{12};
  logic        [ATS_TIME_W-1:0] start;
  int unsigned                  before_wrap;
  int unsigned                  after_wrap;
  ats_start();
  ats_group_write(12, 20_000);
  ats_sched_write(50, ats_cfg(1, 12, GBPS, 3_000));
  ats_sched_write(51, ats_cfg(1, 12, ATS_RATE_MAX, 200));
  ats_stream(0, 1, 50);
  ats_stream(1, 2, 51);
  ats_stream(2, 1, 50);

  for (int pass = 0; pass < 2; pass++) begin
    start = '0 - ATS_TIME_W'(3_000) * ATS_TIME_W'(pass ? ATS_INC_MAX : ATS_INC_RESET);
    if (pass) ats_inc_write(ATS_INC_MAX);
    ats_time_load(start);
    foreach (scheds[i]) ats_sched_reset(scheds[i]);
    ats_group_reset(12);
    traffic_on(0, 0, 1, 1, MIN_FRAME, 300, 100);
    traffic_on(1, 1, 1, 2, MIN_FRAME, MIN_FRAME, 0);
    traffic_on(4, 2, 1, 1, MIN_FRAME, 1_522, 0);
    run_cycles(1_000);
    ats_check_all(scheds, groups);
    if (!pass) ats_inc_write(ATS_INC_MAX);
    run_cycles(2_000);
    ats_check_all(scheds, groups);
    ats_inc_write(ATS_INC_MIN);
    run_cycles(2_000);
    ats_check_all(scheds, groups);
    ats_inc_write(ATS_INC_RESET);
    run_cycles(1_000);
    drain();
    ats_check_all(scheds, groups);
  end

  // Eligibility times on both sides of 2^52 ns
  before_wrap = 0;
  after_wrap  = 0;
  foreach (ats_log[i]) begin
    if (ats_log[i].res.elig_valid) begin
      before_wrap += ats_log[i].res.elig_time > {ATS_NS_W{1'b1}} - 52'd1_000_000;
      after_wrap += ats_log[i].res.elig_time < 52'd1_000_000;
    end
  end
  $display("MEASURE %s eligible_before_wrap=%0d after_wrap=%0d", test_name, before_wrap,
           after_wrap);
  check(before_wrap > 0 && after_wrap > 0, "the eligibility times did not cross the wrap");
  ats_report();
  ats_require(hm_ref_ats::OUT_DELAYED, "frame held back");
endtask
