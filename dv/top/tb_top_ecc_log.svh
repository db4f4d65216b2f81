// ECC_LAST FOR EVERY TABLE
// One table at a time is given a bad row, and ECC_LAST is read after the op
// that finds it. No frames run, so the model needs no view of the errors.
// The meter and counter rows lie at 1000 and above, which the scrubber and
// the sweep do not reach at their default periods in the first 250,000
// cycles, so the meter part runs first.
localparam int unsigned LOG_METER = 1_012;
localparam int unsigned LOG_FILTER = 1_012;
localparam int unsigned LOG_CFG_GATE = 60;
localparam int unsigned LOG_LIST_GATE = 70;
localparam int unsigned LOG_MARKER_ENTRY = 12;  // found by the list walk
localparam int unsigned LOG_DOUBLE_ENTRY = 10;  // two rows behind the walk
localparam int unsigned LOG_SINGLE_ENTRY = 11;
localparam int unsigned LOG_WALK_LIMIT = 4 * 2 * GATES * GATE_LIST * 4;
localparam int unsigned LOG_CHANGE_CYCLES = 40_000;

// Rise of the counter of one kind within [low, high], none of the other
task automatic log_rise(bit uncorr, int unsigned low, int unsigned high, string what);
  int unsigned corr;
  int unsigned uncorr_now;
  int unsigned rise;
  int unsigned other;
  ecc_counts(corr, uncorr_now);
  rise  = uncorr ? uncorr_now - uncorr_seen : corr - corr_seen;
  other = uncorr ? corr - corr_seen : uncorr_now - uncorr_seen;
  check(other == 0 && rise >= low && rise <= high, $sformatf(
        "%s: counts rose by %0d and %0d, expected %0d to %0d %s",
        what,
        corr - corr_seen,
        uncorr_now - uncorr_seen,
        low,
        high,
        uncorr ? "uncorrectable" : "corrected"
        ));
  corr_seen   = corr;
  uncorr_seen = uncorr_now;
endtask

