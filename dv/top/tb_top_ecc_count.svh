// ECC ERROR COUNTING
// Rows at index 1000 and above, which the scrubber does not reach at the
// default period while the test runs, so that only the ops of the test
// read them. The expected counts follow from the rows poisoned and the rows
// each op reads: every frame reads its four way rows, its filter-index entry,
// its filter row and its meter configuration; the meter state and the two
// counter rows are read from the RAM by the first frame only, which writes
// them back with a valid code.
localparam int unsigned COUNT_FILTER = 1_001;  // filter and meter of the main stream
localparam int unsigned COUNT_IDX_FILTER = 1_002;  // filter of the stream with a bad index entry
localparam int unsigned COUNT_CFG_FILTER = 1_003;  // filter with a bad row
localparam int unsigned COUNT_ROUNDS = 3;
localparam int unsigned COUNT_ROUND_CYCLES = 200;
localparam int unsigned COUNT_MIN_RUN = 4;  // frames dispatched in consecutive cycles

typedef struct {
  bit          uncorr;
  table_e      tbl;
  int unsigned index;
} tb_bad_row_t;

tb_bad_row_t     count_bad       [$];
int unsigned     count_ids       [$];
int unsigned     count_main;
int unsigned     count_idx_bad;
int unsigned     count_cfg_bad;
meter_cfg_t      count_meter_cfg;

// Longest run of dispatches in consecutive cycles
longint unsigned count_clock;
longint unsigned count_disp_last;
int unsigned     count_run;
int unsigned     count_run_max;

always @(posedge clk) begin
  count_clock++;
  if (rst_int && disp_valid) begin
    count_run = (count_clock == count_disp_last + 1) ? count_run + 1 : 1;
    if (count_run > count_run_max) count_run_max = count_run;
    count_disp_last = count_clock;
  end
end

// STREAMS
function automatic logic [KEY_W-1:0] count_key(int unsigned id);
  return key_of(stream_desc(id, 0), 0);
endfunction

function automatic int unsigned count_way_index(int unsigned id, int unsigned w);
  return w * ROWS + model.sid.row_of(w, count_key(id));
endfunction

function automatic bit count_rows_far(int unsigned id, int unsigned ways);
  for (int w = 0; w < ways; w++) begin
    if (model.sid.row_of(w, count_key(id)) < 1_000) return 0;
  end
  return 1;
endfunction

// A plain stream whose rows in the first ways lie at row 1000 or above
// and which shares no row of any way with the streams taken before it
function automatic int unsigned count_stream(int unsigned first, int unsigned ways);
  int unsigned id;
  bit          clash;
  id = first;
  forever begin
    clash = 0;
    foreach (count_ids[i]) begin
      for (int w = 0; w < SID_WAYS; w++) begin
        if (count_way_index(id, w) == count_way_index(count_ids[i], w)) clash = 1;
      end
    end
    if (count_rows_far(id, ways) && !clash) begin
      count_ids.push_back(id);
      return id;
    end
    id++;
  end
endfunction

