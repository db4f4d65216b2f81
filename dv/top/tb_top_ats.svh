// ASYNCHRONOUS TRAFFIC SHAPING: TIME, HOST HELPERS AND CHECKS

localparam logic [15:0] REG_ATS_INC = 16'h0080;
localparam logic [15:0] REG_ATS_TIME_LO = 16'h0084;
localparam logic [15:0] REG_ATS_TIME_MID = 16'h0088;
localparam logic [15:0] REG_ATS_TIME_HI = 16'h008C;

localparam longint unsigned ATS_OCTET_UNITS = 64'd8_000_000_000 << ATS_FRAC;  // 8e9 x 2^20

// HOST HELPERS
// Octet time in units of 2^-20 ns, rounded up, so the programmed rate never
// exceeds rate_bps. A rate of zero gives zero, which a test can use to
// provoke CERR_RANGE.
function automatic longint unsigned ats_byte_time(longint unsigned rate_bps);
  /*verilator no_inline_task*/
  if (rate_bps == 0) return 0;
  return (ATS_OCTET_UNITS + rate_bps - 1) / rate_bps;
endfunction

function automatic ats_cfg_t ats_cfg(bit enable, int unsigned group, longint unsigned rate_bps,
                                     int unsigned cbs);
  /*verilator no_inline_task*/
  ats_cfg_t c;
  c = '0;
  c.enable = enable;
  c.group_id = ATS_GROUP_W'(group);
  c.byte_time = ATS_BYTE_TIME_W'(ats_byte_time(rate_bps));
  c.cbs = BURST_W'(cbs);
  return c;
endfunction

// Filter row with an ATS scheduler; ats below zero leaves ats_valid clear
function automatic filter_cfg_t filter_cfg_ats(int unsigned max_sdu, bit block_en, int gate,
                                               int meter, int ats);
  /*verilator no_inline_task*/
  return filter_cfg(max_sdu, block_en, gate, meter, ats);
endfunction

