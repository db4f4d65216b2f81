// COMMAND, REFRESH AND SCRUB ORDER
// One command runs at a time. A pipeline command is applied to the model
// when its op is dispatched, and its expected result is kept for the
// completion. Direct gate commands and statically refused commands are not
// dispatched and are applied at completion.
localparam int unsigned SLOT_SLACK = 32;  // calendar slots between a request and its dispatch
localparam int unsigned DEFAULT_SWEEP_PERIOD = 64;

// Least distance from the op of one pipeline command to the op of the next
localparam int unsigned CMD_OP_SPACING = LATENCY + 2;

cmd_t order_cmd;
bit order_active;
bit order_pipeline;
int unsigned order_dispatches;
cmd_err_e order_err;
logic [DATA_W-1:0] order_data;
bit order_data_valid;

// Expected result of the last completed command
logic [DATA_W-1:0] cmd_exp_data;
bit cmd_exp_valid;

// Sweep and scrub sequence
bit sweep_seen;
int unsigned sweep_last;
longint unsigned sweep_last_cycle;
longint unsigned sweep_gap_max;
longint unsigned refreshes;
bit scrub_seen;
int unsigned scrub_last;
int unsigned scrub_wrap;
longint unsigned scrubs;
longint unsigned commands_dispatched;
bit cmd_op_seen;
longint unsigned cmd_op_cycle;  // dispatch of the last pipeline command
longint unsigned cmd_op_gap_min;
int unsigned cmd_op_close;  // pipeline commands closer than CMD_OP_SPACING
int unsigned sweep_period;
int unsigned watched_meters;  // refreshes of meters below this one are counted
int unsigned watched_rebases;
int unsigned watched_caps;

// Model copies of the order probes
bit probing;
hm_ref_psfp early_model;
hm_ref_psfp late_model;
cmd_err_e early_err;
logic [DATA_W-1:0] early_data;
int unsigned probed;
table_e probe_table;
int unsigned table_probed[table_e];
int unsigned table_early_diffs[table_e];
int unsigned table_late_diffs[table_e];
longint unsigned table_early_margin[table_e];  // widest difference of one command
longint unsigned table_late_margin[table_e];
longint unsigned cmd_early_margin;
longint unsigned cmd_late_margin;

function automatic bit pipeline_cmd(cmd_t c);
  if (model.static_error(c) != CERR_NONE) return 0;
  if (!model.row_range_ok(c)) return 0;
  if (c.tbl == TBL_METER_CFG && c.op == CMD_COMMIT && !hm_ref_psfp::meter_cfg_ok(
          meter_cfg_t'(c.wdata)
      )) begin
    return 0;
  end
  if (c.tbl inside {TBL_GATE_ADMIN, TBL_GATE_OPER, TBL_GATE_CFG}) return 0;
  if (c.tbl == TBL_GATE_ST && c.op != CMD_CLEAR) return 0;
  return 1;
endfunction

// Before the write of CMD
function automatic void order_begin(cmd_t c);
  check(!order_active, "a command started while another one runs");
  order_cmd = c;
  order_active = 1;
  order_pipeline = pipeline_cmd(c);
  order_dispatches = 0;
  order_err = CERR_NONE;
  order_data = '0;
  order_data_valid = 0;
  probe_begin();
endfunction

// After the completion: the expected error, data and whether the data is known
function automatic cmd_err_e order_end(longint unsigned t_local, output logic [DATA_W-1:0] data,
                                       output bit data_valid);
  cmd_err_e err;
  if (order_pipeline) begin
    check(order_dispatches == 1, $sformatf(
          "%s on %s[%0d] dispatched %0d times",
          order_cmd.op.name(),
          order_cmd.tbl.name(),
          order_cmd.index,
          order_dispatches
          ));
    err = order_err;
    data = order_data;
    data_valid = order_data_valid && order_dispatches == 1;
  end else begin
    check(order_dispatches == 0, $sformatf(
          "%s on %s[%0d] is not a pipeline op but was dispatched",
          order_cmd.op.name(),
          order_cmd.tbl.name(),
          order_cmd.index
          ));
    err = model.command(order_cmd, t_local, seq_tick, data, data_valid);
  end
  probe_end(t_local, err, data);
  order_active  = 0;
  cmd_exp_data  = data;
  cmd_exp_valid = data_valid;
  return err;
