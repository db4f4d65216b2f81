// DIRECT GATE COMMANDS RIGHT AFTER A PIPELINE COMMAND
// The gates and filters that the direct commands name hold latches that no
// command of the test clears, so a first command that took the index or
// data of the direct command after it shows in a read-back.
localparam int unsigned DIRECT_INV_GATE = 9;  // invalid-receive latch
localparam int unsigned DIRECT_OCTETS_GATE = 10;  // octets-exceeded latch
localparam int unsigned DIRECT_CFG_GATE = 11;
localparam int unsigned DIRECT_CHANGE_GATE = 12;
localparam int unsigned DIRECT_CLEAR_GATE = 13;  // cleared by the first command
localparam int unsigned DIRECT_CLEAR_FILTER = 14;
localparam int unsigned DIRECT_ENTRY = 5;
localparam int unsigned DIRECT_ADMIN_INDEX = DIRECT_CFG_GATE * GATE_LIST + DIRECT_ENTRY;
localparam int unsigned DIRECT_SDU = 1_000;
localparam int unsigned DIRECT_OCTET_MAX = 100;
localparam int unsigned DIRECT_LATCH_PORT = 0;  // 10 Gb/s, so a long frame keeps the bound
localparam int unsigned DIRECT_LATCH_LIMIT = 2_000;
localparam int unsigned DIRECT_ROUNDS = 2;
localparam longint unsigned DIRECT_CANCEL_AHEAD = 64'd1 << 17;

typedef enum int unsigned {
  DIRECT_STATUS_INV,
  DIRECT_STATUS_OCTETS,
  DIRECT_CFG_READ,
  DIRECT_CFG_WRITE,
  DIRECT_ADMIN_WRITE,
  DIRECT_CHANGE,
  DIRECT_CANCEL,
  DIRECT_KINDS
} direct_kind_e;

int unsigned direct_near[FIRST_KINDS][DIRECT_KINDS];
int unsigned direct_chains;
int unsigned direct_chains_near;
longint unsigned direct_gap_min;  // from the first command's dispatch to the direct start
longint unsigned direct_time_max;
int unsigned direct_latched_reads;
int unsigned direct_change_known;

function automatic cmd_t direct_first(follow_first_e kind, int unsigned round);
  case (kind)
    FIRST_FILTER_CLEAR: return follow_cmd(CMD_CLEAR, TBL_FILTER, DIRECT_CLEAR_FILTER);
    FIRST_GATE_CLEAR: return follow_cmd(CMD_CLEAR, TBL_GATE_ST, DIRECT_CLEAR_GATE);
    default: return follow_first(kind, round);
  endcase
endfunction

