// COMMANDS RIGHT AFTER A COMMAND
// Handle, filter, meter, ATS scheduler and group, and recovery function
// FOLLOW_ID carry one null-identified stream. The first command of a chain
// works on a row of the identification, filter or gate tables, and the
// counter commands after it read the counters of FOLLOW_ID.
localparam int unsigned FOLLOW_ID = 20;
localparam int unsigned FOLLOW_SPARE_FILTER = 30;
localparam int unsigned FOLLOW_SPARE_HANDLE = 3_000;
localparam int unsigned FOLLOW_GATE = 5;
localparam int unsigned FOLLOW_NEAR = 40;  // cycles from the dispatch of the command before
localparam int unsigned FOLLOW_QUIET = 2 * LATENCY + 16;
localparam int unsigned FOLLOW_DISPATCH_LIMIT = 2_000;
localparam int unsigned FOLLOW_ROUNDS = 2;
localparam int unsigned FOLLOW_RUNS = 12;
localparam int unsigned FOLLOW_RUN_LENGTH = 8;
localparam int unsigned FOLLOW_TABLES = 4;
localparam int unsigned FOLLOW_REFILL = 300;

typedef enum int unsigned {
  FIRST_SID_READ,
  FIRST_SID_WRITE,
  FIRST_CAM_READ,
  FIRST_CAM_WRITE,
  FIRST_IDX_READ,
  FIRST_IDX_WRITE,
  FIRST_FILTER_READ,
  FIRST_FILTER_WRITE,
  FIRST_FILTER_CLEAR,
  FIRST_GATE_CLEAR,
  FIRST_KINDS
} follow_first_e;

int unsigned follow_way_own;  // command index of the stream's way row
int unsigned follow_way_spare;
int unsigned follow_near[FIRST_KINDS][FOLLOW_TABLES];
int unsigned follow_links;
int unsigned follow_links_near;
int unsigned follow_dispatched_near;
int unsigned follow_counters;
int unsigned follow_stray;
longint unsigned follow_issue_gap_max;

// Counters that the traffic moves, by table
function automatic int unsigned follow_counter(table_e tbl, int unsigned k);
  /*verilator no_inline_task*/
  int unsigned live_filter[4] = '{FCNT_MATCH, FCNT_PASS, FCNT_SDU_PASS, FCNT_RED};
  int unsigned live_seq[4] = '{SCNT_PASSED, SCNT_DISCARDED, SCNT_ROGUE, SCNT_LOST};
  case (tbl)
    TBL_FILTER_CNT: return FOLLOW_ID * 8 + live_filter[k%4];
    TBL_METER_CNT: return FOLLOW_ID * 4 + k % NUM_METER_CNT;
    TBL_SEQ_CNT: return FOLLOW_ID * NUM_SEQ_CNT + live_seq[k%4];
    default: return FOLLOW_ID * NUM_ATS_CNT + k % NUM_ATS_CNT;
  endcase
endfunction

function automatic table_e follow_table(int unsigned t);
  /*verilator no_inline_task*/
  case (t % FOLLOW_TABLES)
    0: return TBL_FILTER_CNT;
    1: return TBL_METER_CNT;
    2: return TBL_SEQ_CNT;
    default: return TBL_ATS_CNT;
  endcase
endfunction

function automatic bit follow_is_counter(table_e tbl);
  /*verilator no_inline_task*/
  return tbl inside {TBL_FILTER_CNT, TBL_METER_CNT, TBL_SEQ_CNT, TBL_ATS_CNT};
endfunction

