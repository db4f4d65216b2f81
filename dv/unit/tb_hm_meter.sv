module tb_hm_meter;
  import hm_pkg::*;
  import hm_ref_pkg::*;

  parameter int unsigned METERS = 16;
  parameter int unsigned FULL_METERS = NUM_METERS;
  parameter int unsigned MAX_CYCLES = 400_000;

  localparam int unsigned IN_DELAY = ST_FLT_OUT;
  localparam int unsigned GATE_DELAY = ST_GATE_OUT - ST_FLT_OUT;
  localparam int unsigned TIME_DELAY = hm_meter_pkg::S_TIME - ST_FLT_OUT;
  localparam int unsigned ENV_DELAY = ST_MTR_OUT - 1 - ST_FLT_OUT;
  localparam int unsigned LANE_DELAY = hm_meter_pkg::S_BKT - ST_FLT_OUT;
  localparam int unsigned TEST_DELAY = ST_ENV_FIRST - ST_FLT_OUT;  // latch test, member 0 or alone
  localparam int unsigned ECC_DELAY = hm_meter_pkg::S_MUL + 1 - ST_FLT_OUT;  // both rows of an op
  localparam int unsigned OUT_DELAY = ST_MTR_OUT - ST_FLT_OUT;
  localparam int unsigned RING = 32;
  localparam int unsigned RSP_TIMEOUT = 64;
  localparam longint unsigned LAG = 64'd1 << REFRESH_LAG_LOG2;
  localparam longint unsigned BEHIND = 64'd1 << RANGE_BEHIND_LOG2;
  localparam longint unsigned AHEAD = 64'd1 << RANGE_AHEAD_LOG2;
  localparam longint unsigned SEC = 64'd1_000_000_000;
  localparam longint unsigned REBASE = 64'd1 << REBASE_LOG2;
  localparam longint unsigned ELAPSED_LIMIT = 64'd1 << ELAPSED_W;
  localparam int unsigned MAX_REPORTS = 30;

  // A row that an op reads with an error
  typedef struct {
    table_e      tbl;
    int unsigned index;
    bit          uncorr;
  } ecc_row_t;

  // One op as driven into stage 16, with what the model expects of it
  typedef struct {
    bit                                valid;
    op_t                               op;
    sid_res_t                          sid;
    flt_res_t                          flt;
    gate_res_t                         gate;
    bit                                set_cmd;
    cmd_t                              cmd;
    bit                                colored;
    color_e                            color;
    bit                                drop;
    bit                                ecc_err;
    bit                                member;              // op on a member of an enabled group
    bit                                env_valid;           // verdict given at stage 32
    mtr_res_t                          env_mtr;
    bit                                commit_ok;
    bit                                grp_check;           // group rows as older commits left them
    meter_cfg_t                        grp_cfg[ENV_RANKS];
    bit                                grp_bad[ENV_RANKS];
    bit                                charge_check;
    logic [hm_meter_pkg::CHARGE_W-1:0] charge;
    bit                                colorable;
    bit                                red_lane;            // the envelope sets the latch from it
    ecc_row_t                          ecc_rows[$];         // rows it must report, exact mode
  } slot_t;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  logic init_busy;
  logic [INDEX_W-1:0] init_idx;
  op_t op_in;
  sid_res_t sid_in;
  flt_res_t flt_in;
  gate_res_t gate_in;
  cmd_t cmd;
  op_t op_out;
  sid_res_t sid_out;
  flt_res_t flt_out;
  gate_res_t gate_out;
  mtr_res_t mtr_out;
  cmd_rsp_t rsp;
  ecc_rep_t ecc_rep;
  ecc_evt_t ecc;
  logic evt_mark_red;
  logic [NUM_ENVELOPES-1:0] env_enable;
  logic env_member;
  logic [ENV_RANKS-1:0] env_latch_set;
  logic [ENV_RANKS-1:0][METER_W-1:0] env_latch_meter;
  mtr_res_t env_mtr;
  logic env_mtr_valid;
  meter_cfg_t [ENV_RANKS-1:0] grp_cfg;
  logic [ENV_RANKS-1:0] grp_bad;
  logic mtr_commit;
  logic [hm_meter_pkg::CHARGE_W-1:0] charge;
  logic colored;
  logic [METERS-1:0] latch_small;
  logic [FULL_METERS-1:0] latch_full;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  op_t op_small;
  op_t op_full;
  sid_res_t sid_small;
  sid_res_t sid_full;
  flt_res_t flt_small;
  flt_res_t flt_full;
  gate_res_t gate_small;
  gate_res_t gate_full;
  mtr_res_t mtr_small;
  mtr_res_t mtr_full;
  cmd_rsp_t rsp_small;
  cmd_rsp_t rsp_full;
  ecc_rep_t ecc_small;
  ecc_rep_t ecc_full;
  logic mark_red_small;
  logic mark_red_full;
  meter_cfg_t [ENV_RANKS-1:0] grp_cfg_small;
  meter_cfg_t [ENV_RANKS-1:0] grp_cfg_full;
  logic [ENV_RANKS-1:0] grp_bad_small;
  logic [ENV_RANKS-1:0] grp_bad_full;
  logic mtr_commit_small;
  logic mtr_commit_full;
  logic [hm_meter_pkg::CHARGE_W-1:0] charge_small;
  logic [hm_meter_pkg::CHARGE_W-1:0] charge_full;
  logic colored_small;
  logic colored_full;

  `include "tb_unit_sizes.svh"

  assign op_out = full_size ? op_full : op_small;
  assign sid_out = full_size ? sid_full : sid_small;
  assign flt_out = full_size ? flt_full : flt_small;
  assign gate_out = full_size ? gate_full : gate_small;
  assign mtr_out = full_size ? mtr_full : mtr_small;
  assign rsp = full_size ? rsp_full : rsp_small;
  assign ecc_rep = full_size ? ecc_full : ecc_small;
  assign ecc = ecc_rep.last;
  assign evt_mark_red = full_size ? mark_red_full : mark_red_small;
  assign grp_cfg = full_size ? grp_cfg_full : grp_cfg_small;
  assign grp_bad = full_size ? grp_bad_full : grp_bad_small;
  assign mtr_commit = full_size ? mtr_commit_full : mtr_commit_small;
  assign charge = full_size ? charge_full : charge_small;
  assign colored = full_size ? colored_full : colored_small;

  hm_meter #(
      .METERS(METERS)
  ) dut (
      .i_clk            (clk_small),
      .i_rst_n          (rst_small_n),
      .i_init_busy      (init_busy),
      .i_init_idx       (init_idx),
      .i_op             (op_in),
      .i_sid            (sid_in),
      .i_flt            (flt_in),
      .i_gate           (gate_in),
      .i_cmd            (cmd),
      .o_op             (op_small),
      .o_sid            (sid_small),
      .o_flt            (flt_small),
      .o_gate           (gate_small),
      .o_mtr            (mtr_small),
      .o_rsp            (rsp_small),
      .o_ecc            (ecc_small),
      .o_evt_mark_red   (mark_red_small),
      .i_env_enable     (env_enable[METERS/ENV_RANKS-1:0]),
      .o_grp_cfg        (grp_cfg_small),
      .o_grp_cfg_bad    (grp_bad_small),
      .o_mtr_commit     (mtr_commit_small),
      .i_env_member     (env_member),
      .o_charge         (charge_small),
      .o_colored        (colored_small),
      .o_latch          (latch_small),
      .i_env_latch_set  (env_latch_set),
      .i_env_latch_meter(env_latch_meter),
      .i_env_mtr        (env_mtr),
      .i_env_mtr_valid  (env_mtr_valid)
  );

  hm_meter #(
      .METERS(FULL_METERS)
  ) dut_full (
      .i_clk            (clk_full),
      .i_rst_n          (rst_full_n),
      .i_init_busy      (init_busy),
      .i_init_idx       (init_idx),
      .i_op             (op_in),
      .i_sid            (sid_in),
      .i_flt            (flt_in),
      .i_gate           (gate_in),
      .i_cmd            (cmd),
      .o_op             (op_full),
      .o_sid            (sid_full),
      .o_flt            (flt_full),
      .o_gate           (gate_full),
      .o_mtr            (mtr_full),
      .o_rsp            (rsp_full),
      .o_ecc            (ecc_full),
      .o_evt_mark_red   (mark_red_full),
      .i_env_enable     (env_enable[FULL_METERS/ENV_RANKS-1:0]),
      .o_grp_cfg        (grp_cfg_full),
      .o_grp_cfg_bad    (grp_bad_full),
      .o_mtr_commit     (mtr_commit_full),
      .i_env_member     (env_member),
      .o_charge         (charge_full),
      .o_colored        (colored_full),
      .o_latch          (latch_full),
      .i_env_latch_set  (env_latch_set),
      .i_env_latch_meter(env_latch_meter),
      .i_env_mtr        (env_mtr),
      .i_env_mtr_valid  (env_mtr_valid)
  );

  function automatic bit latch_out(int unsigned m);
    return full_size ? latch_full[m] : latch_small[m];
  endfunction

  // STATE
  hm_ref_meter model;

  `include "tb_unit_report.svh"

  int unsigned meters;
  int unsigned init_rows;
  int unsigned reset_left;
  logic [1:0] inject_bits;  // code bits flipped on host writes
  longint unsigned now_ns;

  slot_t pend;
  slot_t ring[RING];
  bit cmd_busy;
  bit cmd_release;
  bit rsp_expected;
  cmd_err_e rsp_err;
  logic [DATA_W-1:0] rsp_data;
  bit rsp_check_data;
  int unsigned rsp_wait;
  int unsigned mark_red_expected;
  int unsigned mark_red_seen;
  int unsigned colored_count;
  int unsigned color_count[3];
  int unsigned rebase_count;

  function automatic slot_t empty_slot();
    slot_t s;
    s.valid = 1'b0;
    s.op = '0;
    s.sid = '0;
    s.flt = '0;
    s.gate = '0;
    s.set_cmd = 1'b0;
    s.cmd = '0;
    s.colored = 1'b0;
    s.color = COLOR_GREEN;
    s.drop = 1'b0;
    s.ecc_err = 1'b0;
    s.member = 1'b0;
    s.env_valid = 1'b0;
    s.env_mtr = '0;
    s.commit_ok = 1'b0;
    s.grp_check = 1'b0;
    foreach (s.grp_cfg[k]) s.grp_cfg[k] = '0;
    foreach (s.grp_bad[k]) s.grp_bad[k] = 1'b0;
    s.charge_check = 1'b0;
    s.charge = '0;
    s.colorable = 1'b0;
    s.red_lane = 1'b0;
    s.ecc_rows.delete();
    return s;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  // COVERAGE
  covergroup cg_frame with function sample (
      meter_mode_e mode, bit aware, bit coupling, color_e color, bit drop
  );
    cp_mode: coverpoint mode;
    cp_aware: coverpoint aware;
    cp_coupling: coverpoint coupling;
    cp_color: coverpoint color {
      bins green = {COLOR_GREEN}; bins yellow = {COLOR_YELLOW}; bins red = {COLOR_RED};
    }
    cp_drop: coverpoint drop;
    x_mode_color: cross cp_mode, cp_aware, cp_color;
    x_coupling_color: cross cp_coupling, cp_color;
  endgroup

  cg_frame cov_frame = new();

  `include "tb_unit_ecc.svh"

  // Meters whose row was last written with two flipped code bits
  bit cfg_poisoned  [];
  bit state_poisoned[];

  function automatic string row_key(table_e tbl, int unsigned index);
    return $sformatf("%s %0d", tbl.name(), index);
  endfunction

  function automatic void note_inject(table_e tbl, int unsigned m);
    bit double;
    double = cmd.inject == 2'b11;
    if (cmd.inject != 2'b00) inject_kind[row_key(tbl, m)] = double ? 2 : 1;
    if (tbl == TBL_METER_CFG) cfg_poisoned[m] = double;
    else state_poisoned[m] = double;
  endfunction

  // Flipped code bits left in each row by its last write. In exact mode
  // every op carries the rows it reads with an error, and its report is
  // checked in the cycle in which the unit gives it.
  bit ecc_exact;
  logic [1:0] state_flips[];
  logic [1:0] cfg_flips[];
  int unsigned ecc_ops_checked;

  function automatic void expect_read(ref slot_t s, input table_e tbl, int unsigned m,
                                      logic [1:0] flips);
    ecc_row_t row;
    if (flips == 2'b00) return;
    row.tbl = tbl;
    row.index = m;
    row.uncorr = flips == 2'b11;
    s.ecc_rows.push_back(row);
  endfunction

  // The four member rows of a group, each read once
  function automatic void track_group(ref slot_t s, input int unsigned group);
    if (!ecc_exact) return;
    for (int unsigned k = 0; k < ENV_RANKS; k++) begin
      expect_read(s, TBL_METER_CFG, group * ENV_RANKS + k, cfg_flips[group*ENV_RANKS+k]);
    end
  endfunction

  // An op that uses a meter reads both rows and writes the state row back.
  // Only a host write carries the injected bits, and a commit also rewrites
  // the configuration row. An op on an enabled member reads the rows of the
  // whole group instead of its own configuration row.
  function automatic void track_rows(ref slot_t s, input int unsigned m, bit host_write,
                                     bit cfg_write, logic [1:0] inject, bit group = 1'b0);
    if (!ecc_exact) return;
    expect_read(s, TBL_METER_ST, m, state_flips[m]);
    if (group) track_group(s, m / ENV_RANKS);
    else expect_read(s, TBL_METER_CFG, m, cfg_flips[m]);
    state_flips[m] = host_write ? inject : 2'b00;
    if (cfg_write) cfg_flips[m] = inject;
  endfunction

  // The log may name any row of the report, of its own kind
  function automatic void check_report(slot_t s);
    int unsigned corr;
    int unsigned uncorr;
    bit logged;
    if (!ecc_exact) return;
    corr   = 0;
    uncorr = 0;
    logged = 1'b0;
    foreach (s.ecc_rows[i]) begin
      if (s.ecc_rows[i].uncorr) uncorr++;
      else corr++;
      if (ecc.tbl == s.ecc_rows[i].tbl && ecc.index == s.ecc_rows[i].index
          && ecc.uncorr == s.ecc_rows[i].uncorr && ecc.corr == !s.ecc_rows[i].uncorr) begin
        logged = 1'b1;
      end
    end
    check(ecc_rep.corr == corr && ecc_rep.uncorr == uncorr, $sformatf(
          "%s op on %0d: %0d corrected and %0d uncorrectable rows reported, expected %0d and %0d",
          s.op.kind.name(),
          s.op.kind == OP_DESC ? s.flt.meter_id : s.op.index,
          ecc_rep.corr,
          ecc_rep.uncorr,
          corr,
          uncorr
          ));
    if (corr + uncorr > 1) begin
      cover_hit($sformatf(
                "%s report of %0d rows",
                s.op.kind == OP_HOST ? {s.cmd.op.name(), " ", s.cmd.tbl.name()} : s.op.kind.name(),
                corr + uncorr
                ));
    end
    if (corr + uncorr > 0) begin
      check(logged, $sformatf(
            "logged %s %0d (%0b/%0b), not a row that the op read with that error",
            ecc.tbl.name(),
            ecc.index,
            ecc.corr,
            ecc.uncorr
            ));
      ecc_ops_checked++;
    end
  endfunction

  // Green frames of one meter as the unit colored them, for a bound check
  // that does not rely on the model
  typedef struct {
    longint unsigned t;
    int unsigned length;
  } green_frame_t;

  bit watch_green;
  int unsigned watch_meter;
  green_frame_t green_log[$];

  function automatic void log_green(slot_t done);
    if (!watch_green || done.op.kind != OP_DESC || !done.flt.meter_valid) return;
    if (done.flt.meter_id != watch_meter) return;
    if (mtr_out.metered && mtr_out.color == COLOR_GREEN) begin
      green_log.push_back('{done.op.time_ns, done.op.length});
    end
  endfunction

  // Plain hit counts of the cover points, printed at the end of the run
  int unsigned cover_hits[string];

  function automatic void cover_hit(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  // A lost state row restarts empty at the local time of the op that finds
  // it plus the range ahead, whatever the kind of op
  function automatic longint unsigned restart_time(slot_t s);
    return s.op.local_ns + AHEAD;
  endfunction

  function automatic void reinit_if_lost(int unsigned m, longint unsigned t);
    if (!state_poisoned[m]) return;
    model.ecc_reinit(m, t);
    state_poisoned[m] = 1'b0;
    cover_hit("state row restarted");
  endfunction

  // ENVELOPE GROUPS
  // The testbench stands in for the envelope: it names the enabled groups,
  // gives member ops their verdict at stage 32 and sets latches through the
  // excess lanes.
  int unsigned env_verdict_pct;
  int unsigned lane_pct;
  longint signed last_clear[];
  struct {
    logic [ENV_RANKS-1:0] set;
    logic [ENV_RANKS-1:0][METER_W-1:0] meter;
    longint unsigned source[ENV_RANKS];  // cycle in which the frame entered stage 16
  } lane_plan[RING];

  function automatic bit is_member(int unsigned m);
    return m < meters && env_enable[m/ENV_RANKS];
  endfunction

  function automatic bit env_refused(int unsigned m, meter_cfg_t cfg);
    if (!is_member(m)) return 1'b0;
    return cfg.mode == MODE_RFC2698 || (cfg.cir != 0 && cfg.cir < ENV_RATE_MIN)
        || (cfg.eir != 0 && cfg.eir < ENV_RATE_MIN);
  endfunction

  // Rows of the group as the op must see them, before the op itself
  function automatic void snap_group(ref slot_t s, input int unsigned group);
    s.grp_check = 1'b1;
    for (int k = 0; k < ENV_RANKS; k++) begin
      s.grp_cfg[k] = model.cfg(group * ENV_RANKS + k);
      s.grp_bad[k] = cfg_poisoned[group*ENV_RANKS+k];
    end
  endfunction

  // A lane set in cycle cyc + LANE_DELAY stands for a member frame of rank
  // 4 - k that entered stage 16 at cyc - 4 - k, in its excess stage. One
  // frame sets one lane at most. The frames with red_lane set always set
  // their lane, and others at random. In dispatch order a clear of the meter
  // after the frame removes the set, whether the set comes before the clear
  // acts or is dropped.
  function automatic void plan_lane();
    int unsigned pick;
    pick = ENV_RANKS;
    if (lane_pct != 0 && $urandom_range(99) < lane_pct) pick = $urandom_range(ENV_RANKS - 1);
    for (int unsigned k = 0; k < ENV_RANKS; k++) begin
      longint unsigned disp;
      int unsigned m;
      int unsigned slot;
      slot_t source;
      disp   = cyc - 4 - k;
      source = ring[disp%RING];
      if (k != pick && !source.red_lane) continue;
      if (!source.valid || !source.member || source.op.kind != OP_DESC) continue;
      m = source.flt.meter_id;
      if (m % ENV_RANKS != k) continue;
      slot = (cyc + LANE_DELAY) % RING;
      lane_plan[slot].set[k] = 1'b1;
      lane_plan[slot].meter[k] = m;
      lane_plan[slot].source[k] = disp;
      if (last_clear[m] > longint'(disp)) continue;
      model.op_cycle = disp;
      void'(model.set_latch(m, hm_meter_pkg::S_LANE + k));
    end
    model.op_cycle = cyc;
  endfunction

  // LATCH TIMELINE OF MEMBERS
  // What the latches hold at the end of each cycle, rebuilt from the lane
  // sets and the clears by the rule of the specification. Cycles count from
  // stage 16 of an op. A clear C acts in cycle disp(C) + 8 + k on member k
  // of a group enabled when C reaches the meter, and in disp(C) + 8 on every
  // other meter. The set of a frame dispatched before C is dropped when C
  // acts in or before the cycle of the set. A set that is not dropped and
  // finds the latch clear raises the mark-all-red event.
  typedef struct {
    longint unsigned disp;
    longint unsigned act;
  } clear_rec_t;

  clear_rec_t clear_log[int unsigned][$];
  bit ref_latch[];

  typedef struct {
    longint unsigned cycle;
    int unsigned meter;
    bit value;
    string what;
  } probe_t;

  probe_t probes[$];

  function automatic void note_clear(int unsigned m);
    clear_rec_t rec;
    rec.disp = cyc;
    rec.act  = cyc + TEST_DELAY + (is_member(m) ? m % ENV_RANKS : 0);
    clear_log[m].push_back(rec);
    if (clear_log[m].size() > 4) void'(clear_log[m].pop_front());
  endfunction

  // The lanes and clears of the cycle in which the driver sets the lanes
  function automatic void latch_events();
    for (int unsigned k = 0; k < ENV_RANKS; k++) begin
      int unsigned m;
      bit dropped;
      bit waiting;
      if (!env_latch_set[k]) continue;
      m = env_latch_meter[k];
      dropped = 1'b0;
      waiting = 1'b0;
      if (clear_log.exists(m)) begin
        foreach (clear_log[m][i]) begin
          if (clear_log[m][i].disp > lane_plan[cyc%RING].source[k]) begin
            if (clear_log[m][i].act <= cyc) dropped = 1'b1;
            else if (clear_log[m][i].disp + TEST_DELAY <= cyc) waiting = 1'b1;
          end
        end
      end
      if (dropped) begin
        cover_hit("lane set dropped by a clear");
        continue;
      end
      if (waiting) cover_hit($sformatf("lane set while a clear of member %0d waits", k));
      if (!ref_latch[m]) begin
        mark_red_expected++;
        cover_hit("lane set takes a latch");
      end
      ref_latch[m] = 1'b1;
    end
    foreach (clear_log[m]) begin
      foreach (clear_log[m][i]) begin
        if (clear_log[m][i].act == cyc) ref_latch[m] = 1'b0;
      end
    end
  endfunction

  // o_latch in this cycle holds the events of every earlier cycle
  function automatic void check_latches();
    for (int unsigned m = 0; m < meters; m++) begin
      if (is_member(m)) begin
        check(latch_out(m) == ref_latch[m], $sformatf(
              "o_latch of member %0d is %0b, expected %0b", m, latch_out(m), ref_latch[m]));
      end
    end
    for (int i = probes.size() - 1; i >= 0; i--) begin
      if (probes[i].cycle != cyc) continue;
      check(
          latch_out(probes[i].meter) == probes[i].value, $sformatf(
          "meter %0d: %s, o_latch %0b", probes[i].meter, probes[i].what, latch_out(probes[i].meter)
          ));
      check(ref_latch[probes[i].meter] == probes[i].value, $sformatf(
            "meter %0d: %s, the timeline disagrees", probes[i].meter, probes[i].what));
      probes.delete(i);
    end
  endfunction

  function automatic void probe(longint unsigned cycle, int unsigned m, bit value, string what);
    probe_t p;
    p.cycle = cycle;
    p.meter = m;
    p.value = value;
    p.what  = what;
    probes.push_back(p);
  endfunction

  // MODEL STEP AT STAGE 16
  function automatic void model_op(ref slot_t s);
    bit latch_set;
    bit colorable;
    hm_ref_meter::wide_t charge_nb;
    model.op_cycle = cyc;
    s.colored = 1'b0;
    s.color = COLOR_GREEN;
    s.drop = 1'b0;
    s.ecc_err = 1'b0;
    if (s.op.kind == OP_DESC && !s.op.malformed && s.flt.meter_valid && s.flt.meter_id < meters)
        begin
      s.member = is_member(s.flt.meter_id);
      snap_group(s, s.flt.meter_id / ENV_RANKS);
      if (!cfg_poisoned[s.flt.meter_id]) begin
        s.charge_check = 1'b1;
        charge_nb = hm_ref_meter::charge_nb(s.op.length, model.cfg(s.flt.meter_id).overhead);
        s.charge = charge_nb[hm_meter_pkg::CHARGE_W-1:0];
      end
      s.colorable = !s.op.malformed && !s.sid.ecc_err && !s.flt.ecc_err && !s.flt.sdu_fail
          && !s.flt.blocked && s.gate.pass && !s.gate.ecc_err;
      if (s.member && $urandom_range(99) < env_verdict_pct) begin
        s.env_valid = 1'b1;
        s.env_mtr.metered = $urandom_range(1);
        s.env_mtr.color = color_e'($urandom_range(2));
        s.env_mtr.drop = $urandom_range(1);
        s.env_mtr.ecc_err = $urandom_range(1);
      end
    end else if (s.op.kind == OP_SWEEP && s.op.index < meters) begin
      s.member = is_member(s.op.index);
      snap_group(s, s.op.index / ENV_RANKS);
    end else if (s.op.kind == OP_HOST && cmd.tbl == TBL_ENV_CFG && cmd.index < meters / ENV_RANKS)
        begin
      snap_group(s, cmd.index);
      if (cmd.op == CMD_COMMIT && cmd.wdata[$bits(env_cfg_t)]) track_group(s, cmd.index);
    end else if (s.op.kind == OP_HOST && cmd.tbl == TBL_ENV_ST
        && cmd.index < 2 * meters / ENV_RANKS) begin
      snap_group(s, cmd.index / 2);
      if (cmd.op == CMD_RESET) track_group(s, cmd.index / 2);
    end

    case (s.op.kind)
      OP_DESC: begin
        if (s.flt.filter_valid && s.flt.meter_valid && (cfg_poisoned[s.flt.meter_id]
            || state_poisoned[s.flt.meter_id])) begin
          // An uncorrectable row drops the frame and leaves the meter as it
          // was, except that a lost state row restarts empty.
          s.ecc_err = 1'b1;
          reinit_if_lost(s.flt.meter_id, restart_time(s));
          cover_hit("ecc frame dropped");
          track_rows(s, s.flt.meter_id, 1'b0, 1'b0, 2'b00, s.member);
        end else if (s.flt.filter_valid && s.flt.meter_valid) begin
          track_rows(s, s.flt.meter_id, 1'b0, 1'b0, 2'b00, s.member);
          colorable = !s.flt.sdu_fail && !s.flt.blocked && s.gate.pass && !s.member;
          model.frame(s.flt.meter_id, s.op.time_ns, s.op.in_range, colorable, s.op.length, s.op.dei,
                      s.color, s.colored, s.drop, latch_set);
          if (latch_set) mark_red_expected++;
          if (s.colored) begin
            meter_cfg_t cfg;
            cfg = model.cfg(s.flt.meter_id);
            colored_count++;
            color_count[s.color]++;
            cov_frame.sample(cfg.mode, cfg.color_aware, cfg.coupling, s.color, s.drop);
            cover_hit($sformatf(
                      "cg_frame %s aware %0b x %s", cfg.mode.name(), cfg.color_aware, s.color.name()
                      ));
            cover_hit($sformatf("cg_frame coupling %0b x %s", cfg.coupling, s.color.name()));
            cover_hit($sformatf("cg_frame drop %0b", s.drop));
          end
        end
      end
      OP_SWEEP: begin
        track_rows(s, s.op.index, 1'b0, 1'b0, 2'b00);
        if (state_poisoned[s.op.index]) begin
          reinit_if_lost(s.op.index, restart_time(s));
        end else if (cfg_poisoned[s.op.index]) begin
          cover_hit("refresh on a lost configuration row");
        end else begin
          model.refresh(s.op.index, s.op.time_ns);
        end
      end
      OP_SCRUB: begin
        if (s.op.index < meters) reinit_if_lost(s.op.index, restart_time(s));
      end
      OP_HOST: model_cmd(s);
      default: ;
    endcase
  endfunction

  function automatic void model_cmd(ref slot_t s);
    meter_cfg_t cfg;
    meter_state_t st;
    int unsigned m;
    bit meter_table;
    m = cmd.index;
    meter_table = (cmd.tbl == TBL_METER_CFG || cmd.tbl == TBL_METER_ST);
    if (!meter_table) return;

    rsp_expected = 1'b1;
    rsp_wait = 0;
    rsp_err = CERR_NONE;
    rsp_data = '0;
    rsp_check_data = 1'b0;
    if (m >= meters) begin
      rsp_err = CERR_INDEX;
      return;
    end

    case ({
      cmd.tbl, cmd.op
    })
      {
        TBL_METER_CFG, CMD_READ
      } : begin
        // a lost row is returned as stored, and injection flips code bits only
        rsp_check_data = 1'b1;
        rsp_data[$bits(meter_cfg_t)-1:0] = model.cfg(m);
        if (ecc_exact) expect_read(s, TBL_METER_CFG, m, cfg_flips[m]);
      end
      {
        TBL_METER_CFG, CMD_COMMIT
      } : begin
        cfg = cmd.wdata[$bits(meter_cfg_t)-1:0];
        rsp_err = hm_ref_meter::commit_err(cfg);
        if (rsp_err == CERR_NONE && env_refused(m, cfg)) begin
          rsp_err = CERR_RANGE;
          cover_hit("member commit refused");
        end
        if (rsp_err == CERR_NONE) begin
          s.commit_ok = 1'b1;
          track_rows(s, m, 1'b1, 1'b1, cmd.inject, is_member(m));
          reinit_if_lost(m, restart_time(s));
          if (cfg_poisoned[m]) cover_hit("commit over a lost configuration row");
          model.commit(m, cfg, cmd.wdata[COMMIT_REFILL_BIT], s.op.time_ns, cfg_poisoned[m]);
          note_inject(TBL_METER_CFG, m);
          note_inject(TBL_METER_ST, m);
        end
      end
      {
        TBL_METER_ST, CMD_READ
      } : begin
        track_rows(s, m, 1'b0, 1'b0, 2'b00);
        reinit_if_lost(m, restart_time(s));
        st = model.state(m);
        rsp_check_data = 1'b1;
        rsp_data[$bits(meter_state_t)-1:0] = st;
        rsp_data[$bits(meter_state_t)] = model.latched(m, hm_ref_meter::LATCH_STAGE);
      end
      {
        TBL_METER_ST, CMD_CLEAR
      } : begin
        track_rows(s, m, 1'b1, 1'b0, cmd.inject);
        reinit_if_lost(m, restart_time(s));
        model.clear_latch(m);
        last_clear[m] = longint'(cyc);
        note_clear(m);
        note_inject(TBL_METER_ST, m);
      end
      default: rsp_err = CERR_OP;
    endcase
  endfunction

  // RESET AND INIT SWEEP
  // Reset and the init sweep run here, so the op queued by a test reaches
  // the unit in the first cycle after init.
  task automatic reset_step();
    if (reset_left > 0) begin
      rst_n = 1'b0;
      init_busy = 1'b0;
      init_idx = '0;
      op_in = '0;
      sid_in = '0;
      flt_in = '0;
      gate_in = '0;
      cmd = '0;
      env_member = 1'b0;
      env_latch_set = '0;
      env_latch_meter = '0;
      env_mtr = '0;
      env_mtr_valid = 1'b0;
      foreach (lane_plan[i]) lane_plan[i].set = '0;
      reset_left--;
      if (reset_left == 0) begin
        init_busy = 1'b1;
        rst_n = 1'b1;
        spare_clock_on = 1'b0;
      end
    end else if (init_busy) begin
      init_step(init_rows);
    end
  endtask

  // TIME STAGE AND GATE STAGE OUTPUTS
  function automatic void check_time_stage(slot_t s);
    env_member = s.valid && s.member && s.op.kind == OP_DESC;
    check(mtr_commit == (s.valid && s.commit_ok), $sformatf(
          "o_mtr_commit %0b, expected %0b", mtr_commit, s.valid && s.commit_ok));
    if (!s.valid || !s.grp_check) return;
    for (int k = 0; k < ENV_RANKS; k++) begin
      check(grp_bad[k] == s.grp_bad[k], $sformatf(
            "group row %0d of meter %0d: uncorrectable %0b, expected %0b",
            k,
            s.flt.meter_id,
            grp_bad[k],
            s.grp_bad[k]
            ));
      if (!s.grp_bad[k]) begin
        check(grp_cfg[k] == s.grp_cfg[k], $sformatf(
              "group row %0d: %p, expected %p", k, grp_cfg[k], s.grp_cfg[k]));
      end
    end
  endfunction

  // The charge and the colored flag depend on the gate result, which the
  // driver sets on the falling edge, so they are read at the rising edge.
  always @(posedge clk) begin
    slot_t s;
    if (rst_n && !init_busy && reset_left == 0 && cyc > GATE_DELAY) begin
      s = ring[(cyc+RING-1-GATE_DELAY)%RING];
      if (s.valid && s.op.kind == OP_DESC && s.flt.meter_valid && s.flt.meter_id < meters) begin
        check(colored == s.colorable, $sformatf(
              "meter %0d: o_colored %0b, expected %0b", s.flt.meter_id, colored, s.colorable));
        if (s.charge_check) begin
          check(charge == s.charge, $sformatf(
                "meter %0d length %0d: o_charge %0d, expected %0d",
                s.flt.meter_id,
                s.op.length,
                charge,
                s.charge
                ));
        end
      end
    end
  end

  // DRIVER AND MONITOR
  // Inputs change on the falling edge only, so the tasks below never race
  // the design's sampling edge.
  always @(negedge clk) begin
    slot_t s;
    slot_t done;
    int unsigned gate_slot;
    int unsigned out_slot;
    int unsigned env_slot;

    reset_step();
    if (rst_n && !init_busy) begin
      // outputs of the op driven OUT_DELAY cycles ago
      out_slot = (cyc + RING - OUT_DELAY) % RING;
      done = ring[out_slot];
      check(op_out.valid == done.valid, $sformatf(
            "o_op.valid %0b, expected %0b", op_out.valid, done.valid));
      if (done.valid && op_out.valid) begin
        log_green(done);
        check(op_out == done.op, $sformatf("o_op %p, expected %p", op_out, done.op));
        check(sid_out == done.sid, "o_sid differs from its input");
        check(flt_out == done.flt, "o_flt differs from its input");
        check(gate_out == done.gate, "o_gate differs from its input");
        if (done.env_valid) begin
          check(mtr_out == done.env_mtr, $sformatf(
                "meter %0d t=%0d: result %p, expected the envelope verdict %p",
                done.flt.meter_id,
                done.op.time_ns,
                mtr_out,
                done.env_mtr
                ));
        end else if (done.op.kind == OP_DESC && done.ecc_err) begin
          check(mtr_out.ecc_err, $sformatf(
                "meter %0d t=%0d: ecc_err clear after an uncorrectable row",
                done.flt.meter_id,
                done.op.time_ns
                ));
        end else if (done.op.kind == OP_DESC) begin
          check(mtr_out.metered == done.colored, $sformatf(
                "meter %0d t=%0d: metered %0b, expected %0b",
                done.flt.meter_id,
                done.op.time_ns,
                mtr_out.metered,
                done.colored
                ));
          if (done.colored) begin
            check(mtr_out.color == done.color, $sformatf(
                  "meter %0d t=%0d len=%0d: color %s, expected %s",
                  done.flt.meter_id,
                  done.op.time_ns,
                  done.op.length,
                  mtr_out.color.name(),
                  done.color.name()
                  ));
          end
          check(mtr_out.drop == done.drop, $sformatf(
                "meter %0d t=%0d: drop %0b, expected %0b",
                done.flt.meter_id,
                done.op.time_ns,
                mtr_out.drop,
                done.drop
                ));
          check(!mtr_out.ecc_err, "o_mtr.ecc_err set without an error");
        end
      end
      ring[out_slot].valid = 1'b0;
      if (ecc_rep.corr != '0 || ecc_rep.uncorr != '0) ecc_event();
      check_report(ring[(cyc+RING-ECC_DELAY)%RING]);
      check_latches();
      if (evt_mark_red) mark_red_seen++;

      // The host interface changes the bus at the edge that ends the
      // response cycle, so the unit still samples the old command there.
      if (cmd_release) begin
        cmd = '0;
        cmd_release = 1'b0;
      end

      // response of the command in flight
      if (rsp.valid) begin
        check(rsp_expected, "response without a meter command");
        if (rsp_expected) begin
          check(rsp.err == rsp_err, $sformatf(
                "cmd %s %s %0d: err %s, expected %s",
                cmd.op.name(),
                cmd.tbl.name(),
                cmd.index,
                rsp.err.name(),
                rsp_err.name()
                ));
          if (rsp_check_data) begin
            check(rsp.rdata == rsp_data, $sformatf(
                  "cmd %s %s %0d: rdata %h, expected %h",
                  cmd.op.name(),
                  cmd.tbl.name(),
                  cmd.index,
                  rsp.rdata[199:0],
                  rsp_data[199:0]
                  ));
          end
        end
        rsp_expected = 1'b0;
        cmd_busy = 1'b0;
        cmd_release = 1'b1;
      end else begin
        check(rsp == '0, "response fields not zero while valid is low");
        if (cmd_busy && rsp_expected) begin
          rsp_wait++;
          if (rsp_wait > RSP_TIMEOUT) begin
            fail($sformatf("no response to %s %s %0d", cmd.op.name(), cmd.tbl.name(), cmd.index));
            rsp_expected = 1'b0;
            cmd_busy = 1'b0;
            cmd_release = 1'b1;
          end
        end
      end

      // time stage of the op driven TIME_DELAY cycles ago
      check_time_stage(ring[(cyc+RING-TIME_DELAY)%RING]);

      // gate result of the op driven GATE_DELAY cycles ago
      gate_slot = (cyc + RING - GATE_DELAY) % RING;
      gate_in = ring[gate_slot].valid ? ring[gate_slot].gate : '0;

      // envelope verdict and lane sets
      env_slot = (cyc + RING - ENV_DELAY) % RING;
      env_mtr_valid = ring[env_slot].valid && ring[env_slot].env_valid;
      env_mtr = env_mtr_valid ? ring[env_slot].env_mtr : '0;
      env_latch_set = lane_plan[cyc%RING].set;
      env_latch_meter = lane_plan[cyc%RING].meter;
      latch_events();
      lane_plan[cyc%RING].set = '0;

      // new op into stage 16
      s = pend;
      pend.valid = 1'b0;
      if (s.set_cmd) cmd = s.cmd;
      if (s.valid) model_op(s);
      else s = empty_slot();
      plan_lane();
      op_in = s.valid ? s.op : '0;
      sid_in = s.valid ? s.sid : '0;
      flt_in = s.valid ? s.flt : '0;
      ring[cyc%RING] = s;
      pend.set_cmd = 1'b0;
      count_cycle();
    end
  end

  // STIMULUS HELPERS
  // Sweeps, scrubs and host ops stamped one refresh lag behind the local time
  function automatic void op_fields(ref slot_t s, input int unsigned index);
    s.op.time_ns = now_ns - LAG;
    s.op.local_ns = now_ns;
    s.op.in_range = 1'b1;
    s.op.index = index;
  endfunction

  `include "tb_unit_driver.svh"
  `include "tb_unit_ops.svh"

  function automatic bit in_window(longint unsigned t);
    return t + BEHIND >= now_ns && t <= now_ns + AHEAD;
  endfunction

  function automatic slot_t frame_slot(int unsigned m, longint unsigned t, int unsigned length,
                                       bit dei, bit gate_pass);
    slot_t s;
    s = empty_slot();
    s.valid = 1'b1;
    s.op.valid = 1'b1;
    s.op.kind = OP_DESC;
    s.op.port = $urandom_range(NUM_PORTS - 1);
    s.op.time_ns = t;
    s.op.local_ns = now_ns;
    s.op.in_range = in_window(t);
    s.op.length = length;
    s.op.pcp = $urandom_range(7);
    s.op.dei = dei;
    s.sid.handle_valid = 1'b1;
    s.sid.handle = $urandom_range(NUM_HANDLES - 1);
    s.flt.filter_valid = 1'b1;
    s.flt.filter_id = $urandom_range(NUM_FILTERS - 1);
    s.flt.gate_valid = 1'b1;
    s.flt.gate_id = $urandom_range(NUM_GATES - 1);
    s.flt.meter_valid = 1'b1;
    s.flt.meter_id = m;
    s.gate.pass = gate_pass;
    s.gate.reason = gate_pass ? REASON_NONE : REASON_GATE_CLOSED;
    s.gate.ipv_valid = $urandom_range(1);
    s.gate.ipv = $urandom_range(7);
    return s;
  endfunction

  task automatic frame(int unsigned m, longint unsigned t, int unsigned length, bit dei = 0,
                       bit gate_pass = 1);
    issue(frame_slot(m, t, length, dei, gate_pass));
  endtask

  task automatic commit(int unsigned m, meter_cfg_t cfg, bit refill);
    logic [DATA_W-1:0] data;
    data = '0;
    data[$bits(meter_cfg_t)-1:0] = cfg;
    data[COMMIT_REFILL_BIT] = refill;
    start_cmd(CMD_COMMIT, TBL_METER_CFG, m, data);
  endtask

  task automatic read_state(int unsigned m);
    start_cmd(CMD_READ, TBL_METER_ST, m);
  endtask

  // RANDOM CONFIGURATION
  function automatic longint unsigned rand_rate();
    longint unsigned rate;
    int unsigned decade;
    decade = $urandom_range(7);
    rate   = 64'd1000 + $urandom_range(8999);
    repeat (decade) rate *= 10;
    if (rate > RATE_MAX) rate = RATE_MAX;
    return rate;
  endfunction

  function automatic longint unsigned rand_burst();
    int unsigned bits;
    longint unsigned burst;
    bits  = $urandom_range(24);
    burst = (64'd1 << bits) + $urandom_range((1 << bits) - 1);
    if (burst > BURST_MAX) burst = BURST_MAX;
    if ($urandom_range(9) == 0) burst = BURST_MAX;
    return burst;
  endfunction

  function automatic meter_cfg_t rand_cfg();
    meter_cfg_t cfg;
    cfg = '0;
    cfg.mode = meter_mode_e'($urandom_range(1));
    cfg.cir = rand_rate();
    cfg.eir = rand_rate();
    cfg.cbs = rand_burst();
    cfg.ebs = rand_burst();
    if (cfg.mode == MODE_RFC2698 && cfg.eir < cfg.cir) cfg.eir = cfg.cir;
    if ($urandom_range(3) == 0) cfg.cbs = 64 + $urandom_range(3000);
    if ($urandom_range(3) == 0) cfg.ebs = 64 + $urandom_range(3000);
    cfg.coupling = $urandom_range(1);
    cfg.color_aware = $urandom_range(1);
    cfg.drop_yellow = $urandom_range(3) == 0;
    cfg.mark_red_en = $urandom_range(7) == 0;
    cfg.overhead = $urandom_range(48) - 24;
    if ($urandom_range(1)) cfg.overhead = 0;
    return cfg;
  endfunction

  // Gap that roughly matches the meter's committed rate for one frame
  function automatic longint unsigned rate_gap(int unsigned m, int unsigned length);
    longint unsigned rate;
    longint unsigned span;
    rate = model.cfg(m).cir;
    if (rate == 0) rate = 1000;
    span = (longint'(length) * 64'd8_000_000_000) / rate;
    if (span > (64'd1 << 28)) span = 64'd1 << 28;
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return $urandom_range(40);
      2: return span * 4;
      default: return (span * longint'($urandom_range(200))) / 100;
    endcase
  endfunction

  function automatic int unsigned rand_length();
    case ($urandom_range(
        5
    ))
      0: return 64;
      1: return 1518;
      2: return 1 + $urandom_range(16382);
      default: return 64 + $urandom_range(1454);
    endcase
  endfunction

  // RANDOM TRAFFIC
  // Frames, refreshes, state reads and commits on a few meters. Timestamps
  // lag the local time by up to lag_max, so they arrive out of order.
  task automatic random_traffic(int unsigned ops, int unsigned meters_used, int unsigned lag_max,
                                int unsigned pct_refresh, int unsigned pct_read,
                                int unsigned pct_commit, int unsigned pct_gate_drop);
    for (int unsigned n = 0; n < ops; n++) begin
      int unsigned m;
      int unsigned pick;
      int unsigned length;
      m = $urandom_range(meters_used - 1);
      pick = $urandom_range(99);
      length = rand_length();
      now_ns += rate_gap(m, length) / meters_used;
      if (pick < pct_refresh) begin
        sweep(m);
      end else if (pick < pct_refresh + pct_read && !cmd_busy) begin
        read_state(m);
      end else if (pick < pct_refresh + pct_read + pct_commit && !cmd_busy) begin
        commit(m, rand_cfg(), $urandom_range(1));
      end else begin
        slot_t s;
        longint unsigned lag;
        lag = $urandom_range(lag_max);
        s = frame_slot(m, now_ns - lag, length, $urandom_range(1),
                       $urandom_range(99) >= pct_gate_drop);
        if ($urandom_range(49) == 0) begin
          s.flt.sdu_fail = 1'b1;
          s.gate = '0;
        end
        if ($urandom_range(49) == 0) begin
          s.flt.blocked = 1'b1;
          s.gate = '0;
        end
        if ($urandom_range(49) == 0) s.flt.meter_valid = 1'b0;
        issue(s);
      end
    end
  endtask

  task automatic commit_all(bit refill);
    for (int unsigned m = 0; m < meters; m++) commit(m, rand_cfg(), refill);
    wait_cmd();
  endtask

  task automatic read_all();
    for (int unsigned m = 0; m < meters; m++) begin
      read_state(m);
      start_cmd(CMD_READ, TBL_METER_CFG, m);
    end
    wait_cmd();
  endtask

  // TESTS
  task automatic test_random_modes();
    for (int round = 0; round < 6; round++) begin
      commit_all($urandom_range(1));
      random_traffic(4000, meters, 4400, 3, 3, 1, 10);
      read_all();
    end
  endtask

  // Every mode in turn on meter 0 alone, one op per cycle
  task automatic test_modes_each();
    for (int variant = 0; variant < 32; variant++) begin
      meter_cfg_t cfg;
      cfg = rand_cfg();
      cfg.mode = meter_mode_e'(variant[0]);
      cfg.coupling = variant[1];
      cfg.color_aware = variant[2];
      cfg.drop_yellow = variant[3];
      cfg.mark_red_en = variant[4];
      commit(0, cfg, $urandom_range(1));
      random_traffic(600, 1, 2000, 2, 2, 0, 5);
      start_cmd(CMD_CLEAR, TBL_METER_ST, 0);
      read_state(0);
    end
  endtask

  task automatic test_back_to_back();
    commit_all(1'b1);
    for (int n = 0; n < 6000; n++) begin
      int unsigned pick;
      now_ns += $urandom_range(12);
      pick = $urandom_range(99);
      if (pick < 5) begin
        sweep(0);
      end else if (pick < 8 && !cmd_busy) begin
        read_state(0);
      end else if (pick < 9 && !cmd_busy) begin
        commit(0, rand_cfg(), $urandom_range(1));
      end else begin
        frame(0, now_ns - $urandom_range(300), rand_length() % 400 + 1, $urandom_range(1),
              $urandom_range(9) != 0);
      end
    end
  endtask

  task automatic test_commit_in_flight();
    for (int n = 0; n < 300; n++) begin
      int unsigned m;
      m = $urandom_range(meters - 1);
      now_ns += $urandom_range(20000);
      frame(m, now_ns - $urandom_range(500), rand_length(), $urandom_range(1));
      commit(m, rand_cfg(), $urandom_range(1));
      frame(m, now_ns - $urandom_range(500), rand_length(), $urandom_range(1));
      frame(m, now_ns, rand_length(), $urandom_range(1));
      read_state(m);
    end
  endtask

  // Frames that take the committed bucket exactly to zero
  task automatic test_exact_bucket();
    for (int n = 0; n < 200; n++) begin
      meter_cfg_t cfg;
      int unsigned fill;
      longint unsigned t;
      cfg = rand_cfg();
      cfg.mode = meter_mode_e'($urandom_range(1));
      cfg.cir = 64'd8_000_000_000;  // one octet per nanosecond
      cfg.eir = cfg.mode == MODE_RFC2698 ? RATE_MAX : 0;
      cfg.cbs = 64 + $urandom_range(8000);
      cfg.ebs = BURST_MAX;
      cfg.overhead = 0;
      cfg.color_aware = 1'b0;
      cfg.mark_red_en = 1'b0;
      commit(0, cfg, 1'b1);
      t = now_ns - LAG;
      frame(0, t, cfg.cbs);
      frame(0, t, 1);
      fill = 1 + $urandom_range(cfg.cbs - 1);
      frame(0, t + fill, fill);
      frame(0, t + fill + 5, 6);
      frame(0, t + fill + 5, 5);
      read_state(0);
      now_ns += 20000;
    end
  endtask

  task automatic test_shared_ooo();
    for (int round = 0; round < 4; round++) begin
      meter_cfg_t cfg;
      cfg = rand_cfg();
      cfg.cir = 64'd100_000_000 + $urandom_range(900_000_000);
      cfg.cbs = 1518 + $urandom_range(4000);
      commit(0, cfg, 1'b1);
      for (int n = 0; n < 4000; n++) begin
        slot_t s;
        now_ns += 50 + $urandom_range(100);
        if (n % 2 == 0)
          s = frame_slot(0, now_ns - $urandom_range(200), 64 + $urandom_range(200), 1'b0, 1'b1);
        else
          s = frame_slot(
              0, now_ns - 3000 - $urandom_range(1000), 64 + $urandom_range(200), 1'b0, 1'b1
          );
        s.op.port = n % 2;
        issue(s);
        if (n % 500 == 0) read_state(0);
      end
    end
  endtask

  task automatic test_out_of_range();
    commit_all(1'b0);
    for (int n = 0; n < 4000; n++) begin
      int unsigned m;
      longint unsigned t;
      m = $urandom_range(3);
      now_ns += $urandom_range(3000);
      case ($urandom_range(
          4
      ))
        0: t = now_ns - BEHIND - 1 - $urandom_range(100000);
        1: t = now_ns + AHEAD + 1 + $urandom_range(100000);
        2: t = now_ns + 2 * SEC;
        3: t = now_ns - 2 * SEC;
        default: t = now_ns - $urandom_range(4000);
      endcase
      frame(m, t, rand_length(), $urandom_range(1));
      if (n % 300 == 0) read_state(m);
    end
  endtask

  // Backward and forward steps of the local time by seconds
  task automatic test_rebase();
    commit_all(1'b1);
    for (int round = 0; round < 12; round++) begin
      random_traffic(600, 4, 4000, 5, 2, 0, 5);
      case (round % 3)
        0: now_ns -= 2 * SEC;
        1: now_ns -= 64'd1 << 19;
        default: now_ns += 2 * SEC;
      endcase
      for (int unsigned m = 0; m < 4; m++) begin
        frame(m, now_ns - $urandom_range(100), rand_length());
        read_state(m);
      end
    end

    // exactly at the rebase limit, one past it, and at the elapsed limit
    for (int round = 0; round < 40; round++) begin
      int unsigned m;
      longint unsigned last;
      m = $urandom_range(3);
      last = model.t_last(m);
      now_ns = last - REBASE + 500;
      frame(m, last - REBASE + (round % 2), rand_length());
      frame(m, last - REBASE - 1 + (round % 2), rand_length());
      read_state(m);
      last   = model.t_last(m);
      now_ns = last + ELAPSED_LIMIT + 500;
      frame(m, last + ELAPSED_LIMIT - 1 + (round % 3), rand_length());
      read_state(m);
    end
  endtask

  // A gate-dropped frame still refills; the next frame sees the tokens
  task automatic test_gate_drop_chain();
    meter_cfg_t cfg;
    longint unsigned t0;
    cfg = '0;
    cfg.mode = MODE_MEF;
    cfg.cir = 64'd1_000_000_000;
    cfg.cbs = 100_000;
    commit(0, cfg, 1'b0);
    t0 = now_ns - LAG;
    frame(0, t0 + 1_000, 125, 1'b0, 1'b0);
    frame(0, t0 + 1_500, 125, 1'b0, 1'b1);
    read_state(0);
    for (int n = 0; n < 3000; n++) begin
      int unsigned m;
      m = $urandom_range(1);
      now_ns += $urandom_range(400);
      frame(m, now_ns - $urandom_range(200), rand_length() % 300 + 1, 1'b0, $urandom_range(1));
      if (n % 200 == 0) commit(m, rand_cfg(), 1'b0);
    end
  endtask

  // Refreshes between frames of the same meter, one op per cycle
  task automatic test_sweep_interleave();
    commit_all(1'b0);
    for (int n = 0; n < 6000; n++) begin
      int unsigned m;
      m = $urandom_range(1);
      now_ns += $urandom_range(30);
      if (n % 3 == 1) sweep(m);
      else
        frame(m, now_ns - $urandom_range(LAG + 100), rand_length() % 200 + 1, 1'b0, $urandom_range(7
              ) != 0);
      if (n % 400 == 0) read_state(m);
    end
  endtask

  task automatic test_mark_red();
    for (int round = 0; round < 10; round++) begin
      meter_cfg_t cfg;
      cfg = rand_cfg();
      cfg.cir = 64'd10_000_000;
      cfg.eir = cfg.mode == MODE_RFC2698 ? 64'd20_000_000 : 64'd10_000_000;
      cfg.cbs = 3000;
      cfg.ebs = 3000;
      cfg.mark_red_en = 1'b1;
      commit(round % 2, cfg, 1'b1);
      for (int n = 0; n < 400; n++) begin
        now_ns += $urandom_range(200);
        frame(round % 2, now_ns - $urandom_range(100), 64 + $urandom_range(1400), $urandom_range(1
              ));
        if (n % 50 == 10) start_cmd(CMD_CLEAR, TBL_METER_ST, round % 2);
        if (n % 50 == 20) read_state(round % 2);
      end
    end
  endtask

  // Commits beyond the rate and burst ranges are refused and change nothing
  task automatic test_commit_range();
    for (int n = 0; n < 200; n++) begin
      meter_cfg_t  cfg;
      int unsigned m;
      m   = $urandom_range(meters - 1);
      cfg = rand_cfg();
      case ($urandom_range(
          5
      ))
        0: cfg.cir = RATE_MAX + 1 + $urandom_range(1000);
        1: cfg.eir = RATE_MAX + 1;
        2: cfg.cbs = BURST_MAX + 1 + $urandom_range(1000);
        3: cfg.ebs = BURST_MAX + 1;
        4: begin
          cfg.cir = RATE_MAX;
          cfg.cbs = BURST_MAX;
        end
        default: ;
      endcase
      commit(m, cfg, $urandom_range(1));
      start_cmd(CMD_READ, TBL_METER_CFG, m);
      now_ns += $urandom_range(100000);
      frame(m, now_ns, rand_length(), $urandom_range(1));
      read_state(m);
    end
  endtask

  task automatic test_cmd_errors();
    for (int n = 0; n < 200; n++) begin
      int unsigned m;
      m = $urandom_range(meters - 1);
      commit(m, rand_cfg(), $urandom_range(1));
      start_cmd(CMD_READ, TBL_METER_CFG, m);
      start_cmd(CMD_WRITE, TBL_METER_CFG, m);
      start_cmd(CMD_CLEAR, TBL_METER_CFG, m);
      start_cmd(CMD_READ_CLEAR, TBL_METER_ST, m);
      start_cmd(CMD_COMMIT, TBL_METER_ST, m);
      start_cmd(CMD_READ, TBL_METER_ST, meters + $urandom_range(100));
      start_cmd(CMD_COMMIT, TBL_METER_CFG, meters);
      now_ns += $urandom_range(100000);
      frame(m, now_ns, rand_length(), $urandom_range(1));
      read_state(m);
    end
  endtask

  // Injected code bits on commits and clears. One bit is corrected and
  // changes no result. Two bits in the state row restart the meter empty
  // at the time of the op that reads it, and drop that frame.
  task automatic test_ecc_inject();
    commit_all(1'b1);
    for (int unsigned m = 0; m < 6; m++) begin
      inject_bits = m % 2 == 0 ? 2'b01 : 2'b10;
      if (m < 4) commit(m, rand_cfg(), 1'b1);
      else start_cmd(CMD_CLEAR, TBL_METER_ST, m);
      wait_cmd();
      inject_bits = 2'b00;
      idle(12);
      for (int n = 0; n < 40; n++) begin
        now_ns += $urandom_range(2_000);
        if (n % 10 == 5) sweep(m);
        else frame(m, now_ns - $urandom_range(300), rand_length(), $urandom_range(1));
      end
      read_state(m);
      start_cmd(CMD_READ, TBL_METER_CFG, m);
    end

    // state row only, read first by a frame or by a refresh
    for (int unsigned m = 6; m < 12; m++) begin
      longint unsigned t;
      inject_bits = 2'b11;
      start_cmd(CMD_CLEAR, TBL_METER_ST, m);
      wait_cmd();
      inject_bits = 2'b00;
      idle(12);
      now_ns += $urandom_range(20_000);
      t = now_ns - $urandom_range(300);
      if (m % 2 == 0) frame(m, t, rand_length());
      else sweep(m);
      idle(12);
      // The read comes later than the restart time, so a row lost again
      // restarts at a time that the read shows.
      now_ns += 1_000 + $urandom_range(1_000);
      read_state(m);
      for (int n = 0; n < 30; n++) begin
        now_ns += $urandom_range(3_000);
        frame(m, now_ns - $urandom_range(300), rand_length(), $urandom_range(1));
      end
      read_state(m);
    end

    // both rows of a commit, until a clean commit with refill
    for (int unsigned m = 12; m < 16 && m < meters; m++) begin
      inject_bits = 2'b11;
      commit(m, rand_cfg(), m % 2);
      wait_cmd();
      inject_bits = 2'b00;
      idle(12);
      now_ns += $urandom_range(20_000);
      frame(m, now_ns - $urandom_range(300), rand_length());
      idle(12);
      read_state(m);
      frame(m, now_ns - $urandom_range(300), rand_length());
      idle(12);
      commit(m, rand_cfg(), 1'b1);
      wait_cmd();
      idle(12);
      now_ns += 1_000;
      for (int n = 0; n < 30; n++) begin
        now_ns += $urandom_range(3_000);
        frame(m, now_ns - $urandom_range(300), rand_length(), $urandom_range(1));
      end
      read_state(m);
    end

    wait_cmd();
    idle(OUT_DELAY + 4);
    foreach (inject_kind[key]) check(ecc_seen.exists(key), {"no ECC event on ", key});
    $display("rows injected %0d, with events %0d", inject_kind.num(), ecc_seen.num());
  endtask

  // Reset with ops and a command in flight, then the given op in the
  // first cycle after init
  task automatic reset_mid_traffic(slot_t first);
    reset_left = 5;
    wait (!rst_n);
    @(posedge clk);
    pend = empty_slot();
    foreach (ring[i]) ring[i] = empty_slot();
    cmd_busy = 1'b0;
    cmd_release = 1'b0;
    rsp_expected = 1'b0;
    model = new(meters);
    foreach (cfg_poisoned[m]) cfg_poisoned[m] = 1'b0;
    foreach (state_poisoned[m]) state_poisoned[m] = 1'b0;
    mark_red_expected = mark_red_seen;
    foreach (ref_latch[m]) ref_latch[m] = 1'b0;
    clear_log.delete();
    probes.delete();
    pend = first;
    wait (rst_n && !init_busy);
    next();
  endtask

  task automatic test_reset_traffic();
    for (int round = 0; round < 4; round++) begin
      slot_t first;
      int unsigned m;
      commit_all(1'b1);
      random_traffic(1000 + $urandom_range(1000), meters, 4400, 3, 3, 1, 10);
      wait_cmd();
      if (round % 2 == 0) commit($urandom_range(meters - 1), rand_cfg(), 1'b1);
      else read_state($urandom_range(meters - 1));
      for (int n = 0; n < 4; n++) begin
        now_ns += 100;
        frame($urandom_range(meters - 1), now_ns - $urandom_range(300), rand_length());
      end
      m = $urandom_range(meters - 1);
      now_ns += 1_000;
      first = frame_slot(m, now_ns - $urandom_range(300), rand_length(), 1'b0, 1'b1);
      reset_mid_traffic(first);
      read_all();
      commit(m, rand_cfg(), 1'b1);
      random_traffic(500, 4, 4400, 3, 3, 1, 10);
    end
  endtask

  // Full size: every meter committed, traffic over all of them
  task automatic test_full_size();
    commit_all(1'b1);
    random_traffic(6000, meters, 4400, 2, 2, 1, 10);
    for (int n = 0; n < 600; n++) begin
      int unsigned m;
      m = n % 3 == 0 ? 0 : (n % 3 == 1 ? meters / 2 - 1 : meters - 1);
      now_ns += $urandom_range(20);
      frame(m, now_ns - $urandom_range(300), rand_length() % 400 + 1, $urandom_range(1));
    end
  endtask

  // Scrub ops between frames, refreshes and commits of the same meters at
  // one op per cycle, on rows with and without a corrected error. A scrub
  // changes no result.
  task automatic test_scrub_interleave();
    commit_all(1'b0);
    for (int unsigned m = 0; m < 2; m++) begin
      inject_bits = 2'b01;
      commit(m, rand_cfg(), 1'b1);
      wait_cmd();
      inject_bits = 2'b00;
    end
    for (int n = 0; n < 6000; n++) begin
      int unsigned m;
      m = $urandom_range(3);
      now_ns += $urandom_range(30);
      case (n % 4)
        1: scrub(m);
        2: if (n % 40 == 2) sweep(m);
 else scrub($urandom_range(meters - 1));
        3: begin
          if ($urandom_range(19) == 0 && !cmd_busy) commit(m, rand_cfg(), $urandom_range(1));
          else frame(m, now_ns - $urandom_range(LAG + 100), rand_length() % 200 + 1);
        end
        default: begin
          frame(m, now_ns - $urandom_range(LAG + 100), rand_length() % 200 + 1, $urandom_range(1),
                $urandom_range(7) != 0);
        end
      endcase
      if (n % 500 == 0 && !cmd_busy) read_state(m);
    end
  endtask

  // Injected code bits on a clear or a commit, then frames of the same meter
  // one per cycle after a gap of 0 to 9 cycles, so that every frame gets
  // the row by forwarding or from the RAM. Every event is counted.
  task automatic test_ecc_forward();
    commit_all(1'b1);
    idle(OUT_DELAY + 4);
    foreach (state_flips[m]) begin
      state_flips[m] = 2'b00;
      cfg_flips[m]   = 2'b00;
    end
    ecc_exact = 1'b1;
    for (int round = 0; round < 80; round++) begin
      int unsigned m;
      int unsigned gap;
      bit on_commit;
      m = round % 8;
      gap = (round / 4) % 10;
      on_commit = (round / 2) % 2 == 1;
      if (round % 2 == 1) inject_bits = 2'b11;
      else inject_bits = gap % 2 == 0 ? 2'b01 : 2'b10;
      now_ns += 5_000;
      if (on_commit) commit(m, rand_cfg(), 1'b1);
      else start_cmd(CMD_CLEAR, TBL_METER_ST, m);
      inject_bits = 2'b00;
      idle(gap);
      for (int n = 0; n < 4; n++) begin
        now_ns += $urandom_range(40);
        frame(m, now_ns - $urandom_range(300), rand_length(), $urandom_range(1));
      end
      wait_cmd();

      // a clean commit rewrites the configuration row
      if (on_commit) begin
        now_ns += 1_000;
        commit(m, rand_cfg(), 1'b1);
        wait_cmd();
        for (int n = 0; n < 2; n++) begin
          now_ns += 1_000;
          frame(m, now_ns - $urandom_range(300), rand_length(), $urandom_range(1));
        end
      end
      idle(OUT_DELAY + 4);
    end
    check(ecc_ops_checked > 0, "no op reported an injected row");
    ecc_exact = 1'b0;
  endtask

  // A state row with two flipped code bits is first read by an out-of-range
  // descriptor, stale or ahead, from the RAM or by forwarding. The in-range
  // frames that follow and the state read show where the meter restarted.
  task automatic test_ecc_stale_reinit();
    commit_all(1'b1);
    for (int round = 0; round < 64; round++) begin
      meter_cfg_t cfg;
      int unsigned m;
      int unsigned gap;
      longint unsigned t;
      string kind;
      m = round % 8;
      gap = (round / 4) % 12;
      cfg = rand_cfg();
      cfg.cir = 64'd100_000_000 + $urandom_range(900_000_000);
      cfg.cbs = 64 + $urandom_range(3000);
      now_ns += 200_000;
      commit(m, cfg, 1'b1);
      wait_cmd();

      inject_bits = 2'b11;
      start_cmd(CMD_CLEAR, TBL_METER_ST, m);
      inject_bits = 2'b00;
      idle(gap);
      now_ns += $urandom_range(200);
      case (round % 4)
        0: begin
          t = now_ns - BEHIND - 1 - $urandom_range(100_000);
          kind = "behind";
        end
        1: begin
          t = now_ns - 2 * SEC - $urandom_range(1_000);
          kind = "seconds behind";
        end
        2: begin
          t = now_ns - BEHIND - 1;
          kind = "one past the window";
        end
        default: begin
          t = now_ns + AHEAD + 1 + $urandom_range(100_000);
          kind = "ahead";
        end
      endcase
      check(!in_window(t), $sformatf("stale time %0d is in range", t));
      frame(m, t, rand_length(), $urandom_range(1));

      for (int n = 0; n < 12; n++) begin
        now_ns += $urandom_range(400);
        frame(m, now_ns - $urandom_range(300), 64 + $urandom_range(200), $urandom_range(1));
      end
      wait_cmd();
      read_state(m);
      cover_hit($sformatf("stale reinit %s, %s", kind, gap < 8 ? "forwarded" : "from the RAM"));
    end
  endtask

  // The same lost state row first read by a host read, a clear, a commit
  // without refill, a scrub or a refresh, then frames that lag the local
  // time and a read of the state
  task automatic test_ecc_reinit_ops();
    string reader[5] = '{"host read", "clear", "commit", "scrub", "refresh"};
    commit_all(1'b1);
    for (int round = 0; round < 60; round++) begin
      meter_cfg_t  cfg;
      int unsigned m;
      int unsigned gap;
      int unsigned kind;
      m = round % 8;
      kind = round % 5;
      gap = (round / 5) % 12;
      cfg = rand_cfg();
      cfg.cir = 64'd100_000_000 + $urandom_range(900_000_000);
      cfg.cbs = 64 + $urandom_range(3000);
      now_ns += 200_000;
      commit(m, cfg, 1'b1);
      wait_cmd();

      inject_bits = 2'b11;
      start_cmd(CMD_CLEAR, TBL_METER_ST, m);
      inject_bits = 2'b00;
      idle(gap);
      now_ns += $urandom_range(200);
      case (kind)
        0: read_state(m);
        1: start_cmd(CMD_CLEAR, TBL_METER_ST, m);
        2: commit(m, rand_cfg(), 1'b0);
        3: scrub(m);
        default: sweep(m);
      endcase

      for (int n = 0; n < 12; n++) begin
        now_ns += $urandom_range(400);
        frame(m, now_ns - $urandom_range(300), 64 + $urandom_range(200), $urandom_range(1));
      end
      wait_cmd();
      read_state(m);
      cover_hit($sformatf("lost row first read by %s", reader[kind]));
    end
  endtask

  // Green charge of the logged frames in every window between two of them
  // against CBS plus CIR times the window, in nano-bits
  function automatic void check_green_bound(meter_cfg_t cfg, string what);
    logic [127:0] green;
    logic [127:0] limit;
    foreach (green_log[a]) begin
      foreach (green_log[b]) begin
        if (green_log[b].t < green_log[a].t) continue;
        green = '0;
        foreach (green_log[k]) begin
          if (green_log[k].t >= green_log[a].t && green_log[k].t <= green_log[b].t) begin
            green += 128'(green_log[k].length) * 128'(64'd8_000_000_000);
          end
        end
        limit = 128'(cfg.cbs) * 128'(64'd8_000_000_000)
            + 128'(cfg.cir) * 128'(green_log[b].t - green_log[a].t);
        check(green <= limit, $sformatf(
              "%s: %0d green nano-bits in [%0d, %0d], bound %0d",
              what,
              green,
              green_log[a].t,
              green_log[b].t,
              limit
              ));
      end
    end
  endfunction

  // A full meter gives its whole burst to one frame, then loses its state
  // row. A frame (variant 0) or a refresh (variant 1) finds the row, and a
  // frame 500 ns after the first one must not see refill from before the
  // restart. Refill resumes from the restart time.
  task automatic test_ecc_restart_bound();
    meter_cfg_t cfg;
    cfg = '0;
    cfg.mode = MODE_MEF;
    cfg.cir = 64'd1_000_000_000;
    cfg.cbs = 1_500;
    for (int unsigned variant = 0; variant < 2; variant++) begin
      int unsigned m;
      longint unsigned base;
      longint unsigned restart;
      m = variant;
      base = now_ns + 1_000_000;
      green_log.delete();
      watch_meter = m;
      watch_green = 1'b1;

      now_ns = base;
      commit(m, cfg, 1'b1);
      wait_cmd();
      now_ns = base + 3_000;
      frame(m, base, 1_500);

      inject_bits = 2'b11;
      start_cmd(CMD_CLEAR, TBL_METER_ST, m);
      inject_bits = 2'b00;
      wait_cmd();

      now_ns  = base + 3_200;
      restart = now_ns + AHEAD;
      if (variant == 0) frame(m, base - 500, 64);
      else sweep(m);
      now_ns = base + 3_300;
      frame(m, base + 500, variant == 0 ? 125 : 600);

      now_ns = restart + 1_000;
      frame(m, now_ns, 125);
      frame(m, now_ns, 1);
      read_state(m);
      wait_cmd();
      idle(OUT_DELAY + 4);
      watch_green = 1'b0;

      check(green_log.size() == 2, $sformatf(
            "%s restart: %0d green frames, expected the first and the one after the restart",
            variant == 0 ? "frame" : "refresh",
            green_log.size()
            ));
      check_green_bound(cfg, variant == 0 ? "frame restart" : "refresh restart");
      cover_hit(variant == 0 ? "restart bound by a frame" : "restart bound by a refresh");
    end
  endtask

  // Meter 3 restarts empty at t0 with its configuration row lost. Frames,
  // a refresh, reads and a scrub leave it as it is. A commit at t0 + 0.1 s
  // rewrites the row, and the frames 1 us later get 1 us of refill at the
  // new rate. Meter 4 takes a commit with refill over a lost row just after
  // its state restarted ahead of the commit time.
  task automatic test_ecc_cfg_uncorr();
    localparam longint unsigned TENTH = SEC / 10;
    meter_cfg_t idle_cfg;
    meter_cfg_t new_cfg;
    longint unsigned t0;
    logic [127:0] green;
    idle_cfg = '0;
    idle_cfg.mode = MODE_MEF;
    idle_cfg.cbs = 1_500;
    idle_cfg.ebs = 1_500;
    new_cfg = '0;
    new_cfg.mode = MODE_MEF;
    new_cfg.cir = 64'd1_000_000_000;
    new_cfg.cbs = 100_000;
    t0 = (now_ns / SEC + 2) * SEC;

    // both rows lost, then a clear restarts the state row at t0
    now_ns = t0 - 60_000;
    commit(3, idle_cfg, 1'b0);
    wait_cmd();
    inject_bits = 2'b11;
    now_ns = t0 - 30_000;
    commit(3, idle_cfg, 1'b0);
    inject_bits = 2'b00;
    wait_cmd();
    now_ns = t0 - AHEAD;
    start_cmd(CMD_CLEAR, TBL_METER_ST, 3);
    wait_cmd();
    check(model.t_last(3) == t0 && model.c_bucket(3) == 0, "meter 3 is not empty at t0");

    // ops on the lost configuration row
    now_ns = t0 + TENTH / 2;
    frame(3, now_ns - 200, 500);
    sweep(3);
    frame(3, now_ns, 64, 1'b0, 1'b0);
    start_cmd(CMD_READ, TBL_METER_CFG, 3);
    read_state(3);
    scrub(3);
    wait_cmd();

    // the commit rewrites the row
    now_ns = t0 + TENTH + LAG;
    commit(3, new_cfg, 1'b0);
    wait_cmd();
    read_state(3);
    wait_cmd();
    idle(OUT_DELAY + 4);

    green_log.delete();
    watch_meter = 3;
    watch_green = 1'b1;
    now_ns = t0 + TENTH + 1_000;
    frame(3, now_ns, 1_000);
    frame(3, now_ns, 125);
    frame(3, now_ns, 1);
    read_state(3);
    wait_cmd();
    idle(OUT_DELAY + 4);
    watch_green = 1'b0;
    green = '0;
    foreach (green_log[k]) green += 128'(green_log[k].length);
    check(green == 125, $sformatf(
          "%0d green octets 1 us after the commit over a lost row, expected 125", green));

    // meter 4: commit with refill while the restart time is ahead of it
    now_ns += 100_000;
    commit(4, idle_cfg, 1'b0);
    wait_cmd();
    inject_bits = 2'b11;
    commit(4, idle_cfg, 1'b0);
    inject_bits = 2'b00;
    wait_cmd();
    now_ns += 2_000;
    frame(4, now_ns - 300, 200);
    commit(4, new_cfg, 1'b1);
    wait_cmd();
    read_state(4);
    for (int n = 0; n < 20; n++) begin
      now_ns += $urandom_range(2_000);
      frame(4, now_ns - $urandom_range(300), 64 + $urandom_range(1_400));
    end
    read_state(4);
    start_cmd(CMD_READ, TBL_METER_CFG, 4);
  endtask

  function automatic longint unsigned rand_upto(longint unsigned limit);
    longint unsigned value;
    value = {$urandom, $urandom};
    return limit == 64'hFFFF_FFFF_FFFF_FFFF ? value : value % (limit + 1);
  endfunction

  // Coupled CIR/EIR meter whose committed overflow takes the excess bucket
  // to EBS less one nano-bit, to EBS and one past it. The buckets are first
  // drained by a green and a yellow frame, then a refill over span ns brings
  // in exactly the drained bits plus the offset. A yellow frame charging
  // exactly EBS then shows whether the bucket is full.
  task automatic test_excess_boundary();
    localparam longint unsigned NB_PER_OCTET = 64'd8_000_000_000;
    localparam int unsigned MAX_LENGTH = (1 << LEN_W) - 1;
    for (int round = 0; round < 150; round++) begin
      meter_cfg_t cfg;
      int unsigned m;
      int signed offset;
      longint unsigned span;
      longint unsigned octets;
      longint unsigned total;
      longint unsigned rate;
      longint unsigned cir_low;
      longint unsigned cir_high;
      int unsigned from_c;
      int unsigned from_e;
      int unsigned c_room;
      longint unsigned t0;

      m = round % 4;
      offset = round % 3 - 1;

      // span coprime with 8 x 10^9, so some drain meets every offset
      if (round < 30) begin
        span = 1;
      end else begin
        span = 3 + 2 * $urandom_range(498);
        if (span % 5 == 0) span += 2;
      end
      octets = 2 + rand_upto(8 * span - 2);
      forever begin
        total = octets * NB_PER_OCTET + longint'(offset);
        if (total % span == 0) break;
        octets++;
      end
      rate = total / span;

      // the committed bucket must overflow, so CIR alone covers its drain
      c_room = 5 * span - 1;
      from_c = $urandom_range(octets - 1 < c_room ? octets - 1 : c_room);
      from_e = octets - from_c;
      cir_low = (longint'(from_c) * NB_PER_OCTET + span - 1) / span;
      if (rate > RATE_MAX && rate - RATE_MAX > cir_low) cir_low = rate - RATE_MAX;
      cir_high = rate < RATE_MAX ? rate : RATE_MAX;

      cfg = '0;
      cfg.mode = MODE_MEF;
      cfg.coupling = 1'b1;
      cfg.color_aware = 1'b1;
      cfg.drop_yellow = $urandom_range(1);
      cfg.cir = cir_low + rand_upto(cir_high - cir_low);
      cfg.eir = rate - cfg.cir;
      cfg.cbs = from_c + ($urandom_range(1) ? $urandom_range(3000) : rand_upto(BURST_MAX - from_c));
      if (cfg.cbs == 0) cfg.cbs = 1;
      cfg.ebs = from_e + $urandom_range(MAX_LENGTH - from_e);

      now_ns += 20_000;
      commit(m, cfg, 1'b1);
      t0 = now_ns - LAG;
      if (from_c > 0) frame(m, t0, from_c, 1'b0);
      frame(m, t0, from_e, 1'b1);
      if (round % 2 == 0) begin
        frame(m, t0 + span, cfg.ebs, 1'b1);
      end else begin
        frame(m, t0 + span, rand_length(), 1'b1, 1'b0);
        frame(m, t0 + span, cfg.ebs, 1'b1);
      end
      read_state(m);
      cover_hit($sformatf("excess overflow offset %0d", offset));
    end
  endtask

  // Group 1 enabled as an envelope, group 0 standalone. Members are stepped
  // but not colored, take the verdict given at stage 32 when there is one,
  // refuse RFC 2698 and low rates, and take latch sets from the lanes, of
  // which those older than a clear of their meter are dropped.
  function automatic meter_cfg_t member_cfg();
    meter_cfg_t cfg;
    cfg = rand_cfg();
    cfg.mode = MODE_MEF;
    cfg.mark_red_en = 1'b1;
    case ($urandom_range(
        5
    ))
      0: cfg.mode = MODE_RFC2698;
      1: cfg.cir = 1 + $urandom_range(ENV_RATE_MIN - 2);
      2: cfg.eir = ENV_RATE_MIN - 1;
      3: begin
        cfg.cir = 0;
        cfg.eir = ENV_RATE_MIN;
      end
      default: ;
    endcase
    return cfg;
  endfunction

  // A command on an envelope table. The envelope answers it, so no response
  // is awaited here.
  task automatic env_table_cmd(cmd_op_e op, table_e tbl, int unsigned index,
                               logic [DATA_W-1:0] wdata = '0);
    slot_t s;
    wait_cmd();
    s = empty_slot();
    s.set_cmd = 1'b1;
    s.cmd.op = op;
    s.cmd.tbl = tbl;
    s.cmd.index = index;
    s.cmd.wdata = wdata;
    issue(s);
    s.set_cmd = 1'b0;
    s.valid = 1'b1;
    s.op.valid = 1'b1;
    s.op.kind = OP_HOST;
    op_fields(s, index);
    issue(s);
    s = empty_slot();
    s.set_cmd = 1'b1;
    issue(s);
  endtask

  task automatic env_table_read(table_e tbl, int unsigned index);
    env_table_cmd(CMD_READ, tbl, index);
  endtask

  // Ops driven in consecutive cycles, returning the cycle of the first
  task automatic issue_run(slot_t run[$], output longint unsigned first);
    first = 0;
    foreach (run[i]) begin
      issue(run[i]);
      if (i == 0) first = cyc - 1;
    end
  endtask

  // A clear of meter m whose command is set in run[at - 1] and whose op is
  // run[at]
  function automatic void place_clear(ref slot_t run[$], input int unsigned at, int unsigned m);
    while (run.size() <= at) run.push_back(empty_slot());
    run[at-1].set_cmd = 1'b1;
    run[at-1].cmd = '0;
    run[at-1].cmd.op = CMD_CLEAR;
    run[at-1].cmd.tbl = TBL_METER_ST;
    run[at-1].cmd.index = m;
    run[at-1].cmd.inject = inject_bits;
    run[at] = other_slot(OP_HOST, m);
  endfunction

  function automatic slot_t red_frame(int unsigned m);
    slot_t s;
    s = frame_slot(m, now_ns - 100, 100, 1'b0, 1'b1);
    s.red_lane = 1'b1;
    return s;
  endfunction

  // Clears of member k against frames of the same member close to them.
  // Cycles count from stage 16, and a member k op tests the latch in cycle
  // disp + 8 + k. The expected values follow from the rule that a clear acts
  // in cycle disp(C) + 8 + k.
  task automatic clear_order_cases();
    for (int unsigned k = 0; k < ENV_RANKS; k++) begin
      int unsigned m;
      m = ENV_RANKS + k;

      // A frame dispatched 1 to 3 cycles before the clear finds the latch
      // that an old red frame set, and the latch is clear after the clear.
      for (int unsigned delta = 1; delta <= 3; delta++) begin
        slot_t run[$];
        longint unsigned first;
        longint unsigned act;
        issue(red_frame(m));
        idle(24);
        wait_cmd();
        run.delete();
        run.push_back(frame_slot(m, now_ns - 50, 64, 1'b0, 1'b1));
        place_clear(run, delta, m);
        cmd_busy = 1'b1;
        issue_run(run, first);
        act = first + delta + TEST_DELAY + k;
        probe(first + TEST_DELAY + k, m, 1'b1, $sformatf(
              "a frame %0d cycles before the clear tests the latch before it acts", delta));
        probe(act, m, 1'b1, "the latch holds until the clear acts");
        probe(act + 1, m, 1'b0, "the clear has acted");
        cover_hit($sformatf("frame %0d cycles before a clear of member %0d", delta, k));
        wait_cmd();
        idle(24);
      end

      // A red frame 4 + k cycles before the clear sets the latch in the
      // cycle in which the clear reaches the bucket stage. The set comes
      // before the clear acts for k > 0, so it raises the event, and a frame
      // dispatched 5 cycles after the red one finds it.
      begin
        slot_t run[$];
        longint unsigned first;
        int unsigned events;
        events = mark_red_seen;
        run.delete();
        run.push_back(red_frame(m));
        if (k >= 2) begin
          while (run.size() <= 5) run.push_back(empty_slot());
          run[5] = frame_slot(m, now_ns - 50, 64, 1'b0, 1'b1);
        end
        place_clear(run, 4 + k, m);
        cmd_busy = 1'b1;
        issue_run(run, first);
        if (k >= 2) begin
          probe(first + 5 + TEST_DELAY + k, m, 1'b1,
                "a frame between the red frame and the clear finds the set");
        end
        probe(first + 4 + k + TEST_DELAY + k + 1, m, 1'b0, "the clear has acted");
        wait_cmd();
        idle(OUT_DELAY + 8);
        check(mark_red_seen - events == (k > 0 ? 1 : 0), $sformatf(
              "member %0d: %0d mark-all-red events for a set in the bucket stage of the clear",
              k,
              mark_red_seen - events
              ));
      end
    end
  endtask

  task automatic test_envelope();
    commit_all(1'b1);
    env_enable[1] = 1'b1;
    for (int unsigned m = ENV_RANKS; m < 2 * ENV_RANKS; m++) begin
      meter_cfg_t cfg;
      cfg = member_cfg();
      cfg.mode = MODE_MEF;
      cfg.cir = ENV_RATE_MIN + $urandom_range(100000);
      cfg.eir = 0;
      commit(m, cfg, 1'b1);
    end
    clear_order_cases();
    env_verdict_pct = 75;
    lane_pct = 60;
    for (int n = 0; n < 6000; n++) begin
      int unsigned m;
      int unsigned pick;
      m = $urandom_range(2 * ENV_RANKS - 1);
      pick = $urandom_range(99);
      now_ns += $urandom_range(200);
      if (pick < 4) begin
        sweep(m);
      end else if (pick < 8 && !cmd_busy) begin
        start_cmd(CMD_CLEAR, TBL_METER_ST, m);
      end else if (pick < 11 && !cmd_busy) begin
        read_state(m);
      end else if (pick < 14 && !cmd_busy) begin
        commit(m, member_cfg(), $urandom_range(1));
      end else if (pick < 16 && !cmd_busy) begin
        if ($urandom_range(1) == 0) env_table_read(TBL_ENV_CFG, $urandom_range(meters / ENV_RANKS));
        else env_table_read(TBL_ENV_ST, $urandom_range(2 * meters / ENV_RANKS));
      end else begin
        frame(m, now_ns - $urandom_range(300), 64 + $urandom_range(1400), $urandom_range(1),
              $urandom_range(9) != 0);
      end
    end
    lane_pct = 0;
  endtask

  // Injected code bits in member rows with group 1 enabled and groups 0 and
  // 2 standalone. Every op must report exactly the rows it reads with an
  // error: a descriptor or a commit on an enabled member, an envelope commit
  // with its enable bit and an envelope reset all four member rows of the
  // group, and every other op its own rows. The ops follow the injecting
  // commit after 0 to 9 cycles, so the rows come by commit forwarding or
  // from the RAM, and a bad row counts again on every read until a clean
  // commit rewrites it.
  function automatic meter_cfg_t env_ok_cfg();
    meter_cfg_t cfg;
    cfg = rand_cfg();
    cfg.mode = MODE_MEF;
    return cfg;
  endfunction

  task automatic test_envelope_ecc();
    logic [DATA_W-1:0] data;
    for (int unsigned m = 0; m < meters; m++) commit(m, env_ok_cfg(), 1'b1);
    wait_cmd();
    env_enable[1] = 1'b1;
    idle(OUT_DELAY + 4);
    foreach (state_flips[m]) begin
      state_flips[m] = 2'b00;
      cfg_flips[m]   = 2'b00;
    end
    ecc_exact = 1'b1;
    for (int round = 0; round < 150; round++) begin
      int unsigned group;
      int unsigned target;
      int unsigned gap;
      group = round % 3;
      target = group * ENV_RANKS + (round / 3) % ENV_RANKS;
      gap = (round / 12) % 10;
      if (round % 2 == 1) inject_bits = 2'b11;
      else inject_bits = gap % 2 == 0 ? 2'b01 : 2'b10;
      now_ns += 5_000;
      commit(target, env_ok_cfg(), 1'b1);
      inject_bits = 2'b00;
      idle(gap);

      // frames and refreshes on the group and on a standalone meter
      for (int n = 0; n < 6; n++) begin
        int unsigned m;
        m = group * ENV_RANKS + $urandom_range(ENV_RANKS - 1);
        now_ns += $urandom_range(40);
        case ($urandom_range(
            5
        ))
          0: sweep(m);
          1: frame($urandom_range(ENV_RANKS - 1), now_ns - $urandom_range(300), rand_length());
          default: frame(m, now_ns - $urandom_range(300), rand_length(), $urandom_range(1));
        endcase
      end
      wait_cmd();

      // host ops that read the group rows or only their own
      data = '0;
      data[$bits(env_cfg_t)] = $urandom_range(1);
      case ($urandom_range(
          7
      ))
        0: env_table_cmd(CMD_COMMIT, TBL_ENV_CFG, group, data);
        1: env_table_cmd(CMD_RESET, TBL_ENV_ST, 2 * group + $urandom_range(1));
        2: env_table_read(TBL_ENV_CFG, group);
        3: env_table_read(TBL_ENV_ST, 2 * group + $urandom_range(1));
        4: start_cmd(CMD_READ, TBL_METER_CFG, group * ENV_RANKS + $urandom_range(ENV_RANKS - 1));
        5: read_state(group * ENV_RANKS + $urandom_range(ENV_RANKS - 1));
        6: start_cmd(CMD_CLEAR, TBL_METER_ST, group * ENV_RANKS + $urandom_range(ENV_RANKS - 1));
        default: commit(group * ENV_RANKS + $urandom_range(ENV_RANKS - 1), env_ok_cfg(), 1'b0);
      endcase
      now_ns += 1_000;
      frame(group * ENV_RANKS + $urandom_range(ENV_RANKS - 1), now_ns - 100, rand_length());
      wait_cmd();

      // a clean commit rewrites the row now and then
      if (round % 4 == 3) begin
        now_ns += 1_000;
        commit(target, env_ok_cfg(), 1'b1);
        wait_cmd();
      end
      idle(OUT_DELAY + 4);
      cover_hit($sformatf(
                "group rows after an injected commit, %s group, gap %0d",
                group == 1 ? "enabled" : "standalone",
                gap
                ));
    end
    check(ecc_ops_checked > 0, "no op reported an injected row");
    ecc_exact = 1'b0;
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_modes";
    full_size = test_name == "full_size";
    meters = full_size ? FULL_METERS : METERS;
    init_rows = 2 * meters;
    model = new(meters);
    cfg_poisoned = new[meters];
    state_poisoned = new[meters];
    state_flips = new[meters];
    cfg_flips = new[meters];
    last_clear = new[meters];
    ref_latch = new[meters];
    ecc_ops_checked = 0;
    foreach (last_clear[m]) last_clear[m] = -64'sd1000;
    env_enable = '0;
    env_verdict_pct = 0;
    lane_pct = 0;
    ecc_exact = 1'b0;
    checks = 0;
    errors = 0;
    cyc = 0;
    now_ns = 64'd1_000 * SEC;
    pend = empty_slot();
    foreach (ring[i]) ring[i] = empty_slot();
    cmd_busy = 1'b0;
    cmd_release = 1'b0;
    rsp_expected = 1'b0;
    mark_red_expected = 0;
    mark_red_seen = 0;
    colored_count = 0;
    color_count = '{0, 0, 0};
    inject_bits = 2'b00;
    watch_green = 1'b0;
    watch_meter = 0;
    spare_clock_on = 1'b1;
    reset_left = 5;
    rst_n = 1'b0;
    init_busy = 1'b0;
    init_idx = '0;
    op_in = '0;
    sid_in = '0;
    flt_in = '0;
    gate_in = '0;
    cmd = '0;

    // reset and init sweep, run by the driver
    wait (rst_n && !init_busy);
    next();

    case (test_name)
      "random_modes": test_random_modes();
      "modes_each": test_modes_each();
      "back_to_back": test_back_to_back();
      "commit_in_flight": test_commit_in_flight();
      "exact_bucket": test_exact_bucket();
      "shared_ooo": test_shared_ooo();
      "out_of_range": test_out_of_range();
      "rebase": test_rebase();
      "gate_drop_chain": test_gate_drop_chain();
      "sweep_interleave": test_sweep_interleave();
      "mark_red": test_mark_red();
      "commit_range": test_commit_range();
      "cmd_errors": test_cmd_errors();
      "ecc_inject": test_ecc_inject();
      "reset_traffic": test_reset_traffic();
      "full_size": test_full_size();
      "scrub_interleave": test_scrub_interleave();
      "ecc_forward": test_ecc_forward();
      "excess_boundary": test_excess_boundary();
      "ecc_stale_reinit": test_ecc_stale_reinit();
      "ecc_reinit_ops": test_ecc_reinit_ops();
      "ecc_restart_bound": test_ecc_restart_bound();
      "ecc_cfg_uncorr": test_ecc_cfg_uncorr();
      "envelope": test_envelope();
      "envelope_ecc": test_envelope_ecc();
      default: fail({"unknown test ", test_name});
    endcase

    // drain, then compare every meter against the model
    wait_cmd();
    idle(OUT_DELAY + 4);
    read_all();
    idle(OUT_DELAY + 4);
    check(mark_red_seen == mark_red_expected, $sformatf(
          "%0d mark-all-red events, expected %0d", mark_red_seen, mark_red_expected));
    check(model.violations() == 0, $sformatf("%0d green-bytes bound violations", model.violations()
          ));
    $display("colored %0d (green %0d yellow %0d red %0d), green-bound checks %0d", colored_count,
             color_count[COLOR_GREEN], color_count[COLOR_YELLOW], color_count[COLOR_RED],
             model.green_checks());
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    finish();
  end

endmodule