function automatic cmd_t direct_cmd(direct_kind_e kind, int unsigned step);
  gate_cfg_t   gcfg;
  gate_entry_t entry;
  gcfg = '0;
  gcfg.enable = step % 2;
  gcfg.inv_rx_en = 1;
  gcfg.admin_ipv_valid = step % 3 == 0;
  gcfg.admin_ipv = 3'(step);
  gcfg.list_len = 1 + step % 4;
  gcfg.cycle_time = 16_000 + 250 * step;
  gcfg.cycle_ext = 100 * (step % 7);
  gcfg.base_time = 64'd5_000_000 + 64'(step) * 1_000;
  entry = gate_entry(step % 2, step % 5 == 0 ? -1 : int'(step % 8), 2_000 + 100 * step,
                     1_000 * (step % 3));
  case (kind)
    DIRECT_STATUS_INV: return follow_cmd(CMD_READ, TBL_GATE_ST, DIRECT_INV_GATE);
    DIRECT_STATUS_OCTETS: return follow_cmd(CMD_READ, TBL_GATE_ST, DIRECT_OCTETS_GATE);
    DIRECT_CFG_READ: return follow_cmd(CMD_READ, TBL_GATE_CFG, DIRECT_CFG_GATE);
    DIRECT_CFG_WRITE: return follow_cmd(CMD_WRITE, TBL_GATE_CFG, DIRECT_CFG_GATE, DATA_W'(gcfg));
    DIRECT_ADMIN_WRITE: begin
      return follow_cmd(CMD_WRITE, TBL_GATE_ADMIN, DIRECT_ADMIN_INDEX, DATA_W'(entry));
    end
    DIRECT_CHANGE: return follow_cmd(CMD_CHANGE, TBL_GATE_CFG, DIRECT_CHANGE_GATE);
    default: return follow_cmd(CMD_CANCEL, TBL_GATE_CFG, DIRECT_CHANGE_GATE);
  endcase
endfunction

function automatic int unsigned direct_read_words(cmd_t c);
  /*verilator no_inline_task*/
  if (c.op != CMD_READ) return 0;
  if (c.tbl == TBL_GATE_ST) return words_of($bits(gate_status_t));
  return words_of($bits(gate_cfg_t));
endfunction

// DATA[0] after a command
function automatic logic [31:0] direct_data_after(cmd_t c, cmd_err_e err, logic [DATA_W-1:0] rdata,
                                                  logic [31:0] previous);
  if (c.op == CMD_WRITE) return c.wdata[31:0];
  if (c.op inside {CMD_READ, CMD_READ_CLEAR} && err == CERR_NONE) return rdata[31:0];
  return previous;
endfunction

// CHAIN
// The direct command's burst goes out while the first command runs, as in
// follow_chain, and so does the counter command's after a direct write.
// After a direct read every word is read before the counter command is
// written, because a read of DATA[1] would otherwise wait for the counter
// command and return its data.
task automatic direct_chain(cmd_t first, cmd_t direct, cmd_t counter, output bit near);
  longint unsigned              base;
  longint unsigned              first_disp;
  longint unsigned              counter_disp;
  longint unsigned              direct_ref;
  longint unsigned              direct_dispatches;
  cmd_err_e                     first_err;
  cmd_err_e                     direct_err;
  cmd_err_e                     counter_err;
  logic            [DATA_W-1:0] first_data;
  logic            [DATA_W-1:0] direct_data;
  logic            [DATA_W-1:0] counter_data;
  bit                           first_valid;
  bit                           direct_valid;
  bit                           counter_valid;
  logic            [      31:0] first_word;
  logic            [      31:0] first_status;
  logic            [      31:0] direct_words      [$];
  logic            [      31:0] direct_status;
  logic            [      31:0] counter_word;
  logic            [      31:0] counter_status;
  logic            [      31:0] data_before;
  logic            [      31:0] expected;
  longint unsigned              started           [$];
  longint unsigned              done              [$];
  bit                           dispatch_lost;
  bit                           logged;
  int unsigned                  words;

  near  = 0;
  words = direct_read_words(direct);

  // The monitor may log this read's response after this process resumes,
  // so the log starts one cycle later.
  reg_read(REG_DATA, data_before);
  @(posedge clk);
  bus_r_log.delete();
  bus_b_log.delete();
  bus_log_on = 1;
  base = commands_dispatched;
  dispatch_lost = 0;
  first_disp = 0;
  counter_disp = 0;
  order_begin(first);
  fork
    begin
      longint unsigned deadline;
      deadline = cycle + FOLLOW_DISPATCH_LIMIT;
      wait (commands_dispatched > base || cycle > deadline);
      if (commands_dispatched <= base) begin
        fail($sformatf(
             "%s on %s[%0d] not dispatched", first.op.name(), first.tbl.name(), first.index));
        dispatch_lost = 1;
        finish_test();
      end
      first_disp = cmd_op_cycle;
      first_err  = order_end(ptp_now(), first_data, first_valid);

      // The direct command is not dispatched, so the next op is the counter's
      order_begin(counter);
      deadline = cycle + FOLLOW_DISPATCH_LIMIT;
      wait (commands_dispatched > base + 1 || cycle > deadline);
      if (commands_dispatched <= base + 1) begin
        fail($sformatf(
             "counter command after %s on %s[%0d] not dispatched",
             direct.op.name(),
             direct.tbl.name(),
             direct.index
             ));
        dispatch_lost = 1;
        finish_test();
      end
      counter_disp = cmd_op_cycle;
      counter_err  = order_end(ptp_now(), counter_data, counter_valid);
    end
    begin
      logic [31:0] value;
      logic [ 1:0] resp;
      follow_burst(first);
      fork
        begin
          axi_read(REG_DATA, first_word, resp);
          axi_read(REG_CMD_STATUS, first_status, resp);
        end
        follow_burst(direct);
      join

      // Completion of the direct command, applied to the model as the
      // host driver does. The reference time of a change is read only now,
      // because the monitor may take the CMD write a step after this process.
      axi_read(REG_DATA, value, resp);
      direct_words.push_back(value);
      direct_ref = cmd_ref_local;
      direct_dispatches = commands_dispatched - base;
      direct_err = model.command(
          direct,
          direct.op == CMD_CHANGE ? direct_ref : ptp_now(),
          seq_tick,
          direct_data,
          direct_valid
      );
      if (words > 0) begin
        for (int k = 1; k < words; k++) begin
          axi_read(REG_DATA + 16'(4 * k), value, resp);
          direct_words.push_back(value);
        end
        axi_read(REG_CMD_STATUS, direct_status, resp);
        follow_burst(counter);
      end else begin
        fork
          axi_read(REG_CMD_STATUS, direct_status, resp);
          follow_burst(counter);
        join
      end
      axi_read(REG_DATA, counter_word, resp);
      axi_read(REG_CMD_STATUS, counter_status, resp);
    end
  join
  bus_log_on = 0;
  if (dispatch_lost) return;

  foreach (bus_b_log[i]) begin
    if (bus_b_log[i].addr == REG_CMD) started.push_back(bus_b_log[i].cycle - 2);
  end
  foreach (bus_r_log[i]) begin
    if (bus_r_log[i].addr == REG_DATA) done.push_back(bus_r_log[i].cycle - 2);
  end
  logged = started.size() == 3 && done.size() == 3;
  check(
      logged, $sformatf(
      "%0d CMD writes and %0d DATA reads answered in a chain of three", started.size(), done.size()
      ));
  if (!logged) return;
  if (trace) begin
    $display("DIRECT %s %s[%0d] dispatched %0d answered %0d, %s %s[%0d] started %0d answered %0d",
             first.op.name(), first.tbl.name(), first.index, first_disp, done[0], direct.op.name(),
             direct.tbl.name(), direct.index, started[1], done[1]);
  end
  host_commands += 3;
  command_cover.sample(first.op, first.tbl, cmd_err_e'(first_status[6:4]));
  command_cover.sample(direct.op, direct.tbl, cmd_err_e'(direct_status[6:4]));
  command_cover.sample(counter.op, counter.tbl, cmd_err_e'(counter_status[6:4]));

  // Order
  check(done[0] > first_disp && done[0] < started[1], $sformatf(
        "%s on %s[%0d] dispatched in cycle %0d answered in cycle %0d, direct command started in cycle %0d",
        first.op.name(),
        first.tbl.name(),
        first.index,
        first_disp,
        done[0],
        started[1]
        ));
  check(direct_dispatches == 1, $sformatf(
        "%0d ops dispatched by the completion of %s on %s[%0d], expected 1",
        direct_dispatches,
        direct.op.name(),
        direct.tbl.name(),
        direct.index
        ));
  check(done[1] < started[2] && counter_disp >= started[2] && done[2] > counter_disp, $sformatf(
        "direct command answered in cycle %0d, counter command started in cycle %0d, dispatched in cycle %0d, answered in cycle %0d",
        done[1],
        started[2],
        counter_disp,
        done[2]
        ));
  check(done[1] - started[1] <= GATE_CMD_LIMIT, $sformatf(
        "%s on %s[%0d] took %0d cycles",
        direct.op.name(),
        direct.tbl.name(),
        direct.index,
        done[1] - started[1]
        ));
  if (done[1] - started[1] > direct_time_max) direct_time_max = done[1] - started[1];
  if (started[1] - first_disp < direct_gap_min) direct_gap_min = started[1] - first_disp;
  near = started[1] < first_disp + LATENCY;
  direct_chains++;
  if (near) direct_chains_near++;

  // First command
  check(first_status[6:4] == first_err, $sformatf(
        "%s on %s[%0d]: error %0d, expected %s",
        first.op.name(),
        first.tbl.name(),
        first.index,
        first_status[6:4],
        first_err.name()
        ));
  expected = direct_data_after(first, first_err, first_data, data_before);
  check(first_word == expected, $sformatf(
        "DATA[0] after %s on %s[%0d]: 0x%08h, expected 0x%08h",
        first.op.name(),
        first.tbl.name(),
        first.index,
        first_word,
        expected
        ));

  // Direct command
  check(direct_status[6:4] == direct_err, $sformatf(
        "%s on %s[%0d] after %s on %s: error %0d, expected %s",
        direct.op.name(),
        direct.tbl.name(),
        direct.index,
        first.op.name(),
        first.tbl.name(),
        direct_status[6:4],
        direct_err.name()
        ));
  if (words > 0) begin
    check(direct_valid, "no expected data for a direct read");
    foreach (direct_words[k]) begin
      check(direct_words[k] == direct_data[32*k+:32], $sformatf(
            "%s on %s[%0d] after %s on %s, word %0d: 0x%08h, expected 0x%08h",
            direct.op.name(),
            direct.tbl.name(),
            direct.index,
            first.op.name(),
            first.tbl.name(),
            k,
            direct_words[k],
            direct_data[32*k+:32]
            ));
    end
  end else begin
    expected = direct_data_after(direct, direct_err, direct_data, first_word);
    check(direct_words[0] == expected, $sformatf(
          "DATA[0] after %s on %s[%0d]: 0x%08h, expected 0x%08h",
          direct.op.name(),
          direct.tbl.name(),
          direct.index,
          direct_words[0],
          expected
          ));
  end

  // Counter command
  check(counter_status[6:4] == counter_err, $sformatf(
        "%s on %s[%0d]: error %0d, expected %s",
        counter.op.name(),
        counter.tbl.name(),
        counter.index,
        counter_status[6:4],
        counter_err.name()
        ));
  check(counter_valid && counter_word == counter_data[31:0], $sformatf(
        "%s on %s[%0d] dispatched in cycle %0d: %0d, expected %0d",
        counter.op.name(),
        counter.tbl.name(),
        counter.index,
        counter_disp,
        counter_word,
        counter_data[31:0]
        ));
  check(counter_data[CNT_W-1:32] == 0, "counter beyond DATA[0]");
  follow_counters++;
  follow_quiet(counter_word, counter_status);
endtask

// READ-BACK
// The time of a pending change is compared once the block shows it as known.
task automatic direct_status_check(int unsigned g, string what);
  logic         [DATA_W-1:0] rdata;
  gate_status_t              seen;
  gate_status_t              exp;
  table_read(TBL_GATE_ST, g, $bits(gate_status_t), rdata);
  seen = rdata[$bits(gate_status_t)-1:0];
  exp  = cmd_exp_data[$bits(gate_status_t)-1:0];
  if (exp.inv_rx_latched || exp.octets_latched) direct_latched_reads++;
  if (exp.pending && seen.change_known) begin
    direct_change_known++;
  end else if (exp.pending) begin
    exp.change_known = 0;
    exp.change_time  = 0;
  end
  check(seen == exp, $sformatf(
        "%s: gate %0d pending %0d/%0d at %0d latches %0d%0d oper %0d, expected pending %0d at %0d latches %0d%0d oper %0d",
        what,
        g,
        seen.pending,
        seen.change_known,
        seen.change_time,
        seen.inv_rx_latched,
        seen.octets_latched,
        seen.oper_valid,
        exp.pending,
        exp.change_time,
        exp.inv_rx_latched,
        exp.octets_latched,
        exp.oper_valid
        ));
endtask

// Rows of both commands, compared by the host driver
task automatic direct_readback(follow_first_e kind, cmd_t first, direct_kind_e dkind, cmd_t direct);
  logic  [DATA_W-1:0] rdata;
  string              what;
  what = $sformatf(
      "after %s on %s and %s on %s",
      first.op.name(),
      first.tbl.name(),
      direct.op.name(),
      direct.tbl.name()
  );
  case (kind)
    FIRST_SID_READ, FIRST_SID_WRITE: begin
      table_read(TBL_SID_WAY, first.index, $bits(sid_way_row_t), rdata);
    end
    FIRST_CAM_READ, FIRST_CAM_WRITE: begin
      table_read(TBL_SID_CAM, first.index, $bits(sid_cam_row_t), rdata);
    end
    FIRST_IDX_READ, FIRST_IDX_WRITE: begin
      table_read(TBL_FILTER_IDX, first.index, $bits(filter_idx_t), rdata);
    end
    FIRST_GATE_CLEAR: begin
      direct_status_check(DIRECT_CLEAR_GATE, what);
      direct_status_check(dkind == DIRECT_ADMIN_WRITE ? DIRECT_CFG_GATE : direct.index, what);
    end
    default: begin
      table_read(TBL_FILTER, first.index, $bits(filter_cfg_t) + 1, rdata);
      if (kind == FIRST_FILTER_CLEAR) begin
        table_read(TBL_FILTER, direct.index, $bits(filter_cfg_t) + 1, rdata);
      end
    end
  endcase
  case (dkind)
    DIRECT_CFG_WRITE: table_read(TBL_GATE_CFG, DIRECT_CFG_GATE, $bits(gate_cfg_t), rdata);
    DIRECT_ADMIN_WRITE: table_read(TBL_GATE_ADMIN, DIRECT_ADMIN_INDEX, $bits(gate_entry_t), rdata);
    DIRECT_CHANGE, DIRECT_CANCEL: direct_status_check(DIRECT_CHANGE_GATE, what);
    default: ;
  endcase
endtask

// SETUP
// One frame sets a latch, and the test waits until the model shows it
function automatic bit direct_latched(bit gate, int unsigned index);
  gate_status_t status;
  if (!gate) return model.filter.blocked[index];
  status = model.gate.status(index);
  return status.inv_rx_latched || status.octets_latched;
endfunction

task automatic direct_latch(int unsigned stream, int unsigned length, bit gate, int unsigned index);
  desc_t       d;
  int unsigned count;
  bit          set;
  d = stream_desc(stream, 1);
  d.length = length;
  send(DIRECT_LATCH_PORT, d, ptp_now(), 0);
  count = 0;
  set   = 0;
  while (!set && count < DIRECT_LATCH_LIMIT) begin
    @(posedge clk);
    count++;
    set = direct_latched(gate, index);
  end
  check(set, $sformatf(
        "%s %0d not latched by a frame of stream %0d", gate ? "gate" : "filter", index, stream));
endtask

// The port stops its stream for the latch frame, because a line-rate stream
// would fall behind by one frame for good.
task automatic direct_relatch(follow_first_e kind);
  if (!(kind inside {FIRST_FILTER_CLEAR, FIRST_GATE_CLEAR})) return;
  ports[DIRECT_LATCH_PORT].enabled = 0;
  while (ports[DIRECT_LATCH_PORT].queue.size() > 0) @(posedge clk);
  if (kind == FIRST_FILTER_CLEAR) begin
    direct_latch(DIRECT_CLEAR_FILTER, DIRECT_SDU + 500, 0, DIRECT_CLEAR_FILTER);
  end else begin
    direct_latch(DIRECT_CLEAR_GATE, MIN_FRAME, 1, DIRECT_CLEAR_GATE);
  end
  ports[DIRECT_LATCH_PORT].start(now_ps);
endtask

task automatic direct_setup();
  gate_cfg_t                    gcfg;
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  int unsigned                  closed_gates[3];
  longint unsigned              change_time;

  // Closed gates, each behind a blocking filter of the same number
  closed_gates = '{DIRECT_INV_GATE, DIRECT_CFG_GATE, DIRECT_CHANGE_GATE};
  gcfg = '0;
  gcfg.inv_rx_en = 1;
  gcfg.list_len = 1;
  gcfg.cycle_time = 20_000;
  foreach (closed_gates[i]) begin
    stream_setup(closed_gates[i], 1, filter_cfg(DIRECT_SDU, 1, closed_gates[i], -1));
    gcfg.enable = closed_gates[i] == DIRECT_CHANGE_GATE;
    gate_entry_write(closed_gates[i], 0, gate_entry(0, -1, 20_000, 0));
    gate_cfg_write(closed_gates[i], gcfg);
  end
  stream_setup(DIRECT_CLEAR_GATE, 1, filter_cfg(0, 0, DIRECT_CLEAR_GATE, -1));
  gate_cfg_write(DIRECT_CLEAR_GATE, gcfg);
  stream_setup(DIRECT_CLEAR_FILTER, 1, filter_cfg(DIRECT_SDU, 1, -1, -1));
  stream_setup(DIRECT_ADMIN_INDEX, 1, filter_cfg(DIRECT_SDU, 1, -1, -1));

  // Schedule of one entry with an octet maximum
  stream_setup(DIRECT_OCTETS_GATE, 1, filter_cfg(DIRECT_SDU, 1, DIRECT_OCTETS_GATE, -1));
  gate_entry_write(DIRECT_OCTETS_GATE, 0, gate_entry(1, -1, 16_000, DIRECT_OCTET_MAX));
  gcfg = '0;
  gcfg.enable = 1;
  gcfg.admin_state = 1;
  gcfg.octets_en = 1;
  gcfg.list_len = 1;
  gcfg.cycle_time = 16_000;
  gate_cfg_write(DIRECT_OCTETS_GATE, gcfg);
  host_cmd(CMD_CHANGE, TBL_GATE_CFG, DIRECT_OCTETS_GATE, '0, 0, err, rdata);
  check(err == CERR_NONE, $sformatf(
        "change of gate %0d refused with %s", DIRECT_OCTETS_GATE, err.name()));
  change_time = model.gate.change_time(DIRECT_OCTETS_GATE);
  wait_gate_time(change_time + 20_000);
  run_cycles(GATE_SETTLE);

  // Latches, the gate's first because a blocked filter keeps frames from it
  foreach (closed_gates[i]) begin
    direct_latch(closed_gates[i], MIN_FRAME, 1, closed_gates[i]);
    direct_latch(closed_gates[i], DIRECT_SDU + 500, 0, closed_gates[i]);
  end
  direct_latch(DIRECT_OCTETS_GATE, 2 * DIRECT_OCTET_MAX, 1, DIRECT_OCTETS_GATE);
  direct_latch(DIRECT_OCTETS_GATE, DIRECT_SDU + 500, 0, DIRECT_OCTETS_GATE);
  direct_latch(DIRECT_ADMIN_INDEX, DIRECT_SDU + 500, 0, DIRECT_ADMIN_INDEX);
  drain();

  foreach (direct_near[k, j]) direct_near[k][j] = 0;
  direct_chains = 0;
  direct_chains_near = 0;
  direct_gap_min = '1;
  direct_time_max = 0;
  direct_latched_reads = 0;
  direct_change_known = 0;
endtask

// Latches that no command of the test clears, at the end
task automatic direct_check_latches();
  int unsigned              latched[4];
  logic        [DATA_W-1:0] rdata;
  latched = '{DIRECT_INV_GATE, DIRECT_OCTETS_GATE, DIRECT_CFG_GATE, DIRECT_CHANGE_GATE};
  foreach (latched[i]) begin
    direct_status_check(latched[i], "at the end");
    table_read(TBL_FILTER, latched[i], $bits(filter_cfg_t) + 1, rdata);
    check(rdata[$bits(filter_cfg_t)], $sformatf("filter %0d unblocked at the end", latched[i]));
  end
  table_read(TBL_FILTER, DIRECT_ADMIN_INDEX, $bits(filter_cfg_t) + 1, rdata);
  check(rdata[$bits(filter_cfg_t)], "filter of the admin write index unblocked at the end");
endtask

// TEST
// Every pair of first and direct command, under the traffic of cmd_follow.
// The cancel chain comes right after the change chain, long before the
// change can be taken.
task automatic test_cmd_follow_direct();
  cmd_t          first;
  cmd_t          direct;
  cmd_t          counter;
  table_e        tbl;
  cmd_op_e       op;
  bit            near;
  int unsigned   step;
  int unsigned   pairs_near;
  follow_first_e kind;
  direct_kind_e  dkind;
  gate_status_t  status;
  start_block();
  reg_write(REG_INT_ENABLE, 32'd1 << IRQ_CMD_DONE);

  // The latch streams take their rows before the spare rows are chosen
  direct_setup();
  follow_setup();
  follow_traffic();
  run_cycles(2_000);

  step = 0;
  for (int round = 0; round < DIRECT_ROUNDS; round++) begin
    for (int k = 0; k < FIRST_KINDS; k++) begin
      for (int j = 0; j < DIRECT_KINDS; j++) begin
        kind  = follow_first_e'(k);
        dkind = direct_kind_e'(j);
        direct_relatch(kind);
        first = direct_first(kind, round);
        direct = direct_cmd(dkind, step);
        tbl = follow_table(step);
        op = step % 3 == 2 ? CMD_READ : CMD_READ_CLEAR;
        counter = follow_cmd(op, tbl, follow_counter(tbl, step / FOLLOW_TABLES));

        // Preconditions
        status = model.gate.status(DIRECT_CHANGE_GATE);
        if (dkind == DIRECT_CHANGE) check(!status.pending, "change issued on a pending gate");
        if (dkind == DIRECT_CANCEL) begin
          check(status.pending && ptp_now() + DIRECT_CANCEL_AHEAD + 20_000 < status.change_time,
                $sformatf(
                "cancel at %0d of a change pending %0d for %0d",
                ptp_now(),
                status.pending,
                status.change_time
                ));
        end
        if (kind == FIRST_GATE_CLEAR) begin
          check(model.gate.status(DIRECT_CLEAR_GATE).inv_rx_latched, "gate clear on no latch");
        end
        if (kind == FIRST_FILTER_CLEAR) begin
          check(model.filter.blocked[DIRECT_CLEAR_FILTER], "filter clear on no latch");
        end

        direct_chain(first, direct, counter, near);
        if (near) direct_near[k][j]++;
        direct_readback(kind, first, dkind, direct);
        step++;
      end
    end
  end

  drain();
  direct_check_latches();
  follow_check_all();
  $display(
      "MEASURE %s chains=%0d direct_near=%0d direct_gap_min=%0d direct_time_max=%0d latched_reads=%0d change_known=%0d stray=%0d",
      test_name, direct_chains, direct_chains_near, direct_gap_min, direct_time_max,
      direct_latched_reads, direct_change_known, follow_stray);
  pairs_near = 0;
  foreach (direct_near[k, j]) pairs_near += direct_near[k][j] > 0;
  $display("MEASURE %s pair_kinds_near=%0d/%0d", test_name, pairs_near, FIRST_KINDS * DIRECT_KINDS);
  for (int k = 0; k < FIRST_KINDS; k++) begin
    kind = follow_first_e'(k);
    for (int j = 0; j < DIRECT_KINDS; j++) begin
      dkind = direct_kind_e'(j);
      check(direct_near[k][j] > 0, $sformatf(
            "no %s started within %0d cycles of the dispatch of %s",
            dkind.name(),
            LATENCY,
            kind.name()
            ));
    end
  end
  check(direct_change_known > 0, "no pending change time compared");
endtask
