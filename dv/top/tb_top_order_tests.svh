`include "tb_top_order_load.svh"

// TEST SELECTION
task automatic order_test(string name);
  // verilog_format: off
  case (name)
    `ifdef TB_TEST_order_commit
    "order_commit":          fork test_order_commit(); join
    `endif
    `ifdef TB_TEST_order_commit_keep
    "order_commit_keep":     fork test_order_commit_keep(); join
    `endif
    `ifdef TB_TEST_order_read_clear
    "order_read_clear":      fork test_order_read_clear(); join
    `endif
    `ifdef TB_TEST_order_latch_clear
    "order_latch_clear":     fork test_order_latch_clear(); join
    `endif
    `ifdef TB_TEST_order_sid_move
    "order_sid_move":        fork test_order_sid_move(); join
    `endif
    `ifdef TB_TEST_order_filter_idx
    "order_filter_idx":      fork test_order_filter_idx(); join
    `endif
    `ifdef TB_TEST_sweep_ptp_steps
    "sweep_ptp_steps":       fork test_sweep_ptp_steps(); join
    `endif
    `ifdef TB_TEST_gate_step_rewind
    "gate_step_rewind":      fork test_gate_step_rewind(); join
    `endif
    `ifdef TB_TEST_gate_step_hold
    "gate_step_hold":        fork test_gate_step_hold(); join
    `endif
    `ifdef TB_TEST_gate_step_busy
    "gate_step_busy":        fork test_gate_step_busy(); join
    `endif
    `ifdef TB_TEST_gate_step_inflight
    "gate_step_inflight":    fork test_gate_step_inflight(); join
    `endif
    `ifdef TB_TEST_gate_restart_inflight
    "gate_restart_inflight": fork test_gate_restart_inflight(); join
    `endif
    `ifdef TB_TEST_gate_step_late
    "gate_step_late":        fork test_gate_step_late(); join
    `endif
    `ifdef TB_TEST_gate_step_reach
    "gate_step_reach":       fork test_gate_step_reach(); join
    `endif
    `ifdef TB_TEST_gate_restart_reach
    "gate_restart_reach":    fork test_gate_restart_reach(); join
    `endif
    `ifdef TB_TEST_gate_cmd_step
    "gate_cmd_step":         fork test_gate_cmd_step(); join
    `endif
    `ifdef TB_TEST_gate_cmd_irq
    "gate_cmd_irq":          fork test_gate_cmd_irq(); join
    `endif
    `ifdef TB_TEST_gate_cmd_retry
    "gate_cmd_retry":        fork test_gate_cmd_retry(); join
    `endif
    `ifdef TB_TEST_gate_cmd_churn
    "gate_cmd_churn":        fork test_gate_cmd_churn(); join
    `endif
    `ifdef TB_TEST_sid_placement_quarter
    "sid_placement_quarter": fork test_sid_placement(4); join
    `endif
    `ifdef TB_TEST_sid_placement_half
    "sid_placement_half":    fork test_sid_placement(2); join
    `endif
    `ifdef TB_TEST_scrub_load_writeback
    "scrub_load_writeback":  fork test_scrub_load_writeback(); join
    `endif
    default:                 seq_test(name);
  endcase
  // verilog_format: on
endtask

// COMMIT UNDER TRAFFIC
// Meter 0 takes frames from the four fast ports far above its rates, so
// both buckets stay near empty and every color depends on the tokens of
// the last few hundred nanoseconds. The commits swap rates that differ by
// 14 Gb/s and refill both buckets, so a frame on either side of a commit
// changes color when the commit moves past it.
task automatic test_order_commit();
  meter_cfg_t slow;
  meter_cfg_t fast;
  start_block();
  stream_setup(0, 1, filter_cfg(0, 0, -1, 0));
  slow = meter_cfg(MODE_MEF, 2 * GBPS, 3_000, 2 * GBPS, 3_000);
  fast = meter_cfg(MODE_MEF, 16 * GBPS, 6_000, 8 * GBPS, 4_000);
  meter_commit(0, slow, 1);
  for (int p = 0; p < FAST_PORTS; p++) traffic_on(p, 0, 1, 1, MIN_FRAME, 256, 0);
  run_cycles(2_000);

  probe_start(TBL_METER_CFG);
  for (int i = 0; i < 12; i++) begin
    meter_commit(0, i % 2 ? slow : fast, 1);
    run_cycles($urandom_range(100, 400));
  end
  probe_check("commit with refill");
  drain();
  check_all_counters(1, 1);
endtask

// COMMIT WITHOUT REFILL
// Offered load lies between the two committed rates, so the committed
// bucket rises and falls over the commits and stays partly full. The
// smaller configuration also has the smaller burst sizes, so a commit
// clamps the levels it finds. Every commit carries the tokens over.
localparam int unsigned COMMIT_KEEP_PASSES = 8;

task automatic test_order_commit_keep();
  meter_cfg_t  low;
  meter_cfg_t  high;
  int unsigned passes;
  start_block();
  stream_setup(0, 1, filter_cfg(0, 0, -1, 0));
  low = meter_cfg(MODE_MEF, 1 * GBPS, 2_500, 1 * GBPS, 2_000);
  high = meter_cfg(MODE_MEF, 12 * GBPS, 12_000, 2 * GBPS, 6_000);
  low.coupling = 1;
  meter_commit(0, high, 1);
  for (int p = 0; p < 2; p++) traffic_on(p, 0, 1, 1, MIN_FRAME, 1_500, 400);
  run_cycles(1_000);

  // A frame arrives about every 40 cycles, so few commits have one between
  // their issue and their dispatch, and a pass can end without a color that
  // depends on it. The pass is repeated, a bounded number of times, until
  // both differences have shown.
  probe_start(TBL_METER_CFG);
  passes = 0;
  do begin
    for (int i = 0; i < 16; i++) begin
      meter_commit(0, i % 2 ? high : low, 0);
      run_cycles($urandom_range(200, 900));
      if (i % 4 == 3) meter_state_check(0);
    end
    passes++;
  end while (!probe_shown() && passes < COMMIT_KEEP_PASSES);
  probe_check("commit without refill");
  $display("MEASURE %s passes=%0d", test_name, passes);
  drain();
  check_all_counters(1, 1);
endtask

// Smallest count or number of frames by which the widest command of a test
// must differ in each order
localparam int unsigned ORDER_MARGIN = 8;

// READ-AND-CLEAR WHILE COUNTING
// Every descriptor of stream 0 increments the matching and passing-SDU
// counters of filter 0 and one color counter of meter 0. Every port floods
// the stream with minimum frames, about 49 Gb/s, and the meter's rates
// make some 45% of them green and 37% yellow, so each clear leaves many
// counts on either side.
task automatic test_order_read_clear();
  logic [CNT_W-1:0] value;
  start_block();
  stream_setup(0, 1, filter_cfg(0, 0, -1, 0));
  meter_commit(0, meter_cfg(MODE_RFC2698, 22 * GBPS, 4_000, 40 * GBPS, 8_000), 1);
  foreach (flood_stream[p]) flood_stream[p] = 0;
  flood_start();
  run_cycles(1_000);

  probe_start(TBL_FILTER_CNT, TBL_METER_CNT);
  for (int i = 0; i < 12; i++) begin
    counter_read(TBL_FILTER_CNT, FCNT_MATCH, 1, value);
    counter_read(TBL_FILTER_CNT, FCNT_SDU_PASS, 1, value);
    counter_read(TBL_METER_CNT, COLOR_GREEN, 1, value);
    counter_read(TBL_METER_CNT, COLOR_YELLOW, 1, value);
    run_cycles($urandom_range(50, 300));
  end
  probe_check("read-and-clear", ORDER_MARGIN);
  flood_stop();
  check_all_counters(1, 1);
endtask

// LATCH CLEARS UNDER TRAFFIC
// Stream 0 sets its filter's blocked latch with one oversize frame, stream
// 1 sets mark-all-red with one frame above both buckets and stream 2 sets
// its gate's invalid-receive latch in the closed half of the gate cycle.
// Each latch is then cleared while ten ports flood its stream, so frames
// dispatched after the clear pass where those before it drop. The flood
// moves to the next stream after each clear, and LATCH_TURN cycles let the
// queued frames of the old one pass.
localparam longint unsigned LATCH_HALF = 8_000;
localparam int unsigned LATCH_TURN = 60;

task automatic test_order_latch_clear();
  meter_cfg_t                   mcfg;
  gate_cfg_t                    gcfg;
  desc_t                        d;
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  longint unsigned              t;
  start_block();
  stream_setup(0, 1, filter_cfg(1_000, 1, -1, -1));
  stream_setup(1, 1, filter_cfg(0, 0, -1, 1));
  stream_setup(2, 1, filter_cfg(0, 0, 0, -1));
  mcfg = meter_cfg(MODE_RFC2698, 40 * GBPS, 1_522, 40 * GBPS, 1_522);
  mcfg.mark_red_en = 1;
  meter_commit(1, mcfg, 1);
  gate_entry_write(0, 0, gate_entry(1, -1, LATCH_HALF, 0));
  gate_entry_write(0, 1, gate_entry(0, -1, LATCH_HALF, 0));
  gcfg = '0;
  gcfg.enable = 1;
  gcfg.admin_state = 1;
  gcfg.inv_rx_en = 1;
  gcfg.list_len = 2;
  gcfg.cycle_time = 2 * LATCH_HALF;
  gcfg.base_time = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + 20_000;
  gate_cfg_write(0, gcfg);
  host_cmd(CMD_CHANGE, TBL_GATE_CFG, 0, '0, 0, err, rdata);
  wait_gate_time(model.gate.change_time(0) + 1_000);

  foreach (flood_stream[p]) flood_stream[p] = (p == 4 || p == 5) ? -1 : 0;
  flood_start();
  run_cycles(500);

  probe_start(TBL_FILTER, TBL_METER_ST, TBL_GATE_ST);
  for (int round = 0; round < 8; round++) begin
    d = stream_desc(0, 1);
    d.length = 1_200;
    send(4, d, ptp_now(), 0);
    d = stream_desc(1, 1);
    d.length = 1_600;
    send(5, d, ptp_now(), 0);
    run_cycles(300);
    simple_cmd(CMD_CLEAR, TBL_FILTER, 0, '0, 0, CERR_NONE);
    flood_all(1);
    run_cycles(LATCH_TURN);
    simple_cmd(CMD_CLEAR, TBL_METER_ST, 1, '0, 0, CERR_NONE);
    flood_all(2);

    // Gate latch: set in a closed half and cleared in the open half after
    // it, once frames stamped in the closed half are past the port lag
    t = model.gate.next_boundary(0, ptp_now());
    if (model.gate.point(0, t).open) t = model.gate.next_boundary(0, t);
    wait_gate_time(t + LATCH_HALF + LAG_MAX_NS + 500);
    simple_cmd(CMD_CLEAR, TBL_GATE_ST, 0, '0, 0, CERR_NONE);
    run_cycles(200);
    flood_all(0);
    run_cycles(LATCH_TURN);
  end
  probe_check("latch clear", ORDER_MARGIN);
  flood_stop();
  check_all_counters(3, 2);
endtask

// SID MOVE UNDER TRAFFIC
// Stream 1 moves copy-then-delete from its way to the CAM and on to
// another way while every port floods it; no frame may miss. A move keeps
// the handle, so its order is free, and the test counts the frames that
// were dispatched while both copies were installed. The entry's handle is
// then rewritten between 1 and 2 under the same traffic, where order does
// decide the result.
int unsigned sid_misses;
bit sid_watch;

task automatic sid_miss_monitor();
  sid_watch = 1;
  while (sid_watch) begin
    @(posedge clk);
    if (res_valid && rst_n && (!res_handle_valid || !(res_handle inside {1, 2}))) sid_misses++;
  end
endtask

task automatic test_order_sid_move();
  sid_way_row_t                row;
  sid_cam_row_t                cam;
  logic            [KEY_W-1:0] key;
  int unsigned                 from_way;
  int unsigned                 to_way;
  longint unsigned             copy_done;
  longint unsigned             both_frames;
  start_block();
  stream_setup(1, 1, filter_cfg(0, 0, -1, -1));
  stream_setup(2, 1, filter_cfg(300, 0, -1, -1));
  key = key_of(stream_desc(1, 1), 0);
  sid_misses = 0;
  both_frames = 0;
  fork
    sid_miss_monitor();
  join_none
  foreach (flood_stream[p]) flood_stream[p] = 1;
  flood_start();
  run_cycles(500);

  for (int round = 0; round < 6; round++) begin
    from_way = SID_WAYS;
    for (int w = 0; w < SID_WAYS; w++) begin
      if (model.sid.way_row[w][model.sid.row_of(w, key)].valid) from_way = w;
    end
    check(from_way < SID_WAYS, "stream 1 not found in any way");
    row = model.sid.way_row[from_way][model.sid.row_of(from_way, key)];
    to_way = (from_way + 1 + round % 3) % SID_WAYS;

    // Way to CAM
    cam = '0;
    cam.valid = 1;
    cam.port_mask = '1;
    cam.handle = 12'd1;
    cam.key = key;
    table_write(TBL_SID_CAM, 7 + round, DATA_W'(cam), $bits(sid_cam_row_t));
    copy_done = dispatched;
    run_cycles($urandom_range(0, 60));
    table_write(TBL_SID_WAY, from_way * ROWS + model.sid.row_of(from_way, key), '0, $bits(
                sid_way_row_t));
    both_frames += dispatched - copy_done;

    // CAM to the next way
    table_write(TBL_SID_WAY, to_way * ROWS + model.sid.row_of(to_way, key), DATA_W'(row), $bits(
                sid_way_row_t));
    copy_done = dispatched;
    run_cycles($urandom_range(0, 60));
    table_write(TBL_SID_CAM, 7 + round, '0, $bits(sid_cam_row_t));
    both_frames += dispatched - copy_done;
    run_cycles(200);
  end
  check(both_frames > 0, "no frame dispatched while both copies were installed");

  // Handle rewrites in place
  probe_start(TBL_SID_WAY);
  for (int i = 0; i < 8; i++) begin
    for (int w = 0; w < SID_WAYS; w++) begin
      if (model.sid.way_row[w][model.sid.row_of(w, key)].valid) begin
        row = model.sid.way_row[w][model.sid.row_of(w, key)];
        row.handle = i % 2 ? 12'd1 : 12'd2;
        table_write(TBL_SID_WAY, w * ROWS + model.sid.row_of(w, key), DATA_W'(row), $bits(
                    sid_way_row_t));
      end
    end
    run_cycles($urandom_range(100, 300));
  end
  probe_check("handle rewrite", ORDER_MARGIN);
  flood_stop();
  sid_watch = 0;
  check(sid_misses == 0, $sformatf("%0d frames of stream 1 missed", sid_misses));
  $display("MEASURE %s frames_with_both_copies=%0d misses=%0d", test_name, both_frames, sid_misses);
  check_all_counters(3, 0);
endtask

// FILTER-INDEX REWRITE UNDER TRAFFIC
// Handle 3 at its own priority alternates between filter 3, which passes
// every frame, and filter 4, whose maximum SDU of 100 octets drops most of
// them, while four fast ports send the stream.
task automatic test_order_filter_idx();
  int unsigned pcp;
  start_block();
  stream_setup(3, 1, filter_cfg(0, 0, -1, 3));
  filter_write(4, filter_cfg(100, 0, -1, 4));
  meter_commit(3, meter_cfg(MODE_RFC2698, 5 * GBPS, 4_000, 10 * GBPS, 8_000), 1);
  meter_commit(4, meter_cfg(MODE_MEF, 1 * GBPS, 2_000, 1 * GBPS, 2_000), 1);
  pcp = stream_desc(3, 1).pcp;
  for (int p = 0; p < FAST_PORTS; p++) traffic_on(p, 3, 1, 1, MIN_FRAME, 300, 0);
  run_cycles(1_000);

  probe_start(TBL_FILTER_IDX);
  for (int i = 0; i < 12; i++) begin
    filter_idx_write(3, pcp, i % 2 ? 3 : 4);
    run_cycles($urandom_range(60, 300));
  end
  probe_check("filter-index rewrite");
  drain();
  check_all_counters(5, 5);
endtask

// PTP STEPS WITH THE SWEEP RUNNING
// Runs on the build with the short sweep period, so every meter is
// refreshed every few thousand cycles. Forty-eight meters with rates down
// to 1 Mb/s take sparse traffic from every port while the time steps by
// seconds both ways. Refreshes then fall before, between and after the
// first frames on a meter after each step, and the model applies each one
// where the dispatch trace shows it.
localparam int unsigned STEP_STREAMS = 48;

function automatic meter_cfg_t low_rate_meter_cfg();
  meter_cfg_t cfg;
  cfg = random_meter_cfg();
  cfg.cir = RATE_W'(MBPS * ($urandom_range(1) ? $urandom_range(1, 20) : $urandom_range(20, 1_500)));
  cfg.eir = RATE_W'(MBPS * $urandom_range(1, 2_000));
  cfg.mark_red_en = 0;
  return cfg;
endfunction

task automatic test_sweep_ptp_steps();
  longint signed steps[$] = '{
      2 * NS_PER_S,
      -3 * longint'(NS_PER_S),
      1_500_000_000,
      -1 * longint'(NS_PER_S),
      -2 * longint'(NS_PER_S),
      5 * NS_PER_S
  };
  start_block();
  for (int s = 0; s < STEP_STREAMS; s++) begin
    stream_setup(s, 1 + s % 2, filter_cfg(0, 0, -1, s));
    meter_commit(s, low_rate_meter_cfg(), 1);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic_on(p, 4 * p, 4, 1, MIN_FRAME, MAX_FRAME, p < FAST_PORTS ? 4_000 : 6_000);
    ports[p].dei_random = 1;
  end
  run_cycles(3 * METERS * FAST_SWEEP_PERIOD);
  watched_meters = STEP_STREAMS;
  watched_rebases = 0;
  watched_caps = 0;

  foreach (steps[i]) begin
    step_request = steps[i];
    run_cycles(2 * METERS * FAST_SWEEP_PERIOD + $urandom_range(4_000));
    meter_state_check($urandom_range(STEP_STREAMS - 1));
  end
  drain();
  for (int m = 0; m < STEP_STREAMS; m++) meter_state_check(m);
  check_all_counters(STEP_STREAMS, STEP_STREAMS);
  $display("MEASURE %s steps=%0d refresh_rebases=%0d refresh_caps=%0d of meters in use", test_name,
           steps.size(), watched_rebases, watched_caps);
  check(watched_rebases > 0, "no refresh rebased a meter in use after a backward step");
  check(watched_caps > 0, "no refresh of a meter in use was capped after a forward step");
  check(model.meter.green_checks() > 0, "no green frame reached the bound check");
endtask

// BACKWARD STEP OVER A TAKEN CHANGE
// Gates 0 to 3 run a first schedule. A second change is issued on each and
// the time steps back by 400 us once every gate has taken it into its
// schedule, a microsecond before the first change time. Each gate keeps
// its change time, runs its old list again from the step reference and
// changes over when the local time reaches the change time again. Frames
// probe every boundary from the step to three cycles past the changes.
localparam longint unsigned REWIND_STEP = 400_000;

task automatic test_gate_step_rewind();
  gate_cfg_t                    gcfg;
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  longint unsigned              first_change;
  longint unsigned              last_change;
  longint unsigned              boundary;
  longint unsigned              probes       [$];
  gate_status_t                 status;
  int unsigned                  port;
  start_block();
  for (int g = 0; g < 4; g++) begin
    stream_setup(g, 1, filter_cfg(0, 0, g, -1));
    gate_entry_write(g, 0, gate_entry(1, g, 6_000, 0));
    gate_entry_write(g, 1, gate_entry(0, -1, 10_000, 0));
    gcfg = '0;
    gcfg.enable = 1;
    gcfg.admin_state = 0;
    gcfg.admin_ipv_valid = 1;
    gcfg.admin_ipv = 3'(7 - g);
    gcfg.list_len = 2;
    gcfg.cycle_time = 16_000;
    gcfg.base_time = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + 20_000 + g * 1_000;
    gate_cfg_write(g, gcfg);
    host_cmd(CMD_CHANGE, TBL_GATE_CFG, g, '0, 0, err, rdata);
  end
  wait_gate_time(model.gate.change_time(3) + 2_000);
  run_cycles(COPY_WAIT);

  // Second change, all four within 3 us of each other
  for (int g = 0; g < 4; g++) begin
    gate_entry_write(g, 0, gate_entry(0, -1, 3_000, 0));
    gate_entry_write(g, 1, gate_entry(1, 4 + g % 4, 9_000, 0));
    gate_entry_write(g, 2, gate_entry(0, 1, 6_000, 0));
    gcfg = model.gate.admin_config(g);
    gcfg.list_len = 3;
    gcfg.cycle_time = 20_000;
    gcfg.cycle_ext = 3_000;
    if (g == 0) first_change = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + 60_000;
    gcfg.base_time = first_change + g * 700;
    gate_cfg_write(g, gcfg);
    host_cmd(CMD_CHANGE, TBL_GATE_CFG, g, '0, 0, err, rdata);
  end
  first_change = model.gate.change_time(0);
  last_change  = first_change;
  for (int g = 0; g < 4; g++) begin
    if (model.gate.change_time(g) < first_change) first_change = model.gate.change_time(g);
    if (model.gate.change_time(g) > last_change) last_change = model.gate.change_time(g);
  end

  // Step once every change is certainly taken
  wait_gate_time(first_change - 1_000);
  for (int g = 0; g < 4; g++) begin
    check(model.gate.take_state(g, ptp_now()) == hm_ref_gate::TAKE_YES, $sformatf(
          "gate %0d: change not yet taken when the step comes", g));
  end
  step_request = -longint'(REWIND_STEP);
  run_cycles(4);
  for (int g = 0; g < 4; g++) begin
    table_read(TBL_GATE_ST, g, $bits(gate_status_t), rdata);
    status = rdata[$bits(gate_status_t)-1:0];
    check(status.pending && status.change_time == model.gate.change_time(g), $sformatf(
          "gate %0d after the step: pending %0d change %0d, expected pending with change %0d",
          g,
          status.pending,
          status.change_time,
          model.gate.change_time(
              g
          )
          ));
  end

  // Admin hold, the old list again and the change
  for (int g = 0; g < 4; g++) begin
    boundary = model.gate.next_boundary(g, ptp_now() + 2_000);
    probes.push_back((ptp_now() + 2_000) * 4 + g);
    while (boundary < last_change + 3 * 20_000) begin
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
  check(probes.size() > 4 * 20, $sformatf("only %0d probes", probes.size()));
  wait_gate_time(last_change + 3 * 20_000 + 6_000);
  run_cycles(COPY_WAIT);
  drain();
  for (int g = 0; g < 4; g++) begin
    table_read(TBL_GATE_ST, g, $bits(gate_status_t), rdata);
    status = rdata[$bits(gate_status_t)-1:0];
    check(!status.pending && status.oper_valid && status.oper.cycle_time == 20_000, $sformatf(
          "gate %0d after the change: pending %0d oper %0d cycle %0d",
          g,
          status.pending,
          status.oper_valid,
          status.oper.cycle_time
          ));
    for (int i = 0; i < 3; i++) begin
      table_read(TBL_GATE_OPER, g * GATE_LIST + i, $bits(gate_entry_t), rdata);
      check(gate_entry_t'(rdata[$bits(gate_entry_t)-1:0]) == model.gate.oper_entry(g, i), $sformatf(
            "gate %0d operational entry %0d after the change", g, i));
    end
  end
  $display("MEASURE %s probes=%0d step_ns=-%0d", test_name, probes.size(), REWIND_STEP);
  check_all_counters(4, 0);
endtask

// SID PLACEMENT
// 4,096 identities in identifier order, one in every ipv6_share of them
// IPv6, placed as driver software would place them. A key takes a free
// candidate row, or frees one by a breadth-first search over chains of
// narrow moves through the four ways, or moves a wide entry to its other
// pair; only then does it go to the CAM. Each chain runs copy-then-delete
// from its free end, so no lookup ever misses. Every identity is then
// looked up by a frame.
localparam int unsigned PATH_NODES = 4_000;
localparam int unsigned NO_SLOT = 32'hFFFF_FFFF;

logic [KEY_W-1:0] wide_key[int unsigned];  // full key of each installed pair tag
int unsigned place_moves;
int unsigned place_wide_moves;
int unsigned place_path_max;

function automatic sid_way_row_t slot_row(int unsigned slot);
  return model.sid.way_row[slot/ROWS][slot%ROWS];
endfunction

function automatic int unsigned slot_of(int unsigned way, logic [KEY_W-1:0] key);
  return way * ROWS + model.sid.row_of(way, key);
endfunction

// Other pair of the wide entry in a slot, both rows free and outside keep
function automatic bit wide_movable(int unsigned slot, int unsigned keep[$]);
  logic [KEY_W-1:0] key;
  int unsigned even;
  key  = wide_key[slot_row(slot).pair_tag];
  even = slot / ROWS < 2 ? 2 : 0;
  return !slot_row(
      slot_of(even, key)
  ).valid && !slot_row(
      slot_of(even + 1, key)
  ).valid && !(slot_of(
      even, key
  ) inside {keep}) && !(slot_of(
      even + 1, key
  ) inside {keep});
endfunction

// Chain of slots from start to a free slot, each occupant moving one step
// on; slots in keep are never used. The chain may also end at a wide entry
// whose other pair is free (wide_end). Returns an empty chain when none is
// found.
function automatic void narrow_chain(int unsigned start, int unsigned keep[$],
                                     output int unsigned chain[$], output bit wide_end);
  int unsigned parent[int unsigned];
  int unsigned queue[$];
  int unsigned node;
  int unsigned target;
  int unsigned visited;
  sid_way_row_t occupant;
  chain.delete();
  wide_end = 0;
  if (!slot_row(start).valid) begin
    chain.push_back(start);
    return;
  end
  if (slot_row(start).wide) return;
  parent[start] = NO_SLOT;
  queue.push_back(start);
  visited = 0;
  while (queue.size() > 0 && visited < PATH_NODES) begin
    node = queue.pop_front();
    visited++;
    occupant = slot_row(node);
    for (int w = 0; w < SID_WAYS; w++) begin
      if (w == node / ROWS) continue;
      target = slot_of(w, KEY_W'(occupant.key_half));
      if (target inside {keep} || parent.exists(target)) continue;
      if (!slot_row(target).valid || (slot_row(target).wide && wide_movable(target, keep))) begin
        wide_end = slot_row(target).valid;
        chain.push_front(target);
        while (node != NO_SLOT) begin
          chain.push_front(node);
          node = parent[node];
        end
        return;
      end
      if (!slot_row(target).wide) begin
        parent[target] = node;
        queue.push_back(target);
      end
    end
  end
endfunction

// Copies the wide entry in a slot to its other pair under a new tag, then
// deletes both old halves. The rows of the other pair must be free.
task automatic move_wide(int unsigned slot);
  sid_way_row_t low;
  sid_way_row_t high;
  logic [KEY_W-1:0] key;
  int unsigned even;
  key = wide_key[slot_row(slot).pair_tag];
  even = slot / ROWS < 2 ? 2 : 0;
  low = slot_row(slot_of(even ^ 2, key));
  high = slot_row(slot_of((even ^ 2) + 1, key));
  low.pair_tag = 12'(pair_tag_next);
  high.pair_tag = 12'(pair_tag_next);
  wide_key[pair_tag_next] = key;
  pair_tag_next++;
  table_write(TBL_SID_WAY, slot_of(even, key), DATA_W'(low), $bits(sid_way_row_t));
  table_write(TBL_SID_WAY, slot_of(even + 1, key), DATA_W'(high), $bits(sid_way_row_t));
  table_write(TBL_SID_WAY, slot_of(even ^ 2, key), '0, $bits(sid_way_row_t));
  table_write(TBL_SID_WAY, slot_of((even ^ 2) + 1, key), '0, $bits(sid_way_row_t));
  place_wide_moves++;
endtask

// Moves along a chain from its free end, so every key stays installed
task automatic run_chain(int unsigned chain[$], bit wide_end);
  if (wide_end) move_wide(chain[$]);
  for (int i = chain.size() - 1; i > 0; i--) begin
    table_write(TBL_SID_WAY, chain[i], DATA_W'(slot_row(chain[i-1])), $bits(sid_way_row_t));
    place_moves++;
  end
  if (chain.size() > place_path_max) place_path_max = chain.size();
endtask

// Frees a slot held by a narrow entry through a chain, or by a wide entry
// through a move to its other pair, whose rows must be free or freed by
// one chain each.
task automatic free_slot(int unsigned slot, int unsigned keep[$], output bit freed);
  int unsigned chain[$];
  int unsigned chain_low[$];
  int unsigned chain_high[$];
  int unsigned other_keep[$];
  bit wide_end;
  bit low_wide_end;
  bit high_wide_end;
  logic [KEY_W-1:0] key;
  int unsigned even;
  int unsigned low_slot;
  int unsigned high_slot;
  freed = 0;
  if (!slot_row(slot).valid) begin
    freed = 1;
    return;
  end
  if (!slot_row(slot).wide) begin
    narrow_chain(slot, keep, chain, wide_end);
    if (chain.size() > 0) begin
      run_chain(chain, wide_end);
      freed = 1;
    end
    return;
  end

  key = wide_key[slot_row(slot).pair_tag];
  even = slot / ROWS < 2 ? 2 : 0;
  low_slot = slot_of(even, key);
  high_slot = slot_of(even + 1, key);
  other_keep = keep;
  other_keep.push_back(slot_of(even ^ 2, key));
  other_keep.push_back(slot_of((even ^ 2) + 1, key));
  other_keep.push_back(high_slot);
  narrow_chain(low_slot, other_keep, chain_low, low_wide_end);
  if (chain_low.size() == 0) return;
  other_keep.push_back(low_slot);
  foreach (chain_low[i]) other_keep.push_back(chain_low[i]);
  narrow_chain(high_slot, other_keep, chain_high, high_wide_end);
  if (chain_high.size() == 0) return;
  run_chain(chain_low, low_wide_end);
  run_chain(chain_high, high_wide_end);

  // Copies left behind by the chains go before the move
  if (slot_row(low_slot).valid) table_write(TBL_SID_WAY, low_slot, '0, $bits(sid_way_row_t));
  if (slot_row(high_slot).valid) table_write(TBL_SID_WAY, high_slot, '0, $bits(sid_way_row_t));
  move_wide(slot);
  freed = 1;
endtask

task automatic place_identity(logic [KEY_W-1:0] key, int unsigned id, output bit placed);
  sid_way_row_t row;
  sid_way_row_t high;
  sid_cam_row_t cam;
  int unsigned  keep      [$];
  int unsigned  low_slot;
  int unsigned  high_slot;
  bit           freed;
  placed = 0;
  row = '0;
  row.valid = 1;
  row.port_mask = '1;
  row.handle = HANDLE_W'(id);
  if (key[KEY_W-1:HALF_KEY_W] == '0) begin
    row.key_half = key[HALF_KEY_W-1:0];
    for (int w = 0; w < SID_WAYS && !placed; w++) begin
      if (!slot_row(slot_of(w, key)).valid) begin
        table_write(TBL_SID_WAY, slot_of(w, key), DATA_W'(row), $bits(sid_way_row_t));
        placed = 1;
      end
    end
    for (int w = 0; w < SID_WAYS && !placed; w++) begin
      keep.delete();
      free_slot(slot_of(w, key), keep, freed);
      if (freed) begin
        table_write(TBL_SID_WAY, slot_of(w, key), DATA_W'(row), $bits(sid_way_row_t));
        placed = 1;
      end
    end
  end else begin
    row.wide = 1;
    for (int even = 0; even < SID_WAYS && !placed; even += 2) begin
      low_slot  = slot_of(even, key);
      high_slot = slot_of(even + 1, key);
      keep.delete();
      keep.push_back(high_slot);
      free_slot(low_slot, keep, freed);
      if (!freed) continue;
      keep.delete();
      keep.push_back(low_slot);
      free_slot(high_slot, keep, freed);

      // A chain leaves a copy of its first entry behind, which goes when
      // the pair cannot be used
      if (!freed) begin
        if (slot_row(low_slot).valid) table_write(TBL_SID_WAY, low_slot, '0, $bits(sid_way_row_t));
        continue;
      end

      // The tag is taken only now, because a wide move above takes one too
      row.pair_tag = 12'(pair_tag_next);
      high = row;
      row.key_half = key[HALF_KEY_W-1:0];
      high.upper = 1;
      high.key_half = key[KEY_W-1:HALF_KEY_W];
      table_write(TBL_SID_WAY, low_slot, DATA_W'(row), $bits(sid_way_row_t));
      table_write(TBL_SID_WAY, high_slot, DATA_W'(high), $bits(sid_way_row_t));
      wide_key[pair_tag_next] = key;
      pair_tag_next++;
      placed = 1;
    end
  end
  for (int i = 0; i < SID_CAM_DEPTH && !placed; i++) begin
    if (!model.sid.cam[i].valid) begin
      cam = '0;
      cam.valid = 1;
      cam.port_mask = '1;
      cam.handle = HANDLE_W'(id);
      cam.key = key;
      table_write(TBL_SID_CAM, i, DATA_W'(cam), $bits(sid_cam_row_t));
      placed = 1;
    end
  end
endtask

task automatic test_sid_placement(int unsigned ipv6_share);
  int unsigned                placed_count;
  int unsigned                cam_used;
  int unsigned                wide_count;
  int unsigned                wide_missed;
  int unsigned                found;
  bit                         placed;
  bit                         handle_valid;
  logic        [HANDLE_W-1:0] handle;
  desc_t                      d;
  start_block();
  placed_count = 0;
  wide_count = 0;
  wide_missed = 0;
  place_moves = 0;
  place_wide_moves = 0;
  place_path_max = 0;
  wide_key.delete();
  for (int unsigned id = 0; id < NUM_HANDLES; id++) begin
    d = stream_desc(id, id % ipv6_share == ipv6_share - 1 ? 2 : 1);
    wide_count += d.l3_type == L3_IPV6;
    place_identity(key_of(d, 0), id, placed);
    placed_count += placed;
    wide_missed += !placed && d.l3_type == L3_IPV6;
  end
  cam_used = 0;
  foreach (model.sid.cam[i]) cam_used += model.sid.cam[i].valid;

  // The model's table identifies every placed key with its own handle
  found = 0;
  for (int unsigned id = 0; id < NUM_HANDLES; id++) begin
    d = stream_desc(id, id % ipv6_share == ipv6_share - 1 ? 2 : 1);
    d.port = 0;
    void'(model.sid.identify(0, d, handle_valid, handle));
    found += handle_valid && handle == id;
  end
  $display("MEASURE %s placed=%0d of %0d ipv6=%0d ipv6_missed=%0d cam_used=%0d identified=%0d",
           test_name, placed_count, NUM_HANDLES, wide_count, wide_missed, cam_used, found);
  $display("MEASURE %s moves=%0d wide_moves=%0d chain_max=%0d", test_name, place_moves,
           place_wide_moves, place_path_max);
  check(found == placed_count, "a placed identity is not identified by the table");
  check(placed_count == NUM_HANDLES, $sformatf(
        "%0d of %0d identities placed", placed_count, NUM_HANDLES));

  for (int unsigned id = 0; id < NUM_HANDLES; id++) begin
    send(id % NUM_PORTS, stream_desc(id, id % ipv6_share == ipv6_share - 1 ? 2 : 1), ptp_now(), 0);
    if (id % NUM_PORTS == NUM_PORTS - 1) run_cycles(70);
  end
  drain();
endtask