function automatic cmd_t follow_cmd(cmd_op_e op, table_e tbl, int unsigned index,
                                    logic [DATA_W-1:0] wdata = '0);
  cmd_t c;
  c        = '0;
  c.op     = op;
  c.tbl    = tbl;
  c.index  = INDEX_W'(index);
  c.inject = model.ecc_inject;
  c.wdata  = wdata;
  return c;
endfunction

function automatic int unsigned follow_row_bits(table_e tbl);
  /*verilator no_inline_task*/
  case (tbl)
    TBL_SID_WAY: return $bits(sid_way_row_t);
    TBL_SID_CAM: return $bits(sid_cam_row_t);
    TBL_FILTER_IDX: return $bits(filter_idx_t);
    TBL_FILTER: return $bits(filter_cfg_t);
    TBL_GATE_ADMIN: return $bits(gate_entry_t);
    TBL_GATE_CFG: return $bits(gate_cfg_t);
    default: return 0;
  endcase
endfunction

// The writes alternate between a row and an empty one, on rows that no
// frame uses
function automatic cmd_t follow_first(follow_first_e kind, int unsigned round);
  sid_way_row_t way;
  sid_cam_row_t cam;
  filter_idx_t  entry;
  way = '0;
  way.valid = round % 2 == 0;
  way.port_mask = '1;
  way.handle = HANDLE_W'(FOLLOW_SPARE_HANDLE);
  way.key_half = HALF_KEY_W'({6{scramble(round, 40)}});
  cam = '0;
  cam.valid = round % 2 == 0;
  cam.port_mask = '1;
  cam.handle = HANDLE_W'(FOLLOW_SPARE_HANDLE);
  cam.key = KEY_W'({12{scramble(round, 41)}});
  entry.valid = 1;
  entry.filter_id = FILTER_W'(FOLLOW_SPARE_FILTER);
  case (kind)
    FIRST_SID_READ: return follow_cmd(CMD_READ, TBL_SID_WAY, follow_way_own);
    FIRST_SID_WRITE: return follow_cmd(CMD_WRITE, TBL_SID_WAY, follow_way_spare, DATA_W'(way));
    FIRST_CAM_READ: return follow_cmd(CMD_READ, TBL_SID_CAM, SID_CAM_DEPTH - 1);
    FIRST_CAM_WRITE: return follow_cmd(CMD_WRITE, TBL_SID_CAM, SID_CAM_DEPTH - 1, DATA_W'(cam));
    FIRST_IDX_READ: return follow_cmd(CMD_READ, TBL_FILTER_IDX, FOLLOW_ID * NUM_PRIOS + round % 8);
    FIRST_IDX_WRITE: begin
      return follow_cmd(CMD_WRITE, TBL_FILTER_IDX, FOLLOW_SPARE_HANDLE * NUM_PRIOS + round % 8,
                        DATA_W'(entry));
    end
    FIRST_FILTER_READ: return follow_cmd(CMD_READ, TBL_FILTER, FOLLOW_ID);
    FIRST_FILTER_WRITE: begin
      return follow_cmd(CMD_WRITE, TBL_FILTER, FOLLOW_SPARE_FILTER,
                        DATA_W'(filter_cfg(64 + round, 0, -1, -1)));
    end
    FIRST_FILTER_CLEAR: return follow_cmd(CMD_CLEAR, TBL_FILTER, FOLLOW_ID);
    default: return follow_cmd(CMD_CLEAR, TBL_GATE_ST, FOLLOW_GATE);
  endcase
endfunction

function automatic void follow_writes(cmd_t c, output logic [15:0] addr[$],
                                      output logic [31:0] data[$]);
  addr.delete();
  data.delete();
  if (c.op == CMD_WRITE) begin
    for (int k = 0; k < words_of(follow_row_bits(c.tbl)); k++) begin
      addr.push_back(REG_DATA + 16'(4 * k));
      data.push_back(c.wdata[32*k+:32]);
    end
  end
  addr.push_back(REG_CMD_INDEX);
  data.push_back(32'(c.index));
  addr.push_back(REG_CMD);
  data.push_back({19'd0, 5'(c.tbl), 4'd0, 4'(c.op)});
endfunction

task automatic follow_burst(cmd_t c);
  logic [15:0] addr [$];
  logic [31:0] data [$];
  logic [ 1:0] resp [$];
  bit          lost;
  follow_writes(c, addr, data);
  axi_write_burst(addr, data, resp, lost);
  check(!lost, "command writes lost");
  foreach (resp[i]) begin
    check(resp[i] == RESP_OKAY, $sformatf("write of 0x%04h answered %0d", addr[i], resp[i]));
  end
endtask

// BACK-TO-BACK CHAIN
// While a command runs, the host reads DATA[0] and CMD_STATUS and writes the
// index and CMD of the next command. The block holds the read of DATA[0] and
// both writes until the command completes, so the next command starts as
// soon as the block allows. Each command is taken into the model at its
// dispatch, from the dispatch trace.
task automatic follow_chain(cmd_t chain[$], output bit issued_near[$]);
  longint unsigned              disp          [$];
  cmd_err_e                     exp_err       [$];
  logic            [DATA_W-1:0] exp_data      [$];
  bit                           exp_valid     [$];
  logic            [      31:0] word          [$];
  logic            [      31:0] status        [$];
  longint unsigned              started       [$];
  longint unsigned              done          [$];
  longint unsigned              base;
  bit                           dispatch_lost;

  // The monitor may log the response of the read before the chain after
  // this process resumes, so the log starts one cycle later.
  @(posedge clk);
  issued_near.delete();
  bus_r_log.delete();
  bus_b_log.delete();
  bus_log_on = 1;
  base = commands_dispatched;
  dispatch_lost = 0;
  order_begin(chain[0]);
  fork
    begin
      longint unsigned              deadline;
      cmd_err_e                     err;
      logic            [DATA_W-1:0] data;
      bit                           valid;
      for (int i = 0; i < chain.size() && !dispatch_lost; i++) begin
        deadline = cycle + FOLLOW_DISPATCH_LIMIT;
        wait (commands_dispatched > base + i || cycle > deadline);
        // The held reads of a command that is never dispatched are never
        // answered, so the test ends here.
        if (commands_dispatched <= base + i) begin
          fail($sformatf("command %0d of a chain not dispatched", i));
          dispatch_lost = 1;
          finish_test();
        end else begin
          disp.push_back(cmd_op_cycle);
          err = order_end(ptp_now(), data, valid);
          exp_err.push_back(err);
          exp_data.push_back(data);
          exp_valid.push_back(valid);
          if (i + 1 < chain.size()) order_begin(chain[i+1]);
        end
      end
    end
    begin
      logic [31:0] value;
      logic [ 1:0] resp;
      follow_burst(chain[0]);
      for (int i = 0; i < chain.size(); i++) begin
        fork
          begin
            axi_read(REG_DATA, value, resp);
            word.push_back(value);
            axi_read(REG_CMD_STATUS, value, resp);
            status.push_back(value);
          end
          begin
            if (i + 1 < chain.size()) follow_burst(chain[i+1]);
          end
        join
      end
    end
  join
  bus_log_on = 0;

  // Start of each command from the BVALID of its CMD write, completion from
  // the RVALID of its held DATA[0] read
  foreach (bus_b_log[i]) begin
    if (bus_b_log[i].addr == REG_CMD) started.push_back(bus_b_log[i].cycle - 2);
  end
  foreach (bus_r_log[i]) begin
    if (bus_r_log[i].addr == REG_DATA) done.push_back(bus_r_log[i].cycle - 2);
  end
  check(started.size() == chain.size() && done.size() == chain.size(), $sformatf(
        "chain of %0d commands: %0d CMD writes and %0d DATA reads answered",
        chain.size(),
        started.size(),
        done.size()
        ));
  if (started.size() != chain.size() || done.size() != chain.size()) return;

  foreach (chain[i]) begin
    if (trace) begin
      $display(
          "FOLLOW %0d %s %s[%0d] started %0d dispatched %0d answered %0d data %0d expected %0d", i,
          chain[i].op.name(), chain[i].tbl.name(), chain[i].index, started[i], disp[i], done[i],
          word[i], exp_data[i][31:0]);
    end
    host_commands++;
    command_cover.sample(chain[i].op, chain[i].tbl, cmd_err_e'(status[i][6:4]));
    check(done[i] > disp[i], $sformatf(
          "%s on %s[%0d] dispatched in cycle %0d answered in cycle %0d",
          chain[i].op.name(),
          chain[i].tbl.name(),
          chain[i].index,
          disp[i],
          done[i]
          ));
    check(status[i][6:4] == exp_err[i], $sformatf(
          "%s on %s[%0d]: error %0d, expected %s",
          chain[i].op.name(),
          chain[i].tbl.name(),
          chain[i].index,
          status[i][6:4],
          exp_err[i].name()
          ));
    if (chain[i].op inside {CMD_READ, CMD_READ_CLEAR} && exp_valid[i]) begin
      check(word[i] == exp_data[i][31:0], $sformatf(
            "%s on %s[%0d] dispatched in cycle %0d: %0d, expected %0d",
            chain[i].op.name(),
            chain[i].tbl.name(),
            chain[i].index,
            disp[i],
            word[i],
            exp_data[i][31:0]
            ));
      if (follow_is_counter(chain[i].tbl)) begin
        follow_counters++;
        check(exp_data[i][CNT_W-1:32] == 0, "counter beyond DATA[0]");
      end
    end
    if (i == 0) continue;

    // The read that waits for a command must be answered before the next one
    // starts, or it may carry the next one's result.
    follow_links++;
    check(done[i-1] < started[i], $sformatf(
          "DATA[0] of command %0d read in cycle %0d, command %0d started in cycle %0d",
          i - 1,
          done[i-1],
          i,
          started[i]
          ));
    if (started[i] - done[i-1] > follow_issue_gap_max) begin
      follow_issue_gap_max = started[i] - done[i-1];
    end
    issued_near.push_back(started[i] < disp[i-1] + FOLLOW_NEAR);
    if (issued_near[i-1]) follow_links_near++;
    if (disp[i] < disp[i-1] + FOLLOW_NEAR) follow_dispatched_near++;
  end
  follow_quiet(word[chain.size()-1], status[chain.size()-1]);
endtask

// With no command running, no command may complete. IRQ_CMD_DONE stays
// clear after its clear, and DATA and CMD_STATUS keep the last result.
task automatic follow_quiet(logic [31:0] last_word, logic [31:0] last_status);
  logic [31:0] value;
  reg_write(REG_INT_STATUS, 32'd1 << IRQ_CMD_DONE);
  for (int k = 0; k < FOLLOW_QUIET; k++) begin
    @(posedge clk);
    if (irq) begin
      follow_stray++;
      fail($sformatf("command done raised %0d cycles after its clear with no command running", k));
      break;
    end
  end
  reg_read(REG_CMD_STATUS, value);
  check(!value[0] && value[6:4] == last_status[6:4], $sformatf(
        "CMD_STATUS 0x%02h with no command running, 0x%02h before", value[6:0], last_status[6:0]));
  reg_read(REG_DATA, value);
  check(value == last_word, $sformatf(
        "DATA[0] %0d with no command running, %0d after the last command", value, last_word));
endtask

// SETUP AND CHECKS
task automatic follow_setup();
  logic        [KEY_W-1:0] key;
  int unsigned             row;
  stream_setup(FOLLOW_ID, 0, filter_cfg(0, 0, -1, FOLLOW_ID, FOLLOW_ID));
  meter_commit(FOLLOW_ID, meter_cfg(MODE_RFC2698, 5 * GBPS, 20_000, 10 * GBPS, 40_000), 1);
  ats_group_write(FOLLOW_ID, 20_000);
  ats_sched_write(FOLLOW_ID, ats_cfg(1, FOLLOW_ID, 8 * GBPS, 20_000));
  seq_cfg_write(FOLLOW_ID, seq_cfg(SEQ_ALG_VECTOR, 32, 0, 100_000));
  seq_map_write(FOLLOW_ID, FOLLOW_ID);
  filter_write(FOLLOW_SPARE_FILTER, filter_cfg(64, 0, -1, -1));

  key = key_of(stream_desc(FOLLOW_ID, 0), 0);
  follow_way_own = 0;
  for (int w = SID_WAYS - 1; w >= 0; w--) begin
    row = model.sid.row_of(w, key);
    if (model.sid.way_row[w][row].valid) follow_way_own = w * ROWS + row;
  end
  row = (model.sid.row_of(SID_WAYS - 1, key) + 7) % ROWS;
  follow_way_spare = (SID_WAYS - 1) * ROWS + row;
  check(model.sid.way_row[SID_WAYS-1][row].valid == 0, "spare way row taken");
  check(model.sid.cam[SID_CAM_DEPTH-1].valid == 0, "spare CAM entry taken");

  foreach (follow_near[k, t]) follow_near[k][t] = 0;
  follow_links = 0;
  follow_links_near = 0;
  follow_dispatched_near = 0;
  follow_counters = 0;
  follow_stray = 0;
  follow_issue_gap_max = 0;
endtask

// Every port sends the stream numbered, minimum frames at line rate
task automatic follow_traffic();
  for (int p = 0; p < NUM_PORTS; p++) begin
    ports[p].round_robin = 1;
    ports[p].seq_on = 1;
    if (ports[p].seq_next.size() == 0) ports[p].seq_next.push_back(16'd100);
    traffic_on(p, FOLLOW_ID, 1, 0, MIN_FRAME, MIN_FRAME, 0);
  end
endtask

// With the ports idle, a burst of frames before each chain gives the
// counters values to read
task automatic follow_refill();
  follow_traffic();
  run_cycles(FOLLOW_REFILL);
  drain();
endtask

task automatic follow_check_all();
  for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, FOLLOW_ID * 8 + c);
  for (int c = 0; c < NUM_METER_CNT; c++) counter_check(TBL_METER_CNT, FOLLOW_ID * 4 + c);
  seq_function_check(FOLLOW_ID);
  ats_counters_check(FOLLOW_ID);
  meter_state_check(FOLLOW_ID);
  ats_state_check(FOLLOW_ID);
endtask

// TEST
// Each first command followed by a read or read-and-clear of each counter
// table, then runs of counter commands back to back, some behind a first
// command. Under traffic every port floods the stream, and with idle set the
// ports are quiet during each chain.
task automatic test_cmd_follow(bit idle);
  cmd_t          chain      [$];
  bit            issued_near[$];
  table_e        tbl;
  cmd_op_e       op;
  int unsigned   step;
  follow_first_e kind;
  int unsigned   pairs_near;
  start_block();
  reg_write(REG_INT_ENABLE, 32'd1 << IRQ_CMD_DONE);
  follow_setup();
  if (!idle) begin
    follow_traffic();
    run_cycles(2_000);
  end

  // Pairs
  for (int round = 0; round < FOLLOW_ROUNDS; round++) begin
    for (int k = 0; k < FIRST_KINDS; k++) begin
      for (int t = 0; t < FOLLOW_TABLES; t++) begin
        if (idle) follow_refill();
        tbl = follow_table(t);
        op  = (round + k + t) % 2 ? CMD_READ : CMD_READ_CLEAR;
        chain.delete();
        chain.push_back(follow_first(follow_first_e'(k), round));
        chain.push_back(follow_cmd(op, tbl, follow_counter(tbl, round + k)));
        follow_chain(chain, issued_near);
        if (issued_near.size() > 0 && issued_near[0]) follow_near[k][t]++;
      end
    end
  end

  // Runs
  step = 0;
  for (int run = 0; run < FOLLOW_RUNS; run++) begin
    if (idle) follow_refill();
    chain.delete();
    if (run % 3 != 2) chain.push_back(follow_first(follow_first_e'(run % FIRST_KINDS), run));
    for (int i = 0; i < FOLLOW_RUN_LENGTH; i++) begin
      tbl = follow_table(step / 2);
      op  = step % 3 == 2 ? CMD_READ : CMD_READ_CLEAR;
      chain.push_back(follow_cmd(op, tbl, follow_counter(tbl, step / 8)));
      step++;
    end
    follow_chain(chain, issued_near);
  end

  drain();
  follow_check_all();
  $display(
      "MEASURE %s links=%0d issued_near=%0d dispatched_near=%0d issue_gap_max=%0d counters=%0d stray=%0d",
      test_name, follow_links, follow_links_near, follow_dispatched_near, follow_issue_gap_max,
      follow_counters, follow_stray);
  pairs_near = 0;
  foreach (follow_near[k, t]) pairs_near += follow_near[k][t] > 0;
  $display("MEASURE %s pair_kinds_near=%0d/%0d", test_name, pairs_near,
           FIRST_KINDS * FOLLOW_TABLES);
  for (int k = 0; k < FIRST_KINDS; k++) begin
    kind = follow_first_e'(k);
    for (int t = 0; t < FOLLOW_TABLES; t++) begin
      tbl = follow_table(t);
      check(follow_near[k][t] > 0, $sformatf(
            "no %s command issued within %0d cycles of the dispatch of %s",
            tbl.name(),
            FOLLOW_NEAR,
            kind.name()
            ));
    end
  end
  check(follow_counters > 0, "no counter compared");
endtask
