// ENVELOPE TESTS
task automatic env_test(string name);
  // verilog_format: off
  case (name)
    `ifdef TB_TEST_env_ranks_back_to_back
    "env_ranks_back_to_back": fork test_env_ranks_back_to_back(); join
    `endif
    `ifdef TB_TEST_env_caps_coupling
    "env_caps_coupling":      fork test_env_caps_coupling(); join
    `endif
    `ifdef TB_TEST_env_exact_bucket
    "env_exact_bucket":       fork test_env_exact_bucket(); join
    `endif
    `ifdef TB_TEST_env_commit_traffic
    "env_commit_traffic":     fork test_env_commit_traffic(); join
    `endif
    `ifdef TB_TEST_env_mark_red
    "env_mark_red":           fork test_env_mark_red(); join
    `endif
    `ifdef TB_TEST_env_mark_red_clear
    "env_mark_red_clear":     fork test_env_mark_red_clear(); join
    `endif
    `ifdef TB_TEST_env_ptp_step
    "env_ptp_step":           fork test_env_ptp_step(); join
    `endif
    `ifdef TB_TEST_env_zero_octet
    "env_zero_octet":         fork test_env_zero_octet(); join
    `endif
    `ifdef TB_TEST_env_sweep
    "env_sweep":              fork test_env_sweep(); join
    `endif
    `ifdef TB_TEST_env_ecc
    "env_ecc":                fork test_env_ecc(); join
    `endif
    `ifdef TB_TEST_line_rate_env
    "line_rate_env":          fork test_line_rate_env(); join
    `endif
    `ifdef TB_TEST_env_random
    "env_random":             fork test_env_random(); join
    `endif
    default:                  fail($sformatf("no test %s", name));
  endcase
  // verilog_format: on
endtask

localparam longint unsigned ENV_NB_PER_BYTE = 64'd8_000_000_000;

// Port p sends member k of envelope e, lengths in [len_min, len_max]
task automatic env_traffic(int unsigned p, int unsigned e, int unsigned k, int unsigned len_min,
                           int unsigned len_max, int unsigned gap_max_ns);
  traffic_on(p, 4 * e + k, 1, 1, len_min, len_max, gap_max_ns);
endtask

// Port p sends every member of the envelopes in [first, first + count)
task automatic env_traffic_all(int unsigned p, int unsigned first, int unsigned count,
                               int unsigned len_min, int unsigned len_max, int unsigned gap_max_ns);
  traffic_on(p, 4 * first, 4 * count, 1, len_min, len_max, gap_max_ns);
endtask

// RANKS BACK TO BACK
// Eight ports feed the four ranks of envelope 2, two ports on each member, so
// frames of one envelope come in consecutive cycles, of the same member and
// of another. Ports 8 and 9 share member 0 of envelope 3 with lags far
// apart, so their timestamps interleave out of order.
task automatic test_env_ranks_back_to_back();
  meter_cfg_t rows[ENV_RANKS];
  env_cfg_t   row;
  start_block();
  rows[0] = mef_row(6 * GBPS, 4_000, 2 * GBPS, 4_000, 1);
  rows[1] = mef_row(2 * GBPS, 3_000, 1 * GBPS, 3_000, 0);
  rows[2] = mef_row(500 * MBPS, 2_000, 3 * GBPS, 3_000, 1);
  rows[3] = mef_row(0, 1_500, 1 * GBPS, 2_000, 0);
  row = env_row(1, 8 * GBPS, 4 * GBPS);
  row.member[2].cir_max = RATE_W'(1 * GBPS);
  row.member[3].cir_max = RATE_W'(2 * GBPS);
  env_group_setup(2, rows, row);
  env_group_setup(3, rows, row);

  for (int p = 0; p < 8; p++) env_traffic(p, 2, p % 4, MIN_FRAME, 200, 0);
  env_traffic(8, 3, 0, MIN_FRAME, 300, 0);
  env_traffic(9, 3, 0, MIN_FRAME, 300, 0);
  env_traffic(10, 3, 1, MIN_FRAME, 1_518, 0);
  env_traffic(11, 3, 2, MIN_FRAME, 1_518, 0);
  ports[8].lag_max_ns = 200;
  ports[9].lag_ns = 3_000;
  run_cycles(20_000);
  drain();
  env_group_check(2);
  env_group_check(3);

  env_require_ranks(hm_ref_env::OUT_NEXT_SAME, "frame right behind a frame of the same member");
  env_require_ranks(hm_ref_env::OUT_NEXT_OTHER, "frame right behind a frame of another member");
  env_require(hm_ref_env::OUT_OLDER, -1, "frame older than the envelope's last update");
  env_require(hm_ref_env::OUT_GREEN, -1, "green frame");
  env_require(hm_ref_env::OUT_YELLOW, -1, "yellow frame");
  env_require(hm_ref_env::OUT_RED, -1, "red frame");
endtask