// ROW POISONING
// Rewrites the current contents of way rows with the code bits flipped
task automatic count_poison_ways(int unsigned id, logic [SID_WAYS-1:0] ways, logic [1:0] code);
  int unsigned  index;
  sid_way_row_t row;
  inject(code);
  for (int w = 0; w < SID_WAYS; w++) begin
    if (ways[w]) begin
      index = count_way_index(id, w);
      row   = model.sid.way_row[w][index%ROWS];
      table_write(TBL_SID_WAY, index, DATA_W'(row), $bits(sid_way_row_t));
    end
  end
  inject(0);
endtask

// Meter configuration and state rows through a commit, and both counter rows
// through a read-and-clear
task automatic count_poison_once(logic [1:0] code);
  logic [CNT_W-1:0] value;
  inject(code);
  meter_commit(COUNT_FILTER, count_meter_cfg, 1);
  counter_read(TBL_FILTER_CNT, COUNT_FILTER * 8 + FCNT_MATCH, 1, value);
  counter_read(TBL_METER_CNT, COUNT_FILTER * 4 + COLOR_GREEN, 1, value);
  inject(0);
endtask

task automatic count_bad_ways(int unsigned id, logic [SID_WAYS-1:0] ways, bit uncorr);
  for (int w = 0; w < SID_WAYS; w++) begin
    if (ways[w]) count_bad.push_back('{uncorr, TBL_SID_WAY, count_way_index(id, w)});
  end
endtask

// FRAMES
// One frame on every port per round. Port p of round r carries stream
// ids[(p + r) % size], so every stream of the list runs on every port kind.
task automatic count_frames(int unsigned ids[$], int unsigned rounds, output int unsigned sent[$]);
  int unsigned id;
  sent.delete();
  foreach (ids[i]) sent.push_back(0);
  for (int r = 0; r < rounds; r++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      id = (p + r) % ids.size();
      send(p, stream_desc(ids[id], 0), ptp_now(), 200);
      sent[id]++;
    end
    run_cycles(COUNT_ROUND_CYCLES);
  end
  drain();
endtask

task automatic count_frames_of(int unsigned id, int unsigned rounds, output int unsigned frames);
  int unsigned sent[$];
  count_frames('{id}, rounds, sent);
  frames = sent[0];
endtask

task automatic count_lookup(int unsigned id);
  cmd_err_e              err;
  logic     [DATA_W-1:0] rdata;
  host_cmd(CMD_LOOKUP, TBL_SID_WAY, 0, DATA_W'(stream_desc(id, 0)), DATA_WORDS, err, rdata);
  check(err == CERR_NONE, $sformatf("lookup of stream %0d answered %s", id, err.name()));
endtask

// CHECKS
// ECC_LAST must name one of the bad rows read since the list was started
task automatic count_last_expect(string what);
  logic [31:0] value;
  bit          found;
  reg_read(REG_ECC_LAST, value);
  if (value[31] || value[30]) ecc_cover.sample(table_e'(value[20:16]), value[31]);
  found = 0;
  foreach (count_bad[i]) begin
    if (value[31] == count_bad[i].uncorr && value[30] == !count_bad[i].uncorr &&
        value[20:16] == count_bad[i].tbl && value[15:0] == 16'(count_bad[i].index)) begin
      found = 1;
    end
  end
  check(found, $sformatf(
        "%s: ECC_LAST 0x%08h names none of the %0d bad rows read", what, value, count_bad.size()));
  count_bad.delete();
endtask

task automatic count_run_expect(string what);
  check(count_run_max >= COUNT_MIN_RUN, $sformatf(
        "%s: at most %0d frames dispatched in consecutive cycles, the test needs %0d",
        what,
        count_run_max,
        COUNT_MIN_RUN
        ));
  $display("MEASURE %s %s longest_dispatch_run=%0d", test_name, what, count_run_max);
  count_run_max = 0;
endtask

// TEST
task automatic test_ecc_count();
  filter_cfg_t main_cfg;
  int unsigned frames;
  int unsigned sent     [$];
  int unsigned pcp;
  start_block();
  count_ids.delete();
  count_meter_cfg = meter_cfg(MODE_MEF, 10 * GBPS, 20_000, 10 * GBPS, 20_000);
  main_cfg = filter_cfg(1_500, 0, -1, COUNT_FILTER);

  // One stream with a row in every way, two that share its traffic
  count_main = count_stream(3_000, SID_WAYS);
  ecc_stream_setup(count_main, COUNT_FILTER, COUNT_FILTER);
  meter_commit(COUNT_FILTER, count_meter_cfg, 1);
  count_idx_bad = count_stream(count_main + 1, 1);
  ecc_stream_setup(count_idx_bad, COUNT_IDX_FILTER, -1);
  count_cfg_bad = count_stream(count_idx_bad + 1, 1);
  ecc_stream_setup(count_cfg_bad, COUNT_CFG_FILTER, -1);
  pcp = stream_desc(count_main, 0).pcp;

  ecc_counts(corr_seen, uncorr_seen);
  ecc_expect(0, 0, "clean setup");
  count_frames('{count_main, count_idx_bad, count_cfg_bad}, 1, sent);
  ecc_expect(0, 0, "frames on clean rows");
  count_run_max = 0;

  // Single-bit errors in every table a frame reads, two of its way rows
  // among them. Frames close together make each table report next to the
  // others, the two filter tables and the two meter and counter tables in
  // one cycle.
  count_poison_ways(count_main, 4'b0011, INJECT_SINGLE);
  inject(INJECT_SINGLE);
  filter_idx_write(count_main, pcp, COUNT_FILTER);
  filter_write(COUNT_FILTER, main_cfg);
  inject(0);
  ecc_expect(0, 0, "writes of the bad rows");
  for (int round = 0; round < COUNT_ROUNDS; round++) begin
    // From the second round on the commit meets a bad configuration row,
    // which it may read, so the counts are taken afresh.
    count_poison_once(INJECT_SINGLE);
    if (round == 0) ecc_expect(0, 0, "commit and read-and-clear of clean rows");
    else ecc_counts(corr_seen, uncorr_seen);
    count_frames_of(count_main, 1, frames);
    ecc_expect(frames * 5 + 3, 0, $sformatf("single-bit errors in every table, round %0d", round));
  end
  count_bad_ways(count_main, 4'b0011, 0);
  count_bad.push_back('{0, TBL_FILTER_IDX, count_main * NUM_PRIOS + pcp});
  count_bad.push_back('{0, TBL_FILTER, COUNT_FILTER});
  count_bad.push_back('{0, TBL_METER_CFG, COUNT_FILTER});
  count_bad.push_back('{0, TBL_METER_ST, COUNT_FILTER});
  count_bad.push_back('{0, TBL_FILTER_CNT, COUNT_FILTER * 8});
  count_bad.push_back('{0, TBL_METER_CNT, COUNT_FILTER * 4});
  count_last_expect("single-bit errors in every table");
  count_run_expect("every table");

  // Clean rows again. A commit over a bad configuration row may read it, so
  // the counts are taken afresh.
  count_poison_ways(count_main, 4'b0011, 2'b00);
  filter_idx_write(count_main, pcp, COUNT_FILTER);
  filter_write(COUNT_FILTER, main_cfg);
  meter_commit(COUNT_FILTER, count_meter_cfg, 1);
  ecc_counts(corr_seen, uncorr_seen);
  count_frames_of(count_main, 1, frames);
  ecc_expect(0, 0, "rows rewritten");

  // Four bad ways, single-bit: frames and a host lookup
  count_poison_ways(count_main, 4'b1111, INJECT_SINGLE);
  count_frames_of(count_main, 2, frames);
  count_lookup(count_main);
  ecc_expect(frames * 4 + 4, 0, "four way rows with single-bit errors");
  count_bad_ways(count_main, 4'b1111, 0);
  count_last_expect("four way rows with single-bit errors");

  // Four bad ways, double-bit: frames are dropped after identification
  count_poison_ways(count_main, 4'b1111, INJECT_DOUBLE);
  count_frames_of(count_main, 2, frames);
  count_lookup(count_main);
  ecc_expect(0, frames * 4 + 4, "four way rows with double-bit errors");
  count_bad_ways(count_main, 4'b1111, 1);
  count_last_expect("four way rows with double-bit errors");

  // Two bad ways, double-bit
  count_poison_ways(count_main, 4'b0011, 2'b00);
  count_frames_of(count_main, 2, frames);
  count_lookup(count_main);
  ecc_expect(0, frames * 2 + 2, "two way rows with double-bit errors");
  count_bad_ways(count_main, 4'b1100, 1);
  count_last_expect("two way rows with double-bit errors");
  count_poison_ways(count_main, 4'b1100, 2'b00);
  count_frames_of(count_main, 1, frames);
  ecc_expect(0, 0, "way rows rewritten");

  // Double-bit errors in both filter tables, on two streams whose frames
  // are interleaved with those of the main stream, which still has single-bit
  // errors in two way rows, its meter and its counters.
  count_poison_ways(count_main, 4'b0011, INJECT_SINGLE);
  inject(INJECT_DOUBLE);
  filter_idx_write(count_idx_bad, stream_desc(count_idx_bad, 0).pcp, COUNT_IDX_FILTER);
  filter_write(COUNT_CFG_FILTER, filter_cfg(1_500, 0, -1, -1));
  inject(0);
  count_poison_once(INJECT_SINGLE);
  ecc_expect(0, 0, "writes of the bad rows");
  count_frames('{count_main, count_idx_bad, count_cfg_bad}, COUNT_ROUNDS, sent);
  ecc_expect(sent[0] * 3 + 3, sent[1] + sent[2], "double-bit errors in both filter tables");
  count_bad_ways(count_main, 4'b0011, 0);
  count_bad.push_back('{0, TBL_METER_CFG, COUNT_FILTER});
  count_bad.push_back('{0, TBL_METER_ST, COUNT_FILTER});
  count_bad.push_back('{0, TBL_FILTER_CNT, COUNT_FILTER * 8});
  count_bad.push_back('{0, TBL_METER_CNT, COUNT_FILTER * 4});
  count_bad.push_back('{1, TBL_FILTER_IDX,
                      count_idx_bad * NUM_PRIOS + stream_desc(count_idx_bad, 0).pcp});
  count_bad.push_back('{1, TBL_FILTER, COUNT_CFG_FILTER});
  count_last_expect("double-bit errors in both filter tables");
  count_run_expect("filter tables");

  // Every row clean, counters and meter state as the model has them
  count_poison_ways(count_main, 4'b0011, 2'b00);
  filter_idx_write(count_idx_bad, stream_desc(count_idx_bad, 0).pcp, COUNT_IDX_FILTER);
  filter_write(COUNT_CFG_FILTER, filter_cfg(1_500, 0, -1, -1));
  meter_commit(COUNT_FILTER, count_meter_cfg, 1);
  ecc_counts(corr_seen, uncorr_seen);
  count_frames('{count_main, count_idx_bad, count_cfg_bad}, 1, sent);
  ecc_expect(0, 0, "every row rewritten");
  for (int c = 0; c < NUM_FILTER_CNT; c++) begin
    counter_check(TBL_FILTER_CNT, COUNT_FILTER * 8 + c);
    counter_check(TBL_FILTER_CNT, COUNT_CFG_FILTER * 8 + c);
  end
  for (int c = 0; c < NUM_METER_CNT; c++) counter_check(TBL_METER_CNT, COUNT_FILTER * 4 + c);
  meter_state_check(COUNT_FILTER);
  $display("MEASURE %s cycles=%0d", test_name, cycle);
endtask
