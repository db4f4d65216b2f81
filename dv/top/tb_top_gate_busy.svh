// GATE HOLD ACROSS PTP STEPS UNDER HOST COMMANDS
// The host keeps gates 40 and 41 busy with direct commands and steps the
// time right after a command on the gate in focus completes, so that the
// next command reaches that gate ahead of its re-sync visit. Gate 40 holds
// closed over an open list and takes accepted admin writes. Gate 41 has a
// change taken before each step and takes writes refused with CERR_PENDING,
// but only reads around a forward step, which completes the change.
localparam int unsigned BUSY_CLOSED = 40;
localparam int unsigned BUSY_TAKEN = 41;
localparam int unsigned BUSY_FIRST = BUSY_CLOSED;
localparam int unsigned BUSY_COUNT = 2;
localparam int unsigned BUSY_NEAR = GATES + 16;  // re-sync visit bound after the strobe
localparam longint unsigned BUSY_GUARD = 20_000;  // no command this close to a change
localparam longint unsigned BUSY_STEP_ROOM = 12_000;  // taken change still this far ahead
localparam longint unsigned BUSY_FOCUS_SPAN = 50_000;  // focus kept after the step
localparam longint unsigned BUSY_COPY_SPAN = 1_100_000;  // copy-back bound under list commands

typedef enum int unsigned {
  BUSY_STATUS_READ,
  BUSY_CFG_READ,
  BUSY_LIST_READ,
  BUSY_OPER_READ,
  BUSY_CFG_WRITE,
  BUSY_LIST_WRITE,
  BUSY_CANCEL
} busy_kind_e;
localparam int unsigned BUSY_KINDS = 7;

bit busy_run;
bit busy_idle;
bit busy_on;
bit busy_taken_on;
bit busy_taken_writes;
int busy_focus;  // -1 while the gates take turns
int busy_out;  // gate of the command in flight, or -1
bit busy_write_out;  // write or cancel of the taken gate in flight
longint signed busy_step;  // requested after the next command on the focus gate
busy_kind_e busy_step_kind;  // first command on the focus gate after the step
bit busy_forced;
int unsigned busy_turn;
gate_status_t busy_before[BUSY_COUNT];  // status just before the step
int unsigned busy_kinds[BUSY_COUNT][BUSY_KINDS];
int unsigned busy_near_kinds[BUSY_COUNT][BUSY_KINDS];
int unsigned busy_near[BUSY_COUNT];  // CMD took effect within BUSY_NEAR after a step
int unsigned busy_strict[BUSY_COUNT];  // status reads held to the state after the step
int unsigned busy_served[BUSY_COUNT];  // commands that wait for an engine visit
longint signed busy_first_arrival;  // CMD of the first command after the step, from the strobe
int unsigned busy_held_before[BUSY_COUNT];
int unsigned busy_held_changed[BUSY_COUNT];
int unsigned busy_listed_after[BUSY_COUNT];
int unsigned busy_aged[BUSY_COUNT];
int unsigned busy_changed_total[BUSY_COUNT];

// Three entries of 20 to 40 us in a cycle of 100 to 130 us, so that the
// take comes at least 40 us ahead of the change time, which leaves room
// for the commands before the step
task automatic busy_admin(int unsigned g, bit open, int ipv, bit entry_open[3], int entry_ipv[3]);
  hold_admin(g, open, ipv, entry_open, entry_ipv, 20_000, 40_000, 100_000, 130_000);
endtask

function automatic gate_cfg_t busy_random_cfg();
  /*verilator no_inline_task*/
  gate_cfg_t cfg;
  cfg = '0;
  cfg.enable = 1'($urandom_range(1));
  cfg.admin_state = 1'($urandom_range(1));
  cfg.admin_ipv_valid = 1'($urandom_range(1));
  cfg.admin_ipv = 3'($urandom_range(7));
  cfg.inv_rx_en = 1'($urandom_range(1));
  cfg.octets_en = 1'($urandom_range(1));
  cfg.list_len = $urandom_range(1, GATE_LIST);
  cfg.base_time = {$urandom, $urandom};
  cfg.cycle_time = $urandom_range(16_000, 2_000_000);
  cfg.cycle_ext = $urandom_range(0, 20_000);
  return cfg;
endfunction

function automatic gate_entry_t busy_random_entry();
  /*verilator no_inline_task*/
  int ipv;
  ipv = int'($urandom_range(7)) - 1;
  return gate_entry(
      $urandom_range(1), ipv, $urandom_range(2_000, 200_000), $urandom_range(3) * 500
  );
