module tb_hm_gate;
  import hm_pkg::*;
  import hm_ref_pkg::*;

  localparam int unsigned DIV_CYCLES = TIME_W / 2 + 4;  // start to result of a long division

  // The round variant gives the reduced unit an engine round one cycle
  // longer than a long division
`ifdef GATE_TB_ROUND37
  parameter int unsigned GATES = DIV_CYCLES + 1;
`else
  parameter int unsigned GATES = 16;
`endif
  parameter int unsigned LIST_LEN = 16;
  parameter int unsigned FULL_GATES = NUM_GATES;
  parameter int unsigned FULL_LIST_LEN = hm_pkg::LIST_LEN;
  parameter int unsigned MAX_CYCLES = 3_000_000;

  localparam int unsigned OUT_DELAY = ST_GATE_OUT - ST_FLT_OUT;
  localparam int unsigned RING = 16;
  localparam longint unsigned PS_PER_CYCLE = 64'd10_417;
  localparam longint unsigned DISPATCH_AGE = ST_FLT_OUT * PS_PER_CYCLE / 1000;
  localparam longint unsigned BEHIND = 64'd1 << RANGE_BEHIND_LOG2;
  localparam longint unsigned AHEAD = 64'd1 << RANGE_AHEAD_LOG2;
  localparam longint unsigned REF_ALLOW = 64'd1 << GATE_REF_ALLOW_LOG2;
  localparam longint unsigned PORT_LAG = 64'd4_000;
  localparam longint unsigned SEC = 64'd1_000_000_000;
  localparam longint unsigned ADMIN_SETTLE = 64'd6_000;
  localparam int unsigned MAX_REPORTS = 30;

  typedef enum {
    BASE_FIXED,
    BASE_PAST,
    BASE_FUTURE,
    BASE_FUTURE_BACK  // change time as BASE_FUTURE, on a grid from two seconds back
  } base_e;

  typedef struct {
    bit        valid;
    op_t       op;
    flt_res_t  flt;
    bit        host;
    bit        probe;
    gate_res_t want;
    int        rule;  // case of a frame also checked against the rules, -1 for none
    int        rule_slot;
    bit        rule_open;
    bit        rule_ipv_valid;
    logic [2:0] rule_ipv;
  } slot_t;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  logic init_busy;
  logic [INDEX_W-1:0] init_idx;
  logic init_done;
  op_t op_in;
  flt_res_t flt_in;
  logic [TIME_W-1:0] local_in;
  logic ptp_step;
  cmd_t cmd;
  logic cmd_direct;
  gate_res_t gate_out;
  cmd_rsp_t rsp;
  ecc_rep_t ecc_rep;
  ecc_evt_t ecc;
  logic evt_latch;
  logic evt_change;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gate_res_t gate_small;
  gate_res_t gate_full;
  cmd_rsp_t rsp_small;
  cmd_rsp_t rsp_full;
  ecc_rep_t ecc_small;
  ecc_rep_t ecc_full;
  logic evt_latch_small;
  logic evt_latch_full;
  logic evt_change_small;
  logic evt_change_full;

  `include "tb_unit_sizes.svh"

  assign gate_out = full_size ? gate_full : gate_small;
  assign rsp = full_size ? rsp_full : rsp_small;
  assign ecc_rep = full_size ? ecc_full : ecc_small;
  assign ecc = ecc_rep.last;
  assign evt_latch = full_size ? evt_latch_full : evt_latch_small;
  assign evt_change = full_size ? evt_change_full : evt_change_small;

  hm_gate #(
      .GATES   (GATES),
      .LIST_LEN(LIST_LEN)
  ) dut (
      .i_clk       (clk_small),
      .i_rst_n     (rst_small_n),
      .i_init_busy (init_busy),
      .i_init_idx  (init_idx),
      .i_init_done (init_done),
      .i_op        (op_in),
      .i_flt       (flt_in),
      .i_local_ns  (local_in),
      .i_ptp_step  (ptp_step),
      .i_cmd       (cmd),
      .i_cmd_direct(cmd_direct),
      .o_gate      (gate_small),
      .o_rsp       (rsp_small),
      .o_ecc       (ecc_small),
      .o_evt_latch (evt_latch_small),
      .o_evt_change(evt_change_small)
  );

  hm_gate #(
      .GATES   (FULL_GATES),
      .LIST_LEN(FULL_LIST_LEN)
  ) dut_full (
      .i_clk       (clk_full),
      .i_rst_n     (rst_full_n),
      .i_init_busy (init_busy),
      .i_init_idx  (init_idx),
      .i_init_done (init_done),
      .i_op        (op_in),
      .i_flt       (flt_in),
      .i_local_ns  (local_in),
      .i_ptp_step  (ptp_step),
      .i_cmd       (cmd),
      .i_cmd_direct(cmd_direct),
      .o_gate      (gate_full),
      .o_rsp       (rsp_full),
      .o_ecc       (ecc_full),
      .o_evt_latch (evt_latch_full),
      .o_evt_change(evt_change_full)
  );

  // STATE
  hm_ref_gate model;

  `include "tb_unit_report.svh"

  int unsigned gates;
  int unsigned list_len;
  int unsigned init_rows;
  int unsigned rsp_timeout;
  longint unsigned copy_span;  // longest copy-back after ConfigChangeTime
  longint unsigned accept_span;
  longint unsigned now_ns;  // local time shown on i_local_ns
  longint unsigned phase_ps;
  longint signed step_pending;  // step applied at the next falling edge
  bit step_request;
  longint unsigned step_landing;  // local time after the next step, 0 to use step_pending

  slot_t pend;
  slot_t ring[RING];
  longint unsigned last_op_cyc;
  longint unsigned admin_quiet[];
  bit muted[];  // no frames to the gate while its outcome is open
  longint unsigned step_quiet;  // no frame stamped before a step and shortly after

  bit cmd_busy;
  bit cmd_release;
  bit cmd_is_direct;
  bit direct_pulse;
  cmd_t pend_cmd;
  bit pend_cmd_valid;
  longint unsigned cmd_issue_ns;
  int unsigned rsp_wait;
  cmd_err_e last_err;
  logic [DATA_W-1:0] last_rdata;

  int unsigned latch_expected;
  int unsigned latch_seen;
  int unsigned change_seen;
  longint unsigned change_evt_ns[$];
  int unsigned frames;
  int unsigned passes;
  int unsigned reason_count[16];
  int unsigned probes;
  int unsigned cancel_open;
  int unsigned step_resolved;
  bit status_retry;
  gate_status_t last_status;
  logic [1:0] inject_bits;  // code bits flipped on host writes
  int unsigned reset_left;
  bit init_start;
  int trace_gate;  // commands of this gate are printed
  int unsigned stale_pct;  // filler stamped on the timeline before a step
  longint signed stale_offset;
  int unsigned scrub_period;  // a scrub op every this many cycles, 0 for none
  longint unsigned corr_total;
  longint unsigned uncorr_total;

  function automatic slot_t empty_slot();
    slot_t s;
    s.valid = 1'b0;
    s.op = '0;
    s.flt = '0;
    s.host = 1'b0;
    s.probe = 1'b0;
    s.want = '0;
    s.rule = -1;
    s.rule_slot = 0;
    s.rule_open = 1'b0;
    s.rule_ipv_valid = 1'b0;
    s.rule_ipv = '0;
    return s;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d local %0d: %s", cyc, now_ns, what);
  endfunction

  // COVERAGE
  covergroup cg_decision with function sample (reason_e reason, bit probe, bit limited);
    cp_reason: coverpoint reason {
      bins pass = {REASON_NONE};
      bins latch = {REASON_GATE_LATCH};
      bins closed = {REASON_GATE_CLOSED};
      bins octets = {REASON_OCTETS};
    }
    cp_probe: coverpoint probe;
    cp_limited: coverpoint limited;
    x_reason_probe: cross cp_reason, cp_probe;
  endgroup

  covergroup cg_command with function sample (cmd_op_e op, table_e tbl, cmd_err_e err);
    cp_op: coverpoint op {
      bins read = {CMD_READ};
      bins write = {CMD_WRITE};
      bins change = {CMD_CHANGE};
      bins cancel = {CMD_CANCEL};
      bins clear = {CMD_CLEAR};
    }
    cp_err: coverpoint err {
      bins none = {CERR_NONE};
      bins pending = {CERR_PENDING};
      bins too_late = {CERR_TOO_LATE};
      bins range = {CERR_RANGE};
    }
    x_op_err: cross cp_op, cp_err;
  endgroup

  cg_decision cov_decision = new();
  cg_command cov_command = new();

  // The same points as plain counts, printed at the end of the run
  int unsigned cover_hits[string];

  function automatic void cover_hit(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  function automatic void cover_command(cmd_op_e op, cmd_err_e err);
    if (!(op inside {CMD_READ, CMD_WRITE, CMD_CHANGE, CMD_CANCEL, CMD_CLEAR})) return;
    if (!(err inside {CERR_NONE, CERR_PENDING, CERR_TOO_LATE, CERR_RANGE})) return;
    cover_hit($sformatf("cg_command %s x %s", op.name(), err.name()));
  endfunction

  // MODEL AT STAGE 16
  function automatic void model_op(ref slot_t s);
    bit latch_set;
    longint unsigned t;
    s.host = 1'b0;
    s.want = '0;
    if (s.op.kind == OP_HOST) begin
      s.host = 1'b1;
      if (cmd.op == CMD_CLEAR && cmd.tbl == TBL_GATE_ST && cmd.index < gates) begin
        model.clear_latches(cmd.index);
      end
      return;
    end
    if (s.op.kind != OP_DESC || !s.flt.filter_valid || !s.flt.gate_valid) return;
    if (s.flt.sdu_fail || s.flt.blocked) return;

    t = s.op.in_range ? s.op.time_ns : s.op.local_ns;
    if (!s.op.in_range) cover_hit("frame out of range");
    model.decide(s.flt.gate_id, t, s.op.length, s.want.pass, s.want.reason, s.want.ipv_valid,
                 s.want.ipv, latch_set);
    if (latch_set) latch_expected++;
    frames++;
    if (s.want.pass) passes++;
    reason_count[s.want.reason]++;
    cov_decision.sample(s.want.reason, s.probe, model.point(s.flt.gate_id, t).limited);
    if (s.want.reason inside {REASON_NONE, REASON_GATE_LATCH, REASON_GATE_CLOSED, REASON_OCTETS}) begin
      cover_hit($sformatf("cg_decision %s x probe %0b", s.want.reason.name(), s.probe));
    end
    if (model.point(s.flt.gate_id, t).limited) cover_hit("cg_decision limited");
  endfunction

  `include "tb_unit_ecc.svh"

  // ECC EVENTS
  // Rows written with injected code bits. List rows are keyed by index
  // alone, because the bank flip of a change turns an admin row into an
  // operational one.
  bit poisoned[string];  // holds an uncorrectable row now

  function automatic string row_key(table_e tbl, int unsigned index);
    if (tbl == TBL_GATE_OPER) tbl = TBL_GATE_ADMIN;
    return $sformatf("%s %0d", tbl.name(), index);
  endfunction

  function automatic void note_inject(table_e tbl, int unsigned index);
    string key;
    key = row_key(tbl, index);
    if (cmd.inject == 2'b00) begin
      if (poisoned.exists(key)) poisoned.delete(key);
      return;
    end
    inject_kind[key] = (cmd.inject == 2'b11) ? 2 : 1;
    if (cmd.inject == 2'b11) poisoned[key] = 1'b1;
    else if (poisoned.exists(key)) poisoned.delete(key);
  endfunction

  // Cycles of one engine round, which visits every gate once
  function automatic int unsigned engine_round();
    return gates > 16 ? gates : 16;
  endfunction

  // Longest copy-back by the rule of the specification: the visit that
  // completes the change comes within GATES + 16 cycles of ConfigChangeTime,
  // and at most ceil((3 x LIST_LEN + 12) / (1 - f)) visits follow, where f
  // is the largest share of visits that fetch a list entry.
  function automatic longint unsigned copy_bound_ns();
    longint unsigned period;
    longint unsigned visits;
    real             share;
    period = engine_round();
    share  = 9.0 * real'(period) * real'(PS_PER_CYCLE) / 1000.0 / 16_000.0;
    visits = longint'($ceil((3.0 * real'(list_len) + 12.0) / (1.0 - share)));
    return (gates + 16 + visits * period) * PS_PER_CYCLE / 1000 + 1;
  endfunction

  // From the take of a change to the end of its copy-back the admin bank
  // holds the old operational list, entry by entry, so reads are not
  // compared there.
  function automatic bit admin_list_moving(int unsigned g);
    if (model.pending(g) && model.take_state(g, now_ns) != hm_ref_gate::TAKE_NO) return 1'b1;
    return model.copy_may_run(g, now_ns, copy_span);
  endfunction

  // RESPONSE OF A DIRECT OR PIPELINE COMMAND
  function automatic void check_rsp();
    int unsigned g;
    int unsigned i;
    cmd_err_e err;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] data_other;
    bit check_data;
    bit other_ok;
    gate_entry_t entry;
    gate_cfg_t gcfg;
    string what;

    what = $sformatf("%s %s %0d", cmd.op.name(), cmd.tbl.name(), cmd.index);
    err = CERR_NONE;
    data = '0;
    data_other = '0;
    check_data = 1'b0;
    other_ok = 1'b0;
    g = (cmd.tbl == TBL_GATE_ADMIN || cmd.tbl == TBL_GATE_OPER) ? cmd.index / list_len : cmd.index;
    i = cmd.index % list_len;
    entry = cmd.wdata[$bits(gate_entry_t)-1:0];
    gcfg = cmd.wdata[$bits(gate_cfg_t)-1:0];
    model.advance(now_ns);

    if (g >= gates) begin
      err = CERR_INDEX;
    end else begin
      case ({
        cmd.tbl, cmd.op
      })
        {
          TBL_GATE_ADMIN, CMD_READ
        } : begin
          check_data = !poisoned.exists(row_key(cmd.tbl, cmd.index)) && !admin_list_moving(g);
          data[$bits(gate_entry_t)-1:0] = model.admin_entry(g, i);
        end
        {
          TBL_GATE_ADMIN, CMD_WRITE
        } : begin
          err = hm_ref_gate::entry_err(entry);
          if (err == CERR_NONE) err = model.admin_write_err(g);
          if (err == CERR_NONE && rsp.err == CERR_PENDING && model.copy_may_run(
                  g, now_ns, copy_span
              ))
            err = CERR_PENDING;
          if (err == CERR_NONE) begin
            model.write_admin_entry(g, i, entry);
            note_inject(cmd.tbl, cmd.index);
          end
        end
        {
          TBL_GATE_OPER, CMD_READ
        } : begin
          check_data = 1'b1;
          data[$bits(gate_entry_t)-1:0] = model.oper_entry(g, i);
          if (model.oper_read_open(g)) begin
            other_ok = 1'b1;
            data_other[$bits(gate_entry_t)-1:0] = model.prior_oper_entry(g, i);
            data[$bits(gate_entry_t)-1:0] = model.taken_entry(g, i);
          end
        end
        {
          TBL_GATE_CFG, CMD_READ
        } : begin
          check_data = !poisoned.exists(row_key(cmd.tbl, cmd.index));
          data[$bits(gate_cfg_t)-1:0] = model.admin_config(g);
        end
        {
          TBL_GATE_CFG, CMD_WRITE
        } : begin
          err = model.cfg_err(gcfg);
          if (err == CERR_NONE) err = model.admin_write_err(g);
          if (err == CERR_NONE && rsp.err == CERR_PENDING && model.copy_may_run(
                  g, now_ns, copy_span
              ))
            err = CERR_PENDING;
          if (err == CERR_NONE) begin
            model.write_admin_cfg(g, gcfg);
            if (cmd.inject == 2'b11) model.admin_error(g);
            note_inject(cmd.tbl, cmd.index);
            admin_quiet[g] = now_ns + ADMIN_SETTLE;
          end
        end
        {
          TBL_GATE_CFG, CMD_CHANGE
        } : begin
          if (rsp.err == CERR_PENDING && !model.pending(
                  g
              ) && model.copy_may_run(
                  g, now_ns, copy_span
              ))
            err = CERR_PENDING;
          else err = model.change(g, cmd_issue_ns);
        end
        {
          TBL_GATE_CFG, CMD_CANCEL
        } : begin
          if (!model.cancel_fixed(g, now_ns, 0)) begin
            cancel_open++;
            if (rsp.err == CERR_NONE) err = model.cancel(g, now_ns);
            else err = CERR_TOO_LATE;
          end else begin
            err = model.cancel(g, now_ns);
          end
        end
        {TBL_GATE_ST, CMD_READ} : check_status(g);
        {TBL_GATE_ST, CMD_CLEAR} : ;
        default: err = CERR_OP;
      endcase
    end

    if (trace_gate == int'(g)) begin
      $display("TRACE cycle %0d local %0d %s err %s/%s rdata %h pending %0b change %0d", cyc,
               now_ns, what, rsp.err.name(), err.name(), rsp.rdata[68:0], model.pending(g),
               model.change_time(g));
      if (cmd.tbl == TBL_GATE_ST) begin
        gate_status_t st;
        st = rsp.rdata[$bits(gate_status_t)-1:0];
        $display("TRACE   status pending %0b known %0b time %0d oper_valid %0b base %0d",
                 st.pending, st.change_known, st.change_time, st.oper_valid, st.oper.base_time);
      end
    end
    check(rsp.err == err, $sformatf("%s: err %s, expected %s", what, rsp.err.name(), err.name()));
    if (check_data) begin
      check(rsp.rdata == data || (other_ok && rsp.rdata == data_other), $sformatf(
            "%s: rdata %h, expected %h", what, rsp.rdata[191:0], data[191:0]));
    end
    last_err = rsp.err;
    last_rdata = rsp.rdata;
    last_status = rsp.rdata[$bits(gate_status_t)-1:0];
    cov_command.sample(cmd.op, cmd.tbl, rsp.err);
    cover_command(cmd.op, rsp.err);
  endfunction

  // Latches are compared only with no frame in flight, because a direct
  // read is not ordered with descriptors.
  function automatic void check_status(int unsigned g);
    gate_status_t seen;
    gate_status_t want;
    gate_cfg_t other;
    bit lag;
    seen = rsp.rdata[$bits(gate_status_t)-1:0];

    // whether the unit took an open change before the step shows here
    if (model.step_open(g)) begin
      if (model.step_forward()) begin
        model.resolve_step(g, !seen.pending);
      end else if (seen.change_known) begin
        model.resolve_step(g, !seen.pending || seen.change_time == model.step_old_change(g));
      end else begin
        status_retry = 1'b1;
        return;
      end
      step_resolved++;
    end

    want = model.status(g);
    lag  = model.completion_open(g);
    check(rsp.rdata[DATA_W-1:$bits(gate_status_t)] == '0, "status bits above the row not zero");
    check(seen.pending == want.pending || lag, $sformatf(
          "gate %0d pending %0b, expected %0b", g, seen.pending, want.pending));
    if (want.pending && seen.pending && seen.change_known) begin
      check(seen.change_time == want.change_time, $sformatf(
            "gate %0d ConfigChangeTime %0d, expected %0d", g, seen.change_time, want.change_time));
    end
    check(seen.oper_valid == want.oper_valid || lag, $sformatf(
          "gate %0d oper_valid %0b, expected %0b", g, seen.oper_valid, want.oper_valid));
    if (want.oper_valid && seen.oper_valid) begin
      other = want.oper;
      if (model.oper_read_open(g)) begin
        want.oper = model.taken_config(g);
        other = model.prior_oper_config(g);
      end
      check(seen.oper == want.oper || seen.oper == other, $sformatf(
            "gate %0d oper config %p, expected %p", g, seen.oper, want.oper));
    end
    if (cyc > last_op_cyc + OUT_DELAY + 2) begin
      check(
          seen.inv_rx_latched == want.inv_rx_latched, $sformatf(
          "gate %0d invalid-rx latch %0b, expected %0b", g, seen.inv_rx_latched, want.inv_rx_latched
          ));
      check(seen.octets_latched == want.octets_latched, $sformatf(
            "gate %0d octets latch %0b, expected %0b", g, seen.octets_latched, want.octets_latched
            ));
    end
  endfunction

  // RESET AND INIT SWEEP
  // Reset and the init sweep run here, so the op and the command queued
  // by a test reach the unit in the first cycle after init.
  task automatic reset_step();
    if (reset_left > 0) begin
      rst_n = 1'b0;
      init_busy = 1'b0;
      init_idx = '0;
      init_done = 1'b0;
      op_in = '0;
      flt_in = '0;
      cmd = '0;
      cmd_direct = 1'b0;
      ptp_step = 1'b0;
      local_in = now_ns;
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        init_start = 1'b1;
      end
    end else if (init_start) begin
      init_start = 1'b0;
      init_busy = 1'b1;
      init_idx = '0;
      spare_clock_on = 1'b0;
    end else if (init_busy) begin
      init_step(init_rows);
      if (!init_busy) init_done = 1'b1;
    end
  endtask

  // DRIVER AND MONITOR
  always @(negedge clk) begin
    slot_t s;
    slot_t done;
    int unsigned out_slot;

    reset_step();
    if (rst_n && !init_busy && init_done) begin
      // gate result of the op driven OUT_DELAY cycles ago
      out_slot = (cyc + RING - OUT_DELAY) % RING;
      done = ring[out_slot];
      if (done.valid && !done.host && done.op.kind == OP_DESC && done.flt.gate_valid
          && !done.flt.sdu_fail && !done.flt.blocked) begin
        string what;
        what = $sformatf(
            "gate %0d t=%0d len=%0d",
            done.flt.gate_id,
            done.op.in_range ? done.op.time_ns : done.op.local_ns,
            done.op.length
        );
        if (trace_gate == int'(done.flt.gate_id)) begin
          $display("TRACE cycle %0d %s: pass %0b %s ipv %0b/%0d, expected %0b %s ipv %0b/%0d", cyc,
                   what, gate_out.pass, gate_out.reason.name(), gate_out.ipv_valid, gate_out.ipv,
                   done.want.pass, done.want.reason.name(), done.want.ipv_valid, done.want.ipv);
        end
        check(gate_out.pass == done.want.pass && gate_out.reason == done.want.reason, $sformatf(
              "%s: pass %0b %s, expected %0b %s",
              what,
              gate_out.pass,
              gate_out.reason.name(),
              done.want.pass,
              done.want.reason.name()
              ));
        if (errors > 0 && errors <= 6) begin
          $display("  %s", model.describe(done.flt.gate_id));
        end
        if (done.want.pass) begin
          check(
              gate_out.ipv_valid == done.want.ipv_valid &&
                (!done.want.ipv_valid || gate_out.ipv == done.want.ipv),
              $sformatf(
              "%s: ipv %0b/%0d, expected %0b/%0d",
              what,
              gate_out.ipv_valid,
              gate_out.ipv,
              done.want.ipv_valid,
              done.want.ipv
              ));
        end
        check(gate_out.ecc_err == (done.want.reason == REASON_ECC), $sformatf(
              "%s: ecc_err %0b with reason %s", what, gate_out.ecc_err, done.want.reason.name()));
        if (done.rule >= 0) take_check(done);
      end
      ring[out_slot].valid = 1'b0;
      if (ecc_rep.corr != '0 || ecc_rep.uncorr != '0) begin
        corr_total += ecc_rep.corr;
        uncorr_total += ecc_rep.uncorr;
        ecc_event();
      end
      if (evt_latch) latch_seen++;
      if (evt_change) begin
        change_seen++;
        change_evt_ns.push_back(now_ns);
      end

      // The host interface changes the bus at the edge that ends the
      // response cycle, so the unit still samples the old command there.
      if (cmd_release) begin
        cmd = '0;
        cmd_release = 1'b0;
      end

      // command response
      if (rsp.valid) begin
        check(cmd_busy, "response without a command");
        if (cmd_busy) check_rsp();
        cmd_busy = 1'b0;
        cmd_release = 1'b1;
      end else begin
        check(rsp == '0, "response fields not zero while valid is low");
        if (cmd_busy) begin
          rsp_wait++;
          if (rsp_wait > rsp_timeout) begin
            fail($sformatf("no response to %s %s %0d", cmd.op.name(), cmd.tbl.name(), cmd.index));
            last_err = CERR_OP;
            cmd_busy = 1'b0;
            cmd_release = 1'b1;
          end
        end
      end

      // local time, 10.417 ns a cycle in whole nanoseconds
      phase_ps += PS_PER_CYCLE;
      now_ns += phase_ps / 1000;
      phase_ps = phase_ps % 1000;
      ptp_step = 1'b0;
      if (step_request) begin
        // The unit never sees the time the clock would have reached without
        // a landing step, so the model stays at the last time it was shown.
        if (step_landing != 0) begin
          step_pending = longint'(step_landing) - longint'(now_ns);
          now_ns = step_landing;
          step_landing = 0;
        end else begin
          now_ns = longint'(now_ns) + step_pending;
          model.advance(now_ns - longint'(step_pending));
        end
        ptp_step = 1'b1;
        step_request = 1'b0;
        model.step(now_ns);
        step_quiet = now_ns + ADMIN_SETTLE;
      end
      model.advance(now_ns);
      local_in   = now_ns;

      // direct command pulse
      cmd_direct = 1'b0;
      if (pend_cmd_valid) begin
        cmd = pend_cmd;
        pend_cmd_valid = 1'b0;
        if (cmd_is_direct) cmd_direct = 1'b1;
        cmd_issue_ns = now_ns;
        rsp_wait = 0;
      end

      // new op into stage 16
      s = pend;
      pend.valid = 1'b0;
      if (s.valid) begin
        model_op(s);
        last_op_cyc = cyc;
      end else begin
        s = empty_slot();
        if (scrub_period != 0 && cyc % scrub_period == 0) s = other_slot(OP_SCRUB, INDEX_W'(cyc));
      end
      op_in = s.valid ? s.op : '0;
      flt_in = s.valid ? s.flt : '0;
      ring[cyc%RING] = s;
      count_cycle();
    end
  end

  // STIMULUS HELPERS
  function automatic longint unsigned op_local();
    return now_ns - DISPATCH_AGE;
  endfunction

  // Scrubs and host ops stamped one refresh lag behind the local time
  function automatic void op_fields(ref slot_t s, input int unsigned index);
    s.op.time_ns = op_local() - (64'd1 << REFRESH_LAG_LOG2);
    s.op.local_ns = op_local();
    s.op.in_range = 1'b1;
    s.op.index = index;
  endfunction

  `include "tb_unit_driver.svh"

  function automatic slot_t frame_slot(int unsigned g, longint unsigned t, int unsigned length);
    slot_t s;
    s = empty_slot();
    s.valid = 1'b1;
    s.op.valid = 1'b1;
    s.op.kind = OP_DESC;
    s.op.port = $urandom_range(NUM_PORTS - 1);
    s.op.time_ns = t;
    s.op.local_ns = op_local();
    s.op.in_range = t + BEHIND >= s.op.local_ns && t <= s.op.local_ns + AHEAD;
    s.op.length = length;
    s.op.pcp = $urandom_range(7);
    s.op.dei = $urandom_range(1);
    s.flt.filter_valid = 1'b1;
    s.flt.filter_id = $urandom_range(NUM_FILTERS - 1);
    s.flt.gate_valid = 1'b1;
    s.flt.gate_id = g;
    s.flt.meter_valid = $urandom_range(1);
    s.flt.meter_id = $urandom_range(NUM_METERS - 1);
    return s;
  endfunction

  // Admin configuration writes are not ordered with descriptors, so a frame
  // that sees the admin state and is stamped close to a write is left out,
  // and so is a frame stamped before a PTP step or just after it.
  function automatic bit frame_clear(int unsigned g, longint unsigned t);
    if (t < step_quiet) return 1'b0;
    return t >= admin_quiet[g] || model.point(g, t).entry >= 0;
  endfunction

  task automatic frame(int unsigned g, longint unsigned t, int unsigned length = 64,
                       bit probe = 1'b0);
    slot_t s;
    s = frame_slot(g, t, length);
    s.probe = probe;
    if (frame_clear(g, s.op.in_range ? t : s.op.local_ns) && !muted[g]) pend = s;
    next();
  endtask

  // Step of the local time, then one round for every gate to resync and
  // complete a taken change, then the status of every gate.
  task automatic ptp_step_now(longint signed delta);
    int unsigned count[3];
    wait_cmd();
    count = '{0, 0, 0};
    for (int unsigned g = 0; g < gates; g++) begin
      if (!model.pending(g)) continue;
      count[model.take_state(g, now_ns)]++;
      if (model.take_state(g, now_ns) != hm_ref_gate::TAKE_NO) begin
        $display("step: gate %0d change %0d taken by %0d", g, model.change_time(g),
                 model.take_time(g));
      end
    end
    $display("step by %0d ns: changes not taken %0d, taken %0d, open %0d", delta,
             count[hm_ref_gate::TAKE_NO], count[hm_ref_gate::TAKE_YES],
             count[hm_ref_gate::TAKE_OPEN]);
    step_pending = delta;
    step_request = 1'b1;
    next();
    next();
    idle(2 * (gates + 16) + OUT_DELAY + 2);
    for (int unsigned g = 0; g < gates; g++) read_status(g);
  endtask

  task automatic wait_cmd();
    while (cmd_busy || pend_cmd_valid) next();
  endtask

  task automatic direct(cmd_op_e op, table_e tbl, int unsigned index,
                        logic [DATA_W-1:0] wdata = '0);
    wait_cmd();
    pend_cmd = '0;
    pend_cmd.op = op;
    pend_cmd.tbl = tbl;
    pend_cmd.index = index;
    pend_cmd.wdata = wdata;
    pend_cmd.inject = inject_bits;
    cmd_is_direct = 1'b1;
    cmd_busy = 1'b1;
    pend_cmd_valid = 1'b1;
    next();
    wait_cmd();
  endtask

  // Latch clear as a pipeline op, with the bus set one cycle ahead
  task automatic clear_latches(int unsigned g);
    wait_cmd();
    pend_cmd = '0;
    pend_cmd.op = CMD_CLEAR;
    pend_cmd.tbl = TBL_GATE_ST;
    pend_cmd.index = g;
    cmd_is_direct = 1'b0;
    cmd_busy = 1'b1;
    pend_cmd_valid = 1'b1;
    next();
    issue(other_slot(OP_HOST, g));
  endtask

  task automatic write_entry(int unsigned g, int unsigned i, gate_entry_t e);
    logic [DATA_W-1:0] data;
    data = '0;
    data[$bits(gate_entry_t)-1:0] = e;
    direct(CMD_WRITE, TBL_GATE_ADMIN, g * list_len + i, data);
  endtask

  task automatic write_cfg(int unsigned g, gate_cfg_t c);
    logic [DATA_W-1:0] data;
    data = '0;
    data[$bits(gate_cfg_t)-1:0] = c;
    direct(CMD_WRITE, TBL_GATE_CFG, g, data);
  endtask

  // Repeated while a change recomputed by a step is not yet known, since
  // only its time shows whether the unit had taken it before the step.
  task automatic read_status(int unsigned g);
    int unsigned tries;
    tries = 0;
    do begin
      status_retry = 1'b0;
      direct(CMD_READ, TBL_GATE_ST, g);
      if (status_retry) idle(100);
      tries++;
    end while (status_retry && tries < 100);
    check(!status_retry, $sformatf("gate %0d: change time still unknown after a step", g));
  endtask

  task automatic read_back(int unsigned g);
    direct(CMD_READ, TBL_GATE_CFG, g);
    for (int unsigned i = 0; i < model.admin_config(g).list_len; i++) begin
      direct(CMD_READ, TBL_GATE_ADMIN, g * list_len + i);
    end
    for (int unsigned i = 0; i < model.oper_config(g).list_len; i++) begin
      direct(CMD_READ, TBL_GATE_OPER, g * list_len + i);
    end
    read_status(g);
  endtask

  // Admin list and configuration, retried while a copy-back may still run.
  // A base time in the past or near future is taken just before the
  // configuration write, so that the change follows within a microsecond.
  task automatic program_gate(int unsigned g, gate_cfg_t c, gate_entry_t list[],
                              base_e base = BASE_FIXED, longint unsigned offset = 0);
    for (int unsigned i = 0; i < c.list_len; i++) begin
      write_entry(g, i, list[i]);
      while (last_err == CERR_PENDING && model.copy_may_run(
          g, now_ns, copy_span
      )) begin
        idle(500);
        write_entry(g, i, list[i]);
      end
    end
    do begin
      if (last_err == CERR_PENDING) idle(500);
      if (base == BASE_PAST) c.base_time = base_past(c.cycle_time, offset);
      if (base == BASE_FUTURE) c.base_time = base_future(offset);
      if (base == BASE_FUTURE_BACK) begin
        c.base_time = base_future(offset) - c.cycle_time * (2 * SEC / c.cycle_time + 1);
      end
      write_cfg(g, c);
    end while (last_err == CERR_PENDING && model.copy_may_run(
        g, now_ns, copy_span
    ));
  endtask

  task automatic change(int unsigned g);
    direct(CMD_CHANGE, TBL_GATE_CFG, g);
  endtask

  // RANDOM SCHEDULES
  function automatic gate_entry_t rand_entry(longint unsigned interval);
    gate_entry_t e;
    e.state = $urandom_range(3) != 0;
    e.ipv_valid = $urandom_range(1);
    e.ipv = $urandom_range(7);
    e.interval = interval;
    e.octet_max = $urandom_range(3) == 0 ? 64 * (1 + $urandom_range(40)) : 0;
    return e;
  endfunction

  // Random list whose intervals sum to at most the cycle, or overrun it
  // so that the last running entry is cut.
  function automatic void rand_list(output gate_cfg_t c, output gate_entry_t list[],
                                    input int unsigned len, input bit overrun);
    longint unsigned sum;
    list = new[list_len];
    foreach (list[i]) list[i] = rand_entry(2_000 + $urandom_range(18_000));
    sum = 0;
    for (int unsigned i = 0; i < len; i++) sum += list[i].interval;
    c = '0;
    c.enable = 1'b1;
    c.admin_state = $urandom_range(1);
    c.admin_ipv_valid = $urandom_range(1);
    c.admin_ipv = $urandom_range(7);
    c.list_len = len;
    c.cycle_time = sum + (overrun ? 0 : $urandom_range(10_000));
    if (overrun && len > 1) c.cycle_time = sum - list[len-1].interval + 1;
    if (c.cycle_time < 16_000) c.cycle_time = 16_000;
    // an overrunning list is never extended, because which entry holds
    // through an extension is then open
    c.cycle_ext = overrun ? 0 : $urandom_range(20_000);
  endfunction

  // Base time in the past whose next cycle start is well clear of the
  // window in which the gate may accept the change.
  function automatic longint unsigned base_past(longint unsigned cycle, longint unsigned back);
    longint unsigned ref_time;
    longint unsigned base;
    longint unsigned rem;
    ref_time = now_ns + REF_ALLOW;
    base = now_ns - back;
    rem = (ref_time - base) % cycle;
    if (rem == 0 || rem + accept_span + 1_500 > cycle) base -= accept_span + 4_000;
    return base;
  endfunction

  // Changes of gates first to last - 1 that the model has taken by now
  function automatic int unsigned changes_taken(int unsigned first, int unsigned last);
    int unsigned taken = 0;
    for (int unsigned g = first; g < last; g++) begin
      taken += model.take_state(g, now_ns) == hm_ref_gate::TAKE_YES;
    end
    return taken;
  endfunction

  function automatic longint unsigned base_future(longint unsigned ahead);
    return now_ns + REF_ALLOW + accept_span + ahead;
  endfunction

  // PROBES
  // Each probed gate gets a frame 1 ns before and one exactly at every
  // boundary, sent with a lag of up to PORT_LAG; filler frames go to
  // random gates between the probes.
  longint unsigned probe_next[];
  longint unsigned probe_lag[];
  bit probe_on[];

  task automatic probe_start(int unsigned g, longint unsigned from);
    probe_on[g]   = 1'b1;
    probe_next[g] = model.next_boundary(g, from);
    probe_lag[g]  = $urandom_range(PORT_LAG);
  endtask

  task automatic probe_stop_all();
    foreach (probe_on[g]) probe_on[g] = 1'b0;
  endtask

  task automatic run_until(longint unsigned t_end, int unsigned filler_pct,
                           int unsigned length_max = 200);
    while (now_ns < t_end) begin
      int best;
      best = -1;
      foreach (probe_on[g]) begin
        // a probe that fell behind skips to boundaries within the port lag
        if (probe_on[g] && probe_next[g] == hm_ref_gate::NEVER) continue;
        if (probe_on[g] && probe_next[g] + PORT_LAG + 1_000 < op_local()) begin
          probe_next[g] = model.next_boundary(g, op_local() - PORT_LAG);
        end
        if (probe_on[g] && probe_next[g] + probe_lag[g] + 1 <= op_local()) begin
          if (best < 0 || probe_next[g] < probe_next[best]) best = g;
        end
      end
      if (best >= 0) begin
        longint unsigned x;
        x = probe_next[best];
        frame(best, x - 1, 64 + $urandom_range(length_max), 1'b1);
        frame(best, x, 64 + $urandom_range(length_max), 1'b1);
        probes++;
        probe_next[best] = model.next_boundary(best, x);
        probe_lag[best]  = $urandom_range(PORT_LAG);
      end else if ($urandom_range(99) < filler_pct) begin
        longint unsigned t;
        t = op_local() - $urandom_range(PORT_LAG);
        if ($urandom_range(99) < stale_pct) t = longint'(t) + stale_offset;
        frame($urandom_range(gates - 1), t, 64 + $urandom_range(length_max));
      end else begin
        next();
      end
    end
  endtask

  task automatic run_for(longint unsigned span, int unsigned filler_pct,
                         int unsigned length_max = 200);
    run_until(now_ns + span, filler_pct, length_max);
  endtask

  task automatic setup_random(int unsigned g, bit overrun, bit past);
    gate_cfg_t   c;
    gate_entry_t list[];
    int unsigned len;
    len = 1 + $urandom_range(list_len - 1);
    rand_list(c, list, len, overrun);
    if (past) program_gate(g, c, list, BASE_PAST, $urandom_range(50_000_000));
    else program_gate(g, c, list, BASE_FUTURE, $urandom_range(100_000));
    change(g);
  endtask

  // TESTS
  task automatic test_transitions();
    for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, $urandom_range(1));
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    run_for(REF_ALLOW + 600_000, 20);
    for (int round = 0; round < 2; round++) begin
      for (int unsigned g = 0; g < gates; g += 2) setup_random(g, $urandom_range(1), 1'b1);
      run_for(REF_ALLOW + 400_000, 20);
    end
    probe_stop_all();
    for (int unsigned g = 0; g < gates; g++) read_back(g);
  endtask

  // Last running entry cut at the cycle end to 1 ns, last entry holding
  task automatic test_cycle_cut();
    for (int unsigned g = 0; g < gates; g++) begin
      gate_cfg_t   c;
      gate_entry_t list[];
      rand_list(c, list, 2 + $urandom_range(list_len - 2), g % 2 == 0);
      c.cycle_ext = 0;
      program_gate(g, c, list, BASE_FUTURE, $urandom_range(20_000));
      change(g);
    end
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    run_for(REF_ALLOW + 800_000, 10);
    for (int unsigned g = 0; g < gates; g++) read_back(g);
  endtask

  // Octet maximum crossed by back-to-back frames, with and without the latch
  task automatic test_octets();
    gate_cfg_t   c;
    gate_entry_t list[];
    list = new[list_len];
    for (int unsigned g = 0; g < gates; g++) begin
      c = '0;
      c.enable = 1'b1;
      c.octets_en = g % 2;
      c.list_len = 2;
      c.cycle_time = 20_000;
      list[0] = '{
          state: 1'b1,
          ipv_valid: 1'b1,
          ipv: 3'(g),
          interval: 10_000,
          octet_max: 3_000
      };
      list[1] = '{state: 1'b1, ipv_valid: 1'b0, ipv: 3'd0, interval: 10_000, octet_max: 0};
      program_gate(g, c, list, BASE_FUTURE, 0);
      change(g);
    end
    run_until(model.change_time(gates - 1) + 50_000, 0);
    for (int round = 0; round < 40; round++) begin
      for (int unsigned g = 0; g < gates; g++) begin
        // the third frame of round 0 fills the maximum exactly
        for (int n = 0; n < 3; n++) begin
          frame(g, op_local() - 3_000 + n, round % 4 == 0 ? 1_000 : 1_000 + $urandom_range(700));
        end
        if (round % 4 == 0) frame(g, op_local() - 3_000, 1);
      end
      if (round % 8 == 4) begin
        for (int unsigned g = 0; g < gates; g++) read_status(g);
        for (int unsigned g = 0; g < gates; g++) clear_latches(g);
      end
      run_for(7_000, 5, 1500);
    end
  endtask

  // Both latches set and cleared while frames keep arriving
  task automatic test_latches();
    gate_cfg_t   c;
    gate_entry_t list[];
    for (int unsigned g = 0; g < gates; g++) begin
      rand_list(c, list, 4, 1'b0);
      c.inv_rx_en = $urandom_range(1);
      c.octets_en = $urandom_range(1);
      foreach (list[i]) if (list[i].octet_max != 0) list[i].octet_max = 64 + $urandom_range(600);
      program_gate(g, c, list, BASE_FUTURE, 0);
      change(g);
    end
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    run_for(REF_ALLOW + 50_000, 40, 600);
    for (int round = 0; round < 30; round++) begin
      run_for(20_000, 60, 600);
      for (int unsigned g = 0; g < gates; g++) begin
        if ($urandom_range(1)) clear_latches(g);
        frame($urandom_range(gates - 1), op_local() - $urandom_range(PORT_LAG), 64);
      end
      if (round % 10 == 0) for (int unsigned g = 0; g < gates; g++) read_status(g);
    end
  endtask

  // Disabled gate and gate without an operational configuration
  task automatic test_disabled();
    gate_cfg_t   c;
    gate_entry_t list[];
    for (int unsigned g = 0; g < gates; g++) begin
      rand_list(c, list, 3, 1'b0);
      c.inv_rx_en = 1'b0;
      c.enable = g % 2;
      if (g % 4 != 3) begin
        program_gate(g, c, list, BASE_FUTURE, 0);
        change(g);
      end
    end
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    run_for(REF_ALLOW + 200_000, 30);
    for (int unsigned g = 0; g < gates; g++) read_status(g);
  endtask

  // Config change inside the current cycle, inside the extension and beyond
  task automatic test_change_timing();
    gate_cfg_t   c;
    gate_entry_t list[];
    for (int unsigned g = 0; g < gates; g++) begin
      rand_list(c, list, 1 + $urandom_range(2), 1'b0);
      if (c.cycle_time < 40_000) c.cycle_time = 40_000 + $urandom_range(20_000);
      c.cycle_ext = 10_000 + $urandom_range(10_000);
      program_gate(g, c, list, BASE_FUTURE, 0);
      change(g);
    end
    run_until(now_ns + REF_ALLOW + 100_000, 10);
    for (int round = 0; round < 3; round++) begin
      for (int unsigned g = 0; g < gates; g++) begin
        gate_cfg_t oper;
        longint unsigned cycle_start;
        longint unsigned target;
        oper = model.oper_config(g);
        rand_list(c, list, 1 + $urandom_range(2), 1'b0);
        if (c.cycle_time < 46_000) c.cycle_time += $urandom_range(46_000 - c.cycle_time);
        c.cycle_ext = 5_000;
        // change time at a chosen place relative to the old cycles
        target = now_ns + REF_ALLOW + accept_span + 80_000;
        cycle_start = hm_ref_gate::grid_at_or_after(oper.base_time, oper.cycle_time, target);
        case (g % 4)
          0: c.base_time = cycle_start + oper.cycle_time / 2;
          1: c.base_time = cycle_start + oper.cycle_time + oper.cycle_ext / 2;
          2: c.base_time = cycle_start + oper.cycle_time + oper.cycle_ext + 3_000;
          default: c.base_time = cycle_start + oper.cycle_time;
        endcase
        program_gate(g, c, list);
        change(g);
      end
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
      run_for(REF_ALLOW + 250_000, 10);
      probe_stop_all();
    end
    for (int unsigned g = 0; g < gates; g++) read_back(g);
  endtask

  // Admin writes refused while a change is pending, cancel, write again
  task automatic test_pending();
    gate_cfg_t   c;
    gate_entry_t list[];
    for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, 1'b0);
    run_for(REF_ALLOW + 100_000, 10);
    for (int round = 0; round < 3; round++) begin
      for (int unsigned g = 0; g < gates; g++) begin
        rand_list(c, list, 2 + $urandom_range(4), 1'b0);
        program_gate(g, c, list, BASE_PAST, 1_000_000);
        change(g);
        read_status(g);
        write_entry(g, 0, rand_entry(3_000));
        write_cfg(g, c);
        direct(CMD_CHANGE, TBL_GATE_CFG, g);
        if (g % 2 == 0) begin
          direct(CMD_CANCEL, TBL_GATE_CFG, g);
          write_entry(g, 1, rand_entry(4_000));
          read_status(g);
        end
      end
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);

      // a cancel 2.5 us before the change time, after its take, is refused
      run_until(model.change_time(1) - 2_500, 10);
      direct(CMD_CANCEL, TBL_GATE_CFG, 1);
      run_for(REF_ALLOW + 120_000, 10);
      probe_stop_all();
      for (int unsigned g = 0; g < gates; g++) direct(CMD_CANCEL, TBL_GATE_CFG, g);
      for (int unsigned g = 0; g < gates; g++) read_back(g);
    end
  endtask

  // Change on every gate, then a PTP step; forward steps keep the phase
  task automatic test_change_step();
    for (int unsigned g = 0; g < gates; g++) setup_random(g, $urandom_range(1), 1'b1);
    run_for(REF_ALLOW + 60_000, 10);
    for (int round = 0; round < 4; round++) begin
      for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, $urandom_range(1));
      if (round % 2 == 1) run_for(20_000, 10);
      ptp_step_now(round == 2 ? -longint'(100_000) : longint'(2 * SEC + $urandom_range(1000)));
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
      run_for(2 * REF_ALLOW + 100_000, 10);
      probe_stop_all();
      for (int unsigned g = 0; g < gates; g++) read_status(g);
    end
  endtask

  // A random list on every even gate, with time for its change to take effect
  task automatic start_even_gates();
    for (int unsigned g = 0; g < gates; g += 2) setup_random(g, 1'b0, 1'b0);
    run_for(REF_ALLOW + 150_000, 10);
  endtask

  // Forward step of one to two seconds with every gate probed across it,
  // then every gate read back
  task automatic step_and_read_back(longint unsigned settle_ns);
    ptp_step_now(longint'(SEC + $urandom_range(SEC)));
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    run_for(REF_ALLOW + settle_ns, 10);
    probe_stop_all();
    for (int unsigned g = 0; g < gates; g++) read_back(g);
  endtask

  // Forward step while every gate has a change pending whose time is
  // already known. Odd gates have never had an operational configuration.
  // The recomputed change must keep the phase of the admin base time.
  task automatic test_step_known();
    start_even_gates();
    for (int round = 0; round < 3; round++) begin
      for (int unsigned g = 0; g < gates; g++) setup_random(g, $urandom_range(1), 1'b1);
      run_for(30_000, 10);
      for (int unsigned g = 0; g < gates; g++) read_status(g);
      step_and_read_back(250_000);
    end
  endtask

  // Step a few microseconds before the pending changes take effect. A
  // change already taken keeps its time and completes at the step, one
  // not yet taken is recomputed from the step reference time.
  task automatic test_step_near_change();
    start_even_gates();
    for (int round = 0; round < 2; round++) begin
      longint unsigned first;
      for (int unsigned g = 0; g < gates; g++) begin
        gate_cfg_t   c;
        gate_entry_t list[];
        rand_list(c, list, 1 + $urandom_range(3), 1'b0);
        program_gate(g, c, list, BASE_FUTURE, (gates - g) * 1_000);
        change(g);
      end
      first = model.change_time(gates - 1);
      run_until(first - 5_000, 10);
      step_and_read_back(250_000);
    end
  endtask

  // All gates on 16 us cycles of 2 us intervals, one frame per cycle
  task automatic test_all_gates();
    gate_cfg_t   c;
    gate_entry_t list[];
    list = new[list_len];
    for (int unsigned g = 0; g < gates; g++) begin
      c = '0;
      c.enable = 1'b1;
      c.list_len = 8;
      c.cycle_time = 16_000;
      for (int i = 0; i < 8; i++) begin
        list[i] = rand_entry(2_000);
        list[i].state = (i + g) % 2;
        list[i].octet_max = 0;
      end
      program_gate(g, c, list, BASE_PAST, 1_000 * g);
      change(g);
    end
    run_for(REF_ALLOW + 20_000, 0);
    for (longint unsigned n = 0; n < 60_000; n++) begin
      longint unsigned t;
      case ($urandom_range(
          7
      ))
        0: t = op_local() + $urandom_range(AHEAD);
        default: t = op_local() - $urandom_range(4_400);
      endcase
      frame(n % gates, t, 64);
    end
  endtask

  // Interval tag reused after a long pause: the count starts from zero
  task automatic test_tag_reuse();
    gate_cfg_t   c;
    gate_entry_t list[];
    list = new[list_len];
    c = '0;
    c.enable = 1'b1;
    c.list_len = 2;
    c.cycle_time = 16_000;
    c.octets_en = 1'b0;
    for (int i = 0; i < 2; i++) begin
      list[i] = rand_entry(8_000);
      list[i].state = 1'b1;
      list[i].octet_max = 1_500;
    end
    for (int unsigned g = 0; g < gates; g++) begin
      program_gate(g, c, list, BASE_PAST, 0);
      change(g);
    end
    run_for(REF_ALLOW + 20_000, 0);
    for (int round = 0; round < 12; round++) begin
      for (int unsigned g = 0; g < gates; g++) begin
        frame(g, op_local() - 1_000, 1_000);
        frame(g, op_local() - 1_000, 500);
        frame(g, op_local() - 1_000, 1);
      end
      idle(2_000 + $urandom_range(20_000) * (round % 3));
    end
  endtask

  // Injected code bits on admin list and configuration writes. One bit is
  // corrected on every read and changes nothing, two bits are reported on
  // a host read and healed by a clean rewrite.
  task automatic test_ecc_inject();
    gate_cfg_t   c;
    gate_entry_t list[];
    string       key;
    for (int unsigned g = 0; g < gates / 2; g++) begin
      rand_list(c, list, 2 + $urandom_range(4), 1'b0);
      inject_bits = g % 2 == 0 ? 2'b01 : 2'b10;
      program_gate(g, c, list, BASE_FUTURE, $urandom_range(20_000));
      inject_bits = 2'b00;
      change(g);
    end
    for (int unsigned g = 0; g < gates / 2; g++) probe_start(g, now_ns);
    run_for(REF_ALLOW + 200_000, 20);
    probe_stop_all();
    for (int unsigned g = 0; g < gates / 2; g++) read_back(g);

    for (int unsigned g = gates / 2; g < gates; g++) begin
      rand_list(c, list, 4, 1'b0);
      inject_bits = 2'b11;
      for (int unsigned i = 0; i < 4; i++) write_entry(g, i, list[i]);
      write_cfg(g, c);
      inject_bits = 2'b00;
      for (int unsigned i = 0; i < 4; i++) direct(CMD_READ, TBL_GATE_ADMIN, g * list_len + i);
      direct(CMD_READ, TBL_GATE_CFG, g);
      idle(8);
      for (int unsigned i = 0; i < 4; i++) begin
        key = row_key(TBL_GATE_ADMIN, g * list_len + i);
        check(ecc_seen.exists(key), {"no uncorrectable ECC event on ", key});
        write_entry(g, i, list[i]);
      end
      key = row_key(TBL_GATE_CFG, g);
      check(ecc_seen.exists(key), {"no uncorrectable ECC event on ", key});
      write_cfg(g, c);
      read_back(g);
    end

    idle(8);
    foreach (inject_kind[k]) begin
      check(ecc_seen.exists(k), {"no ECC event on ", k});
    end
    $display("rows injected %0d, with events %0d", inject_kind.num(), ecc_seen.num());
  endtask

  // Reset with frames and a command in flight. A status read reaches the
  // unit in the first cycle after init, and a frame in the first cycle
  // that a descriptor dispatched after init can reach this stage.
  task automatic reset_mid_traffic(int unsigned g_first);
    reset_left = 5;
    wait (!rst_n);
    @(posedge clk);
    pend = empty_slot();
    foreach (ring[i]) ring[i] = empty_slot();
    cmd_busy = 1'b0;
    cmd_release = 1'b0;
    pend_cmd_valid = 1'b0;
    step_request = 1'b0;
    model = new(gates, list_len);
    foreach (admin_quiet[g]) admin_quiet[g] = 0;
    step_quiet = 0;
    probe_stop_all();
    latch_expected = latch_seen;
    change_seen = 0;

    pend_cmd = '0;
    pend_cmd.op = CMD_READ;
    pend_cmd.tbl = TBL_GATE_ST;
    pend_cmd.index = g_first;
    cmd_is_direct = 1'b1;
    cmd_busy = 1'b1;
    pend_cmd_valid = 1'b1;
    wait (init_done);
    idle(ST_FLT_OUT - ST_OP - 1);
    frame(g_first, op_local() - $urandom_range(PORT_LAG), 64);
    wait_cmd();
  endtask

  task automatic test_reset_traffic();
    for (int round = 0; round < 3; round++) begin
      for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, $urandom_range(1));
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
      run_for(REF_ALLOW + 60_000 + $urandom_range(40_000), 60);

      // status read still waiting for its answer when the reset comes
      wait_cmd();
      pend_cmd = '0;
      pend_cmd.op = CMD_READ;
      pend_cmd.tbl = TBL_GATE_ST;
      pend_cmd.index = $urandom_range(gates - 1);
      cmd_is_direct = 1'b1;
      cmd_busy = 1'b1;
      pend_cmd_valid = 1'b1;
      for (int n = 0; n < 3; n++) frame($urandom_range(gates - 1), op_local() - 100, 64);
      reset_mid_traffic($urandom_range(gates - 1));
      run_for(20_000, 30);
      for (int unsigned g = 0; g < gates; g++) read_back(g);
    end
    for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, 1'b1);
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    run_for(REF_ALLOW + 100_000, 30);
  endtask

  // Backward and forward steps with frames still stamped on the old
  // timeline. Those are out of range and resolved at the local time.
  task automatic test_step_back();
    gate_cfg_t   c;
    gate_entry_t list[];
    for (int unsigned g = 0; g < gates; g++) begin
      rand_list(c, list, 1 + $urandom_range(7), $urandom_range(1));
      program_gate(g, c, list, BASE_PAST, 5 * SEC + $urandom_range(SEC));
      change(g);
    end
    run_for(REF_ALLOW + 60_000, 20);
    for (int round = 0; round < 3; round++) begin
      longint signed delta;
      case (round)
        0: delta = -longint'(2 * SEC);
        1: delta = -longint'(100_000);
        default: delta = longint'(SEC + $urandom_range(1000));
      endcase
      ptp_step_now(delta);
      stale_pct = 50;
      stale_offset = -delta;
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
      run_for(REF_ALLOW + 80_000, 40);
      probe_stop_all();
      stale_pct = 0;
      for (int unsigned g = 0; g < gates; g++) read_status(g);
    end
  endtask

  // Host list and configuration traffic back to back while every gate
  // fetches a 2 us entry and frames come every cycle
  task automatic test_host_traffic();
    gate_cfg_t   c;
    gate_entry_t list        [];
    bit          frames_done;
    int unsigned commands;
    list = new[list_len];
    for (int unsigned g = 0; g < gates; g++) begin
      c = '0;
      c.enable = 1'b1;
      c.list_len = 8;
      c.cycle_time = 16_000;
      for (int i = 0; i < 8; i++) begin
        list[i] = rand_entry(2_000);
        list[i].state = (i + g) % 2;
      end
      program_gate(g, c, list, BASE_PAST, 1_000 * g);
      change(g);
    end
    run_for(REF_ALLOW + 20_000, 0);

    frames_done = 1'b0;
    commands = 0;
    fork
      begin
        for (int n = 0; n < 40_000; n++) begin
          frame(n % gates, op_local() - $urandom_range(4_400), 64 + $urandom_range(200));
        end
        frames_done = 1'b1;
      end
      begin
        while (!frames_done) begin
          int unsigned g;
          int unsigned i;
          g = $urandom_range(gates - 1);
          i = $urandom_range(list_len - 1);
          case ($urandom_range(
              9
          ))
            0, 1, 2: write_entry(g, i, rand_entry(2_000 + $urandom_range(3_000)));
            3, 4: direct(CMD_READ, TBL_GATE_ADMIN, g * list_len + i);
            5, 6: direct(CMD_READ, TBL_GATE_OPER, g * list_len + $urandom_range(7));
            7: direct(CMD_READ, TBL_GATE_CFG, g);
            8: read_status(g);
            default: begin
              if ($urandom_range(19) == 0 && !model.pending(g)) begin
                c = model.admin_config(g);
                c.list_len = 1 + $urandom_range(list_len - 1);
                c.base_time = base_past(c.cycle_time, 1_000 * g);
                write_cfg(g, c);
                if (last_err == CERR_NONE) change(g);
              end else begin
                direct(CMD_READ, TBL_GATE_ADMIN, g * list_len + i);
              end
            end
          endcase
          commands++;
        end
      end
    join
    $display("host commands under traffic %0d", commands);
  endtask

  // Full size: the last gates run their whole 64-entry list
  task automatic test_full_size();
    gate_cfg_t   c;
    gate_entry_t list  [];
    int unsigned chosen[$ ];
    chosen = '{0, 1, gates / 2 - 1, gates / 2, gates - 2, gates - 1};
    foreach (chosen[k]) begin
      int unsigned g;
      g = chosen[k];
      rand_list(c, list, g >= gates - 2 ? list_len : 1 + $urandom_range(7), 1'b0);
      foreach (list[i]) list[i].interval = 2_000 + $urandom_range(1_000);
      c.cycle_time = 0;
      for (int unsigned i = 0; i < c.list_len; i++) c.cycle_time += list[i].interval;
      if (c.cycle_time < 16_000) c.cycle_time = 16_000;
      program_gate(g, c, list, BASE_FUTURE, $urandom_range(10_000));
      change(g);
    end
    foreach (chosen[k]) probe_start(chosen[k], now_ns);
    run_for(REF_ALLOW + 260_000, 20);
    probe_stop_all();
    read_back(gates - 1);
  endtask

  // ConfigChange on every gate of the full size followed at once by a
  // step, then every gate's first boundaries probed
  task automatic test_change_all_step();
    gate_cfg_t   c;
    gate_entry_t list[];
    for (int round = 0; round < 2; round++) begin
      for (int unsigned g = 0; g < gates; g++) begin
        rand_list(c, list, 1 + $urandom_range(2), 1'b0);
        if (round == 0 || g % 2 == 0)
          program_gate(g, c, list, BASE_PAST, $urandom_range(50_000_000));
        else program_gate(g, c, list, BASE_FUTURE, 100_000 + $urandom_range(100_000));
      end
      for (int unsigned g = 0; g < gates; g++) change(g);
      if (round == 0) begin
        longint unsigned last;
        last = 0;
        for (int unsigned g = 0; g < gates; g++) begin
          if (model.change_time(g) > last) last = model.change_time(g);
        end
        run_until(last + 20_000, 5);
      end else begin
        ptp_step_now(longint'(2 * SEC + $urandom_range(1000)));
        for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
        run_for(2 * REF_ALLOW + 40_000, 5);
        probe_stop_all();
      end
    end
  endtask

  // Refused commands: ranges, ops the table has not, indexes beyond it,
  // a change of a configuration never written and a cancel with nothing
  // pending. None of them changes anything.
  task automatic test_cmd_errors();
    gate_cfg_t   c;
    gate_entry_t list[];
    gate_entry_t e;
    change(0);
    for (int n = 0; n < 60; n++) begin
      int unsigned g;
      g = $urandom_range(gates - 1);
      e = rand_entry($urandom_range(1_999));
      write_entry(g, $urandom_range(list_len - 1), e);
      rand_list(c, list, 1 + $urandom_range(3), 1'b0);
      case (n % 3)
        0: c.cycle_time = $urandom_range(15_999);
        1: c.list_len = 0;
        default: c.list_len = list_len + 1 + $urandom_range(2 ** LIST_IDX_W - list_len - 1);
      endcase
      write_cfg(g, c);
      direct(CMD_WRITE, TBL_GATE_OPER, g * list_len);
      direct(CMD_COMMIT, TBL_GATE_CFG, g);
      direct(CMD_CHANGE, TBL_GATE_ADMIN, g * list_len);
      direct(CMD_READ, TBL_GATE_CFG, gates + $urandom_range(100));
      direct(CMD_READ, TBL_GATE_ADMIN, gates * list_len + $urandom_range(100));
      direct(CMD_CANCEL, TBL_GATE_CFG, g);
    end
    for (int unsigned g = 0; g < gates; g++) read_back(g);
    for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, 1'b1);
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    run_for(REF_ALLOW + 60_000, 20);
    for (int unsigned g = 0; g < gates; g++) read_back(g);
  endtask

  // Forward steps inside the round in which one gate may take its change.
  // The status after the step shows which way the unit went.
  task automatic test_step_take_window();
    start_even_gates();
    for (int round = 0; round < 4; round++) begin
      gate_cfg_t c;
      gate_entry_t list[];
      int unsigned chosen;
      longint unsigned take;
      for (int unsigned g = 0; g < gates; g++) begin
        rand_list(c, list, 1 + $urandom_range(3), 1'b0);
        program_gate(g, c, list, BASE_FUTURE, (gates - g) * 3_000);
        change(g);
      end
      chosen = $urandom_range(gates - 1);
      take   = model.take_time(chosen);
      run_until(take + $urandom_range(model.round_ns), 10);
      step_and_read_back(100_000);
    end
  endtask

  // Backward step a microsecond before the first pending change, once most
  // gates have taken theirs into the schedule. A taken change keeps its
  // time, so the gate runs its old list again from the step reference and
  // changes over when the local time comes back to the change time. A
  // change not yet taken is recomputed from the step reference.
  task automatic test_step_rewind();
    start_even_gates();
    for (int round = 0; round < 2; round++) begin
      longint unsigned first;
      longint unsigned last;
      int unsigned taken;
      for (int unsigned g = 0; g < gates; g++) begin
        gate_cfg_t   c;
        gate_entry_t list[];
        rand_list(c, list, 1 + $urandom_range(3), 1'b0);
        program_gate(g, c, list, BASE_FUTURE, 60_000 + (gates - g) * 400);
        change(g);
      end
      first = hm_ref_gate::NEVER;
      last  = 0;
      for (int unsigned g = 0; g < gates; g++) begin
        if (!model.pending(g)) continue;
        if (model.change_time(g) < first) first = model.change_time(g);
        if (model.change_time(g) > last) last = model.change_time(g);
      end
      run_until(first - 1_000, 10);
      taken = changes_taken(0, gates);
      $display("rewind round %0d: %0d of %0d changes taken at the step", round, taken, gates);
      check(taken >= gates / 2, $sformatf("only %0d changes taken before the step", taken));
      ptp_step_now(-longint'(REF_ALLOW + 100_000 + $urandom_range(50_000)));
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
      run_until(last + 100_000, 10);
      probe_stop_all();
      for (int unsigned g = 0; g < gates; g++) begin
        check(!model.pending(g), $sformatf("gate %0d: change still pending after its time", g));
        read_back(g);
      end
    end
  endtask

  // Step, then frames stamped from 3 us before it to 3 us after it, sent
  // once every gate has had its re-sync visit. Gates whose take was open at
  // the step get no frames until their status has shown the outcome.
  task automatic step_with_stale_frames(longint signed delta);
    longint unsigned t_step;
    wait_cmd();
    step_pending = delta;
    step_request = 1'b1;
    next();
    next();
    t_step = now_ns;
    for (int unsigned g = 0; g < gates; g++) muted[g] = model.step_open(g);
    idle(gates + 16 + OUT_DELAY);
    step_quiet = 0;
    for (longint unsigned t = t_step - 3_000; t < t_step + 3_000; t += 10) begin
      frame((t / 10) % gates, t, 64 + $urandom_range(200));
    end
    idle(OUT_DELAY + 4);
    for (int unsigned g = 0; g < gates; g++) read_status(g);
    foreach (muted[g]) muted[g] = 1'b0;
  endtask

  // Closed admin state and open entries with an IPV, from a base time in
  // the past
  task automatic program_open_list(int unsigned g);
    gate_cfg_t   c;
    gate_entry_t list[];
    list = new[list_len];
    foreach (list[i]) list[i] = '0;
    c = '0;
    c.enable = 1'b1;
    c.list_len = 3;
    c.cycle_time = 16_000 + $urandom_range(5_000);
    for (int i = 0; i < 3; i++) begin
      list[i] = rand_entry(2_000 + $urandom_range(4_000));
      list[i].state = 1'b1;
      list[i].ipv_valid = 1'b1;
      list[i].ipv = 3'(2 + i);
    end
    program_gate(g, c, list, BASE_PAST, 2 * SEC + $urandom_range(50_000_000));
    change(g);
  endtask

  // Frames stamped before a step and decided after the re-sync visit see
  // the hold state up to the first boundary of the re-synchronized list.
  // Gates 0 and 1 run open entries behind a closed admin state, 2 and 3 a
  // random list, 4 to 11 have a change taken when the step comes, which a
  // forward step completes and a backward step rewinds, 12 and 13 never had
  // an operational configuration, and 14 and 15 copy a change back. Every
  // base that can be operational at a step lies two seconds back, so that
  // no backward step puts one ahead.
  task automatic test_step_stale();
    gate_cfg_t   c;
    gate_entry_t list[];
    for (int round = 0; round < 4; round++) begin
      longint signed   delta;
      longint unsigned first;
      int unsigned     taken;
      case (round)
        0: delta = 856_000;
        1: delta = -856_000;
        2: delta = longint'(2 * SEC + $urandom_range(1000));
        default: delta = -longint'(SEC);
      endcase
      for (int unsigned g = 0; g < 2; g++) program_open_list(g);
      for (int unsigned g = 2; g < 12; g++) begin
        rand_list(c, list, 1 + $urandom_range(3), 1'b0);
        program_gate(g, c, list, BASE_PAST, 2 * SEC + $urandom_range(50_000_000));
        change(g);
      end
      run_for(REF_ALLOW + 120_000, 10);
      // Gates 14 and 15 first, so that their changes complete just before
      // the step. Their cycle exceeds the 39 us lead, so that the change
      // time is the grid point that BASE_FUTURE_BACK aims at.
      for (int unsigned k = 0; k < 10; k++) begin
        int unsigned g;
        g = k < 2 ? 14 + k : k + 2;
        rand_list(c, list, 1 + $urandom_range(3), 1'b0);
        if (g < 12) begin
          program_gate(g, c, list, BASE_FUTURE, 40_000 + (g - 4) * 700);
        end else begin
          if (c.cycle_time < 42_000) c.cycle_time = 42_000 + $urandom_range(20_000);
          program_gate(g, c, list, BASE_FUTURE_BACK, 39_000);
        end
        change(g);
      end
      first = hm_ref_gate::NEVER;
      for (int unsigned g = 4; g < 12; g++) begin
        if (model.pending(g) && model.change_time(g) < first) first = model.change_time(g);
      end
      run_until(first - 1_000, 10);
      taken = changes_taken(4, 12);
      $display("stale round %0d: step %0d ns, %0d of 8 changes taken", round, delta, taken);
      check(taken >= 4, $sformatf("only %0d changes taken before the step", taken));
      step_with_stale_frames(delta);
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
      run_for(REF_ALLOW + 60_000, 10);
      probe_stop_all();
      for (int unsigned g = 0; g < gates; g++) read_back(g);
    end
  endtask

  // Small backward step just before the changes of every gate of the full
  // size, all taken. The re-sync visit takes each change again at once, so
  // that the new list starts at its ConfigChangeTime even when that comes
  // before the gate's next visit.
  task automatic test_step_back_near();
    gate_cfg_t       c    [];
    gate_entry_t     list [];
    longint unsigned base;
    c = new[gates];
    for (int round = 0; round < 2; round++) begin
      int unsigned taken;
      for (int unsigned g = 0; g < gates; g++) begin
        rand_list(c[g], list, 1 + $urandom_range(3), 1'b0);
        program_gate(g, c[g], list, BASE_PAST, 2 * SEC + $urandom_range(50_000_000));
        change(g);
      end
      run_for(REF_ALLOW + 120_000, 5);

      // Lists first, then one base time 50 ns apart per gate, so that every
      // ConfigChangeTime is its base and all lie within a few microseconds
      for (int unsigned g = 0; g < gates; g++) begin
        rand_list(c[g], list, 1 + $urandom_range(3), 1'b0);
        program_gate(g, c[g], list);
      end
      base = now_ns + REF_ALLOW + gates * 4 * model.round_ns + 20_000;
      for (int unsigned g = 0; g < gates; g++) begin
        c[g].base_time = base + g * 50;
        write_cfg(g, c[g]);
        change(g);
      end
      run_until(base - 600, 5);
      taken = changes_taken(0, gates);
      $display("near round %0d: %0d of %0d changes taken", round, taken, gates);
      check(taken >= gates / 2, $sformatf("only %0d changes taken before the step", taken));
      step_with_stale_frames(-longint'(1_000 + round * 2_000));
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
      run_for(REF_ALLOW + 40_000, 5);
      probe_stop_all();
      for (int unsigned g = 0; g < gates; g += 9) read_back(g);
    end
  endtask

  // Whether the engine rewrites the whole window row of gate g in this cycle
  function automatic bit row_rewrite(int unsigned g);
    if (full_size) begin
      return dut_full.u_window.i_push && dut_full.u_window.i_push_flush
          && 32'(dut_full.u_window.i_push_gate) == g;
    end
    return dut.u_window.i_push && dut.u_window.i_push_flush && 32'(dut.u_window.i_push_gate) == g;
  endfunction

  // Frames of one run in every cycle around the re-sync rewrite of its gate.
  // The run is filled to within 63 octets of its maximum before a small
  // step. A frame that reads the window before the rewrite is dropped for
  // its octets, and one that reads it in the rewrite cycle or later sees the
  // closed hold. Up to the rewrite the model is a copy taken before the step.
  task automatic test_flush_inflight();
    gate_cfg_t c;
    gate_entry_t list[];
    int unsigned g;
    int unsigned period;
    g = $urandom_range(gates - 1);
    period = engine_round();

    // Closed hold, one open entry with a maximum
    list = new[list_len];
    foreach (list[i]) list[i] = '0;
    c = '0;
    c.enable = 1'b1;
    c.list_len = 1;
    c.cycle_time = 100_000;
    list[0] = '{
        state: 1'b1,
        ipv_valid: 1'b1,
        ipv: 3'd5,
        interval: 100_000,
        octet_max: 2_000 + $urandom_range(2_000)
    };
    program_gate(g, c, list, BASE_FUTURE, 0);
    change(g);
    run_until(model.change_time(g) + 20_000, 0);

    for (int round = 0; round < 4; round++) begin
      hm_ref_gate         prior;
      hm_ref_gate         stepped;
      hm_ref_gate_point_t run;
      longint signed      delta;
      longint unsigned    target;
      longint unsigned    filled;
      int unsigned        fills;
      int unsigned        rewrite;  // cycles from the step to the rewrite
      int unsigned        octets_from;
      int unsigned        closed_from;
      int unsigned        passes_from;

      // Fill the run
      run = model.point(g, op_local() - 1_000);
      check(run.open && run.limited, $sformatf("gate %0d: no open run with a maximum", g));
      target = run.octet_max - $urandom_range(63);
      filled = 0;
      fills = 0;
      passes_from = passes;
      while (filled < target) begin
        longint unsigned length;
        length = 64 + $urandom_range(900);
        if (length > target - filled) length = target - filled;
        frame(g, op_local() - 1_000, length);
        filled += length;
        fills++;
      end
      idle(OUT_DELAY + 4);
      check(passes - passes_from == fills, $sformatf(
            "%0d of %0d frames passed while the run was filled", passes - passes_from, fills));

      // Step, frames in every cycle until eight have read the rewritten row
      delta = 1_000 + $urandom_range(3_000);
      if (round % 2 == 1) delta = -delta;
      prior = model.copy();
      step_pending = delta;
      step_request = 1'b1;
      next();
      stepped = model;
      model = prior;
      step_quiet = 0;
      rewrite = 0;
      octets_from = reason_count[REASON_OCTETS];
      closed_from = reason_count[REASON_GATE_CLOSED];
      passes_from = passes;
      for (int unsigned k = 1; rewrite == 0 ? k <= period + 12 : k < rewrite + 8; k++) begin
        longint unsigned t;
        // The window write of this cycle shows once the clock edge has settled
        #1;
        if (rewrite == 0 && row_rewrite(g)) begin
          rewrite = k;
          model   = stepped;
        end
        t = op_local() - 500 - $urandom_range(1_500);
        check(prior.point(g, t).run_start == run.run_start, $sformatf(
              "gate %0d: t=%0d outside the filled run", g, t));
        frame(g, t, 64 + $urandom_range(200));
      end
      model = stepped;
      idle(OUT_DELAY + 4);
      $display("flush round %0d: step %0d ns, run at %0d of %0d octets, rewrite %0d cycles after",
               round, delta, filled, run.octet_max, rewrite);
      // The re-sync visit rewrites the row 10 to max(GATES, 16) + 9 cycles
      // after the step at the chip input, which the unit sees 3 cycles later.
      check(rewrite >= 7 && rewrite <= period + 6, $sformatf(
            "gate %0d: row rewritten %0d cycles after the step", g, rewrite));
      if (rewrite != 0) begin
        check(reason_count[REASON_OCTETS] - octets_from == rewrite - 1, $sformatf(
              "%0d octet drops before the rewrite, expected %0d",
              reason_count[REASON_OCTETS] - octets_from,
              rewrite - 1
              ));
        check(reason_count[REASON_GATE_CLOSED] - closed_from == 8, $sformatf(
              "%0d closed drops from the rewrite on, expected 8",
              reason_count[REASON_GATE_CLOSED] - closed_from
              ));
      end
      check(passes == passes_from, "a frame passed around the rewrite");

      // Next run of the list after the hold
      run_until(model.next_boundary(g, now_ns) + 20_000, 0);
    end
  endtask

  // ZERO INTERVALS
  // Lists whose length covers rows never written. The first row of zero
  // interval ends the list, so the entry before it holds to the cycle end,
  // and a list that starts with one holds the admin state. Every gate runs,
  // so the engine carries its full load, and a quarter of the gates get a
  // frame 1 ns before and one at every boundary.
  task automatic zero_list(int unsigned g, int unsigned written, int unsigned tail,
                           output gate_cfg_t c, output gate_entry_t list[]);
    longint unsigned sum;
    list = new[list_len];
    foreach (list[i]) list[i] = '0;
    sum = 0;
    for (int unsigned i = 0; i < written; i++) begin
      list[i] = rand_entry(2_000 + $urandom_range(2_000));
      sum += list[i].interval;
    end
    // rows past the first zero, written but never run
    for (int unsigned i = written + 1; i < written + 1 + tail && i < list_len; i++) begin
      list[i] = rand_entry(2_000 + $urandom_range(2_000));
    end
    c = '0;
    c.enable = 1'b1;
    c.admin_state = $urandom_range(1);
    c.admin_ipv_valid = $urandom_range(1);
    c.admin_ipv = $urandom_range(7);
    c.inv_rx_en = 1'b0;
    c.list_len = (g % 2 == 0) ? list_len : written + 1 + $urandom_range(tail);
    c.cycle_time = sum + $urandom_range(8_000);
    if (c.cycle_time < 16_000) c.cycle_time = 16_000;
    c.cycle_ext = $urandom_range(4_000);
  endtask

  task automatic test_zero_interval();
    gate_cfg_t c;
    gate_entry_t list[];
    int unsigned written[];
    written = new[gates];
    for (int unsigned g = 0; g < gates; g++) begin
      written[g] = g % 9;
      zero_list(g, written[g], 0, c, list);
      for (int unsigned i = 0; i < written[g]; i++) write_entry(g, i, list[i]);
      c.base_time = base_future($urandom_range(40_000));
      write_cfg(g, c);
      change(g);
    end
    for (int unsigned g = 0; g < gates; g += 4) probe_start(g, now_ns);
    run_for(REF_ALLOW + 300_000, 5);
    probe_stop_all();

    // Even gates change to a list with written rows past the zero one
    for (int unsigned g = 0; g < gates; g += 2) begin
      zero_list(g, written[g], 3, c, list);
      program_gate(g, c, list, BASE_PAST, $urandom_range(1_000_000));
      change(g);
    end
    for (int unsigned g = 0; g < gates; g += 4) probe_start(g, now_ns);
    run_for(REF_ALLOW + 300_000, 5);
    probe_stop_all();
    read_back(0);
    read_back(gates - 2);
    $display("gates with a zero entry 0: %0d", (gates + 8) / 9);
  endtask

  // CUT AND TRUNCATION BACK TO BACK
  // The old list's last entry starts 1 ns before the cycle end and is cut
  // there, and the change 1 ns later truncates entry 0 of the new cycle, so
  // three boundaries fall within 2 ns (C + 16,000, 16,001 and 16,002). Every
  // gate has its own cycle phase, which sweeps the engine visit across the
  // round. Frames at and 1 ns before every nearby boundary are dispatched up
  // to 2^10 ns ahead of their timestamp and up to the port lag behind it.
  localparam int unsigned SHORT_OLD_LEN = 9;
  localparam int unsigned SHORT_NEW_LEN = 8;
  localparam longint unsigned SHORT_INTERVAL = 64'd2_000;
  localparam longint unsigned SHORT_CYCLE = 64'd16_001;
  localparam longint unsigned SHORT_SPACING = 64'd4_000;  // between the gates' cut cycles
  localparam longint unsigned SHORT_SETUP = 64'd6_000;  // programming time per gate

  typedef struct {
    int unsigned     gate;
    longint unsigned t;
    longint unsigned send;  // op local time at dispatch
  } planned_t;

  function automatic gate_entry_t short_entry(bit open, int unsigned ipv);
    gate_entry_t e;
    e = '0;
    e.state = open;
    e.ipv_valid = 1'b1;
    e.ipv = 3'(ipv);
    e.interval = INTERVAL_W'(SHORT_INTERVAL);
    return e;
  endfunction

  task automatic test_double_short();
    gate_cfg_t c;
    gate_entry_t old_list[];
    gate_entry_t new_list[];
    longint unsigned cut_start[];  // old cycle start C of every gate
    longint unsigned first_cut;
    longint unsigned last;
    planned_t plan[$];
    int unsigned sent;

    // Old list: the state or IPV changes at every boundary
    old_list = new[list_len];
    foreach (old_list[i]) old_list[i] = '0;
    for (int unsigned i = 0; i < SHORT_OLD_LEN; i++) begin
      old_list[i] = short_entry(i inside {1, 3, 5, 6, 8}, i == 8 ? 2 : i);
    end
    new_list = new[list_len];
    foreach (new_list[i]) new_list[i] = '0;
    for (int unsigned i = 0; i < SHORT_NEW_LEN; i++) begin
      new_list[i] = short_entry(i % 2 == 0, (3 * i + 4) % 8);
    end

    for (int unsigned g = 0; g < gates; g++) begin
      c = '0;
      c.enable = 1'b1;
      c.list_len = SHORT_OLD_LEN;
      c.cycle_time = INTERVAL_W'(SHORT_CYCLE);
      program_gate(g, c, old_list, BASE_FUTURE, $urandom_range(SHORT_CYCLE - 1));
      change(g);
      check(last_err == CERR_NONE, $sformatf("gate %0d: old list change refused", g));
    end
    last = 0;
    for (int unsigned g = 0; g < gates; g++) begin
      if (model.change_time(g) > last) last = model.change_time(g);
    end
    run_until(last + 20_000, 0);
    for (int unsigned g = 0; g < gates; g++) read_status(g);

    // New list from C + 16,002, where C is an old cycle start far enough
    // ahead that every change below has its base time after its reference
    cut_start = new[gates];
    first_cut = now_ns + REF_ALLOW + gates * SHORT_SETUP + copy_span;
    for (int unsigned g = 0; g < gates; g++) begin
      gate_cfg_t oper;
      oper = model.oper_config(g);
      cut_start[g] =
          hm_ref_gate::grid_at_or_after(oper.base_time, SHORT_CYCLE, first_cut + g * SHORT_SPACING);
      c = '0;
      c.enable = 1'b1;
      c.list_len = SHORT_NEW_LEN;
      c.cycle_time = INTERVAL_W'(SHORT_NEW_LEN * SHORT_INTERVAL);
      c.base_time = cut_start[g] + 16_002;
      program_gate(g, c, new_list);
      change(g);
      check(last_err == CERR_NONE && model.change_time(g) == cut_start[g] + 16_002, $sformatf(
            "gate %0d: change at %0d, expected %0d", g, model.change_time(g), cut_start[g] + 16_002
            ));
    end
    check(now_ns + REF_ALLOW < first_cut, "programming ran past the first cut");

    // Frames around C + 12,000 to C + 24,002, which the model lists
    for (int unsigned g = 0; g < gates; g++) begin
      longint unsigned b;
      $display("gate %0d: cycle start C %0d, change at C + 16002", g, cut_start[g]);
      b = model.next_boundary(g, cut_start[g] + 11_000);
      while (b <= cut_start[g] + 24_002) begin
        for (longint unsigned t = b - 1; t <= b; t++) begin
          longint signed lead[$];
          lead = '{
              1024,
              1024 - $urandom_range(150),
              $urandom_range(1023),
              $urandom_range(1023),
              0,
              -longint'($urandom_range(1, PORT_LAG)),
              -longint'($urandom_range(1, PORT_LAG))
          };
          foreach (lead[k]) begin
            planned_t p;
            p.gate = g;
            p.t = t;
            p.send = longint'(t) - lead[k];
            plan.push_back(p);
          end
        end
        b = model.next_boundary(g, b);
      end
    end
    plan.sort(p) with (p.send);
    check(plan.size() > 0 && plan[0].send > op_local(), "frame plan starts in the past");

    sent = 0;
    while (sent < plan.size()) begin
      if (plan[sent].send <= op_local()) begin
        frame(plan[sent].gate, plan[sent].t, 64 + $urandom_range(200), 1'b1);
        sent++;
      end else begin
        next();
      end
    end
    probes += plan.size() / 2;
    read_back(gates - 1);
  endtask

  // COPY-BACK
  // First a copy-back with nothing in its way: gate 5 changes to a list
  // whose first entry lasts past it, so no visit fetches an entry, and no
  // host list command waits. By the rule of the specification it ends with
  // the visit LIST_LEN visits after the one that completes the change, which
  // comes within GATES + 16 cycles of ConfigChangeTime. Admin writes served
  // before the earliest end are refused, and writes issued at the latest
  // end are accepted. Then a copy-back under load: the gate runs entries of
  // 2,000 ns in cycles of 16,001 ns, the most fetches a schedule can make,
  // while the host keeps retrying a configuration write to it and reads the
  // lists of other busy gates in between. The first accepted write must come
  // within the bound of the specification.
  localparam int unsigned COPY_GATE = 5;
  localparam int unsigned DENSE_GATES = 16;
  localparam longint unsigned LONG_INTERVAL = 64'd1_000_000;

  function automatic longint unsigned cycles_ns(longint unsigned cycles);
    return cycles * PS_PER_CYCLE / 1000;
  endfunction

  function automatic gate_entry_t copy_entry(int unsigned i, longint unsigned interval);
    gate_entry_t e;
    e = '0;
    e.state = i % 3 != 0;
    e.ipv_valid = i % 2;
    e.ipv = 3'(i);
    e.interval = INTERVAL_W'(interval);
    e.octet_max = OCTET_W'(64 * i);
    return e;
  endfunction

  task automatic copy_writes(int unsigned g, bit expect_refused, string when);
    gate_cfg_t c;
    c = model.admin_config(g);
    write_entry(g, list_len - 1, model.admin_entry(g, list_len - 1));
    check(last_err == (expect_refused ? CERR_PENDING : CERR_NONE), $sformatf(
          "gate %0d list write %s: %s", g, when, last_err.name()));
    write_cfg(g, c);
    check(last_err == (expect_refused ? CERR_PENDING : CERR_NONE), $sformatf(
          "gate %0d configuration write %s: %s", g, when, last_err.name()));
  endtask

  task automatic test_copy_back();
    gate_cfg_t c;
    gate_entry_t list[];
    longint unsigned period;
    longint unsigned change_at;
    longint unsigned first_ok;
    longint unsigned worst;
    int unsigned g;
    int unsigned tries;
    g = COPY_GATE;
    period = engine_round();

    // Every entry differs from the old list, so a missed row shows
    list = new[list_len];
    foreach (list[i]) list[i] = copy_entry(i, 4_000);
    c = '0;
    c.enable = 1'b1;
    c.list_len = list_len;
    c.cycle_time = INTERVAL_W'(4_000 * list_len);
    program_gate(g, c, list, BASE_FUTURE, 0);
    change(g);
    run_until(model.change_time(g) + copy_span, 0);

    foreach (list[i]) list[i] = copy_entry(list_len - i, i == 0 ? LONG_INTERVAL : 2_000);
    for (int unsigned i = 2; i < list_len; i++) write_entry(g, i, list[i]);
    c.list_len   = 2;
    c.cycle_time = INTERVAL_W'(2 * LONG_INTERVAL);
    program_gate(g, c, list, BASE_FUTURE, 0);
    change(g);
    change_at = model.change_time(g);
    run_until(change_at + cycles_ns(gates + 16 + 2 * period), 0);
    copy_writes(g, 1'b1, "early in the copy-back");
    run_until(change_at + cycles_ns((list_len - 1) * period) - 200, 0);
    copy_writes(g, 1'b1, "before its earliest end");
    run_until(change_at + cycles_ns(gates + 16 + (list_len + 1) * period), 0);
    copy_writes(g, 1'b0, "after its latest end");
    for (int unsigned i = 0; i < list_len; i++) begin
      direct(CMD_READ, TBL_GATE_ADMIN, g * list_len + i);
      check(gate_entry_t'(last_rdata[$bits(gate_entry_t)-1:0]) == list[i], $sformatf(
            "gate %0d admin entry %0d not copied back", g, i));
    end

    // Dense lists on the gate and its neighbours
    list = new[list_len];
    foreach (list[i]) list[i] = '0;
    for (int unsigned i = 0; i < 9; i++) list[i] = copy_entry(i + 1, 2_000);
    c = '0;
    c.enable = 1'b1;
    c.list_len = 9;
    c.cycle_time = INTERVAL_W'(16_001);
    for (int unsigned k = 0; k < DENSE_GATES; k++) begin
      program_gate(g + k, c, list, BASE_FUTURE, $urandom_range(16_000));
      change(g + k);
    end
    run_until(model.change_time(g + DENSE_GATES - 1) + copy_span, 0);
    for (int unsigned i = 0; i < 9; i++) list[i] = copy_entry(i + 20, 2_000);
    program_gate(g, c, list, BASE_FUTURE, 0);
    change(g);
    change_at = model.change_time(g);
    run_until(change_at + cycles_ns(gates + 16), 0);
    first_ok = 0;
    tries = 0;
    while (first_ok == 0 && now_ns < change_at + 2 * copy_span) begin
      write_cfg(g, model.admin_config(g));
      tries++;
      if (last_err == CERR_NONE) first_ok = cmd_issue_ns;
      else
        direct(CMD_READ, TBL_GATE_ADMIN,
               (g + 1 + tries % (DENSE_GATES - 1)) * list_len + tries % 9);
    end
    worst = change_at + copy_span;
    check(first_ok != 0 && first_ok <= worst, $sformatf(
          "gate %0d: copy-back under load still refused writes %0d ns after the change",
          g,
          now_ns - change_at
          ));
    $display("MEASURE copy_back_load_ns=%0d bound_ns=%0d refused=%0d", first_ok - change_at,
             copy_span, tries - 1);
    read_back(g);
  endtask

  // DIVIDER AND VISIT PROBES
  // Every input of these signals is a register, so they are read mid-cycle
  logic seq_div_start;
  logic seq_div_take;
  logic seq_div_sync;
  logic seq_job_sync;
  int unsigned seq_div_gate;
  int unsigned seq_next_gate;
  int unsigned seq_visit_gate;
  logic seq_visit_valid;
  logic seq_visit_host;
  cmd_op_e seq_cmd_op;
  logic seq_sync_req;
  logic seq_flip_done;
  hm_gate_pkg::chg_e seq_chg_in;
  hm_gate_pkg::chg_e seq_chg_out;
  bit seq_epoch_same;

  always_comb begin
    if (full_size) begin
      seq_div_start = dut_full.u_engine.u_sequence.div_start;
      seq_div_take = dut_full.u_engine.u_sequence.div_take;
      seq_div_sync = dut_full.u_engine.u_sequence.div_sync;
      seq_job_sync = dut_full.u_engine.u_sequence.job_sync;
      seq_div_gate = dut_full.u_engine.u_sequence.div_gate;
      seq_next_gate = dut_full.u_engine.u_sequence.i_next_gate;
      seq_visit_gate = dut_full.u_engine.u_sequence.i_visit_gate;
      seq_visit_valid = dut_full.u_engine.u_sequence.i_visit_valid;
      seq_visit_host = dut_full.u_engine.u_sequence.i_visit_host;
      seq_cmd_op = dut_full.u_engine.u_sequence.i_cmd.op;
      seq_sync_req = dut_full.u_engine.u_sequence.i_sync_req;
      seq_flip_done = dut_full.u_engine.u_sequence.o_work.flip_done;
      seq_chg_in = dut_full.u_engine.u_sequence.i_state.chg;
      seq_chg_out = dut_full.u_engine.u_sequence.o_work.st.chg;
      seq_epoch_same = dut_full.u_engine.u_sequence.div_epoch == dut_full.u_engine.u_sequence.i_epoch;
    end else begin
      seq_div_start   = dut.u_engine.u_sequence.div_start;
      seq_div_take    = dut.u_engine.u_sequence.div_take;
      seq_div_sync    = dut.u_engine.u_sequence.div_sync;
      seq_job_sync    = dut.u_engine.u_sequence.job_sync;
      seq_div_gate    = dut.u_engine.u_sequence.div_gate;
      seq_next_gate   = dut.u_engine.u_sequence.i_next_gate;
      seq_visit_gate  = dut.u_engine.u_sequence.i_visit_gate;
      seq_visit_valid = dut.u_engine.u_sequence.i_visit_valid;
      seq_visit_host  = dut.u_engine.u_sequence.i_visit_host;
      seq_cmd_op      = dut.u_engine.u_sequence.i_cmd.op;
      seq_sync_req    = dut.u_engine.u_sequence.i_sync_req;
      seq_flip_done   = dut.u_engine.u_sequence.o_work.flip_done;
      seq_chg_in      = dut.u_engine.u_sequence.i_state.chg;
      seq_chg_out     = dut.u_engine.u_sequence.o_work.st.chg;
      seq_epoch_same  = dut.u_engine.u_sequence.div_epoch == dut.u_engine.u_sequence.i_epoch;
    end
  end

  // Latest visit of a gate with an event, and whether it served a
  // configuration write
  typedef struct {
    longint unsigned cyc;
    bit write;
  } visit_mark_t;

  int unsigned handover_changes;
  int unsigned handover_resyncs;
  int handover_sync_gate = -1;  // gate of a re-sync result handed over in the cycle before
  int unsigned handover_commands;  // change commands in the visit after such a handover
  visit_mark_t known_mark[int unsigned];  // change result picked
  visit_mark_t done_mark[int unsigned];  // change completed
  visit_mark_t sync_mark[int unsigned];  // re-sync visit
  visit_mark_t sync_job_mark[int unsigned];  // re-sync job started
  visit_mark_t change_job_mark[int unsigned];  // change job started
  bit watch_on;
  bit watched[int unsigned];
  int unsigned visits_seen[int unsigned];
  int unsigned visits_served[int unsigned];

  always @(negedge clk) begin
    if (rst_n && init_done) begin
      if (seq_visit_valid && int'(seq_visit_gate) == handover_sync_gate && seq_visit_host
          && seq_cmd_op == CMD_CHANGE) begin
        handover_commands++;
      end
      handover_sync_gate = -1;
      if (seq_div_take && seq_div_gate == seq_next_gate && seq_epoch_same) begin
        if (seq_div_sync) begin
          handover_resyncs++;
          handover_sync_gate = seq_div_gate;
        end else begin
          handover_changes++;
        end
        cover_hit("divider handover in the cycle of the early pick");
      end
      if (seq_visit_valid) begin
        visit_mark_t mark;
        mark = '{cyc: cyc, write: seq_visit_host && seq_cmd_op == CMD_WRITE};
        if (seq_chg_in == hm_gate_pkg::CHG_DIV && seq_chg_out == hm_gate_pkg::CHG_KNOWN) begin
          known_mark[seq_visit_gate] = mark;
        end
        if (seq_flip_done) done_mark[seq_visit_gate] = mark;
        if (seq_sync_req) sync_mark[seq_visit_gate] = mark;
        if (seq_div_start && seq_job_sync) sync_job_mark[seq_visit_gate] = mark;
        if (seq_div_start && !seq_job_sync) change_job_mark[seq_visit_gate] = mark;
        if (watch_on && watched.exists(seq_visit_gate)) begin
          visits_seen[seq_visit_gate]++;
          if (seq_visit_host) visits_served[seq_visit_gate]++;
        end
      end
    end
  end

  function automatic void watch_visits(int unsigned list[]);
    watched.delete();
    visits_seen.delete();
    visits_served.delete();
    foreach (list[i]) begin
      watched[list[i]] = 1'b1;
      visits_seen[list[i]] = 0;
      visits_served[list[i]] = 0;
    end
  endfunction

  function automatic void check_visits_served(string phase);
    foreach (visits_seen[g]) begin
      check(visits_seen[g] > 2 && visits_served[g] == visits_seen[g], $sformatf(
            "gate %0d %s: %0d of %0d visits served a command", g, phase, visits_served[g],
            visits_seen[g]));
    end
  endfunction

  task automatic refused_write(int unsigned g);
    write_cfg(g, model.admin_config(g));
    check(last_err == CERR_PENDING, $sformatf(
          "gate %0d: configuration write during a change answered %s", g, last_err.name()));
  endtask

  // One entry, with the base ahead so that every job of the gate is short
  task automatic program_idle_gate(int unsigned g, longint unsigned ahead);
    gate_cfg_t   c;
    gate_entry_t list[];
    rand_list(c, list, 1, 1'b0);
    program_gate(g, c, list, BASE_FUTURE, ahead);
  endtask

  // DIVIDER HANDOVER
  // A division of a base in the past has its result DIV_CYCLES after it
  // starts in a visit of its gate. With an engine round one cycle longer
  // the result comes in the cycle of that gate's early pick, and the pick
  // takes it from the divider's output. Three running gates divide in this
  // way for a change and for the re-sync after a step. Only the round
  // variant of the testbench has that round.
  task automatic test_div_handover();
    int unsigned targets[3];
    gate_cfg_t c;
    gate_entry_t list[];
    longint unsigned last_change;
    targets = '{3, 17, 30};
    if (engine_round() != DIV_CYCLES + 1) begin
      fail($sformatf("div_handover needs an engine round of %0d cycles and %0d gates give %0d, %s",
                     DIV_CYCLES + 1, gates, engine_round(),
                     "so it runs on tb_hm_gate_round37 only"));
      return;
    end

    last_change = 0;
    foreach (targets[i]) begin
      rand_list(c, list, 3, 1'b0);
      program_gate(targets[i], c, list, BASE_FUTURE, $urandom_range(20_000));
      change(targets[i]);
      if (model.change_time(targets[i]) > last_change) last_change = model.change_time(targets[i]);
    end
    run_until(last_change + 10_000, 0);

    // Each result lies past its reference time, so a sum taken from the
    // reference fails a_chg_rel
    foreach (targets[i]) begin
      rand_list(c, list, 4, 1'b0);
      program_gate(targets[i], c, list, BASE_PAST, 1_000_000 + $urandom_range(50_000_000));
      change(targets[i]);
      check(model.change_time(targets[i]) > cmd_issue_ns + REF_ALLOW, $sformatf(
            "gate %0d: ConfigChangeTime %0d is its reference time", targets[i],
            model.change_time(targets[i])));
      if (model.change_time(targets[i]) > last_change) last_change = model.change_time(targets[i]);
    end
    foreach (targets[i]) probe_start(targets[i], now_ns);
    run_until(last_change + 20_000, 10);
    probe_stop_all();

    // Re-sync of every running gate after a forward step. The step lands
    // just past a cycle start of the first gate, so its re-sync result lies
    // a whole cycle past the step reference. A change command on that gate
    // issued once its re-sync job has started is served in the visit that
    // picks the result, and a_start_at_ref compares the result with the
    // command's reference.
    wait_cmd();
    c = model.oper_config(targets[0]);
    step_landing = hm_ref_gate::grid_at_or_after(c.base_time, c.cycle_time,
                                                 now_ns + SEC + REF_ALLOW) - REF_ALLOW + 1;
    sync_job_mark.delete();
    step_request = 1'b1;
    next();
    next();
    for (int unsigned n = 0; n < 4 * gates && !sync_job_mark.exists(targets[0]); n++) next();
    check(sync_job_mark.exists(targets[0]), $sformatf(
          "gate %0d: no re-sync job within four rounds of the step", targets[0]));
    change(targets[0]);
    idle(2 * (gates + 16) + OUT_DELAY + 2);
    for (int unsigned g = 0; g < gates; g++) read_status(g);
    foreach (targets[i]) probe_start(targets[i], now_ns);
    run_until(model.change_time(targets[0]) + 20_000, 10);
    probe_stop_all();

    check(handover_changes > 0, "no change result handed over in the cycle of the early pick");
    check(handover_resyncs > 0, "no re-sync result handed over in the cycle of the early pick");
    check(handover_commands > 0,
          "no change command in the visit that picks a re-sync result handed over before it");
    foreach (targets[i]) read_back(targets[i]);
    $display("MEASURE div_handover changes=%0d resyncs=%0d commands=%0d", handover_changes,
             handover_resyncs, handover_commands);
  endtask

  // CHANGE UNDER REFUSED WRITES
  // Five gates get a refused configuration write in every engine visit.
  // They lie far enough apart that each write is answered before the visit
  // of the next gate, so one pass over them reaches every visit of a round.
  // Four hold a change far ahead, WRITE_RESYNC under a running schedule,
  // and the target divides a base in the past. The jobs of the four change
  // commands keep the divider busy, so the target's job waits in the order
  // of the divider. The bound on a known change is that order's bound on
  // the visits a job waits, then the division and a round to the next visit.
  localparam int unsigned WRITE_TARGET = 100;
  localparam int unsigned WRITE_RESYNC = 24;
  localparam longint unsigned WRITE_FAR = 64'd4 * SEC;  // held changes outlast a step of 2 s

  // Visits a divider job of a gate may wait: two generations, each ended
  // once every gate in it has started its re-sync and its change job, and
  // a visit blocked only by a job started up to DIV_CYCLES cycles before it
  function automatic longint unsigned job_wait_visits();
    longint unsigned round;
    longint unsigned covers;
    longint unsigned span;
    round = engine_round();
    span = (DIV_CYCLES + round - 1) / round;
    covers = (round > DIV_CYCLES) ? 2 * DIV_CYCLES : 2 * gates * span;
    return 2 * (covers + span + 2);
  endfunction

  task automatic test_change_under_writes();
    int unsigned written[5];
    int unsigned held[4];
    gate_cfg_t c;
    gate_entry_t list[];
    longint unsigned round;
    longint unsigned known_bound;
    longint unsigned rsp_cyc;
    longint unsigned change_at;
    longint unsigned phase_end;
    longint unsigned step_cyc;
    longint unsigned hold_end;
    bit known_read;
    bit done_read;
    bit resync_done;
    gate_status_t known_status;
    gate_status_t done_status;
    written = '{0, WRITE_RESYNC, 48, 72, WRITE_TARGET};
    held = '{0, WRITE_RESYNC, 48, 72};
    round = engine_round();
    known_bound = (job_wait_visits() + 1) * round + DIV_CYCLES;

    // Running schedules on the target and on WRITE_RESYNC, whose hold state
    // is closed and whose entry 0 is open
    rand_list(c, list, 3, 1'b0);
    program_gate(WRITE_TARGET, c, list, BASE_FUTURE, 0);
    change(WRITE_TARGET);
    list = new[list_len];
    foreach (list[i]) list[i] = '0;
    list[0] = '{state: 1'b1, ipv_valid: 1'b1, ipv: 3'd5, interval: 20_000, octet_max: 0};
    list[1] = '{state: 1'b0, ipv_valid: 1'b0, ipv: 3'd0, interval: 20_000, octet_max: 0};
    c = '0;
    c.enable = 1'b1;
    c.list_len = 2;
    c.cycle_time = 40_000;
    program_gate(WRITE_RESYNC, c, list, BASE_PAST, $urandom_range(50_000_000));
    change(WRITE_RESYNC);
    change_at = model.change_time(WRITE_TARGET);
    if (model.change_time(WRITE_RESYNC) > change_at) change_at = model.change_time(WRITE_RESYNC);
    run_until(change_at + 10_000, 0);

    foreach (held[i]) program_idle_gate(held[i], WRITE_FAR);
    rand_list(c, list, 2 + $urandom_range(3), 1'b0);
    program_gate(WRITE_TARGET, c, list, BASE_PAST, 1_000_000 + $urandom_range(50_000_000));
    probe_start(WRITE_TARGET, now_ns);
    probe_start(WRITE_RESYNC, now_ns);
    foreach (held[i]) change(held[i]);
    change(WRITE_TARGET);
    rsp_cyc = cyc;
    change_at = model.change_time(WRITE_TARGET);
    check(model.admin_config(WRITE_TARGET).base_time < cmd_issue_ns + REF_ALLOW,
          "the target's base time is not in the past");

    // Writes through the change
    phase_end = change_at + cycles_ns(gates + 16 + 2 * round);
    known_read = 1'b0;
    done_read = 1'b0;
    change_evt_ns.delete();
    known_mark.delete();
    done_mark.delete();
    watch_visits(written);
    watch_on = 1'b1;
    fork
      run_until(phase_end, 10);
      begin
        while (now_ns < phase_end) begin
          foreach (written[i]) begin
            if (written[i] == WRITE_TARGET && !known_read && cyc >= rsp_cyc + known_bound) begin
              direct(CMD_READ, TBL_GATE_ST, WRITE_TARGET);
              known_status = last_status;
              known_read = 1'b1;
            end else if (written[i] == WRITE_TARGET && !done_read
                         && now_ns >= change_at + cycles_ns(gates + 16)) begin
              direct(CMD_READ, TBL_GATE_ST, WRITE_TARGET);
              done_status = last_status;
              done_read = 1'b1;
            end else begin
              refused_write(written[i]);
            end
          end
        end
        watch_on = 1'b0;
      end
    join
    probe_stop_all();
    check_visits_served("during the change");

    check(known_mark.exists(WRITE_TARGET) && known_mark[WRITE_TARGET].write
          && known_mark[WRITE_TARGET].cyc <= rsp_cyc + known_bound, $sformatf(
          "gate %0d: change not known within %0d cycles in a visit that serves a write",
          WRITE_TARGET, known_bound));
    check(known_read && known_status.pending && known_status.change_known
          && known_status.change_time == change_at, $sformatf(
          "gate %0d: after %0d cycles pending %0b known %0b time %0d, expected %0d", WRITE_TARGET,
          known_bound, known_status.pending, known_status.change_known, known_status.change_time,
          change_at));
    check(done_mark.exists(WRITE_TARGET) && done_mark[WRITE_TARGET].write, $sformatf(
          "gate %0d: change not completed in a visit that serves a write", WRITE_TARGET));
    check(change_evt_ns.size() == 1 && change_evt_ns[0] >= change_at
          && change_evt_ns[0] <= change_at + cycles_ns(gates + 16), $sformatf(
          "gate %0d: %0d change events, the first at C + %0d ns, expected one by C + %0d ns",
          WRITE_TARGET, change_evt_ns.size(), change_evt_ns.size() > 0 ?
          longint'(change_evt_ns[0]) - longint'(change_at) : 0, cycles_ns(gates + 16)));
    check(done_read && !done_status.pending && done_status.oper_valid, $sformatf(
          "gate %0d: still pending %0d cycles after ConfigChangeTime", WRITE_TARGET, gates + 16));
    $display("MEASURE change_under_writes known_cycles=%0d change_event_ns=%0d",
             known_mark.exists(WRITE_TARGET) ? known_mark[WRITE_TARGET].cyc - rsp_cyc : 0,
             change_evt_ns.size() > 0 ? longint'(change_evt_ns[0]) - longint'(change_at) : -1);

    // Step while the held gates are written in every visit. WRITE_RESYNC
    // must start its re-sync job in such a visit and end its hold at the
    // first boundary of its schedule at or after the step reference time.
    resync_done = 1'b0;
    sync_mark.delete();
    sync_job_mark.delete();
    watch_visits(held);
    watch_on = 1'b1;
    fork
      begin
        run_for(cycles_ns(2 * round), 10);
        step_pending = longint'(SEC + $urandom_range(SEC));
        step_request = 1'b1;
        next();
        next();
        step_cyc = cyc;
        c = model.oper_config(WRITE_RESYNC);
        hold_end = hm_ref_gate::grid_at_or_after(c.base_time, c.cycle_time,
                                                 model.step_after_q + REF_ALLOW);
        probe_start(WRITE_TARGET, now_ns);
        probe_start(WRITE_RESYNC, now_ns);
        run_until(hold_end + 3_000, 10);
        check(!model.point(WRITE_RESYNC, hold_end - 1).open && model.point(
              WRITE_RESYNC, hold_end).open, "the hold end of the re-synced gate opens no entry");
        frame(WRITE_RESYNC, hold_end - 1);
        frame(WRITE_RESYNC, hold_end);
        run_for(20_000, 10);
        probe_stop_all();
        resync_done = 1'b1;
      end
      begin
        while (!resync_done) foreach (held[i]) refused_write(held[i]);
        watch_on = 1'b0;
      end
    join
    check_visits_served("during the re-sync");

    check(sync_mark.exists(WRITE_RESYNC) && sync_mark[WRITE_RESYNC].write, $sformatf(
          "gate %0d: no re-sync visit that serves a write after the step", WRITE_RESYNC));
    check(sync_job_mark.exists(WRITE_RESYNC) && sync_job_mark[WRITE_RESYNC].write, $sformatf(
          "gate %0d: no re-sync job started in a visit that serves a write", WRITE_RESYNC));
    $display("MEASURE change_under_writes resync_job_cycles=%0d hold_ns=%0d",
             sync_job_mark.exists(WRITE_RESYNC) ? sync_job_mark[WRITE_RESYNC].cyc - step_cyc : 0,
             hold_end - model.step_after_q);

    foreach (held[i]) begin
      read_status(held[i]);
      check(last_status.pending && last_status.change_known, $sformatf(
            "gate %0d: held change not known after the step", held[i]));
    end
    read_back(WRITE_TARGET);
    read_back(WRITE_RESYNC);
  endtask

  // TAKE AFTER A ZERO-INTERVAL ENTRY
  // Lists end at an unwritten row in short cycles, so three cycle starts
  // fill the window and the zero entry of the cycle that holds the change
  // is fetched in the visit in which the change becomes due. The take then
  // comes one round later. Gates whose list has no zero row take the
  // change in the first round.
  localparam int unsigned TAKE_GATES = 16;
  localparam int unsigned TAKE_PIPE = 12;  // visit stage to the flag, in cycles

  longint unsigned take_seen_ns[int unsigned];
  logic [FULL_GATES-1:0] taken_prev;

  always @(negedge clk) begin
    logic [FULL_GATES-1:0] taken;
    taken = full_size ? FULL_GATES'(dut_full.u_engine.taken_r) : FULL_GATES'(dut.u_engine.taken_r);
    if (!(rst_n && init_done)) taken = '0;
    for (int unsigned g = 0; g < FULL_GATES; g++) begin
      if (taken[g] && !taken_prev[g]) take_seen_ns[g] = now_ns;
    end
    taken_prev = taken;
  end

  task automatic zero_take_list(int unsigned k, output gate_cfg_t c, output gate_entry_t list[]);
    int unsigned written;
    longint unsigned sum;
    written = 1 + k % 3;
    list = new[list_len];
    foreach (list[i]) list[i] = '0;
    sum = 0;
    for (int unsigned i = 0; i < written; i++) begin
      list[i] = rand_entry(2_000 + $urandom_range(3_000));
      sum += list[i].interval;
    end
    c = '0;
    c.enable = 1'b1;
    c.admin_state = $urandom_range(1);
    c.list_len = (k % 4 == 3) ? written : written + 1 + $urandom_range(2);
    c.cycle_time = sum + 2_000 + $urandom_range(6_000);
    if (c.cycle_time < 16_000) c.cycle_time = 16_000;
  endtask

  task automatic test_zero_take();
    gate_cfg_t c;
    gate_entry_t list[];
    int unsigned g;
    longint unsigned period_ns;
    longint unsigned earliest[int unsigned];
    int unsigned extra[int unsigned];  // rounds the specification adds
    bit zero[int unsigned];  // the old list ends at a zero entry
    int unsigned later;
    int unsigned zero_gates;
    longint unsigned last_change;
    period_ns   = cycles_ns(engine_round());

    // Schedules with and without a zero row
    last_change = 0;
    for (int unsigned k = 0; k < TAKE_GATES; k++) begin
      g = k * (gates / TAKE_GATES);
      zero_take_list(k, c, list);
      program_gate(g, c, list, BASE_FUTURE, $urandom_range(20_000));
      change(g);
      if (model.change_time(g) > last_change) last_change = model.change_time(g);
    end
    run_until(last_change + 20_000, 0);

    // Changes taken from those schedules
    take_seen_ns.delete();
    last_change = 0;
    zero_gates  = 0;
    for (int unsigned k = 0; k < TAKE_GATES; k++) begin
      g = k * (gates / TAKE_GATES);
      zero_take_list(k + 1, c, list);
      program_gate(g, c, list, k % 2 ? BASE_PAST : BASE_FUTURE, $urandom_range(30_000));
      change(g);
      earliest[g] = model.take_time(g);
      check(earliest[g] != hm_ref_gate::NEVER, $sformatf("gate %0d: no take time", g));
      zero[g]  = hm_ref_gate::zero_ended(model.sched[g].change_prev);
      extra[g] = 1 + int'(model.take_lead_q[g]) + int'(zero[g]);
      if (zero[g]) zero_gates++;
      if (model.change_time(g) > last_change) last_change = model.change_time(g);
      probe_start(g, now_ns);
    end
    run_until(last_change + 20_000, 5);
    probe_stop_all();

    later = 0;
    foreach (earliest[g]) begin
      longint unsigned seen;
      longint unsigned latest;
      if (!take_seen_ns.exists(g)) begin
        fail($sformatf("gate %0d: change never taken", g));
        continue;
      end
      seen   = take_seen_ns[g];
      latest = earliest[g] + extra[g] * period_ns + cycles_ns(TAKE_PIPE);
      check(seen + hm_ref_gate::TAKE_EDGE >= earliest[g] && seen <= latest, $sformatf(
            "gate %0d: change taken at %0d, allowed %0d to %0d", g, seen, earliest[g], latest));
      if (zero[g] && !model.take_lead_q[g] && seen > earliest[g] + period_ns + cycles_ns(
              TAKE_PIPE
          )) begin
        later++;
      end
    end
    check(zero_gates > 0 && later > 0, $sformatf(
          "no take one round late after a zero entry (%0d gates with one)", zero_gates));
    $display("MEASURE zero_take gates=%0d with_zero=%0d taken_a_round_late=%0d", earliest.size(),
             zero_gates, later);
  endtask

  // GATE RAM ERRORS
  // Bits are flipped in the RAM models of the window, the octet counts and
  // the engine state, which no host write reaches. Rows of gates that get
  // no frames are not rewritten by their owners, so the scrubber alone
  // finds and corrects them.
  typedef enum {
    RAM_WIN,
    RAM_CNT,
    RAM_ENG,
    RAM_CFG
  } gate_ram_e;

  localparam int unsigned WIN_DATA_W = TIME_W + 7 + OCTET_W + 7;
  localparam int unsigned WIN_SLOT_W = WIN_DATA_W + ecc_code_w(WIN_DATA_W);
  localparam int unsigned CNT_SLOT_W = OCTET_W + ecc_code_w(OCTET_W);
  localparam int unsigned ROW_MAX_W = 2048;
  localparam int unsigned WIN_SLOTS = hm_gate_pkg::WIN_SLOTS;
  localparam int unsigned ENG_SAFE_BIT = 2;  // in copy_buf, rewritten only at a take and by a copy-back

  function automatic table_e ram_table(gate_ram_e ram);
    case (ram)
      RAM_WIN: return TBL_GATE_WIN;
      RAM_CNT: return TBL_GATE_CNT;
      RAM_CFG: return TBL_GATE_CFG;
      default: return TBL_GATE_ENG;
    endcase
  endfunction

  function automatic logic [ROW_MAX_W-1:0] ram_row(gate_ram_e ram, int unsigned g);
    if (full_size) begin
      case (ram)
        RAM_WIN: return ROW_MAX_W'(dut_full.u_window.u_ram.g_array.mem[g]);
        RAM_CNT: return ROW_MAX_W'(dut_full.u_decide.u_cnt_ram.g_array.mem[g]);
        RAM_CFG: return ROW_MAX_W'(dut_full.u_engine.u_cfg_ram.g_array.mem[g]);
        default: return ROW_MAX_W'(dut_full.u_engine.u_state_ram.g_array.mem[g]);
      endcase
    end
    case (ram)
      RAM_WIN: return ROW_MAX_W'(dut.u_window.u_ram.g_array.mem[g]);
      RAM_CNT: return ROW_MAX_W'(dut.u_decide.u_cnt_ram.g_array.mem[g]);
      RAM_CFG: return ROW_MAX_W'(dut.u_engine.u_cfg_ram.g_array.mem[g]);
      default: return ROW_MAX_W'(dut.u_engine.u_state_ram.g_array.mem[g]);
    endcase
  endfunction

  function automatic void ram_put(gate_ram_e ram, int unsigned g, logic [ROW_MAX_W-1:0] row);
    if (full_size) begin
      case (ram)
        RAM_WIN:
        dut_full.u_window.u_ram.g_array.mem[g] =
            row[$bits(dut_full.u_window.u_ram.g_array.mem[0])-1:0];
        RAM_CNT:
        dut_full.u_decide.u_cnt_ram.g_array.mem[g] =
            row[$bits(dut_full.u_decide.u_cnt_ram.g_array.mem[0])-1:0];
        RAM_CFG:
        dut_full.u_engine.u_cfg_ram.g_array.mem[g] =
            row[$bits(dut_full.u_engine.u_cfg_ram.g_array.mem[0])-1:0];
        default:
        dut_full.u_engine.u_state_ram.g_array.mem[g] =
            row[$bits(dut_full.u_engine.u_state_ram.g_array.mem[0])-1:0];
      endcase
    end else begin
      case (ram)
        RAM_WIN:
        dut.u_window.u_ram.g_array.mem[g] = row[$bits(dut.u_window.u_ram.g_array.mem[0])-1:0];
        RAM_CNT:
        dut.u_decide.u_cnt_ram.g_array.mem[g] =
            row[$bits(dut.u_decide.u_cnt_ram.g_array.mem[0])-1:0];
        RAM_CFG:
        dut.u_engine.u_cfg_ram.g_array.mem[g] =
            row[$bits(dut.u_engine.u_cfg_ram.g_array.mem[0])-1:0];
        default:
        dut.u_engine.u_state_ram.g_array.mem[g] =
            row[$bits(dut.u_engine.u_state_ram.g_array.mem[0])-1:0];
      endcase
    end
  endfunction

  function automatic int unsigned engine_visit();
    return full_size ? int'(dut_full.u_engine.visit_r) : int'(dut.u_engine.visit_r);
  endfunction

  // Flips bits data bit first and first + 1 of a slot (or of the engine
  // state row). An engine state row is flipped just after the write-back of
  // its gate's visit, so that the next visit reads it.
  task automatic ram_inject(gate_ram_e ram, int unsigned g, int unsigned slot, int unsigned first,
                            int unsigned bits);
    logic [ROW_MAX_W-1:0] row;
    int unsigned base;
    if (ram inside {RAM_ENG, RAM_CFG}) begin
      int unsigned period;
      period = engine_round();
      while (engine_visit() != (g + 12) % period) next();
    end
    base = (ram == RAM_WIN) ? slot * WIN_SLOT_W : (ram == RAM_CNT) ? slot * CNT_SLOT_W : 0;
    inject_kind[row_key(ram_table(ram), g)] = bits;
    row = ram_row(ram, g);
    for (int unsigned k = 0; k < bits; k++) row[base+first+k] = !row[base+first+k];
    ram_put(ram, g, row);
  endtask

  function automatic int unsigned seen_count(gate_ram_e ram, int unsigned g);
    string key;
    key = row_key(ram_table(ram), g);
    return ecc_seen.exists(key) ? ecc_seen[key] : 0;
  endfunction

  // Gates 0 to 3 were never configured, 4 to 7 are disabled and 8 to 11 run
  // with frames at their boundaries. Even idle gates get a single-bit error
  // in one slot, odd ones a double error.
  task automatic test_scrub_idle();
    gate_cfg_t c;
    gate_entry_t list[];
    gate_ram_e rams[3];
    logic [ROW_MAX_W-1:0] clean[];
    int unsigned reports_before[];
    longint unsigned pass_ns;
    rams = '{RAM_WIN, RAM_CNT, RAM_ENG};
    clean = new[gates];
    reports_before = new[gates];
    for (int unsigned g = 4; g < 8; g++) begin
      rand_list(c, list, 3, 1'b0);
      c.enable = 1'b0;
      c.inv_rx_en = 1'b0;
      program_gate(g, c, list, BASE_FUTURE, 0);
      change(g);
    end
    for (int unsigned g = 8; g < 12; g++) setup_random(g, 1'b0, 1'b1);
    for (int unsigned g = 8; g < 12; g++) probe_start(g, now_ns);
    scrub_period = 4;
    pass_ns = longint'(scrub_period * gates * WIN_SLOTS + 64) * PS_PER_CYCLE / 1000;
    run_for(REF_ALLOW + 40_000, 0);

    foreach (rams[r]) begin
      gate_ram_e ram;
      ram = rams[r];
      for (int unsigned g = 0; g < 8; g++) begin
        clean[g] = ram_row(ram, g);
        ram_inject(ram, g, (3 * g) % 8, ram == RAM_ENG ? ENG_SAFE_BIT : g, 1 + g % 2);
      end
      run_for(2 * pass_ns, 0);

      for (int unsigned g = 0; g < 8; g++) begin
        string what;
        what = $sformatf("%s gate %0d, %0d bits", ram_table(ram).name(), g, 1 + g % 2);
        if (g % 2 == 0) begin
          check(seen_count(ram, g) == 1, $sformatf(
                "%s: %0d reports over two passes, expected 1", what, seen_count(ram, g)));
          check(ram_row(ram, g) == clean[g], {what, ": row not written back corrected"});
        end else begin
          // reported once, then the gate restarts (window, engine state) or
          // the count is rewritten with zero, which is its clean value here
          check(seen_count(ram, g) == 1, $sformatf(
                "%s: %0d reports over two passes, expected 1", what, seen_count(ram, g)));
          if (ram == RAM_CNT) begin
            check(ram_row(ram, g) == clean[g], {what, ": count not rewritten with zero"});
          end
        end
        reports_before[g] = seen_count(ram, g);
      end

      // a clean pass reports nothing more
      run_for(2 * pass_ns, 0);
      for (int unsigned g = 0; g < 8; g++) begin
        check(seen_count(ram, g) == reports_before[g], $sformatf(
              "%s gate %0d: reported again after it was clean", ram_table(ram).name(), g));
      end
    end
    probe_stop_all();
    scrub_period = 0;
    $display("scrub reports: corrected %0d, uncorrectable %0d", corr_total, uncorr_total);
  endtask

  // Single-bit errors in the rows of running gates under frames, found by
  // frames, the scrubber or the engine, or overwritten by the owner. The
  // decisions must not change, and two passes after the last error nothing
  // is left to report.
  task automatic test_scrub_busy();
    gate_ram_e rams[3];
    longint unsigned pass_ns;
    longint unsigned corr_mark;
    int unsigned injected;
    rams = '{RAM_WIN, RAM_CNT, RAM_ENG};
    for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, 1'b1);
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    scrub_period = 4;
    pass_ns = longint'(scrub_period * gates * WIN_SLOTS + 64) * PS_PER_CYCLE / 1000;
    run_for(REF_ALLOW + 40_000, 30);
    injected = 0;
    for (int unsigned i = 0; i < 96; i++) begin
      gate_ram_e ram;
      ram = rams[i%3];
      ram_inject(ram, (i / 3) % gates, (i / 3 / gates) % WIN_SLOTS, $urandom_range(31), 1);
      injected++;
      run_for(3_000, 30);
    end
    probe_stop_all();
    run_for(2 * pass_ns, 0);
    corr_mark = corr_total;
    run_for(2 * pass_ns, 0);
    check(corr_total == corr_mark, $sformatf(
          "%0d corrected errors reported after two clean passes", corr_total - corr_mark));
    check(uncorr_total == 0, $sformatf("%0d uncorrectable errors from single flips", uncorr_total));
    scrub_period = 0;
    $display("errors injected %0d, corrected reports %0d", injected, corr_total);
  endtask

  // Every window and counter slot of every gate gets the same data bit
  // flipped again and again under traffic, so a slot holds at most a
  // single-bit error. Scrub reads then meet engine appends and count writes
  // on the same slot, whose values must win.
  task automatic test_scrub_race();
    longint unsigned pass_ns;
    longint unsigned corr_mark;
    bit flipping;
    int unsigned rounds;
    for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, 1'b1);
    for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
    scrub_period = 2;
    pass_ns = longint'(scrub_period * gates * WIN_SLOTS + 64) * PS_PER_CYCLE / 1000;
    run_for(REF_ALLOW + 40_000, 60);
    for (int unsigned g = 0; g < gates; g++) begin
      inject_kind[row_key(TBL_GATE_WIN, g)] = 1;
      inject_kind[row_key(TBL_GATE_CNT, g)] = 1;
    end
    flipping = 1'b1;
    rounds   = 0;
    fork
      begin
        run_for(150_000, 70);
        flipping = 1'b0;
      end
      begin
        while (flipping) begin
          @(negedge clk);
          for (int unsigned g = 0; g < gates; g++) begin
            logic [ROW_MAX_W-1:0] row;
            row = ram_row(RAM_WIN, g);
            for (int unsigned s = 0; s < WIN_SLOTS; s++) row[s*WIN_SLOT_W+(g+s)%WIN_DATA_W] ^= 1'b1;
            ram_put(RAM_WIN, g, row);
            row = ram_row(RAM_CNT, g);
            for (int unsigned s = 0; s < WIN_SLOTS; s++) row[s*CNT_SLOT_W+(g+s)%OCTET_W] ^= 1'b1;
            ram_put(RAM_CNT, g, row);
          end
          rounds++;
          repeat (40 + $urandom_range(40)) @(negedge clk);
        end
      end
    join
    probe_stop_all();
    run_for(2 * pass_ns, 0);
    corr_mark = corr_total;
    run_for(2 * pass_ns, 0);
    check(corr_total == corr_mark, $sformatf(
          "%0d corrected errors reported after two clean passes", corr_total - corr_mark));
    check(uncorr_total == 0, $sformatf("%0d uncorrectable errors from single flips", uncorr_total));
    scrub_period = 0;
    $display("flip rounds %0d, corrected reports %0d", rounds, corr_total);
  endtask

  // A single-bit error in every window slot of every gate, scrubbed every
  // other cycle, just before a PTP step whose re-sync visits flush every
  // row. Scrub reads of a gate in the cycles before its flush then hold
  // corrected slots from before it, which must not be written back. The
  // window checks every write-back against its copy of the slots.
  task automatic test_scrub_flush();
    longint unsigned pass_ns;
    for (int unsigned g = 0; g < gates; g++) setup_random(g, 1'b0, 1'b1);
    run_for(REF_ALLOW + 120_000, 10);
    scrub_period = 2;
    pass_ns = scrub_pass_ns();
    for (int unsigned g = 0; g < gates; g++) inject_kind[row_key(TBL_GATE_WIN, g)] = 1;
    for (int round = 0; round < 12; round++) begin
      @(negedge clk);
      for (int unsigned g = 0; g < gates; g++) begin
        logic [ROW_MAX_W-1:0] row;
        row = ram_row(RAM_WIN, g);
        for (int unsigned s = 0; s < WIN_SLOTS; s++) begin
          row[s*WIN_SLOT_W+$urandom_range(WIN_DATA_W-1)] ^= 1'b1;
        end
        ram_put(RAM_WIN, g, row);
      end
      idle($urandom_range(40));
      ptp_step_now(round % 2 == 1 ? -longint'(100_000) : longint'(SEC + $urandom_range(1000)));
      for (int unsigned g = 0; g < gates; g++) probe_start(g, now_ns);
      run_for(2 * pass_ns, 10);
      probe_stop_all();
    end
    check(uncorr_total == 0, $sformatf("%0d uncorrectable errors from single flips", uncorr_total));
    scrub_period = 0;
    $display("corrected reports %0d", corr_total);
  endtask

  // UNCORRECTABLE ERRORS
  // The restart reference is the local time of the visit that finds the
  // error plus 2^18 ns. That visit comes within span of t_first, so an
  // error is planted only where every visit time in the span gives the
  // same first cycle boundary.
  function automatic bit restart_fixed(int unsigned g, longint unsigned t_first,
                                       longint unsigned span, bit lost);
    string key;
    key = model.restart_key(g, t_first, lost);
    return key != "" && key == model.restart_key(g, t_first + span, lost);
  endfunction

  task automatic wait_restart_fixed(int unsigned g, longint unsigned span, bit lost);
    int unsigned tries;
    tries = 0;
    while (!restart_fixed(
        g, now_ns, span, lost
    ) && tries < 400) begin
      run_for(500, 20);
      tries++;
    end
    check(restart_fixed(g, now_ns, span, lost), $sformatf("gate %0d: no time found for the error", g
          ));
  endtask

  // Stops the frames of a gate and lets those in flight leave
  task automatic mute_gate(int unsigned g);
    muted[g] = 1'b1;
    probe_on[g] = 1'b0;
    idle(OUT_DELAY + 4);
  endtask

  task automatic unmute_gate(int unsigned g, bit probe);
    muted[g] = 1'b0;
    if (probe) probe_start(g, now_ns);
  endtask

  function automatic longint unsigned round_span();
    return 2 * model.round_ns + 200;
  endfunction

  function automatic longint unsigned scrub_pass_ns();
    return longint'(scrub_period * gates * WIN_SLOTS + 64) * PS_PER_CYCLE / 1000;
  endfunction

  // Reports of each gate stay at the given count through two more passes
  task automatic reports_settled(gate_ram_e ram, int unsigned g_list[], int unsigned want[]);
    run_for(2 * scrub_pass_ns(), 20);
    foreach (g_list[k]) begin
      check(seen_count(ram, g_list[k]) == want[k], $sformatf(
            "%s gate %0d: %0d reports, expected %0d",
            ram_table(
                ram
            ).name(),
            g_list[k],
            seen_count(
                ram, g_list[k]
            ),
            want[k]
            ));
    end
  endtask

  // Gates 0 to 5 run their lists, gate 6 is disabled and gate 7 was never
  // configured. Gate 5 also has a change pending far ahead.
  task automatic setup_error_gates();
    gate_cfg_t   c;
    gate_entry_t list[];
    for (int unsigned g = 0; g < 6; g++) setup_random(g, 1'b0, 1'b1);
    rand_list(c, list, 3, 1'b0);
    c.enable = 1'b0;
    c.inv_rx_en = 1'b0;
    program_gate(6, c, list, BASE_FUTURE, 0);
    change(6);
    for (int unsigned g = 0; g < 8; g++) probe_start(g, now_ns);
    scrub_period = 4;
    run_for(REF_ALLOW + 40_000, 20);
    rand_list(c, list, 2 + $urandom_range(3), 1'b0);
    program_gate(5, c, list, BASE_FUTURE, 600_000);
    change(5);
    run_for(20_000, 20);
  endtask

  task automatic lose_engine_state(int unsigned g);
    mute_gate(g);
    ram_inject(RAM_ENG, g, 0, ENG_SAFE_BIT, 2);
    $display("engine state error on gate %0d at local %0d: take, resume, change %s", g, now_ns,
             model.restart_key(g, now_ns, 1'b1));
    model.restart(g, now_ns, 1'b1);
    run_for(round_span(), 20);
    unmute_gate(g, 1'b1);
    run_for(REF_ALLOW + 60_000, 20);
    read_status(g);
  endtask

  // Engine state row with a double error on running, pending, disabled and
  // unconfigured gates. Reported once, then the gate holds its admin state
  // and restarts at the first cycle boundary at or after the visit time
  // plus 2^18 ns, and a pending change still completes at its time.
  task automatic test_ecc_engine();
    gate_cfg_t c;
    gate_entry_t list[];
    int unsigned targets[];
    int unsigned ones[];
    setup_error_gates();
    targets = '{0, 2, 5, 6, 7};
    ones = '{1, 1, 1, 1, 1};
    foreach (targets[k]) begin
      int unsigned g;
      g = targets[k];
      wait_restart_fixed(g, round_span(), 1'b1);
      lose_engine_state(g);
    end

    // A change already taken completes at the restart visit, and a
    // copy-back under way starts again, so the admin list reads back whole.
    rand_list(c, list, 2 + $urandom_range(3), 1'b0);
    program_gate(3, c, list, BASE_FUTURE, 30_000);
    change(3);
    while (model.pending(
        3
    ) && (model.take_state(
        3, now_ns
    ) != hm_ref_gate::TAKE_YES || !restart_fixed(
        3, now_ns, round_span(), 1'b1
    ))) begin
      run_for(300, 20);
    end
    check(now_ns + round_span() < model.change_time(3), "gate 3: change time reached first");
    lose_engine_state(3);
    rand_list(c, list, list_len, 1'b0);
    program_gate(4, c, list, BASE_FUTURE, 30_000);
    change(4);
    run_until(model.change_time(4) + 3 * model.round_ns, 20);
    while (!restart_fixed(
        4, now_ns, round_span(), 1'b1
    ) && now_ns < model.change_time(
        4
    ) + 8 * model.round_ns) begin
      run_for(50, 20);
    end
    check(restart_fixed(4, now_ns, round_span(), 1'b1), "gate 4: no time found for the error");
    lose_engine_state(4);
    targets = '{0, 2, 5, 6, 7, 3, 4};
    ones = '{1, 1, 1, 1, 1, 1, 1};
    reports_settled(RAM_ENG, targets, ones);
    run_until(model.change_time(5) + 60_000, 20);
    check(!model.pending(5), "gate 5: change not completed in the model");
    run_for(copy_span, 20);
    read_back(3);
    read_back(4);
    probe_stop_all();
    scrub_period = 0;
  endtask

  // Window slot with a double error. Gates 0 and 1 run and get three frames
  // right after the error, which are dropped with REASON_ECC, and the first
  // reports it. The
  // scrubber finds the slot of gates 2, 6 and 7, which get no frames until
  // then. Each is reported once and the gate restarts as for a bad engine
  // state row.
  task automatic test_ecc_window();
    int unsigned targets[];
    int unsigned ones[];
    setup_error_gates();
    targets = '{0, 1, 2, 6, 7};
    ones = '{1, 1, 1, 1, 1};
    foreach (targets[k]) begin
      int unsigned g;
      int unsigned waited;
      g = targets[k];
      wait_restart_fixed(g, g < 2 ? round_span() : scrub_pass_ns() + round_span(), 1'b0);
      mute_gate(g);
      ram_inject(RAM_WIN, g, (3 * g + 1) % 8, 5 + g, 2);
      $display("window error on gate %0d at cycle %0d, local %0d", g, cyc, now_ns);
      if (g < 2) begin
        model.window_error(g);
        // three frames that read the row before the flush can rewrite it
        muted[g] = 1'b0;
        for (int k = 0; k < 3; k++) frame(g, op_local() - 200 - k);
        muted[g] = 1'b1;
        idle(2);
      end else begin
        waited = 0;
        while (seen_count(
            RAM_WIN, g
        ) == 0 && waited < 2 * scrub_pass_ns()) begin
          run_for(100, 20);
          waited += 100;
        end
        check(seen_count(RAM_WIN, g) == 1, $sformatf("gate %0d: window error not reported", g));
      end
      model.restart(g, now_ns, 1'b0);
      $display("gate %0d restarts, %s", g, model.describe(g));
      run_for(round_span(), 20);
      unmute_gate(g, 1'b1);
      run_for(REF_ALLOW + 60_000, 20);
    end
    reports_settled(RAM_WIN, targets, ones);
    probe_stop_all();
    scrub_period = 0;
  endtask

  // Every octet count slot of gate 0, which runs limited entries under
  // dense frames, and of unconfigured gate 7 gets a double error. The counts
  // restart at zero and frames are decided normally. Each slot is reported
  // at most once, by a frame or the scrubber, and the scrubber rewrites the
  // idle row with zeros.
  task automatic dense_frames(int unsigned g, longint unsigned span);
    longint unsigned t_end;
    t_end = now_ns + span;
    while (now_ns < t_end) begin
      frame(g, op_local() - $urandom_range(2_000), 64 + $urandom_range(400));
      idle(4 + $urandom_range(12));
    end
  endtask

  task automatic test_ecc_count();
    logic [ROW_MAX_W-1:0] clean;
    gate_cfg_t c;
    gate_entry_t list[];
    int unsigned targets[];
    int unsigned eights[];
    rand_list(c, list, 3, 1'b0);
    foreach (list[i]) begin
      list[i].state = 1'b1;
      list[i].interval = 20_000;
      list[i].octet_max = 1_500 + 500 * i;
    end
    c.cycle_time = 60_000;
    c.cycle_ext  = 0;
    c.octets_en  = 1'b0;
    program_gate(0, c, list, BASE_PAST, 1_000_000);
    change(0);
    scrub_period = 4;
    run_for(REF_ALLOW + 40_000, 0);
    dense_frames(0, 30_000);
    mute_gate(0);
    clean = ram_row(RAM_CNT, 7);
    for (int unsigned slot = 0; slot < 8; slot++) begin
      ram_inject(RAM_CNT, 0, slot, slot + 3, 2);
      ram_inject(RAM_CNT, 7, slot, slot + 3, 2);
    end
    model.counts_lost(0);
    muted[0] = 1'b0;
    dense_frames(0, 2 * scrub_pass_ns() + 60_000);
    check(seen_count(RAM_CNT, 0) >= 1 && seen_count(RAM_CNT, 0) <= 8, $sformatf(
          "gate 0: %0d count reports for 8 bad slots", seen_count(RAM_CNT, 0)));
    targets = '{0, 7};
    eights  = '{seen_count(RAM_CNT, 0), 8};
    reports_settled(RAM_CNT, targets, eights);
    check(ram_row(RAM_CNT, 7) == clean, "gate 7: counts not rewritten with zero");
    scrub_period = 0;
  endtask

  // Configuration halves. Gate 0 gets a double error in its operational
  // half and gate 1 an admin half written with two code bits flipped. Each
  // is reported once, and every frame of the gate is dropped with
  // REASON_ECC until the half is rewritten: the admin half by a write, the
  // operational half by a config change, which is refused while the admin
  // half is bad.
  task automatic test_ecc_config();
    gate_cfg_t c;
    gate_entry_t list[];
    int unsigned targets[];
    int unsigned ones[];
    setup_error_gates();

    mute_gate(0);
    ram_inject(RAM_CFG, 0, 0, 4, 2);
    model.oper_error(0);
    run_for(round_span(), 20);
    unmute_gate(0, 1'b1);
    run_for(40_000, 30);

    // The setup change of gate 1 and its copy-back are over by now
    mute_gate(1);
    run_until(model.change_time(1) + copy_span, 20);
    c = model.admin_config(1);
    inject_bits = 2'b11;
    write_cfg(1, c);
    inject_bits = 2'b00;
    check(last_err == CERR_NONE, "gate 1: poisoned admin write refused");
    run_for(round_span(), 20);
    unmute_gate(1, 1'b1);
    run_for(40_000, 30);
    change(1);
    check(last_err == CERR_RANGE, "gate 1: change accepted with a bad admin half");
    mute_gate(1);
    write_cfg(1, c);
    run_for(round_span(), 20);
    unmute_gate(1, 1'b1);
    run_for(40_000, 30);

    // the change that replaces the operational half of gate 0
    rand_list(c, list, 2 + $urandom_range(3), 1'b0);
    program_gate(0, c, list, BASE_FUTURE, 20_000);
    change(0);
    run_until(model.change_time(0) - 2_000, 20);
    mute_gate(0);
    run_until(model.change_time(0) + round_span() + PORT_LAG, 20);
    unmute_gate(0, 1'b1);
    run_for(60_000, 30);
    check(!model.config_bad(0), "gate 0: operational half still bad in the model");

    targets = '{0, 1};
    ones = '{1, 1};
    reports_settled(RAM_CFG, targets, ones);
    probe_stop_all();
    scrub_period = 0;
  endtask

  // HOLD ENDING AT A TAKEN CHANGE
  // Fourteen gates, a slot each, spread over the engine round. Slot k runs
  // list shape k % 7, and the two slots of a shape have opposite polarity.
  // Rows of zero interval are never written, and the copy-back after every
  // change leaves them zero.
  localparam int unsigned TAKE_SHAPES = 7;
  localparam int unsigned TAKE_SLOTS = 2 * TAKE_SHAPES;
  localparam int unsigned TAKE_SPREAD = 9;  // gate of slot k is k x TAKE_SPREAD
  localparam int unsigned TAKE_POINTS = 6;
  localparam int unsigned TAKE_CASES = TAKE_SHAPES * TAKE_POINTS * 2;
  localparam int unsigned TAKE_ROUNDS = 5;
  localparam longint unsigned TAKE_GAP = 6_000;  // between the restarts of two slots
  localparam int unsigned TAKE_LEAD_CYCLES = 60;  // error frame to the restart visit

  typedef struct {
    int unsigned     slot;
    int unsigned     point;
    longint unsigned t;
    bit              ahead;
    longint unsigned behind;
  } take_frame_t;

  gate_cfg_t take_old[];  // its admin state is the hold
  gate_cfg_t take_new[];
  gate_entry_t take_list[][];
  longint unsigned take_change[];
  bit take_armed[];  // the next rewrite of the row is the re-sync
  bit take_ready[];
  bit take_restart;  // that rewrite restarts the gate in the model
  longint unsigned take_flush_cyc[];
  longint unsigned take_flush_ns[];
  longint unsigned take_visit[];  // cycle of the restart visit aimed at
  int take_slot_of[];
  longint unsigned take_step_cyc;
  longint unsigned take_landing;
  int unsigned take_counts[TAKE_CASES];
  int unsigned take_early;  // frames at C - 1 and C dispatched ahead of their time
  int unsigned take_after;  // slots whose re-sync visit came at or after C
  int unsigned take_before;
  int unsigned take_near;  // restart visits within 20 ns of C
  take_frame_t take_todo[$];

  function automatic int unsigned take_gate(int unsigned k);
    return k * TAKE_SPREAD;
  endfunction

  function automatic string take_shape_name(int unsigned shape);
    case (shape)
      0: return "plain";
      1: return "disabled";
      2: return "zero entry 0";
      3: return "zero entry 1";
      4: return "one entry";
      5: return "entry 0 cut";
      default: return "entry 0 long";
    endcase
  endfunction

  // E is the end of entry 0 and S2 the start of entry 2 as written
  function automatic string take_point_name(int unsigned point);
    case (point)
      0: return "C-1";
      1: return "C";
      2: return "E-1";
      3: return "E";
      4: return "S2-1";
      default: return "S2";
    endcase
  endfunction

  function automatic string take_case_name(int unsigned index);
    return $sformatf("%s %s %s", take_shape_name(index / (2 * TAKE_POINTS)),
                     take_point_name((index / 2) % TAKE_POINTS), index % 2 ? "ahead" : "behind");
  endfunction

  // Shape of slot k in round r. The polarity flips every round, so entry 0
  // and the admin state of the new configuration differ from the hold.
  task automatic take_shape(int unsigned k, int unsigned round, output gate_cfg_t c,
                            output gate_entry_t list[]);
    int unsigned shape;
    bit polarity;
    longint unsigned interval[3];
    shape = k % TAKE_SHAPES;
    polarity = (round + k / TAKE_SHAPES) % 2;
    list = new[list_len];
    foreach (list[i]) list[i] = '0;
    c = '0;
    c.enable = 1'b1;
    c.admin_state = polarity;
    c.admin_ipv_valid = 1'b1;
    c.admin_ipv = 3'(3 * round + k);
    c.list_len = 3;
    c.cycle_time = 16_000;
    case (shape)
      0: begin
        interval = '{2_000, 6_000, 10_000};
        c.cycle_time = 18_000 + 1_000 * (round % 3);
      end
      1: begin
        interval = '{3_000, 4_000, 5_000};
        c.enable = 1'b0;
        c.admin_state = 1'b1;
      end
      2: interval = '{0, 3_000, 4_000};
      3: interval = '{5_000, 0, 4_000};
      4: begin
        interval = '{5_000, 3_000, 4_000};
        c.list_len = 1;
      end
      5: interval = '{20_000, 3_000, 3_000};
      default: begin
        interval = '{140_000, 6_000, 10_000};
        c.cycle_time = 160_000;
      end
    endcase
    for (int unsigned i = 0; i < 3; i++) begin
      if (interval[i] == 0) continue;
      list[i].state = polarity ^ (i % 2);
      list[i].ipv_valid = 1'b1;
      list[i].ipv = 3'(3 * round + k + 4 + i);
      list[i].interval = interval[i];
    end
    // a maximum of less than two frames shows where the run restarts
    if (shape == 5) list[0].octet_max = 1_000;
  endtask

  function automatic int unsigned take_runs(int unsigned k);
    for (int unsigned i = 0; i < take_new[k].list_len; i++) begin
      if (take_list[k][i].interval == 0) return i;
    end
    return take_new[k].list_len;
  endfunction

  // State at t by the rules alone
  function automatic void take_rule(int unsigned k, longint unsigned t, output bit open,
                                    output bit ipv_valid, output logic [2:0] ipv);
    gate_cfg_t c;
    longint unsigned offset;
    longint unsigned start;
    int unsigned runs;
    c = t < take_change[k] ? take_old[k] : take_new[k];
    runs = take_runs(k);
    open = c.admin_state;
    ipv_valid = c.admin_ipv_valid;
    ipv = c.admin_ipv;
    if (t < take_change[k] || !c.enable || runs == 0) return;
    offset = (t - take_change[k]) % c.cycle_time;
    start = 0;
    for (int unsigned i = 0; i < runs; i++) begin
      if (offset < start + take_list[k][i].interval || i + 1 == runs) begin
        open = take_list[k][i].state;
        ipv_valid = take_list[k][i].ipv_valid;
        ipv = take_list[k][i].ipv;
        return;
      end
      start += take_list[k][i].interval;
    end
  endfunction

  // End of the first run of entry 0. Entry 0 holds to the cycle end when
  // no other entry runs, and a disabled gate takes the written interval.
  function automatic longint unsigned take_end(int unsigned k);
    if (!take_new[k].enable) return take_list[k][0].interval;
    if (take_runs(k) >= 2 && take_list[k][0].interval < take_new[k].cycle_time) begin
      return take_list[k][0].interval;
    end
    return take_new[k].cycle_time;
  endfunction

  function automatic longint unsigned take_local_at(longint unsigned at_cycle);
    return now_ns + (phase_ps + (at_cycle - cyc) * PS_PER_CYCLE) / 1000;
  endfunction

  function automatic int flush_gate();
    if (full_size) begin
      if (dut_full.u_window.i_push && dut_full.u_window.i_push_flush) begin
        return int'(dut_full.u_window.i_push_gate);
      end
      return -1;
    end
    if (dut.u_window.i_push && dut.u_window.i_push_flush) return int'(dut.u_window.i_push_gate);
    return -1;
  endfunction

  // The rewrite of the row shows once the clock edge has settled. A
  // restart is applied to the model in that cycle, before the local time
  // passes a change just after it.
  always @(posedge clk) begin
    int g;
    int k;
    #1;
    if (ptp_step) take_step_cyc = cyc;
    g = flush_gate();
    if (g >= 0 && g < take_slot_of.size() && take_slot_of[g] >= 0) begin
      k = take_slot_of[g];
      if (take_armed[k]) begin
        take_armed[k] = 1'b0;
        take_ready[k] = 1'b1;
        take_flush_cyc[k] = cyc;
        take_flush_ns[k] = now_ns;
        if (take_restart) model.restart(g, now_ns, 1'b0);
      end
    end
  end

  // Result against the rules
  function automatic string take_rel(longint unsigned t, longint unsigned c);
    return t >= c ? $sformatf("C+%0d", t - c) : $sformatf("C-%0d", c - t);
  endfunction

  function automatic void take_check(slot_t done);
    int unsigned k;
    longint unsigned c;
    string what;
    k = done.rule_slot;
    c = take_change[k];
    what = $sformatf(
        "gate %0d %s: t=%s T_local=%s, re-sync visit at %s, step landing %s",
        take_gate(k),
        take_case_name(done.rule),
        take_rel(done.op.time_ns, c),
        take_rel(done.op.local_ns, c),
        take_rel(take_flush_ns[k], c),
        take_restart ? "none" : take_rel(take_landing, c)
    );
    if (!done.rule_open) begin
      check(gate_out.reason == REASON_GATE_CLOSED, $sformatf(
            "%s: %s, rule closed", what, gate_out.reason.name()));
    end else begin
      check(gate_out.pass || gate_out.reason == REASON_OCTETS, $sformatf(
            "%s: %s, rule open", what, gate_out.reason.name()));
      if (gate_out.pass) begin
        check(gate_out.ipv_valid == done.rule_ipv_valid &&
                (!done.rule_ipv_valid || gate_out.ipv == done.rule_ipv), $sformatf(
              "%s: ipv %0b/%0d, rule %0b/%0d", what, gate_out.ipv_valid, gate_out.ipv,
              done.rule_ipv_valid, done.rule_ipv));
      end
    end
    take_counts[done.rule]++;
  endfunction

  // New admin lists, zero rows left unwritten
  task automatic take_lists(int unsigned round);
    gate_cfg_t c;
    gate_entry_t list[];
    for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
      int unsigned g;
      g = take_gate(k);
      take_shape(k, round, c, list);
      for (int unsigned i = 0; i < 3; i++) begin
        if (list[i].interval == 0) continue;
        write_entry(g, i, list[i]);
        while (last_err == CERR_PENDING && model.copy_may_run(g, now_ns, copy_span)) begin
          idle(500);
          write_entry(g, i, list[i]);
        end
        check(last_err == CERR_NONE, $sformatf("gate %0d: entry %0d refused", g, i));
      end
      take_old[k]  = take_new[k];
      take_new[k]  = c;
      take_list[k] = list;
    end
  endtask

  task automatic take_issue(int unsigned k, longint unsigned change_time);
    int unsigned g;
    g = take_gate(k);
    take_new[k].base_time = change_time;
    write_cfg(g, take_new[k]);
    check(last_err == CERR_NONE, $sformatf("gate %0d: configuration refused", g));
    change(g);
    take_change[k] = change_time;
    check(last_err == CERR_NONE && model.pending(g) && model.change_time(g) == change_time,
          $sformatf("gate %0d: ConfigChangeTime %0d, expected the base %0d", g,
                    model.change_time(g), change_time));
  endtask

  task automatic take_setup();
    take_old = new[TAKE_SLOTS];
    take_new = new[TAKE_SLOTS];
    take_list = new[TAKE_SLOTS];
    take_change = new[TAKE_SLOTS];
    take_armed = new[TAKE_SLOTS];
    take_ready = new[TAKE_SLOTS];
    take_flush_cyc = new[TAKE_SLOTS];
    take_flush_ns = new[TAKE_SLOTS];
    take_visit = new[TAKE_SLOTS];
    take_slot_of = new[gates];
    foreach (take_slot_of[g]) take_slot_of[g] = -1;
    for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
      take_slot_of[take_gate(k)] = k;
      take_new[k] = '0;
    end
    foreach (take_counts[i]) take_counts[i] = 0;
    take_early = 0;
    take_after = 0;
    take_before = 0;
    take_near = 0;
    take_restart = 1'b0;

    take_lists(0);
    for (int unsigned k = 0; k < TAKE_SLOTS; k++) take_issue(k, base_future(20_000));
    run_until(take_change[TAKE_SLOTS-1] + 1_000, 0);
  endtask

  // Frames of one slot, each as far ahead as the range allows and 3 to 5 us behind
  task automatic take_queue(int unsigned k);
    longint unsigned c;
    longint unsigned times[TAKE_POINTS];
    c = take_change[k];
    times[0] = c - 1;
    times[1] = c;
    times[2] = c + take_end(k) - 1;
    times[3] = c + take_end(k);
    times[4] = c + take_list[k][0].interval + take_list[k][1].interval - 1;
    times[5] = times[4] + 1;
    for (int unsigned p = 0; p < TAKE_POINTS; p++) begin
      take_todo.push_back('{k, p, times[p], 1'b1, 0});
      take_todo.push_back('{k, p, times[p], 1'b0, 3_000 + $urandom_range(2_000)});
    end
  endtask

  task automatic take_send(take_frame_t f);
    slot_t s;
    int unsigned g;
    int unsigned shape;
    g = take_gate(f.slot);
    shape = f.slot % TAKE_SHAPES;
    s = frame_slot(g, f.t, shape == 5 ? 600 : 64 + $urandom_range(200));
    s.rule = (shape * TAKE_POINTS + f.point) * 2 + f.ahead;
    s.rule_slot = f.slot;
    take_rule(f.slot, f.t, s.rule_open, s.rule_ipv_valid, s.rule_ipv);
    check(s.op.in_range && frame_clear(g, f.t) && !muted[g], $sformatf(
          "gate %0d: frame at %0d with T_local %0d cannot be sent", g, f.t, s.op.local_ns));
    if (f.point < 2 && f.t > s.op.local_ns) take_early++;
    pend = s;
    next();
  endtask

  // Earliest frame due
  function automatic int take_due();
    int best;
    longint unsigned best_due;
    best = -1;
    best_due = 0;
    foreach (take_todo[i]) begin
      longint unsigned due;
      if (!take_ready[take_todo[i].slot]) continue;
      due = take_todo[i].ahead ? take_todo[i].t - AHEAD : take_todo[i].t + take_todo[i].behind;
      if (due > op_local()) continue;
      if (best < 0 || due < best_due) begin
        best = i;
        best_due = due;
      end
    end
    return best;
  endfunction

  // Window error ahead of the aimed visit
  task automatic take_error(int unsigned k);
    int unsigned g;
    slot_t s;
    g = take_gate(k);
    check(model.take_state(g, now_ns) == hm_ref_gate::TAKE_YES, $sformatf(
          "gate %0d: change at %0d not taken before the error", g, take_change[k]));
    ram_inject(RAM_WIN, g, (3 * k + 1) % WIN_SLOTS, 5 + k, 2);
    model.window_error(g);
    take_armed[k] = 1'b1;
    s = frame_slot(g, op_local() - 200, 64);
    check(frame_clear(g, op_local() - 200) && !muted[g], $sformatf(
          "gate %0d: error frame cannot be sent", g));
    pend = s;
    next();
  endtask

  // Frame pump. An error frame goes out in its own cycle whatever else is due.
  task automatic take_pump(longint unsigned give_up_cyc);
    while (take_todo.size() > 0) begin
      int best;
      int error_slot;
      error_slot = -1;
      if (take_restart) begin
        for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
          if (!take_ready[k] && !take_armed[k] && take_visit[k] == cyc + TAKE_LEAD_CYCLES + 1) begin
            error_slot = k;
          end
        end
      end
      if (error_slot >= 0) begin
        take_error(error_slot);
        continue;
      end
      if (cyc == give_up_cyc) begin
        for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
          if (take_ready[k]) continue;
          fail($sformatf("gate %0d: row never rewritten, its frames are not sent", take_gate(k)));
          take_todo = take_todo.find(f) with (f.slot != k);
        end
        if (take_todo.size() == 0) break;
      end
      best = take_due();
      if (best >= 0) begin
        take_frame_t f;
        f = take_todo[best];
        take_todo.delete(best);
        take_send(f);
      end else begin
        next();
      end
    end
    idle(OUT_DELAY + 4);
  endtask

  // Case counts
  task automatic take_totals(bit both_sides);
    for (int unsigned i = 0; i < TAKE_CASES; i++) begin
      check(take_counts[i] > 0, {"no frame checked for ", take_case_name(i)});
    end
    check(take_early > 0, "no frame at C - 1 or C dispatched ahead of its time");
    if (both_sides) begin
      check(take_before > 0 && take_after > 0, $sformatf(
            "re-sync visits before C %0d, at or after C %0d", take_before, take_after));
    end
    for (int unsigned s = 0; s < TAKE_SHAPES; s++) begin
      string counts;
      counts = "";
      for (int unsigned i = 2 * TAKE_POINTS * s; i < 2 * TAKE_POINTS * (s + 1); i++) begin
        counts = {counts, $sformatf(" %0d", take_counts[i])};
      end
      $display("MEASURE take frames %s:%s", take_shape_name(s), counts);
    end
    $display("MEASURE take early %0d visits before C %0d after C %0d near %0d", take_early,
             take_before, take_after, take_near);
  endtask

  // Backward steps onto a point from about 1.6 us to 1 ns before the
  // change of slot 0, with every change taken and those of the other slots
  // 10 ns apart. The local time shown before the step lies 1 to 11 ns
  // before that change, so for landings within 11 ns of it the time shown
  // does not go back, while the clock still steps back against its own
  // advance. The re-sync visits are spread over the round, so some come
  // before C and some after it.
  task automatic test_step_take_lists();
    longint unsigned lowest[TAKE_ROUNDS];
    longint unsigned highest[TAKE_ROUNDS];
    int unsigned period;
    lowest = '{1_430, 900, 400, 100, 1};
    highest = '{1_470, 1_100, 600, 250, 1};
    period = engine_round();
    take_setup();
    for (int unsigned round = 1; round <= TAKE_ROUNDS; round++) begin
      longint unsigned first;
      int unsigned visits_early;
      int unsigned visits_late;
      take_lists(round);
      first = now_ns + REF_ALLOW + TAKE_SLOTS * 4 * model.round_ns + 20_000;
      for (int unsigned k = 0; k < TAKE_SLOTS; k++) take_issue(k, first + 10 * k);
      while (now_ns + 11 < first) next();
      for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
        check(model.take_state(take_gate(k), now_ns) == hm_ref_gate::TAKE_YES, $sformatf(
              "gate %0d: change at %0d not taken before the step", take_gate(k), take_change[k]));
        take_armed[k] = 1'b1;
        take_ready[k] = 1'b0;
        take_queue(k);
      end
      take_landing = first - lowest[round-1] - $urandom_range(highest[round-1] - lowest[round-1]);
      step_landing = take_landing;
      step_request = 1'b1;
      next();
      step_quiet = 0;
      take_pump(cyc + period + 40);

      visits_early = 0;
      visits_late = 0;
      for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
        longint unsigned offset;
        offset = take_flush_cyc[k] - take_step_cyc;
        check(offset >= 7 && offset <= period + 6, $sformatf(
              "gate %0d: row rewritten %0d cycles after the step", take_gate(k), offset));
        if (take_flush_ns[k] < take_change[k]) visits_early++;
        else visits_late++;
        read_status(take_gate(k));
      end
      take_before += visits_early;
      take_after += visits_late;
      $display("take round %0d: landing %s, visits before C %0d, at or after C %0d", round,
               take_rel(take_landing, first), visits_early, visits_late);
    end
    take_totals(1'b1);
  endtask

  // The same shapes, with the hold started by a window row found bad by a
  // frame. The visits of a gate come every max(GATES, 16) cycles, whose
  // phase a first step shows, so the restart visit of each slot is known
  // ahead and C is set from 1.5 us down to 1 ns after its local time.
  task automatic test_restart_take_lists();
    longint unsigned lowest[TAKE_ROUNDS];
    longint unsigned highest[TAKE_ROUNDS];
    int unsigned period;
    lowest = '{1_300, 800, 300, 30, 1};
    highest = '{1_500, 1_000, 500, 100, 10};
    period = engine_round();
    take_setup();
    for (int unsigned k = 0; k < TAKE_SLOTS; k++) take_armed[k] = 1'b1;
    ptp_step_now(longint'(SEC));
    for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
      check(take_ready[k], $sformatf("gate %0d: no rewrite after the first step", take_gate(k)));
    end
    step_quiet = 0;
    take_restart = 1'b1;

    for (int unsigned round = 1; round <= TAKE_ROUNDS; round++) begin
      longint unsigned start;
      longint unsigned last;
      longint unsigned spread;
      take_lists(round);
      start = now_ns + REF_ALLOW + TAKE_SLOTS * 4 * model.round_ns + 20_000;
      for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
        longint unsigned visit;
        visit = take_flush_cyc[k];
        while (visit <= cyc || take_local_at(visit) < start + k * TAKE_GAP) visit += period;
        take_visit[k] = visit;
        spread = highest[round-1] - lowest[round-1];
        take_issue(k, take_local_at(visit) + lowest[round-1] +
                   (round == TAKE_ROUNDS ? k % (spread + 1) : $urandom_range(spread)));
      end
      for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
        take_ready[k] = 1'b0;
        take_armed[k] = 1'b0;
        take_queue(k);
      end
      last = take_visit[TAKE_SLOTS-1];
      take_pump(last + period + 40);

      for (int unsigned k = 0; k < TAKE_SLOTS; k++) begin
        int unsigned g;
        g = take_gate(k);
        check(take_flush_cyc[k] == take_visit[k], $sformatf(
              "gate %0d: restart rewrite in cycle %0d, the visit aimed at is %0d", g,
              take_flush_cyc[k], take_visit[k]));
        check(take_flush_ns[k] < take_change[k], $sformatf(
              "gate %0d: restart visit at %0d, not before C %0d", g, take_flush_ns[k],
              take_change[k]));
        check(seen_count(RAM_WIN, g) == round, $sformatf(
              "gate %0d: %0d window reports after %0d errors", g, seen_count(RAM_WIN, g), round));
        if (take_change[k] - take_flush_ns[k] <= 20) take_near++;
        take_before++;
        read_status(g);
      end
      $display("take round %0d: C from %0d to %0d ns after the restart visits", round,
               lowest[round-1], highest[round-1]);
    end
    take_totals(1'b0);
    check(take_near > 0, "no restart visit within 20 ns of C");
  endtask

  // DIVIDER ORDER WITH A FAILING STATE ROW
  // The engine state row of STUCK_GATE gets a double error after every
  // write-back, so every visit restarts it with a re-sync and a change job.
  // VICTIM_GATE, far from it in the round, then takes a change, whose job
  // must start within the bound of the divider order while the row fails.
  // Each restart recomputes the pending change from its own reference, so
  // the model takes every one, and the last at a time whose outcome a
  // round of delay does not change.
  localparam int unsigned STUCK_GATE = 10;
  localparam int unsigned VICTIM_GATE = 90;
  localparam int unsigned STUCK_ROUNDS = 250;

  task automatic test_div_stuck_row();
    gate_cfg_t c;
    gate_entry_t list[];
    longint unsigned issued_cyc;
    longint unsigned bound;
    longint unsigned change_at;
    bound = job_wait_visits() * engine_round();

    rand_list(c, list, 3, 1'b0);
    program_gate(STUCK_GATE, c, list, BASE_PAST, 1_000_000 + $urandom_range(50_000_000));
    rand_list(c, list, 3, 1'b0);
    program_gate(VICTIM_GATE, c, list, BASE_PAST, 1_000_000 + $urandom_range(50_000_000));
    change(STUCK_GATE);
    change(VICTIM_GATE);
    change_at = model.change_time(STUCK_GATE);
    if (model.change_time(VICTIM_GATE) > change_at) change_at = model.change_time(VICTIM_GATE);
    run_until(change_at + 10_000, 0);
    rand_list(c, list, 2, 1'b0);
    program_gate(STUCK_GATE, c, list, BASE_PAST, 1_000_000 + $urandom_range(50_000_000));
    change(STUCK_GATE);
    rand_list(c, list, 2, 1'b0);
    program_gate(VICTIM_GATE, c, list, BASE_PAST, 1_000_000 + $urandom_range(50_000_000));
    mute_gate(STUCK_GATE);
    change_job_mark.delete();

    fork
      begin
        int unsigned rounds;
        rounds = 0;
        forever begin
          ram_inject(RAM_ENG, STUCK_GATE, 0, ENG_SAFE_BIT, 2);
          model.restart(STUCK_GATE, now_ns, 1'b1);
          rounds++;
          if (rounds >= STUCK_ROUNDS && restart_fixed(STUCK_GATE, now_ns, round_span(), 1'b1)) break;
          next();
        end
        run_for(round_span(), 20);
        unmute_gate(STUCK_GATE, 1'b1);
      end
      begin
        idle(5 * gates);
        change(VICTIM_GATE);
        issued_cyc = cyc;
        check(last_err == CERR_NONE, $sformatf("gate %0d: change answered %s", VICTIM_GATE,
                                               last_err.name()));
        probe_start(VICTIM_GATE, now_ns);
      end
    join
    check(change_job_mark.exists(VICTIM_GATE)
          && change_job_mark[VICTIM_GATE].cyc <= issued_cyc + bound, $sformatf(
          "gate %0d: change job not started within %0d cycles of its command while gate %0d restarts",
          VICTIM_GATE, bound, STUCK_GATE));
    $display("MEASURE div_stuck_row job_start_cycles=%0d bound=%0d",
             change_job_mark.exists(VICTIM_GATE) ? change_job_mark[VICTIM_GATE].cyc - issued_cyc : -1,
             bound);

    change_at = model.change_time(VICTIM_GATE);
    if (model.change_time(STUCK_GATE) > change_at) change_at = model.change_time(STUCK_GATE);
    run_until(change_at + 20_000, 10);
    probe_stop_all();
    read_back(VICTIM_GATE);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "transitions";
    full_size = test_name inside {
      "full_size", "change_all_step", "zero_interval", "gate_double_short", "copy_back",
      "change_under_writes", "zero_take", "step_back_near", "step_take_lists",
      "restart_take_lists", "div_stuck_row"
    };
    gates = full_size ? FULL_GATES : GATES;
    list_len = full_size ? FULL_LIST_LEN : LIST_LEN;
    init_rows = gates * list_len;
    rsp_timeout = 2 * gates + 64;
    copy_span = copy_bound_ns();
    accept_span = rsp_timeout * PS_PER_CYCLE / 1000 + 100;
    model = new(gates, list_len);
    checks = 0;
    errors = 0;
    cyc = 0;
    now_ns = 64'd500 * SEC + $urandom_range(1_000_000);
    phase_ps = 0;
    step_request = 1'b0;
    step_pending = 0;
    step_landing = 0;
    pend = empty_slot();
    foreach (ring[i]) ring[i] = empty_slot();
    last_op_cyc = 0;
    cmd_busy = 1'b0;
    cmd_release = 1'b0;
    pend_cmd_valid = 1'b0;
    cmd_is_direct = 1'b0;
    last_err = CERR_NONE;
    latch_expected = 0;
    latch_seen = 0;
    change_seen = 0;
    frames = 0;
    passes = 0;
    probes = 0;
    cancel_open = 0;
    step_resolved = 0;
    status_retry = 1'b0;
    inject_bits = 2'b00;
    stale_pct = 0;
    stale_offset = 0;
    scrub_period = 0;
    corr_total = 0;
    uncorr_total = 0;
    if (!$value$plusargs("TRACE_GATE=%d", trace_gate)) trace_gate = -1;
    foreach (reason_count[i]) reason_count[i] = 0;
    admin_quiet = new[gates];
    foreach (admin_quiet[g]) admin_quiet[g] = 0;
    muted = new[gates];
    foreach (muted[g]) muted[g] = 1'b0;
    step_quiet = 0;
    probe_next = new[gates];
    probe_lag = new[gates];
    probe_on = new[gates];
    spare_clock_on = 1'b1;
    init_start = 1'b0;
    reset_left = 5;
    rst_n = 1'b0;
    init_busy = 1'b0;
    init_idx = '0;
    init_done = 1'b0;
    op_in = '0;
    flt_in = '0;
    local_in = now_ns;
    ptp_step = 1'b0;
    cmd = '0;
    cmd_direct = 1'b0;

    // reset and init sweep, run by the driver
    wait (init_done);
    next();

    // The round variant holds only the test that needs its size, which
    // saves most of its Verilator build
    case (test_name)
      "div_handover": test_div_handover();
`ifndef GATE_TB_ROUND37
      "transitions": test_transitions();
      "cycle_cut": test_cycle_cut();
      "octets": test_octets();
      "latches": test_latches();
      "disabled": test_disabled();
      "change_timing": test_change_timing();
      "pending": test_pending();
      "change_step": test_change_step();
      "step_known": test_step_known();
      "step_near_change": test_step_near_change();
      "all_gates": test_all_gates();
      "tag_reuse": test_tag_reuse();
      "ecc_inject": test_ecc_inject();
      "reset_traffic": test_reset_traffic();
      "step_back": test_step_back();
      "host_traffic": test_host_traffic();
      "full_size": test_full_size();
      "change_all_step": test_change_all_step();
      "cmd_errors": test_cmd_errors();
      "step_take_window": test_step_take_window();
      "step_rewind": test_step_rewind();
      "step_stale": test_step_stale();
      "step_back_near": test_step_back_near();
      "flush_inflight": test_flush_inflight();
      "zero_interval": test_zero_interval();
      "gate_double_short": test_double_short();
      "scrub_idle": test_scrub_idle();
      "scrub_busy": test_scrub_busy();
      "scrub_race": test_scrub_race();
      "scrub_flush": test_scrub_flush();
      "ecc_engine": test_ecc_engine();
      "ecc_window": test_ecc_window();
      "ecc_count": test_ecc_count();
      "ecc_config": test_ecc_config();
      "copy_back": test_copy_back();
      "change_under_writes": test_change_under_writes();
      "div_stuck_row": test_div_stuck_row();
      "zero_take": test_zero_take();
      "step_take_lists": test_step_take_lists();
      "restart_take_lists": test_restart_take_lists();
`endif
      default: fail({"unknown test ", test_name});
    endcase

    wait_cmd();
    idle(OUT_DELAY + 4);
    for (int unsigned g = 0; g < gates; g++) read_status(g);
    idle(4);
    check(latch_seen == latch_expected, $sformatf(
          "%0d gate latch events, expected %0d", latch_seen, latch_expected));
    check(change_seen == model.changes_applied, $sformatf(
          "%0d config change events, expected %0d", change_seen, model.changes_applied));
    $display(
        "frames %0d passed %0d probes %0d closed %0d octets %0d latched %0d ecc %0d open cancels %0d",
        frames, passes, probes, reason_count[REASON_GATE_CLOSED], reason_count[REASON_OCTETS],
        reason_count[REASON_GATE_LATCH], reason_count[REASON_ECC], cancel_open);
    $display("steps resolved from status %0d", step_resolved);
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    finish();
  end

endmodule
