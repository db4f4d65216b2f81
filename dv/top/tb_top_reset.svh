// RESET TESTS
localparam int unsigned RESET_LONG = 6;
localparam int unsigned PULSE_LONG = 40;
localparam longint signed FIRST_STEP_NS = 64'sd1_000_000;

bit reset_host_run;

// READY AFTER INITIALIZATION
// Every port's ready first rises READY_AFTER_STATUS cycles after the first
// cycle in which STATUS bit 0 holds 1, the first cycle in which a read of
// STATUS samples 1 (interface.rst, Reset and initialization). A read samples
// its register two cycles before its RVALID.
localparam int unsigned READY_AFTER_STATUS = 2;

// Cycles from the cycle in which the idle bus takes a read to the cycle in
// which the read samples its register
task automatic read_sample_lag(output int unsigned lag);
  logic [31:0] data;
  logic [ 1:0] resp;
  axi_read(REG_ID, data, resp);
  run_cycles(1);
  lag = bus_r_cycle - 2 - bus_ar_cycle;
endtask

// Reads STATUS so that the read samples it in cycle at after reset (the
// first cycle after it is 0), and checks bit 0 against expected. The caller
// has spent elapsed cycles since to_first_cycle() returned, the bus is idle
// and lag is that of read_sample_lag. ready is the cycle after reset in
// which ready rose in the last initialization, for the message. Returns
// bit 0 in done.
task automatic status_read_at(longint unsigned elapsed, longint unsigned at, int unsigned lag,
                              bit expected, longint unsigned ready, output bit done);
  logic [31:0] status;
  logic [ 1:0] resp;
  check(at >= elapsed + lag, $sformatf("STATUS read for cycle +%0d placed too late", at));
  run_cycles(at - lag - elapsed);
  axi_read(REG_STATUS, status, resp);
  run_cycles(1);
  check(bus_ar_cycle == reset_end_cycle + at - lag && bus_r_cycle - 2 == reset_end_cycle + at,
        $sformatf("STATUS read meant to sample in cycle +%0d taken in +%0d and sampled in +%0d", at,
                  bus_ar_cycle - reset_end_cycle, bus_r_cycle - 2 - reset_end_cycle));
  check(status[0] == expected, $sformatf(
        "STATUS bit 0 read %0d in cycle +%0d, %0d cycles before ready rose at +%0d (expected %0d)",
        status[0], at, ready - at, ready, expected));
  done = status[0];
endtask

// Checks the cycle of ready after an initialization against the one before
function automatic void init_ready_same(longint unsigned ready, string what);
  check(init_end_cycle - reset_end_cycle == ready, $sformatf(
        "%s: ready rose in cycle +%0d after reset, in +%0d after the reset before",
        what, init_end_cycle - reset_end_cycle, ready));
endfunction

// Streams 0 to 11 on ports 0 to 11, each with its own meter
task automatic reset_setup_streams(bit meters);
  for (int s = 0; s < 12; s++) begin
    stream_setup(s, 1, filter_cfg(0, 0, -1, s));
    if (meters) meter_commit(s, meter_cfg(MODE_RFC2698, 500 * MBPS, 3_000, 1 * GBPS, 6_000), 1);
  end
endtask

task automatic reset_ports_default();
  for (int p = 0; p < NUM_PORTS; p++) set_port_cfg(p, default_port_cfg());
endtask

// Clears the counts that a reset test reads
function automatic void reset_counts_clear();
  delay_accepted  = 0;
  delay_results   = 0;
  reset_transfers = 0;
endfunction

// Starts a reset of length cycles in a cycle in which port 0 offers a new
// descriptor, so that the delay before the internal reset has a transfer.
// The edge of valid comes after the clock edge, so rst_n falls in the same
// cycle.
task automatic reset_at_offer(int unsigned length);
  @(posedge desc_valid[0]);
  rst_n <= 0;
  run_cycles(length);
  rst_n <= 1;
