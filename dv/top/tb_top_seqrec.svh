// SEQUENCE RECOVERY: TICKS, HOST HELPERS AND CHECKS

// TICK MODEL
// The monitor steps the block's prescaler and tick count in every cycle it
// samples, so seq_tick is the count of the sampled cycle while its ops are
// applied to the model. A SEQ_TICK write is in force from the cycle before
// its BVALID, so the monitor redoes the last prescaler step with the new
// value when it sees the response.
localparam int unsigned TICK_RING = 16;

logic [TICK_DIV_W-1:0] seq_tick_reg;
logic [TICK_DIV_W-1:0] seq_presc;
logic [TICK_DIV_W-1:0] seq_presc_last;
logic [TICK_W-1:0] seq_tick;
logic [TICK_W-1:0] seq_tick_last;
bit seq_step_valid;
logic [TICK_W-1:0] seq_tick_ring[TICK_RING];
longint unsigned seq_samples;
realtime seq_sample_time;

function automatic void seq_tick_record();
  seq_tick_ring[seq_samples%TICK_RING] = seq_tick;
  seq_samples++;
  seq_sample_time = $realtime;
endfunction

// In a reset cycle: the first cycle after it starts from zero
function automatic void seq_tick_reset();
  seq_tick_record();
  seq_presc = '0;
  seq_tick = '0;
  seq_tick_reg = TICK_DIV_MIN;
  seq_step_valid = 0;
endfunction

function automatic void seq_tick_begin();
  seq_tick_record();
endfunction

function automatic void seq_tick_end();
  seq_presc_last = seq_presc;
  seq_tick_last = seq_tick;
  seq_step_valid = 1;
  seq_tick_step();
endfunction

function automatic void seq_tick_step();
  if (seq_presc >= seq_tick_reg) begin
    seq_presc = '0;
    seq_tick++;
  end else begin
    seq_presc++;
  end
endfunction

// BVALID of a SEQ_TICK write in the sampled cycle, before seq_tick_begin.
// A value below the minimum is taken as the minimum and reads back so.
function automatic void seq_tick_written(logic [TICK_DIV_W-1:0] value);
  seq_tick_reg = value < TICK_DIV_MIN ? TICK_DIV_MIN : value;
  if (seq_step_valid) begin
    seq_presc = seq_presc_last;
    seq_tick  = seq_tick_last;
    seq_tick_step();
  end
endfunction

// A read samples the count two cycles before RVALID. In the time step of the
// RVALID edge the monitor may or may not have sampled that cycle yet.
function automatic logic [TICK_W-1:0] seq_tick_read_expect();
  longint unsigned back;
  back = seq_sample_time == $realtime ? 3 : 2;
  return seq_tick_ring[(seq_samples-back)%TICK_RING];
endfunction

initial begin
  seq_samples = 0;
  seq_sample_time = 0;
  seq_tick = '0;
  seq_presc = '0;
  seq_presc_last = '0;
  seq_tick_last = '0;
  seq_step_valid = 0;
  seq_tick_reg = TICK_DIV_MIN;
end

// DISPATCH WATCH
// Frames that reached the same function one and two cycles apart, and the
// sweep visits of the functions
longint unsigned seq_func_cycle[int unsigned];
logic [TICK_W-1:0] seq_func_tick[int unsigned];  // tick of the last frame that reached it
int unsigned seq_back_to_back;
int unsigned seq_two_apart;
longint unsigned seq_visits;
int unsigned seq_visit_count[int unsigned];
logic [TICK_W-1:0] seq_visit_tick[int unsigned];
int unsigned seq_scrub_count[int unsigned];
int unsigned seq_handle_frames[int unsigned];
logic [TICK_W-1:0] seq_handle_tick[int unsigned];

function automatic void seq_dispatch_seen(result_t res);
  int unsigned f;
  if (res.handle_valid) begin
    seq_handle_frames[res.handle] = seq_frames_of(res.handle) + 1;
    seq_handle_tick[res.handle]   = seq_tick;
  end
  if (!model.seq.last_reached) return;
  f = model.seq.last_func;
  if (seq_func_cycle.exists(f)) begin
    if (cycle == seq_func_cycle[f] + 1) seq_back_to_back++;
    if (cycle == seq_func_cycle[f] + 2) seq_two_apart++;
  end
  seq_func_cycle[f] = cycle;
  seq_func_tick[f]  = seq_tick;
endfunction

function automatic void seq_visit_seen(int unsigned row);
  if (row >= model.seq_funcs) return;
  seq_visits++;
  seq_visit_count[row] = seq_visits_of(row) + 1;
  seq_visit_tick[row]  = seq_tick;
endfunction

function automatic void seq_scrub_seen(int unsigned row);
  seq_scrub_count[row] = seq_scrubs_of(row) + 1;
endfunction