task automatic ats_sched_write(int unsigned s, ats_cfg_t cfg, cmd_err_e exp_err = CERR_NONE);
  simple_cmd(CMD_WRITE, TBL_ATS_CFG, s, DATA_W'(cfg), $bits(ats_cfg_t), exp_err);
endtask

task automatic ats_group_write(int unsigned g, int unsigned max_residence_ns,
                               cmd_err_e exp_err = CERR_NONE);
  ats_group_cfg_t c;
  c.max_residence = ATS_RES_W'(max_residence_ns);
  simple_cmd(CMD_WRITE, TBL_ATS_GRP_CFG, g, DATA_W'(c), $bits(ats_group_cfg_t), exp_err);
endtask

task automatic ats_sched_reset(int unsigned s);
  simple_cmd(CMD_RESET, TBL_ATS_ST, s, '0, 0, CERR_NONE);
endtask

task automatic ats_group_reset(int unsigned g);
  simple_cmd(CMD_RESET, TBL_ATS_GRP_ST, g, '0, 0, CERR_NONE);
endtask

// Reads are compared with the model at their dispatch by the host driver
task automatic ats_state_read(int unsigned s, output ats_state_t st);
  logic [DATA_W-1:0] rdata;
  table_read(TBL_ATS_ST, s, $bits(ats_state_t), rdata);
  st = rdata[$bits(ats_state_t)-1:0];
endtask

task automatic ats_group_read(int unsigned g, output ats_group_state_t st);
  logic [DATA_W-1:0] rdata;
  table_read(TBL_ATS_GRP_ST, g, $bits(ats_group_state_t), rdata);
  st = rdata[$bits(ats_group_state_t)-1:0];
endtask

task automatic ats_state_check(int unsigned s);
  ats_state_t st;
  ats_state_read(s, st);
endtask

task automatic ats_group_check(int unsigned g);
  ats_group_state_t st;
  ats_group_read(g, st);
endtask

task automatic ats_counter_read(int unsigned s, ats_cnt_e c, bit clear,
                                output logic [CNT_W-1:0] value);
  counter_read(TBL_ATS_CNT, s * NUM_ATS_CNT + c, clear, value);
endtask

task automatic ats_counters_check(int unsigned s);
  logic [CNT_W-1:0] value;
  for (int c = 0; c < NUM_ATS_CNT; c++) ats_counter_read(s, ats_cnt_e'(c), 0, value);
endtask

task automatic ats_inc_write(logic [31:0] value);
  reg_write(REG_ATS_INC, value);
endtask

// The low words are held by the block, and the write of the high word loads
task automatic ats_time_load(logic [71:0] value);
  reg_write(REG_ATS_TIME_LO, value[31:0]);
  reg_write(REG_ATS_TIME_MID, value[63:32]);
  reg_write(REG_ATS_TIME_HI, 32'(value[71:64]));
endtask

// Each word is compared with the model by the host driver
task automatic ats_time_read(output logic [71:0] value);
  logic [31:0] word;
  reg_read(REG_ATS_TIME_LO, word);
  value[31:0] = word;
  reg_read(REG_ATS_TIME_MID, word);
  value[63:32] = word;
  reg_read(REG_ATS_TIME_HI, word);
  value[71:64] = word[7:0];
endtask

// TIME MODEL
// The model holds A of the sampled cycle while the monitor applies its ops.
// o_ats_time is checked one cycle late, because the response of a load of
// ATS_TIME_HI shows only in the cycle after the one in which the load holds.
localparam int unsigned ATS_RING = 16;

logic [ATS_TIME_W-1:0] ats_ring[ATS_RING];
longint unsigned ats_samples;
realtime ats_sample_time;
logic [ATS_NS_W-1:0] ats_seen;
bit ats_seen_valid;
longint unsigned ats_time_checks;
longint unsigned ats_time_errors;
longint unsigned ats_loads;

hm_ref_psfp ats_kept;
longint unsigned ats_kept_cycle;
longint unsigned ats_op_cycle;  // last cycle with an op, 0 for none since reset
bit ats_kept_frame;
int unsigned ats_kept_port;
desc_t ats_kept_desc;
longint unsigned ats_kept_local;
logic [TICK_W-1:0] ats_kept_tick;
bit ats_kept_op;
op_kind_e ats_kept_kind;
int unsigned ats_kept_index;
bit ats_kept_cmd;  // the op is the first dispatch of a pipeline command

// What the loads held on
longint unsigned ats_loads_frame;  // a frame that reached the ATS step
longint unsigned ats_loads_command;
longint unsigned ats_loads_ats_command;
longint unsigned ats_redone;  // a sweep visit or scrub of an ATS row
int unsigned ats_redone_row;

function automatic void ats_record(logic [ATS_TIME_W-1:0] value);
  ats_ring[ats_samples%ATS_RING] = value;
  ats_samples++;
  ats_sample_time = $realtime;
endfunction

// In a reset cycle: the first cycle after it starts from zero
function automatic void ats_time_reset();
  model.ats.time_reset();
  ats_record('0);
  ats_seen_valid = 0;
  ats_kept = null;
  ats_op_cycle = 0;
endfunction

// After bus_step, before the ops of the sampled cycle
function automatic void ats_time_begin();
  logic [ATS_NS_W-1:0] exp;
  if (ats_seen_valid) begin
    exp = model.ats.now_last[ATS_TIME_W-1:ATS_FRAC];
    ats_time_checks++;
    checks++;
    if (ats_seen != exp) begin
      ats_time_errors++;
      fail($sformatf("o_ats_time %0d in cycle %0d, expected %0d", ats_seen, cycle - 1, exp));
    end
  end
  ats_seen = ats_time;
  ats_seen_valid = 1;
  ats_record(model.ats.now);
endfunction

function automatic void ats_time_end();
  model.ats.advance();
  if (early_model != null) early_model.ats.advance();
  if (late_model != null) late_model.ats.advance();
endfunction

// A PTP step opens the arrival window in the cycle the block sees it
function automatic void ats_ptp_step();
  model.ats.step();
  if (early_model != null) early_model.ats.step();
  if (late_model != null) late_model.ats.step();
endfunction

// BVALID of a register write in the sampled cycle
function automatic void ats_reg_written(logic [15:0] addr, logic [31:0] data);
  case (addr)
    REG_ATS_INC: model.ats.inc_written(data);
    REG_ATS_TIME_LO: model.ats.held_lo = data;
    REG_ATS_TIME_MID: model.ats.held_mid = data;
    REG_ATS_TIME_HI: begin
      ats_loads++;
      if (ats_kept != null && ats_kept_cycle + 1 == cycle) begin
        ats_replay(data[7:0]);
      end else begin
        check(ats_op_cycle + 1 != cycle || ats_op_cycle == 0,
              "no copy of the model for the cycle in which a load took hold");
        ats_kept = null;
        model.ats.load_before(data[7:0]);
      end
      if (model.ats.step_valid && ats_samples > 0)
        ats_ring[(ats_samples-1)%ATS_RING] = model.ats.now_last;
    end
    default: ;
  endcase
endfunction

// LOAD REPLAY
// A load of the ATS time holds in the cycle before the response of
// ATS_TIME_HI, which the monitor has already applied. While that write is
// open, the monitor keeps a copy of the model from before the ops of each
// cycle with an op, and the ops themselves. At the response it goes back to
// the copy of the cycle before, loads the time there and applies that
// cycle's ops again, which also replaces the expected result of a frame and
// the expected outcome of a command. The host process changes the model
// only after a whole burst is answered, so going back loses none of its
// updates.
function automatic bit ats_load_open();
  foreach (bus_aw[i]) if (bus_aw[i] == REG_ATS_TIME_HI) return 1;
  return 0;
endfunction

// Before the ops of the sampled cycle
function automatic void ats_keep_cycle();
  if (!disp_valid && !disp_op_valid) return;
  ats_op_cycle = cycle;
  if (!ats_load_open()) return;
  ats_kept = model.copy();
  ats_kept_cycle = cycle;
  ats_kept_frame = disp_valid && accepted[disp_port].size() > 0;
  if (ats_kept_frame) begin
    ats_kept_port = disp_port;
    ats_kept_desc = accepted[disp_port][0].desc;
  end
  ats_kept_local = ptp_now();
  ats_kept_tick = seq_tick;
  ats_kept_op = disp_op_valid;
  ats_kept_kind = op_kind_e'(disp_op_kind);
  ats_kept_index = disp_op_index;
  ats_kept_cmd   = ats_kept_op && ats_kept_kind == OP_HOST && order_active && order_pipeline &&
      order_dispatches == 0;
endfunction

function automatic void ats_replay(logic [7:0] high);
  result_t res;
  check(early_model == null && late_model == null,
        "a load took hold in a cycle with an op while the order probes ran");
  model = ats_kept;
  ats_kept = null;
  model.ats.load(high);

  if (ats_kept_frame) begin
    res = model.descriptor(ats_kept_port, ats_kept_desc, ats_kept_local, ats_kept_tick);
    ats_loads_frame += model.ats.last_reached;
    if (expected.size() == 0 || expected[$].disp_cycle != ats_kept_cycle) begin
      fail($sformatf("no expected result of cycle %0d to replace", ats_kept_cycle));
    end else begin
      expected[$].res = res;
    end
  end

  if (ats_kept_op) begin
    case (ats_kept_kind)
      OP_HOST: begin
        ats_loads_command++;
        if (order_cmd.tbl inside {[TBL_ATS_CFG : TBL_ATS_CNT]}) ats_loads_ats_command++;
        if (ats_kept_cmd) begin
          order_err =
              model.command(order_cmd, ats_kept_local, ats_kept_tick, order_data, order_data_valid);
        end
      end
      OP_SWEEP: begin
        if (ats_kept_index < model.sweep_rows()) begin
          model.sweep_visit(ats_kept_index, ats_kept_local, ats_kept_tick);
          ats_redone_count(ats_kept_index);
        end
      end
      OP_SCRUB: begin
        model.scrub(ats_kept_index, ats_kept_tick);
        ats_redone_count(ats_kept_index);
      end
      default: ;
    endcase
  end
  model.ats.advance();
  if (ats_kept_frame) ats_log_redo(ats_kept_cycle);
endfunction

function automatic void ats_redone_count(int unsigned row);
  if (row >= model.ats.scheds && row >= model.ats.groups) return;
  ats_redone++;
  ats_redone_row = row;
endfunction

// A read samples its register two cycles before RVALID. In the time step of
// the RVALID edge the monitor may or may not have sampled that cycle yet.
function automatic logic [ATS_TIME_W-1:0] ats_read_sample();
  longint unsigned back;
  back = ats_sample_time == $realtime ? 3 : 2;
  return ats_ring[(ats_samples-back)%ATS_RING];
endfunction

function automatic void ats_reg_read(logic [15:0] addr, logic [31:0] data);
  logic [31:0] exp;
  case (addr)
    REG_ATS_INC: exp = model.ats.inc;
    REG_ATS_TIME_LO: exp = model.ats.read_lo(ats_read_sample());
    REG_ATS_TIME_MID: exp = model.ats.read_mid();
    REG_ATS_TIME_HI: exp = model.ats.read_hi();
    default: return;
  endcase
  check(data == exp, $sformatf("read of 0x%04h: 0x%08h, expected 0x%08h", addr, data, exp));
endfunction

// The ATS time of the sampled cycle, for tests that aim at it
function automatic logic [ATS_TIME_W-1:0] ats_now();
  return model.ats.now;
endfunction

function automatic logic [ATS_NS_W-1:0] ats_now_ns();
  return model.ats.now[ATS_TIME_W-1:ATS_FRAC];
endfunction

initial begin
  ats_samples = 0;
  ats_sample_time = 0;
  ats_seen_valid = 0;
  ats_time_checks = 0;
  ats_time_errors = 0;
  ats_loads = 0;
  ats_kept = null;
  ats_op_cycle = 0;
  ats_loads_frame = 0;
  ats_loads_command = 0;
  ats_loads_ats_command = 0;
  ats_redone = 0;
  ats_redone_row = 0;
end

// CHECKS AND REPORT
// The model's own checks on its exact times, and what it decided. A reset
// of the block starts a new model, so its figures are taken before.
longint unsigned ats_checked[hm_ref_ats::CHECK_KINDS];
longint unsigned ats_violations[hm_ref_ats::CHECK_KINDS];
longint unsigned ats_outcomes[hm_ref_ats::OUT_KINDS];

function automatic void ats_harvest();
  foreach (model.ats.notes[i]) fail({"ATS model: ", model.ats.notes[i]});
  if (model.ats.violation_count() > model.ats.notes.size()) begin
    fail($sformatf("ATS model: %0d violations in all", model.ats.violation_count()));
  end
  foreach (ats_checked[i]) begin
    ats_checked[i] += model.ats.checked[i];
    ats_violations[i] += model.ats.violations[i];
  end
  foreach (ats_outcomes[i]) ats_outcomes[i] += model.ats.outcomes[i];
endfunction

function automatic void ats_finish();
  hm_ref_ats::outcome_e k;
  hm_ref_ats::check_e c;
  string line;
  ats_harvest();
  line = "";
  for (int i = 0; i < hm_ref_ats::OUT_KINDS; i++) begin
    k = hm_ref_ats::outcome_e'(i);
    line = {line, $sformatf(" %s=%0d", k.name(), ats_outcomes[i])};
  end
  $display("MEASURE %s ats%s", test_name, line);
  line = "";
  for (int i = 0; i < hm_ref_ats::CHECK_KINDS; i++) begin
    c = hm_ref_ats::check_e'(i);
    line = {line, $sformatf(" %s=%0d/%0d", c.name(), ats_checked[i], ats_violations[i])};
  end
  $display("MEASURE %s ats_checks%s time_checks=%0d", test_name, line, ats_time_checks);
  $display("MEASURE %s ats_loads=%0d on_frame=%0d on_command=%0d on_ats_command=%0d on_visit=%0d",
           test_name, ats_loads, ats_loads_frame, ats_loads_command, ats_loads_ats_command,
           ats_redone);
endfunction

initial begin
  foreach (ats_checked[i]) begin
    ats_checked[i] = 0;
    ats_violations[i] = 0;
  end
  foreach (ats_outcomes[i]) ats_outcomes[i] = 0;
end

// SMOKE TEST
// Shaped streams on four schedulers of two groups, one disabled scheduler,
// a load of the ATS time close to the 52-bit wrap of o_ats_time, register
// reads, state and counter reads, resets and a refused configuration. The
// expected results come from the model, and the test requires that it
// passed, delayed and discarded frames.
localparam int unsigned ATS_SMOKE_STREAMS = 6;
localparam int unsigned ATS_SMOKE_LOADS = 400;

task automatic test_ats_smoke();
  logic [ATS_TIME_W-1:0] now_read;
  logic [CNT_W-1:0] value;
  ats_cfg_t c;

  start_block();
  reg_expect(REG_ATS_INC, ATS_INC_RESET, "ATS_INC after reset");
  ats_time_read(now_read);
  ats_inc_write(32'd5);
  reg_expect(REG_ATS_INC, ATS_INC_MIN, "ATS_INC below its range");
  ats_inc_write(32'hFFFF_FFFF);
  reg_expect(REG_ATS_INC, ATS_INC_MAX, "ATS_INC above its range");
  ats_inc_write(32'd10_922_000);

  // 40 us before o_ats_time wraps
  ats_time_load({20'(0), 52'hF_FFFF_FFFF_FFFF - 52'd40_000} << ATS_FRAC);
  ats_time_read(now_read);

  ats_group_write(0, 60_000);
  ats_group_write(1, 400_000);
  ats_sched_write(0, ats_cfg(1, 0, 100 * MBPS, 3_000));
  ats_sched_write(1, ats_cfg(1, 0, GBPS, 1_522));
  ats_sched_write(2, ats_cfg(1, 1, 40 * GBPS, 2_000));
  ats_sched_write(3, ats_cfg(1, 1, 1_000, 64));
  ats_sched_write(4, ats_cfg(0, 1, 100 * MBPS, 1_522));
  c = ats_cfg(1, 0, 0, 1_522);
  ats_sched_write(5, c, CERR_RANGE);
  c = ats_cfg(1, 0, GBPS, 32'd16_777_217);
  ats_sched_write(5, c, CERR_RANGE);

  // Loads back and forth until one takes hold in the cycle of a sweep visit,
  // which the model then makes again at the loaded time. Going back makes
  // the time of that visit show in the rows it raised.
  for (int i = 0; i < ATS_SMOKE_LOADS && ats_redone == 0; i++) begin
    ats_time_load(ats_now() + (ATS_TIME_W'(1) << 45));
    run_cycles($urandom_range(5));
    ats_time_load(ats_now() - (ATS_TIME_W'(1) << 45));
  end
  check(ats_redone > 0, "no load took hold in the cycle of a sweep visit");
  ats_state_check(ats_redone_row);
  if (ats_redone_row < ATS_GROUPS) ats_group_check(ats_redone_row);

  // Stored times are not moved by a load
  for (int s = 0; s < 5; s++) ats_sched_reset(s);
  ats_group_reset(0);
  ats_group_reset(1);
  for (int s = 0; s < ATS_SMOKE_STREAMS; s++) begin
    stream_setup(s, s % 3, filter_cfg_ats(0, 0, -1, -1, s < 5 ? s : -1));
  end

  // Bursts, then a quiet time in which the buckets fill again
  for (int round = 0; round < 3; round++) begin
    for (int p = 0; p < NUM_PORTS; p++) traffic_on(p, p % ATS_SMOKE_STREAMS, 1, 0, 64, 1_518, 300);
    run_cycles(8_000);
    stop_traffic();
    drain();
    for (int s = 0; s < 5; s++) begin
      ats_state_check(s);
      ats_counters_check(s);
    end
    ats_group_check(0);
    ats_group_check(1);
    run_cycles(20_000);
  end
  ats_time_read(now_read);

  ats_counter_read(0, ACNT_PASSED, 1, value);
  ats_counter_read(0, ACNT_RESIDENCE, 1, value);
  ats_counters_check(0);
  ats_sched_reset(0);
  ats_group_reset(0);
  ats_state_check(0);
  ats_group_check(0);

  check(model.ats.outcomes[hm_ref_ats::OUT_PASS] > 0, "no frame passed ATS");
  check(model.ats.outcomes[hm_ref_ats::OUT_DELAYED] > 0, "no frame was held back");
  check(model.ats.outcomes[hm_ref_ats::OUT_RESIDENCE] > 0, "no frame was discarded");
  check(model.ats.outcomes[hm_ref_ats::OUT_DISABLED] > 0, "no frame on a disabled scheduler");
  check(model.int_status[IRQ_ATS_DISCARD], "no discard interrupt in the model");
  reg_expect(REG_INT_STATUS, 32'(model.int_status), "INT_STATUS");
endtask