endtask

// Filter-index rewrites back to back, as in line_rate
task automatic reset_host_rewrites();
  filter_idx_t entry;
  int unsigned handle;
  handle = 40;
  while (reset_host_run) begin
    entry.valid = 1;
    entry.filter_id = FILTER_W'(FILTERS - 1 - handle % 16);
    table_write(TBL_FILTER_IDX, handle * NUM_PRIOS + handle % NUM_PRIOS, DATA_W'(entry),
                $bits(filter_idx_t));
    handle = handle == 0 ? STREAMS - 1 : handle - 1;
  end
endtask

// RESET AT LINE RATE
// The reset alone, in mid-traffic with every port at line rate and the host
// rewriting filter-index rows back to back through the reset. The
// scoreboard checks every result before the reset, in its delay and after
// it. The tables are then set up again under the same load.
task automatic test_reset_line_rate();
  int unsigned count_before;
  int unsigned count_after;
  int unsigned resets;
  start_block();
  for (int s = 0; s < 24; s++) begin
    stream_setup(s, 1 + s % 2, filter_cfg(0, 0, -1, s));
    meter_commit(s, meter_cfg(MODE_RFC2698, 5 * GBPS, 20_000, 10 * GBPS, 40_000), 1);
  end
  for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, 2 * p, 2, 1 + p % 2, MIN_FRAME, MIN_FRAME, 0);
  run_cycles(2_000);
  reset_host_run = 1;
  fork
    reset_host_rewrites();
  join_none
  run_cycles(3_000);

  count_before = results;
  resets = resets_seen;
  reset_counts_clear();
  reset_at_offer(RESET_LONG);
  to_first_cycle();
  check(resets_seen == resets + 1, "no internal reset seen");
  check(count_before > 2_000, $sformatf("%0d results before the reset", count_before));
  check(delay_accepted > 0, "no descriptor taken in the cycles before the internal reset");
  check(lost_in_reset > 0, "no descriptor in flight at the internal reset");
  $display("MEASURE %s results_before=%0d delay_accepted=%0d delay_results=%0d lost_in_reset=%0d",
           test_name, count_before, delay_accepted, delay_results, lost_in_reset);

  wait_init();
  count_after = results;
  reset_ports_default();
  for (int s = 0; s < 24; s++) begin
    stream_setup(s, 1 + s % 2, filter_cfg(0, 0, -1, s));
    meter_commit(s, meter_cfg(MODE_RFC2698, 5 * GBPS, 20_000, 10 * GBPS, 40_000), 1);
  end
  run_cycles(10_000);
  reset_host_run = 0;
  check(results > count_after + 5_000, $sformatf("%0d results after the reset", results - count_after));
  check(reset_transfers == 0, "transfers during internal reset");
  $display("MEASURE %s results_after=%0d", test_name, results - count_after);
  drain();
  check_all_counters(24, 24);
endtask