// CAPS AND COUPLING
// Four envelopes cover CF0 set and clear with the coupling flags of the
// members in both patterns, so every rank overflows with and without its
// flag. Caps below the rates bind whenever a bucket has room. Traffic moves
// between the members in phases, so some buckets run dry while others fill
// and overflow. Directed bursts follow on one coupled member at a time.
task automatic test_env_caps_coupling();
  meter_cfg_t rows[ENV_RANKS];
  env_cfg_t row;
  int unsigned e;
  start_block();
  for (int i = 0; i < 4; i++) begin
    e = 4 + i;
    for (int k = 0; k < ENV_RANKS; k++) begin
      rows[k] = mef_row(1 * GBPS, 3_000, 1 * GBPS, 3_000, ((k + i) % 2) == 0);
    end
    row = env_row(i < 2, 600 * MBPS, 600 * MBPS);
    env_group_setup(e, rows, row);
  end

  for (int phase = 0; phase < 3; phase++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ports[p].templates.delete();
      for (int i = 0; i < 4; i++) begin
        for (int k = 0; k < ENV_RANKS; k++) begin
          if (phase == 2 || k % 2 == phase) ports[p].templates.push_back(env_desc(4 + i, k));
        end
      end
      ports[p].len_min = MIN_FRAME;
      ports[p].len_max = phase == 2 ? 600 : 1_518;
      ports[p].gap_max_ns = phase == 2 ? 4_000 : 0;
      ports[p].start(now_ps);
    end
    run_cycles(8_000);
    stop_traffic();
    run_cycles(2_000);
  end
  drain();
  for (int i = 0; i < 4; i++) env_group_check(4 + i);
  env_coupling_bursts();

  env_require_ranks(hm_ref_env::OUT_CAP_C, "committed cap binding");
  env_require_ranks(hm_ref_env::OUT_CAP_E, "excess cap binding");
  env_require_ranks(hm_ref_env::OUT_PASS_C, "committed overflow passed on with CF clear");
  env_require_ranks(hm_ref_env::OUT_PASS_CF, "committed overflow coupled with CF set");
  env_require(hm_ref_env::OUT_CF0_ON, -1, "rank 1 overflow coupled to rank 4 by CF0");
  env_require(hm_ref_env::OUT_CF0_OFF, -1, "rank 1 overflow lost with CF0 clear");
  env_require(hm_ref_env::OUT_LOST_E, -1, "rank 1 excess overflow");
endtask

// Envelopes 8 to 15 set the coupling flag of one member each, with CF0 set
// and clear. Bursts of yellow frames on that member keep its excess bucket
// low while its committed bucket stays full and overflows, and the state is
// read after every burst, so a coupled overflow that goes astray shows in
// the update that lost it.
localparam int unsigned COUPLING_BURSTS = 12;

task automatic env_coupling_bursts();
  meter_cfg_t row;
  desc_t      d;
  for (int c = 0; c < 8; c++) begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      row = mef_row(300 * MBPS, 3_000, 300 * MBPS, 3_000, k == c / 2);
      row.color_aware = 1;
      env_member_setup(8 + c, k, row);
    end
    env_commit(8 + c, env_row(c % 2, 1 * GBPS, 1 * GBPS), 1, 0);
  end
  for (int burst = 0; burst < COUPLING_BURSTS; burst++) begin
    for (int c = 0; c < 8; c++) begin
      for (int j = 0; j < 3; j++) begin
        d = env_desc(8 + c, c / 2);
        d.dei = 1;
        d.length = 14'd1_000;
        send(4 + j, d, ptp_now(), 100, 0);
      end
    end
    drain();
    run_cycles(200);
    for (int c = 0; c < 8; c++) env_state_check(8 + c);
  end
  for (int c = 0; c < 8; c++) env_group_check(8 + c);
endtask

// EXACT BUCKET
// All rates are multiples of 8 Gb/s, so every bucket holds whole octets. For
// each rank a frame is timed so that its length plus overhead equals the
// refreshed committed bucket, then a color-aware yellow frame equals the
// refreshed excess bucket. A frame one octet longer follows each pair.
localparam int unsigned EXACT_TRIES = 24;
localparam int unsigned EXACT_LEN_MAX = 9_000;

// The bucket of member k as the frame at time t would find it
function automatic hm_ref_env::wide_t env_refreshed(int unsigned e, int unsigned k,
                                                    longint unsigned t, bit excess);
  hm_ref_psfp probe;
  meter_cfg_t rows     [ENV_RANKS];
  bit         lost     [ENV_RANKS];
  bit         any_lost;
  color_e     color;
  bit         red;
  probe = model.copy();
  probe.group_rows(e, rows, lost, any_lost);
  probe.env.update(e, t - probe.env.jump, rows, -1, 0, 0, '0, 0, color, red);
  return excess ? probe.env.e_bucket(e, k) : probe.env.c_bucket(e, k);
endfunction

task automatic env_exact_frame(int unsigned e, int unsigned k, bit excess, int extra);
  hm_ref_env::wide_t bucket;
  longint unsigned   t;
  longint            length;
  desc_t             d;
  bit                sent;
  sent = 0;
  for (int i = 0; i < EXACT_TRIES && !sent; i++) begin
    drain();
    t = ptp_now() + 300;
    bucket = env_refreshed(e, k, t, excess);
    check(bucket % ENV_NB_PER_BYTE == 0, $sformatf(
          "envelope %0d bucket %0d is not whole octets", e, k));
    length = longint'(bucket / ENV_NB_PER_BYTE) - longint'(model.meter.cfg(4 * e + k).overhead) +
        extra;
    d = env_desc(e, k);
    d.dei = excess;
    if (length >= MIN_FRAME && length <= EXACT_LEN_MAX) begin
      d.length = LEN_W'(length);
      sent = 1;
    end else if (length > EXACT_LEN_MAX) begin
      d.length = LEN_W'(EXACT_LEN_MAX);
    end else begin
      run_cycles(200);
      continue;
    end
    send(k, d, t, 300);
  end
  check(sent, $sformatf("no exact frame for member %0d of envelope %0d", k, e));
  drain();
endtask

task automatic test_env_exact_bucket();
  meter_cfg_t rows[ENV_RANKS];
  env_cfg_t   row;
  start_block();
  for (int k = 0; k < ENV_RANKS; k++) begin
    rows[k] = mef_row(8 * GBPS * (1 + k % 2), 3_000 + 500 * k, 16 * GBPS, 4_000, k != 2);
    rows[k].color_aware = 1;
    rows[k].overhead = k == 1 ? -8'sd4 : k == 3 ? 8'sd12 : 8'sd0;
  end
  row = env_row(1, 16 * GBPS, 24 * GBPS);
  row.member[3].cir_max = RATE_W'(8 * GBPS);
  env_group_setup(16, rows, row);

  for (int round = 0; round < 2; round++) begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      env_exact_frame(16, k, 0, 0);
      env_exact_frame(16, k, 1, 0);
      env_exact_frame(16, k, round, 1);
    end
    run_cycles(400);
  end
  env_group_check(16);
  env_require_ranks(hm_ref_env::OUT_EXACT_GREEN, "green frame equal to its bucket");
  env_require_ranks(hm_ref_env::OUT_EXACT_YELLOW, "yellow frame equal to its bucket");
endtask

// COMMITS UNDER TRAFFIC
// Every port sends the members of envelope 20 while the host raises and cuts
// member rates, commits the envelope row with and without refill, disables
// and enables the group, and tries the commits that must be refused. The
// members' own rows are read while the group is disabled.
task automatic test_env_commit_traffic();
  meter_cfg_t rows[ENV_RANKS];
  meter_cfg_t bad;
  env_cfg_t row;
  env_cfg_t wide_caps;
  longint unsigned refused;
  start_block();
  for (int k = 0; k < ENV_RANKS; k++) rows[k] = mef_row(1 * GBPS, 4_000, 1 * GBPS, 4_000, k % 2);
  row = env_row(1, 2 * GBPS, 2 * GBPS);
  wide_caps = env_row(0, 40 * GBPS, 1_000);
  env_group_setup(20, rows, row);
  for (int p = 0; p < NUM_PORTS; p++) env_traffic_all(p, 20, 1, MIN_FRAME, 600, p < 4 ? 100 : 0);
  run_cycles(1_000);
  refused = env_outcome(hm_ref_env::OUT_REFUSED);

  for (int round = 0; round < 2; round++) begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      meter_commit(80 + k, mef_row(5 * GBPS, 4_000, 1 * GBPS, 6_000, k % 2), 0);
      run_cycles($urandom_range(20, 200));
      meter_commit(80 + k, mef_row(200 * MBPS, 1_500, 100 * MBPS, 2_000, k % 2), round);
      run_cycles($urandom_range(20, 200));
    end
    env_commit(20, wide_caps, 1, 0);
    run_cycles(300);
    env_commit(20, row, 1, 1);
    run_cycles(300);

    // Refused while enabled
    bad = rows[1];
    bad.mode = MODE_RFC2698;
    meter_commit(81, bad, 0, CERR_RANGE);
    meter_commit(82, mef_row(500, 2_000, 1 * GBPS, 2_000), 0, CERR_RANGE);
    wide_caps.member[3].eir_max = 999;
    env_commit(20, wide_caps, 1, 0, CERR_RANGE);
    wide_caps.member[3].eir_max = 1_000;

    // Disabled: the members meter on their own rows
    env_commit(20, row, 0, 0);
    for (int k = 0; k < ENV_RANKS; k++) meter_state_check(80 + k);
    run_cycles(500);
    meter_commit(83, bad, 1);
    env_commit(20, row, 1, 0, CERR_RANGE);
    meter_commit(83, rows[3], 1);
    for (int k = 0; k < ENV_RANKS; k++) meter_state_check(80 + k);
    env_commit(20, row, 1, 0);
    run_cycles(1_000);
    env_state_check(20);
  end
  env_commit(20, row, 0, 0);
  run_cycles(1_000);
  drain();
  env_group_check(20);

  env_require_ranks(hm_ref_env::OUT_IN_FLIGHT, "member commit behind a frame in flight");
  env_require_ranks(hm_ref_env::OUT_MEMBER_COMMIT, "member commit");
  check(env_outcome(hm_ref_env::OUT_REFUSED) - refused >= 6, $sformatf(
        "%0d commits refused by the envelope rules, expected 6",
        env_outcome(
            hm_ref_env::OUT_REFUSED
        ) - refused
        ));
  check(env_outcome(hm_ref_env::OUT_ENABLE) >= 3, "fewer than three enables");
  check(env_outcome(hm_ref_env::OUT_DISABLE) >= 3, "fewer than three disables");
  env_require(hm_ref_env::OUT_GREEN, -1, "green frame");
  env_require(hm_ref_env::OUT_RED, -1, "red frame");
endtask

// MARK-ALL-RED REACH
// Each round refills member k of envelope 24 and sends a burst from every
// port, mostly minimum frames with a long frame in six, so that a long frame
// turns red while short frames still find tokens. Half the rounds disable the
// group in the middle of the burst, aimed from the last round at a few
// cycles after the red frame. The model decides the reach by dispatch cycle.
localparam int unsigned RED_ROUNDS = 48;
localparam int unsigned RED_BURST = 60;

task automatic test_env_mark_red();
  meter_cfg_t row;
  env_cfg_t caps;
  int delay[ENV_RANKS];
  longint red_offset[ENV_RANKS];  // red frame after the burst is queued
  longint latency;  // commit dispatch after its issue
  longint unsigned burst_cycle;
  longint unsigned issue_cycle;
  int unsigned k;
  int unsigned m;
  bit across;
  desc_t d;
  longint unsigned t;
  start_block();
  row = mef_row(1 * MBPS, 1_600, 1 * MBPS, 1_600);
  row.mark_red_en = 1;
  caps = env_row(0, 1 * MBPS, 1 * MBPS);
  for (int i = 0; i < ENV_RANKS; i++) begin
    env_member_setup(24, i, row);
    delay[i] = 40;
    red_offset[i] = -1;
  end
  latency = 10;

  for (int round = 0; round < RED_ROUNDS; round++) begin
    k = round % ENV_RANKS;
    m = 96 + k;
    across = round % 8 >= 4;
    drain();
    if (model.env.enable[24]) env_commit(24, caps, 0, 0);
    simple_cmd(CMD_CLEAR, TBL_METER_ST, m, '0, 0, CERR_NONE);
    meter_commit(m, row, 1);
    env_commit(24, caps, 1, 0);

    t = ptp_now();
    burst_cycle = cycle;
    for (int i = 0; i < RED_BURST; i++) begin
      d = env_desc(24, k);
      d.length = i % NUM_PORTS < FAST_PORTS && (i / NUM_PORTS) % 2 == 1 ? 14'd1_500 : 14'(MIN_FRAME);
      send(i % NUM_PORTS, d, t, 100 + $urandom_range(200), 0);
    end
    // Aim the disable at 1 to 6 cycles after the red frame, from the red
    // frames of earlier rounds and the latency of earlier commits
    if (across) begin
      if (red_offset[k] >= 0) delay[k] = int'(red_offset[k] - latency) + $urandom_range(1, 6);
      issue_cycle = cycle + (delay[k] > 0 ? delay[k] : 0);
      run_cycles(delay[k] > 0 ? delay[k] : 0);
      env_commit(24, caps, 0, 0);
      latency = longint'(model.env.commit_cycle[24]) - longint'(issue_cycle);
    end
    drain();
    if (model.red_valid[m] && model.red_member[m]) begin
      red_offset[k] = longint'(model.red_cycle[m]) - longint'(burst_cycle);
    end
    meter_state_check(m);
  end
  drain();
  env_group_check(24);

  for (int distance = 1; distance <= ENV_REACH_MAX; distance++) begin
    check(env_behind(0, distance, distance >= 5) > 0, $sformatf(
          "no frame %0d cycles behind a red frame within the envelope, %s",
          distance,
          distance >= 5 ? "latched" : "colored on its buckets"
          ));
  end
  check(env_outcome(hm_ref_env::OUT_LATCHED) > 0, "no latched frame in the envelope");
  begin
    longint unsigned across_free;
    longint unsigned across_latched;
    across_free = 0;
    across_latched = 0;
    for (int distance = 1; distance <= ENV_REACH_MAX; distance++) begin
      across_free += env_behind(1, distance, 0);
      across_latched += env_behind(1, distance, 1);
    end
    $display("MEASURE %s across_disable free=%0d latched=%0d", test_name, across_free,
             across_latched);
    check(across_free > 0,
          "no standalone frame within 8 cycles of a red member frame missed the latch");
    check(across_latched > 0,
          "no standalone frame within 8 cycles of a red member frame saw the latch");
  end
endtask

// CLEARS OF A MEMBER LATCH
// A clear of member k acts in its test stage, k cycles later than on a
// standalone meter. Envelope 25 gives each member a committed bucket of
// 1,000 octets and no excess bucket, so a 1,500-octet frame is red and
// minimum frames are green. In the first rounds of each member the latch is
// set and a flood of minimum frames on the member meets the clear, so frames
// dispatched 1 to 3 cycles before it are latched and those after it are
// colored on their buckets. In the later rounds the latch is clear and a
// lone red frame is aimed at 1 to 4 cycles before a clear, so its set lands
// in or after the cycle in which the clear acts and is dropped. A minimum
// frame after the clear must then be green, and the red frame raises no
// IRQ_MARK_RED.
localparam int unsigned CLEAR_ENV = 25;
localparam int unsigned CLEAR_FLOOD_ROUNDS = 6;
localparam int unsigned CLEAR_AIM_ROUNDS = 40;
localparam int unsigned CLEAR_DROP_REACH = 4;

task automatic env_mark_red_irq_check(string what);
  logic [31:0] status;
  reg_read(REG_INT_STATUS, status);
  checks++;
  check(status[IRQ_MARK_RED] == model.int_status[IRQ_MARK_RED], $sformatf(
        "%s: IRQ_MARK_RED %0d, expected %0d",
        what,
        status[IRQ_MARK_RED],
        model.int_status[IRQ_MARK_RED]
        ));
  reg_write(REG_INT_STATUS, 32'(1) << IRQ_MARK_RED);
endtask

// Clear of the latch of meter m, flooded by minimum frames on that meter
task automatic env_clear_in_flood(int unsigned m);
  foreach (flood_stream[p]) flood_stream[p] = p < 10 ? int'(m) : -1;
  flood_start(MIN_FRAME);
  run_cycles(60 + $urandom_range(20));
  simple_cmd(CMD_CLEAR, TBL_METER_ST, m, '0, 0, CERR_NONE);
  run_cycles(40);
  flood_stop();
endtask

// A red frame on meter m whose dispatch leads the clear's by target cycles
// when the clear's latency exceeds the frame's by lead cycles. Returns the
// distance seen and the lead measured.
task automatic env_clear_aimed(int unsigned m, int target, inout int lead, output int distance);
  desc_t           d;
  int              offset;
  longint unsigned send_cycle;
  longint unsigned issue_cycle;
  d = stream_desc(m, 1);
  d.length = 1_500;
  offset = lead - target + $urandom_range(2) - 1;
  if (offset >= 0) begin
    issue_cycle = cycle;
    send_cycle  = cycle + offset;
    fork
      begin
        run_cycles(offset);
        send(0, d, ptp_now(), 0);
      end
    join_none
    simple_cmd(CMD_CLEAR, TBL_METER_ST, m, '0, 0, CERR_NONE);
  end else begin
    send_cycle = cycle;
    send(0, d, ptp_now(), 0);
    run_cycles(-offset);
    issue_cycle = cycle;
    simple_cmd(CMD_CLEAR, TBL_METER_ST, m, '0, 0, CERR_NONE);
  end
  drain();
  distance = int'(longint'(model.last_clear_cycle) - longint'(model.red_cycle[m]));
  lead = int'((longint'(model.last_clear_cycle) - longint'(issue_cycle)) -
              (longint'(model.red_cycle[m]) - longint'(send_cycle)));
endtask

task automatic test_env_mark_red_clear();
  meter_cfg_t      row;
  env_cfg_t        caps;
  desc_t           d;
  int              lead;
  int              distance;
  int              target;
  int              rounds;
  bit              covered;
  int unsigned     m;
  longint unsigned seen     [CLEAR_DROP_REACH+1];
  start_block();
  row = mef_row(1 * MBPS, 1_000, 0, 0);
  row.mark_red_en = 1;
  caps = env_row(0, 1 * MBPS, 0);
  for (int k = 0; k < ENV_RANKS; k++) env_member_setup(CLEAR_ENV, k, row);
  env_commit(CLEAR_ENV, caps, 1, 0);
  lead = 10;

  for (int k = 0; k < ENV_RANKS; k++) begin
    m = 4 * CLEAR_ENV + k;

    // Latched frames just before the clear
    for (int round = 0; round < CLEAR_FLOOD_ROUNDS; round++) begin
      meter_commit(m, row, 1);
      d = stream_desc(m, 1);
      d.length = 1_500;
      send(0, d, ptp_now(), 0);
      drain();
      check(model.meter.latch(m), $sformatf("latch of meter %0d not set before the flood", m));
      env_clear_in_flood(m);
      meter_state_check(m);
      env_mark_red_irq_check($sformatf("flood on member %0d", k));
    end

    // Red frames whose set the clear drops
    foreach (seen[i]) seen[i] = 0;
    rounds = 0;
    do begin
      target = 1 + rounds % CLEAR_DROP_REACH;
      simple_cmd(CMD_CLEAR, TBL_METER_ST, m, '0, 0, CERR_NONE);
      meter_commit(m, row, 1);
      env_mark_red_irq_check($sformatf("before the aimed clear on member %0d", k));
      env_clear_aimed(m, target, lead, distance);
      if (distance >= 1 && distance <= CLEAR_DROP_REACH) seen[distance]++;
      meter_state_check(m);
      send(0, stream_desc(m, 1), ptp_now(), 0);
      drain();
      env_mark_red_irq_check($sformatf(
                             "red frame %0d cycles before a clear on member %0d", distance, k));
      rounds++;
      covered = 1;
      for (int i = 1; i <= CLEAR_DROP_REACH; i++) covered &= seen[i] > 0;
    end while (!covered && rounds < CLEAR_AIM_ROUNDS);
    $display("MEASURE %s member %0d aimed_rounds=%0d lead=%0d", test_name, k, rounds, lead);
  end
  env_group_check(CLEAR_ENV);

  for (int k = 0; k < ENV_RANKS; k++) begin
    for (int i = 1; i <= hm_ref_psfp::CLEAR_REACH; i++) begin
      check(model.clear_behind[k][i][1] > 0, $sformatf(
            "no latched frame of member %0d dispatched %0d cycles before a clear", k, i));
    end
    for (int i = 1; i <= CLEAR_DROP_REACH; i++) begin
      check(model.meter.sets_dropped[k][i] > 0, $sformatf(
            "no set of member %0d dropped by a clear %0d cycles after its red frame", k, i));
      $display("MEASURE %s member %0d distance %0d latched_before=%0d dropped=%0d", test_name, k,
               i, i <= hm_ref_psfp::CLEAR_REACH ? model.clear_behind[k][i][1] : 0,
               model.meter.sets_dropped[k][i]);
    end
  end
endtask

// PTP STEPS
// Envelope 28 is busy, 29 is drained from port 0 and then idle across each
// step, and 30 has light traffic. Steps of 5 s and of 3 us each way go by under traffic.
task automatic test_env_ptp_step();
  meter_cfg_t rows[ENV_RANKS];
  env_cfg_t row;
  longint signed steps[$];
  desc_t d;
  start_block();
  for (int k = 0; k < ENV_RANKS; k++)
    rows[k] = mef_row(500 * MBPS, 20_000, 500 * MBPS, 20_000, k % 2);
  row = env_row(1, 1 * GBPS, 1 * GBPS);
  env_group_setup(28, rows, row);
  env_group_setup(30, rows, row);
  for (int k = 0; k < ENV_RANKS; k++)
    rows[k] = mef_row(500 * MBPS, 3_000, 500 * MBPS, 3_000, k % 2);
  env_group_setup(29, rows, row);
  for (int p = 1; p < 4; p++) env_traffic_all(p, 28, 1, MIN_FRAME, 1_518, 200);
  for (int p = 4; p < NUM_PORTS; p++) env_traffic_all(p, 30, 1, MIN_FRAME, 600, 3_000);
  steps = '{
      5 * longint'(NS_PER_S),
      -5 * longint'(NS_PER_S),
      3_000,
      -3_000,
      -5 * longint'(NS_PER_S),
      5 * longint'(NS_PER_S)
  };

  foreach (steps[i]) begin
    // Drain envelope 29 from port 0, then leave it idle across the step
    for (int j = 0; j < 20; j++) begin
      d = env_desc(29, j % ENV_RANKS);
      d.length = 14'd1_500;
      send(0, d, ptp_now(), 200, 0);
    end
    run_cycles(3_000);
    step_request = steps[i];
    run_cycles(3_000);
    for (int j = 0; j < 8; j++) send(0, env_desc(29, j % ENV_RANKS), ptp_now(), 200, 0);
    run_cycles(2_000);
    env_state_check(29);
  end
  drain();
  for (int e = 28; e < 31; e++) env_group_check(e);
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  env_require(hm_ref_env::OUT_WINDOW, -1, "in-range frame timed at dispatch in the step window");
  env_require(hm_ref_env::OUT_AT_DISPATCH, -1, "out-of-range frame on an envelope");
  env_require(hm_ref_env::OUT_GREEN, -1, "green frame");
endtask

// ZERO-OCTET REQUESTS
// Member 0 of envelope 32 has a maximum SDU of 200 octets and member 1 names
// gate 5, which is closed after initialization. Their failing frames update
// the envelope without a charge.
task automatic test_env_zero_octet();
  meter_cfg_t row;
  start_block();
  row = mef_row(300 * MBPS, 3_000, 300 * MBPS, 3_000, 1);
  env_member_setup(32, 0, row, 200);
  env_member_setup(32, 1, row, 0, 5);
  env_member_setup(32, 2, row);
  env_member_setup(32, 3, row);
  env_commit(32, env_row(1, 1 * GBPS, 1 * GBPS), 1, 0);
  for (int p = 0; p < NUM_PORTS; p++) env_traffic_all(p, 32, 1, MIN_FRAME, 400, 2_000);
  run_cycles(15_000);
  drain();
  env_group_check(32);
  env_require(hm_ref_env::OUT_ZERO_OCTET, 0, "frame that failed the SDU check");
  env_require(hm_ref_env::OUT_ZERO_OCTET, 1, "frame that failed the gate");
  env_require(hm_ref_env::OUT_GREEN, 0, "green frame");
  env_require(hm_ref_env::OUT_GREEN, 2, "green frame");
endtask

// SWEEP
// The sweep passes every meter row while envelopes 40 and 41 stay idle. It
// refreshes the members' own rows and leaves the envelopes as they were.
localparam int unsigned SWEEP_ROUND_CYCLES = NUM_METERS * DEFAULT_SWEEP_PERIOD + 4_000;

task automatic test_env_sweep();
  meter_cfg_t rows[ENV_RANKS];
  longint unsigned refreshes_before;
  longint unsigned own_before[ENV_RANKS];
  longint unsigned env_before[2];
  start_block();
  for (int k = 0; k < ENV_RANKS; k++)
    rows[k] = mef_row(100 * MBPS, 8_000, 200 * MBPS, 8_000, k % 2);
  env_group_setup(40, rows, env_row(1, 1 * GBPS, 1 * GBPS));
  env_group_setup(41, rows, env_row(0, 150 * MBPS, 150 * MBPS));
  for (int p = 0; p < NUM_PORTS; p++) env_traffic_all(p, 40, 2, MIN_FRAME, 1_518, 500);
  run_cycles(5_000);
  drain();
  env_state_check(40);
  env_state_check(41);

  refreshes_before = refreshes;
  for (int k = 0; k < ENV_RANKS; k++) own_before[k] = model.meter.t_last(160 + k);
  env_before[0] = model.env.t_last[40];
  env_before[1] = model.env.t_last[41];
  run_cycles(SWEEP_ROUND_CYCLES);
  check(refreshes - refreshes_before >= NUM_METERS, $sformatf(
        "%0d refreshes while idle", refreshes - refreshes_before));
  for (int k = 0; k < ENV_RANKS; k++) begin
    check(model.meter.t_last(160 + k) > own_before[k], $sformatf(
          "the sweep did not refresh the own row of meter %0d", 160 + k));
  end
  check(model.env.t_last[40] == env_before[0] && model.env.t_last[41] == env_before[1],
        "the model moved an envelope while idle");
  env_group_check(40);
  env_group_check(41);

  for (int p = 0; p < NUM_PORTS; p++) env_traffic_all(p, 40, 2, MIN_FRAME, 1_518, 500);
  run_cycles(5_000);
  drain();
  env_group_check(40);
  env_group_check(41);
  env_require(hm_ref_env::OUT_GREEN, -1, "green frame");
endtask

// ECC
// Single and double errors in the envelope row, the envelope state and each
// bank of the meter configuration, found by frames on the members. Commits
// go to the group while a row is lost. The envelope row of the disabled
// group 49 is lost, and its meters go on metering. Both error counters are
// compared with the model after every step.
task automatic env_ecc_burst(int unsigned e, int unsigned frames);
  for (int i = 0; i < frames; i++) send(i % NUM_PORTS, env_desc(e, i % ENV_RANKS), ptp_now(), 200);
  drain();
endtask

// Frames on every member of group e but member k
task automatic env_ecc_burst_others(int unsigned e, int unsigned k, int unsigned frames);
  for (int i = 0; i < frames; i++) begin
    send(i % NUM_PORTS, env_desc(e, (k + 1 + i % (ENV_RANKS - 1)) % ENV_RANKS), ptp_now(), 200);
  end
  drain();
endtask

// A commit writes the member's configuration and state rows together, so
// either may be the last one logged
task automatic env_ecc_last(bit uncorr, table_e tbl, int unsigned index, string what);
  logic [31:0] value;
  reg_read(REG_ECC_LAST, value);
  if (value[31] || value[30]) ecc_cover.sample(table_e'(value[20:16]), value[31]);
  check(
      value[31] == uncorr && value[30] == !uncorr && value[15:0] == 16'(index) &&
        (value[20:16] == tbl || (tbl == TBL_METER_CFG && value[20:16] == TBL_METER_ST)),
      $sformatf(
      "%s: ECC_LAST 0x%08h, expected %s in %s[%0d]",
      what,
      value,
      uncorr ? "uncorrectable" : "correctable",
      tbl.name(),
      index
      ));
endtask

// ERROR COUNTS
// The model counts the errors of the meter and envelope rows that each op
// reads. No other table has an error in these tests.
int unsigned env_corr_model;
int unsigned env_uncorr_model;

task automatic env_ecc_count_start();
  ecc_counts(corr_seen, uncorr_seen);
  env_corr_model   = model.ecc_corr;
  env_uncorr_model = model.ecc_uncorr;
endtask

task automatic env_ecc_count(string what, int unsigned corr_min = 0, int unsigned uncorr_min = 0);
  int unsigned corr;
  int unsigned uncorr;
  corr   = model.ecc_corr - env_corr_model;
  uncorr = model.ecc_uncorr - env_uncorr_model;
  check(corr >= corr_min && uncorr >= uncorr_min, $sformatf(
        "%s: the model counts %0d and %0d errors, the case needs at least %0d and %0d",
        what,
        corr,
        uncorr,
        corr_min,
        uncorr_min
        ));
  ecc_expect(corr, uncorr, what);
  env_corr_model   = model.ecc_corr;
  env_uncorr_model = model.ecc_uncorr;
endtask

// ERRORS IN ANOTHER MEMBER ROW
// Member 1 of group 2 holds a bad row while descriptors and commits on the
// other members, a reset and an enabling commit read it with the group's
// other rows.
localparam int unsigned ECC_OTHER_ENV = 2;
localparam int unsigned ECC_OTHER_MEMBER = 1;
localparam int unsigned ECC_OTHER_FRAMES = 18;

task automatic env_ecc_other_member(meter_cfg_t rows[ENV_RANKS], env_cfg_t row);
  int unsigned e;
  int unsigned bad;
  int unsigned other;
  bit          uncorr;
  string       kind;
  e = ECC_OTHER_ENV;
  bad = 4 * e + ECC_OTHER_MEMBER;
  other = 4 * e + (ECC_OTHER_MEMBER + 2) % ENV_RANKS;
  env_group_setup(e, rows, row);
  env_ecc_count("clean group 2");
  for (int pass = 0; pass < 2; pass++) begin
    uncorr = pass == 1;
    kind   = uncorr ? "double-bit" : "single-bit";
    inject(uncorr ? INJECT_DOUBLE : INJECT_SINGLE);
    meter_commit(bad, rows[ECC_OTHER_MEMBER], 0);
    inject(0);
    env_ecc_count({kind, " member row written"});

    env_ecc_burst_others(e, ECC_OTHER_MEMBER, ECC_OTHER_FRAMES);
    env_ecc_last(uncorr, TBL_METER_CFG, bad, {kind, " row of another member, descriptors"});
    env_ecc_count({kind, " row of another member, descriptors"}, uncorr ? 0 : ECC_OTHER_FRAMES,
                  uncorr ? ECC_OTHER_FRAMES : 0);

    meter_commit(other, rows[(ECC_OTHER_MEMBER+2)%ENV_RANKS], 0);
    env_ecc_count({kind, " row of another member, meter commit"}, !uncorr, uncorr);

    env_reset(e);
    env_ecc_count({kind, " row of another member, reset"}, !uncorr, uncorr);
    env_state_check(e);
    env_ecc_count({kind, " row of another member, state read"});

    env_commit(e, row, 0, 0);
    env_ecc_count({kind, " row of another member, disable"});
    env_commit(e, row, 1, 0, uncorr ? CERR_RANGE : CERR_NONE);
    env_ecc_count({kind, " row of another member, enabling commit"}, !uncorr, uncorr);
    env_ecc_last(uncorr, TBL_METER_CFG, bad, {kind, " row of another member, enabling commit"});

    // Rewritten with a good code, by a commit while the group is disabled
    // when the row is lost
    meter_commit(bad, rows[ECC_OTHER_MEMBER], 1);
    if (uncorr) env_commit(e, row, 1, 0);
    env_ecc_count({kind, " member row rewritten"});
    env_ecc_burst(e, ECC_OTHER_FRAMES);
    env_ecc_count({kind, " member row rewritten, descriptors"});
    env_group_check(e);
    env_ecc_count({kind, " member row rewritten, group read"});
  end
endtask

task automatic test_env_ecc();
  meter_cfg_t rows[ENV_RANKS];
  env_cfg_t row;
  longint unsigned drops;
  start_block();

  // The scrubber passes the rows of groups 2, 48 and 49 before any of them
  // goes bad, and comes back only after the test. A scrub's corrected
  // write-back lands some cycles after its dispatch, and an op that reads a
  // bad row in between counts it once more than the model does.
  while (!scrub_seen || scrub_last <= 4 * 49 + ENV_RANKS) run_cycles(256);
  env_ecc_count_start();
  for (int k = 0; k < ENV_RANKS; k++)
    rows[k] = mef_row(400 * MBPS, 6_000, 400 * MBPS, 6_000, k % 2);
  row = env_row(1, 1 * GBPS, 1 * GBPS);
  env_group_setup(48, rows, row);
  for (int k = 0; k < ENV_RANKS; k++) env_member_setup(49, k, rows[k]);
  inject(INJECT_DOUBLE);
  env_commit(49, row, 0, 0);
  inject(0);
  env_ecc_burst(48, 24);
  env_ecc_count("set up");

  // Envelope row
  inject(INJECT_SINGLE);
  env_commit(48, row, 1, 0);
  inject(0);
  env_ecc_burst(48, 24);
  env_ecc_last(0, TBL_ENV_CFG, 48, "single-bit envelope row");
  env_ecc_count("single-bit envelope row", 24);
  env_group_check(48);
  env_ecc_count("single-bit envelope row, group read", 1);

  drops = env_outcome(hm_ref_env::OUT_ECC_CFG);
  inject(INJECT_DOUBLE);
  env_commit(48, row, 1, 0);
  inject(0);
  env_ecc_count("double-bit envelope row written", 1);
  env_ecc_burst(48, 24);
  env_ecc_last(1, TBL_ENV_CFG, 48, "double-bit envelope row");
  env_ecc_count("double-bit envelope row", 0, 24);
  meter_commit(193, mef_row(800 * MBPS, 3_000, 400 * MBPS, 6_000, 1), 0);
  env_ecc_count("member commit on a double-bit envelope row", 0, 1);
  env_ecc_burst(48, 12);
  check(env_outcome(hm_ref_env::OUT_ECC_CFG) > drops + 24,
        "frames on a lost envelope row not dropped");
  env_commit(48, row, 1, 1);
  env_ecc_count("double-bit envelope row, commits", 0, 13);
  env_ecc_burst(48, 24);
  env_group_check(48);
  env_ecc_count("envelope row rewritten");

  // Envelope state
  inject(INJECT_SINGLE);
  env_reset(48);
  inject(0);
  env_ecc_burst(48, 12);
  env_ecc_last(0, TBL_ENV_ST, 48, "single-bit envelope state");
  env_ecc_count("single-bit envelope state", 1);
  env_group_check(48);
  inject(INJECT_DOUBLE);
  env_reset(48);
  inject(0);
  env_ecc_burst(48, 12);
  env_ecc_last(1, TBL_ENV_ST, 48, "double-bit envelope state");
  env_ecc_count("double-bit envelope state", 0, 1);
  env_group_check(48);
  inject(INJECT_DOUBLE);
  env_reset(48);
  inject(0);
  env_state_check(48, 1);
  env_ecc_last(1, TBL_ENV_ST, 48, "read of a double-bit envelope state");
  env_ecc_count("read of a double-bit envelope state", 0, 1);
  env_ecc_burst(48, 12);
  env_group_check(48);
  env_ecc_count("envelope state rewritten");

  // Each bank of the meter configuration
  for (int k = 0; k < ENV_RANKS; k++) begin
    inject(INJECT_SINGLE);
    meter_commit(192 + k, rows[k], 0);
    inject(0);
    env_ecc_burst(48, 12);
    env_ecc_last(0, TBL_METER_CFG, 192 + k, $sformatf("single-bit bank %0d", k));
    env_ecc_count($sformatf("single-bit bank %0d", k), 12);

    drops = env_outcome(hm_ref_env::OUT_ECC_CFG);
    inject(INJECT_DOUBLE);
    meter_commit(192 + k, rows[k], 0);
    inject(0);
    env_ecc_burst(48, 12);
    env_ecc_last(1, TBL_METER_CFG, 192 + k, $sformatf("double-bit bank %0d", k));
    env_ecc_count($sformatf("double-bit bank %0d", k), 1, 12);
    meter_commit(192 + (k + 1) % ENV_RANKS, rows[(k+1)%ENV_RANKS], k % 2);
    env_ecc_burst(48, 12);
    check(env_outcome(hm_ref_env::OUT_ECC_CFG) > drops,
          "frames on a group with a lost member row not dropped");
    env_ecc_count($sformatf("double-bit bank %0d, commit on member %0d", k, (k + 1) % ENV_RANKS), 0,
                  13);
    meter_commit(192 + k, rows[k], 1);
    env_ecc_burst(48, 12);
    env_group_check(48);
    env_ecc_count($sformatf("bank %0d rewritten", k), 0, 1);
  end

  env_ecc_other_member(rows, row);

  // Disabled group with a lost envelope row
  for (int p = 0; p < NUM_PORTS; p++) env_traffic_all(p, 49, 1, MIN_FRAME, 1_518, 1_000);
  run_cycles(6_000);
  drain();
  for (int k = 0; k < ENV_RANKS; k++) begin
    for (int c = 0; c < NUM_METER_CNT; c++) counter_check(TBL_METER_CNT, (196 + k) * 4 + c);
    meter_state_check(196 + k);
  end
  env_ecc_count("traffic on the disabled group");
  check(model.stats.meter_cnt[196][COLOR_GREEN] > 0, "meter 196 colored no frame green");
  env_require(hm_ref_env::OUT_ECC_STATE, -1, "restart of a lost envelope state row");
  env_require(hm_ref_env::OUT_ECC_CFG, -1, "frame dropped on a lost group row");
endtask

// LINE RATE
// Minimum frames at line rate on the members of six envelopes while the host
// commits member and envelope rows, reads envelope states and counters, and
// rewrites filter-index rows, one command after another.
localparam int unsigned LRE_FIRST = 50;
localparam int unsigned LRE_GROUPS = 6;

task automatic test_line_rate_env();
  int unsigned             cycles;
  bit                      host_run;
  int unsigned             offered;
  int unsigned             lost;
  logic        [CNT_W-1:0] value;
  meter_cfg_t              rows     [ENV_RANKS];
  env_cfg_t                row;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100_000;
  start_block();
  for (int k = 0; k < ENV_RANKS; k++)
    rows[k] = mef_row(1 * GBPS, 20_000, 1_500 * MBPS, 40_000, k % 2);
  row = env_row(1, 8 * GBPS, 8 * GBPS);
  for (int g = 0; g < LRE_GROUPS; g++) env_group_setup(LRE_FIRST + g, rows, row);
  for (int p = 0; p < NUM_PORTS; p++) begin
    ports[p].round_robin = 1;
    traffic_on(p, 4 * LRE_FIRST + 2 * p, 2, 1, MIN_FRAME, MIN_FRAME, 0);
  end
  run_cycles(2_000);
  window_start();
  host_run = 1;
  fork
    begin
      int unsigned step;
      int unsigned g;
      int unsigned k;
      step = 0;
      while (host_run) begin
        g = LRE_FIRST + step % LRE_GROUPS;
        k = (step / LRE_GROUPS) % ENV_RANKS;
        case (step % 5)
          0: meter_commit(4 * g + k, rows[k], 0);
          1: env_commit(g, row, 1, step % 3 == 0);
          2: env_state_check(g);
          3: counter_read(TBL_METER_CNT, (4 * g + k) * 4 + step % NUM_METER_CNT, 0, value);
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
  check(ready_low_errors == 0, "ready went low");
  for (int g = 0; g < LRE_GROUPS; g++) env_group_check(LRE_FIRST + g);
  env_require(hm_ref_env::OUT_NEXT_OTHER, -1, "frames of one envelope in consecutive cycles");
  env_require(hm_ref_env::OUT_GREEN, -1, "green frame");
  env_require(hm_ref_env::OUT_RED, -1, "red frame");
endtask

// RANDOM
// Rates, caps and bursts over their full ranges on five envelopes, random
// traffic, and random commits while it runs
localparam int unsigned RND_FIRST = 60;
localparam int unsigned RND_GROUPS = 5;

function automatic longint unsigned env_random_rate(bit zero_ok);
  /*verilator no_inline_task*/
  longint unsigned rate;
  if (zero_ok && $urandom_range(7) == 0) return 0;
  rate = 64'd1_000 << $urandom_range(25);
  rate = rate + longint'($urandom_range(32'hFFFF_FFFF)) % rate;
  return rate > 40 * GBPS ? 40 * GBPS : rate;
endfunction

function automatic int unsigned env_random_burst();
  /*verilator no_inline_task*/
  int unsigned burst;
  if ($urandom_range(15) == 0) return 0;
  burst = 1 << $urandom_range(6, 24);
  return burst + $urandom_range(
      burst - 1
  ) > BURST_MAX ? BURST_MAX : burst + $urandom_range(
      burst - 1
  );
endfunction

function automatic meter_cfg_t env_random_row();
  /*verilator no_inline_task*/
  meter_cfg_t r;
  r = mef_row(
      env_random_rate(
          1
      ),
      env_random_burst(),
      env_random_rate(
          1
      ),
      env_random_burst(),
      $urandom_range(
          1)
  );
  r.color_aware = $urandom_range(3) == 0;
  r.drop_yellow = $urandom_range(3) == 0;
  r.mark_red_en = $urandom_range(7) == 0;
  r.overhead = 8'($signed($urandom_range(40)) - 20);
  return r;
endfunction

function automatic env_cfg_t env_random_caps();
  /*verilator no_inline_task*/
  env_cfg_t r;
  r.cf0 = $urandom_range(1);
  for (int k = 0; k < ENV_RANKS; k++) begin
    r.member[k].cir_max = RATE_W'(env_random_rate(1));
    r.member[k].eir_max = RATE_W'(env_random_rate(1));
  end
  return r;
endfunction

task automatic test_env_random();
  int unsigned g;
  int unsigned k;
  start_block();
  for (int i = 0; i < RND_GROUPS; i++) begin
    for (int k = 0; k < ENV_RANKS; k++) env_member_setup(RND_FIRST + i, k, env_random_row());
    env_commit(RND_FIRST + i, env_random_caps(), 1, $urandom_range(1));
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    ports[p].dei_random = 1;
    env_traffic_all(p, RND_FIRST, RND_GROUPS, MIN_FRAME, MAX_FRAME, p < 4 ? $urandom_range(2_000
                    ) : $urandom_range(200));
  end
  for (int step = 0; step < 40; step++) begin
    run_cycles($urandom_range(200, 2_000));
    g = RND_FIRST + $urandom_range(RND_GROUPS - 1);
    k = $urandom_range(ENV_RANKS - 1);
    case ($urandom_range(
        5
    ))
      0: meter_commit(4 * g + k, env_random_row(), $urandom_range(1));
      1: env_commit(g, env_random_caps(), 1, $urandom_range(1));
      2: env_state_check(g);
      3: env_reset(g);
      4: simple_cmd(CMD_CLEAR, TBL_METER_ST, 4 * g + k, '0, 0, CERR_NONE);
      default: begin
        env_commit(g, env_random_caps(), 0, 0);
        run_cycles($urandom_range(100, 1_000));
        env_commit(g, env_random_caps(), 1, 0);
      end
    endcase
  end
  drain();
  for (int i = 0; i < RND_GROUPS; i++) env_group_check(RND_FIRST + i);
  env_require(hm_ref_env::OUT_GREEN, -1, "green frame");
  env_require(hm_ref_env::OUT_YELLOW, -1, "yellow frame");
  env_require(hm_ref_env::OUT_RED, -1, "red frame");
  env_require(hm_ref_env::OUT_FULL_C, -1, "committed overflow");
endtask
