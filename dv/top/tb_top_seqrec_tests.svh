// SEQUENCE RECOVERY TESTS
task automatic seq_test(string name);
  // verilog_format: off
  case (name)
    `ifdef TB_TEST_seq_commands
    "seq_commands":  fork test_seq_commands(); join
    `endif
    `ifdef TB_TEST_seq_dual_path
    "seq_dual_path": fork test_seq_paths(SEQ_ALG_VECTOR); join
    `endif
    `ifdef TB_TEST_seq_match
    "seq_match":     fork test_seq_paths(SEQ_ALG_MATCH); join
    `endif
    `ifdef TB_TEST_seq_tagless
    "seq_tagless":   fork test_seq_tagless(); join
    `endif
    `ifdef TB_TEST_seq_psfp_drop
    "seq_psfp_drop": fork test_seq_psfp_drop(); join
    `endif
    `ifdef TB_TEST_line_rate_seq
    "line_rate_seq": fork test_line_rate_seq(); join
    `endif
    default:         seq_test2(name);
  endcase
  // verilog_format: on
endtask

// COMMANDS AND REGISTERS
// Static errors of the recovery tables, read-back of written rows, and the
// tick registers
task automatic test_seq_commands();
  seq_cfg_t              c;
  seq_cfg_t              good;
  logic     [DATA_W-1:0] rdata;
  logic     [      31:0] value;
  start_block();

  // Table, op and index
  simple_cmd(CMD_READ, table_e'(TBL_ENV_ST + 1), 0, '0, 32, CERR_TABLE);
  simple_cmd(CMD_READ, table_e'(5'd31), 0, '0, 32, CERR_TABLE);
  simple_cmd(CMD_COMMIT, TBL_SEQ_MAP, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_CLEAR, TBL_SEQ_CFG, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_RESET, TBL_SEQ_CFG, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_WRITE, TBL_SEQ_ST, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_READ_CLEAR, TBL_SEQ_ST, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_CLEAR, TBL_SEQ_CNT, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_RESET, TBL_SEQ_MAP, 0, '0, 32, CERR_OP);
  simple_cmd(CMD_READ, TBL_SEQ_MAP, STREAMS, '0, 32, CERR_INDEX);
  simple_cmd(CMD_READ, TBL_SEQ_CFG, SEQ_FUNCS, '0, 32, CERR_INDEX);
  simple_cmd(CMD_RESET, TBL_SEQ_ST, SEQ_FUNCS, '0, 32, CERR_INDEX);
  simple_cmd(CMD_READ, TBL_SEQ_CNT, SEQ_FUNCS * NUM_SEQ_CNT, '0, 64, CERR_INDEX);

  // Configuration ranges, refused writes leave the row
  good = seq_cfg(SEQ_ALG_VECTOR, 16, 1, 5_000);
  seq_cfg_write(3, good);
  c = good;
  c.hist_len = 1;
  seq_cfg_write(3, c, CERR_RANGE);
  c.hist_len = 33;
  seq_cfg_write(3, c, CERR_RANGE);
  c = good;
  c.reset_ticks = SEQ_PERIOD_MIN - 1;
  seq_cfg_write(3, c, CERR_RANGE);
  c = seq_latent(good, 1, 10, 2_000, 2_000);
  seq_cfg_write(3, c, CERR_RANGE);
  c = seq_latent(good, 0, 10, 2_000, 2_000);
  seq_cfg_write(3, c, CERR_RANGE);
  c = seq_latent(good, 2, 10, SEQ_PERIOD_MIN - 1, 2_000);
  seq_cfg_write(3, c, CERR_RANGE);
  c = seq_latent(good, 2, 10, 2_000, SEQ_PERIOD_MIN - 1);
  seq_cfg_write(3, c, CERR_RANGE);
  table_read(TBL_SEQ_CFG, 3, $bits(seq_cfg_t), rdata);
  check(seq_cfg_t'(rdata[$bits(seq_cfg_t)-1:0]) == good, "refused write changed the configuration");

  // Range extremes, latent fields free while lat_en is clear
  c = seq_cfg(SEQ_ALG_MATCH, 2, 0, SEQ_PERIOD_MIN);
  c.lat_paths = 1;
  c.lat_test_ticks = 5;
  seq_cfg_write(4, c);
  c = seq_cfg(SEQ_ALG_VECTOR, 32, 0, (1 << SEQ_PERIOD_W) - 1);
  c = seq_latent(c, 15, 32'hFFFF_FFFF, SEQ_PERIOD_MIN, (1 << SEQ_PERIOD_W) - 1);
  seq_cfg_write(5, c);
  table_read(TBL_SEQ_CFG, 5, $bits(seq_cfg_t), rdata);
  seq_map_write(17, 5);
  seq_map_write(STREAMS - 1, SEQ_FUNCS - 1);
  seq_map_write(18, 3, 0);
  table_read(TBL_SEQ_MAP, 17, $bits(seq_map_t), rdata);
  table_read(TBL_SEQ_MAP, STREAMS - 1, $bits(seq_map_t), rdata);
  table_read(TBL_SEQ_MAP, 18, $bits(seq_map_t), rdata);

  // State after initialization and after the configuration writes, counters
  for (int f = 0; f < 6; f++) seq_function_check(f);
  seq_function_check(SEQ_FUNCS - 1);
  seq_reset(5);
  seq_flag_clear(5);
  seq_state_check(5);

  // Tick count at the default, then at a slower and a too-fast setting
  for (int i = 0; i < 4; i++) begin
    reg_read(REG_SEQ_TICK_COUNT, value);
    run_cycles($urandom_range(50, 400));
  end
  reg_expect(REG_SEQ_TICK, 32'(TICK_DIV_MIN), "SEQ_TICK at reset");
  seq_tick_write(16'd300);
  reg_expect(REG_SEQ_TICK, 32'd300, "SEQ_TICK written");
  for (int i = 0; i < 4; i++) begin
    reg_read(REG_SEQ_TICK_COUNT, value);
    run_cycles($urandom_range(50, 900));
  end
  seq_tick_write(16'd3);
  reg_expect(REG_SEQ_TICK, 32'(TICK_DIV_MIN), "SEQ_TICK written below the minimum");
  for (int i = 0; i < 4; i++) begin
    reg_read(REG_SEQ_TICK_COUNT, value);
    run_cycles($urandom_range(50, 400));
  end
  seq_tick_write(TICK_DIV_MIN);
  reg_read(REG_SEQ_TICK_COUNT, value);
  $display("MEASURE %s tick_count=%0d", test_name, value);
endtask

// PATHS
// Every function gets the copies of one stream over two or three paths, each
// path a handle of its own on its own port. Path lists lose numbers at
// random and swap neighbours, the paths drift up to three numbers apart and
// the numbers cross the wrap from 65535 to 0. Rogue numbers, a reset and a
// change of history length fall in mid-stream, and the host reads states
// and counters while the frames run.
localparam int unsigned PATH_FUNCS = 8;
localparam int unsigned PATH_MAX = 3 * PATH_FUNCS;
localparam int unsigned PATH_NUMBERS = 600;
localparam int unsigned PATH_ROUND_CYCLES = 110;
localparam int unsigned PATH_FIRST_HANDLE = 200;
localparam int unsigned PATH_RESET_FUNC = 7;
localparam int unsigned PATH_LOSS_PERCENT = 7;

int unsigned path_count;
int unsigned path_of_func[PATH_FUNCS];
int unsigned path_func[PATH_MAX];
int unsigned path_handle[PATH_MAX];
int unsigned path_port[PATH_MAX];
int unsigned path_len[PATH_MAX];
int unsigned path_next[PATH_MAX];
int unsigned path_delay[PATH_MAX];
int unsigned path_target[PATH_MAX];
longint unsigned path_lag[PATH_MAX];
logic [SEQ_NUM_W-1:0] path_list[PATH_MAX][PATH_NUMBERS];
int unsigned path_hist_len[PATH_FUNCS];
int unsigned seq_round;
bit seq_host_run;

function automatic int unsigned path_hist_start(int unsigned f);
  /*verilator no_inline_task*/
  int unsigned lengths[PATH_FUNCS] = '{4, 8, 16, 32, 6, 12, 24, 32};
  return lengths[f];
endfunction

// The numbers of one path: loss, then swaps of neighbours one and two apart
function automatic void path_fill(int unsigned j, logic [SEQ_NUM_W-1:0] first,
                                  int unsigned numbers);
  logic        [SEQ_NUM_W-1:0] n;
  logic        [SEQ_NUM_W-1:0] keep;
  int unsigned                 len;
  int unsigned                 d;
  len = 0;
  for (int i = 0; i < numbers; i++) begin
    n = first + SEQ_NUM_W'(i);
    if ($urandom_range(99) >= PATH_LOSS_PERCENT) begin
      path_list[j][len] = n;
      len++;
    end
  end
  for (int i = 0; i + 2 < len; i++) begin
    d = $urandom_range(99) < 8 ? 1 : $urandom_range(99) < 4 ? 2 : 0;
    if (d != 0) begin
      keep = path_list[j][i];
      path_list[j][i] = path_list[j][i+d];
      path_list[j][i+d] = keep;
    end
  end
  path_len[j] = len;
  path_next[j] = 0;
  path_delay[j] = 0;
  path_target[j] = 0;
  path_lag[j] = $urandom_range(600);
endfunction

task automatic path_add(int unsigned f, int unsigned port, int unsigned kind, bit filtered,
                        filter_cfg_t fcfg, logic [SEQ_NUM_W-1:0] first);
  int unsigned j;
  j = path_count;
  path_count++;
  path_func[j]   = f;
  path_handle[j] = PATH_FIRST_HANDLE + 4 * f + path_of_func[f];
  path_of_func[f]++;
  path_port[j] = port;
  seq_stream(path_handle[j], kind, filtered, fcfg, f);
  path_fill(j, first, PATH_NUMBERS);
endtask

// One frame of path j: its next number, or a rogue one far from it
task automatic path_send(int unsigned j, bit rogue);
  logic        [SEQ_NUM_W-1:0] n;
  int unsigned                 step;
  int unsigned                 last;
  step = $urandom_range(100);
  if (step < 50 && path_lag[j] < 50) path_lag[j] = 0;
  else if (step < 50) path_lag[j] -= 50;
  else if (path_lag[j] < 1_200) path_lag[j] += 50;
  if (rogue) begin
    last = path_next[j] < path_len[j] ? path_next[j] : path_len[j] - 1;
    n = path_list[j][last];
    if ($urandom_range(1)) n += SEQ_NUM_W'($urandom_range(100, 20_000));
    else n -= SEQ_NUM_W'($urandom_range(100, 20_000));
  end else begin
    n = path_list[j][path_next[j]];
    path_next[j]++;
  end
  send(path_port[j], seq_desc(path_handle[j], 1, n), ptp_now(), path_lag[j]);
endtask

task automatic paths_traffic(int unsigned rounds);
  int unsigned sends;
  bit          busy;
  for (seq_round = 0; seq_round < rounds; seq_round++) begin
    busy = 0;
    for (int j = 0; j < path_count; j++) begin
      if (seq_round % 40 == 0) path_target[j] = $urandom_range(3);
      sends = 1;
      if (path_delay[j] < path_target[j]) begin
        sends = 0;
        path_delay[j]++;
      end else if (path_delay[j] > path_target[j]) begin
        sends = 2;
        path_delay[j]--;
      end
      for (int k = 0; k < sends && path_next[j] < path_len[j]; k++) path_send(j, 0);
      if (path_func[j] != PATH_RESET_FUNC && $urandom_range(59) == 0) path_send(j, 1);
      busy |= path_next[j] < path_len[j];
    end
    run_cycles(PATH_ROUND_CYCLES);
    if (!busy) break;
  end
endtask

// Host work while the frames run, at fixed rounds
task automatic paths_host(seq_alg_e alg, int unsigned rounds);
  logic        [CNT_W-1:0] value;
  int unsigned             f;
  int unsigned             next_read;
  bit                      reset_done;
  bit                      change_done;
  bit                      clear_done;
  next_read   = 10;
  reset_done  = 0;
  change_done = 0;
  clear_done  = 0;
  while (seq_host_run) begin
    @(posedge clk);
    if (seq_round >= next_read) begin
      f = $urandom_range(PATH_FUNCS - 1);
      seq_state_check(f);
      seq_counter_read(f, seq_cnt_e'($urandom_range(NUM_SEQ_CNT - 1)), 0, value);
      next_read += 25;
    end
    if (!reset_done && seq_round >= rounds / 3) begin
      seq_reset(PATH_RESET_FUNC);
      reset_done = 1;
    end
    if (!change_done && seq_round >= rounds / 2) begin
      // Shorter, longer and much shorter histories
      path_hist_len[0] = 16;
      path_hist_len[1] = 3;
      path_hist_len[3] = 12;
      for (int g = 0; g < 4; g++) begin
        if (g != 2) seq_cfg_write(g, seq_cfg(alg, path_hist_len[g], 0, 100_000));
      end
      change_done = 1;
    end
    if (!clear_done && seq_round >= 2 * rounds / 3) begin
      for (int k = 0; k < NUM_SEQ_CNT; k++) seq_counter_read(2, seq_cnt_e'(k), 1, value);
      clear_done = 1;
    end
  end
endtask

task automatic test_seq_paths(seq_alg_e alg);
  int unsigned                 rounds;
  logic        [SEQ_NUM_W-1:0] first;
  filter_cfg_t                 none;
  int unsigned                 filters[$];
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = PATH_NUMBERS + 40;
  start_block();
  path_count = 0;
  foreach (path_of_func[f]) path_of_func[f] = 0;
  none = filter_cfg(0, 0, -1, -1);

  // Path A on a fast port through a metered filter, path B on a slow port
  // with no filter, path C on another fast port through a filter without a
  // meter on every third function
  for (int f = 0; f < PATH_FUNCS; f++) begin
    path_hist_len[f] = path_hist_start(f);
    seq_cfg_write(f, seq_cfg(alg, path_hist_len[f], 0, 100_000));
    first = SEQ_NUM_W'(65_535 - 150 + 7 * f);
    meter_commit(f, meter_cfg(MODE_MEF, 10 * GBPS, 100_000, 10 * GBPS, 100_000), 1);
    path_add(f, f % FAST_PORTS, f % 3, 1, filter_cfg(0, 0, -1, f), first);
    filters.push_back(path_handle[path_count-1]);
    path_add(f, FAST_PORTS + f, (f + 1) % 3, 0, none, first);
    if (f % 3 == 2) begin
      path_add(f, (f + 1) % FAST_PORTS, 1, 1, none, first);
      filters.push_back(path_handle[path_count-1]);
    end
  end

  seq_host_run = 1;
  fork
    begin
      paths_traffic(rounds);
      drain();
      seq_host_run = 0;
    end
    paths_host(alg, rounds);
  join

  // Every counter and state, then the filters and meters
  drain();
  for (int f = 0; f < PATH_FUNCS; f++) seq_function_check(f);
  foreach (filters[i]) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, filters[i] * 8 + c);
  end
  for (int m = 0; m < PATH_FUNCS; m++) begin
    for (int c = 0; c < NUM_METER_CNT; c++) counter_check(TBL_METER_CNT, m * 4 + c);
    meter_state_check(m);
  end

  seq_report();
  seq_require(hm_ref_seqrec::OUT_FIRST, "first frame");
  seq_require(hm_ref_seqrec::OUT_IN_ORDER, "frame in order");
  seq_require(hm_ref_seqrec::OUT_AHEAD, "frame ahead of a gap");
  seq_require(hm_ref_seqrec::OUT_LATE, "late frame accepted");
  seq_require(hm_ref_seqrec::OUT_DUPLICATE, "duplicate");
  seq_require(hm_ref_seqrec::OUT_WRAP, "frame across the wrap");
  if (alg == SEQ_ALG_VECTOR) begin
    seq_require(hm_ref_seqrec::OUT_ROGUE, "rogue frame");
    seq_require(hm_ref_seqrec::OUT_LOST, "lost number");
  end
  check(model.seq.outcomes[hm_ref_seqrec::OUT_FIRST] > PATH_FUNCS,
        "no function accepted a first frame after its reset");
  check(seq_back_to_back > 0, "no two frames of one function dispatched in consecutive cycles");
  check(seq_two_apart > 0, "no two frames of one function dispatched two cycles apart");
endtask

// TAGLESS FRAMES
// Functions 0 and 1 take tagless frames and functions 2 and 3 drop them,
// until functions 1 and 3 swap halfway. Each function has a fast and a slow
// path.
// Stream 340 has no map row, so its frames pass without recovery whatever
// they carry.
localparam int unsigned TAGLESS_FUNCS = 4;
localparam int unsigned TAGLESS_HANDLE = 300;
localparam int unsigned TAGLESS_UNMAPPED = 340;
localparam int unsigned TAGLESS_ROUNDS = 300;

int unsigned tagless_unmapped;
bit tagless_watch;

task automatic tagless_monitor();
  tagless_watch = 1;
  while (tagless_watch) begin
    @(posedge clk);
    if (res_valid && rst_int && res_handle_valid && res_handle == TAGLESS_UNMAPPED) begin
      tagless_unmapped += res_pass && !res_recovered;
    end
  end
endtask

task automatic test_seq_tagless();
  logic        [SEQ_NUM_W-1:0] n;
  bit                          numbered;
  int unsigned                 h;
  int unsigned                 sent_tagless;
  start_block();
  tagless_unmapped = 0;
  for (int f = 0; f < TAGLESS_FUNCS; f++) begin
    seq_cfg_write(f, seq_cfg(seq_alg_e'(f % 2), 8 + 4 * f, f < 2, 50_000));
    seq_stream(TAGLESS_HANDLE + 2 * f, 1, f % 2, filter_cfg(0, 0, -1, -1), f);
    seq_stream(TAGLESS_HANDLE + 2 * f + 1, 2, 0, filter_cfg(0, 0, -1, -1), f);
  end
  seq_stream(TAGLESS_UNMAPPED, 1, 0, filter_cfg(0, 0, -1, -1), 0);
  seq_map_write(TAGLESS_UNMAPPED, 0, 0);
  fork
    tagless_monitor();
  join_none

  sent_tagless = 0;
  n = 16'hFF00;
  for (int r = 0; r < TAGLESS_ROUNDS; r++) begin
    if (r == TAGLESS_ROUNDS / 2) begin
      seq_cfg_write(1, seq_cfg(SEQ_ALG_MATCH, 12, 0, 50_000));
      seq_cfg_write(3, seq_cfg(SEQ_ALG_MATCH, 20, 1, 50_000));
    end
    for (int f = 0; f < TAGLESS_FUNCS; f++) begin
      numbered = $urandom_range(9) >= 3;
      sent_tagless += !numbered;
      for (int path = 0; path < 2; path++) begin
        h = TAGLESS_HANDLE + 2 * f + path;
        send(path == 0 ? f : FAST_PORTS + 2 * f + r % 2, seq_desc(h, numbered, n), ptp_now(),
             $urandom_range(500));
      end
    end
    send(FAST_PORTS + r % 8, seq_desc(TAGLESS_UNMAPPED, r % 2, n), ptp_now(), 100);
    n++;
    run_cycles(90);
  end
  drain();
  tagless_watch = 0;
  for (int f = 0; f < TAGLESS_FUNCS; f++) seq_function_check(f);

  seq_report();
  $display("MEASURE %s tagless_sent=%0d passed_slow=%0d passed_fast=%0d", test_name, sent_tagless,
           seq_seen_tagless_pass[0], seq_seen_tagless_pass[1]);
  $display(
      "MEASURE %s tagless_dropped_slow=%0d dropped_fast=%0d recovered=%0d unmapped_passed=%0d",
      test_name, seq_seen_drop[2][0], seq_seen_drop[2][1], seq_seen_recovered, tagless_unmapped);
  seq_require(hm_ref_seqrec::OUT_TAGLESS_PASS, "tagless frame passed");
  seq_require(hm_ref_seqrec::OUT_TAGLESS_DROP, "tagless frame dropped");
  seq_require(hm_ref_seqrec::OUT_DUPLICATE, "duplicate");
  check(seq_seen_tagless_pass[0] > 0 && seq_seen_tagless_pass[1] > 0,
        "no tagless frame passed on a slow and on a fast port");
  check(seq_seen_tagless_recovered == 0, $sformatf(
        "%0d passed tagless frames came out recovered", seq_seen_tagless_recovered));
  check(seq_seen_drop[2][0] > 0 && seq_seen_drop[2][1] > 0,
        "no REASON_TAGLESS on a slow and on a fast port");
  check(seq_seen_recovered > 0, "no recovered frame");
  check(tagless_unmapped == TAGLESS_ROUNDS, $sformatf(
        "%0d of %0d frames of the unmapped stream passed without recovery",
        tagless_unmapped,
        TAGLESS_ROUNDS
        ));
endtask

// COPIES DROPPED BEFORE RECOVERY
// Function 0 has path A through gate 0 and function 1 path A through meter 2,
// which colors every frame red. Path B of each passes. A copy dropped by the
// gate or the meter must leave the function alone, so the B copy of the same
// number is accepted whether it comes first or second. For some rounds the
// gate is opened, and the later copy of those numbers is a duplicate.
localparam int unsigned DROP_ROUNDS = 160;

task automatic test_seq_psfp_drop();
  gate_cfg_t                   gcfg;
  logic        [SEQ_NUM_W-1:0] n;
  logic        [    CNT_W-1:0] value;
  bit                          open;
  bit                          b_first;
  int unsigned                 open_rounds;
  start_block();
  seq_cfg_write(0, seq_cfg(SEQ_ALG_VECTOR, 16, 0, 80_000));
  seq_cfg_write(1, seq_cfg(SEQ_ALG_VECTOR, 16, 0, 80_000));
  seq_stream(0, 1, 1, filter_cfg(0, 0, 0, -1), 0);
  seq_stream(1, 1, 1, filter_cfg(0, 0, -1, -1), 0);
  seq_stream(2, 2, 1, filter_cfg(0, 0, -1, 2), 1);
  seq_stream(3, 2, 0, filter_cfg(0, 0, -1, -1), 1);
  meter_commit(2, meter_cfg(MODE_RFC2698, 1_000, 1, 1_000, 1), 1);
  gcfg = '0;
  gcfg.admin_state = 0;
  gcfg.list_len = 1;
  gcfg.cycle_time = 16_000;
  gate_cfg_write(0, gcfg);

  open_rounds = 0;
  open = 0;
  n = 16'hFFF0;
  for (int r = 0; r < DROP_ROUNDS; r++) begin
    if (r == DROP_ROUNDS / 2 || r == 3 * DROP_ROUNDS / 4) begin
      drain();
      open = !open;
      gcfg.admin_state = open;
      gate_cfg_write(0, gcfg);
    end
    b_first = r % 2;
    for (int f = 0; f < 2; f++) begin
      if (b_first) send(4 + f, seq_desc(2 * f + 1, 1, n), ptp_now(), 0);
      send(f, seq_desc(2 * f, 1, n), ptp_now(), b_first ? 900 : 0);
      if (!b_first) send(4 + f, seq_desc(2 * f + 1, 1, n), ptp_now(), 900);
    end
    if (open) begin
      open_rounds++;
    end
    n++;
    run_cycles(120);
  end
  drain();

  // Counts from the stimulus: every number is accepted once per function
  seq_counter_read(0, SCNT_PASSED, 0, value);
  check(value == DROP_ROUNDS, $sformatf(
        "gate function passed %0d, sent %0d numbers", value, DROP_ROUNDS));
  seq_counter_read(0, SCNT_DISCARDED, 0, value);
  check(value == open_rounds, $sformatf(
        "gate function discarded %0d, expected %0d", value, open_rounds));
  seq_counter_read(1, SCNT_PASSED, 0, value);
  check(value == DROP_ROUNDS, $sformatf(
        "meter function passed %0d, sent %0d numbers", value, DROP_ROUNDS));
  seq_counter_read(1, SCNT_DISCARDED, 0, value);
  check(value == 0, $sformatf("meter function discarded %0d", value));
  for (int f = 0; f < 2; f++) seq_function_check(f);
  for (int s = 0; s < 3; s++) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, s * 8 + c);
  end
  for (int c = 0; c < NUM_METER_CNT; c++) counter_check(TBL_METER_CNT, 2 * 4 + c);
  seq_report();
  $display("MEASURE %s rounds=%0d gate_open_rounds=%0d", test_name, DROP_ROUNDS, open_rounds);
endtask

// LINE RATE WITH RECOVERY
// The line-rate shape with every frame numbered: ports 2k and 2k+1 carry the
// copies of the same two streams under handles of their own, each stream on
// a function of its own, while the host writes map and configuration rows
// of the functions in use back to back, with state and counter reads among
// them. Odd functions use match recovery.
localparam int unsigned LRS_STREAMS = 2 * NUM_PORTS;
localparam int unsigned LRS_FUNCS = NUM_PORTS;

function automatic int unsigned lrs_func(int unsigned s);
  /*verilator no_inline_task*/
  return 2 * (s / 4) + s % 2;
endfunction

task automatic test_line_rate_seq();
  int unsigned             cycles;
  bit                      host_run;
  int unsigned             offered;
  int unsigned             lost;
  logic        [CNT_W-1:0] value;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100_000;
  start_block();
  for (int f = 0; f < LRS_FUNCS; f++) begin
    seq_cfg_write(f, seq_cfg(seq_alg_e'(f % 2), 32, 0, 100_000));
  end
  for (int s = 0; s < LRS_STREAMS; s++) begin
    stream_setup(s, 1 + (s / 2) % 2, filter_cfg(0, 0, -1, s));
    meter_commit(s, meter_cfg(MODE_RFC2698, 5 * GBPS, 20_000, 10 * GBPS, 40_000), 1);
    seq_map_write(s, lrs_func(s));
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    ports[p].round_robin = 1;
    ports[p].seq_on = 1;
    ports[p].lag_max_ns = 300;
    ports[p].seq_next.delete();
    for (int i = 0; i < 2; i++) ports[p].seq_next.push_back(16'(65_535 - 300));
    traffic_on(p, 2 * p, 2, 1 + p % 2, MIN_FRAME, MIN_FRAME, 0);
  end
  run_cycles(2_000);
  window_start();
  host_run = 1;
  fork
    begin
      int unsigned step;
      int unsigned s;
      filter_idx_t entry;
      step = 0;
      while (host_run) begin
        s = step % LRS_STREAMS;
        case (step % 5)
          0: seq_map_write(s, lrs_func(s));
          1: seq_cfg_write(lrs_func(s), seq_cfg(seq_alg_e'(lrs_func(s) % 2), 32, 0, 100_000));
          2: begin
            entry.valid = 1;
            entry.filter_id = FILTER_W'(FILTERS - 1 - step % 16);
            table_write(TBL_FILTER_IDX, (100 + step % 900) * NUM_PRIOS + step % NUM_PRIOS,
                        DATA_W'(entry), $bits(filter_idx_t));
          end
          3: seq_state_check(lrs_func(s));
          default: seq_counter_read(lrs_func(s), seq_cnt_e'(step % NUM_SEQ_CNT), 0, value);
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
  check_all_counters(LRS_STREAMS, LRS_STREAMS);
  for (int f = 0; f < LRS_FUNCS; f++) seq_function_check(f);
  seq_report();
  seq_require(hm_ref_seqrec::OUT_DUPLICATE, "duplicate");
  seq_require(hm_ref_seqrec::OUT_WRAP, "frame across the wrap");
  check(seq_back_to_back > 0, "no two frames of one function dispatched in consecutive cycles");
endtask