// Meter configuration and state, written together by a commit. A state read
// may also read the configuration row, so either may be logged.
task automatic log_meter(bit uncorr);
  string             kind;
  meter_cfg_t        cfg;
  logic       [31:0] last;
  kind = uncorr ? "double-bit" : "single-bit";
  cfg  = meter_cfg(MODE_MEF, 10 * GBPS, 20_000, 10 * GBPS, 20_000);

  inject(uncorr ? INJECT_DOUBLE : INJECT_SINGLE);
  meter_commit(LOG_METER, cfg, 1);
  inject(0);
  ecc_expect(0, 0, {kind, " meter rows written"});

  simple_cmd(CMD_READ, TBL_METER_ST, LOG_METER, '0, $bits(meter_state_t) + 1, CERR_NONE);
  log_rise(uncorr, 1, 2, {kind, " meter state read"});
  count_bad.push_back('{uncorr, TBL_METER_ST, LOG_METER});
  count_bad.push_back('{uncorr, TBL_METER_CFG, LOG_METER});
  reg_read(REG_ECC_LAST, last);
  $display("%s meter state read: ECC_LAST names table %0d", kind, last[20:16]);
  count_last_expect({kind, " meter state read"});

  // The commit reads the configuration row again. An uncorrectable state
  // row was restarted by the read, a correctable one may still be bad.
  meter_commit(LOG_METER, cfg, 1);
  log_rise(uncorr, 1, uncorr ? 1 : 2, {kind, " meter configuration rewritten"});
  count_bad.push_back('{uncorr, TBL_METER_CFG, LOG_METER});
  if (!uncorr) count_bad.push_back('{uncorr, TBL_METER_ST, LOG_METER});
  count_last_expect({kind, " meter configuration rewritten"});
  simple_cmd(CMD_READ, TBL_METER_ST, LOG_METER, '0, $bits(meter_state_t) + 1, CERR_NONE);
  ecc_expect(0, 0, {kind, " meter rows clean"});
endtask

// A read-and-clear writes the counter row with the injected code and a plain
// read then finds it. An uncorrectable row is cleared, so it is found once.
task automatic log_counter(table_e tbl, int unsigned index, bit uncorr);
  string             what;
  logic  [CNT_W-1:0] value;
  what = $sformatf("%s %s[%0d]", uncorr ? "double-bit" : "single-bit", tbl.name(), index);

  inject(uncorr ? INJECT_DOUBLE : INJECT_SINGLE);
  counter_read(tbl, index, 1, value);
  inject(0);
  ecc_expect(0, 0, {what, " written"});

  counter_read(tbl, index, 0, value);
  ecc_expect(uncorr ? 0 : 1, uncorr ? 1 : 0, {what, " read"});
  ecc_last_expect(uncorr, tbl, index, {what, " read"});
  check(value == 0, $sformatf("%s: read %0d, expected 0", what, value));

  // A read may write a corrected row back, so the clear may find it clean
  counter_read(tbl, index, 1, value);
  log_rise(0, 0, uncorr ? 0 : 1, {what, " read and cleared"});
  counter_read(tbl, index, 0, value);
  ecc_expect(0, 0, {what, " clean"});
endtask

// The admin half of a gate configuration is found at the next engine visit.
// A correctable half is written back, an uncorrectable one is reported once
// until the host rewrites it.
task automatic log_gate_cfg(bit uncorr);
  string     what;
  gate_cfg_t cfg;
  what = $sformatf("%s TBL_GATE_CFG[%0d]", uncorr ? "double-bit" : "single-bit", LOG_CFG_GATE);
  cfg = '0;
  cfg.list_len = 1;
  cfg.cycle_time = 20_000;

  inject(uncorr ? INJECT_DOUBLE : INJECT_SINGLE);
  gate_cfg_write(LOG_CFG_GATE, cfg);
  inject(0);
  ecc_expect(uncorr ? 0 : 1, uncorr ? 1 : 0, {what, " visit"});
  ecc_last_expect(uncorr, TBL_GATE_CFG, LOG_CFG_GATE, {what, " visit"});
  run_cycles(GATE_SETTLE);
  ecc_expect(0, 0, {what, " later visits"});

  gate_cfg_write(LOG_CFG_GATE, cfg);
  ecc_expect(0, 0, {what, " rewritten"});
endtask

// Admin and operational list entries. A single-bit admin entry is read by
// the host and then left to the list walk, whose report marks where the walk
// is. Entries two and one rows before it are then written bad and made
// operational by a change, which swaps the banks, long before the walk
// comes round again.
task automatic log_gate_lists();
  gate_cfg_t                    cfg;
  gate_entry_t                  entry;
  logic            [DATA_W-1:0] rdata;
  int unsigned                  corr;
  int unsigned                  uncorr;
  int unsigned                  marker;
  longint unsigned              start;
  longint unsigned              passed;
  entry  = gate_entry(1, 3, 10_000, 0);
  marker = LOG_LIST_GATE * GATE_LIST + LOG_MARKER_ENTRY;
  cfg    = '0;
  cfg.admin_state = 1;
  cfg.list_len = 1;
  cfg.cycle_time = 20_000;
  gate_entry_write(LOG_LIST_GATE, 0, gate_entry(1, 2, 10_000, 0));
  gate_entry_write(LOG_LIST_GATE, LOG_DOUBLE_ENTRY, entry);
  gate_entry_write(LOG_LIST_GATE, LOG_SINGLE_ENTRY, entry);
  gate_cfg_write(LOG_LIST_GATE, cfg);
  ecc_expect(0, 0, "clean gate lists");

  inject(INJECT_SINGLE);
  gate_entry_write(LOG_LIST_GATE, LOG_MARKER_ENTRY, entry);
  inject(0);
  table_read(TBL_GATE_ADMIN, marker, $bits(gate_entry_t), rdata);
  ecc_last_expect(0, TBL_GATE_ADMIN, marker, "single-bit admin entry read");
  ecc_counts(corr_seen, uncorr_seen);

  start = cycle;
  do begin
    run_cycles(4);
    ecc_counts(corr, uncorr);
  end while (corr == corr_seen && cycle - start < LOG_WALK_LIMIT);
  check(corr - corr_seen == 1 && uncorr == uncorr_seen, $sformatf(
        "list walk over the admin entry: counts rose by %0d and %0d after %0d cycles",
        corr - corr_seen,
        uncorr - uncorr_seen,
        cycle - start
        ));
  ecc_last_expect(0, TBL_GATE_ADMIN, marker, "list walk over the admin entry");
  passed = cycle;

  inject(INJECT_DOUBLE);
  gate_entry_write(LOG_LIST_GATE, LOG_DOUBLE_ENTRY, entry);
  inject(INJECT_SINGLE);
  gate_entry_write(LOG_LIST_GATE, LOG_SINGLE_ENTRY, entry);
  inject(0);
  simple_cmd(CMD_CHANGE, TBL_GATE_CFG, LOG_LIST_GATE, '0, 32, CERR_NONE);
  run_cycles(LOG_CHANGE_CYCLES);
  check(
      cycle - passed < 2 * GATES * GATE_LIST * 4, $sformatf(
      "change ended %0d cycles after the walk passed, longer than its shortest pass", cycle - passed
      ));

  table_read(TBL_GATE_OPER, LOG_LIST_GATE * GATE_LIST + LOG_DOUBLE_ENTRY, $bits(gate_entry_t),
             rdata);
  ecc_last_expect(1, TBL_GATE_OPER, LOG_LIST_GATE * GATE_LIST + LOG_DOUBLE_ENTRY,
                  "double-bit operational entry read");
  table_read(TBL_GATE_OPER, LOG_LIST_GATE * GATE_LIST + LOG_SINGLE_ENTRY, $bits(gate_entry_t),
             rdata);
  ecc_last_expect(0, TBL_GATE_OPER, LOG_LIST_GATE * GATE_LIST + LOG_SINGLE_ENTRY,
                  "single-bit operational entry read");
endtask

task automatic test_ecc_log();
  start_block();

  // Log-only and unused table codes take no command
  for (int code = TBL_GATE_WIN; code < 32; code++) begin
    if (code <= TBL_GATE_ENG || code > TBL_ENV_ST) begin
      simple_cmd(CMD_READ, table_e'(code), 0, '0, 32, CERR_TABLE);
    end
  end
  ecc_counts(corr_seen, uncorr_seen);
  count_bad.delete();
  log_meter(0);
  log_meter(1);
  for (int uncorr = 0; uncorr < 2; uncorr++) begin
    log_counter(TBL_FILTER_CNT, LOG_FILTER * 8 + FCNT_MATCH, uncorr);
    log_counter(TBL_METER_CNT, LOG_METER * 4 + COLOR_GREEN, uncorr);
    log_gate_cfg(uncorr);
  end
  log_gate_lists();
  $display("MEASURE %s cycles=%0d", test_name, cycle);
endtask