endfunction

function automatic void order_reset();
  order_active = 0;
  early_model  = null;
  late_model   = null;
  sweep_seen   = 0;
  scrub_seen   = 0;
  cmd_op_seen  = 0;
endfunction

// One op from the dispatch trace, in the cycle it entered the pipeline
function automatic void order_op(op_kind_e kind, logic [INDEX_W-1:0] index, bit desc_too);
  longint unsigned t_local;
  t_local = ptp_now();
  check(!desc_too, $sformatf("op %s dispatched in the cycle of a descriptor", kind.name()));
  case (kind)
    OP_HOST: begin
      commands_dispatched++;
      check(index == 0, $sformatf("command dispatched with index %0d", index));
      if (cmd_op_seen) begin
        if (cycle - cmd_op_cycle < cmd_op_gap_min) cmd_op_gap_min = cycle - cmd_op_cycle;
        if (cycle - cmd_op_cycle < CMD_OP_SPACING) cmd_op_close++;
        check(cycle - cmd_op_cycle >= CMD_OP_SPACING, $sformatf(
              "command dispatched %0d cycles after the command before it, %0d required",
              cycle - cmd_op_cycle,
              CMD_OP_SPACING
              ));
      end
      cmd_op_seen  = 1;
      cmd_op_cycle = cycle;
      if (!order_active) begin
        fail("command dispatched with none running");
      end else begin
        order_dispatches++;
        if (order_dispatches == 1 && order_pipeline) begin
          probe_dispatch();
          order_err = model.command(order_cmd, t_local, seq_tick, order_data, order_data_valid);
          probe_dispatched(t_local, order_err, order_data);
        end
      end
    end
    OP_SWEEP: begin
      refreshes++;
      if (index >= model.sweep_rows()) begin
        fail($sformatf("refresh of row %0d", index));
      end else begin
        if (sweep_seen) begin
          check(index == (sweep_last + 1) % model.sweep_rows(), $sformatf(
                "refresh of row %0d after row %0d", index, sweep_last));
          if (cycle - sweep_last_cycle > sweep_gap_max) sweep_gap_max = cycle - sweep_last_cycle;
          check(cycle - sweep_last_cycle <= sweep_period + SLOT_SLACK, $sformatf(
                "refresh %0d cycles after the previous one", cycle - sweep_last_cycle));
        end
        model.sweep_visit(index, t_local, seq_tick);
        if (index < model.meters && index < watched_meters) begin
          watched_rebases += model.meter.step_rebased;
          watched_caps += model.meter.step_capped;
        end
        seq_visit_seen(index);
        if (early_model != null) early_model.sweep_visit(index, t_local, seq_tick);
        if (late_model != null) late_model.sweep_visit(index, t_local, seq_tick);
      end
      sweep_seen = 1;
      sweep_last = index;
      sweep_last_cycle = cycle;
    end
    OP_SCRUB: begin
      scrubs++;
      if (!scrub_seen) begin
        check(index == 0, $sformatf("first scrub after reset at row %0d", index));
      end else if (index != scrub_last + 1) begin
        check(index == 0 && (scrub_wrap == 0 || scrub_wrap == scrub_last), $sformatf(
              "scrub of row %0d after row %0d", index, scrub_last));
        scrub_wrap = scrub_last;
      end
      scrub_seen = 1;
      scrub_last = index;
      seq_scrub_seen(index);
      model.scrub(index, seq_tick);
      if (early_model != null) early_model.scrub(index, seq_tick);
      if (late_model != null) late_model.scrub(index, seq_tick);
    end
    default: fail($sformatf("op of kind %0d dispatched", kind));
  endcase
endfunction

