// GATE CHANGE COMPLETED IN VISITS THAT SERVE COMMANDS
// Eight gates move from two closed entries to an open list, each at its own
// ConfigChangeTime C, in two passes. From C - 4 us to C + 4 us the host keeps
// a command of the gate in every engine visit, a refused configuration write
// or cancel but for one status read after the bound, with refused list
// writes between them in some windows. The change must still complete within
// GATES + 16 cycles after the local time reaches C.
localparam int unsigned SERVED_COUNT = 8;
localparam int unsigned SERVED_GATE[SERVED_COUNT] = '{33, 97, 1, 122, 64, 17, 110, 50};
localparam int unsigned SERVED_PASSES = 2;
localparam int unsigned SERVED_ROUND = GATES > 16 ? GATES : 16;  // engine round, cycles
localparam int unsigned SERVED_BOUND = GATES + 16;
localparam int unsigned SERVED_WATCH = 2_000;  // cycles after C
localparam longint unsigned SERVED_BEFORE = 4_000;
localparam longint unsigned SERVED_AFTER = 4_000;
localparam longint unsigned SERVED_CLEAR = 6_000;  // ahead of C
localparam longint unsigned SERVED_SPACING = 40_000;  // between the changes of a pass
localparam longint unsigned SERVED_SETUP = 60_000;  // configuration writes and commands
localparam longint unsigned SERVED_CYCLE = 18_000;
localparam longint unsigned SERVED_INTERVAL[3] = '{2_000, 6_000, 10_000};
localparam longint unsigned SERVED_OLD_CYCLE = 16_000;
localparam longint unsigned SERVED_OLD_INTERVAL = 8_000;
localparam int unsigned SERVED_PROBES = 8;
localparam longint signed SERVED_PROBE[SERVED_PROBES] = '{
    -1, 0, 1_999, 2_000, 7_999, 8_000, 17_999, 18_000
};

// The copy-back takes at least GATE_LIST visits after the one that completes
// the change, so every admin write of a window is refused. Without waiting
// list commands it takes at most 75 visits over the share of visits that the
// schedule leaves it. These lists fetch at most four times per 16,000 ns, a
// share of 0.33, which gives 113 visits (151 us). Each list write of a window
// can add one visit.
localparam longint unsigned SERVED_COPY_MIN = (GATE_LIST * SERVED_ROUND * CYCLE_PS) / PS_PER_NS;
localparam longint unsigned SERVED_COPY_SPAN = 200_000;

typedef enum int unsigned {
  SERVED_CFG_WRITE,
  SERVED_CANCEL,
  SERVED_MIXED  // configuration and list writes in turn
} served_kind_e;
localparam int unsigned SERVED_KINDS = 3;

// ROUND STATE
int unsigned served_pass;
int unsigned served_gate;
served_kind_e served_kind;
bit served_list_next;
longint unsigned served_change;
longint unsigned served_c_cycle;  // first cycle with the local time at C
int served_irq_rise;
bit served_irq_early;
longint unsigned served_irq_early_time;
gate_cfg_t served_admin[int unsigned];  // admin configuration by gate
longint unsigned served_done[$];  // completion cycles of the commands served in visits
int unsigned served_refused;
int unsigned served_lists;  // list writes refused
int unsigned served_other;
int served_status_cycles;  // from C to the status read that must show the change done

// TOTALS
int served_irq_all[$];
int unsigned served_by_kind[SERVED_KINDS];
int unsigned served_status_checks;

function automatic gate_entry_t served_entry(int unsigned i);
  /*verilator no_inline_task*/
  return gate_entry(1, i + 1, SERVED_INTERVAL[i], 0);
endfunction

function automatic string served_at(longint unsigned t);
  if (t >= served_change) return $sformatf("C+%0d", t - served_change);
  return $sformatf("C-%0d", served_change - t);
endfunction