function automatic int unsigned seq_frames_of(int unsigned handle);
  return seq_handle_frames.exists(handle) ? seq_handle_frames[handle] : 0;
endfunction

function automatic int unsigned seq_visits_of(int unsigned f);
  return seq_visit_count.exists(f) ? seq_visit_count[f] : 0;
endfunction

function automatic int unsigned seq_scrubs_of(int unsigned row);
  return seq_scrub_count.exists(row) ? seq_scrub_count[row] : 0;
endfunction

initial begin
  seq_back_to_back = 0;
  seq_two_apart = 0;
  seq_visits = 0;
end

// RESULTS AS THE BLOCK GAVE THEM
// Tagless frames that passed, by port kind, and whether any of them came
// out recovered; drops by recovery reason and port kind.
int unsigned seq_seen_tagless_pass[2];
int unsigned seq_seen_tagless_recovered;
int unsigned seq_seen_recovered;
int unsigned seq_seen_drop[3][2];

function automatic void seq_result_seen(tb_expect_t entry);
  int unsigned fast;
  fast = res_port < FAST_PORTS;
  if (res_pass && res_handle_valid && !entry.desc.seq_valid) begin
    seq_seen_tagless_pass[fast]++;
    seq_seen_tagless_recovered += res_recovered;
  end
  seq_seen_recovered += res_recovered;
  if (res_reason inside {REASON_DUPLICATE, REASON_ROGUE, REASON_TAGLESS}) begin
    seq_seen_drop[res_reason-REASON_DUPLICATE][fast]++;
  end
endfunction

initial begin
  seq_seen_tagless_pass = '{0, 0};
  seq_seen_tagless_recovered = 0;
  seq_seen_recovered = 0;
  foreach (seq_seen_drop[r, k]) seq_seen_drop[r][k] = 0;
end