function automatic void order_report();
  $display("MEASURE %s commands_dispatched=%0d refreshes=%0d refresh_gap_max=%0d scrubs=%0d",
           test_name, commands_dispatched, refreshes, sweep_gap_max, scrubs);
  if (cmd_op_gap_min != '1) begin
    $display("MEASURE %s command_gap_min=%0d closer_than_%0d=%0d", test_name, cmd_op_gap_min,
             CMD_OP_SPACING, cmd_op_close);
  end
endfunction

initial begin
  order_active = 0;
  probing = 0;
  sweep_seen = 0;
  scrub_seen = 0;
  scrub_wrap = 0;
  sweep_gap_max = 0;
  refreshes = 0;
  scrubs = 0;
  commands_dispatched = 0;
  cmd_op_seen = 0;
  cmd_op_cycle = 0;
  cmd_op_gap_min = '1;
  cmd_op_close = 0;
  watched_meters = 0;
  watched_rebases = 0;
  watched_caps = 0;
  cmd_exp_valid = 0;
  sweep_period = fast_sweep_build() ? FAST_SWEEP_PERIOD : DEFAULT_SWEEP_PERIOD;
end

function automatic bit fast_sweep_build();
  string name;
  return $value$plusargs("TEST=%s", name) && name.substr(0, 5) == "sweep_";
endfunction

// ORDER PROBES
// While probing, a pipeline command on one of the probed tables is also
// applied to two copies of the model, one at the write of CMD and one at
// the completion. A copy's result that differs from the model's, in read
// data or in a later frame, shows that the dispatch point decides the
// outcome. Every other command reaches the copies at the same point as the
// model.

function automatic void probe_start(table_e first, int second = -1, int third = -1);
  probing = 1;
  probed  = 0;
  table_probed.delete();
  table_early_diffs.delete();
  table_late_diffs.delete();
  table_early_margin.delete();
  table_late_margin.delete();
  cmd_early_margin = 0;
  cmd_late_margin = 0;
  table_probed[first] = 0;
  if (second >= 0) table_probed[table_e'(second)] = 0;
  if (third >= 0) table_probed[table_e'(third)] = 0;
  foreach (table_probed[tbl]) begin
    table_early_diffs[tbl]  = 0;
    table_late_diffs[tbl]   = 0;
    table_early_margin[tbl] = 0;
    table_late_margin[tbl]  = 0;
  end
endfunction

// The margin of a command adds up the frames that its copy decides
// otherwise, or is the distance between two counter values it read.
function automatic void count_diff(bit late, longint unsigned weight = 1);
  if (late) begin
    table_late_diffs[probe_table]++;
    cmd_late_margin += weight;
  end else begin
    table_early_diffs[probe_table]++;
    cmd_early_margin += weight;
  end
endfunction

function automatic longint unsigned data_distance(logic [DATA_W-1:0] a, logic [DATA_W-1:0] b);
  if (!(order_cmd.tbl inside {TBL_FILTER_CNT, TBL_METER_CNT})) return 1;
  return a[CNT_W-1:0] > b[CNT_W-1:0] ? a[CNT_W-1:0] - b[CNT_W-1:0] : b[CNT_W-1:0] - a[CNT_W-1:0];
endfunction

// The copies of a command live until the next probed command
function automatic void margin_close();
  if (!table_probed.exists(probe_table)) return;
  if (cmd_early_margin > table_early_margin[probe_table]) begin
    table_early_margin[probe_table] = cmd_early_margin;
  end
  if (cmd_late_margin > table_late_margin[probe_table]) begin
    table_late_margin[probe_table] = cmd_late_margin;
  end
  cmd_early_margin = 0;
  cmd_late_margin  = 0;
endfunction

function automatic void probe_stop();
  margin_close();
  probing = 0;
  early_model = null;
  late_model = null;
endfunction

function automatic bit probed_cmd();
  return probing && order_pipeline && table_probed.exists(order_cmd.tbl);
endfunction

function automatic void probe_begin();
  bit valid;
  if (!probed_cmd()) return;
  if (probed > 0) margin_close();
  probed++;
  probe_table = order_cmd.tbl;
  table_probed[probe_table]++;
  early_model = model.copy();
  early_err   = early_model.command(order_cmd, ptp_now(), seq_tick, early_data, valid);
  late_model  = null;
endfunction

// The copy for the completion is taken before the model applies the command
function automatic void probe_dispatch();
  if (probed_cmd()) late_model = model.copy();
endfunction

function automatic void probe_dispatched(longint unsigned t_local, cmd_err_e err,
                                         logic [DATA_W-1:0] data);
  logic [DATA_W-1:0] copy_data;
  bit                valid;
  if (probed_cmd()) begin
    if (early_model != null && (early_err != err || early_data != data)) begin
      count_diff(0, early_err != err ? 1 : data_distance(early_data, data));
    end
  end else begin
    if (early_model != null) begin
      void'(early_model.command(order_cmd, t_local, seq_tick, copy_data, valid));
    end
    if (late_model != null) begin
      void'(late_model.command(order_cmd, t_local, seq_tick, copy_data, valid));
    end
  end
endfunction

function automatic void probe_end(longint unsigned t_local, cmd_err_e err, logic [DATA_W-1:0] data);
  logic     [DATA_W-1:0] late_data;
  cmd_err_e              late_err;
  bit                    valid;
  if (!order_pipeline) begin
    if (early_model != null) begin
      void'(early_model.command(order_cmd, t_local, seq_tick, late_data, valid));
    end
    if (late_model != null) begin
      void'(late_model.command(order_cmd, t_local, seq_tick, late_data, valid));
    end
  end else if (probed_cmd() && late_model != null) begin
    late_err = late_model.command(order_cmd, t_local, seq_tick, late_data, valid);
    if (late_err != err || late_data != data) begin
      count_diff(1, late_err != err ? 1 : data_distance(late_data, data));
    end
  end
endfunction

function automatic void order_desc(int unsigned port, desc_t d, longint unsigned t_local,
                                   logic [TICK_W-1:0] tick, result_t res);
  result_t copy_res;
  if (early_model != null) begin
    copy_res = early_model.descriptor(port, d, t_local, tick);
    if (copy_res != res) count_diff(0);
  end
  if (late_model != null) begin
    copy_res = late_model.descriptor(port, d, t_local, tick);
    if (copy_res != res) count_diff(1);
  end
endfunction

function automatic void order_step(longint unsigned t_last, longint unsigned t_local);
  if (early_model != null) begin
    early_model.gate.advance(t_last);
    early_model.gate.step(t_local);
  end
  if (late_model != null) begin
    late_model.gate.advance(t_last);
    late_model.gate.step(t_local);
  end
endfunction

// Whether both copies have differed from the model on every probed table
function automatic bit probe_shown();
  foreach (table_probed[tbl]) begin
    if (table_early_diffs[tbl] == 0 || table_late_diffs[tbl] == 0) return 0;
  end
  return 1;
endfunction

// Both copies must have differed from the model on every probed table, by
// at least the margin where one is given
function automatic void probe_check(string what, int unsigned margin = 0);
  check(probed > 0, {what, ": no command probed"});
  margin_close();
  foreach (table_probed[tbl]) begin
    $display("MEASURE %s %s %s probed=%0d differ_if_at_issue=%0d differ_if_at_completion=%0d",
             test_name, what, tbl.name(), table_probed[tbl], table_early_diffs[tbl],
             table_late_diffs[tbl]);
    $display("MEASURE %s %s %s widest_if_at_issue=%0d widest_if_at_completion=%0d", test_name,
             what, tbl.name(), table_early_margin[tbl], table_late_margin[tbl]);
    check(table_early_margin[tbl] >= margin && table_late_margin[tbl] >= margin, $sformatf(
          "%s on %s: widest difference %0d at issue and %0d at completion, margin %0d",
          what,
          tbl.name(),
          table_early_margin[tbl],
          table_late_margin[tbl],
          margin
          ));
    check(table_early_diffs[tbl] > 0, $sformatf(
          "%s on %s: applying the commands at their issue changes nothing", what, tbl.name()));
    check(table_late_diffs[tbl] > 0, $sformatf(
          "%s on %s: applying the commands at their completion changes nothing", what, tbl.name()));
  end
  probe_stop();
endfunction
