// AXI4-LITE HOST
// Each write offers address and data together and the next one follows as
// soon as the slave takes them, so a burst runs at the slave's full rate
// while the responses are counted as they arrive. An access that is still
// open when the block enters reset is dropped by the block and never
// answered, so the host gives it up and reports it lost.
task automatic axi_write_burst(input logic [15:0] addr[$], input logic [31:0] data[$],
                               output logic [1:0] resp[$], output bit lost);
  int unsigned address_next;
  int unsigned data_next;
  int unsigned answered;
  bit          live;
  resp.delete();
  lost = 0;
  live = 0;
  address_next = 0;
  data_next = 0;
  answered = 0;
  if (addr.size() == 0) return;
  axi_awaddr  <= addr[0];
  axi_awvalid <= 1;
  axi_wdata   <= data[0];
  axi_wstrb   <= 4'hF;
  axi_wvalid  <= 1;
  while (answered < addr.size()) begin
    @(posedge clk);
    if (rst_int !== 1'b1) begin
      if (live) begin
        axi_awvalid <= 0;
        axi_wvalid  <= 0;
        lost = 1;
        return;
      end
      continue;
    end
    live = 1;
    if (axi_awvalid && axi_awready) begin
      address_next++;
      if (address_next < addr.size()) axi_awaddr <= addr[address_next];
      else axi_awvalid <= 0;
    end
    if (axi_wvalid && axi_wready) begin
      data_next++;
      if (data_next < data.size()) axi_wdata <= data[data_next];
      else axi_wvalid <= 0;
    end
    if (axi_bvalid && axi_bready) begin
      resp.push_back(axi_bresp);
      answered++;
    end
  end
endtask

task automatic axi_write_lost(input logic [15:0] addr, input logic [31:0] data,
                              output logic [1:0] resp, output bit lost);
  logic [15:0] addr_list[$];
  logic [31:0] data_list[$];
  logic [ 1:0] resp_list[$];
  addr_list.push_back(addr);
  data_list.push_back(data);
  axi_write_burst(addr_list, data_list, resp_list, lost);
  resp = lost ? 2'bxx : resp_list[0];
endtask

task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp);
  bit lost;
  axi_write_lost(addr, data, resp, lost);
  check(!lost, $sformatf("write of 0x%04h lost", addr));
endtask

task automatic axi_read_lost(input logic [15:0] addr, output logic [31:0] data,
                             output logic [1:0] resp, output bit lost);
  bit taken;
  bit live;
  lost  = 0;
  live  = 0;
  taken = 0;
  data  = 'x;
  resp  = 'x;
  axi_araddr  <= addr;
  axi_arvalid <= 1;
  forever begin
    @(posedge clk);
    if (rst_int !== 1'b1) begin
      if (live) begin
        axi_arvalid <= 0;
        lost = 1;
        return;
      end
      continue;
    end
    live = 1;
    if (axi_arvalid && axi_arready) begin
      taken = 1;
      axi_arvalid <= 0;
    end
    if (taken && axi_rvalid && axi_rready) begin
      data = axi_rdata;
      resp = axi_rresp;
      return;
    end
  end
endtask

task automatic axi_read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
  bit lost;
  axi_read_lost(addr, data, resp, lost);
  check(!lost, $sformatf("read of 0x%04h lost", addr));
endtask

task automatic host_write_reg(input logic [15:0] addr, input logic [31:0] data, output bit lost);
  logic [1:0] resp;
  axi_write_lost(addr, data, resp, lost);
  if (lost) return;
  check(resp == RESP_OKAY, $sformatf("write of 0x%04h answered %0d", addr, resp));
  if (addr == REG_INT_ENABLE) model.int_enable = data[NUM_IRQ-1:0];
  if (addr == REG_INT_STATUS) model.int_status_write(data[NUM_IRQ-1:0]);
  if (addr == REG_ECC_INJECT) model.ecc_inject = data[1:0];
endtask

task automatic host_read_reg(input logic [15:0] addr, output logic [31:0] data, output bit lost);
  logic [1:0] resp;
  axi_read_lost(addr, data, resp, lost);
  if (lost) return;
  check(resp == RESP_OKAY, $sformatf("read of 0x%04h answered %0d", addr, resp));
  ats_reg_read(addr, data);
  if (addr == REG_SEQ_TICK_COUNT) begin
    check(data == seq_tick_read_expect(), $sformatf(
          "SEQ_TICK_COUNT read %0d, expected %0d", data, seq_tick_read_expect()));
  end
endtask

task automatic reg_expect(input logic [15:0] addr, input logic [31:0] value, input string what);
  logic [31:0] data;
  reg_read(addr, data);
  check(data == value, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, value));
