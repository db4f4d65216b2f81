// SCRUB WRITE-BACK UNDER FULL LOAD
// Every port floods minimum frames of its own stream, more than the
// pipeline takes, so every cycle carries a descriptor, a scrub op or a
// meter refresh. Rows that no frame reads get a single-bit error just ahead
// of the scrubber, one table at a time. The held row can then only be
// written back in a refresh cycle, and the delay from the scrub op's
// dispatch to the clean row in the RAM model is measured against
// SWEEP_PERIOD + 48 cycles.
`ifndef TB_SELECT
`define TB_TEST_scrub_load_writeback
`endif

localparam int unsigned LOAD_ROWS = 24;
localparam int unsigned LOAD_FIRST_ROW = 150;
localparam int unsigned LOAD_ROW_STEP = 160;
localparam int unsigned LOAD_BOUND = DEFAULT_SWEEP_PERIOD + 48;
localparam int unsigned LOAD_INJECT_AHEAD = 20;  // scrub rows
localparam real LOAD_BUSY_MIN = 0.99;

// Rows of the table that the frames of the test read
function automatic bit load_row_used(stuck_table_e t, int unsigned row);
  if (t != STUCK_SID) return row < NUM_PORTS;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (model.sid.row_of(0, key_of(stream_desc(p, 1), p)) == row) return 1;
  end
  return 0;
endfunction

function automatic stuck_table_e load_table(int unsigned k, int unsigned row);
  if (row < FILTERS) return stuck_table_e'(k % 3);
  if (row < ROWS) return k % 2 ? STUCK_SID : STUCK_IDX;
  return STUCK_IDX;
endfunction

task automatic test_scrub_load_writeback();
  stuck_table_e t;
  int unsigned row;
  logic [STUCK_ROW_MAX_W-1:0] clean;
  logic [STUCK_ROW_MAX_W-1:0] bad;
  longint unsigned read_cycle;
  longint unsigned delay;
  longint unsigned worst[STUCK_ROWS];
  int unsigned measured;
  longint unsigned busy_start;
  longint unsigned cycle_start;
  real busy;
  start_block();
  for (int p = 0; p < NUM_PORTS; p++) stream_setup(p, 1, filter_cfg(0, 0, -1, -1));
  ecc_counts(corr_seen, uncorr_seen);

  foreach (flood_stream[p]) flood_stream[p] = p;
  flood_start();
  run_cycles(500);

  foreach (worst[k]) worst[k] = 0;
  measured = 0;
  busy_start = dispatched + scrubs + refreshes + commands_dispatched;
  cycle_start = cycle;
  for (int k = 0; k < LOAD_ROWS; k++) begin
    row = LOAD_FIRST_ROW + k * LOAD_ROW_STEP;
    t   = load_table(k, row);
    while (load_row_used(t, row)) row++;

    // Error just ahead of the scrubber
    stuck_wait_scrub(row - LOAD_INJECT_AHEAD);
    clean = stuck_ram_row(t, row);
    bad = clean;
    bad[stuck_bit(t)] = !bad[stuck_bit(t)];
    stuck_ram_put(t, row, bad);

    stuck_wait_scrub(row);
    read_cycle = cycle;
    while (stuck_ram_row(t, row) != clean && cycle < read_cycle + 4 * LOAD_BOUND) run_cycles(1);
    delay = cycle - read_cycle;
    check(stuck_ram_row(t, row) == clean && delay <= LOAD_BOUND, $sformatf(
          "%s row %0d written back %0d cycles after its scrub op, bound %0d",
          t.name(),
          row,
          delay,
          LOAD_BOUND
          ));
    if (delay > worst[t]) worst[t] = delay;
    measured++;
  end
  busy = real'(dispatched + scrubs + refreshes + commands_dispatched - busy_start) /
      real'(cycle - cycle_start);
  check(busy >= LOAD_BUSY_MIN, $sformatf("only %0.3f of the cycles carried an op", busy));

  flood_stop();
  ecc_expect(measured, 0, "one report per row with an error");
  $display("MEASURE %s rows=%0d busy=%0.4f worst_sid=%0d worst_idx=%0d worst_cfg=%0d bound=%0d",
           test_name, measured, busy, worst[STUCK_SID], worst[STUCK_IDX], worst[STUCK_CFG],
           LOAD_BOUND);
endtask