// BUS COMMANDS
// Window commands go straight to the bus and not through the model, which
// ends the change at C and does not know that the copy-back then refuses
// admin writes. They are refused writes and cancels and status reads, which
// change nothing, so the model only takes the command interrupts.
task automatic served_command(cmd_op_e op, table_e tbl, int unsigned g, output cmd_err_e err,
                              output logic [DATA_W-1:0] rdata);
  int unsigned              index;
  int unsigned              words;
  logic        [DATA_W-1:0] row;
  logic        [      15:0] addr_list[$];
  logic        [      31:0] data_list[$];
  logic        [       1:0] resp_list[$];
  logic        [      31:0] word;
  logic        [      31:0] status;
  logic        [       1:0] resp;
  longint unsigned          issued;
  bit                       lost;

  row = '0;
  words = 0;
  index = g;
  if (tbl == TBL_GATE_ST) begin
    words = words_of($bits(gate_status_t));
  end else if (tbl == TBL_GATE_ADMIN) begin
    index = g * GATE_LIST;
    row   = DATA_W'(served_entry(0));
    words = words_of($bits(gate_entry_t));
  end else if (op == CMD_WRITE) begin
    row   = DATA_W'(served_admin[g]);
    words = words_of($bits(gate_cfg_t));
  end
  if (op == CMD_WRITE) begin
    for (int k = 0; k < words; k++) begin
      addr_list.push_back(REG_DATA + 16'(4 * k));
      data_list.push_back(row[32*k+:32]);
    end
  end
  addr_list.push_back(REG_CMD_INDEX);
  data_list.push_back(32'(index));
  addr_list.push_back(REG_CMD);
  data_list.push_back({19'd0, 5'(tbl), 4'd0, 4'(op)});

  axi_write_burst(addr_list, data_list, resp_list, lost);
  check(!lost, "command writes lost");
  foreach (resp_list[i]) begin
    check(resp_list[i] == RESP_OKAY, $sformatf(
          "write of 0x%04h answered %0d", addr_list[i], resp_list[i]));
  end
  issued = cycle;
  axi_read(REG_DATA, word, resp);
  if (tbl != TBL_GATE_ADMIN) served_done.push_back(cycle);
  if (cycle - issued > gate_cmd_max) gate_cmd_max = cycle - issued;
  check(cycle - issued <= GATE_CMD_LIMIT, $sformatf(
        "%s on %s[%0d] took %0d cycles", op.name(), tbl.name(), index, cycle - issued));
  axi_read(REG_CMD_STATUS, status, resp);
  err = cmd_err_e'(status[6:4]);
  check(!status[0], "command still busy after its held read");
  rdata = '0;
  rdata[31:0] = word;
  if (op == CMD_READ && err == CERR_NONE) begin
    for (int k = 1; k < words; k++) begin
      axi_read(REG_DATA + 16'(4 * k), word, resp);
      rdata[32*k+:32] = word;
    end
  end
  host_commands++;
  command_cover.sample(op, tbl, err);
  model.int_status[IRQ_CMD_DONE] = 1;
  if (err != CERR_NONE) model.int_status[IRQ_CMD_ERR] = 1;
endtask

task automatic served_refusal();
  cmd_err_e              err;
  cmd_err_e              expected;
  logic     [DATA_W-1:0] rdata;
  cmd_op_e               op;
  table_e                tbl;
  longint unsigned       t_done;
  op = served_kind == SERVED_CANCEL ? CMD_CANCEL : CMD_WRITE;
  tbl = served_kind == SERVED_MIXED && served_list_next ? TBL_GATE_ADMIN : TBL_GATE_CFG;
  if (served_kind == SERVED_MIXED) served_list_next = !served_list_next;
  expected = served_kind == SERVED_CANCEL ? CERR_TOO_LATE : CERR_PENDING;
  served_command(op, tbl, served_gate, err, rdata);
  t_done = ptp_now();
  check(t_done < served_change + SERVED_COPY_MIN, $sformatf(
        "pass %0d gate %0d: command completed at %s, after the earliest end of the copy-back",
        served_pass,
        served_gate,
        served_at(t_done)
        ));
  if (err != expected) served_other++;
  else if (tbl == TBL_GATE_ADMIN) served_lists++;
  else served_refused++;
  check(err == expected, $sformatf(
        "pass %0d gate %0d: %s on %s completed at %s with %s, expected %s",
        served_pass,
        served_gate,
        op.name(),
        tbl.name(),
        served_at(t_done),
        err.name(),
        expected.name()
        ));
endtask

// The status of a read issued from GATES + 16 cycles after C on shows the
// change complete
task automatic served_status(string when);
  cmd_err_e                  err;
  logic         [DATA_W-1:0] rdata;
  gate_status_t              seen;
  gate_status_t              exp;
  gate_cfg_t                 admin;
  longint unsigned           issued;
  bit                        ok;
  issued = cycle;
  check(served_c_cycle != 0 && issued >= served_c_cycle + SERVED_BOUND, $sformatf(
        "pass %0d gate %0d: status read %s issued before the bound", served_pass, served_gate, when
        ));
  served_command(CMD_READ, TBL_GATE_ST, served_gate, err, rdata);
  seen = rdata[$bits(gate_status_t)-1:0];
  model.gate.advance(ptp_now());
  exp = model.gate.status(served_gate);
  admin = served_admin[served_gate];
  ok = err == CERR_NONE && !seen.pending && !seen.change_known && seen.change_time == 0 &&
      seen.oper_valid && seen.oper == admin && !seen.inv_rx_latched && !seen.octets_latched;
  ok &= seen.pending == exp.pending && seen.oper_valid == exp.oper_valid && seen.oper == exp.oper;
  served_status_checks++;
  check(ok, $sformatf(
        {
          "pass %0d gate %0d status read %s, issued %0d cycles after C: %s pending %0d known %0d ",
          "change %s oper valid %0d cycle %0d base %s, expected the change complete ",
          "(model pending %0d)"
        },
        served_pass,
        served_gate,
        when,
        issued - served_c_cycle,
        err.name(),
        seen.pending,
        seen.change_known,
        served_at(seen.change_time),
        seen.oper_valid,
        seen.oper.cycle_time,
        served_at(seen.oper.base_time),
        exp.pending
        ));
endtask

// WINDOW
task automatic served_irq_watch();
  served_irq_rise  = -1;
  served_irq_early = 0;
  do begin
    @(negedge clk);
    if (served_c_cycle == 0 && ptp_now() >= served_change) served_c_cycle = cycle;
    if (irq === 1'b1 && served_irq_rise < 0 && !served_irq_early) begin
      if (served_c_cycle == 0) begin
        served_irq_early = 1;
        served_irq_early_time = ptp_now();
      end else begin
        served_irq_rise = int'(cycle - served_c_cycle);
      end
    end
  end while (served_c_cycle == 0 ||
             (cycle < served_c_cycle + SERVED_WATCH && served_irq_rise < 0));
endtask

// Each command follows as soon as the one before has its answer, so every
// visit of the gate serves one. The list writes between configuration
// writes complete well within a round, which the gap check confirms. Once
// the bound has passed, the next command is a status read.
task automatic served_commands();
  bit read_done;
  read_done = 0;
  served_status_cycles = -1;
  while (ptp_now() < served_change + SERVED_AFTER) begin
    if (!read_done && served_c_cycle != 0 && cycle >= served_c_cycle + SERVED_BOUND) begin
      served_status_cycles = int'(cycle - served_c_cycle);
      served_status("after the bound");
      read_done = 1;
    end else begin
      served_refusal();
    end
  end
  served_status("after the window");
endtask

// No visit from before C to well after it went without a command
function automatic void served_coverage();
  longint unsigned gap_max;
  bit              early;
  bit              late;
  gap_max = 0;
  early   = 0;
  late    = 0;
  foreach (served_done[i]) begin
    if (served_done[i] < served_c_cycle) early = 1;
    if (served_done[i] > served_c_cycle + 2 * SERVED_ROUND) late = 1;
    if (i > 0 && served_done[i] - served_done[i-1] > gap_max) begin
      gap_max = served_done[i] - served_done[i-1];
    end
  end
  check(early && late && gap_max < SERVED_ROUND + SERVED_ROUND / 2, $sformatf(
        {
          "pass %0d gate %0d: commands completed before C %0d, two rounds after it %0d, ",
          "largest gap %0d cycles, so a visit near C may have served none"
        },
        served_pass,
        served_gate,
        early,
        late,
        gap_max
        ));
endfunction

// ROUND
task automatic served_round(int unsigned pass, int unsigned k);
  int unsigned     port;
  longint unsigned ts;
  served_pass = pass;
  served_gate = SERVED_GATE[k];
  served_kind = served_kind_e'((k + pass) % SERVED_KINDS);
  served_list_next = 0;
  served_change = model.gate.change_time(served_gate);
  served_c_cycle = 0;
  served_done.delete();
  served_refused = 0;
  served_lists = 0;
  served_other = 0;

  // Interrupt cleared and frames queued around C
  wait_gate_time(served_change - SERVED_CLEAR);
  reg_write(REG_INT_STATUS, 32'd1 << IRQ_GATE_CHANGE);
  for (int i = 0; i < SERVED_PROBES; i++) begin
    ts   = longint'(served_change) + SERVED_PROBE[i];
    port = (i + k) % NUM_PORTS;
    send(port, stream_desc(served_gate, 1), ts, 300 + $urandom_range(1_200));
  end

  wait_gate_time(served_change - SERVED_BEFORE);
  check(model.gate.pending(served_gate) &&
          model.gate.take_state(served_gate, ptp_now()) == hm_ref_gate::TAKE_YES, $sformatf(
        "pass %0d gate %0d: the change is not surely taken at %s",
        pass,
        served_gate,
        served_at(ptp_now())
        ));
  fork
    served_irq_watch();
    served_commands();
  join
  served_coverage();

  check(!served_irq_early, $sformatf(
        "pass %0d gate %0d: IRQ_GATE_CHANGE on the line at local time %s",
        pass,
        served_gate,
        served_at(served_irq_early_time)
        ));
  check(served_irq_rise >= 0 && served_irq_rise <= SERVED_BOUND, $sformatf(
        "pass %0d gate %0d: IRQ_GATE_CHANGE rose %0d cycles after C, bound %0d",
        pass,
        served_gate,
        served_irq_rise,
        SERVED_BOUND
        ));
  served_irq_all.push_back(served_irq_rise);
  served_by_kind[served_kind]++;
  $display($sformatf({"MEASURE %s pass=%0d gate=%0d kind=%s c_residue=%0d irq_cycles=%0d ",
                      "status_cycles=%0d refused=%0d list_refused=%0d other=%0d"}, test_name, pass,
                       served_gate, served_kind.name(), served_c_cycle % SERVED_ROUND,
                       served_irq_rise, served_status_cycles, served_refused, served_lists,
                       served_other));
endtask

// SETUP
// The change times of a pass lie SERVED_SPACING apart and at a different
// place in the engine round each
task automatic served_changes(int unsigned pass);
  gate_cfg_t       cfg;
  longint unsigned first;
  longint unsigned change;
  int unsigned     g;
  first = ptp_now() + (64'd1 << GATE_REF_ALLOW_LOG2) + SERVED_SETUP;
  for (int k = 0; k < SERVED_COUNT; k++) begin
    g = SERVED_GATE[k];
    change = reach_change_time(first + k * SERVED_SPACING,
                               (40 * (pass * SERVED_COUNT + k)) % SERVED_ROUND);
    if (pass == 0) begin
      for (int i = 0; i < 3; i++) gate_entry_write(g, i, served_entry(i));
    end
    cfg = '0;
    cfg.enable = 1;
    cfg.admin_state = 0;
    cfg.list_len = 3;
    cfg.cycle_time = SERVED_CYCLE;
    cfg.base_time = change;
    served_admin[g] = cfg;
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(cfg), $bits(gate_cfg_t), CERR_NONE);
    hold_change(g);
    check(model.gate.change_time(g) == change, $sformatf(
          "pass %0d gate %0d: change at %0d, expected %0d",
          pass,
          g,
          model.gate.change_time(g),
          change
          ));
  end
endtask

task automatic test_gate_cmd_irq();
  gate_cfg_t       cfg;
  longint unsigned base;
  int              irq_min;
  int              irq_max;
  string           irq_list;
  start_block();
  served_status_checks = 0;
  served_irq_all.delete();
  foreach (served_by_kind[i]) served_by_kind[i] = 0;
  reg_write(REG_INT_ENABLE, 32'd1 << IRQ_GATE_CHANGE);
  for (int k = 0; k < SERVED_COUNT; k++) begin
    stream_setup(SERVED_GATE[k], 1, filter_cfg(0, 0, SERVED_GATE[k], -1));
  end

  // Two closed entries in force
  base = ptp_now() + (64'd1 << GATE_REF_ALLOW_LOG2) + SERVED_SETUP;
  for (int k = 0; k < SERVED_COUNT; k++) begin
    for (int i = 0; i < 2; i++) begin
      gate_entry_write(SERVED_GATE[k], i, gate_entry(0, -1, SERVED_OLD_INTERVAL, 0));
    end
    cfg = '0;
    cfg.enable = 1;
    cfg.list_len = 2;
    cfg.cycle_time = SERVED_OLD_CYCLE;
    cfg.base_time = base;
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, SERVED_GATE[k], DATA_W'(cfg), $bits(gate_cfg_t),
               CERR_NONE);
    hold_change(SERVED_GATE[k]);
  end
  wait_gate_time(base + SERVED_COPY_SPAN);

  // Open list in each pass, then its copy-back
  for (int pass = 0; pass < SERVED_PASSES; pass++) begin
    served_changes(pass);
    for (int k = 0; k < SERVED_COUNT; k++) served_round(pass, k);
    if (pass + 1 < SERVED_PASSES) wait_gate_time(served_change + SERVED_COPY_SPAN);
  end
  drain();

  // Every gate back to normal, and the frames counted as the model has them
  for (int k = 0; k < SERVED_COUNT; k++) hold_status_check(SERVED_GATE[k], "at the end");
  for (int k = 0; k < SERVED_COUNT; k++) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, SERVED_GATE[k] * 8 + c);
  end
  for (int i = 0; i < SERVED_KINDS; i++) begin
    served_kind_e kind;
    kind = served_kind_e'(i);
    check(served_by_kind[i] > 0, $sformatf("no window of kind %s", kind.name()));
  end
  irq_min  = SERVED_WATCH;
  irq_max  = -1;
  irq_list = "";
  foreach (served_irq_all[i]) begin
    if (served_irq_all[i] < irq_min) irq_min = served_irq_all[i];
    if (served_irq_all[i] > irq_max) irq_max = served_irq_all[i];
    irq_list = {irq_list, i == 0 ? "" : ",", $sformatf("%0d", served_irq_all[i])};
  end
  $display($sformatf({"MEASURE %s changes=%0d irq_cycles_min=%0d irq_cycles_max=%0d ",
                      "bound=%0d status_reads=%0d"}, test_name, served_irq_all.size(), irq_min,
                       irq_max, SERVED_BOUND, served_status_checks));
  $display("MEASURE %s irq_cycles=%s", test_name, irq_list);
endtask