// ACCESSES IN THE FIRST CYCLE AFTER RESET
// A descriptor on every port, an AXI write and an AXI read and a PTP step
// strobe, all offered in the first cycle after the internal reset. The bus
// takes both accesses in that cycle, the ports take the descriptors when
// initialization ends, and the step acts in the next cycle.
task automatic test_reset_first_cycle();
  logic            [31:0] read_data;
  logic            [ 1:0] read_resp;
  logic            [ 1:0] write_resp;
  logic            [31:0] status;
  longint unsigned        status_low;  // last cycle sampled with STATUS 0
  longint unsigned        status_high;  // first cycle sampled with STATUS 1
  longint unsigned        init_ready;  // cycle after reset in which ready rose
  int unsigned            lag;
  bit                     done;
  start_block();
  init_ready = init_end_cycle - reset_end_cycle;
  reset_setup_streams(1);
  for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, p, 1, 1, MIN_FRAME, 600, 100);
  run_cycles(2_000);
  drain();

  // Offers armed for the first cycle after the internal reset
  for (int p = 0; p < NUM_PORTS; p++) begin
    first_offer[p].desc = stream_desc(p, 1);
    first_offer[p].desc.port = p;
    first_offer[p].ready_ps = 0;
    first_offer[p].check_bound = 0;
  end
  first_offer_ports = '1;
  first_offer_step  = FIRST_STEP_NS;
  first_offer_armed = 1;
  rst_n <= 0;
  run_cycles(RESET_LONG);
  rst_n <= 1;
  to_first_cycle();
  bus_r_log.delete();
  bus_log_on = 1;
  fork
    axi_write(REG_INT_ENABLE, 32'(1 << IRQ_PTP_STEP), write_resp);
    axi_read(REG_ID, read_data, read_resp);
  join
  // The bus monitor records the response cycles at the same edge at which
  // the driver returns, in an order that differs between simulators
  run_cycles(1);
  model.int_enable = 1 << IRQ_PTP_STEP;
  check(first_offer_cycle == reset_end_cycle, $sformatf(
        "descriptors offered %0d cycles after the first cycle after reset",
        first_offer_cycle - reset_end_cycle));
  check(bus_aw_cycle == reset_end_cycle && bus_w_cycle == reset_end_cycle, $sformatf(
        "write offered in the first cycle after reset taken in cycles +%0d and +%0d",
        bus_aw_cycle - reset_end_cycle, bus_w_cycle - reset_end_cycle));
  check(bus_ar_cycle == reset_end_cycle, $sformatf(
        "read offered in the first cycle after reset taken in cycle +%0d",
        bus_ar_cycle - reset_end_cycle));
  check(write_resp == RESP_OKAY, $sformatf("write in the first cycle answered %0d", write_resp));
  check(read_data == BLOCK_ID && read_resp == RESP_OKAY, $sformatf(
        "ID read in the first cycle returned 0x%08h, response %0d", read_data, read_resp));

  // A write takes effect two cycles before BVALID and a read samples two
  // cycles before RVALID, never before the cycle that took them
  check(bus_b_cycle >= reset_end_cycle + 2, $sformatf(
        "BVALID %0d cycles after the write was taken", bus_b_cycle - reset_end_cycle));
  check(bus_r_cycle >= reset_end_cycle + 2, $sformatf(
        "RVALID %0d cycles after the read was taken", bus_r_cycle - reset_end_cycle));

  // STATUS polled back to back until initialization ends
  do begin
    axi_read(REG_STATUS, status, read_resp);
  end while (!status[0] && cycle < reset_end_cycle + INIT_LIMIT);
  run_cycles(1);
  bus_log_on  = 0;
  status_low  = reset_end_cycle;
  status_high = 0;
  foreach (bus_r_log[i]) begin
    if (bus_r_log[i].addr != REG_STATUS) continue;
    if (!bus_r_log[i].data[0]) status_low = bus_r_log[i].cycle - 2;
    else if (status_high == 0) status_high = bus_r_log[i].cycle - 2;
  end
  check(status_high != 0, "initialization did not end");

  // Ready rises on every port READY_AFTER_STATUS cycles after the first
  // cycle with STATUS 1, which lies after the last poll that read 0 and at
  // or before the first that read 1, and each port has held its descriptor
  // since the first cycle. Initialization takes as long as after the reset
  // of start_block. The placed reads below pin the cycle of STATUS.
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(first_accept_cycle[p] > status_low + READY_AFTER_STATUS &&
          first_accept_cycle[p] <= status_high + READY_AFTER_STATUS, $sformatf(
          "port %0d took its descriptor in cycle +%0d, STATUS read 0 in +%0d and 1 in +%0d",
          p,
          first_accept_cycle[p] - reset_end_cycle,
          status_low - reset_end_cycle,
          status_high - reset_end_cycle
          ));
    check(first_accept_cycle[p] == first_accept_cycle[0], $sformatf(
          "port %0d took its descriptor in cycle +%0d, port 0 in +%0d",
          p,
          first_accept_cycle[p] - reset_end_cycle,
          first_accept_cycle[0] - reset_end_cycle
          ));
  end
  $display("MEASURE %s init_cycles=%0d write_response=%0d read_response=%0d", test_name,
           first_accept_cycle[0] - reset_end_cycle, bus_b_cycle - reset_end_cycle,
           bus_r_cycle - reset_end_cycle);

  // The step acted, and the descriptors came back through the model
  drain();
  reg_read(REG_INT_STATUS, status);
  check(status[IRQ_PTP_STEP], "PTP step of the first cycle raised no cause");
  check(irq, "interrupt line low with the step cause enabled");
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  reg_expect(REG_INT_ENABLE, 32'(1 << IRQ_PTP_STEP), "INT_ENABLE written in the first cycle");
  check(dispatched == results && results >= NUM_PORTS, "descriptors of the first cycle lost");
  init_ready_same(init_ready, "first-cycle reset");
  check(first_accept_cycle[0] == init_end_cycle, $sformatf(
        "port 0 took its descriptor in cycle +%0d, ready rose in +%0d",
        first_accept_cycle[0] - reset_end_cycle, init_end_cycle - reset_end_cycle));

  // STATUS bit 0 is 0 in the cycle READY_AFTER_STATUS + 1 before ready rises
  // and 1 in the next, each read placed alone after a reset of its own
  read_sample_lag(lag);
  for (int round = 0; round < 2; round++) begin
    rst_n <= 0;
    run_cycles(RESET_LONG);
    rst_n <= 1;
    to_first_cycle();
    status_read_at(0, init_ready - READY_AFTER_STATUS - 1 + round, lag, round == 1, init_ready,
                   done);
    $display("MEASURE %s round=%0d status_sample=%0d status=%0d", test_name, round,
             bus_r_cycle - 2 - reset_end_cycle, done);
    wait_init();
    init_ready_same(init_ready, $sformatf("reset %0d with a placed STATUS read", round + 1));
  end
  $display("MEASURE %s ready=%0d status_set=%0d", test_name, init_ready,
           init_ready - READY_AFTER_STATUS);
endtask

// ONE-CYCLE RESET
// A reset pulse of one cycle under traffic, then one of PULSE_LONG cycles,
// each after the host has left registers and tables non-zero. Each must give
// an internal reset of its own length three cycles later, seen on the bus
// readies, and the same initialization and state after it. A STATUS read
// placed after each finds bit 0 still 0 READY_AFTER_STATUS + 1 cycles before
// ready rises after the short reset, and already 1 READY_AFTER_STATUS cycles
// before it after the long one.
task automatic test_reset_pulse();
  longint unsigned init_length[2];
  longint unsigned init_ready;
  int unsigned     length;
  int unsigned     lag;
  bit              done;
  logic     [31:0] data;
  logic [DATA_W-1:0] rdata;
  start_block();
  init_ready = init_end_cycle - reset_end_cycle;
  read_sample_lag(lag);
  for (int round = 0; round < 2; round++) begin
    length = round == 0 ? 1 : PULSE_LONG;
    reset_setup_streams(1);
    reg_write(REG_INT_ENABLE, 32'h0000_0FFF);
    reg_write(REG_SEQ_TICK, 32'd300);
    for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, p, 1, 1, MIN_FRAME, 600, 100);
    run_cycles(3_000);

    // The host is idle, so its readies are low exactly in internal reset
    reset_counts_clear();
    bus_ready_low.delete();
    watch_bus_ready = 1;
    reset_at_offer(length);
    to_first_cycle();
    run_cycles(2);
    watch_bus_ready = 0;
    check(bus_ready_low.size() == length && bus_ready_low[0] == rst_n_low_cycle + 3 &&
          bus_ready_low[$] == rst_n_low_cycle + 2 + length, $sformatf(
          "reset of %0d cycles: bus readies low in %0d cycles from +%0d",
          length,
          bus_ready_low.size(),
          bus_ready_low.size() > 0 ? bus_ready_low[0] - rst_n_low_cycle : 0
          ));
    check(reset_end_cycle == rst_n_low_cycle + 3 + length, "internal reset of the testbench");
    check(delay_accepted > 0, "no descriptor taken in the cycles before the internal reset");

    status_read_at(2, init_ready - READY_AFTER_STATUS - 1 + round, lag, round == 1, init_ready,
                   done);
    wait_init();
    init_length[round] = init_end_cycle - reset_end_cycle;
    init_ready_same(init_ready, $sformatf("reset of %0d cycles", length));

    // Causes of held descriptors dispatched at the end of initialization
    // settle first
    run_cycles(100);
    reg_expect(REG_INT_STATUS, model.int_status, "INT_STATUS after reset");
    reg_expect(REG_INT_ENABLE, 0, "INT_ENABLE after reset");
    reg_expect(REG_SEQ_TICK, 32'(TICK_DIV_MIN), "SEQ_TICK after reset");
    reg_read(REG_SEQ_TICK_COUNT, data);
    reg_expect(REG_CMD_STATUS, 0, "CMD_STATUS after reset");
    reg_expect(REG_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT after reset");
    reg_expect(REG_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT after reset");
    reg_expect(REG_MALFORMED_COUNT, model.malformed_count, "MALFORMED_COUNT after reset");
    reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT after reset");
    for (int p = 0; p < NUM_PORTS; p++) reg_expect(REG_PORT_CFG + 16'(4 * p), 0, "PORT_CFG after reset");
    table_read(TBL_FILTER, 3, $bits(filter_cfg_t) + 1, rdata);
    table_read(TBL_METER_CFG, 3, $bits(meter_cfg_t), rdata);
    table_read(TBL_FILTER_IDX, 3 * NUM_PRIOS + 1, $bits(filter_idx_t), rdata);
    counter_check(TBL_FILTER_CNT, 3 * 8 + FCNT_MATCH);
    meter_state_check(3);
    $display("MEASURE %s reset_cycles=%0d init_cycles=%0d delay_accepted=%0d", test_name, length,
             init_length[round], delay_accepted);
    reset_ports_default();
  end
  check(init_length[0] == init_length[1], $sformatf(
        "initialization took %0d cycles after a one-cycle reset and %0d after a long one",
        init_length[0], init_length[1]));
  check(reset_transfers == 0, "transfers during internal reset");
  reset_setup_streams(1);
  run_cycles(2_000);
  drain();
  check_all_counters(12, 12);
endtask

// TRANSFERS IN THE RESET DELAY
// The block runs on for three cycles after rst_n falls. An access answered
// in the last of them returns, and one due in the first cycle of internal
// reset is lost, on each channel in a reset of its own. Each access is
// placed by the latency measured on the idle bus. Descriptors taken in
// those cycles are lost with the FIFOs, so none may come back.
task automatic test_reset_delay();
  int unsigned        read_latency;
  int unsigned        write_latency;
  int                 offset;
  logic        [31:0] data;
  logic        [ 1:0] resp;
  bit                 lost;
  bit                 is_read;
  int unsigned        due;
  int unsigned        accepted_total;
  int unsigned        results_total;
  start_block();
  accepted_total = 0;
  results_total  = 0;
  reset_setup_streams(1);
  for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, p, 1, 1, MIN_FRAME, MIN_FRAME, 0);
  run_cycles(2_000);

  axi_read(REG_ID, data, resp);
  run_cycles(1);
  read_latency = bus_r_cycle - bus_ar_cycle;
  axi_write(REG_INT_ENABLE, 32'h0000_0FFF, resp);
  run_cycles(1);
  write_latency = bus_b_cycle - bus_aw_cycle;
  model.int_enable = 12'hFFF;
  $display("MEASURE %s read_latency=%0d write_latency=%0d", test_name, read_latency,
           write_latency);
  check(read_latency >= 2 && read_latency <= 12 && write_latency >= 2 && write_latency <= 12,
        "bus latency out of the range the test places accesses in");

  for (int round = 0; round < 4; round++) begin
    is_read = round < 2;
    due = round % 2 == 0 ? 2 : 3;
    offset = int'(due) - int'(is_read ? read_latency : write_latency);
    reset_counts_clear();
    run_cycles(1);
    for (int e = offset < 0 ? offset : 0; e <= int'(RESET_LONG); e++) begin
      if (e == offset) begin
        fork
          if (is_read) axi_read_lost(REG_ID, data, resp, lost);
          else axi_write_lost(REG_INT_ENABLE, 32'h0000_0FFF, resp, lost);
        join_none
      end
      if (e == 0) rst_n <= 0;
      if (e == int'(RESET_LONG)) rst_n <= 1;
      else @(posedge clk);
    end
    wait fork;

    if (due == 2) begin
      check(!lost, $sformatf("%s answered in the last cycle before internal reset was lost",
                             is_read ? "read" : "write"));
      check(resp == RESP_OKAY && (!is_read || data == BLOCK_ID), $sformatf(
            "%s answered before internal reset: data 0x%08h, response %0d",
            is_read ? "read" : "write",
            data,
            resp
            ));
      check((is_read ? bus_r_cycle : bus_b_cycle) == rst_n_low_cycle + 2, $sformatf(
            "%s answered in cycle +%0d of the reset delay",
            is_read ? "read" : "write",
            (is_read ? bus_r_cycle : bus_b_cycle) - rst_n_low_cycle
            ));
    end else begin
      check(lost, $sformatf("%s due in the first cycle of internal reset was answered",
                            is_read ? "read" : "write"));
    end
    check(lost_in_reset > 0, "no descriptor in flight at the internal reset");
    check(reset_transfers == 0, "transfers during internal reset");
    accepted_total += delay_accepted;
    results_total += delay_results;
    $display("MEASURE %s round=%0d delay_accepted=%0d delay_results=%0d lost_in_reset=%0d",
             test_name, round, delay_accepted, delay_results, lost_in_reset);

    wait_init();
    reg_expect(REG_INT_ENABLE, 0, "INT_ENABLE after reset");
    reset_ports_default();
    reset_setup_streams(1);
    if (round < 3) begin
      reg_write(REG_INT_ENABLE, 32'h0000_0FFF);
      run_cycles(2_000);
    end
  end
  check(accepted_total > 0, "no descriptor taken in the cycles before an internal reset");
  check(results_total > 0, "no result in the cycles before an internal reset");
  drain();
  check_all_counters(12, 12);
endtask

// SHORT RESET PULSES
// Resets of one to four cycles on rst_n, each in mid-traffic with
// minimum-size frames on all twelve ports and the host writing the DATA
// words back to back at the full rate of the bus through it, with every
// assertion on. Each must give an internal reset of its own length three
// cycles later, with no transfer in it. The last burst, written after the
// reset, must read back. The tables are set up again under the same load,
// and every descriptor taken after the reset must come back with the
// model's result and be counted.
localparam int unsigned SHORT_PULSES = 4;

bit          reset_burst_run;
bit          reset_burst_done;
int unsigned reset_bursts;
int unsigned reset_bursts_lost;
int unsigned reset_bursts_ok;
logic [31:0] reset_burst_data[DATA_WORDS];  // the last burst that was not lost

// Writes every DATA word in bursts at the full rate of the bus, with new
// values in each, until stopped. No command runs meanwhile, so the words
// keep what the last burst wrote.
task automatic reset_host_bursts();
  logic [15:0] addr[$];
  logic [31:0] data[$];
  logic [ 1:0] resp[$];
  bit          lost;
  while (reset_burst_run) begin
    addr.delete();
    data.delete();
    for (int w = 0; w < DATA_WORDS; w++) begin
      addr.push_back(REG_DATA + 16'(4 * w));
      data.push_back(scramble(reset_bursts, w));
    end
    axi_write_burst(addr, data, resp, lost);
    reset_bursts++;
    // A burst cut by a reset drops its valids at this edge, so the next one
    // starts one cycle later, as in the host driver
    if (lost) begin
      reset_bursts_lost++;
      @(posedge clk);
      continue;
    end
    foreach (resp[i]) begin
      check(resp[i] == RESP_OKAY, $sformatf("DATA[%0d] write answered %0d", i, resp[i]));
    end
    foreach (data[i]) reset_burst_data[i] = data[i];
    reset_bursts_ok++;
  end
  reset_burst_done = 1;
endtask

task automatic test_reset_short_pulses();
  longint unsigned count_after;
  int unsigned     resets;
  int unsigned     bursts;
  int unsigned     bursts_ok;
  start_block();
  reset_setup_streams(1);
  for (int length = 1; length <= SHORT_PULSES; length++) begin
    for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, p, 1, 1, MIN_FRAME, MIN_FRAME, 0);
    run_cycles(1_000);

    // The host is idle but for the bursts, which run through the reset
    reset_counts_clear();
    resets = resets_seen;
    bursts = reset_bursts;
    reset_burst_run  = 1;
    reset_burst_done = 0;
    fork
      reset_host_bursts();
    join_none
    run_cycles(200);
    reset_at_offer(length);
    to_first_cycle();

    // A burst that is not lost and ends after the reset wrote every word
    // after it. The bursts stop after the first of them.
    bursts_ok = reset_bursts_ok;
    wait (reset_bursts_ok > bursts_ok);
    reset_burst_run = 0;
    wait (reset_burst_done);
    check(resets_seen == resets + 1, $sformatf("reset of %0d cycles not seen", length));
    check(reset_first_cycle == rst_n_low_cycle + 3 &&
          reset_end_cycle == rst_n_low_cycle + 3 + length, $sformatf(
          "reset of %0d cycles: internal reset from +%0d to +%0d",
          length,
          reset_first_cycle - rst_n_low_cycle,
          reset_end_cycle - rst_n_low_cycle
          ));
    check(reset_bursts > bursts + 2, $sformatf("reset of %0d cycles: %0d bursts", length,
                                               reset_bursts - bursts));
    check(lost_in_reset > 0, "no descriptor in flight at the internal reset");
    for (int w = 0; w < DATA_WORDS; w++) begin
      reg_expect(REG_DATA + 16'(4 * w), reset_burst_data[w],
                 $sformatf("DATA[%0d] after the reset", w));
    end

    // Set up again under the same load
    wait_init();
    count_after = results;
    reset_ports_default();
    reset_setup_streams(1);
    reg_write(REG_INT_ENABLE, 32'(12'hA5A + length));
    reg_expect(REG_INT_ENABLE, 32'(12'hA5A + length), "INT_ENABLE after the reset");
    run_cycles(2_000);
    check(results > count_after + 1_000, $sformatf("reset of %0d cycles: %0d results after it",
                                                  length, results - count_after));
    $display("MEASURE %s reset_cycles=%0d bursts=%0d delay_accepted=%0d lost_in_reset=%0d",
             test_name, length, reset_bursts - bursts, delay_accepted, lost_in_reset);
    $display("MEASURE %s reset_cycles=%0d results_after=%0d", test_name, length,
             results - count_after);

    // Every descriptor taken since the reset is answered and counted
    drain();
    check_all_counters(12, 12);
  end
  check(reset_transfers == 0, "transfers during internal reset");
  check(reset_bursts_lost > 0, "no burst was cut by a reset");
endtask
