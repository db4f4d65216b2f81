module tb_hm_envelope;
  import hm_pkg::*;
  import env_ref_pkg::*;

  parameter int unsigned METERS = 16;
  parameter longint unsigned MAX_CYCLES = 600_000;

  localparam int unsigned ENVELOPES = METERS / ENV_RANKS;
  localparam int unsigned JUMP_DELAY = ST_OP;
  localparam int unsigned IN_DELAY = ST_FLT_OUT;
  localparam int unsigned GRP_DELAY = hm_meter_pkg::S_TIME;
  localparam int unsigned CHARGE_DELAY = hm_meter_pkg::S_PRE;
  localparam int unsigned OUT_DELAY = ST_ENV_FIRST + ENV_STAGES;
  localparam int unsigned RELEASE_DELAY = OUT_DELAY + 2;
  localparam int unsigned RING = 64;
  localparam int unsigned RSP_TIMEOUT = 64;
  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned LATCH_LEAD = 40;  // cycles from a forced latch change to its effect
  localparam int unsigned ENV_CFG_W = $bits(env_cfg_t);
  localparam int unsigned MTR_CFG_W = $bits(meter_cfg_t);
  localparam int unsigned CHARGE_W = hm_meter_pkg::CHARGE_W;
  localparam longint unsigned LAG = 64'd1 << REFRESH_LAG_LOG2;
  localparam longint unsigned AHEAD = 64'd1 << RANGE_AHEAD_LOG2;
  localparam longint unsigned WINDOW = 64'd1 << RANGE_BEHIND_LOG2;
  localparam longint unsigned SEC = 64'd1_000_000_000;
  localparam longint unsigned RATE_TOP = 64'd40_000_000_000;

  // One op from its dispatch to its outcome, with what the reference expects
  typedef struct {
    bit                               valid;
    op_t                              op;
    sid_res_t                         sid;
    flt_res_t                         flt;
    bit                               set_cmd;
    cmd_t                             cmd;
    logic [TIME_W-1:0]                jump;
    bit                               window;
    meter_cfg_t [ENV_RANKS-1:0]       grp;
    logic [ENV_RANKS-1:0]             grp_bad;
    bit                               mtr_commit;
    logic [CHARGE_W-1:0]              charge;
    bit                               colored;
    bit                               member;
    bit                               ecc_drop;
    mtr_res_t                         mtr;
    bit                               latch_set;
    int unsigned                      lane;
    bit                               env_cmd;
  } slot_t;

  // CLOCK AND DUT
  logic                                    clk;
  logic                                    rst_n;
  logic                                    init_busy;
  logic       [INDEX_W-1:0]                init_idx;
  logic       [ TIME_W-1:0]                env_jump;
  logic                                    env_window;
  op_t                                     op_in;
  sid_res_t                                sid_in;
  flt_res_t                                flt_in;
  cmd_t                                    cmd;
  meter_cfg_t [ENV_RANKS-1:0]              grp_cfg;
  logic       [ENV_RANKS-1:0]              grp_bad;
  logic                                    mtr_commit;
  logic       [CHARGE_W-1:0]               charge;
  logic                                    colored;
  logic       [ METERS-1:0]                latch;
  logic       [ENV_RANKS-1:0]              latch_set;
  logic       [ENV_RANKS-1:0][METER_W-1:0] latch_meter;
  logic       [ENVELOPES-1:0]              enable;
  logic                                    member;
  mtr_res_t                                mtr_out;
  logic                                    mtr_valid;
  cmd_rsp_t                                rsp;
  ecc_rep_t                                ecc_rep;
  ecc_evt_t                                ecc;

  assign ecc = ecc_rep.last;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hm_envelope #(
      .METERS(METERS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_init_busy  (init_busy),
      .i_init_idx   (init_idx),
      .i_env_jump   (env_jump),
      .i_env_window (env_window),
      .i_op         (op_in),
      .i_sid        (sid_in),
      .i_flt        (flt_in),
      .i_cmd        (cmd),
      .i_grp_cfg    (grp_cfg),
      .i_grp_cfg_bad(grp_bad),
      .i_mtr_commit (mtr_commit),
      .i_charge     (charge),
      .i_colored    (colored),
      .i_latch      (latch),
      .o_latch_set  (latch_set),
      .o_latch_meter(latch_meter),
      .o_enable     (enable),
      .o_member     (member),
      .o_mtr        (mtr_out),
      .o_mtr_valid  (mtr_valid),
      .o_rsp        (rsp),
      .o_ecc        (ecc_rep)
  );

  // STATE
  `include "tb_unit_report.svh"

  int unsigned reset_left;
  int unsigned init_rows;
  logic [1:0] inject_bits;

  // Local time, the sum of the jumps and the step window as hm_ingress
  // keeps them
  longint unsigned now_ns;
  int unsigned tick_ns;
  logic [TIME_W-1:0] jump_now;
  bit window_set;
  logic [TIME_W-1:0] window_base;

  // Reference tables: the meter rows as hm_meter holds them, and the
  // envelope rows with the code bits each was written with
  meter_cfg_t mrow[METERS];
  bit mbad[METERS];
  env_cfg_t ecfg[ENVELOPES];
  logic [1:0] ecfg_flips[ENVELOPES];
  bit en[ENVELOPES];
  env_ref_t st[ENVELOPES];
  logic [1:0] st_flips[ENVELOPES];
  longint last_update[ENVELOPES];

  // Mark-all-red latches as hm_meter would hold them, and their changes
  // scheduled by cycle
  typedef struct {
    int unsigned meter;
    bit value;
  } latch_evt_t;
  bit latch_now[METERS];
  latch_evt_t latch_sched[longint unsigned][$];

  slot_t pend;
  slot_t ring[RING];

  bit cmd_busy;
  bit cmd_release;
  bit rsp_pending;
  cmd_rsp_t rsp_want;
  bit rsp_check_data;
  bit rsp_commit;
  longint unsigned rsp_cyc;
  string rsp_what;
  int unsigned env_commits_in_flight;

  int unsigned tally[string];
  string required[$];
  bit want_report[string];

  function automatic slot_t empty_slot();
    slot_t s;
    s.valid = 1'b0;
    s.op = '0;
    s.sid = '0;
    s.flt = '0;
    s.set_cmd = 1'b0;
    s.cmd = '0;
    s.jump = '0;
    s.window = 1'b0;
    s.grp = '0;
    s.grp_bad = '0;
    s.mtr_commit = 1'b0;
    s.charge = '0;
    s.colored = 1'b0;
    s.member = 1'b0;
    s.ecc_drop = 1'b0;
    s.mtr = '0;
    s.latch_set = 1'b0;
    s.lane = 0;
    s.env_cmd = 1'b0;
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

  // COVER POINTS
  covergroup cg_color with function sample (int unsigned rank, color_e color);
    cp_rank: coverpoint rank {bins rank[] = {[1 : 4]};}
    cp_color: coverpoint color {
      bins green = {COLOR_GREEN}; bins yellow = {COLOR_YELLOW}; bins red = {COLOR_RED};
    }
    x_rank_color: cross cp_rank, cp_color;
  endgroup

  covergroup cg_update with function sample (int unsigned rank, bit c_cap, bit e_cap, bit down,
                                             bit to_excess);
    cp_rank: coverpoint rank {bins rank[] = {[1 : 4]};}
    cp_c_cap: coverpoint c_cap {bins binds = {1};}
    cp_e_cap: coverpoint e_cap {bins binds = {1};}
    cp_to_excess: coverpoint to_excess {bins passed = {1};}
    // Rank 1 passes its committed overflow to E4 through CF0, not down
    cp_down: coverpoint (down ? rank : 0) {bins rank[] = {[2 : 4]};}
    x_rank_c_cap: cross cp_rank, cp_c_cap;
    x_rank_e_cap: cross cp_rank, cp_e_cap;
    x_rank_to_excess: cross cp_rank, cp_to_excess;
  endgroup

  covergroup cg_saturation with function sample (bit d_saturates, bit product_saturates,
                                                 bit cf0_fed, bit e1_lost);
    cp_d: coverpoint d_saturates {bins saturates = {1};}
    cp_product: coverpoint product_saturates {bins saturates = {1};}
    cp_cf0: coverpoint cf0_fed {bins fed = {1};}
    cp_lost: coverpoint e1_lost {bins lost = {1};}
  endgroup

  // Cycles since the last update of the same envelope, up to past the
  // write-back
  covergroup cg_distance with function sample (int unsigned distance);
    cp_distance: coverpoint distance {bins near[] = {[1 : OUT_DELAY - IN_DELAY + 2]};}
  endgroup

  // Outcomes at the ports
  for (genvar k = 0; k < ENV_RANKS; k++) begin : g_cover_lane
    c_latch_set :
    cover property (@(posedge clk) rst_n && latch_set[k]);
  end
  c_green :
  cover property (@(posedge clk) mtr_valid && mtr_out.metered && mtr_out.color == COLOR_GREEN);
  c_yellow :
  cover property (@(posedge clk) mtr_valid && mtr_out.metered && mtr_out.color == COLOR_YELLOW);
  c_red :
  cover property (@(posedge clk) mtr_valid && mtr_out.metered && mtr_out.color == COLOR_RED);
  c_ecc_drop :
  cover property (@(posedge clk) mtr_valid && mtr_out.ecc_err);
  c_refused :
  cover property (@(posedge clk) rsp.valid && rsp.err == CERR_RANGE);

  cg_color cov_color = new();
  cg_update cov_update = new();
  cg_saturation cov_saturation = new();
  cg_distance cov_distance = new();

  // ECC REPORTS
  function automatic string row_key(table_e tbl, int unsigned index);
    return $sformatf("%s %0d", tbl.name(), index);
  endfunction

  `include "tb_unit_ecc.svh"

  // The kind of an injected row is known from the response of the command
  // that wrote it on, because that command still reports the old row
  string inject_key;
  int unsigned inject_next;

  function automatic void note_inject(table_e tbl, int unsigned index, logic [1:0] bits);
    if (bits == 2'b00) return;
    inject_key = row_key(tbl, index);
    inject_next = (bits == 2'b11) ? 2 : 1;
  endfunction

  // A read of a row with flipped code bits must be reported
  function automatic void ecc_use(table_e tbl, int unsigned index, logic [1:0] flips);
    if (flips == 2'b00) return;
    want_report[row_key(tbl, index)] = 1'b1;
  endfunction

  // REFERENCE MODEL
  function automatic void model_init();
    for (int unsigned m = 0; m < METERS; m++) begin
      mrow[m] = '0;
      mbad[m] = 1'b0;
      latch_now[m] = 1'b0;
    end
    for (int unsigned e = 0; e < ENVELOPES; e++) begin
      ecfg[e] = '0;
      ecfg_flips[e] = 2'b00;
      en[e] = 1'b0;
      st[e] = env_ref_pkg::empty('0);
      st_flips[e] = 2'b00;
      last_update[e] = -1000;
    end
    latch_sched.delete();
  endfunction

  function automatic void group_rows(int unsigned e, output meter_cfg_t row[ENV_RANKS],
                                     output bit bad[ENV_RANKS]);
    for (int k = 0; k < ENV_RANKS; k++) begin
      row[k] = mrow[ENV_RANKS*e+k];
      bad[k] = mbad[ENV_RANKS*e+k];
    end
  endfunction

  function automatic bit cfg_lost(int unsigned e);
    bit lost;
    lost = (ecfg_flips[e] == 2'b11);
    for (int k = 0; k < ENV_RANKS; k++) lost |= mbad[ENV_RANKS*e+k];
    return lost;
  endfunction

  // Time of an op on the envelope timeline
  function automatic logic [TIME_W-1:0] env_time(slot_t s);
    if (s.op.kind == OP_DESC && s.op.in_range && !s.window) return s.op.time_ns - s.jump;
    if (s.op.kind == OP_DESC) return s.op.local_ns - s.jump;
    return s.op.time_ns - s.jump;
  endfunction

  function automatic bit latch_at(int unsigned m, longint unsigned c);
    bit value;
    value = latch_now[m];
    for (longint unsigned x = cyc + 1; x <= c; x++) begin
      if (latch_sched.exists(x)) begin
        latch_evt_t due[$];
        due = latch_sched[x];
        foreach (due[i]) if (due[i].meter == m) value = due[i].value;
      end
    end
    return value;
  endfunction

  function automatic void schedule_latch(longint unsigned c, int unsigned m, bit value);
    latch_evt_t evt;
    evt.meter = m;
    evt.value = value;
    latch_sched[c].push_back(evt);
  endfunction

  // A lost state row restarts empty 2^10 ns after the op's dispatch time
  function automatic bit restart_if_lost(int unsigned e, slot_t s);
    if (st_flips[e] == 2'b00) return 1'b0;
    ecc_use(TBL_ENV_ST, e, st_flips[e]);
    if (st_flips[e] != 2'b11) begin
      st_flips[e] = 2'b00;
      return 1'b0;
    end
    st[e] = env_ref_pkg::empty(s.op.local_ns - s.jump + AHEAD);
    st_flips[e] = 2'b00;
    count("lost state row restarted");
    return 1'b1;
  endfunction

  function automatic void note_update(int unsigned e, env_ref_info_t info);
    longint distance;
    distance = longint'(cyc) - last_update[e];
    if (distance >= 1 && distance <= OUT_DELAY - IN_DELAY + 2) begin
      cov_distance.sample(int'(distance));
      count($sformatf("update %0d cycles behind the last", distance));
    end
    last_update[e] = longint'(cyc);
    for (int k = 0; k < ENV_RANKS; k++) begin
      cov_update.sample(ENV_RANKS - k, info.c_cap[k], info.e_cap[k], info.down[k],
                        info.to_excess[k]);
      if (info.c_cap[k]) count($sformatf("CIRmax binds at rank %0d", ENV_RANKS - k));
      if (info.e_cap[k]) count($sformatf("EIRmax binds at rank %0d", ENV_RANKS - k));
      if (info.to_excess[k]) count("coupled overflow to the excess bucket");
      if (info.down[k]) count("committed overflow to the next rank");
    end
    cov_saturation.sample(info.d_saturates, info.product_saturates, info.cf0_fed, info.e1_lost);
    if (info.d_saturates) count("elapsed time saturates");
    if (info.product_saturates && !info.d_saturates) count("product saturates");
    if (info.cf0_fed) count("CF0 feeds E4");
    if (info.e1_lost) count("E1 overflow lost");
  endfunction

  // Time step and refill of envelope e with the rows it has now
  function automatic void update(int unsigned e, logic [TIME_W-1:0] t, bit zero);
    meter_cfg_t row[ENV_RANKS];
    bit bad[ENV_RANKS];
    env_ref_info_t info;
    big_t d;
    group_rows(e, row, bad);
    d = env_ref_pkg::elapsed(st[e], t);
    if (zero) begin
      count("time step with zero elapsed");
      d = 0;
    end
    env_ref_pkg::refill(st[e], ecfg[e], row, d, info);
    note_update(e, info);
    if ($test$plusargs("TRACE")) begin
      $display("REF cyc %0d env %0d t %0d d %0d C %0d %0d %0d %0d E %0d %0d %0d %0d", cyc, e, t, d,
               st[e].c[0], st[e].c[1], st[e].c[2], st[e].c[3], st[e].e[0], st[e].e[1], st[e].e[2],
               st[e].e[3]);
    end
  endfunction

  function automatic void model_desc(ref slot_t s);
    int unsigned m;
    int unsigned e;
    int unsigned k;
    meter_cfg_t row;
    color_e c;
    bit latched;
    if (s.op.malformed || !s.flt.meter_valid || int'(s.flt.meter_id) >= METERS) begin
      count("descriptor on no meter");
      return;
    end
    m = s.flt.meter_id;
    e = m / ENV_RANKS;
    k = m % ENV_RANKS;
    if (!en[e]) begin
      count("descriptor on a standalone meter");
      return;
    end
    s.member = 1'b1;
    row = mrow[m];
    if (restart_if_lost(e, s)) begin
      s.ecc_drop = 1'b1;
      count("descriptor on a lost state row");
      return;
    end
    if (cfg_lost(e)) begin
      ecc_use(TBL_ENV_CFG, e, ecfg_flips[e]);
      s.ecc_drop = 1'b1;
      count("descriptor on a lost configuration row");
      return;
    end
    ecc_use(TBL_ENV_CFG, e, ecfg_flips[e]);
    update(e, env_time(s), 1'b0);
    if (!s.colored) begin
      count("descriptor not colored");
      return;
    end
    latched = latch_at(m, cyc + ST_ENV_FIRST + k);
    c = env_ref_pkg::color(st[e], k, charge_nb(row, s.op.length), row.color_aware && s.op.dei,
                           latched);
    s.mtr.metered = 1'b1;
    s.mtr.color = c;
    s.mtr.drop = (c == COLOR_RED) || (c == COLOR_YELLOW && row.drop_yellow);
    cov_color.sample(ENV_RANKS - k, c);
    count($sformatf("%s at rank %0d", c.name(), ENV_RANKS - k));
    if (latched) count("frame red on the latch");
    if (c == COLOR_RED && !latched && row.mark_red_en) begin
      s.latch_set = 1'b1;
      s.lane = k;
      schedule_latch(cyc + ST_ENV_FIRST + ENV_RANKS + k + 1, m, 1'b1);
      count("red frame sets the latch");
    end
  endfunction

  function automatic bit rate_ok(logic [RATE_W-1:0] rate);
    return rate == '0 || rate >= ENV_RATE_MIN;
  endfunction

  function automatic bit member_ok(meter_cfg_t row, bit bad);
    return !bad && row.mode == MODE_MEF && rate_ok(row.cir) && rate_ok(row.eir);
  endfunction

  function automatic void model_env_cfg(ref slot_t s, inout cmd_rsp_t r);
    int unsigned e;
    env_cfg_t cfg;
    bit on;
    bit refill;
    bit ok;
    meter_cfg_t row[ENV_RANKS];
    bit bad[ENV_RANKS];
    e = s.cmd.index;
    if (s.cmd.op == CMD_READ) begin
      ecc_use(TBL_ENV_CFG, e, ecfg_flips[e]);
      r.rdata[ENV_CFG_W-1:0] = ecfg[e];
      r.rdata[ENV_CFG_W] = en[e];
      rsp_check_data = 1'b1;
      count("envelope row read");
      return;
    end
    cfg = s.cmd.wdata[ENV_CFG_W-1:0];
    on = s.cmd.wdata[ENV_CFG_W];
    refill = s.cmd.wdata[COMMIT_REFILL_BIT];
    group_rows(e, row, bad);
    ok = 1'b1;
    for (int k = 0; k < ENV_RANKS; k++) ok &= member_ok(row[k], bad[k]);
    if (on && !ok) begin
      r.err = CERR_RANGE;
      count("enable refused for a member row");
      return;
    end
    env_commits_in_flight++;
    if (en[e] && on) begin
      void'(restart_if_lost(e, s));
      ecc_use(TBL_ENV_CFG, e, ecfg_flips[e]);
      update(e, env_time(s), cfg_lost(e));
      if (refill) env_ref_pkg::fill(st[e], row, bad);
      count(refill ? "envelope row commit with refill" : "envelope row commit");
    end else if (on) begin
      env_ref_pkg::fill(st[e], row, bad);
      st[e].t_last = env_time(s);
      st_flips[e] = 2'b00;
      last_update[e] = longint'(cyc);
      count("group enabled");
    end else if (en[e]) begin
      count("group disabled");
    end else begin
      count("row installed on a disabled group");
    end
    ecfg[e] = cfg;
    ecfg_flips[e] = s.cmd.inject;
    if ($test$plusargs("TRACE")) $display("REF cyc %0d envelope %0d on %0b row %p", cyc, e, on, cfg);
    note_inject(TBL_ENV_CFG, e, s.cmd.inject);
    en[e] = on;
  endfunction

  function automatic void model_env_st(ref slot_t s, inout cmd_rsp_t r);
    int unsigned e;
    meter_cfg_t row[ENV_RANKS];
    bit bad[ENV_RANKS];
    e = s.cmd.index / 2;
    if (s.cmd.op == CMD_READ) begin
      void'(restart_if_lost(e, s));
      rsp_check_data = 1'b1;
      if (s.cmd.index % 2 == 0) begin
        for (int k = 0; k < ENV_RANKS; k++) begin
          r.rdata[64*k+:64] = 64'(st[e].c[k]);
          r.rdata[64*(ENV_RANKS+k)+:64] = 64'(st[e].e[k]);
        end
      end else begin
        r.rdata[TIME_W-1:0] = st[e].t_last;
      end
      count("envelope state read");
      return;
    end
    group_rows(e, row, bad);
    env_ref_pkg::fill(st[e], row, bad);
    st[e].t_last = env_time(s);
    st_flips[e] = s.cmd.inject;
    note_inject(TBL_ENV_ST, e, s.cmd.inject);
    if (en[e]) last_update[e] = longint'(cyc);
    count("envelope state reset");
  endfunction

  function automatic cmd_err_e env_cmd_error(cmd_t c);
    if (c.tbl == TBL_ENV_CFG) begin
      if (!(c.op inside {CMD_READ, CMD_COMMIT})) return CERR_OP;
      if (int'(c.index) >= ENVELOPES) return CERR_INDEX;
    end else begin
      if (!(c.op inside {CMD_READ, CMD_RESET})) return CERR_OP;
      if (int'(c.index) >= 2 * ENVELOPES) return CERR_INDEX;
    end
    return CERR_NONE;
  endfunction

  function automatic void model_env_cmd(ref slot_t s);
    cmd_rsp_t r;
    r = '0;
    r.valid = 1'b1;
    rsp_check_data = 1'b0;
    r.err = env_cmd_error(s.cmd);
    if (r.err != CERR_NONE) begin
      count($sformatf("command refused %s", r.err.name()));
    end else if (s.cmd.tbl == TBL_ENV_CFG) begin
      model_env_cfg(s, r);
    end else begin
      model_env_st(s, r);
    end
    if (r.err == CERR_RANGE) count("command refused CERR_RANGE");
    rsp_commit = s.cmd.tbl == TBL_ENV_CFG && s.cmd.op == CMD_COMMIT && r.err == CERR_NONE;
    s.env_cmd = 1'b1;
    rsp_pending = 1'b1;
    rsp_want = r;
    rsp_cyc = cyc;
    rsp_what = $sformatf("%s %s %0d", s.cmd.op.name(), s.cmd.tbl.name(), s.cmd.index);
  endfunction

  // A meter commit: hm_meter accepts it by its own ranges and, on a member
  // of an enabled group, only in CIR/EIR mode with rates of 0 or at least
  // 1 kb/s
  function automatic void model_meter_commit(ref slot_t s);
    int unsigned m;
    int unsigned e;
    int unsigned k;
    meter_cfg_t cfg;
    big_t cbs;
    big_t ebs;
    m = s.cmd.index;
    if (m >= METERS) return;
    e = m / ENV_RANKS;
    k = m % ENV_RANKS;
    cfg = s.cmd.wdata[MTR_CFG_W-1:0];
    s.mtr_commit = cfg.cir <= RATE_MAX && cfg.eir <= RATE_MAX && cfg.cbs <= BURST_MAX
        && cfg.ebs <= BURST_MAX && (!en[e] || member_ok(cfg, 1'b0));
    if (!s.mtr_commit) begin
      count("meter commit refused");
      return;
    end
    if (en[e]) begin
      void'(restart_if_lost(e, s));
      ecc_use(TBL_ENV_CFG, e, ecfg_flips[e]);
      update(e, env_time(s), cfg_lost(e));
      cbs = cbs_nb(cfg);
      ebs = ebs_nb(cfg);
      if (s.cmd.wdata[COMMIT_REFILL_BIT]) begin
        st[e].c[k] = cbs;
        st[e].e[k] = ebs;
        count("member commit with refill");
      end else begin
        if (st[e].c[k] > cbs || st[e].e[k] > ebs) count("member commit clamps");
        st[e].c[k] = min_big(st[e].c[k], cbs);
        st[e].e[k] = min_big(st[e].e[k], ebs);
        count("member commit");
      end
    end
    mrow[m] = cfg;
    mbad[m] = (s.cmd.inject == 2'b11);
    if ($test$plusargs("TRACE")) $display("REF cyc %0d meter %0d row %p", cyc, m, cfg);
  endfunction

  // A scrub corrects both envelope rows of its index and restarts a lost
  // state row; a lost configuration row stays lost
  function automatic void model_scrub(ref slot_t s);
    int unsigned e;
    e = s.op.index;
    if (e >= ENVELOPES) return;
    ecc_use(TBL_ENV_CFG, e, ecfg_flips[e]);
    if (ecfg_flips[e] != 2'b11) ecfg_flips[e] = 2'b00;
    if (restart_if_lost(e, s)) count("scrub restarts a lost state row");
  endfunction

  function automatic void model_op(ref slot_t s);
    int unsigned e;
    // The group rows that hm_meter hands over at its time stage
    e = 0;
    case (s.op.kind)
      OP_DESC: if (s.flt.meter_valid && int'(s.flt.meter_id) < METERS) e = s.flt.meter_id / ENV_RANKS;
      OP_HOST:
      if (s.cmd.tbl == TBL_METER_CFG || s.cmd.tbl == TBL_METER_ST) e = s.cmd.index / ENV_RANKS;
      else if (s.cmd.tbl == TBL_ENV_CFG) e = s.cmd.index;
      else if (s.cmd.tbl == TBL_ENV_ST) e = s.cmd.index / 2;
      default: e = s.op.index / ENV_RANKS;
    endcase
    if (e < ENVELOPES) begin
      for (int k = 0; k < ENV_RANKS; k++) begin
        s.grp[k] = mrow[ENV_RANKS*e+k];
        s.grp_bad[k] = mbad[ENV_RANKS*e+k];
        if (s.grp_bad[k]) s.grp[k] = {$urandom, $urandom, $urandom, $urandom, $urandom};
      end
    end
    if (s.op.kind == OP_DESC && s.flt.meter_valid && int'(s.flt.meter_id) < METERS) begin
      s.charge = CHARGE_W'(charge_nb(mrow[s.flt.meter_id], s.op.length));
    end

    case (s.op.kind)
      OP_DESC: model_desc(s);
      OP_SCRUB: model_scrub(s);
      OP_HOST: begin
        if (s.cmd.tbl inside {TBL_ENV_CFG, TBL_ENV_ST}) model_env_cmd(s);
        else if (s.cmd.tbl == TBL_METER_CFG && s.cmd.op == CMD_COMMIT) model_meter_commit(s);
      end
      default: ;
    endcase
  endfunction

  // MONITOR
  function automatic string mtr_text(mtr_res_t r);
    return $sformatf("metered %0b %s drop %0b ecc %0b", r.metered, r.color.name(), r.drop, r.ecc_err);
  endfunction

  function automatic void check_verdict(slot_t done);
    string what;
    bit want_valid;
    want_valid = done.valid && done.member;
    check(mtr_valid == want_valid, $sformatf(
          "op %s dispatched in cycle %0d: o_mtr_valid %0b, expected %0b",
          done.op.kind.name(),
          cyc - OUT_DELAY,
          mtr_valid,
          want_valid
          ));
    if (!want_valid || !mtr_valid) return;
    what = $sformatf("meter %0d len %0d dispatched in cycle %0d", done.flt.meter_id,
                     done.op.length, cyc - OUT_DELAY);
    if (done.ecc_drop) begin
      check(mtr_out.ecc_err, {what, ": ecc_err clear on a lost row"});
      return;
    end
    check(!mtr_out.ecc_err, {what, ": ecc_err set"});
    check(mtr_out.metered == done.mtr.metered && mtr_out.drop == done.mtr.drop
          && (!done.mtr.metered || mtr_out.color == done.mtr.color), $sformatf(
          "%s: o_mtr %s, expected %s", what, mtr_text(mtr_out), mtr_text(done.mtr)));
  endfunction

  function automatic void check_latch_sets();
    for (int k = 0; k < ENV_RANKS; k++) begin
      slot_t s;
      bit want;
      s = ring[(cyc+RING-(ST_ENV_FIRST+ENV_RANKS+k))%RING];
      want = s.valid && s.latch_set && s.lane == k;
      check(latch_set[k] == want, $sformatf("o_latch_set[%0d] %0b, expected %0b", k, latch_set[k],
                                            want));
      if (want && latch_set[k]) begin
        check(latch_meter[k] == s.flt.meter_id, $sformatf(
              "o_latch_meter[%0d] %0d, expected %0d", k, latch_meter[k], s.flt.meter_id));
      end
    end
  endfunction

  function automatic void check_response();
    if (rsp.valid) begin
      check(rsp_pending, "response with no envelope command in flight");
      if (rsp_pending) begin
        check(rsp.err == rsp_want.err && (!rsp_check_data || rsp.rdata == rsp_want.rdata),
              $sformatf(
              "%s: response err %s rdata %h, expected %s %h",
              rsp_what,
              rsp.err.name(),
              rsp.rdata,
              rsp_want.err.name(),
              rsp_want.rdata
              ));
        release_cmd();
      end
    end else if (rsp_pending && cyc > rsp_cyc + RSP_TIMEOUT) begin
      fail({rsp_what, ": no response"});
      release_cmd();
    end
  endfunction

  function automatic void release_cmd();
    if (rsp_pending && rsp_commit) env_commits_in_flight--;
    if (inject_key != "") inject_kind[inject_key] = inject_next;
    inject_key = "";
    rsp_pending = 1'b0;
    cmd_busy = 1'b0;
    cmd_release = 1'b1;
  endfunction

  function automatic void monitor();
    slot_t done;
    slot_t at_grp;
    done = ring[(cyc+RING-OUT_DELAY)%RING];
    check_verdict(done);
    check_latch_sets();
    at_grp = ring[(cyc+RING-GRP_DELAY)%RING];
    if (at_grp.valid && at_grp.op.kind == OP_DESC) begin
      check(member == at_grp.member, $sformatf(
            "o_member %0b, expected %0b, meter %0d", member, at_grp.member, at_grp.flt.meter_id));
    end
    check_response();
    done = ring[(cyc+RING-RELEASE_DELAY)%RING];
    if (done.valid && done.op.kind == OP_HOST && !done.env_cmd) begin
      cmd_busy = 1'b0;
      cmd_release = 1'b1;
    end
    if (env_commits_in_flight == 0 && !rsp_pending) begin
      for (int unsigned e = 0; e < ENVELOPES; e++) begin
        check(enable[e] == en[e], $sformatf("o_enable[%0d] %0b, expected %0b", e, enable[e], en[e]));
      end
    end
    if (ecc_rep.corr != '0 || ecc_rep.uncorr != '0) ecc_event();
  endfunction

  function automatic void quiet_check();
    check(!mtr_valid, "o_mtr_valid in reset");
    check(rsp == '0, "response in reset");
    check(ecc_rep.corr == '0 && ecc_rep.uncorr == '0, "ECC report in reset");
    check(latch_set == '0, "latch set in reset");
  endfunction

  function automatic void flush();
    foreach (ring[i]) ring[i] = empty_slot();
    cmd_busy = 1'b0;
    cmd_release = 1'b1;
    rsp_pending = 1'b0;
    env_commits_in_flight = 0;
    inject_key = "";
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
        jump_now = '0;
        window_set = 1'b0;
        model_init();
      end
    end else if (init_busy) begin
      init_step(init_rows);
    end
  endfunction

  // DRIVER
  // Inputs change on the falling edge. An op dispatched in cycle d shows
  // its jump in d + 2, its op in d + 16, its group rows in d + 19, its
  // charge in d + 23, and its verdict is read in d + 32.
  always @(negedge clk) begin
    slot_t s;
    slot_t at_jump;
    slot_t at_in;
    slot_t at_grp;
    slot_t at_charge;
    bit running;

    running = rst_n && (reset_left == 0);
    if (running && !init_busy) monitor();
    else if (!rst_n && cyc > 0) quiet_check();
    reset_step();

    if (cmd_release) begin
      cmd = '0;
      cmd_release = 1'b0;
    end

    // Latch changes of this cycle
    if (latch_sched.exists(cyc)) begin
      latch_evt_t due[$];
      due = latch_sched[cyc];
      foreach (due[i]) latch_now[due[i].meter] = due[i].value;
      latch_sched.delete(cyc);
    end
    for (int unsigned m = 0; m < METERS; m++) latch[m] = latch_now[m];

    at_jump = ring[(cyc+RING-JUMP_DELAY)%RING];
    at_in = ring[(cyc+RING-IN_DELAY)%RING];
    at_grp = ring[(cyc+RING-GRP_DELAY)%RING];
    at_charge = ring[(cyc+RING-CHARGE_DELAY)%RING];
    env_jump = at_jump.valid ? at_jump.jump : {$urandom, $urandom};
    env_window = at_jump.valid ? at_jump.window : 1'($urandom);
    op_in = at_in.valid ? at_in.op : '0;
    sid_in = at_in.valid ? at_in.sid : '0;
    flt_in = at_in.valid ? at_in.flt : '0;
    grp_cfg = at_grp.grp;
    grp_bad = at_grp.grp_bad;
    mtr_commit = at_grp.valid && at_grp.mtr_commit;
    charge = at_charge.valid ? at_charge.charge : '0;
    colored = at_charge.valid && at_charge.colored;

    // The window of this dispatch cycle
    if (window_set && (now_ns - jump_now - window_base) >= WINDOW) window_set = 1'b0;

    // An op queued during reset waits for the first cycle after init
    s = empty_slot();
    if (rst_n && !init_busy) begin
      s = pend;
      pend = empty_slot();
    end
    if (s.set_cmd) cmd = s.cmd;
    if (s.valid) begin
      s.op.local_ns = now_ns;
      if (s.op.kind != OP_DESC) s.op.time_ns = now_ns - LAG;
      else s.op.time_ns = now_ns - s.op.time_ns;  // the age, filled in by the test
      s.jump = jump_now;
      s.window = window_set;
      model_op(s);
    end
    ring[cyc%RING] = s;

    now_ns += tick_ns;
    count_cycle();
  end

  // STIMULUS HELPERS
  function automatic void scramble(ref slot_t s);
    s.op.port = $urandom_range(NUM_PORTS - 1);
    s.op.pcp = $urandom_range(7);
    s.op.seq_valid = $urandom_range(1);
    s.op.seq_num = $urandom;
    s.sid = {$urandom, $urandom};
    s.flt.filter_id = $urandom;
    s.flt.gate_valid = $urandom_range(1);
    s.flt.gate_id = $urandom;
    s.flt.ats_valid = $urandom_range(1);
    s.flt.ats_id = $urandom;
  endfunction

  function automatic void op_fields(ref slot_t s, input int unsigned index);
    scramble(s);
    s.op.in_range = 1'b1;
    s.op.index = index;
    s.flt.meter_valid = $urandom_range(1);
    s.flt.meter_id = $urandom;
    s.flt.filter_valid = s.flt.meter_valid;
  endfunction

  `include "tb_unit_driver.svh"
  `include "tb_unit_ops.svh"

  // A descriptor of n octets on meter m, age ns behind its dispatch; one
  // that is not colored failed the SDU check, was blocked or met a closed
  // gate
  function automatic slot_t frame_slot(int unsigned m, int unsigned n, longint age, bit paint,
                                       bit dei);
    slot_t s;
    s = empty_slot();
    s.valid = 1'b1;
    s.op.valid = 1'b1;
    s.op.kind = OP_DESC;
    scramble(s);
    s.op.length = n;
    s.op.dei = dei;
    s.op.time_ns = age;
    s.op.in_range = (age >= -longint'(AHEAD)) && (age <= longint'(WINDOW));
    s.op.index = $urandom;
    s.flt.filter_valid = 1'b1;
    s.flt.meter_valid = 1'b1;
    s.flt.meter_id = m;
    s.colored = paint;
    if (!paint) begin
      case ($urandom_range(2))
        0: s.flt.sdu_fail = 1'b1;
        1: s.flt.blocked = 1'b1;
        default: ;
      endcase
    end
    return s;
  endfunction

  task automatic frame(int unsigned m, int unsigned n, longint age = 0, bit paint = 1'b1,
                       bit dei = 1'b0);
    issue(frame_slot(m, n, age, paint, dei));
  endtask

  function automatic int unsigned rand_length();
    case ($urandom_range(9))
      0: return 1 + $urandom_range(63);
      1: return 1519 + $urandom_range(16383 - 1519);
      default: return 64 + $urandom_range(1454);
    endcase
  endfunction

  function automatic longint rand_age();
    case ($urandom_range(19))
      0: return longint'(WINDOW) + 1 + $urandom_range(100_000);
      1: return -longint'(AHEAD) - 1 - $urandom_range(100_000);
      default: return longint'($urandom_range(WINDOW + AHEAD)) - longint'(AHEAD);
    endcase
  endfunction

  task automatic random_frame(int unsigned m);
    frame(m, rand_length(), rand_age(), $urandom_range(5) != 0, $urandom_range(3) == 0);
  endtask

  // Rates in bit/s: zero, the ends of the range, or log-uniform between
  function automatic logic [RATE_W-1:0] rand_rate();
    real x;
    case ($urandom_range(9))
      0: return '0;
      1: return ENV_RATE_MIN;
      2: return RATE_MAX;
      default: begin
        x = 1000.0 * (10.0 ** (real'($urandom_range(76_020)) / 10_000.0));
        if (x > 4.0e10) x = 4.0e10;
        return RATE_W'(longint'(x));
      end
    endcase
  endfunction

  function automatic logic [BURST_W-1:0] rand_burst();
    real x;
    case ($urandom_range(9))
      0: return '0;
      1: return BURST_MAX;
      2, 3, 4: return 64 + $urandom_range(4000);
      default: begin
        x = 10.0 ** (real'($urandom_range(72_247)) / 10_000.0);
        return BURST_W'(longint'(x));
      end
    endcase
  endfunction

  function automatic meter_cfg_t member_cfg();
    meter_cfg_t cfg;
    cfg.mode = MODE_MEF;
    cfg.cir = rand_rate();
    cfg.eir = rand_rate();
    cfg.cbs = rand_burst();
    cfg.ebs = rand_burst();
    cfg.coupling = $urandom_range(1);
    cfg.color_aware = ($urandom_range(3) == 0);
    cfg.drop_yellow = ($urandom_range(4) == 0);
    cfg.mark_red_en = ($urandom_range(5) == 0);
    cfg.overhead = ($urandom_range(3) == 0) ? 8'($signed($urandom_range(80)) - 40) : 8'sd0;
    return cfg;
  endfunction

  function automatic meter_cfg_t plain_cfg(longint unsigned cir, int unsigned cbs,
                                           longint unsigned eir, int unsigned ebs, bit coupling);
    meter_cfg_t cfg;
    cfg = '0;
    cfg.mode = MODE_MEF;
    cfg.cir = cir;
    cfg.cbs = cbs;
    cfg.eir = eir;
    cfg.ebs = ebs;
    cfg.coupling = coupling;
    return cfg;
  endfunction

  // Caps: zero, a fraction of a rate so that they bind, or the top
  function automatic env_cfg_t rand_env();
    env_cfg_t cfg;
    cfg.cf0 = $urandom_range(1);
    for (int k = 0; k < ENV_RANKS; k++) begin
      case ($urandom_range(5))
        0: cfg.member[k].cir_max = '0;
        1: cfg.member[k].cir_max = RATE_MAX;
        2: cfg.member[k].cir_max = ENV_RATE_MIN;
        default: cfg.member[k].cir_max = rand_rate();
      endcase
      case ($urandom_range(5))
        0: cfg.member[k].eir_max = '0;
        1: cfg.member[k].eir_max = RATE_MAX;
        2: cfg.member[k].eir_max = ENV_RATE_MIN;
        default: cfg.member[k].eir_max = rand_rate();
      endcase
    end
    return cfg;
  endfunction

  function automatic env_cfg_t open_env(bit cf0);
    env_cfg_t cfg;
    cfg.cf0 = cf0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      cfg.member[k].cir_max = RATE_MAX;
      cfg.member[k].eir_max = RATE_MAX;
    end
    return cfg;
  endfunction

  task automatic meter_commit(int unsigned m, meter_cfg_t cfg, bit refill = 1'b0);
    logic [DATA_W-1:0] data;
    data = '0;
    data[MTR_CFG_W-1:0] = cfg;
    data[COMMIT_REFILL_BIT] = refill;
    start_cmd(CMD_COMMIT, TBL_METER_CFG, m, data);
  endtask

  function automatic logic [DATA_W-1:0] env_data(env_cfg_t cfg, bit on, bit refill);
    logic [DATA_W-1:0] data;
    data = '0;
    data[ENV_CFG_W-1:0] = cfg;
    data[ENV_CFG_W] = on;
    data[COMMIT_REFILL_BIT] = refill;
    return data;
  endfunction

  task automatic env_commit(int unsigned e, env_cfg_t cfg, bit on, bit refill = 1'b0);
    start_cmd(CMD_COMMIT, TBL_ENV_CFG, e, env_data(cfg, on, refill));
  endtask

  task automatic read_state(int unsigned e);
    start_cmd(CMD_READ, TBL_ENV_ST, 2 * e);
    start_cmd(CMD_READ, TBL_ENV_ST, 2 * e + 1);
  endtask

  task automatic inject_cmd(logic [1:0] bits, cmd_op_e op, table_e tbl, int unsigned index,
                            logic [DATA_W-1:0] wdata = '0);
    inject_bits = bits;
    start_cmd(op, tbl, index, wdata);
    inject_bits = 2'b00;
    wait_cmd();
  endtask

  // Random members and caps on group e, then enabled
  task automatic setup_group(int unsigned e, bit refill = 1'b1);
    meter_cfg_t row[ENV_RANKS];
    for (int k = 0; k < ENV_RANKS; k++) begin
      row[k] = member_cfg();
      meter_commit(ENV_RANKS * e + k, row[k], refill);
    end
    env_commit(e, rand_env(), 1'b1, refill);
    wait_cmd();
  endtask

  task automatic setup_all();
    for (int unsigned e = 0; e < ENVELOPES; e++) setup_group(e);
  endtask

  // A PTP step of delta ns: the local time and the jumps move together,
  // and the window opens
  task automatic ptp_step(longint delta);
    now_ns += longint'(delta);
    jump_now += delta;
    window_set = 1'b1;
    window_base = now_ns - jump_now;
    count("PTP step");
  endtask

  // Random ops on every envelope
  task automatic random_op(int unsigned groups);
    int unsigned pick;
    int unsigned e;
    e = $urandom_range(groups - 1);
    pick = $urandom_range(99);
    if (pick < 75) random_frame(ENV_RANKS * e + $urandom_range(ENV_RANKS - 1));
    else if (pick < 78) sweep($urandom_range(METERS - 1));
    else if (pick < 80) scrub($urandom_range(ENVELOPES));
    else if (pick < 90 && !cmd_busy) begin
      case ($urandom_range(7))
        0: meter_commit(ENV_RANKS * e + $urandom_range(ENV_RANKS - 1), member_cfg(),
                        $urandom_range(3) == 0);
        1: env_commit(e, rand_env(), $urandom_range(5) != 0, $urandom_range(3) == 0);
        2: start_cmd(CMD_RESET, TBL_ENV_ST, 2 * e + $urandom_range(1));
        3: start_cmd(CMD_READ, TBL_ENV_CFG, e);
        default: start_cmd(CMD_READ, TBL_ENV_ST, 2 * e + $urandom_range(1));
      endcase
    end else if (pick < 92) tick_ns = 10 + $urandom_range(10_000);
    else if (pick < 93) ptp_step(($urandom_range(1) ? 1 : -1) * longint'($urandom_range(20_000)));
    else next();
    if (tick_ns > 10 && $urandom_range(20) == 0) tick_ns = 10;
  endtask

  // TESTS
  task automatic test_random_rates();
    setup_all();
    for (int n = 0; n < 12_000; n++) random_op(ENVELOPES);
    required = '{
        "COLOR_GREEN at rank 1",
        "COLOR_YELLOW at rank 4",
        "COLOR_RED at rank 2",
        "CIRmax binds at rank 4",
        "EIRmax binds at rank 1",
        "coupled overflow to the excess bucket",
        "committed overflow to the next rank",
        "CF0 feeds E4",
        "envelope state read"
    };
  endtask

  // Ops on one envelope in every cycle, then pairs at every distance
  task automatic test_back_to_back();
    meter_cfg_t row[ENV_RANKS];
    for (int k = 0; k < ENV_RANKS; k++) begin
      row[k] = plain_cfg(64'd100_000_000 * (k + 1), 3000, 64'd50_000_000, 3000, k % 2);
      meter_commit(k, row[k], 1'b1);
    end
    env_commit(0, open_env(1'b1), 1'b1);
    wait_cmd();
    for (int n = 0; n < 400; n++) frame($urandom_range(ENV_RANKS - 1), 64 + $urandom_range(1454));
    idle(OUT_DELAY);
    for (int gap = 1; gap <= OUT_DELAY - IN_DELAY + 2; gap++) begin
      for (int n = 0; n < 6; n++) begin
        frame($urandom_range(ENV_RANKS - 1), 64 + $urandom_range(1454));
        idle(gap - 1);
      end
      frame($urandom_range(ENV_RANKS - 1), 64 + $urandom_range(1454));
      start_cmd(CMD_READ, TBL_ENV_ST, 0);
      idle(gap - 1);
      frame($urandom_range(ENV_RANKS - 1), 64 + $urandom_range(1454));
      wait_cmd();
    end
    // Two envelopes interleaved
    setup_group(1);
    for (int n = 0; n < 300; n++) random_frame($urandom_range(2 * ENV_RANKS - 1));
    required = '{"update 1 cycles behind the last", "update 16 cycles behind the last"};
  endtask

  // A frame on one envelope and one on another 1 to 20 cycles later, so
  // that the second reads its row while the first is at every stage
  task automatic test_two_envelopes();
    for (int e = 0; e < 2; e++) begin
      for (int k = 0; k < ENV_RANKS; k++) begin
        meter_commit(ENV_RANKS * e + k, plain_cfg(64'd10_000_000 * (e + 1), 2000 + 1000 * e,
                                                  64'd5_000_000, 4000 - 1000 * e, k % 2), 1'b1);
      end
      env_commit(e, open_env(1'b1), 1'b1, 1'b1);
    end
    wait_cmd();
    for (int gap = 1; gap <= 40; gap++) begin
      int unsigned first;
      first = (gap > 20) ? 1 : 0;
      tick_ns = 200;
      frame(ENV_RANKS * first + gap % ENV_RANKS, 1000);
      idle((gap - 1) % 20);
      frame(ENV_RANKS * (1 - first) + gap % ENV_RANKS, 700);
      idle(OUT_DELAY);
      tick_ns = 10;
      read_state(0);
      read_state(1);
    end
    // A frame on the other envelope just before a pair 16 cycles apart,
    // whose second reads the row as the first writes it back
    for (int gap = 1; gap <= 10; gap++) begin
      tick_ns = 200;
      frame(gap % ENV_RANKS, 300);
      idle(gap - 1);
      frame(ENV_RANKS + gap % ENV_RANKS, 400);
      idle(OUT_DELAY - IN_DELAY - 1);
      frame(ENV_RANKS + (gap + 1) % ENV_RANKS, 500);
      idle(OUT_DELAY);
      tick_ns = 10;
      read_state(0);
      read_state(1);
    end
  endtask

  // Every pattern of coupling flags and CF0, with buckets full and empty
  task automatic test_coupling();
    for (int pattern = 0; pattern < 32; pattern++) begin
      for (int k = 0; k < ENV_RANKS; k++) begin
        meter_cfg_t cfg;
        cfg = plain_cfg(64'd1_000_000_000 >> k, 3000, 64'd100_000_000, 5000, pattern[k]);
        meter_commit(k, cfg, 1'b1);
      end
      env_commit(0, open_env(pattern[4]), 1'b1, 1'b1);
      wait_cmd();
      read_state(0);
      tick_ns = 500;
      for (int n = 0; n < 8; n++) begin
        frame(n % ENV_RANKS, 1500);
        idle(3);
        read_state(0);
      end
      for (int n = 0; n < 8; n++) begin
        frame($urandom_range(3), 64 + $urandom_range(1454));
        idle($urandom_range(3));
      end
      tick_ns = 10;
      read_state(0);
    end
    required = '{"coupled overflow to the excess bucket", "committed overflow to the next rank", "CF0 feeds E4"};
  endtask

  // Op times far apart: the elapsed time passes 2^51 ns and the products
  // 2^61 nano-bits within the simulated time, because the testbench drives
  // the time of every op
  task automatic test_saturation();
    for (int round = 0; round < 24; round++) begin
      setup_group(round % ENVELOPES);
      for (int n = 0; n < 6; n++) begin
        case ($urandom_range(3))
          0: now_ns += (64'd1 << 51) + $urandom_range(1000);
          1: now_ns += 64'd1 << (52 + $urandom_range(1));
          2: now_ns += 64'd60_000_000 + $urandom_range(1 << 30);
          default: now_ns += $urandom_range(1 << 20);
        endcase
        for (int j = 0; j < 4; j++) random_frame(ENV_RANKS * (round % ENVELOPES) + $urandom_range(3));
      end
      read_state(round % ENVELOPES);
    end
    required = '{"elapsed time saturates", "product saturates"};
  endtask

  // Enable, disable, envelope row and member commits, with frames behind
  // each at every distance
  task automatic test_commits();
    meter_cfg_t row[ENV_RANKS];
    setup_all();
    for (int round = 0; round < 40; round++) begin
      int unsigned e;
      int unsigned gap;
      e = round % 2;
      gap = round % 20;
      for (int n = 0; n < 4; n++) random_frame(ENV_RANKS * e + $urandom_range(3));
      case (round % 5)
        0: meter_commit(ENV_RANKS * e + $urandom_range(3), member_cfg(), 1'b0);
        1: meter_commit(ENV_RANKS * e + $urandom_range(3), member_cfg(), 1'b1);
        2: env_commit(e, rand_env(), 1'b1, (round / 5) % 2);
        3: env_commit(e, rand_env(), 1'b0);
        default: env_commit(e, rand_env(), 1'b1);
      endcase
      idle(gap);
      for (int n = 0; n < 6; n++) random_frame(ENV_RANKS * e + $urandom_range(3));
      wait_cmd();
      read_state(e);
    end
    // Refused commits: an RFC 2698 member, a rate below 1 kb/s
    env_commit(2, open_env(1'b0), 1'b0);
    env_commit(2, open_env(1'b1), 1'b0);
    meter_commit(8, plain_cfg(999, 100, 0, 0, 1'b0));
    meter_commit(9, plain_cfg(1000, 100, 2000, 100, 1'b0));
    row[0] = plain_cfg(1000, 100, 0, 0, 1'b0);
    row[0].mode = MODE_RFC2698;
    meter_commit(10, row[0]);
    env_commit(2, open_env(1'b0), 1'b1);
    meter_commit(8, plain_cfg(0, 100, 0, 0, 1'b0));
    env_commit(2, open_env(1'b0), 1'b1);
    meter_commit(10, plain_cfg(1000, 100, 0, 0, 1'b0));
    env_commit(2, open_env(1'b0), 1'b1);
    meter_commit(9, row[0]);
    meter_commit(9, plain_cfg(5, 100, 0, 0, 1'b0));
    for (int n = 0; n < 20; n++) random_frame(8 + $urandom_range(3));
    wait_cmd();
    read_state(2);
    // A CBS cut that clamps
    env_commit(0, open_env(1'b0), 1'b1, 1'b1);
    frame(1, 1000);
    env_commit(0, rand_env(), 1'b1, 1'b1);
    frame(2, 1000);
    meter_commit(0, plain_cfg(64'd1_000_000_000, 100_000, 64'd1_000_000, 100_000, 1'b1), 1'b1);
    frame(0, 100);
    meter_commit(0, plain_cfg(64'd1_000_000_000, 1_000, 64'd1_000_000, 500, 1'b1));
    frame(0, 100);
    wait_cmd();
    read_state(0);
    required = '{
        "group enabled",
        "group disabled",
        "row installed on a disabled group",
        "envelope row commit",
        "envelope row commit with refill",
        "member commit",
        "member commit clamps",
        "member commit with refill",
        "meter commit refused",
        "enable refused for a member row"
    };
  endtask

  // Frames 1 to 8 cycles behind a red frame on a mark-all-red member, in
  // an envelope and across a disable, and latches cleared by hm_meter
  task automatic test_mark_red();
    meter_cfg_t cfg;
    for (int round = 0; round < 16; round++) begin
      int unsigned k;
      k = round % ENV_RANKS;
      for (int j = 0; j < ENV_RANKS; j++) begin
        cfg = plain_cfg(64'd1_000_000, 1_000, 64'd1_000_000, 500, 1'b0);
        cfg.mark_red_en = (j == k);
        cfg.drop_yellow = round % 2;
        meter_commit(j, cfg, 1'b1);
      end
      env_commit(0, open_env(1'b0), 1'b1, 1'b1);
      wait_cmd();
      frame(k, 1518);
      idle(round % 8);
      for (int n = 0; n < 10; n++) frame(k, 64);
      if (round % 4 == 3) begin
        env_commit(0, open_env(1'b0), 1'b0);
        for (int n = 0; n < 10; n++) frame(k, 64);
      end
      wait_cmd();
      idle(OUT_DELAY);
      // hm_meter clears the latch
      schedule_latch(cyc + LATCH_LEAD, k, 1'b0);
      idle(LATCH_LEAD + 2);
    end
    // A latch set by a standalone frame and seen by members
    schedule_latch(cyc + LATCH_LEAD, 1, 1'b1);
    for (int n = 0; n < 60; n++) frame($urandom_range(3), 64);
    schedule_latch(cyc + LATCH_LEAD, 1, 1'b0);
    idle(LATCH_LEAD + 2);
    required = '{"red frame sets the latch", "frame red on the latch", "COLOR_RED at rank 1"};
  endtask

  task automatic test_host_cmds();
    setup_all();
    for (int unsigned e = 0; e < ENVELOPES; e++) begin
      start_cmd(CMD_READ, TBL_ENV_CFG, e);
      read_state(e);
    end
    for (int n = 0; n < 40; n++) begin
      int unsigned e;
      e = n % ENVELOPES;
      random_frame(ENV_RANKS * e + $urandom_range(3));
      case (n % 4)
        0: start_cmd(CMD_RESET, TBL_ENV_ST, 2 * e + (n / 4) % 2);
        1: start_cmd(CMD_READ, TBL_ENV_CFG, e);
        default: start_cmd(CMD_READ, TBL_ENV_ST, 2 * e + n % 2);
      endcase
      random_frame(ENV_RANKS * e + $urandom_range(3));
    end
    // A reset and a read of a group that is not enabled
    env_commit(ENVELOPES - 1, open_env(1'b1), 1'b0);
    start_cmd(CMD_RESET, TBL_ENV_ST, 2 * ENVELOPES - 1);
    read_state(ENVELOPES - 1);
    wait_cmd();
    required = '{"envelope state reset", "envelope row read"};
  endtask

  task automatic test_cmd_errors();
    host_cmd(CMD_WRITE, TBL_ENV_CFG, 0);
    host_cmd(CMD_RESET, TBL_ENV_CFG, 0);
    host_cmd(CMD_CLEAR, TBL_ENV_ST, 0);
    host_cmd(CMD_COMMIT, TBL_ENV_ST, 0);
    host_cmd(CMD_READ_CLEAR, TBL_ENV_ST, 1);
    host_cmd(CMD_READ, TBL_ENV_CFG, ENVELOPES);
    host_cmd(CMD_COMMIT, TBL_ENV_CFG, ENVELOPES + 3);
    host_cmd(CMD_READ, TBL_ENV_ST, 2 * ENVELOPES);
    host_cmd(CMD_RESET, TBL_ENV_ST, 2 * ENVELOPES + 1);
    // Enabling with members that the rules refuse
    env_commit(0, open_env(1'b1), 1'b1);
    meter_commit(4, plain_cfg(100_000, 100, 0, 0, 1'b0));
    meter_commit(5, plain_cfg(100_000, 100, 500, 100, 1'b0));
    env_commit(1, open_env(1'b1), 1'b1);
    wait_cmd();
    // Commands on other tables are not answered here
    host_cmd(CMD_READ, TBL_METER_ST, 0);
    host_cmd(CMD_READ, TBL_ATS_CFG, 0);
    host_cmd(CMD_READ, TBL_SEQ_ST, 0);
    for (int n = 0; n < 10; n++) random_frame($urandom_range(METERS - 1));
    required = '{"command refused CERR_OP", "command refused CERR_INDEX", "command refused CERR_RANGE"};
  endtask

  // Errors injected by commands: the envelope row on a commit, the state
  // row on a reset. Lost member rows come from meter commits that flip two
  // code bits in hm_meter.
  task automatic test_ecc_inject();
    meter_cfg_t row[ENV_RANKS];
    setup_all();
    // State row, correctable then lost, found by a frame, a read and a scrub
    inject_cmd(2'b01, CMD_RESET, TBL_ENV_ST, 0);
    idle(5);
    frame(0, 100);
    idle(OUT_DELAY);
    inject_cmd(2'b11, CMD_RESET, TBL_ENV_ST, 0);
    idle(5);
    frame(1, 100);
    frame(2, 100);
    idle(5);
    read_state(0);
    inject_cmd(2'b11, CMD_RESET, TBL_ENV_ST, 3);
    idle(5);
    read_state(1);
    inject_cmd(2'b11, CMD_RESET, TBL_ENV_ST, 2);
    idle(5);
    env_commit(1, rand_env(), 1'b1, 1'b0);
    frame(4, 100);
    wait_cmd();
    read_state(1);
    // Envelope row: correctable, then lost with frames, commits and a read
    inject_cmd(2'b10, CMD_COMMIT, TBL_ENV_CFG, 2, env_data(open_env(1'b1), 1'b1, 1'b1));
    frame(8, 100);
    idle(OUT_DELAY);
    inject_cmd(2'b11, CMD_COMMIT, TBL_ENV_CFG, 2, env_data(open_env(1'b1), 1'b1, 1'b1));
    frame(9, 100);
    frame(10, 100, 0, 1'b0);
    start_cmd(CMD_READ, TBL_ENV_CFG, 2);
    meter_commit(9, member_cfg());
    frame(9, 100);
    frame(11, 100);
    env_commit(2, open_env(1'b0), 1'b1, 1'b1);
    frame(11, 100);
    wait_cmd();
    read_state(2);
    // Member row lost: the group drops, commits step with zero elapsed time
    inject_bits = 2'b11;
    meter_commit(12, member_cfg());
    inject_bits = 2'b00;
    frame(13, 100);
    frame(12, 100);
    meter_commit(14, member_cfg());
    frame(14, 100);
    meter_commit(12, member_cfg(), 1'b1);
    frame(12, 100);
    frame(15, 100);
    wait_cmd();
    read_state(3);
    // Lost envelope row of a group that is not enabled
    inject_cmd(2'b11, CMD_COMMIT, TBL_ENV_CFG, 1, env_data(open_env(1'b1), 1'b0, 1'b0));
    for (int n = 0; n < 8; n++) frame(4 + n % 4, 100);
    env_commit(1, open_env(1'b1), 1'b1);
    wait_cmd();
    for (int n = 0; n < 8; n++) frame(4 + n % 4, 100);
    required = '{
        "lost state row restarted",
        "descriptor on a lost state row",
        "descriptor on a lost configuration row",
        "time step with zero elapsed"
    };
  endtask

  // Scrubs of every envelope index, between frames on the rows they
  // visit, and of rows with flipped code bits
  task automatic test_scrub();
    meter_cfg_t row[ENV_RANKS];
    setup_all();
    inject_cmd(2'b01, CMD_RESET, TBL_ENV_ST, 2);
    inject_cmd(2'b10, CMD_COMMIT, TBL_ENV_CFG, 1, env_data(open_env(1'b1), 1'b1, 1'b1));
    inject_cmd(2'b11, CMD_RESET, TBL_ENV_ST, 4);
    idle(10);
    scrub(1);
    scrub(2);
    idle(OUT_DELAY + 16);
    frame(4, 100);
    frame(8, 100);
    idle(OUT_DELAY + 16);
    for (int n = 0; n < 600; n++) begin
      if (n % 3 == 0) scrub($urandom_range(ENVELOPES));
      else random_frame($urandom_range(METERS - 1));
    end
    wait_cmd();
    for (int unsigned e = 0; e < ENVELOPES; e++) read_state(e);
    required = '{"scrub restarts a lost state row"};
  endtask

  // Reset in the middle of traffic, with an op in the first cycle after
  // init
  task automatic test_reset_traffic();
    for (int round = 0; round < 3; round++) begin
      setup_all();
      for (int n = 0; n < 300; n++) random_op(ENVELOPES);
      reset_left = 3 + round;
      wait (!rst_n);
      case (round)
        0: pend = frame_slot(0, 100, 0, 1'b1, 1'b0);
        1: begin
          pend = empty_slot();
          pend.valid = 1'b1;
          pend.op.valid = 1'b1;
          pend.op.kind = OP_HOST;
          pend.set_cmd = 1'b1;
          pend.cmd.op = CMD_READ;
          pend.cmd.tbl = TBL_ENV_ST;
          pend.cmd.index = 0;
          cmd_busy = 1'b1;
        end
        default: pend = frame_slot(5, 100, 0, 1'b1, 1'b0);
      endcase
      wait (rst_n && !init_busy);
      next();
      wait_cmd();
      for (int unsigned e = 0; e < ENVELOPES; e++) begin
        start_cmd(CMD_READ, TBL_ENV_CFG, e);
        read_state(e);
      end
      wait_cmd();
    end
  endtask

  // PTP steps under traffic, out-of-range frames and idle envelopes
  // across a step
  task automatic test_steps();
    setup_all();
    for (int round = 0; round < 12; round++) begin
      for (int n = 0; n < 60; n++) random_frame(ENV_RANKS * (round % 2) + $urandom_range(3));
      case (round % 4)
        0: ptp_step(5 * longint'(SEC));
        1: ptp_step(-5 * longint'(SEC));
        2: ptp_step(longint'($urandom_range(8000)));
        default: ptp_step(-longint'($urandom_range(8000)));
      endcase
      for (int n = 0; n < 60; n++) random_frame($urandom_range(METERS - 1));
      tick_ns = 300;
      idle(40);
      tick_ns = 10;
      for (int unsigned e = 0; e < ENVELOPES; e++) read_state(e);
    end
    required = '{"PTP step"};
  endtask

  // FINISH
  task automatic final_reads();
    wait_cmd();
    idle(OUT_DELAY + 16);
    for (int unsigned e = 0; e < ENVELOPES; e++) begin
      start_cmd(CMD_READ, TBL_ENV_CFG, e);
      read_state(e);
    end
    wait_cmd();
    idle(OUT_DELAY + 8);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_rates";
    model_init();
    checks = 0;
    errors = 0;
    cyc = 0;
    init_rows = 2 * ENVELOPES;
    pend = empty_slot();
    foreach (ring[i]) ring[i] = empty_slot();
    cmd_busy = 1'b0;
    cmd_release = 1'b0;
    rsp_pending = 1'b0;
    env_commits_in_flight = 0;
    inject_bits = 2'b00;
    now_ns = 64'd1_000 * SEC;
    tick_ns = 10;
    jump_now = '0;
    window_set = 1'b0;
    window_base = '0;
    reset_left = 5;
    rst_n = 1'b0;
    init_busy = 1'b0;
    init_idx = '0;
    env_jump = '0;
    env_window = 1'b0;
    op_in = '0;
    sid_in = '0;
    flt_in = '0;
    cmd = '0;
    grp_cfg = '0;
    grp_bad = '0;
    mtr_commit = 1'b0;
    charge = '0;
    colored = 1'b0;
    latch = '0;

    wait (rst_n && !init_busy);
    next();

    case (test_name)
      "random_rates": test_random_rates();
      "back_to_back": test_back_to_back();
      "coupling": test_coupling();
      "two_envelopes": test_two_envelopes();
      "saturation": test_saturation();
      "commits": test_commits();
      "mark_red": test_mark_red();
      "host_cmds": test_host_cmds();
      "cmd_errors": test_cmd_errors();
      "ecc_inject": test_ecc_inject();
      "scrub": test_scrub();
      "reset_traffic": test_reset_traffic();
      "steps": test_steps();
      default: fail({"unknown test ", test_name});
    endcase

    final_reads();
    foreach (want_report[key]) begin
      check(ecc_seen.exists(key), {"no ECC report of ", key});
    end
    foreach (required[i]) begin
      check(tally.exists(required[i]), {"case not reached: ", required[i]});
    end
    foreach (tally[name]) $display("COVER %s %0d", name, tally[name]);
    finish();
  end

endmodule