endtask

task automatic set_port_cfg(int unsigned p, port_cfg_t cfg);
  bit lost;
  reg_write_lost(REG_PORT_CFG + 16'(4 * p), 32'(cfg), lost);
  if (!lost) model.sid.port_cfg[p] = cfg;
endtask

// HOST QUEUE
host_request_t host_queue[$];
host_reply_t host_replies[int unsigned];
int unsigned host_issued = 0;
int unsigned host_served = 0;

// Register writes that follow the CMD write of a command in its burst, by
// request ticket
logic [15:0] host_tail_addr[int unsigned][$];
logic [31:0] host_tail_data[int unsigned][$];

// TABLE COMMANDS
localparam int unsigned GATE_CMD_LIMIT = GATES + 16 + 8;
longint unsigned gate_cmd_max;

// A pipeline command is applied to the model at its dispatch, any other at
// its completion, which is when a held read of DATA[0] returns. A
// CMD_CHANGE takes the local time at which it reached the gate instead.
// The data, index and CMD writes go out as one burst, and the read only
// after the last response, because reads are not ordered with writes.
task automatic host_run_cmd(input cmd_op_e op, input table_e tbl, input int unsigned index,
                            input logic [DATA_W-1:0] wdata, input int unsigned words,
                            output cmd_err_e err, output logic [DATA_W-1:0] rdata,
                            output bit lost);
  cmd_t                         cmd;
  cmd_err_e                     exp_err;
  logic            [DATA_W-1:0] exp_data;
  bit                           data_valid;
  logic            [      31:0] word;
  logic            [      31:0] status;
  longint unsigned              issued;
  logic            [      15:0] addr_list  [$];
  logic            [      31:0] data_list  [$];
  logic            [       1:0] resp_list  [$];

  err = CERR_NONE;
  rdata = '0;
  cmd = '0;
  cmd.op = op;
  cmd.tbl = tbl;
  cmd.index = index;
  cmd.inject = model.ecc_inject;
  cmd.wdata = wdata;
  if (op inside {CMD_WRITE, CMD_COMMIT, CMD_LOOKUP}) begin
    for (int k = 0; k < words; k++) begin
      addr_list.push_back(REG_DATA + 16'(4 * k));
      data_list.push_back(wdata[32*k+:32]);
    end
  end
  addr_list.push_back(REG_CMD_INDEX);
  data_list.push_back(32'(index));
  addr_list.push_back(REG_CMD);
  data_list.push_back({19'd0, 5'(tbl), 4'd0, 4'(op)});
  if (host_tail_addr.exists(host_served)) begin
    addr_list = {addr_list, host_tail_addr[host_served]};
    data_list = {data_list, host_tail_data[host_served]};
    host_tail_addr.delete(host_served);
    host_tail_data.delete(host_served);
  end
  order_begin(cmd);
  axi_write_burst(addr_list, data_list, resp_list, lost);
  if (lost) return;
  foreach (resp_list[i]) begin
    check(resp_list[i] == RESP_OKAY, $sformatf(
          "write of 0x%04h answered %0d", addr_list[i], resp_list[i]));
  end
  issued = cycle;
  host_read_reg(REG_DATA, word, lost);
  if (lost) return;

  // Direct gate commands complete within GATES + 16 cycles, plus the host's
  // own read of the held register.
  if (tbl inside {TBL_GATE_ADMIN, TBL_GATE_OPER, TBL_GATE_CFG, TBL_GATE_ST} && op != CMD_CLEAR) begin
    if (cycle - issued > gate_cmd_max) gate_cmd_max = cycle - issued;
    check(cycle - issued <= GATE_CMD_LIMIT, $sformatf(
          "%s on %s[%0d] took %0d cycles", op.name(), tbl.name(), index, cycle - issued));
  end
  exp_err = order_end(op == CMD_CHANGE && tbl == TBL_GATE_CFG ? cmd_ref_local : ptp_now(),
                      exp_data, data_valid);
  host_commands++;

  host_read_reg(REG_CMD_STATUS, status, lost);
  if (lost) return;
  err = cmd_err_e'(status[6:4]);
  command_cover.sample(op, tbl, err);
  if (tbl inside {[TBL_SEQ_MAP : TBL_SEQ_CNT]}) seq_command_cover.sample(tbl, err);
  if (tbl inside {[TBL_ATS_CFG : TBL_ATS_CNT], TBL_ENV_ST + 1}) begin
    ats_command_cover.sample(ats_cmd_case(op, tbl, index, err));
  end
  check(!status[0], "command still busy after its held read");
  check(err == exp_err, $sformatf(
        "command %s on %s[%0d]: error %s, expected %s",
        op.name(),
        tbl.name(),
        index,
        err.name(),
        exp_err.name()
        ));
  rdata = '0;
  rdata[31:0] = word;
  if (op inside {CMD_READ, CMD_READ_CLEAR, CMD_LOOKUP} && err == CERR_NONE) begin
    for (int k = 1; k < words; k++) begin
      host_read_reg(REG_DATA + 16'(4 * k), word, lost);
      if (lost) return;
      rdata[32*k+:32] = word;
    end

    // Meter, gate and recovery state are compared by their own checks
    if (data_valid && tbl == TBL_SEQ_ST) seq_state_compare(index, rdata, exp_data);
    if (data_valid && !(tbl inside {TBL_METER_ST, TBL_GATE_ST, TBL_SEQ_ST, TBL_ENV_ST})) begin
      for (int k = 0; k < words; k++) begin
        check(rdata[32*k+:32] == exp_data[32*k+:32], $sformatf(
              "%s of %s[%0d] word %0d: 0x%08h, expected 0x%08h",
              op.name(),
              tbl.name(),
              index,
              k,
              rdata[32*k+:32],
              exp_data[32*k+:32]
              ));
      end
    end
  end
endtask

// HOST DRIVER
// Every register access and table command of the tests runs in this one
// process. Calls only queue a request and wait for its reply, which keeps
// the host code out of every call site when tasks are inlined.
task automatic host_request(input host_request_t request, output host_reply_t reply);
  int unsigned ticket;
  ticket = host_issued;
  host_issued++;
  host_queue.push_back(request);
  // The same as wait (host_served > ticket). Verilator inlines this task at
  // every call, and a wait on the local ticket made each copy a trigger of
  // its own, evaluated at every step: over 1,500 in a build of 47 tests,
  // which ran the tests two to three times slower and made the verilation of
  // every test together need more than 12 GB. A wait on host_served alone is
  // one trigger for all copies.
  while (host_served <= ticket) @(host_served);
  reply = host_replies[ticket];
  host_replies.delete(ticket);
endtask

initial begin : host_driver
  host_request_t request;
  host_reply_t   reply;
  forever begin
    wait (host_served != host_issued);
    request     = host_queue.pop_front();
    reply.data  = '0;
    reply.err   = CERR_NONE;
    reply.rdata = '0;
    reply.lost  = 0;
    case (request.kind)
      HOST_WRITE: host_write_reg(request.addr, request.data, reply.lost);
      HOST_READ:  host_read_reg(request.addr, reply.data, reply.lost);
      default: begin
        host_run_cmd(request.op, request.tbl, request.index, request.wdata, request.words,
                     reply.err, reply.rdata, reply.lost);
      end
    endcase
    host_replies[host_served] = reply;
    host_served++;

    // The monitor drops the order state of a lost command at the same edge,
    // so the next command starts one cycle later
    if (reply.lost) @(posedge clk);
  end
end

function automatic host_request_t blank_request();
  /*verilator no_inline_task*/
  host_request_t request;
  request.kind  = HOST_READ;
  request.addr  = '0;
  request.data  = '0;
  request.op    = CMD_READ;
  request.tbl   = TBL_SID_WAY;
  request.index = 0;
  request.wdata = '0;
  request.words = 0;
  return request;
endfunction

task automatic reg_write_lost(input logic [15:0] addr, input logic [31:0] data, output bit lost);
  host_request_t request;
  host_reply_t   reply;
  request      = blank_request();
  request.kind = HOST_WRITE;
  request.addr = addr;
  request.data = data;
  host_request(request, reply);
  lost = reply.lost;
endtask

task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
  bit lost;
  reg_write_lost(addr, data, lost);
endtask

task automatic reg_read_lost(input logic [15:0] addr, output logic [31:0] data, output bit lost);
  host_request_t request;
  host_reply_t   reply;
  request      = blank_request();
  request.kind = HOST_READ;
  request.addr = addr;
  host_request(request, reply);
  data = reply.data;
  lost = reply.lost;
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  bit lost;
  reg_read_lost(addr, data, lost);
endtask

task automatic host_cmd(input cmd_op_e op, input table_e tbl, input int unsigned index,
                        input logic [DATA_W-1:0] wdata, input int unsigned words,
                        output cmd_err_e err, output logic [DATA_W-1:0] rdata);
  host_request_t request;
  host_reply_t   reply;
  request       = blank_request();
  request.kind  = HOST_CMD;
  request.op    = op;
  request.tbl   = tbl;
  request.index = index;
  request.wdata = wdata;
  request.words = words;
  host_request(request, reply);
  err   = reply.err;
  rdata = reply.rdata;
endtask

// A command whose burst goes on with writes of the ATS time registers, so
// that a load can take hold while the command is in the pipeline. Only the
// monitor applies these writes to the model.
task automatic host_cmd_tail(input cmd_op_e op, input table_e tbl, input int unsigned index,
                             input logic [DATA_W-1:0] wdata, input int unsigned words,
                             input logic [15:0] tail_addr[$], input logic [31:0] tail_data[$],
                             output cmd_err_e err, output logic [DATA_W-1:0] rdata);
  host_tail_addr[host_issued] = tail_addr;
  host_tail_data[host_issued] = tail_data;
  host_cmd(op, tbl, index, wdata, words, err, rdata);
endtask

function automatic int unsigned words_of(int unsigned bits);
  /*verilator no_inline_task*/
  return (bits + 31) / 32;
endfunction

task automatic table_write(table_e tbl, int unsigned index, logic [DATA_W-1:0] row,
                           int unsigned bits);
  cmd_err_e              err;
  logic     [DATA_W-1:0] rdata;
  host_cmd(CMD_WRITE, tbl, index, row, words_of(bits), err, rdata);
endtask

task automatic table_read(table_e tbl, int unsigned index, int unsigned bits,
                          output logic [DATA_W-1:0] rdata);
  cmd_err_e err;
  host_cmd(CMD_READ, tbl, index, '0, words_of(bits), err, rdata);
endtask

// Meter state read-back against the model at the read's dispatch
task automatic meter_state_check(int unsigned m);
  cmd_err_e                  err;
  logic         [DATA_W-1:0] rdata;
  meter_state_t              seen;
  meter_state_t              exp;
  bit                        latch;
  bit                        exp_latch;
  host_cmd(CMD_READ, TBL_METER_ST, m, '0, words_of($bits(meter_state_t) + 1), err, rdata);
  seen = rdata[$bits(meter_state_t)-1:0];
  latch = rdata[$bits(meter_state_t)];
  exp = cmd_exp_data[$bits(meter_state_t)-1:0];
  exp_latch = cmd_exp_data[$bits(meter_state_t)];
  checks++;
  if (seen != exp || latch != exp_latch) begin
    bucket_mismatches++;
    fail($sformatf(
         "meter %0d state C %0d E %0d t %0d latch %0d, expected C %0d E %0d t %0d latch %0d",
         m,
         seen.c_bucket,
         seen.e_bucket,
         seen.t_last,
         latch,
         exp.c_bucket,
         exp.e_bucket,
         exp.t_last,
         exp_latch
         ));
  end
endtask

task automatic counter_read(table_e tbl, int unsigned index, bit clear,
                            output logic [CNT_W-1:0] value);
  cmd_err_e              err;
  logic     [DATA_W-1:0] rdata;
  host_cmd(clear ? CMD_READ_CLEAR : CMD_READ, tbl, index, '0, 2, err, rdata);
  value = rdata[CNT_W-1:0];
endtask

task automatic counter_check(table_e tbl, int unsigned index);
  logic [CNT_W-1:0] value;
  logic [CNT_W-1:0] exp;
  exp = model.stats.read(tbl, index, 0);
  counter_read(tbl, index, 0, value);
  check(value == exp, $sformatf("%s[%0d] = %0d, expected %0d", tbl.name(), index, value, exp));
endtask

task automatic simple_cmd(cmd_op_e op, table_e tbl, int unsigned index, logic [DATA_W-1:0] wdata,
                          int unsigned bits, cmd_err_e exp_err);
  cmd_err_e              err;
  logic     [DATA_W-1:0] rdata;
  host_cmd(op, tbl, index, wdata, words_of(bits), err, rdata);
  check(err == exp_err, $sformatf(
        "%s on %s[%0d] gave %s, test expects %s",
        op.name(),
        tbl.name(),
        index,
        err.name(),
        exp_err.name()
        ));
endtask
