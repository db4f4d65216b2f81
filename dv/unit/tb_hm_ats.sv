module tb_hm_ats;
  import hm_pkg::*;
  import ats_ref_pkg::*;

`ifdef ATS_TB_FULL
  parameter int unsigned SCHEDS = NUM_ATS_SCHEDS;
  parameter int unsigned GROUPS = NUM_ATS_GROUPS;
`else
  parameter int unsigned SCHEDS = 8;
  parameter int unsigned GROUPS = 4;
`endif
  parameter longint unsigned MAX_CYCLES = 400_000;

  localparam int unsigned LIN_DELAY = ST_OP;
  localparam int unsigned FLT_DELAY = ST_FLT_OUT;
  localparam int unsigned ACT_DELAY = ST_ACT_OUT;
  localparam int unsigned OUT_DELAY = ST_ATS_OUT;
  localparam int unsigned RING = 64;
  localparam int unsigned HIST = 1024;
  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned CFG_W = $bits(ats_cfg_t);
  localparam int unsigned GCFG_W = $bits(ats_group_cfg_t);
  localparam int unsigned INIT_ROWS = 2 * SCHEDS;
  // Rows the tests configure and read back
  localparam int unsigned USED_SCHEDS = (SCHEDS > 8) ? 8 : SCHEDS;
  localparam int unsigned USED_GROUPS = (GROUPS > 4) ? 4 : GROUPS;
  // Cycles after which a scrub write-back of a configuration row has landed
  // once the table is left alone
  localparam int unsigned SETTLE = OUT_DELAY + 16;
  localparam ats_time_t WINDOW = ats_time_t'(1) << ATS_STEP_WIN_LOG2;

  // One op from its dispatch to its outcome, with what the reference expects
  typedef struct {
    bit        valid;
    op_t       op;
    flt_res_t  flt;
    bit        act_pass;
    bit        set_cmd;
    cmd_t      cmd;
    ats_res_t  res;
    bit        discard;
    bit        rsp;
    cmd_rsp_t  expect_rsp;
    ats_time_t tau;
    ats_time_t arrival;
  } slot_t;

  // CLOCK AND DUT
  logic                      clk;
  logic                      rst_n;
  logic                      init_busy;
  logic     [   INDEX_W-1:0] init_idx;
  op_t                       op_lin;
  op_t                       op_flt;
  flt_res_t                  flt_in;
  op_t                       op_act;
  logic                      act_pass;
  cmd_t                      cmd;
  logic                      ptp_step;
  logic     [ ATS_INC_W-1:0] ats_inc;
  logic                      ats_busy;
  logic                      ats_busy_q;
  logic                      ats_load;
  logic     [ATS_TIME_W-1:0] ats_load_value;
  logic     [ATS_TIME_W-1:0] ats_time;
  logic     [  ATS_NS_W-1:0] ats_ns;
  ats_res_t                  ats_out;
  cmd_rsp_t                  rsp;
  ecc_rep_t                  ecc_rep;
  logic                      evt_discard;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hm_ats #(
      .SCHEDS(SCHEDS),
      .GROUPS(GROUPS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_init_busy     (init_busy),
      .i_init_idx      (init_idx),
      .i_op_lin        (op_lin),
      .i_op_flt        (op_flt),
      .i_flt           (flt_in),
      .i_op_act        (op_act),
      .i_act_pass      (act_pass),
      .i_cmd           (cmd),
      .i_ptp_step      (ptp_step),
      .i_ats_inc       (ats_inc),
      .i_ats_load      (ats_load),
      .i_ats_load_value(ats_load_value),
      .o_ats_time      (ats_time),
      .o_ats_ns        (ats_ns),
      .o_ats_busy      (ats_busy),
      .o_ats           (ats_out),
      .o_rsp           (rsp),
      .o_ecc           (ecc_rep),
      .o_evt_discard   (evt_discard)
  );

  // STATE
  `include "tb_unit_report.svh"

  int unsigned reset_left;
  logic [1:0] inject_bits;

  // ATS time of the current cycle and of recent cycles, kept by the testbench
  ats_time_t a_now;
  ats_time_t a_hist[HIST];
  logic [ATS_INC_W-1:0] inc_next;
  bit load_next;
  ats_time_t load_value_next;
  bit step_next;
  bit step_at[RING];
  bit load_prev;  // a load was driven in the cycle before
  bit window_set;
  ats_time_t window_base;

  // Reference tables and the code bits each row holds
  ats_cfg_t cfg_row[];
  ats_group_cfg_t gcfg_row[];
  ats_time_t bet_row[];
  ats_time_t get_row[];
  logic [1:0] cfg_flips[];
  logic [1:0] gcfg_flips[];
  logic [1:0] bet_flips[];
  logic [1:0] get_flips[];

  slot_t pend;
  slot_t ring[RING];

  bit cmd_busy;
  bit cmd_release;
  cmd_rsp_t rsp_want;
  string rsp_what;

  int expect_evt[string];
  int seen_single[string];
  int expect_total[2];
  int seen_total[2];
  int unsigned tally[string];
  string required[$];

  function automatic slot_t empty_slot();
    slot_t s;
    s.valid = 1'b0;
    s.op = '0;
    s.flt = '0;
    s.act_pass = 1'b0;
    s.set_cmd = 1'b0;
    s.cmd = '0;
    s.res = '0;
    s.discard = 1'b0;
    s.rsp = 1'b0;
    s.expect_rsp = '0;
    s.tau = '0;
    s.arrival = '0;
    return s;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  function automatic void count(string name);
    if (!tally.exists(name)) tally[name] = 0;
    tally[name]++;
  endfunction

  // ECC BOOKKEEPING
  // Every read of a row with flipped code bits is one expected report. The
  // tests keep the reads of a flipped row apart, so the count is exact.
  function automatic string event_key(table_e tbl, int unsigned index, bit uncorr);
    return $sformatf("%s %0d %s", tbl.name(), index, uncorr ? "uncorrectable" : "correctable");
  endfunction

  // One read of a row; returns 1 for a row that cannot be corrected
  function automatic bit ecc_read(table_e tbl, int unsigned index, logic [1:0] flips);
    string key;
    bit uncorr;
    if (flips == 2'b00) return 1'b0;
    uncorr = (flips == 2'b11);
    key = event_key(tbl, index, uncorr);
    if (!expect_evt.exists(key)) expect_evt[key] = 0;
    expect_evt[key]++;
    expect_total[uncorr]++;
    count({"ECC read ", key});
    return uncorr;
  endfunction

  function automatic void ecc_report();
    ecc_evt_t last;
    string key;
    last = ecc_rep.last;
    seen_total[0] += ecc_rep.corr;
    seen_total[1] += ecc_rep.uncorr;
    check(last.corr != last.uncorr, "ECC log sets both or neither kind");
    key = event_key(last.tbl, last.index, last.uncorr);
    check(expect_evt.exists(key), {"ECC report of ", key, ", no such error was read"});
    if (ecc_rep.corr + ecc_rep.uncorr == 1) begin
      if (!seen_single.exists(key)) seen_single[key] = 0;
      seen_single[key]++;
    end
  endfunction

  function automatic void check_ecc_counts();
    for (int k = 0; k < 2; k++) begin
      check(seen_total[k] == expect_total[k], $sformatf(
            "%0d %s ECC rows reported, expected %0d",
            seen_total[k],
            k ? "uncorrectable" : "correctable",
            expect_total[k]
            ));
    end
    foreach (seen_single[key]) begin
      check(expect_evt.exists(key) && seen_single[key] <= expect_evt[key], $sformatf(
            "%0d single reports of %s, expected at most %0d",
            seen_single[key],
            key,
            expect_evt.exists(
                key
            ) ? expect_evt[key] : 0
            ));
    end
  endfunction

  // REFERENCE MODEL
  function automatic void model_init();
    cfg_row = new[SCHEDS];
    bet_row = new[SCHEDS];
    cfg_flips = new[SCHEDS];
    bet_flips = new[SCHEDS];
    gcfg_row = new[GROUPS];
    get_row = new[GROUPS];
    gcfg_flips = new[GROUPS];
    get_flips = new[GROUPS];
    for (int unsigned s = 0; s < SCHEDS; s++) begin
      cfg_row[s]   = '0;
      bet_row[s]   = bet_floor('0);
      cfg_flips[s] = 2'b00;
      bet_flips[s] = 2'b00;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      gcfg_row[g] = '0;
      get_row[g] = get_floor('0);
      gcfg_flips[g] = 2'b00;
      get_flips[g] = 2'b00;
    end
  endfunction

  // An op that uses a state row finds it, counts its error and rewrites it
  // with a good code. A lost row takes the latest value it could have held.
  function automatic bit use_bet(int unsigned s, ats_time_t tau);
    bit lost;
    lost = ecc_read(TBL_ATS_ST, s, bet_flips[s]);
    if (lost) begin
      bet_row[s] = bet_lost(tau);
      count("lost scheduler row rewritten");
    end
    bet_flips[s] = 2'b00;
    return lost;
  endfunction

  function automatic bit use_get(int unsigned g, ats_time_t tau);
    bit lost;
    lost = ecc_read(TBL_ATS_GRP_ST, g, get_flips[g]);
    if (lost) begin
      get_row[g] = get_lost(tau);
      count("lost group row rewritten");
    end
    get_flips[g] = 2'b00;
    return lost;
  endfunction

  function automatic void model_frame(ref slot_t s);
    int unsigned id;
    int unsigned g;
    ats_cfg_t cfg;
    bit lost;
    ats_step_t r;
    if (!s.flt.ats_valid || int'(s.flt.ats_id) >= SCHEDS) begin
      count("frame without a scheduler");
      return;
    end
    if (!s.act_pass) begin
      count("frame dropped before ATS");
      return;
    end
    id  = s.flt.ats_id;
    cfg = cfg_row[id];
    if (ecc_read(TBL_ATS_CFG, id, cfg_flips[id])) begin
      s.res.drop   = 1'b1;
      s.res.reason = REASON_ECC;
      count("frame on a lost configuration row");
      return;
    end
    if (!cfg.enable) begin
      count("frame on a disabled scheduler");
      return;
    end
    g = cfg.group_id;
    lost = ecc_read(TBL_ATS_GRP_CFG, g, gcfg_flips[g]);
    lost |= use_bet(id, s.tau);
    lost |= use_get(g, s.tau);
    if (lost) begin
      s.res.drop   = 1'b1;
      s.res.reason = REASON_ECC;
      count("frame dropped for a lost row");
      return;
    end
    r = frame_step(
        bet_row[id],
        get_row[g],
        s.arrival,
        s.op.length,
        cfg.byte_time,
        cfg.cbs,
        gcfg_row[g].max_residence
    );
    if ($test$plusargs("TRACE"))
      $display(
          "REF cyc %0d frame sched %0d grp %0d bet %h get %h a %h n %0d p %0d cbs %0d R %0d res %0b elig %0d nb %h ng %h",
          cyc,
          id,
          g,
          bet_row[id],
          get_row[g],
          s.arrival,
          s.op.length,
          cfg.byte_time,
          cfg.cbs,
          gcfg_row[g].max_residence,
          r.residence,
          r.elig,
          r.bet,
          r.get
      );
    s.res.upd.valid = 1'b1;
    s.res.upd.sched = id;
    if (r.residence) begin
      s.res.drop = 1'b1;
      s.res.reason = REASON_RESIDENCE;
      s.res.upd.inc[ACNT_RESIDENCE] = 1'b1;
      s.discard = 1'b1;
      count("residence drop");
    end else begin
      s.res.elig_valid = 1'b1;
      s.res.elig_time = r.elig;
      s.res.upd.inc[ACNT_PASSED] = 1'b1;
      bet_row[id] = r.bet;
      get_row[g] = r.get;
      count("pass");
      if (later(r.get, s.arrival)) count("pass held back");
      else count("pass at arrival");
    end
  endfunction

  function automatic void model_visit(int unsigned r, ats_time_t tau);
    if (r < SCHEDS) begin
      void'(use_bet(r, tau));
      if (later(bet_floor(tau), bet_row[r])) count("visit raises a scheduler");
      bet_row[r] = latest(bet_row[r], bet_floor(tau));
    end
    if (r < GROUPS) begin
      void'(use_get(r, tau));
      if (later(get_floor(tau), get_row[r])) count("visit raises a group");
      get_row[r] = latest(get_row[r], get_floor(tau));
    end
  endfunction

  // A scrub corrects a configuration row through a later write-back, which
  // the tests let land before the row is read again
  function automatic void model_scrub(int unsigned r, ats_time_t tau);
    if (r < SCHEDS) begin
      if (!ecc_read(TBL_ATS_CFG, r, cfg_flips[r])) cfg_flips[r] = 2'b00;
      void'(use_bet(r, tau));
    end
    if (r < GROUPS) begin
      if (!ecc_read(TBL_ATS_GRP_CFG, r, gcfg_flips[r])) gcfg_flips[r] = 2'b00;
      void'(use_get(r, tau));
    end
  endfunction

  function automatic void model_host(ref slot_t s);
    cmd_t c;
    int unsigned i;
    c = s.cmd;
    i = c.index;
    s.rsp = 1'b1;
    s.expect_rsp.valid = 1'b1;
    s.expect_rsp.err = host_error(c);
    if (s.expect_rsp.err != CERR_NONE) begin
      count($sformatf("command refused %s", s.expect_rsp.err.name()));
      return;
    end
    case (c.tbl)
      TBL_ATS_CFG: begin
        if (c.op == CMD_WRITE) begin
          cfg_row[i]   = ats_cfg_t'(c.wdata[CFG_W-1:0]);
          cfg_flips[i] = c.inject;
        end else begin
          void'(ecc_read(TBL_ATS_CFG, i, cfg_flips[i]));
          s.expect_rsp.rdata = DATA_W'(cfg_row[i]);
        end
      end
      TBL_ATS_GRP_CFG: begin
        if (c.op == CMD_WRITE) begin
          gcfg_row[i]   = ats_group_cfg_t'(c.wdata[GCFG_W-1:0]);
          gcfg_flips[i] = c.inject;
        end else begin
          void'(ecc_read(TBL_ATS_GRP_CFG, i, gcfg_flips[i]));
          s.expect_rsp.rdata = DATA_W'(gcfg_row[i]);
        end
      end
      TBL_ATS_ST: begin
        if (use_bet(i, s.tau) && c.op == CMD_RESET) count("lost row reset by the host");
        if (c.op == CMD_RESET) begin
          bet_row[i]   = bet_floor(s.tau);
          bet_flips[i] = c.inject;
        end else begin
          bet_row[i] = latest(bet_row[i], bet_floor(s.tau));
          s.expect_rsp.rdata = DATA_W'(bet_row[i]);
        end
      end
      default: begin
        if (use_get(i, s.tau) && c.op == CMD_RESET) count("lost row reset by the host");
        if (c.op == CMD_RESET) begin
          get_row[i]   = get_floor(s.tau);
          get_flips[i] = c.inject;
        end else begin
          get_row[i] = latest(get_row[i], get_floor(s.tau));
          s.expect_rsp.rdata = DATA_W'(get_row[i]);
        end
      end
    endcase
  endfunction

  function automatic cmd_err_e host_error(cmd_t c);
    ats_cfg_t cfg;
    bit on_cfg;
    bit is_state;
    int unsigned rows;
    on_cfg = (c.tbl == TBL_ATS_CFG) || (c.tbl == TBL_ATS_GRP_CFG);
    is_state = !on_cfg;
    rows = (c.tbl == TBL_ATS_CFG || c.tbl == TBL_ATS_ST) ? SCHEDS : GROUPS;
    if (on_cfg && !(c.op inside {CMD_READ, CMD_WRITE})) return CERR_OP;
    if (is_state && !(c.op inside {CMD_READ, CMD_RESET})) return CERR_OP;
    if (int'(c.index) >= rows) return CERR_INDEX;
    if (c.tbl == TBL_ATS_CFG && c.op == CMD_WRITE) begin
      cfg = ats_cfg_t'(c.wdata[CFG_W-1:0]);
      if (int'(cfg.group_id) >= GROUPS) return CERR_RANGE;
      if (cfg.enable && (cfg.byte_time < ATS_BYTE_TIME_MIN || cfg.byte_time > ATS_BYTE_TIME_MAX
          || cfg.cbs > BURST_MAX))
        return CERR_RANGE;
    end
    return CERR_NONE;
  endfunction

  // Arrival time of a descriptor dispatched now
  function automatic ats_time_t arrival_of(op_t op, ats_time_t tau, bit window);
    longint signed age;
    if (op.kind != OP_DESC || !op.in_range || window) return tau;
    age = longint'(op.local_ns - op.time_ns);
    return tau - (ats_time_t'(age) << ATS_FRAC);
  endfunction

  function automatic void model_op(ref slot_t s, input bit window);
    s.tau = a_now;
    s.arrival = arrival_of(s.op, a_now, window);
    if (s.op.kind == OP_DESC && s.op.in_range && window) count("frame in the step window");
    case (s.op.kind)
      OP_DESC: model_frame(s);
      OP_SWEEP: model_visit(s.op.index, s.tau);
      OP_SCRUB: model_scrub(s.op.index, s.tau);
      default:
      if (s.cmd.tbl inside {TBL_ATS_CFG, TBL_ATS_ST, TBL_ATS_GRP_CFG, TBL_ATS_GRP_ST})
        model_host(s);
    endcase
  endfunction

  // MONITOR
  function automatic string res_text(ats_res_t r);
    return $sformatf(
        "drop %0b %s elig %0b %0d upd %0b sched %0d inc %b",
        r.drop,
        r.reason.name(),
        r.elig_valid,
        r.elig_time,
        r.upd.valid,
        r.upd.sched,
        r.upd.inc
    );
  endfunction

  function automatic void check_outcome(slot_t done);
    ats_res_t exp;
    exp = done.valid ? done.res : '0;
    check(ats_out == exp, $sformatf(
          "op %s dispatched in cycle %0d: o_ats %s, expected %s",
          done.op.kind.name(),
          cyc - OUT_DELAY,
          res_text(
              ats_out
          ),
          res_text(
              exp
          )
          ));
    check(evt_discard == (done.valid && done.discard), $sformatf(
          "o_evt_discard %0b, expected %0b", evt_discard, done.valid && done.discard));
  endfunction

  // A command on another table gets no response here and is released at
  // its result stage all the same
  function automatic void check_response(slot_t done);
    if (done.valid && done.rsp) begin
      rsp_want = done.expect_rsp;
      rsp_what = $sformatf("%s %s %0d", done.cmd.op.name(), done.cmd.tbl.name(), done.cmd.index);
      check(rsp == rsp_want, $sformatf(
            "%s: response valid %0b err %s rdata %h, expected %0b %s %h",
            rsp_what,
            rsp.valid,
            rsp.err.name(),
            rsp.rdata[ATS_TIME_W-1:0],
            rsp_want.valid,
            rsp_want.err.name(),
            rsp_want.rdata[ATS_TIME_W-1:0]
            ));
    end else begin
      check(rsp == '0, "response with no ATS command at its result stage");
    end
    if (done.valid && done.op.kind == OP_HOST) begin
      cmd_busy = 1'b0;
      cmd_release = 1'b1;
    end
  endfunction

  function automatic void monitor();
    slot_t done;
    check(ats_time == a_now, $sformatf("o_ats_time %h, expected %h", ats_time, a_now));
    check(ats_ns == a_now[ATS_TIME_W-1:ATS_FRAC], $sformatf(
          "o_ats_ns %0d, expected %0d", ats_ns, a_now[ATS_TIME_W-1:ATS_FRAC]));
    done = ring[(cyc+RING-OUT_DELAY)%RING];
    check_outcome(done);
    check_response(done);
    if (ecc_rep.corr != '0 || ecc_rep.uncorr != '0) ecc_report();
  endfunction

  function automatic void quiet_check();
    check(ats_out == '0, "o_ats in reset");
    check(rsp == '0, "response in reset");
    check(ecc_rep.corr == '0 && ecc_rep.uncorr == '0, "ECC report in reset");
    check(!evt_discard, "discard event in reset");
  endfunction

  function automatic void flush();
    foreach (ring[i]) ring[i] = empty_slot();
    foreach (step_at[i]) step_at[i] = 1'b0;
    cmd_busy = 1'b0;
    cmd_release = 1'b1;
  endfunction

  function automatic void reset_step();
    if (reset_left > 0) begin
      if (rst_n) flush();
      rst_n = 1'b0;
      init_busy = 1'b0;
      init_idx = '0;
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        init_busy = 1'b1;
        a_now = '0;
        window_set = 1'b0;
        load_prev = 1'b0;
        model_init();
      end
    end else if (init_busy) begin
      init_step(INIT_ROWS);
    end
  endfunction

  // DRIVER
  // Inputs change on the falling edge. An op dispatched in cycle d shows at
  // the linearization stage in cycle d + 2, at the filter output in d + 16,
  // at the action output in d + 27, and its outcome is read in d + 29.
  always @(negedge clk) begin
    slot_t s;
    slot_t at_lin;
    slot_t at_flt;
    slot_t at_act;
    bit window;
    bit running;

    running = rst_n && (reset_left == 0);
    if (running) monitor();
    else if (cyc > 0) quiet_check();
    reset_step();

    if (cmd_release) begin
      cmd = '0;
      cmd_release = 1'b0;
    end

    at_lin = ring[(cyc+RING-LIN_DELAY)%RING];
    at_flt = ring[(cyc+RING-FLT_DELAY)%RING];
    at_act = ring[(cyc+RING-ACT_DELAY)%RING];
    op_lin = at_lin.valid ? at_lin.op : '0;
    op_flt = at_flt.valid ? at_flt.op : '0;
    flt_in = at_flt.valid ? at_flt.flt : '0;
    op_act = at_act.valid ? at_act.op : '0;
    act_pass = at_act.valid && at_act.act_pass;
    ptp_step = step_at[(cyc+RING-LIN_DELAY)%RING];

    // The window of this dispatch cycle
    step_at[cyc%RING] = rst_n && step_next;
    if (rst_n && (step_next || load_prev)) begin
      window_set  = 1'b1;
      window_base = a_now;
      count(step_next ? "window opened by a step" : "window opened by a load");
    end
    step_next = 1'b0;
    window = window_set && ((a_now - window_base) < WINDOW);
    if (window_set && !window) window_set = 1'b0;

    s = empty_slot();
    if (rst_n && !init_busy) s = pend;
    pend = empty_slot();
    if (s.set_cmd) cmd = s.cmd;
    if (s.valid) model_op(s, window);
    ring[cyc%RING] = s;

    // The time of the next cycle. A new increment waits while the unit was
    // busy in the cycle before, as the host interface holds ATS_INC behind
    // its register of the busy flag.
    if (!ats_busy_q) ats_inc = inc_next;
    ats_busy_q = ats_busy;
    ats_load = rst_n && load_next;
    ats_load_value = load_value_next;
    load_prev = ats_load;
    load_next = 1'b0;
    a_hist[cyc%HIST] = a_now;
    if (rst_n) a_now = ats_load ? ats_load_value : a_now + ats_time_t'(ats_inc);

    count_cycle();
  end

  // STIMULUS HELPERS
  // Fields that the unit must not use get random values
  function automatic void scramble(ref slot_t s);
    s.op.port = $urandom_range(NUM_PORTS - 1);
    s.op.pcp = $urandom_range(7);
    s.op.dei = $urandom_range(1);
    s.op.seq_valid = $urandom_range(1);
    s.op.seq_num = $urandom;
    s.op.local_ns = {$urandom, $urandom};
    s.op.time_ns = s.op.local_ns - 64'(8192);
    s.op.in_range = 1'b1;
    s.flt.filter_valid = $urandom_range(1);
    s.flt.filter_id = $urandom;
    s.flt.gate_valid = $urandom_range(1);
    s.flt.gate_id = $urandom;
    s.flt.meter_valid = $urandom_range(1);
    s.flt.meter_id = $urandom;
    if (s.op.kind != OP_DESC) begin
      s.op.length = 0;
      s.flt.ats_valid = $urandom_range(1);
      s.flt.ats_id = $urandom;
    end else begin
      s.op.index = $urandom;
    end
  endfunction

  // The unit takes the row of a host command from the command bus, and the
  // command's op carries index 0
  function automatic void op_fields(ref slot_t s, input int unsigned index);
    scramble(s);
    s.op.index = (s.op.kind == OP_HOST) ? 0 : index;
  endfunction

  `include "tb_unit_driver.svh"
  `include "tb_unit_ops.svh"

  // A descriptor of n octets on scheduler id, age ns old at its dispatch
  function automatic slot_t frame_slot(int unsigned id, int unsigned n, int age, bit pass);
    slot_t s;
    s = empty_slot();
    s.valid = 1'b1;
    s.op.valid = 1'b1;
    s.op.kind = OP_DESC;
    scramble(s);
    s.op.length = n;
    s.op.time_ns = s.op.local_ns - 64'(signed'(age));
    s.op.in_range = (age >= -1024) && (age <= 8192);
    s.flt.ats_valid = 1'b1;
    s.flt.ats_id = id;
    s.act_pass = pass;
    return s;
  endfunction

  task automatic frame(int unsigned id, int unsigned n, int age = 0, bit pass = 1'b1);
    issue(frame_slot(id, n, age, pass));
  endtask

  function automatic ats_cfg_t make_cfg(bit enable, int unsigned group, longint unsigned p,
                                        int unsigned cbs);
    ats_cfg_t cfg;
    cfg.enable = enable;
    cfg.group_id = group;
    cfg.byte_time = p;
    cfg.cbs = cbs;
    return cfg;
  endfunction

  task automatic write_cfg(int unsigned id, ats_cfg_t cfg);
    start_cmd(CMD_WRITE, TBL_ATS_CFG, id, DATA_W'(cfg));
  endtask

  task automatic write_gcfg(int unsigned g, int unsigned max_residence);
    ats_group_cfg_t gcfg;
    gcfg.max_residence = max_residence;
    start_cmd(CMD_WRITE, TBL_ATS_GRP_CFG, g, DATA_W'(gcfg));
  endtask

  task automatic inject_cmd(logic [1:0] bits, cmd_op_e op, table_e tbl, int unsigned index,
                            logic [DATA_W-1:0] wdata = '0);
    inject_bits = bits;
    start_cmd(op, tbl, index, wdata);
    inject_bits = 2'b00;
    wait_cmd();
  endtask

  // Strobe the step so that the window opens in the next dispatch cycle
  task automatic ptp_step_now();
    step_next = 1'b1;
  endtask

  task automatic load_time(ats_time_t value);
    load_next = 1'b1;
    load_value_next = value;
  endtask

  task automatic reset_unit(int unsigned cycles);
    reset_left = cycles + 1;
    next();
    wait (rst_n && !init_busy);
  endtask

  // Octet time at a rate in Mb/s, rounded up
  function automatic longint unsigned byte_time(longint unsigned mbps);
    return (longint'(8_000) * (longint'(1) << 20) + mbps - 1) / mbps;
  endfunction

  // Schedulers 0 to 7 in groups 0 to 3 with a spread of rates and bursts
  task automatic setup_default();
    longint unsigned rates[4] = '{40_000, 1_000, 100, 10};
    int unsigned bursts[4] = '{1500, 3000, 0, 64};
    for (int unsigned g = 0; g < USED_GROUPS; g++) write_gcfg(g, (g == 0) ? 0 : 20_000 * g);
    for (int unsigned id = 0; id < USED_SCHEDS; id++) begin
      write_cfg(id, make_cfg(1'b1, id % USED_GROUPS, byte_time(rates[id%4]), bursts[(id/4)%4]));
    end
    wait_cmd();
  endtask

  // TESTS
  task automatic test_step();
    setup_default();
    for (int k = 0; k < 40; k++) begin
      frame(1 + k % 3, 64 + 100 * k, k * 37 - 500);
      idle($urandom_range(40));
    end
    for (int k = 0; k < 20; k++) begin
      frame(5, 1500, 0);
      idle(200);
    end
    frame(4, 16383, 8192);
    frame(4, 1, -1024);
    required = '{"pass held back", "pass at arrival"};
  endtask

  task automatic test_back_to_back();
    setup_default();
    // One scheduler in consecutive cycles
    repeat (30) frame(1, 64 + $urandom_range(1400), $urandom_range(2000));
    idle(50);
    // Schedulers of one group in consecutive cycles
    for (int k = 0; k < 40; k++) frame((k % 2) ? 1 : 5, 200 + k, 0);
    idle(50);
    for (int k = 0; k < 60; k++) begin
      frame($urandom_range(USED_SCHEDS - 1), 64 + $urandom_range(1454), $urandom_range(4000),
            $urandom_range(4) != 0);
      if ($urandom_range(5) == 0) idle($urandom_range(4));
    end
    required = '{"pass held back"};
  endtask

  task automatic test_residence();
    setup_default();
    write_gcfg(1, 0);
    write_gcfg(2, 5);
    write_cfg(1, make_cfg(1'b1, 1, byte_time(10), 0));
    write_cfg(2, make_cfg(1'b1, 2, byte_time(1_000), 1500));
    wait_cmd();
    repeat (6) frame(1, 1000, 0);
    repeat (20) frame(2, 1500, 0);
    idle(10);
    write_gcfg(2, 32'hffff_ffff);
    wait_cmd();
    repeat (20) frame(2, 1500, 0);
    required = '{"residence drop"};
  endtask

  task automatic test_enable_and_pass();
    setup_default();
    write_cfg(3, make_cfg(1'b0, 3, 0, 0));
    wait_cmd();
    frame(3, 100);
    frame(2, 100, 0, 1'b0);
    frame(2, 100);
    issue(frame_slot(SCHEDS - 1, 100, 0, 1'b1));
    begin
      slot_t s;
      s = frame_slot(0, 100, 0, 1'b1);
      s.flt.ats_valid = 1'b0;
      issue(s);
      s = frame_slot(0, 100, 0, 1'b1);
      s.flt.ats_id = SCHEDS;
      issue(s);
    end
    required = '{
        "frame on a disabled scheduler",
        "frame dropped before ATS",
        "frame without a scheduler"
    };
  endtask

  task automatic test_host_cmds();
    setup_default();
    for (int unsigned id = 0; id < USED_SCHEDS; id++) begin
      host_cmd(CMD_READ, TBL_ATS_CFG, id);
      host_cmd(CMD_READ, TBL_ATS_ST, id);
    end
    for (int unsigned g = 0; g < USED_GROUPS; g++) begin
      host_cmd(CMD_READ, TBL_ATS_GRP_CFG, g);
      host_cmd(CMD_READ, TBL_ATS_GRP_ST, g);
    end
    // Commands ordered with frames on the same rows
    for (int k = 0; k < 30; k++) begin
      frame(1, 1500, 0);
      case (k % 6)
        0: start_cmd(CMD_READ, TBL_ATS_ST, 1);
        1: start_cmd(CMD_READ, TBL_ATS_GRP_ST, 1);
        2: start_cmd(CMD_RESET, TBL_ATS_ST, 1);
        3: start_cmd(CMD_RESET, TBL_ATS_GRP_ST, 1);
        4: write_cfg(1, make_cfg(1'b1, 1 + k % 2, byte_time(100 * (k + 1)), 1500 * k));
        default: write_gcfg(1, 1000 * k);
      endcase
      frame(1, 700, 0);
      frame(5, 700, 0);
    end
    wait_cmd();
  endtask

  task automatic test_cmd_errors();
    inject_bits = 2'b00;
    host_cmd(CMD_WRITE, TBL_ATS_ST, 0);
    host_cmd(CMD_CLEAR, TBL_ATS_CFG, 0);
    host_cmd(CMD_RESET, TBL_ATS_GRP_CFG, 0);
    host_cmd(CMD_READ_CLEAR, TBL_ATS_GRP_ST, 0);
    host_cmd(CMD_READ, TBL_ATS_CFG, SCHEDS);
    host_cmd(CMD_READ, TBL_ATS_ST, SCHEDS);
    host_cmd(CMD_READ, TBL_ATS_GRP_CFG, GROUPS);
    host_cmd(CMD_RESET, TBL_ATS_GRP_ST, GROUPS);
    host_cmd(CMD_WRITE, TBL_ATS_CFG, 0, DATA_W'(make_cfg(1'b0, GROUPS, 0, 0)));
    host_cmd(CMD_WRITE, TBL_ATS_CFG, 0, DATA_W'(make_cfg(1'b1, 0, ATS_BYTE_TIME_MIN - 1, 0)));
    host_cmd(CMD_WRITE, TBL_ATS_CFG, 0, DATA_W'(make_cfg(1'b1, 0, ATS_BYTE_TIME_MAX + 1, 0)));
    host_cmd(CMD_WRITE, TBL_ATS_CFG, 0, DATA_W'(make_cfg(1'b1, 0, ATS_BYTE_TIME_MIN, BURST_MAX + 1
             )));
    host_cmd(CMD_WRITE, TBL_ATS_CFG, 0, DATA_W'(make_cfg(1'b1, 0, ATS_BYTE_TIME_MAX, BURST_MAX)));
    host_cmd(CMD_WRITE, TBL_ATS_CFG, 1, DATA_W'(make_cfg(1'b0, 1, '1, '1)));
    host_cmd(CMD_READ, TBL_ATS_CFG, 0);
    host_cmd(CMD_READ, TBL_ATS_CFG, 1);
    frame(0, 16383);
    frame(0, 16383);
    // Commands on other tables are not answered here
    host_cmd(CMD_READ, TBL_SEQ_ST, 0);
    host_cmd(CMD_READ, TBL_METER_CFG, 0);
    required = '{
        "command refused CERR_OP",
        "command refused CERR_INDEX",
        "command refused CERR_RANGE"
    };
  endtask

  // The sweep raises the stored times to the floors, so a read gives the
  // same value whether or not the sweep came
  task automatic test_sweep();
    setup_default();
    for (int k = 0; k < 6; k++) frame(k, 1500, 0);
    // Rows at their floors fall below the later floors
    host_cmd(CMD_RESET, TBL_ATS_ST, 6);
    host_cmd(CMD_RESET, TBL_ATS_ST, 7);
    inc_next = ATS_INC_MAX;
    idle(300);
    for (int unsigned r = 0; r < USED_SCHEDS + 2; r++) begin
      sweep(r);
      frame(r % USED_SCHEDS, 500, 0);
      if (r % 3 == 0) host_cmd(CMD_READ, TBL_ATS_ST, r % USED_SCHEDS);
    end
    wait_cmd();
    idle(2000);
    for (int unsigned r = 0; r < USED_SCHEDS; r++) begin
      sweep(r);
      sweep(r);
      host_cmd(CMD_READ, TBL_ATS_ST, r);
      if (r < USED_GROUPS) host_cmd(CMD_READ, TBL_ATS_GRP_ST, r);
    end
    inc_next = ATS_INC_RESET;
    required = '{"visit raises a scheduler", "visit raises a group"};
  endtask

  // ATS time, increments, loads and the step window
  task automatic test_ats_time();
    setup_default();
    inc_next = ATS_INC_MIN;
    idle(20);
    inc_next = ATS_INC_MAX;
    idle(20);
    inc_next = ATS_INC_RESET;
    // A new increment in every cycle fills the queue of the late copy, and
    // the busy flag then holds the rest back
    for (int k = 0; k < 8; k++) begin
      inc_next = (k % 2 == 0) ? ATS_INC_MIN : ATS_INC_MAX;
      next();
    end
    inc_next = ATS_INC_RESET;
    idle(40);
    // Frames in and out of the window after a step
    ptp_step_now();
    for (int k = 0; k < 900; k++) begin
      if (k % 40 == 0) frame(k % USED_SCHEDS, 64, 5000);
      else next();
    end
    ptp_step_now();
    frame(2, 64, 8000);
    frame(2, 64, -1000);
    idle(100);
    load_time(a_now + (ats_time_t'(1) << 40));
    next();
    frame(3, 64, 7000);
    idle(3);
    frame(3, 64, 7000);
    host_cmd(CMD_RESET, TBL_ATS_ST, 3);
    host_cmd(CMD_RESET, TBL_ATS_GRP_ST, 3);
    idle(800);
    frame(3, 64, 7000);
    // A load with the top bit and a wrap of the low 52 bits of the ns
    load_time({8'h80, 64'hffff_ffff_fff0_0000});
    next();
    for (int k = 0; k < USED_GROUPS; k++) host_cmd(CMD_RESET, TBL_ATS_GRP_ST, k);
    for (int k = 0; k < USED_SCHEDS; k++) host_cmd(CMD_RESET, TBL_ATS_ST, k);
    for (int k = 0; k < 20; k++) frame(k % USED_SCHEDS, 64 + k, k * 100);
    // Steps and loads in consecutive cycles
    ptp_step_now();
    next();
    ptp_step_now();
    load_time(a_now + 1);
    next();
    frame(1, 64, 100);
    idle(2);
    required = '{"frame in the step window", "window opened by a step", "window opened by a load"};
  endtask

  // Errors injected by commands: configuration rows on a write, state rows
  // on a reset. The op that next reads a row finds the error.
  task automatic test_ecc_inject();
    setup_default();
    // Scheduler configuration
    inject_cmd(2'b01, CMD_WRITE, TBL_ATS_CFG, 1, DATA_W'(make_cfg(1'b1, 1, byte_time(100), 1500)));
    frame(1, 100);
    idle(5);
    host_cmd(CMD_READ, TBL_ATS_CFG, 1);
    inject_cmd(2'b11, CMD_WRITE, TBL_ATS_CFG, 1, DATA_W'(make_cfg(1'b1, 1, byte_time(100), 1500)));
    frame(1, 100);
    frame(1, 100, 0, 1'b0);
    host_cmd(CMD_READ, TBL_ATS_CFG, 1);
    write_cfg(1, make_cfg(1'b1, 1, byte_time(100), 1500));
    wait_cmd();
    frame(1, 100);
    // Group configuration
    inject_cmd(2'b10, CMD_WRITE, TBL_ATS_GRP_CFG, 2, DATA_W'(32'd50_000));
    frame(2, 100);
    idle(5);
    inject_cmd(2'b11, CMD_WRITE, TBL_ATS_GRP_CFG, 2, DATA_W'(32'd50_000));
    frame(2, 100);
    idle(5);
    frame(6, 100);
    host_cmd(CMD_READ, TBL_ATS_GRP_CFG, 2);
    write_gcfg(2, 50_000);
    wait_cmd();
    // State rows
    inject_cmd(2'b01, CMD_RESET, TBL_ATS_ST, 3);
    idle(10);
    frame(3, 100);
    inject_cmd(2'b11, CMD_RESET, TBL_ATS_ST, 3);
    idle(10);
    frame(3, 100);
    idle(5);
    frame(3, 100);
    inject_cmd(2'b11, CMD_RESET, TBL_ATS_GRP_ST, 0);
    idle(10);
    frame(4, 100);
    frame(0, 100);
    inject_cmd(2'b11, CMD_RESET, TBL_ATS_ST, 5);
    idle(10);
    host_cmd(CMD_READ, TBL_ATS_ST, 5);
    inject_cmd(2'b11, CMD_RESET, TBL_ATS_GRP_ST, 1);
    idle(10);
    sweep(1);
    idle(10);
    host_cmd(CMD_READ, TBL_ATS_GRP_ST, 1);
    inject_cmd(2'b10, CMD_RESET, TBL_ATS_GRP_ST, 3);
    idle(10);
    host_cmd(CMD_RESET, TBL_ATS_GRP_ST, 3);
    frame(7, 100);
    // A frame dropped before ATS and a disabled scheduler use no state row
    inject_cmd(2'b11, CMD_RESET, TBL_ATS_ST, 6);
    frame(6, 100, 0, 1'b0);
    write_cfg(6, make_cfg(1'b0, 2, 0, 0));
    wait_cmd();
    frame(6, 100);
    idle(10);
    host_cmd(CMD_READ, TBL_ATS_ST, 6);
    // A reset that finds a lost row
    inject_cmd(2'b11, CMD_RESET, TBL_ATS_ST, 2);
    idle(10);
    host_cmd(CMD_RESET, TBL_ATS_ST, 2);
    frame(2, 100);
    inject_cmd(2'b11, CMD_RESET, TBL_ATS_GRP_ST, 2);
    idle(10);
    host_cmd(CMD_RESET, TBL_ATS_GRP_ST, 2);
    frame(2, 100);
    required = '{
        "lost scheduler row rewritten",
        "lost group row rewritten",
        "lost row reset by the host",
        "frame on a lost configuration row",
        "frame dropped for a lost row"
    };
  endtask

  // Injected state rows taken by ops close behind the reset that wrote them
  task automatic test_ecc_forward();
    setup_default();
    for (int gap = 0; gap < 6; gap++) begin
      for (int k = 0; k < 4; k++) begin
        inject_bits = (k % 2) ? 2'b11 : 2'b01;
        start_cmd(CMD_RESET, (k < 2) ? TBL_ATS_ST : TBL_ATS_GRP_ST, 1);
        inject_bits = 2'b00;
        idle(gap);
        frame(1, 300);
        frame(1, 300);
        frame(5, 300);
        wait_cmd();
        idle(5);
      end
    end
  endtask

  // Scrub ops read every ATS row of their index and correct it
  task automatic test_scrub();
    setup_default();
    inject_cmd(2'b01, CMD_WRITE, TBL_ATS_CFG, 2, DATA_W'(make_cfg(1'b1, 2, byte_time(100), 100)));
    inject_cmd(2'b10, CMD_WRITE, TBL_ATS_GRP_CFG, 2, DATA_W'(32'd70_000));
    inject_cmd(2'b01, CMD_RESET, TBL_ATS_ST, 2);
    inject_cmd(2'b11, CMD_RESET, TBL_ATS_GRP_ST, 2);
    idle(10);
    scrub(2);
    idle(SETTLE);
    scrub(2);
    idle(SETTLE);
    frame(2, 500);
    frame(6, 500);
    inject_cmd(2'b11, CMD_WRITE, TBL_ATS_CFG, 7, DATA_W'(make_cfg(1'b1, 3, byte_time(100), 100)));
    scrub(7);
    idle(SETTLE);
    scrub(7);
    idle(SETTLE);
    write_cfg(7, make_cfg(1'b1, 3, byte_time(100), 100));
    wait_cmd();
    for (int unsigned r = 0; r < USED_SCHEDS + 3; r++) scrub(r);
    idle(SETTLE);
    // A host write between a scrub read and its write-back wins
    inject_cmd(2'b01, CMD_WRITE, TBL_ATS_CFG, 4, DATA_W'(make_cfg(1'b1, 0, byte_time(100), 100)));
    scrub(4);
    write_cfg(4, make_cfg(1'b1, 0, byte_time(200), 200));
    wait_cmd();
    idle(SETTLE);
    frame(4, 100);
    host_cmd(CMD_READ, TBL_ATS_CFG, 4);
  endtask

  // Random ops on clean rows
  task automatic random_cmd();
    int unsigned pick;
    pick = $urandom_range(9);
    case (pick)
      0:
      write_cfg($urandom_range(USED_SCHEDS - 1), make_cfg(
                $urandom_range(
                    5
                ) != 0,
                $urandom_range(
                    USED_GROUPS - 1
                ),
                byte_time(
                    10 * (1 + $urandom_range(4000))
                ),
                $urandom_range(
                    3
                ) == 0 ? $urandom_range(
                    BURST_MAX
                ) : $urandom_range(
                    20_000)
                ));
      1:
      write_gcfg($urandom_range(USED_GROUPS - 1), $urandom_range(3
                 ) == 0 ? $urandom : $urandom_range(200_000));
      2: start_cmd(CMD_RESET, TBL_ATS_ST, $urandom_range(USED_SCHEDS - 1));
      3: start_cmd(CMD_RESET, TBL_ATS_GRP_ST, $urandom_range(USED_GROUPS - 1));
      4, 5: start_cmd(CMD_READ, TBL_ATS_ST, $urandom_range(USED_SCHEDS - 1));
      6: start_cmd(CMD_READ, TBL_ATS_GRP_ST, $urandom_range(USED_GROUPS - 1));
      7: start_cmd(CMD_READ, TBL_ATS_CFG, $urandom_range(USED_SCHEDS - 1));
      8: start_cmd(CMD_READ, TBL_ATS_GRP_CFG, $urandom_range(USED_GROUPS - 1));
      default:
      start_cmd(CMD_WRITE, TBL_ATS_CFG, $urandom_range(USED_SCHEDS), {$urandom, $urandom, $urandom
                });
    endcase
  endtask

  task automatic test_random();
    setup_default();
    for (int n = 0; n < 6000; n++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 70) begin
        int age;
        age = ($urandom_range(9) == 0) ? 20_000 : $urandom_range(9216) - 1024;
        frame($urandom_range(USED_SCHEDS - 1), 1 + $urandom_range(2000), age, $urandom_range(5
              ) != 0);
      end else if (pick < 76) sweep($urandom_range(USED_SCHEDS + 1));
      else if (pick < 80) scrub($urandom_range(USED_SCHEDS + 1));
      else if (pick < 90) begin
        if (cmd_busy) next();
        else random_cmd();
      end else if (pick < 91 && $urandom_range(9) == 0) ptp_step_now();
      else if (pick < 92) inc_next = ATS_INC_MIN + $urandom_range(ATS_INC_MAX - ATS_INC_MIN);
      else next();
    end
    required = '{
        "pass held back",
        "pass at arrival",
        "residence drop",
        "frame in the step window",
        "frame dropped before ATS",
        "visit raises a group"
    };
  endtask

  // FINISH
  // Final reads of every row once no op is in flight
  task automatic final_reads();
    wait_cmd();
    idle(SETTLE);
    for (int unsigned id = 0; id < USED_SCHEDS; id++) begin
      host_cmd(CMD_READ, TBL_ATS_ST, id);
      host_cmd(CMD_READ, TBL_ATS_CFG, id);
    end
    for (int unsigned g = 0; g < USED_GROUPS; g++) begin
      host_cmd(CMD_READ, TBL_ATS_GRP_ST, g);
      host_cmd(CMD_READ, TBL_ATS_GRP_CFG, g);
    end
    host_cmd(CMD_READ, TBL_ATS_ST, SCHEDS - 1);
    host_cmd(CMD_READ, TBL_ATS_GRP_ST, GROUPS - 1);
    wait_cmd();
    idle(OUT_DELAY + 8);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    model_init();
    checks = 0;
    errors = 0;
    cyc = 0;
    pend = empty_slot();
    foreach (ring[i]) ring[i] = empty_slot();
    foreach (step_at[i]) step_at[i] = 1'b0;
    cmd_busy = 1'b0;
    cmd_release = 1'b0;
    expect_total = '{0, 0};
    seen_total = '{0, 0};
    inject_bits = 2'b00;
    a_now = '0;
    inc_next = ATS_INC_RESET;
    load_next = 1'b0;
    load_value_next = '0;
    step_next = 1'b0;
    load_prev = 1'b0;
    window_set = 1'b0;
    window_base = '0;
    reset_left = 5;
    rst_n = 1'b0;
    init_busy = 1'b0;
    init_idx = '0;
    op_lin = '0;
    op_flt = '0;
    flt_in = '0;
    op_act = '0;
    act_pass = 1'b0;
    cmd = '0;
    ptp_step = 1'b0;
    ats_inc = ATS_INC_RESET;
    ats_busy_q = 1'b0;
    ats_load = 1'b0;
    ats_load_value = '0;

    wait (rst_n && !init_busy);
    next();

    case (test_name)
      "step": test_step();
      "back_to_back": test_back_to_back();
      "residence": test_residence();
      "enable_and_pass": test_enable_and_pass();
      "host_cmds": test_host_cmds();
      "cmd_errors": test_cmd_errors();
      "sweep": test_sweep();
      "ats_time": test_ats_time();
      "ecc_inject": test_ecc_inject();
      "ecc_forward": test_ecc_forward();
      "scrub": test_scrub();
      "random": test_random();
      default: fail({"unknown test ", test_name});
    endcase

    final_reads();
    check_ecc_counts();
    foreach (required[i]) begin
      check(tally.exists(required[i]), {"case not reached: ", required[i]});
    end
    foreach (tally[name]) $display("OUTCOME %s %0d", name, tally[name]);
    finish();
  end

endmodule
