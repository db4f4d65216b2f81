// TEST SELECTION
// Every test is selectable unless the build defines TB_SELECT, and then only
// those it names with TB_TEST_<name>. Verilator inlines every test that the
// selection reaches into one model, so its builds select a few tests each.
`ifndef TB_SELECT
`define TB_TEST_basic
`define TB_TEST_line_rate
`define TB_TEST_random_traffic
`define TB_TEST_sid_capacity
`define TB_TEST_sid_ipv6_halves
`define TB_TEST_sid_moves
`define TB_TEST_malformed
`define TB_TEST_sdu_block
`define TB_TEST_latch_clear
`define TB_TEST_stats_clear
`define TB_TEST_ecc_inject
`define TB_TEST_cmd_hold
`define TB_TEST_cmd_errors
`define TB_TEST_cmd_follow
`define TB_TEST_cmd_follow_idle
`define TB_TEST_cmd_follow_direct
`define TB_TEST_reset_traffic
`define TB_TEST_meter_cases
`define TB_TEST_ptp_step
`define TB_TEST_gate_timing
`define TB_TEST_gate_octets
`define TB_TEST_gate_admin
`define TB_TEST_gate_step
`define TB_TEST_reset_values
`define TB_TEST_ecc_tables
`define TB_TEST_filter_reads_under_traffic
`define TB_TEST_scrub_correct
`define TB_TEST_scrub_double
`define TB_TEST_scrub_race
`define TB_TEST_scrub_gate_rams
`define TB_TEST_ecc_count
`define TB_TEST_scrub_gate_restart
`define TB_TEST_scrub_stuck_rows
`define TB_TEST_cover_gaps
`define TB_TEST_ecc_log
`define TB_TEST_order_commit
`define TB_TEST_order_commit_keep
`define TB_TEST_order_read_clear
`define TB_TEST_order_latch_clear
`define TB_TEST_order_sid_move
`define TB_TEST_order_filter_idx
`define TB_TEST_sweep_ptp_steps
`define TB_TEST_gate_step_rewind
`define TB_TEST_gate_step_hold
`define TB_TEST_gate_step_busy
`define TB_TEST_gate_step_inflight
`define TB_TEST_gate_restart_inflight
`define TB_TEST_gate_step_late
`define TB_TEST_gate_step_reach
`define TB_TEST_gate_restart_reach
`define TB_TEST_gate_cmd_step
`define TB_TEST_gate_cmd_irq
`define TB_TEST_gate_cmd_retry
`define TB_TEST_gate_cmd_churn
`define TB_TEST_sid_placement_quarter
`define TB_TEST_sid_placement_half
`define TB_TEST_seq_commands
`define TB_TEST_seq_dual_path
`define TB_TEST_seq_match
`define TB_TEST_seq_tagless
`define TB_TEST_seq_psfp_drop
`define TB_TEST_line_rate_seq
`define TB_TEST_seq_timer
`define TB_TEST_seq_latent
`define TB_TEST_sweep_seq_latent
`define TB_TEST_seq_history
`define TB_TEST_seq_order
`define TB_TEST_seq_ecc
`define TB_TEST_scrub_seq_ecc
`define TB_TEST_seq_reset
`define TB_TEST_seq_scrub_inject
`define TB_TEST_reset_line_rate
`define TB_TEST_reset_first_cycle
`define TB_TEST_reset_pulse
`define TB_TEST_reset_delay
`define TB_TEST_reset_short_pulses
`define TB_TEST_ats_smoke
`define TB_TEST_line_rate_ats
`define TB_TEST_ats_back_to_back
`define TB_TEST_ats_bucket_full
`define TB_TEST_ats_residence
`define TB_TEST_ats_ranges
`define TB_TEST_ats_order
`define TB_TEST_ats_wrap
`define TB_TEST_ats_review_sweep
`define TB_TEST_ats_review_recovery
`define TB_TEST_ats_review_ptp
`define TB_TEST_ats_review_ecc
`define TB_TEST_ats_review_checks
`define TB_TEST_ats_ecc
`define TB_TEST_ats_recovery
`define TB_TEST_ats_ecc_group
`define TB_TEST_ats_load_traffic
`define TB_TEST_env_ranks_back_to_back
`define TB_TEST_env_caps_coupling
`define TB_TEST_env_exact_bucket
`define TB_TEST_env_commit_traffic
`define TB_TEST_env_mark_red
`define TB_TEST_env_mark_red_clear
`define TB_TEST_env_ptp_step
`define TB_TEST_env_zero_octet
`define TB_TEST_env_sweep
`define TB_TEST_env_ecc
`define TB_TEST_line_rate_env
`define TB_TEST_env_random
`endif
// Each test runs as a process of its own, so that Verilator builds it as a
// coroutine of its own instead of inlining every test into one.
task automatic run_test(string name);
  // verilog_format: off
  case (name)
    `ifdef TB_TEST_basic
    "basic":                      fork test_basic(); join
    `endif
    `ifdef TB_TEST_line_rate
    "line_rate":                  fork test_line_rate(); join
    `endif
    `ifdef TB_TEST_random_traffic
    "random_traffic":             fork test_random_traffic(); join
    `endif
    `ifdef TB_TEST_sid_capacity
    "sid_capacity":               fork test_sid_capacity(); join
    `endif
    `ifdef TB_TEST_sid_ipv6_halves
    "sid_ipv6_halves":            fork test_sid_ipv6_halves(); join
    `endif
    `ifdef TB_TEST_sid_moves
    "sid_moves":                  fork test_sid_moves(); join
    `endif
    `ifdef TB_TEST_malformed
    "malformed":                  fork test_malformed(); join
    `endif
    `ifdef TB_TEST_sdu_block
    "sdu_block":                  fork test_sdu_block(); join
    `endif
    `ifdef TB_TEST_latch_clear
    "latch_clear":                fork test_latch_clear(); join
    `endif
    `ifdef TB_TEST_stats_clear
    "stats_clear":                fork test_stats_clear(); join
    `endif
    `ifdef TB_TEST_ecc_inject
    "ecc_inject":                 fork test_ecc_inject(); join
    `endif
    `ifdef TB_TEST_cmd_hold
    "cmd_hold":                   fork test_cmd_hold(); join
    `endif
    `ifdef TB_TEST_cmd_errors
    "cmd_errors":                 fork test_cmd_errors(); join
    `endif
    `ifdef TB_TEST_cmd_follow
    "cmd_follow":                 fork test_cmd_follow(0); join
    `endif
    `ifdef TB_TEST_cmd_follow_idle
    "cmd_follow_idle":            fork test_cmd_follow(1); join
    `endif
    `ifdef TB_TEST_cmd_follow_direct
    "cmd_follow_direct":          fork test_cmd_follow_direct(); join
    `endif
    `ifdef TB_TEST_reset_traffic
    "reset_traffic":              fork test_reset_traffic(); join
    `endif
    `ifdef TB_TEST_meter_cases
    "meter_cases":                fork test_meter_cases(); join
    `endif
    `ifdef TB_TEST_ptp_step
    "ptp_step":                   fork test_ptp_step(); join
    `endif
    `ifdef TB_TEST_gate_timing
    "gate_timing":                fork test_gate_timing(); join
    `endif
    `ifdef TB_TEST_gate_octets
    "gate_octets":                fork test_gate_octets(); join
    `endif
    `ifdef TB_TEST_gate_admin
    "gate_admin":                 fork test_gate_admin(); join
    `endif
    `ifdef TB_TEST_gate_step
    "gate_step":                  fork test_gate_step(); join
    `endif
    `ifdef TB_TEST_reset_values
    "reset_values":               fork test_reset_values(); join
    `endif
    `ifdef TB_TEST_ecc_tables
    "ecc_tables":                 fork test_ecc_tables(); join
    `endif
    `ifdef TB_TEST_filter_reads_under_traffic
    "filter_reads_under_traffic": fork test_filter_reads_under_traffic(); join
    `endif
    `ifdef TB_TEST_scrub_correct
    "scrub_correct":              fork test_scrub_correct(); join
    `endif
    `ifdef TB_TEST_scrub_double
    "scrub_double":               fork test_scrub_double(); join
    `endif
    `ifdef TB_TEST_scrub_race
    "scrub_race":                 fork test_scrub_race(); join
    `endif
    `ifdef TB_TEST_scrub_gate_rams
    "scrub_gate_rams":            fork test_scrub_gate_rams(); join
    `endif
    `ifdef TB_TEST_ecc_count
    "ecc_count":                  fork test_ecc_count(); join
    `endif
    `ifdef TB_TEST_scrub_gate_restart
    "scrub_gate_restart":         fork test_scrub_gate_restart(); join
    `endif
    `ifdef TB_TEST_scrub_stuck_rows
    "scrub_stuck_rows":           fork test_scrub_stuck_rows(); join
    `endif
    `ifdef TB_TEST_cover_gaps
    "cover_gaps":                 fork test_cover_gaps(); join
    `endif
    `ifdef TB_TEST_ecc_log
    "ecc_log":                    fork test_ecc_log(); join
    `endif
    `ifdef TB_TEST_reset_line_rate
    "reset_line_rate":            fork test_reset_line_rate(); join
    `endif
    `ifdef TB_TEST_reset_first_cycle
    "reset_first_cycle":          fork test_reset_first_cycle(); join
    `endif
    `ifdef TB_TEST_reset_pulse
    "reset_pulse":                fork test_reset_pulse(); join
    `endif
    `ifdef TB_TEST_reset_delay
    "reset_delay":                fork test_reset_delay(); join
    `endif
    `ifdef TB_TEST_reset_short_pulses
    "reset_short_pulses":         fork test_reset_short_pulses(); join
    `endif
    `ifdef TB_TEST_ats_smoke
    "ats_smoke":                  fork test_ats_smoke(); join
    `endif
    default:
      if (name.substr(0, 3) == "ats_" || name == "line_rate_ats") ats_test(name);
      else if (name.substr(0, 3) == "env_" || name == "line_rate_env") env_test(name);
      else order_test(name);
  endcase
  // verilog_format: on
endtask

// SHARED SETUP
// Stream s gets handle s, its own filter s and, where asked, meter s.
task automatic stream_setup(int unsigned s, int unsigned kind, filter_cfg_t fcfg);
  bit placed;
  stream_kind[s] = kind;
  sid_place(key_of(stream_desc(s, kind), 0), HANDLE_W'(s), '1, placed);
  check(placed, $sformatf("no room for stream %0d", s));
  filter_idx_all(s, s);
  filter_write(s, fcfg);
endtask

function automatic meter_cfg_t random_meter_cfg();
  /*verilator no_inline_task*/
  meter_cfg_t cfg;
  cfg = '0;
  cfg.mode = meter_mode_e'($urandom_range(1));
  cfg.cir = RATE_W'(MBPS * $urandom_range(1, 2_000));
  cfg.eir = RATE_W'(MBPS * $urandom_range(1, 4_000));
  cfg.cbs = BURST_W'($urandom_range(1_600, 40_000));
  cfg.ebs = BURST_W'($urandom_range(1_600, 80_000));
  cfg.coupling = $urandom_range(1);
  cfg.color_aware = $urandom_range(3) == 0;
  cfg.drop_yellow = $urandom_range(3) == 0;
  cfg.mark_red_en = $urandom_range(7) == 0;
  cfg.overhead = 8'($signed($urandom_range(40)) - 20);
  return cfg;
endfunction

task automatic check_all_counters(int unsigned filters_used, int unsigned meters_used);
  for (int f = 0; f < filters_used; f++) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, f * 8 + c);
  end
  for (int m = 0; m < meters_used; m++) begin
    for (int c = 0; c < NUM_METER_CNT; c++) counter_check(TBL_METER_CNT, m * 4 + c);
    meter_state_check(m);
  end
endtask

task automatic traffic_on(int unsigned p, int unsigned first, int unsigned count, int unsigned kind,
                          int unsigned len_min, int unsigned len_max, int unsigned gap_max_ns);
  ports[p].templates.delete();
  for (int s = first; s < first + count; s++) begin
    ports[p].templates.push_back(stream_desc(s, stream_kind.exists(s) ? stream_kind[s] : kind));
  end
  ports[p].len_min = len_min;
  ports[p].len_max = len_max;
  ports[p].gap_max_ns = gap_max_ns;
  ports[p].start(now_ps);
endtask

// BASIC
// A few streams of every kind through filters and metered paths
task automatic test_basic();
  start_block();
  for (int s = 0; s < 12; s++) begin
    stream_setup(s, s % 3, filter_cfg(1_500, 0, -1, s));
    meter_commit(s, meter_cfg(meter_mode_e'(s % 2), 200 * MBPS, 3_000, 400 * MBPS, 6_000), 1);
  end
  for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, p, 1, p % 3, 64, 1_518, p < 4 ? 400 : 4_000);
  run_cycles(20_000);
  drain();
  check_all_counters(12, 12);
endtask

// LINE RATE
// Minimum-size frames on every port while the host rewrites filter-index
// rows back to back, those of the streams in use among them
task automatic test_line_rate();
  int unsigned cycles;
  bit          host_run;
  filter_idx_t entry;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100_000;
  start_block();
  for (int s = 0; s < 24; s++) begin
    stream_setup(s, 1 + s % 2, filter_cfg(0, 0, -1, s));
    meter_commit(s, meter_cfg(MODE_RFC2698, 5 * GBPS, 20_000, 10 * GBPS, 40_000), 1);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic_on(p, 2 * p, 2, 1 + p % 2, MIN_FRAME, MIN_FRAME, 0);
  end
  run_cycles(2_000);
  window_start();
  host_run = 1;
  fork
    begin
      int unsigned handle;
      handle = 40;
      while (host_run) begin
        entry.valid = 1;
        entry.filter_id = FILTER_W'(FILTERS - 1 - handle % 16);
        table_write(TBL_FILTER_IDX, handle * NUM_PRIOS + handle % NUM_PRIOS, DATA_W'(entry), $bits(
                    filter_idx_t));
        handle = handle == 0 ? STREAMS - 1 : handle - 1;
      end
    end
    begin
      run_cycles(cycles);
      window_end();
      host_run = 0;
    end
  join
  check(measured_mpps > 71.0, $sformatf("sustained %0.2f Mpps", measured_mpps));
  drain();
  check_all_counters(24, 24);
endtask

// RANDOM TRAFFIC
// Random streams, filters, meters in every mode and gates with schedules
task automatic test_random_traffic();
  int unsigned                  streams;
  int unsigned                  gate_count;
  longint unsigned              t_issue;
  gate_cfg_t                    gcfg;
  gate_entry_t                  entry;
  longint unsigned              cycle_ns;
  longint unsigned              sum;
  int unsigned                  entries;
  int                           gate_of;
  int                           meter_of;
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  streams = 48;
  gate_count = 8;
  start_block();

  // Gates: random lists, changes with base times in the past and the future
  for (int g = 0; g < gate_count; g++) begin
    entries = $urandom_range(1, 6);
    sum = 0;
    for (int i = 0; i < entries; i++) begin
      entry = gate_entry(
          $urandom_range(
              3
          ) != 0,
          $urandom_range(
              1
          ) ? int'($urandom_range(
              7
          )) : -1,
          $urandom_range(
              2_000, 12_000
          ),
          $urandom_range(
              3) == 0 ? 6_000 : 0
      );
      sum += entry.interval;
      gate_entry_write(g, i, entry);
    end
    cycle_ns = sum + $urandom_range(0, 8_000);
    if (cycle_ns < 16_000) cycle_ns = 16_000;
    gcfg = '0;
    gcfg.enable = 1;
    gcfg.admin_state = $urandom_range(1);
    gcfg.admin_ipv_valid = $urandom_range(1);
    gcfg.admin_ipv = 3'($urandom_range(7));
    gcfg.inv_rx_en = 0;
    gcfg.octets_en = 0;
    gcfg.list_len = 7'(entries);
    gcfg.cycle_time = cycle_ns;
    gcfg.cycle_ext = $urandom_range(0, 4_000);
    t_issue = ptp_now();
    // Keep every candidate change time far from the reference time window.
    if (g % 2 == 0) begin
      gcfg.base_time = t_issue + (1 << GATE_REF_ALLOW_LOG2) + 20_000 + $urandom_range(0, 50_000);
    end else begin
      gcfg.base_time = t_issue + (1 << GATE_REF_ALLOW_LOG2) + cycle_ns / 2 - 7 * cycle_ns;
    end
    gate_cfg_write(g, gcfg);
    host_cmd(CMD_CHANGE, TBL_GATE_CFG, g, '0, 0, err, rdata);
  end

  // Streams, filters and meters
  for (int s = 0; s < streams; s++) begin
    gate_of  = $urandom_range(2) == 0 ? int'($urandom_range(gate_count - 1)) : -1;
    meter_of = $urandom_range(4) != 0 ? int'($urandom_range(streams / 2 - 1)) : -1;
    stream_setup(s, $urandom_range(2), filter_cfg(
                 $urandom_range(
                     3
                 ) == 0 ? $urandom_range(
                     200, 1_500
                 ) : 0,
                 $urandom_range(
                     5
                 ) == 0,
                 gate_of,
                 meter_of
                 ));
  end
  for (int m = 0; m < streams / 2; m++) meter_commit(m, random_meter_cfg(), $urandom_range(1));

  // Traffic across the change times, with commits and state reads of
  // meters in use
  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic_on(p, 4 * p, 4, p % 3, MIN_FRAME, MAX_FRAME, p < 4 ? 300 : 3_000);
    ports[p].dei_random = 1;
  end
  for (int i = 0; i < 30; i++) begin
    run_cycles(5_000);
    meter_commit($urandom_range(streams / 2 - 1), random_meter_cfg(), $urandom_range(1));
    meter_state_check($urandom_range(streams / 2 - 1));
  end
  drain();
  check_all_counters(streams, streams / 2);
endtask

// SID CAPACITY
int unsigned ipv6_every;

// 4,096 identities, every eighth one IPv6 by default, placed through the host by the
// hashes in identifier order. A key whose rows are taken first moves narrow
// occupants to free rows of their own, then goes to the CAM. Every one is
// then looked up by a frame.
task automatic test_sid_capacity();
  int unsigned placed_count;
  int unsigned cam_used;
  int unsigned first_failure;
  bit          placed;
  int unsigned id;
  if (!$value$plusargs("IPV6_EVERY=%d", ipv6_every)) ipv6_every = 8;
  start_block();
  placed_count = 0;
  first_failure = NUM_HANDLES;
  moves = 0;
  for (id = 0; id < NUM_HANDLES; id++) begin
    sid_place(key_of(stream_desc(id, capacity_kind(id)), 0), HANDLE_W'(id), '1, placed, 1);
    if (placed) placed_count++;
    else if (first_failure == NUM_HANDLES) first_failure = placed_count;
  end
  cam_used = 0;
  foreach (model.sid.cam[i]) cam_used += model.sid.cam[i].valid;
  $display(
      "MEASURE sid_capacity placed=%0d of %0d ipv6_every=%0d cam_used=%0d moves=%0d first_failure_after=%0d",
      placed_count, NUM_HANDLES, ipv6_every, cam_used, moves, first_failure);
  check(placed_count == NUM_HANDLES, "not every identity was placed");

  for (id = 0; id < NUM_HANDLES; id++) begin
    send(id % NUM_PORTS, stream_desc(id, capacity_kind(id)), ptp_now(), 0);
    if (id % NUM_PORTS == NUM_PORTS - 1) run_cycles(70);
  end
  drain();
endtask

function automatic int unsigned capacity_kind(int unsigned id);
  return id % ipv6_every == ipv6_every - 1 ? 2 : 1;
endfunction

// IPV6 HALVES
// A and B sit in pair 0/1. C takes A's low half and B's high half and is
// made to hash onto A's even row and B's odd row, so only the pair tag can
// keep it from matching.
task automatic test_sid_ipv6_halves();
  desc_t                   a;
  desc_t                   b;
  desc_t                   c;
  logic        [KEY_W-1:0] key_a;
  logic        [KEY_W-1:0] key_b;
  logic        [KEY_W-1:0] key_c;
  bit                      placed;
  int unsigned             tries;
  start_block();
  a = stream_desc(100, 2);
  b = stream_desc(200, 2);
  key_a = key_of(a, 0);

  // High half of B differs from A only in src_ip bits above the low half.
  tries = 0;
  do begin
    b.src_ip[127:10] = {$urandom(), $urandom(), $urandom(), 22'($urandom())};
    key_b = key_of(b, 0);
    key_c = {key_b[KEY_W-1:HALF_KEY_W], key_a[HALF_KEY_W-1:0]};
    tries++;
  end while (model.sid.row_of(
      0, key_c
  ) != model.sid.row_of(
      0, key_a
  ) && tries < 100_000);
  // Low half of B then moves until C's odd row is B's odd row.
  do begin
    b.dst_ip = {$urandom(), $urandom(), $urandom(), $urandom()};
    key_b = key_of(b, 0);
    tries++;
  end while ((model.sid.row_of(
      1, key_c
  ) != model.sid.row_of(
      1, key_b
  ) || model.sid.row_of(
      0, key_b
  ) == model.sid.row_of(
      0, key_a
  ) || model.sid.row_of(
      1, key_b
  ) == model.sid.row_of(
      1, key_a
  )) && tries < 400_000);
  check(model.sid.row_of(0, key_c) == model.sid.row_of(0, key_a) && model.sid.row_of(1, key_c
        ) == model.sid.row_of(1, key_b), "no colliding third key found");

  sid_place(key_a, 12'd100, '1, placed);
  check(placed, "A not placed");
  sid_place(key_b, 12'd200, '1, placed);
  check(placed, "B not placed");
  c = b;
  c.dst_ip = a.dst_ip;
  c.src_ip[9:0] = a.src_ip[9:0];
  c.dscp = a.dscp;
  c.ip_proto = a.ip_proto;
  c.src_port = a.src_port;
  c.dst_port = a.dst_port;
  check(key_of(c, 0) == key_c, "third key built wrong");

  for (int i = 0; i < 20; i++) begin
    send(4 + i % 3, a, ptp_now(), 100);
    send(7 + i % 3, b, ptp_now(), 100);
    send(0 + i % 3, c, ptp_now(), 100);
    run_cycles(80);
  end
  drain();
  reg_expect(REG_MULTI_HIT_COUNT, model.multi_hit_count, "MULTI_HIT_COUNT");
endtask

// SID MISSES, MULTI-HITS AND MOVES
task automatic test_sid_moves();
  port_cfg_t                cfg;
  sid_way_row_t             row;
  sid_cam_row_t             cam;
  logic         [KEY_W-1:0] key;
  int unsigned              r;
  bit                       placed;
  start_block();

  // Default handle on port 5, a masked entry missing port 3
  cfg = default_port_cfg();
  cfg.default_valid = 1;
  cfg.default_handle = 12'd777;
  set_port_cfg(5, cfg);
  stream_setup(1, 1, filter_cfg(0, 0, -1, -1));
  key = key_of(stream_desc(2, 0), 0);
  sid_place(key, 12'd2, 12'hFF7, placed);

  // Key 3 in way 0 with handle 3 and in the CAM with handle 33
  key = key_of(stream_desc(3, 1), 0);
  row = '0;
  row.valid = 1;
  row.port_mask = '1;
  row.handle = 12'd3;
  row.key_half = key[HALF_KEY_W-1:0];
  table_write(TBL_SID_WAY, model.sid.row_of(0, key), DATA_W'(row), $bits(sid_way_row_t));
  cam = '0;
  cam.valid = 1;
  cam.port_mask = '1;
  cam.handle = 12'd33;
  cam.key = key;
  table_write(TBL_SID_CAM, 5, DATA_W'(cam), $bits(sid_cam_row_t));

  // Misses, the default, the port mask and the multi-hit
  for (int i = 0; i < 12; i++) begin
    send(i, stream_desc(50 + i, i % 3), ptp_now(), 200);
    send(i, stream_desc(2, 0), ptp_now(), 200);
    send(i, stream_desc(3, 1), ptp_now(), 200);
  end
  run_cycles(2_000);
  drain();
  reg_expect(REG_MULTI_HIT_COUNT, model.multi_hit_count, "MULTI_HIT_COUNT");
  check(model.multi_hit_count == 12, "multi-hit frames not modelled as such");

  // Host lookups of the same keys and of a missing one, on every port
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int s = 1; s < 5; s++) begin
      desc_t                 d;
      cmd_err_e              err;
      logic     [DATA_W-1:0] rdata;
      d = stream_desc(s == 4 ? 60 : s, s == 2 ? 0 : 1);
      host_cmd(CMD_LOOKUP, TBL_SID_WAY, p, DATA_W'(d), DATA_WORDS, err, rdata);
    end
  end

  // Copy-then-delete of stream 1 under traffic on every port: way to CAM
  // and back to way 2, never a miss
  for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, 1, 1, 1, MIN_FRAME, 256, 100);
  key = key_of(stream_desc(1, 1), 0);
  for (int round = 0; round < 2; round++) begin
    cam = '0;
    cam.valid = 1;
    cam.port_mask = '1;
    cam.handle = 12'd1;
    cam.key = key;
    table_write(TBL_SID_CAM, 9, DATA_W'(cam), $bits(sid_cam_row_t));
    for (int w = 0; w < SID_WAYS; w++) begin
      r = model.sid.row_of(w, key);
      if (model.sid.way_row[w][r].valid && model.sid.way_row[w][r].handle == 1) begin
        table_write(TBL_SID_WAY, w * ROWS + r, '0, $bits(sid_way_row_t));
      end
    end
    row = '0;
    row.valid = 1;
    row.port_mask = '1;
    row.handle = 12'd1;
    row.key_half = key[HALF_KEY_W-1:0];
    r = model.sid.row_of(2 + round, key);
    table_write(TBL_SID_WAY, (2 + round) * ROWS + r, DATA_W'(row), $bits(sid_way_row_t));
    table_write(TBL_SID_CAM, 9, '0, $bits(sid_cam_row_t));
    run_cycles(500);
  end
  drain();
endtask

// MALFORMED AND OUT OF RANGE
task automatic test_malformed();
  desc_t                  d;
  longint unsigned        now;
  logic            [31:0] status;
  start_block();
  stream_setup(0, 1, filter_cfg(0, 0, -1, 0));
  meter_commit(0, meter_cfg(MODE_MEF, 100 * MBPS, 2_000, 100 * MBPS, 2_000), 1);
  reg_write(REG_INT_ENABLE, (1 << IRQ_MALFORMED) | (1 << IRQ_RANGE));
  check(!irq, "interrupt before any cause");

  for (int i = 0; i < 4; i++) begin
    now = ptp_now();
    d = stream_desc(0, 1);
    d.length = 100;
    send(4, d, now, 0);
    send(4, stream_desc(0, 1), now, 0);
    ports[4].queue[$].desc.port = 5;
    send(4, stream_desc(0, 1), now, 0);
    ports[4].queue[$].desc.ts_ns = NS_PER_SEC + i;
    send(4, stream_desc(0, 1), now, 0);
    ports[4].queue[$].desc.ts_sec = (48'd1 << SEC_LIMIT_W) + i;
    send(4, stream_desc(0, 1), now, 0);
    ports[4].queue[$].desc.length = 0;
    // Behind and ahead of the range, with margin over the dispatch time
    send(5, stream_desc(0, 1), now - 30_000 - i, 0, 0);
    ports[5].queue[$].ready_ps = now_ps;
    send(5, stream_desc(0, 1), now + 5_000 + i, 0, 0);
    ports[5].queue[$].ready_ps = now_ps;
    send(6, stream_desc(0, 1), now - 2_000, 0);
    run_cycles(600);
  end
  drain();
  reg_expect(REG_MALFORMED_COUNT, model.malformed_count, "MALFORMED_COUNT");
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  reg_read(REG_INT_STATUS, status);
  check(status[IRQ_MALFORMED] && status[IRQ_RANGE], "malformed and range causes not raised");
  check(irq, "interrupt line low with enabled causes");
  reg_write(REG_INT_STATUS, (1 << IRQ_MALFORMED) | (1 << IRQ_RANGE));
  reg_read(REG_INT_STATUS, status);
  check(!status[IRQ_MALFORMED] && !status[IRQ_RANGE], "causes not cleared");
  run_cycles(2);
  check(!irq, "interrupt line high after the clear");
  check_all_counters(1, 1);
endtask

// SDU
task automatic test_sdu_block();
  desc_t              d;
  logic  [DATA_W-1:0] rdata;
  logic  [      31:0] status;
  int                 lengths[$] = '{400, 500, 501, 64, 1500, 200};
  start_block();
  stream_setup(0, 1, filter_cfg(500, 0, -1, 0));
  stream_setup(1, 1, filter_cfg(500, 1, -1, 1));
  meter_commit(0, meter_cfg(MODE_RFC2698, 1 * GBPS, 4_000, 2 * GBPS, 8_000), 1);
  meter_commit(1, meter_cfg(MODE_RFC2698, 1 * GBPS, 4_000, 2 * GBPS, 8_000), 1);
  foreach (lengths[i]) begin
    for (int s = 0; s < 2; s++) begin
      d = stream_desc(s, 1);
      d.length = lengths[i];
      send(s, d, ptp_now(), 500);
    end
    run_cycles(200);
  end
  drain();
  reg_read(REG_INT_STATUS, status);
  check(status[IRQ_BLOCKED], "stream blocked cause not raised");
  table_read(TBL_FILTER, 1, $bits(filter_cfg_t) + 1, rdata);
  check(rdata[$bits(filter_cfg_t)], "blocked latch not read back");
  check_all_counters(2, 2);
  simple_cmd(CMD_CLEAR, TBL_FILTER, 1, '0, 0, CERR_NONE);
  for (int i = 0; i < 4; i++) begin
    send(1, stream_desc(1, 1), ptp_now(), 500);
    run_cycles(200);
  end
  drain();
  check_all_counters(2, 2);
endtask

// LATCH CLEARS UNDER TRAFFIC
// Each latch is set, then cleared while its stream keeps arriving.
task automatic test_latch_clear();
  desc_t     d;
  gate_cfg_t gcfg;
  start_block();

  // Stream 0: filter with block enable; stream 1: mark-all-red meter;
  // stream 2: gate 0 closed by admin state with the invalid-receive latch
  stream_setup(0, 1, filter_cfg(300, 1, -1, -1));
  stream_setup(1, 1, filter_cfg(0, 0, -1, 1));
  stream_setup(2, 1, filter_cfg(0, 0, 0, -1));
  begin
    meter_cfg_t mcfg;
    mcfg = meter_cfg(MODE_RFC2698, 40 * GBPS, 1_522, 40 * GBPS, 1_522);
    mcfg.mark_red_en = 1;
    meter_commit(1, mcfg, 1);
  end
  gcfg = '0;
  gcfg.admin_state = 0;
  gcfg.inv_rx_en = 1;
  gcfg.list_len = 1;
  gcfg.cycle_time = 16_000;
  gate_cfg_write(0, gcfg);

  // Set each latch with one frame
  d = stream_desc(0, 1);
  d.length = 400;
  send(0, d, ptp_now(), 0);
  d = stream_desc(1, 1);
  d.length = 1_600;
  send(1, d, ptp_now(), 0);
  send(2, stream_desc(2, 1), ptp_now(), 0);
  run_cycles(200);
  drain();
  gcfg.admin_state = 1;
  gate_cfg_write(0, gcfg);

  // Continuous traffic on all three, then the clears
  traffic_on(0, 0, 1, 1, MIN_FRAME, 200, 0);
  traffic_on(1, 1, 1, 1, MIN_FRAME, MIN_FRAME, 0);
  traffic_on(2, 2, 1, 1, MIN_FRAME, 200, 0);
  run_cycles(500);
  simple_cmd(CMD_CLEAR, TBL_FILTER, 0, '0, 0, CERR_NONE);
  run_cycles(300);
  simple_cmd(CMD_CLEAR, TBL_METER_ST, 1, '0, 0, CERR_NONE);
  run_cycles(300);
  simple_cmd(CMD_CLEAR, TBL_GATE_ST, 0, '0, 0, CERR_NONE);
  run_cycles(300);
  drain();
endtask

// STATISTICS
// Four ports send one stream back to back; every counter is read and
// cleared mid-burst and read again at the end. Each value is checked
// against the model at the command's dispatch.
localparam int unsigned CLEAR_ROUNDS = 8;

task automatic test_stats_clear();
  logic        [CNT_W-1:0] first   [NUM_FILTER_CNT + NUM_METER_CNT];
  logic        [CNT_W-1:0] last    [NUM_FILTER_CNT + NUM_METER_CNT];
  logic        [CNT_W-1:0] at_issue[NUM_FILTER_CNT + NUM_METER_CNT];
  logic        [CNT_W-1:0] at_done [NUM_FILTER_CNT + NUM_METER_CNT];
  table_e                  tbl;
  int unsigned             index;
  int unsigned             split;
  int unsigned             rounds;
  start_block();
  stream_setup(0, 1, filter_cfg(1_000, 0, -1, 0));
  meter_commit(0, meter_cfg(MODE_RFC2698, 2 * GBPS, 3_000, 6 * GBPS, 9_000), 1);
  for (int p = 0; p < 4; p++) traffic_on(p, 0, 1, 1, MIN_FRAME, 1_200, 0);
  run_cycles(3_000);

  // Increments land on both sides of about one clear in five, as the random
  // frame lengths fall, and a pass over the nine counters can miss the case.
  // The pass is repeated, a bounded number of times, until a clear has had
  // increments on both sides.
  split  = 0;
  rounds = 0;
  while (split == 0 && rounds < CLEAR_ROUNDS) begin
    for (int c = 0; c < NUM_FILTER_CNT + NUM_METER_CNT; c++) begin
      tbl = c < NUM_FILTER_CNT ? TBL_FILTER_CNT : TBL_METER_CNT;
      index = c < NUM_FILTER_CNT ? c : c - NUM_FILTER_CNT;
      at_issue[c] = model.stats.read(tbl, index, 0);
      counter_read(tbl, index, 1, first[c]);
      at_done[c] = model.stats.read(tbl, index, 0);
      check(first[c] >= at_issue[c], $sformatf(
            "counter %0d: cleared value %0d below %0d at issue", c, first[c], at_issue[c]));
      if (first[c] > at_issue[c] && at_done[c] > 0) split++;
    end
    rounds++;
  end
  run_cycles(3_000);
  drain();
  for (int c = 0; c < NUM_FILTER_CNT + NUM_METER_CNT; c++) begin
    tbl   = c < NUM_FILTER_CNT ? TBL_FILTER_CNT : TBL_METER_CNT;
    index = c < NUM_FILTER_CNT ? c : c - NUM_FILTER_CNT;
    counter_read(tbl, index, 0, last[c]);
  end
  check(first[FCNT_MATCH] > 0 && last[FCNT_MATCH] > 0, "no frames counted around the clear");
  check(split > 0, $sformatf(
        "no clear had increments landing on both sides of it in %0d rounds", rounds));
  $display("MEASURE %s clears_with_increments_on_both_sides=%0d rounds=%0d", test_name, split,
           rounds);
  meter_state_check(0);
endtask

// ECC
task automatic test_ecc_inject();
  desc_t              d;
  logic  [      31:0] value;
  logic  [DATA_W-1:0] rdata;
  start_block();
  stream_setup(0, 1, filter_cfg(1_500, 0, -1, 0));
  stream_setup(1, 1, filter_cfg(1_500, 0, -1, -1));
  meter_commit(0, meter_cfg(MODE_MEF, 1 * GBPS, 4_000, 1 * GBPS, 4_000), 1);
  reg_expect(REG_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT after init");
  reg_expect(REG_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT after init");

  // Single-bit error in filter 0's row: frames are unaffected
  reg_write(REG_ECC_INJECT, 32'd1);
  filter_write(0, filter_cfg(1_500, 0, -1, 0));
  reg_write(REG_ECC_INJECT, 32'd0);
  for (int i = 0; i < 8; i++) begin
    send(4, stream_desc(0, 1), ptp_now(), 300);
    run_cycles(100);
  end
  drain();
  reg_read(REG_ECC_CORR_COUNT, value);
  check(value >= 1, "corrected error not counted");
  reg_read(REG_ECC_LAST, value);
  check(value[30] && value[20:16] == TBL_FILTER && value[15:0] == 0, $sformatf(
        "ECC_LAST 0x%08h after a corrected error in filter 0", value));
  table_read(TBL_FILTER, 0, $bits(filter_cfg_t) + 1, rdata);
  reg_read(REG_INT_STATUS, value);
  check(value[IRQ_ECC_CORR], "corrected-error cause not raised");

  // Double-bit error in a filter-index row: those frames drop with ECC
  reg_write(REG_ECC_INJECT, 32'd3);
  filter_idx_write(1, 3, 1);
  reg_write(REG_ECC_INJECT, 32'd0);
  for (int i = 0; i < 8; i++) begin
    d = stream_desc(1, 1);
    d.pcp = 3 + i % 2;
    send(5, d, ptp_now(), 300);
    run_cycles(100);
  end
  drain();
  reg_read(REG_ECC_UNCORR_COUNT, value);
  check(value >= 4, $sformatf("ECC_UNCORR_COUNT %0d after four frames on the row", value));
  reg_read(REG_ECC_LAST, value);
  check(value[31] && value[20:16] == TBL_FILTER_IDX && value[15:0] == 1 * NUM_PRIOS + 3, $sformatf(
        "ECC_LAST 0x%08h after an uncorrectable error", value));
  reg_read(REG_INT_STATUS, value);
  check(value[IRQ_ECC_UNCORR], "uncorrectable-error cause not raised");

  // A clean rewrite repairs the row
  filter_idx_write(1, 3, 1);
  for (int i = 0; i < 4; i++) begin
    d = stream_desc(1, 1);
    d.pcp = 3;
    send(5, d, ptp_now(), 300);
    run_cycles(100);
  end
  drain();
  check_all_counters(2, 1);
endtask

// HOLDING RULE
// A write of DATA[0] issued while a command runs is held until the command
// completes, and the command uses the data written before it.
task automatic test_cmd_hold();
  filter_cfg_t              cfg;
  logic        [DATA_W-1:0] rdata;
  logic        [      31:0] status;
  logic        [      31:0] word;
  logic        [       1:0] resp;
  bit                       write_done;
  bit                       busy_after_write;
  int unsigned              busy_polls;
  int unsigned              busy_total;
  cmd_t                     cmd;
  logic        [DATA_W-1:0] unused;
  bit                       valid;
  start_block();
  busy_total = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    ports[p].templates.push_back(stream_desc(p, 1));
    ports[p].start(now_ps);
  end
  run_cycles(500);
  for (int round = 0; round < 8; round++) begin
    cfg = filter_cfg(100 + round, round % 2, -1, round);
    for (int k = 0; k < words_of($bits(filter_cfg_t)); k++) begin
      reg_write(REG_DATA + 16'(4 * k), DATA_W'(cfg) >> (32 * k));
    end
    reg_write(REG_CMD_INDEX, 32'(round));
    cmd = '0;
    cmd.op = CMD_WRITE;
    cmd.tbl = TBL_FILTER;
    cmd.index = round;
    cmd.wdata = DATA_W'(cfg);
    order_begin(cmd);
    reg_write(REG_CMD, {20'd0, 4'(TBL_FILTER), 4'd0, 4'(CMD_WRITE)});
    write_done = 0;
    busy_after_write = 0;
    busy_polls = 0;
    fork
      begin
        axi_write(REG_DATA, 32'hFFFF_FFFF, resp);
        write_done = 1;
      end
      begin
        do begin
          axi_read(REG_CMD_STATUS, status, resp);
          if (status[0]) busy_polls++;
          if (status[0] && write_done) busy_after_write = 1;
        end while (status[0]);
      end
    join
    void'(order_end(ptp_now(), unused, valid));
    check(!busy_after_write, "DATA write answered while the command was busy");
    busy_total += busy_polls;
    table_read(TBL_FILTER, round, $bits(filter_cfg_t) + 1, rdata);
  end
  check(busy_total > 0, "no command was ever seen busy");
  drain();
endtask

// COMMAND ERRORS
task automatic test_cmd_errors();
  gate_entry_t e;
  gate_cfg_t   c;
  meter_cfg_t  m;
  start_block();
  simple_cmd(CMD_READ, table_e'(4'd12), 0, '0, 32, CERR_TABLE);
  simple_cmd(CMD_READ, TBL_FILTER, FILTERS, '0, 32, CERR_INDEX);
  simple_cmd(CMD_READ, TBL_SID_CAM, SID_CAM_DEPTH, '0, 32, CERR_INDEX);
  simple_cmd(CMD_COMMIT, TBL_FILTER, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_WRITE, TBL_METER_ST, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_WRITE, TBL_GATE_OPER, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_LOOKUP, TBL_SID_CAM, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_WRITE, TBL_GATE_OPER, GATES * GATE_LIST, '0, 32, CERR_OP);
  simple_cmd(CMD_READ, TBL_FILTER_CNT, 6, '0, 64, CERR_INDEX);
  simple_cmd(CMD_READ, TBL_FILTER_CNT, 8 + 7, '0, 64, CERR_INDEX);
  simple_cmd(CMD_READ_CLEAR, TBL_METER_CNT, 3, '0, 64, CERR_INDEX);
  simple_cmd(CMD_READ, TBL_METER_CNT, 2, '0, 64, CERR_NONE);
  m = meter_cfg(MODE_MEF, 40 * GBPS + 1, 100, 1_000, 100);
  meter_commit(0, m, 0, CERR_RANGE);
  m = meter_cfg(MODE_MEF, 1_000, 16_777_217, 1_000, 100);
  meter_commit(0, m, 0, CERR_RANGE);
  m = meter_cfg(MODE_MEF, 40 * GBPS, 16_777_216, 40 * GBPS, 16_777_216);
  meter_commit(0, m, 0, CERR_NONE);
  e = gate_entry(1, -1, 1_999, 0);
  gate_entry_write(0, 0, e, CERR_RANGE);
  c = '0;
  c.list_len = 1;
  c.cycle_time = 15_999;
  gate_cfg_write(0, c, CERR_RANGE);
  c.cycle_time = 16_000;
  c.list_len   = 0;
  gate_cfg_write(0, c, CERR_RANGE);
  c.list_len = GATE_LIST + 1;
  gate_cfg_write(0, c, CERR_RANGE);
  simple_cmd(CMD_CANCEL, TBL_GATE_CFG, 0, '0, 0, CERR_TOO_LATE);
  reg_expect(REG_ID, BLOCK_ID, "ID");
  begin
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(16'h0FF0, data, resp);
    check(resp == RESP_SLVERR && data == 0, "unmapped read not refused");
    axi_write(16'h0FF0, 32'h1, resp);
    check(resp == RESP_SLVERR, "unmapped write not refused");
    axi_write(REG_ID, 32'h1, resp);
    check(resp == RESP_OKAY, "read-only write not answered OKAY");
  end
  reg_expect(REG_ID, BLOCK_ID, "ID after a write");
  begin
    logic [31:0] status;
    reg_read(REG_INT_STATUS, status);
    check(status[IRQ_CMD_DONE] && status[IRQ_CMD_ERR], "command causes not raised");
  end
endtask

// RESET UNDER TRAFFIC
task automatic test_reset_traffic();
  logic [31:0] data;
  logic [ 1:0] resp;
  start_block();
  for (int s = 0; s < 12; s++) begin
    stream_setup(s, 1, filter_cfg(0, 0, -1, s));
    meter_commit(s, meter_cfg(MODE_RFC2698, 500 * MBPS, 3_000, 1 * GBPS, 6_000), 1);
  end
  for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, p, 1, 1, MIN_FRAME, 600, 100);
  run_cycles(3_000);

  // Reset for three cycles in mid-traffic, then a read of the host in the
  // first cycle after the internal reset while every port keeps offering
  rst_n <= 0;
  run_cycles(3);
  rst_n <= 1;
  to_first_cycle();
  axi_read(REG_ID, data, resp);
  check(data == BLOCK_ID && resp == RESP_OKAY, "ID read in the first cycle after reset");
  check(bus_ar_cycle == reset_end_cycle, $sformatf(
        "ID read offered in the first cycle after reset taken %0d cycles later",
        bus_ar_cycle - reset_end_cycle));
  reg_write(REG_INT_ENABLE, 32'h0000_0FFF);
  reg_expect(REG_INT_ENABLE, 32'h0000_0FFF, "INT_ENABLE written right after reset");
  reg_read(REG_STATUS, data);
  check(!data[0], "init done right after reset");

  // A table command issued during initialization waits for its end
  filter_write(7, filter_cfg(1_000, 1, -1, -1));
  reg_read(REG_STATUS, data);
  check(data[0], "table command completed before initialization ended");
  wait_init();
  reg_expect(REG_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT after init");
  reg_expect(REG_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT after init");
  run_cycles(2_000);

  // Tables came back empty. Identification and the filters are set up
  // under traffic.
  for (int p = 0; p < NUM_PORTS; p++) set_port_cfg(p, default_port_cfg());
  run_cycles(1_000);
  for (int s = 0; s < 12; s++) begin
    stream_setup(s, 1, filter_cfg(0, 0, -1, s));
  end
  run_cycles(2_000);
  drain();
  check_all_counters(12, 12);
endtask

// METER CASES
task automatic test_meter_cases();
  desc_t           d;
  longint unsigned t0;
  gate_cfg_t       gcfg;
  start_block();

  // Gate-closed frame between two frames of one meter. Streams 0 (gate 0,
  // closed) and 1 (no gate) share meter 0. X leaves 78 octets; A and B are
  // offered in the same cycle on two ports, and A's refill must survive its
  // gate drop for B (150 octets) to be green.
  gcfg = '0;
  gcfg.admin_state = 0;
  gcfg.list_len = 1;
  gcfg.cycle_time = 16_000;
  gate_cfg_write(0, gcfg);
  stream_setup(0, 1, filter_cfg(0, 0, 0, 0));
  stream_setup(1, 1, filter_cfg(0, 0, -1, 0));
  meter_commit(0, meter_cfg(MODE_RFC2698, 1 * GBPS, 1_600, 1 * GBPS, 1_600), 1);
  t0 = ptp_now();
  d = stream_desc(1, 1);
  d.length = 1_522;
  send(1, d, t0, 300);
  send(0, stream_desc(0, 1), t0 + 1_000, 800);
  d.length = 150;
  send(2, d, t0 + 1_500, 300);
  run_cycles(1_000);
  drain();
  check(model.stats.meter_cnt[0][COLOR_GREEN] == 2,
        "meter 0 case not modelled as two green frames");
  meter_state_check(0);

  // A frame exactly equal to the bucket, in both modes, with no refill
  stream_setup(2, 1, filter_cfg(0, 0, -1, 2));
  stream_setup(3, 1, filter_cfg(0, 0, -1, 3));
  meter_commit(2, meter_cfg(MODE_RFC2698, 0, 1_000, 0, 1_000), 1);
  meter_commit(3, meter_cfg(MODE_MEF, 0, 1_000, 0, 700), 1);
  for (int s = 2; s < 4; s++) begin
    d = stream_desc(s, 1);
    d.length = 1_000;
    send(0, d, ptp_now(), 0);
    d.length = 700;
    send(0, d, ptp_now(), 0);
    d.length = 1;
    send(0, d, ptp_now(), 0);
    run_cycles(400);
  end
  drain();
  meter_state_check(2);
  meter_state_check(3);

  // CIR rewrites while frames of the meter are in flight
  stream_setup(4, 1, filter_cfg(0, 0, -1, 4));
  meter_commit(4, meter_cfg(MODE_MEF, 10 * GBPS, 3_000, 1 * GBPS, 3_000), 1);
  traffic_on(4, 4, 1, 1, MIN_FRAME, MIN_FRAME, 0);
  run_cycles(300);
  for (int i = 0; i < 8; i++) begin
    meter_commit(4, meter_cfg(MODE_MEF, i % 2 ? 10 * GBPS : 5 * GBPS, 3_000, 1 * GBPS, 3_000), 0);
    run_cycles($urandom_range(20, 90));
  end
  drain();
  meter_state_check(4);

  // A commit right behind frames of a draining meter: its time lies before
  // theirs, so it installs the new rate with zero elapsed time. A burst
  // after its completion then shows the new rate.
  for (int i = 0; i < 3; i++) begin
    d = stream_desc(4, 1);
    d.length = 1_500;
    send(0, d, ptp_now(), 0);
  end
  meter_commit(4, meter_cfg(MODE_MEF, 300 * MBPS, 3_000, 100 * MBPS, 3_000), 0);
  for (int i = 0; i < 12; i++) begin
    d = stream_desc(4, 1);
    d.length = 200 + 100 * i;
    send(0, d, ptp_now(), 0);
    run_cycles(150);
  end
  drain();
  meter_state_check(4);

  // Two ports on one meter, one of them lagging, so timestamps interleave
  // out of order at the meter
  stream_setup(5, 1, filter_cfg(0, 0, -1, 5));
  meter_commit(5, meter_cfg(MODE_MEF, 1_500 * MBPS, 4_000, 500 * MBPS, 4_000), 1);
  traffic_on(1, 5, 1, 1, MIN_FRAME, 800, 200);
  traffic_on(2, 5, 1, 1, MIN_FRAME, 800, 200);
  ports[1].lag_max_ns = 50;
  ports[2].lag_ns = 3_000;
  run_cycles(6_000);
  drain();
  meter_state_check(5);
  check_all_counters(6, 6);
endtask

// PTP STEPS
// Ports 0 and 1 share meter 0; the time steps forward by 2 s and back by
// 2 s while both keep sending, so old stamps arrive after each step.
task automatic test_ptp_step();
  logic [31:0] status;
  start_block();
  stream_setup(0, 1, filter_cfg(0, 0, -1, 0));
  meter_commit(0, meter_cfg(MODE_MEF, 10 * MBPS, 1_518, 10 * MBPS, 1_518), 1);
  traffic_on(0, 0, 1, 1, MIN_FRAME, 300, 300);
  traffic_on(1, 0, 1, 1, MIN_FRAME, 300, 300);
  ports[1].lag_ns = 3_500;
  run_cycles(3_000);
  step_request = 2 * NS_PER_S;
  run_cycles(3_000);
  step_request = -2 * longint'(NS_PER_S);
  run_cycles(3_000);
  drain();
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  reg_read(REG_INT_STATUS, status);
  check(status[IRQ_PTP_STEP], "PTP step cause not raised");
  check(model.meter.green_checks() > 0, "no green frame reached the bound check");
  check_all_counters(1, 1);
endtask

// GATE TIMING
// Frames 1 ns before and exactly at every boundary of gate schedules that
// start with a future base time, a base time in the past, a change inside
// the extension and a change that truncates a cycle.
localparam longint unsigned GATE_CYCLE = 20_000;
localparam longint unsigned GATE_EXT = 5_000;
localparam int unsigned COPY_WAIT = 12_000;

task automatic test_gate_timing();
  gate_cfg_t                    gcfg;
  longint unsigned              t_issue;
  longint unsigned              start;
  longint unsigned              boundary;
  longint unsigned              horizon;
  longint unsigned              probes   [$];
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  int unsigned                  port;
  start_block();
  for (int g = 0; g < 4; g++) begin
    stream_setup(g, 1, filter_cfg(0, 0, g, -1));
    gate_entry_write(g, 0, gate_entry(1, 3, 5_000, 0));
    gate_entry_write(g, 1, gate_entry(0, -1, 4_000, 0));
    gate_entry_write(g, 2, gate_entry(1, 6, 9_000, 0));
    gcfg = '0;
    gcfg.enable = 1;
    gcfg.admin_state = 0;
    gcfg.list_len = 3;
    gcfg.cycle_time = GATE_CYCLE;
    gcfg.cycle_ext = GATE_EXT;
    t_issue = ptp_now();
    gcfg.base_time = g == 1 ? t_issue + (1 << GATE_REF_ALLOW_LOG2) + 10_000 - 9 * GATE_CYCLE :
      t_issue + (1 << GATE_REF_ALLOW_LOG2) + 30_000;
    gate_cfg_write(g, gcfg);
    host_cmd(CMD_CHANGE, TBL_GATE_CFG, g, '0, 0, err, rdata);
  end

  // Second changes on gates 2 and 3 once the first are in force and copied
  // back: one inside the extension of a cycle, one truncating a cycle
  wait_gate_time(model.gate.change_time(3) + 2_000);
  run_cycles(COPY_WAIT);
  for (int g = 2; g < 4; g++) begin
    gate_entry_write(g, 0, gate_entry(0, 1, 3_000, 0));
    gate_entry_write(g, 1, gate_entry(1, 2, 13_000, 0));
    gcfg = model.gate.admin_config(g);
    gcfg.list_len = 2;
    gcfg.cycle_time = 16_000;
    t_issue = ptp_now();
    start = model.gate.oper_config(g).base_time;
    start += hm_ref_gate::ceil_steps(
        t_issue + (1 << GATE_REF_ALLOW_LOG2) + 40_000 - start, GATE_CYCLE
    ) * GATE_CYCLE;
    gcfg.base_time = g == 2 ? start + GATE_CYCLE + GATE_EXT / 2 : start + 7_000;
    gate_cfg_write(g, gcfg);
    host_cmd(CMD_CHANGE, TBL_GATE_CFG, g, '0, 0, err, rdata);
  end

  // Every boundary up to the horizon on each gate, in time order
  horizon = model.gate.change_time(2) > model.gate.change_time(3) ? model.gate.change_time(2) :
      model.gate.change_time(3);
  horizon += 3 * GATE_CYCLE;
  for (int g = 0; g < 4; g++) begin
    boundary = model.gate.next_boundary(g, ptp_now() + 2_000);
    while (boundary < horizon) begin
      probes.push_back(boundary * 4 + g);
      boundary = model.gate.next_boundary(g, boundary);
    end
  end
  probes.sort();
  port = 0;
  foreach (probes[i]) begin
    wait_gate_time(probes[i] / 4 - 1_500);
    gate_probe(probes[i] % 4, probes[i] / 4, port);
    port = (port + 1) % NUM_PORTS;
  end
  wait_gate_time(horizon + 6_000);
  drain();
  check_all_counters(4, 0);
endtask

// Frames at boundary - 1 and at the boundary, queued to go out a little
// after the local time passes them
task automatic gate_probe(int unsigned g, longint unsigned boundary, int unsigned port);
  send(port, stream_desc(g, 1), boundary - 1, 500 + $urandom_range(2_000));
  send(port, stream_desc(g, 1), boundary, 500 + $urandom_range(2_000));
endtask

task automatic wait_gate_time(longint unsigned t);
  while (ptp_now() < t) @(posedge clk);
endtask

// GATE OCTETS
// Two 1,600-octet frames back to back in one interval with a 3,000-octet
// maximum, with and without the octets-exceeded latch
task automatic test_gate_octets();
  gate_cfg_t                    gcfg;
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  longint unsigned              t;
  desc_t                        d;
  gate_status_t                 status;
  start_block();
  for (int g = 0; g < 2; g++) begin
    stream_setup(g, 1, filter_cfg(0, 0, g, -1));
    gate_entry_write(g, 0, gate_entry(1, -1, 10_000, 3_000));
    gate_entry_write(g, 1, gate_entry(1, -1, 10_000, 0));
    gcfg = '0;
    gcfg.enable = 1;
    gcfg.admin_state = 1;
    gcfg.octets_en = g == 1;
    gcfg.list_len = 2;
    gcfg.cycle_time = 20_000;
    gcfg.base_time = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + 30_000;
    gate_cfg_write(g, gcfg);
    host_cmd(CMD_CHANGE, TBL_GATE_CFG, g, '0, 0, err, rdata);
  end
  wait_gate_time(model.gate.change_time(0) + 10_000);
  for (int round = 0; round < 4; round++) begin
    t = model.gate.next_boundary(0, ptp_now() + 1_000);
    for (int g = 0; g < 2; g++) begin
      d = stream_desc(g, 1);
      d.length = 1_600;
      send(0 + 2 * g, d, t + 100, 300);
      send(1 + 2 * g, d, t + 100, 300);
      d.length = 64;
      send(4 + g, d, t + 200, 400);
    end
    wait_gate_time(t + 25_000);
  end
  drain();
  check_all_counters(2, 0);
  table_read(TBL_GATE_ST, 1, $bits(gate_status_t), rdata);
  status = rdata[$bits(gate_status_t)-1:0];
  check(status.octets_latched, "octets-exceeded latch not read back on gate 1");
  check(!status.inv_rx_latched, "invalid-receive latch set on gate 1");
endtask

// GATE ADMIN STATE
// A gate without an operational configuration follows its admin state and
// IPV; each write is checked by frames sent well after its completion.
task automatic test_gate_admin();
  gate_cfg_t gcfg;
  start_block();
  stream_setup(0, 1, filter_cfg(0, 0, 0, -1));
  stream_setup(1, 1, filter_cfg(0, 0, 1, -1));
  for (int round = 0; round < 8; round++) begin
    for (int g = 0; g < 2; g++) begin
      gcfg = '0;
      gcfg.enable = g;
      gcfg.admin_state = round % 2;
      gcfg.admin_ipv_valid = round % 4 > 1;
      gcfg.admin_ipv = 3'(round);
      gcfg.list_len = 1;
      gcfg.cycle_time = 16_000;
      gate_cfg_write(g, gcfg);
    end
    run_cycles(2_000);
    for (int g = 0; g < 2; g++) begin
      send(4 + g, stream_desc(g, 1), ptp_now(), 200);
    end
    run_cycles(300);
  end
  drain();
endtask

// CHANGE ON EVERY GATE, THEN A STEP
// Every gate gets a pending change and the time then steps forward by 1 s,
// so every change time is recomputed from the step reference. Frames probe
// each gate 1 ns before and at its change time and its first transition,
// from the fast ports because the change times fall within one cycle.
localparam longint unsigned STEP_CYCLE = 18_000;

task automatic test_gate_step();
  gate_cfg_t                    gcfg;
  longint unsigned              base;
  longint unsigned              probes [$];
  longint unsigned              change;
  desc_t                        d;
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  bit                           placed;
  int unsigned                  port;
  start_block();
  for (int g = 0; g < GATES; g++) begin
    d = stream_desc(g, 1);
    d.pcp = 0;
    sid_place(key_of(d, 0), HANDLE_W'(g), '1, placed);
    check(placed, $sformatf("no room for stream %0d", g));
    filter_idx_write(g, 0, g);
    filter_write(g, filter_cfg(0, 0, g, -1));
  end
  base = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + 400_000;
  for (int g = 0; g < GATES; g++) begin
    simple_cmd(CMD_WRITE, TBL_GATE_ADMIN, g * GATE_LIST, DATA_W'(gate_entry(1, g % 8, 6_000, 0)),
               $bits(gate_entry_t), CERR_NONE);
    simple_cmd(CMD_WRITE, TBL_GATE_ADMIN, g * GATE_LIST + 1, DATA_W'(gate_entry(0, -1, 12_000, 0)),
               $bits(gate_entry_t), CERR_NONE);
    gcfg = '0;
    gcfg.enable = 1;
    gcfg.admin_state = 0;
    gcfg.list_len = 2;
    gcfg.cycle_time = STEP_CYCLE;
    gcfg.base_time = base + g * 1_007;
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(gcfg), $bits(gate_cfg_t), CERR_NONE);
  end
  for (int g = 0; g < GATES; g++) host_cmd(CMD_CHANGE, TBL_GATE_CFG, g, '0, 0, err, rdata);
  step_request = NS_PER_S;
  run_cycles(4);

  for (int g = 0; g < GATES; g++) begin
    change = model.gate.change_time(g);
    probes.push_back(change * 256 + g);
    probes.push_back((change + 6_000) * 256 + g);
  end
  probes.sort();
  port = 0;
  foreach (probes[i]) begin
    wait_gate_time(probes[i] / 256 - 1_500);
    d = stream_desc(probes[i] % 256, 1);
    d.pcp = 0;
    send(port, d, probes[i] / 256 - 1, 300 + $urandom_range(1_500));
    send(port, d, probes[i] / 256, 300 + $urandom_range(1_500));
    port = (port + 1) % FAST_PORTS;
  end
  wait_gate_time(probes[$] / 256 + 8_000);
  drain();
  for (int g = 0; g < GATES; g += 17) begin
    table_read(TBL_GATE_OPER, g * GATE_LIST, $bits(gate_entry_t), rdata);
  end
endtask

// COVER GAPS
// Command errors while a change is pending, malformed and ECC drops on the
// fast ports and octet drops on the slow ports, each result against the model
int unsigned gap_malformed_fast;
int unsigned gap_ecc_fast;
int unsigned gap_octets_slow;
bit gap_watch;

task automatic gap_monitor();
  gap_watch = 1;
  while (gap_watch) begin
    @(posedge clk);
    if (res_valid && rst_int) begin
      if (res_port < FAST_PORTS && res_reason == REASON_MALFORMED) gap_malformed_fast++;
      if (res_port < FAST_PORTS && res_reason == REASON_ECC) gap_ecc_fast++;
      if (res_port >= FAST_PORTS && res_reason == REASON_OCTETS) gap_octets_slow++;
    end
  end
endtask

task automatic test_cover_gaps();
  gate_cfg_t                    gcfg;
  gate_cfg_t                    accepted_cfg;
  gate_cfg_t                    readback;
  gate_entry_t                  entry;
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  logic            [      31:0] value;
  longint unsigned              now;
  longint unsigned              t;
  desc_t                        d;
  int unsigned                  refused;
  start_block();
  gap_malformed_fast = 0;
  gap_ecc_fast = 0;
  gap_octets_slow = 0;
  fork
    gap_monitor();
  join_none

  // Pending change on gate 0
  // The base time lies 2 ms ahead, so the change cannot be taken before
  // the cancel below and every refusal is certain.
  refused = 0;
  gate_entry_write(0, 0, gate_entry(1, 2, 8_000, 0));
  gate_entry_write(0, 1, gate_entry(0, -1, 8_000, 0));
  gcfg = '0;
  gcfg.enable = 1;
  gcfg.list_len = 2;
  gcfg.cycle_time = 16_000;
  gcfg.base_time = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + 2_000_000;
  gate_cfg_write(0, gcfg);
  accepted_cfg = gcfg;
  host_cmd(CMD_CHANGE, TBL_GATE_CFG, 0, '0, 0, err, rdata);
  check(err == CERR_NONE, $sformatf("first change on gate 0 gave %s", err.name()));

  entry = gate_entry(0, 5, 4_000, 0);
  host_cmd(CMD_WRITE, TBL_GATE_ADMIN, 0, DATA_W'(entry), words_of($bits(gate_entry_t)), err, rdata);
  check(err == CERR_PENDING, $sformatf("admin list write while pending gave %s", err.name()));
  refused += err == CERR_PENDING;
  gcfg.cycle_time = 24_000;
  host_cmd(CMD_WRITE, TBL_GATE_CFG, 0, DATA_W'(gcfg), words_of($bits(gate_cfg_t)), err, rdata);
  check(err == CERR_PENDING, $sformatf("admin config write while pending gave %s", err.name()));
  refused += err == CERR_PENDING;
  host_cmd(CMD_CHANGE, TBL_GATE_CFG, 0, '0, 0, err, rdata);
  check(err == CERR_PENDING, $sformatf("second change while pending gave %s", err.name()));
  refused += err == CERR_PENDING;

  // Refused writes leave the admin bank as it was
  table_read(TBL_GATE_ADMIN, 0, $bits(gate_entry_t), rdata);
  check(gate_entry_t'(rdata[$bits(gate_entry_t)-1:0]) == gate_entry(1, 2, 8_000, 0),
        "admin entry 0 changed by a refused write");
  table_read(TBL_GATE_CFG, 0, $bits(gate_cfg_t), rdata);
  readback = rdata[$bits(gate_cfg_t)-1:0];
  check(readback == accepted_cfg, "admin configuration changed by a refused write");

  // After the cancel the same writes go through
  simple_cmd(CMD_CANCEL, TBL_GATE_CFG, 0, '0, 0, CERR_NONE);
  gate_entry_write(0, 0, entry);
  gate_cfg_write(0, gcfg);
  check(refused == 3, $sformatf("%0d of 3 commands refused with CERR_PENDING", refused));

  // Malformed descriptors on the fast ports
  stream_setup(0, 1, filter_cfg(0, 0, -1, -1));
  for (int round = 0; round < 2; round++) begin
    now = ptp_now();
    for (int p = 0; p < FAST_PORTS; p++) begin
      send(p, stream_desc(0, 1), now, 100);
      send(p, stream_desc(0, 1), now, 100);
      case (p)
        0: ports[p].queue[$].desc.port = 7;
        1: ports[p].queue[$].desc.ts_ns = NS_PER_SEC + round;
        2: ports[p].queue[$].desc.ts_sec = (48'd1 << SEC_LIMIT_W) + round;
        default: ports[p].queue[$].desc.length = 0;
      endcase
    end
    run_cycles(300);
  end
  drain();
  reg_expect(REG_MALFORMED_COUNT, model.malformed_count, "MALFORMED_COUNT");

  // Double-bit error in a filter-index row, read from the fast ports
  stream_setup(1, 1, filter_cfg(0, 0, -1, -1));
  reg_write(REG_ECC_INJECT, 32'd3);
  filter_idx_write(1, 3, 1);
  reg_write(REG_ECC_INJECT, 32'd0);
  for (int round = 0; round < 2; round++) begin
    for (int p = 0; p < FAST_PORTS; p++) begin
      d = stream_desc(1, 1);
      d.pcp = 3 + (p + round) % 2;
      send(p, d, ptp_now(), 200);
    end
    run_cycles(200);
  end
  drain();
  reg_read(REG_ECC_UNCORR_COUNT, value);
  check(value >= 4, $sformatf("ECC_UNCORR_COUNT %0d after four frames on the bad row", value));
  reg_read(REG_ECC_LAST, value);
  check(value[31] && value[20:16] == TBL_FILTER_IDX && value[15:0] == 1 * NUM_PRIOS + 3, $sformatf(
        "ECC_LAST 0x%08h after the bad filter-index row", value));
  filter_idx_write(1, 3, 1);

  // Octet maximum of 1,000 on gate 2, slow ports
  // One frame per port and round, because a second frame queued behind a
  // 1,200-octet one on a 1 Gb/s port arrives too late for the octet check.
  stream_setup(2, 1, filter_cfg(0, 0, 2, -1));
  gate_entry_write(2, 0, gate_entry(1, -1, 16_000, 1_000));
  gcfg = '0;
  gcfg.enable = 1;
  gcfg.admin_state = 1;
  gcfg.list_len = 1;
  gcfg.cycle_time = 16_000;
  gcfg.base_time = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + 20_000;
  gate_cfg_write(2, gcfg);
  host_cmd(CMD_CHANGE, TBL_GATE_CFG, 2, '0, 0, err, rdata);
  check(err == CERR_NONE, $sformatf("change on gate 2 gave %s", err.name()));
  wait_gate_time(model.gate.change_time(2) + 5_000);
  for (int round = 0; round < 3; round++) begin
    t = model.gate.next_boundary(2, ptp_now() + 1_000);
    for (int p = FAST_PORTS; p < NUM_PORTS; p++) begin
      d = stream_desc(2, 1);
      d.length = (p + round) % 2 ? 1_200 : 100;
      send(p, d, t + 100 + 10 * p, 300);
    end
    wait_gate_time(t + 20_000);
  end
  drain();
  check_all_counters(3, 0);

  gap_watch = 0;
  check(gap_malformed_fast > 0, "no malformed result on a fast port");
  check(gap_ecc_fast > 0, "no ECC drop on a fast port");
  check(gap_octets_slow > 0, "no octet drop on a slow port");
  $display("MEASURE %s malformed_fast=%0d ecc_fast=%0d octets_slow=%0d pending_refusals=%0d",
           test_name, gap_malformed_fast, gap_ecc_fast, gap_octets_slow, refused);
endtask