// STATE COMPARE
// Every field is compared, history bits above hist_len included, because
// they keep their values until the next history write.
function automatic void seq_state_compare(int unsigned f, logic [DATA_W-1:0] rdata,
                                          logic [DATA_W-1:0] exp_data);
  seq_state_t seen;
  seq_state_t exp;
  seen = rdata[$bits(seq_state_t)-1:0];
  exp  = exp_data[$bits(seq_state_t)-1:0];
  checks++;
  if (seen != exp || (rdata >> $bits(seq_state_t)) != '0) begin
    fail($sformatf(
         {
           "function %0d state take_any %0d rec_seq %0d history %08h timer %0d/%0d ",
           "latent %0d/%0d acc %0d test %0d reset %0d, expected take_any %0d rec_seq %0d ",
           "history %08h timer %0d/%0d latent %0d/%0d acc %0d test %0d reset %0d"
         },
         f,
         seen.take_any,
         seen.rec_seq,
         seen.history,
         seen.timer_run,
         seen.timer_tick,
         seen.lat_run,
         seen.lat_flag,
         seen.lat_acc,
         seen.lat_test_tick,
         seen.lat_reset_tick,
         exp.take_any,
         exp.rec_seq,
         exp.history,
         exp.timer_run,
         exp.timer_tick,
         exp.lat_run,
         exp.lat_flag,
         exp.lat_acc,
         exp.lat_test_tick,
         exp.lat_reset_tick
         ));
  end
endfunction

// HOST HELPERS
function automatic seq_cfg_t seq_cfg(seq_alg_e alg, int unsigned hist_len, bit take_no_seq,
                                     int unsigned reset_ticks);
  /*verilator no_inline_task*/
  seq_cfg_t c;
  c = '0;
  c.alg = alg;
  c.hist_len = SEQ_HIST_LEN_W'(hist_len);
  c.take_no_seq = take_no_seq;
  c.reset_ticks = SEQ_PERIOD_W'(reset_ticks);
  return c;
endfunction

function automatic seq_cfg_t seq_latent(seq_cfg_t c, int unsigned paths, int unsigned diff,
                                        int unsigned test_ticks, int unsigned reset_ticks);
  /*verilator no_inline_task*/
  c.lat_en = 1;
  c.lat_paths = SEQ_PATHS_W'(paths);
  c.lat_diff = diff;
  c.lat_test_ticks = SEQ_PERIOD_W'(test_ticks);
  c.lat_reset_ticks = SEQ_PERIOD_W'(reset_ticks);
  return c;
endfunction

task automatic seq_map_write(int unsigned handle, int unsigned f, bit valid = 1,
                             cmd_err_e exp_err = CERR_NONE);
  seq_map_t m;
  m.valid = valid;
  m.func  = SEQ_FN_W'(f);
  simple_cmd(CMD_WRITE, TBL_SEQ_MAP, handle, DATA_W'(m), $bits(seq_map_t), exp_err);
endtask

task automatic seq_cfg_write(int unsigned f, seq_cfg_t c, cmd_err_e exp_err = CERR_NONE);
  simple_cmd(CMD_WRITE, TBL_SEQ_CFG, f, DATA_W'(c), $bits(seq_cfg_t), exp_err);
endtask

// The read is compared with the model at its dispatch by the host driver
task automatic seq_state_read(int unsigned f, output seq_state_t s);
  logic [DATA_W-1:0] rdata;
  table_read(TBL_SEQ_ST, f, $bits(seq_state_t), rdata);
  s = rdata[$bits(seq_state_t)-1:0];
endtask

task automatic seq_state_check(int unsigned f);
  seq_state_t s;
  seq_state_read(f, s);
endtask

task automatic seq_reset(int unsigned f);
  simple_cmd(CMD_RESET, TBL_SEQ_ST, f, '0, 0, CERR_NONE);
endtask

task automatic seq_flag_clear(int unsigned f);
  simple_cmd(CMD_CLEAR, TBL_SEQ_ST, f, '0, 0, CERR_NONE);
endtask

task automatic seq_counter_read(int unsigned f, seq_cnt_e c, bit clear,
                                output logic [CNT_W-1:0] value);
  counter_read(TBL_SEQ_CNT, f * NUM_SEQ_CNT + c, clear, value);
endtask

// Every counter and the state of a function, each against the model
task automatic seq_function_check(int unsigned f);
  logic [CNT_W-1:0] value;
  for (int c = 0; c < NUM_SEQ_CNT; c++) seq_counter_read(f, seq_cnt_e'(c), 0, value);
  seq_state_check(f);
endtask

task automatic seq_tick_write(logic [TICK_DIV_W-1:0] value);
  reg_write(REG_SEQ_TICK, 32'(value));
endtask

// STREAMS
// Handle id identified on every port. With filtered set it gets filter id
// with cfg, otherwise no filter-index entry, so its frames pass unpoliced.
task automatic seq_stream(int unsigned id, int unsigned kind, bit filtered, filter_cfg_t cfg,
                          int unsigned f);
  bit placed;
  if (filtered) begin
    stream_setup(id, kind, cfg);
  end else begin
    stream_kind[id] = kind;
    sid_place(key_of(stream_desc(id, kind), 0), HANDLE_W'(id), '1, placed);
    check(placed, $sformatf("no room for stream %0d", id));
  end
  seq_map_write(id, f);
endtask

// A frame of stream id, numbered n when numbered is set. A tagless frame carries a
// random number that the block must ignore.
function automatic desc_t seq_desc(int unsigned id, bit numbered, logic [SEQ_NUM_W-1:0] n);
  /*verilator no_inline_task*/
  desc_t d;
  d = stream_desc(id, stream_kind.exists(id) ? stream_kind[id] : 1);
  d.seq_valid = numbered;
  d.seq_num = numbered ? n : SEQ_NUM_W'($urandom());
  return d;
endfunction

// REPORT
function automatic void seq_report();
  hm_ref_seqrec::outcome_e k;
  string line;
  line = "";
  for (int i = 0; i < hm_ref_seqrec::OUT_KINDS; i++) begin
    k = hm_ref_seqrec::outcome_e'(i);
    line = {line, $sformatf(" %s=%0d", k.name(), model.seq.outcomes[i])};
  end
  $display("MEASURE %s recovery%s", test_name, line);
  $display("MEASURE %s recovery back_to_back=%0d two_apart=%0d visits=%0d", test_name,
           seq_back_to_back, seq_two_apart, seq_visits);
endfunction

function automatic longint unsigned seq_outcome(hm_ref_seqrec::outcome_e k);
  return model.seq.outcomes[k];
endfunction

// A test relies on the model having judged frames of this kind
function automatic void seq_require(hm_ref_seqrec::outcome_e k, string what);
  check(model.seq.outcomes[k] > 0, $sformatf("no %s among the frames (%s)", what, k.name()));
endfunction

// COVERAGE
// Outcomes, counter updates and command errors as the model saw them,
// sampled once per cycle
covergroup cg_seq_outcome with function sample (int unsigned kind);
  cp_outcome: coverpoint kind {
    bins take_any = {hm_ref_seqrec::OUT_FIRST};
    bins in_order = {hm_ref_seqrec::OUT_IN_ORDER};
    bins ahead = {hm_ref_seqrec::OUT_AHEAD};
    bins late = {hm_ref_seqrec::OUT_LATE};
    bins duplicate = {hm_ref_seqrec::OUT_DUPLICATE};
    bins rogue = {hm_ref_seqrec::OUT_ROGUE};
    bins tagless_pass = {hm_ref_seqrec::OUT_TAGLESS_PASS};
    bins tagless_drop = {hm_ref_seqrec::OUT_TAGLESS_DROP};
    bins wrap = {hm_ref_seqrec::OUT_WRAP};
    bins lost = {hm_ref_seqrec::OUT_LOST};
    bins timeout_frame = {hm_ref_seqrec::OUT_TIMEOUT_FRAME};
    bins timeout_visit = {hm_ref_seqrec::OUT_TIMEOUT_VISIT};
    bins latent_pass = {hm_ref_seqrec::OUT_LAT_PASS};
    bins latent_fail = {hm_ref_seqrec::OUT_LAT_FAIL};
    bins latent_flag = {hm_ref_seqrec::OUT_LAT_FLAG};
    bins latent_reset = {hm_ref_seqrec::OUT_LAT_RESET};
    bins ecc_map = {hm_ref_seqrec::OUT_ECC_MAP};
    bins ecc_cfg = {hm_ref_seqrec::OUT_ECC_CFG};
    bins restart_frame = {hm_ref_seqrec::OUT_RESTART_FRAME};
    bins restart_visit = {hm_ref_seqrec::OUT_RESTART_VISIT};
    bins restart_command = {hm_ref_seqrec::OUT_RESTART_COMMAND};
    bins restart_scrub = {hm_ref_seqrec::OUT_RESTART_SCRUB};
    bins counters_lost = {hm_ref_seqrec::OUT_COUNTERS_LOST};
  }
endgroup

covergroup cg_seq_counter with function sample (seq_cnt_e counter);
  cp_counter: coverpoint counter {
    bins passed = {SCNT_PASSED};
    bins discarded = {SCNT_DISCARDED};
    bins out_of_order = {SCNT_OUT_OF_ORDER};
    bins rogue = {SCNT_ROGUE};
    bins lost = {SCNT_LOST};
    bins tagless = {SCNT_TAGLESS};
    bins resets = {SCNT_RESETS};
    bins latent_resets = {SCNT_LATENT_RESETS};
  }
endgroup

covergroup cg_seq_command with function sample (table_e tbl, cmd_err_e err);
  cp_table: coverpoint tbl {
    bins map = {TBL_SEQ_MAP};
    bins cfg = {TBL_SEQ_CFG};
    bins st = {TBL_SEQ_ST};
    bins cnt = {TBL_SEQ_CNT};
  }
  cp_err: coverpoint err {
    bins none = {CERR_NONE};
    bins index = {CERR_INDEX};
    bins op = {CERR_OP};
    bins range = {CERR_RANGE};
  }
  x_table_err: cross cp_table, cp_err;
endgroup

cg_seq_outcome seq_outcome_cover = new();
cg_seq_counter seq_counter_cover = new();
cg_seq_command seq_command_cover = new();

function automatic void seq_cover_step();
  for (int k = 0; k < hm_ref_seqrec::OUT_KINDS; k++) begin
    if (model.seq.events[k]) seq_outcome_cover.sample(k);
  end
  for (int c = 0; c < NUM_SEQ_CNT; c++) begin
    if (model.seq.counted[c]) seq_counter_cover.sample(seq_cnt_e'(c));
  end
  model.seq.events  = '0;
  model.seq.counted = '0;
endfunction

// AIMED FRAMES
// A frame offered early in a tick on an otherwise idle port is dispatched
// within a few cycles, so it lands in that tick. The dispatch tick is
// checked, so a frame that misses its tick fails the test.
localparam int unsigned AIM_PRESC_FIRST = 8;
localparam int unsigned AIM_PRESC_LAST = 40;
localparam int unsigned AIM_DISPATCH_WAIT = 200;

task automatic seq_wait_tick(logic [TICK_W-1:0] target);
  forever begin
    if (seq_tick == target && seq_presc >= AIM_PRESC_FIRST && seq_presc <= AIM_PRESC_LAST) return;
    if (hm_ref_seqrec::at_or_after(seq_tick, target + 1) ||
        (seq_tick == target && seq_presc > AIM_PRESC_LAST)) begin
      fail($sformatf("tick %0d was due, the testbench is at tick %0d", target, seq_tick));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic seq_send_at(logic [TICK_W-1:0] target, int unsigned port, int unsigned handle,
                           bit numbered, logic [SEQ_NUM_W-1:0] n);
  int unsigned frames_seen;
  seq_wait_tick(target);
  frames_seen = seq_frames_of(handle);
  send(port, seq_desc(handle, numbered, n), ptp_now(), 0);
  for (int i = 0; i < AIM_DISPATCH_WAIT && seq_frames_of(handle) == frames_seen; i++) @(posedge clk);
  check(seq_frames_of(handle) != frames_seen, $sformatf(
        "frame of handle %0d aimed at tick %0d was not dispatched", handle, target));
  check(seq_handle_tick[handle] == target, $sformatf(
        "frame of handle %0d aimed at tick %0d was dispatched in tick %0d",
        handle,
        target,
        seq_handle_tick[handle]
        ));
endtask