endfunction

// COMMAND SOURCE
// The taken gate gets commands only while its change is surely taken and
// not about to complete, or after a step completed it. Its status may lag
// a completion at the change time by a round, which the checks below do
// not allow for.
function automatic bit busy_eligible(int unsigned k);
  longint unsigned applied;
  if (k == 0) return 1;
  if (!busy_taken_on) return 0;
  if (model.gate.pending(BUSY_TAKEN)) begin
    return ptp_now() + BUSY_GUARD < model.gate.change_time(BUSY_TAKEN);
  end
  applied = model.gate.applied_time_q[BUSY_TAKEN];
  return applied == model.gate.resync_at(BUSY_TAKEN) || ptp_now() > applied + BUSY_GUARD;
endfunction

function automatic bit busy_writable(int unsigned k);
  longint unsigned change;
  if (k == 0) return 1;
  if (!busy_taken_writes || !model.gate.pending(BUSY_TAKEN)) return 0;
  change = model.gate.change_time(BUSY_TAKEN);
  return ptp_now() + BUSY_GUARD < change;
endfunction

// A third of the commands read the status. The taken gate gets no admin
// list reads, because its admin bank holds the old operational list from
// the take to the end of the copy-back.
function automatic busy_kind_e busy_pick(int unsigned k, bit writable);
  /*verilator no_inline_task*/
  busy_kind_e choice[$];
  if (!writable) return busy_kind_e'($urandom_range(BUSY_CFG_READ));
  if ($urandom_range(2) == 0) return BUSY_STATUS_READ;
  for (int i = BUSY_CFG_READ; i <= BUSY_CANCEL; i++) begin
    if (k == 0 || i != BUSY_LIST_READ) choice.push_back(busy_kind_e'(i));
  end
  return choice[$urandom_range(choice.size()-1)];
endfunction

function automatic int busy_next();
  if (!busy_on) return -1;
  if (busy_focus >= 0) return busy_eligible(busy_focus) ? busy_focus : -1;
  for (int i = 0; i < BUSY_COUNT; i++) begin
    busy_turn = (busy_turn + 1) % BUSY_COUNT;
    if (busy_eligible(busy_turn)) return busy_turn;
  end
  return -1;
endfunction

// A read that reached the gate within BUSY_NEAR cycles after the strobe
// may be served before the re-sync visit, and may then show the status
// from before the step
task automatic busy_status_read(int unsigned k);
  cmd_err_e                  err;
  logic         [DATA_W-1:0] rdata;
  gate_status_t              seen;
  gate_status_t              exp;
  bit                        early;
  bit                        ok;
  host_cmd(CMD_READ, TBL_GATE_ST, BUSY_FIRST + k, '0, words_of($bits(gate_status_t)), err, rdata);
  seen = rdata[$bits(gate_status_t)-1:0];
  exp = cmd_exp_data[$bits(gate_status_t)-1:0];
  early = last_step_cycle > 0 && cycle >= last_step_cycle && cmd_b_cycle <= last_step_cycle + BUSY_NEAR;
  ok = seen == exp || (early && seen == busy_before[k]);
  if (!early && last_step_cycle > 0) busy_strict[k]++;
  check(err == CERR_NONE && ok, $sformatf(
        {
          "gate %0d status read %0d cycles after the step: %s, pending %0d known %0d change %0d ",
          "oper valid %0d cycle %0d admin %0b, expected pending %0d known %0d change %0d ",
          "oper valid %0d cycle %0d admin %0b%s"
        },
        BUSY_FIRST + k,
        longint'(cmd_b_cycle) - longint'(last_step_cycle),
        err.name(),
        seen.pending,
        seen.change_known,
        seen.change_time,
        seen.oper_valid,
        seen.oper.cycle_time,
        seen.oper.admin_state,
        exp.pending,
        exp.change_known,
        exp.change_time,
        exp.oper_valid,
        exp.oper.cycle_time,
        exp.oper.admin_state,
        early ? " or the status before the step" : ""
        ));
endtask

task automatic busy_command(int unsigned k);
  int unsigned g;
  busy_kind_e  kind;
  bit          writable;
  cmd_err_e    exp_err;
  int unsigned row;
  bit          forced;
  g        = BUSY_FIRST + k;
  writable = busy_writable(k);
  kind     = busy_pick(k, writable);
  forced   = busy_forced && busy_focus == int'(k);
  if (forced) begin
    kind = busy_step_kind;
    busy_forced = 0;
  end
  exp_err        = k == 0 ? CERR_NONE : CERR_PENDING;
  row            = g * GATE_LIST + $urandom_range(7);
  busy_out       = g;
  busy_write_out = k == 1 && kind >= BUSY_CFG_WRITE;
  case (kind)
    BUSY_STATUS_READ: busy_status_read(k);
    BUSY_CFG_READ: simple_cmd(CMD_READ, TBL_GATE_CFG, g, '0, $bits(gate_cfg_t), CERR_NONE);
    BUSY_LIST_READ: simple_cmd(CMD_READ, TBL_GATE_ADMIN, row, '0, $bits(gate_entry_t), CERR_NONE);
    BUSY_OPER_READ: simple_cmd(CMD_READ, TBL_GATE_OPER, row, '0, $bits(gate_entry_t), CERR_NONE);
    BUSY_CFG_WRITE: begin
      simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(busy_random_cfg()), $bits(gate_cfg_t),
                 exp_err);
    end
    BUSY_LIST_WRITE: begin
      simple_cmd(CMD_WRITE, TBL_GATE_ADMIN, row, DATA_W'(busy_random_entry()), $bits(gate_entry_t),
                 exp_err);
    end
    default: simple_cmd(CMD_CANCEL, TBL_GATE_CFG, g, '0, 32, CERR_TOO_LATE);
  endcase
  busy_out = -1;
  busy_write_out = 0;
  busy_kinds[k][kind]++;
  if (!(kind inside {BUSY_LIST_READ, BUSY_OPER_READ, BUSY_LIST_WRITE})) busy_served[k]++;
  if (forced) busy_first_arrival = longint'(cmd_b_cycle) - longint'(last_step_cycle);
  if (last_step_cycle > 0 && cmd_b_cycle > last_step_cycle &&
      cmd_b_cycle <= last_step_cycle + BUSY_NEAR) begin
    busy_near[k]++;
    busy_near_kinds[k][kind]++;
  end

  // Step between this command and the next one on the same gate
  if (busy_focus == int'(k) && busy_step != 0) begin
    for (int i = 0; i < BUSY_COUNT; i++) busy_before[i] = model.gate.status(BUSY_FIRST + i);
    step_request = busy_step;
    busy_step = 0;
    busy_forced = 1;
  end
endtask

task automatic busy_loop();
  int k;
  while (busy_run) begin
    k = busy_next();
    if (k < 0) @(posedge clk);
    else busy_command(k);
  end
  busy_idle = 1;
endtask

function automatic string busy_kind_name(int unsigned i);
  busy_kind_e kind;
  kind = busy_kind_e'(i);
  return kind.name();
endfunction

// PHASE
task automatic busy_counts_take();
  for (int k = 0; k < BUSY_COUNT; k++) begin
    busy_held_before[k]  = model.gate.held_before_q[BUSY_FIRST+k];
    busy_held_changed[k] = model.gate.held_changed_q[BUSY_FIRST+k];
    busy_listed_after[k] = model.gate.listed_after_q[BUSY_FIRST+k];
    busy_aged[k]         = model.gate.aged_q[BUSY_FIRST+k];
  end
endtask

function automatic string busy_near_list(int unsigned k, int unsigned earlier[BUSY_KINDS]);
  string text;
  text = "";
  for (int i = 0; i < BUSY_KINDS; i++) begin
    if (busy_near_kinds[k][i] != earlier[i]) begin
      text = {text, $sformatf(" %s:%0d", busy_kind_name(i), busy_near_kinds[k][i] - earlier[i])};
    end
  end
  return text;
endfunction

task automatic busy_phase(int unsigned phase, longint signed delta, int unsigned focus,
                          busy_kind_e first_kind);
  int unsigned     f;
  bit              fresh;
  bit              taken;
  bit              kept;
  longint unsigned change;
  longint unsigned last_resync;
  longint unsigned prior_step;
  longint unsigned t_step;
  longint unsigned first;
  longint unsigned b0;
  longint unsigned b1;
  longint unsigned applied;
  longint unsigned probes        [         $];
  int unsigned     port;
  int              irq_rise;
  bit              irq_early;
  int unsigned     near_before;
  int unsigned     near_kinds    [BUSY_KINDS];
  int unsigned     strict_before;
  int unsigned     served_before;
  longint unsigned focus_cycles;
  int unsigned     held;
  int unsigned     changed;
  int unsigned     listed;

  f = focus - BUSY_FIRST;
  model.gate.advance(ptp_now());

  // Change of gate 41, surely taken
  fresh = !model.gate.pending(BUSY_TAKEN);
  if (fresh) begin
    busy_admin(BUSY_TAKEN, phase % 2 == 0, 1 + (3 * phase) % 6, '{1, 0, 1},
               '{(phase + 2) % 7, -1, (phase + 5) % 7});
    hold_change(BUSY_TAKEN);
  end
  change = model.gate.change_time(BUSY_TAKEN);
  do begin
    @(posedge clk);
    taken = model.gate.take_state(BUSY_TAKEN, ptp_now()) == hm_ref_gate::TAKE_YES;
  end while (!taken && ptp_now() < change);
  check(taken && ptp_now() + 2 * BUSY_STEP_ROOM < change, $sformatf(
        "step %0d: gate %0d took its change too late to step before %0d", phase, BUSY_TAKEN, change
        ));
  busy_counts_take();

  // Commands on both gates, only reads of gate 41 ahead of a forward step
  busy_taken_on = 1;
  busy_taken_writes = 1;
  busy_on = 1;
  wait_gate_time(ptp_now() + $urandom_range(3_000, 8_000));
  if (delta > 0) begin
    busy_taken_writes = 0;
    while (busy_write_out) @(posedge clk);
  end
  reg_write(REG_INT_STATUS, 32'(1 << IRQ_GATE_CHANGE));
  check(model.gate.pending(BUSY_TAKEN) && ptp_now() + BUSY_STEP_ROOM < change, $sformatf(
        "step %0d: gate %0d change at %0d too close to the step", phase, BUSY_TAKEN, change));

  // Step right after a command on the focus gate completes
  last_resync = model.gate.resync_at(BUSY_FIRST);
  prior_step  = last_step_cycle;
  near_before = busy_near[f];
  foreach (near_kinds[i]) near_kinds[i] = busy_near_kinds[f][i];
  busy_focus = f;
  busy_step_kind = first_kind;
  busy_step = delta;
  do @(negedge clk); while (last_step_cycle == prior_step);

  // Interrupt line from the strobe cycle on
  irq_rise  = -1;
  irq_early = irq === 1'b1;
  while (cycle <= last_step_cycle + BUSY_NEAR + 16) begin
    if (irq === 1'b1 && irq_rise < 0) irq_rise = int'(cycle - last_step_cycle);
    @(negedge clk);
  end
  while (model.gate.resync_at(BUSY_FIRST) == last_resync) @(posedge clk);
  strict_before = busy_strict[f];
  served_before = busy_served[f];
  t_step = model.gate.resync_at(BUSY_FIRST);
  kept = model.gate.pending(BUSY_TAKEN);
  check(!model.gate.step_open(BUSY_TAKEN), $sformatf(
        "step %0d: gate %0d take open at the step", phase, BUSY_TAKEN));
  check(kept == (delta < 0), $sformatf(
        "step %0d: gate %0d pending %0d after a step of %0d ns", phase, BUSY_TAKEN, kept, delta));
  check(!irq_early, $sformatf("step %0d: interrupt line high in the strobe cycle", phase));
  if (delta > 0) begin
    check(irq_rise >= 0 && irq_rise <= BUSY_NEAR, $sformatf(
          "step %0d by %0d ns: IRQ_GATE_CHANGE of gate %0d on the line %0d cycles after the strobe",
          phase,
          delta,
          BUSY_TAKEN,
          irq_rise
          ));
  end else begin
    check(irq_rise < 0, $sformatf(
          "step %0d by %0d ns: interrupt line high %0d cycles after the strobe",
          phase,
          delta,
          irq_rise
          ));
  end
  change = model.gate.change_time(BUSY_TAKEN);
  $display("step %0d by %0d ns at local time %0d, focus gate %0d: gate %0d change %0d", phase,
           delta, t_step, focus, BUSY_TAKEN, change);

  // Burst after the re-sync round, oldest first on the fast ports
  wait_gate_time(model.gate.resync_by(BUSY_FIRST));
  first = ptp_now() + hm_ref_gate::REACH_NS + HOLD_MARGIN - hm_ref_gate::WINDOW_NS;
  first = hm_ref_gate::ceil_steps(first, 100) * 100;
  port  = 0;
  for (longint unsigned ts = first; ts <= t_step + HOLD_AFTER; ts += HOLD_SPACING) begin
    wait_gate_time(ts);
    for (int k = 0; k < BUSY_COUNT; k++) begin
      hold_send(port, BUSY_FIRST + k, ts);
      port = (port + 1) % FAST_PORTS;
    end
  end
  for (int k = 0; k < BUSY_COUNT; k++) begin
    hold_send(FAST_PORTS + k, BUSY_FIRST + k, longint'(t_step) - delta - 500);
  end
  if (delta < 0)
    check(irq === 1'b0, $sformatf("step %0d: interrupt line high after the burst", phase));

  // Focus kept a while, then both gates in turn
  wait_gate_time(t_step + BUSY_FOCUS_SPAN);
  busy_focus   = -1;
  focus_cycles = cycle - last_step_cycle;
  check(busy_near_kinds[f][first_kind] > near_kinds[first_kind], $sformatf(
        "step %0d: no %s on gate %0d took effect within %0d cycles after the strobe",
        phase,
        first_kind.name(),
        focus,
        BUSY_NEAR
        ));
  check(busy_strict[f] > strict_before, $sformatf(
        "step %0d: no status read of gate %0d after the re-sync visit", phase, focus));
  $display($sformatf({"MEASURE %s step=%0d focus=%0d irq_cycles=%0d first_cmd_cycles=%0d ",
                      "near_commands=%0d%s strict_reads=%0d visits_served=%0d/%0d"}, test_name,
                       delta, focus, irq_rise, busy_first_arrival, busy_near[f] - near_before,
                       busy_near_list(f, near_kinds), busy_strict[f] - strict_before,
                       busy_served[f] - served_before, focus_cycles / (GATES > 16 ? GATES : 16)));

  // Middle of the hold, first two boundaries after it, rewound change
  for (int k = 0; k < BUSY_COUNT; k++) begin
    b0 = model.gate.next_boundary(BUSY_FIRST + k, ptp_now() + 2_000);
    b1 = model.gate.next_boundary(BUSY_FIRST + k, b0);
    probes.push_back(((ptp_now() + b0) / 2) * BUSY_COUNT + k);
    probes.push_back((b0 - 1) * BUSY_COUNT + k);
    probes.push_back(b0 * BUSY_COUNT + k);
    probes.push_back((b1 - 1) * BUSY_COUNT + k);
    probes.push_back(b1 * BUSY_COUNT + k);
  end
  if (kept && change < ptp_now() + HOLD_SETTLE_REACH) begin
    probes.push_back((change - 1) * BUSY_COUNT + 1);
    probes.push_back(change * BUSY_COUNT + 1);
  end
  probes.sort();
  port = 0;
  foreach (probes[i]) begin
    wait_gate_time(probes[i] / BUSY_COUNT - 1_500);
    send(port, stream_desc(BUSY_FIRST + probes[i] % BUSY_COUNT, 1), probes[i] / BUSY_COUNT,
         300 + $urandom_range(1_500));
    port = (port + 1) % NUM_PORTS;
  end
  wait_gate_time(probes[$] / BUSY_COUNT + 6_000);

  // Host quiet, changes due soon, then their copy-back
  busy_on = 0;
  busy_taken_on = 0;
  busy_taken_writes = 0;
  while (busy_out >= 0) @(posedge clk);
  if (kept && change < ptp_now() + HOLD_SETTLE_REACH) wait_gate_time(change + 2_000);
  model.gate.advance(ptp_now());
  applied = model.gate.applied_time_q[BUSY_TAKEN];
  if (!model.gate.pending(BUSY_TAKEN) && applied >= t_step && applied != hm_ref_gate::NEVER) begin
    wait_gate_time(applied + (applied == t_step ? BUSY_COPY_SPAN : HOLD_COPY_SPAN));
  end
  hold_status_check(BUSY_TAKEN, $sformatf("at the end of step %0d", phase));

  // Hold before the step, list after it
  for (int k = 0; k < BUSY_COUNT; k++) begin
    held = model.gate.held_before_q[BUSY_FIRST+k] - busy_held_before[k];
    changed = model.gate.held_changed_q[BUSY_FIRST+k] - busy_held_changed[k];
    listed = model.gate.listed_after_q[BUSY_FIRST+k] - busy_listed_after[k];
    busy_changed_total[k] += changed;
    $display(
        "MEASURE %s step=%0d focus=%0d gate=%0d held_before_step=%0d list_differs=%0d listed_after=%0d",
        test_name, delta, focus, BUSY_FIRST + k, held, changed, listed);
    check(
        held > 0, $sformatf(
        "step of %0d ns: no frame of gate %0d stamped before it saw the hold", delta, BUSY_FIRST + k
        ));
    check(listed > 0, $sformatf(
          "step of %0d ns: no frame of gate %0d saw a list entry after it", delta, BUSY_FIRST + k));
    check(model.gate.aged_q[BUSY_FIRST+k] == busy_aged[k], $sformatf(
          "step of %0d ns: frames of gate %0d older than 6 us at the gate", delta, BUSY_FIRST + k));
  end
endtask

task automatic test_gate_step_busy();
  longint signed steps[4] = '{856_000, -856_000, -longint'(NS_PER_S), longint'(NS_PER_S)};
  busy_kind_e taken_first[4] = '{BUSY_STATUS_READ, BUSY_CFG_WRITE, BUSY_LIST_WRITE, BUSY_CFG_READ};
  busy_kind_e closed_first[4] = '{BUSY_CFG_WRITE, BUSY_LIST_WRITE, BUSY_CFG_WRITE, BUSY_LIST_WRITE};
  longint unsigned last;
  start_block();
  for (int k = 0; k < BUSY_COUNT; k++) begin
    stream_setup(BUSY_FIRST + k, 1, filter_cfg(0, 0, BUSY_FIRST + k, -1));
  end
  reg_write(REG_INT_ENABLE, 32'(1 << IRQ_GATE_CHANGE));
  hold_admin(BUSY_CLOSED, 0, -1, '{1, 1, 1}, '{2, 3, 4});
  hold_change(BUSY_CLOSED);
  busy_admin(BUSY_TAKEN, 1, 5, '{0, 1, 1}, '{-1, 2, 6});
  hold_change(BUSY_TAKEN);
  last = model.gate.change_time(BUSY_TAKEN);
  if (model.gate.change_time(BUSY_CLOSED) > last) last = model.gate.change_time(BUSY_CLOSED);
  wait_gate_time(last + HOLD_COPY_SPAN);

  busy_run = 1;
  busy_idle = 0;
  busy_on = 0;
  busy_taken_on = 0;
  busy_taken_writes = 0;
  busy_focus = -1;
  busy_out = -1;
  busy_write_out = 0;
  busy_step = 0;
  busy_forced = 0;
  busy_turn = 0;
  for (int k = 0; k < BUSY_COUNT; k++) begin
    busy_near[k] = 0;
    busy_strict[k] = 0;
    busy_served[k] = 0;
    busy_changed_total[k] = 0;
    foreach (busy_kinds[k][i]) busy_kinds[k][i] = 0;
    foreach (busy_near_kinds[k][i]) busy_near_kinds[k][i] = 0;
  end
  fork
    busy_loop();
  join_none

  // Gate 41 in focus, then gate 40
  foreach (steps[i]) busy_phase(i, steps[i], BUSY_TAKEN, taken_first[i]);
  foreach (steps[i]) busy_phase(4 + i, steps[i], BUSY_CLOSED, closed_first[i]);
  busy_run = 0;
  while (!busy_idle) @(posedge clk);
  drain();

  // Every kind of command on each gate
  for (int k = 0; k < BUSY_COUNT; k++) begin
    string text;
    text = "";
    for (int i = 0; i < BUSY_KINDS; i++) begin
      text = {
        text, $sformatf(" %s=%0d/%0d", busy_kind_name(i), busy_kinds[k][i], busy_near_kinds[k][i])
      };
      if (k == 0 || i != BUSY_LIST_READ) begin
        check(busy_kinds[k][i] > 0, $sformatf("no %s on gate %0d", busy_kind_name(i), BUSY_FIRST + k
              ));
      end
    end
    $display("MEASURE %s gate=%0d commands/near_step%s", test_name, BUSY_FIRST + k, text);
  end
  $display("MEASURE %s open_frames=%0d range=%0d", test_name, model.gate.open_decisions,
           model.range_count);
  for (int k = 0; k < BUSY_COUNT; k++) begin
    check(busy_changed_total[k] > 0, $sformatf(
          "no frame of gate %0d in a hold would have seen another state before the step",
          BUSY_FIRST + k
          ));
  end
  check(model.range_count > 0, "no frame stamped across the step was out of range");
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  for (int f = BUSY_FIRST; f < BUSY_FIRST + BUSY_COUNT; f++) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, f * 8 + c);
  end
endtask
