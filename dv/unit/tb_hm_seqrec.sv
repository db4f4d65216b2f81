module tb_hm_seqrec;
  import hm_pkg::*;
  import seqrec_ref_pkg::*;

  parameter int unsigned HANDLES = 16;
  parameter int unsigned FUNCS = 8;
  parameter int unsigned FULL_HANDLES = NUM_HANDLES;
  parameter int unsigned FULL_FUNCS = NUM_SEQ_FUNCS;
  parameter longint unsigned MAX_CYCLES = 2_500_000;

  localparam int unsigned SID_DELAY = ST_SID_OUT;
  localparam int unsigned ACT_DELAY = ST_ATS_OUT;
  localparam int unsigned OUT_DELAY = ST_SEQ_OUT;
  localparam int unsigned RING = 64;
  localparam int unsigned RSP_TIMEOUT = OUT_DELAY + 64;
  localparam int unsigned NO_RSP_WAIT = OUT_DELAY + 16;
  localparam int unsigned FULL_INIT_ROWS = 8192;
  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned MAP_W = $bits(seq_map_t);
  localparam int unsigned CFG_W = $bits(seq_cfg_t);
  localparam int unsigned ST_W = $bits(seq_state_t);

  // An op dispatched this many cycles after an older op on the same row
  // surely reads the RAM after that op wrote it. Closer ops may take the row
  // from the older op instead, and then see no ECC error in it, unless the
  // older op was a host command that wrote a state row with injected bits.
  localparam int unsigned FWD_GAP = 24;
  // Cycles after which a scrub write-back has surely landed, once its RAM is
  // left alone
  localparam int unsigned SETTLE = FWD_GAP + 16;
  // Latest cycle of the latent error event after the op's result stage
  localparam int unsigned LATENT_LATE = 8;

  typedef enum int {
    ROW_CLEAN  = 0,
    ROW_CORR   = 1,
    ROW_UNCORR = 2
  } row_kind_e;

  // One op from its dispatch to its result, with what the reference expects
  typedef struct {
    bit                valid;
    op_t               op;
    sid_res_t          sid;
    bit                act_pass;
    bit                set_cmd;
    cmd_t              cmd;
    seq_res_t          res;
    logic [TICK_W-1:0] tick;
    int unsigned       func;
    int unsigned       lo_count;
    string             lo_key[4];
  } slot_t;

  // Code bits a row holds and how sure the testbench is of them
  typedef struct {
    logic [1:0]      flips;
    bit              doubt;        // may have been rewritten clean since
    longint unsigned risky_until;  // reads before this may take the row from an op in flight
    bit              injected;     // host write with ECC_INJECT bits, no op on the row since
  } ecc_row_t;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  logic init_busy;
  logic [INDEX_W-1:0] init_idx;
  op_t op_sid;
  sid_res_t sid_in;
  op_t op_act;
  logic act_pass;
  cmd_t cmd;
  logic [TICK_DIV_W-1:0] tick_div;
  logic [TICK_W-1:0] tick_out;
  seq_res_t seq_out;
  cmd_rsp_t rsp;
  ecc_rep_t ecc_rep;
  logic evt_latent;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "tb_unit_sizes.svh"

  logic [TICK_W-1:0] tick_small;
  logic [TICK_W-1:0] tick_full;
  seq_res_t seq_small;
  seq_res_t seq_full;
  cmd_rsp_t rsp_small;
  cmd_rsp_t rsp_full;
  ecc_rep_t ecc_small;
  ecc_rep_t ecc_full;
  logic latent_small;
  logic latent_full;

  assign tick_out = full_size ? tick_full : tick_small;
  assign seq_out = full_size ? seq_full : seq_small;
  assign rsp = full_size ? rsp_full : rsp_small;
  assign ecc_rep = full_size ? ecc_full : ecc_small;
  assign evt_latent = full_size ? latent_full : latent_small;

  hm_seqrec #(
      .HANDLES(HANDLES),
      .FUNCS  (FUNCS)
  ) dut (
      .i_clk       (clk_small),
      .i_rst_n     (rst_small_n),
      .i_init_busy (init_busy),
      .i_init_idx  (init_idx),
      .i_op_sid    (op_sid),
      .i_sid       (sid_in),
      .i_op_ats    (op_act),
      .i_ats_pass  (act_pass),
      .i_cmd       (cmd),
      .i_tick_div  (tick_div),
      .o_tick      (tick_small),
      .o_seq       (seq_small),
      .o_rsp       (rsp_small),
      .o_ecc       (ecc_small),
      .o_evt_latent(latent_small)
  );

  hm_seqrec #(
      .HANDLES(FULL_HANDLES),
      .FUNCS  (FULL_FUNCS)
  ) dut_full (
      .i_clk       (clk_full),
      .i_rst_n     (rst_full_n),
      .i_init_busy (init_busy),
      .i_init_idx  (init_idx),
      .i_op_sid    (op_sid),
      .i_sid       (sid_in),
      .i_op_ats    (op_act),
      .i_ats_pass  (act_pass),
      .i_cmd       (cmd),
      .i_tick_div  (tick_div),
      .o_tick      (tick_full),
      .o_seq       (seq_full),
      .o_rsp       (rsp_full),
      .o_ecc       (ecc_full),
      .o_evt_latent(latent_full)
  );

  // STATE
  `include "tb_unit_report.svh"

  int unsigned handles;
  int unsigned funcs;
  int unsigned init_rows;
  int unsigned reset_left;
  logic [1:0] inject_bits;
  logic [TICK_DIV_W-1:0] tick_div_next;

  // tick count of the current cycle, kept independently of the unit
  int unsigned presc;
  logic [TICK_W-1:0] tick_now;

  // reference tables
  seq_map_t map_row[];
  seq_cfg_t cfg_row[];
  seq_state_t st_row[];
  bit hist_stale[];  // history bits above hist_len left by a shorter setting
  longint unsigned last_touch[];
  longint unsigned last_restart[];  // cycle of the last rewrite of a lost state row
  longint unsigned last_step[];  // cycle of the last op that surely took the state row

  slot_t pend;
  slot_t ring[RING];
  slot_t last_slot;
  slot_t first_op;
  bit first_op_set;

  bit cmd_busy;
  bit cmd_release;
  bit rsp_expected;
  bit rsp_forbidden;
  int unsigned rsp_wait;
  cmd_err_e rsp_err;
  bit rsp_check;
  logic [DATA_W-1:0] rsp_data;
  logic [DATA_W-1:0] rsp_care;
  string rsp_what;

  longint unsigned latent_due[$];
  int unsigned latent_seen;
  int unsigned latent_expected;

  bit trace_ecc;  // +ECC_TRACE prints every read of a bad row and every report
  int unsigned tally[string];
  int unsigned cover_hits[string];
  string required[$];

  function automatic slot_t empty_slot();
    slot_t s;
    s.valid = 1'b0;
    s.op = '0;
    s.sid = '0;
    s.act_pass = 1'b0;
    s.set_cmd = 1'b0;
    s.cmd = '0;
    s.res = '0;
    s.tick = '0;
    s.func = 0;
    s.lo_count = 0;
    foreach (s.lo_key[k]) s.lo_key[k] = "";
    return s;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  // The stimulus broke a rule that keeps the expected outcome unique
  function automatic void rule_break(string what);
    fail({"testbench rule broken: ", what});
  endfunction

  function automatic void cover_hit(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  function automatic void count(string name);
    if (!tally.exists(name)) tally[name] = 0;
    tally[name]++;
  endfunction

  function automatic int unsigned tally_of(string name);
    return tally.exists(name) ? tally[name] : 0;
  endfunction

  // COVERAGE
  covergroup cg_outcome with function sample (seq_alg_e alg, int unsigned outcome);
    cp_alg: coverpoint alg;
    cp_outcome: coverpoint outcome {
      bins first = {0};
      bins in_order = {1};
      bins out_of_order = {2};
      bins duplicate = {3};
      bins rogue = {4};
      bins tagless_pass = {5};
      bins tagless_drop = {6};
    }
    x_alg_outcome: cross cp_alg, cp_outcome{
      ignore_bins match_rogue = binsof (cp_alg) intersect {SEQ_ALG_MATCH} &&
          binsof (cp_outcome) intersect {
        4
      };
    }
  endgroup

  cg_outcome cov_outcome = new();

  // ECC BOOKKEEPING
  // Every read of a row with flipped code bits adds to the highest count of
  // reports expected for it, and a read that surely comes from the RAM also
  // to the lowest. Reports are matched by the row the log names when a cycle
  // reports one row, and by totals otherwise.
  ecc_row_t map_ecc[];
  ecc_row_t cfg_ecc[];
  ecc_row_t st_ecc[];
  int exp_lo[string];
  int exp_hi[string];
  bit key_uncorr[string];
  int seen_single[string];
  int lo_total[2];
  int hi_total[2];
  int seen_total[2];
  int multi_total[2];

  // Pending scrub write-back of each table (map, configuration, state)
  bit wb_valid[3];
  int unsigned wb_row[3];
  longint unsigned wb_cycle[3];
  longint unsigned last_state_op;

  function automatic int table_slot(table_e tbl);
    case (tbl)
      TBL_SEQ_MAP: return 0;
      TBL_SEQ_CFG: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic ecc_row_t row_get(table_e tbl, int unsigned index);
    case (tbl)
      TBL_SEQ_MAP: return map_ecc[index];
      TBL_SEQ_CFG: return cfg_ecc[index];
      default: return st_ecc[index];
    endcase
  endfunction

  function automatic void row_put(table_e tbl, int unsigned index, ecc_row_t row);
    case (tbl)
      TBL_SEQ_MAP: map_ecc[index] = row;
      TBL_SEQ_CFG: cfg_ecc[index] = row;
      default: st_ecc[index] = row;
    endcase
  endfunction

  function automatic string event_key(table_e tbl, int unsigned index, bit uncorr);
    return $sformatf("%s %0d %s", tbl.name(), index, uncorr ? "uncorrectable" : "correctable");
  endfunction

  function automatic row_kind_e kind_of(logic [1:0] flips);
    if (flips == 2'b00) return ROW_CLEAN;
    return (flips == 2'b11) ? ROW_UNCORR : ROW_CORR;
  endfunction

  // A state row that a host command wrote with injected bits is counted by
  // the next op on it, whether that op reads the RAM or takes the row from
  // the command in flight.
  function automatic bit injected_state(table_e tbl, ecc_row_t row);
    return tbl == TBL_SEQ_ST && row.injected;
  endfunction

  // One read of a row. maybe marks a read that the op may or may not make.
  function automatic row_kind_e ecc_read(table_e tbl, int unsigned index, bit maybe,
                                         output bit certain, ref slot_t s);
    ecc_row_t row;
    row_kind_e kind;
    string key;
    row = row_get(tbl, index);
    kind = kind_of(row.flips);
    certain = 1'b1;
    if (kind == ROW_CLEAN) return kind;
    certain = !maybe && !row.doubt && (cyc >= row.risky_until || injected_state(tbl, row));
    key = event_key(tbl, index, kind == ROW_UNCORR);
    if (!exp_hi.exists(key)) begin
      exp_hi[key] = 0;
      exp_lo[key] = 0;
      key_uncorr[key] = (kind == ROW_UNCORR);
    end
    exp_hi[key]++;
    hi_total[kind==ROW_UNCORR]++;
    if (certain) begin
      exp_lo[key]++;
      lo_total[kind==ROW_UNCORR]++;
      if (s.lo_count < 4) begin
        s.lo_key[s.lo_count] = key;
        s.lo_count++;
      end
    end
    cover_hit($sformatf("ecc read %s %s", tbl.name(), kind.name()));
    if (trace_ecc)
      $display(
          "ECC read cycle %0d: %s by %s, %s",
          cyc,
          key,
          op_text(
              s
          ),
          certain ? "from the RAM" : "maybe"
      );
    return kind;
  endfunction

  // A write whose code bits are known
  function automatic void row_write(table_e tbl, int unsigned index, logic [1:0] flips);
    ecc_row_t row;
    int t;
    row.flips = flips;
    row.doubt = 1'b0;
    row.risky_until = cyc + FWD_GAP;
    row.injected = (flips != 2'b00);
    row_put(tbl, index, row);
    t = table_slot(tbl);
    if (wb_valid[t] && wb_row[t] == index) wb_valid[t] = 1'b0;
  endfunction

  // An op that may or may not write the row back with a good code
  function automatic void row_maybe_write(table_e tbl, int unsigned index);
    ecc_row_t row;
    row = row_get(tbl, index);
    if (kind_of(row.flips) != ROW_CLEAN) row.doubt = 1'b1;
    row_put(tbl, index, row);
  endfunction

  function automatic void touch_state(int unsigned f);
    ecc_row_t row;
    longint unsigned distance;
    row = st_ecc[f];
    row.risky_until = cyc + FWD_GAP;
    row.injected = 1'b0;
    st_ecc[f] = row;
    last_state_op = cyc;
    distance = cyc - last_touch[f];
    if (distance >= 1 && distance <= 8)
      cover_hit($sformatf("function op %0d cycles behind", distance));
    last_touch[f] = cyc;
  endfunction

  // A scrub found a corrected row. A table holds one write-back at a time.
  function automatic void scrub_fix(table_e tbl, int unsigned index);
    ecc_row_t row;
    int t;
    t = table_slot(tbl);
    row = row_get(tbl, index);
    row.doubt = 1'b1;
    row_put(tbl, index, row);
    if (!wb_valid[t]) begin
      wb_valid[t] = 1'b1;
      wb_row[t]   = index;
      wb_cycle[t] = cyc;
    end else begin
      cover_hit("second corrected row while one is held");
    end
  endfunction

  // Write-backs that must have landed by now
  function automatic void settle_write_backs();
    for (int t = 0; t < 3; t++) begin
      if (wb_valid[t] && cyc >= wb_cycle[t] + SETTLE && (t != 2 || cyc >= last_state_op + SETTLE))
      begin
        ecc_row_t row;
        table_e   tbl;
        tbl = (t == 0) ? TBL_SEQ_MAP : (t == 1) ? TBL_SEQ_CFG : TBL_SEQ_ST;
        row = row_get(tbl, wb_row[t]);
        row.flips = 2'b00;
        row.doubt = 1'b0;
        row_put(tbl, wb_row[t], row);
        wb_valid[t] = 1'b0;
      end
    end
  endfunction

  function automatic void ecc_report();
    ecc_evt_t last;
    string key;
    int unsigned rows;
    last = ecc_rep.last;
    rows = ecc_rep.corr + ecc_rep.uncorr;
    seen_total[0] += ecc_rep.corr;
    seen_total[1] += ecc_rep.uncorr;
    check(last.corr != last.uncorr, $sformatf(
          "ECC log of %s %0d sets corr %0b and uncorr %0b",
          last.tbl.name(),
          last.index,
          last.corr,
          last.uncorr
          ));
    check(!(last.corr && ecc_rep.corr == '0) && !(last.uncorr && ecc_rep.uncorr == '0),
          "ECC log names a kind that the counts of the cycle do not hold");
    key = event_key(last.tbl, last.index, last.uncorr);
    if (trace_ecc)
      $display(
          "ECC report cycle %0d: %0d/%0d rows, log %s", cyc, ecc_rep.corr, ecc_rep.uncorr, key
      );
    if (!exp_hi.exists(key) || exp_hi[key] == 0) begin
      fail($sformatf("ECC event on %s, no such error was read", key));
    end
    if (rows == 1) begin
      if (!seen_single.exists(key)) seen_single[key] = 0;
      seen_single[key]++;
    end else begin
      multi_total[0] += ecc_rep.corr;
      multi_total[1] += ecc_rep.uncorr;
      cover_hit("several ECC rows in one cycle");
    end
  endfunction

  function automatic void check_ecc_counts();
    int deficit[2];
    deficit = '{0, 0};
    for (int k = 0; k < 2; k++) begin
      check(seen_total[k] >= lo_total[k] && seen_total[k] <= hi_total[k], $sformatf(
            "%0d %s ECC rows reported, expected %0d to %0d",
            seen_total[k],
            k ? "uncorrectable" : "correctable",
            lo_total[k],
            hi_total[k]
            ));
    end
    foreach (seen_single[key]) begin
      check(exp_hi.exists(key) && seen_single[key] <= exp_hi[key], $sformatf(
            "%0d reports of %s, at most %0d expected",
            seen_single[key],
            key,
            exp_hi.exists(
                key
            ) ? exp_hi[key] : 0
            ));
    end
    foreach (exp_lo[key]) begin
      int seen;
      seen = seen_single.exists(key) ? seen_single[key] : 0;
      if (seen < exp_lo[key]) deficit[key_uncorr[key]] += exp_lo[key] - seen;
    end
    for (int k = 0; k < 2; k++) begin
      check(deficit[k] <= multi_total[k], $sformatf(
            "%0d %s ECC reports missing (%0d rows reported together with others)",
            deficit[k],
            k ? "uncorrectable" : "correctable",
            multi_total[k]
            ));
    end
  endfunction

  // REFERENCE TABLES
  function automatic void model_init();
    ecc_row_t clean;
    clean.flips = 2'b00;
    clean.doubt = 1'b0;
    clean.risky_until = 0;
    clean.injected = 1'b0;
    map_row = new[handles];
    map_ecc = new[handles];
    cfg_row = new[funcs];
    st_row = new[funcs];
    hist_stale = new[funcs];
    cfg_ecc = new[funcs];
    st_ecc = new[funcs];
    last_touch = new[funcs];
    last_restart = new[funcs];
    last_step = new[funcs];
    foreach (map_row[h]) begin
      map_row[h] = '0;
      map_ecc[h] = clean;
    end
    for (int unsigned f = 0; f < funcs; f++) begin
      cfg_row[f] = '0;
      st_row[f] = seq_init_state();
      hist_stale[f] = 1'b0;
      cfg_ecc[f] = clean;
      st_ecc[f] = clean;
      last_touch[f] = 0;
      last_restart[f] = 0;
      last_step[f] = 0;
    end
    wb_valid = '{1'b0, 1'b0, 1'b0};
  endfunction

  // An op one cycle behind an older op on the same state row takes the row
  // from it and does not read the RAM. It sees a clean row unless the older
  // op was a host command that wrote the row with injected bits, and then it
  // counts and handles the row as a read from the RAM.
  function automatic bit state_forwarded(int unsigned f);
    row_kind_e kind;
    if (last_step[f] == 0 || cyc != last_step[f] + 1) return 1'b0;
    cover_hit("state row taken from the op one cycle ahead");
    if (injected_state(TBL_SEQ_ST, st_ecc[f])) begin
      kind = kind_of(st_ecc[f].flips);
      cover_hit({"injected state row ", kind.name(), " taken from the op one cycle ahead"});
      return 1'b0;
    end
    if (kind_of(st_ecc[f].flips) != ROW_CLEAN) begin
      cover_hit("state row with flipped bits taken from the op one cycle ahead");
    end
    return 1'b1;
  endfunction

  // Reads of the configuration and state rows by an op that reaches them.
  // A configuration write reads only the state row, because it replaces the
  // configuration row. A lost state row restarts at the op's tick before
  // the op goes on.
  function automatic row_kind_e fetch_rows(ref slot_t s, input int unsigned f,
                                           input bit cfg_overwritten);
    bit certain;
    row_kind_e cfg_kind;
    row_kind_e st_kind;
    longint unsigned behind;
    cfg_kind = ROW_CLEAN;
    if (!cfg_overwritten) begin
      cfg_kind = ecc_read(TBL_SEQ_CFG, f, 1'b0, certain, s);
      if (cfg_kind == ROW_UNCORR && !certain) begin
        rule_break($sformatf(
                   "lost configuration row %0d read within %0d cycles of its write", f, FWD_GAP));
      end
    end
    behind = cyc - last_restart[f];
    if (last_restart[f] != 0 && behind >= 1 && behind <= 3) begin
      cover_hit($sformatf("op %0d cycles behind the restart of a lost state row", behind));
    end
    if (state_forwarded(f)) st_kind = ROW_CLEAN;
    else st_kind = ecc_read(TBL_SEQ_ST, f, cfg_kind == ROW_UNCORR, certain, s);
    if (cfg_kind != ROW_UNCORR) last_step[f] = cyc;
    touch_state(f);
    row_maybe_write(TBL_SEQ_ST, f);
    if (st_kind == ROW_UNCORR) begin
      if (!certain) begin
        rule_break($sformatf(
                   "lost state row %0d read within %0d cycles of another op on it", f, FWD_GAP));
      end
      if (cfg_kind == ROW_UNCORR) begin
        rule_break($sformatf("configuration and state rows of function %0d both lost", f));
      end
      st_row[f] = seq_lost_state(cfg_row[f], tick_now);
      hist_stale[f] = 1'b0;
      row_write(TBL_SEQ_ST, f, 2'b00);
      last_restart[f] = cyc;
      cover_hit($sformatf("state row restarted by %s", s.op.kind.name()));
    end
    return cfg_kind;
  endfunction

  function automatic void frame_covers(slot_t s, int unsigned f, seq_cfg_t cfg, seq_state_t st,
                                       seq_step_t result);
    int delta;
    int len;
    logic [SEQ_NUM_W-1:0] base;
    bit timed_out;
    int unsigned outcome;
    string alg;
    timed_out = result.inc[SCNT_RESETS];
    alg = (cfg.alg == SEQ_ALG_VECTOR) ? "vector" : "match";
    if (!s.op.seq_valid) begin
      cover_hit(result.drop ? "tagless dropped" : "tagless passed");
      count(result.drop ? "tagless dropped" : "tagless passed");
      cov_outcome.sample(cfg.alg, result.drop ? 6 : 5);
      return;
    end
    base  = timed_out ? SEQ_RESET_NUM : st.rec_seq;
    delta = int'($signed(SEQ_NUM_W'(s.op.seq_num - base)));
    len   = int'(cfg.hist_len);
    if (st.take_any || timed_out) begin
      outcome = 0;
      cover_hit({alg, " first"});
    end else if (result.reason == REASON_ROGUE) begin
      outcome = 4;
      cover_hit(delta > 0 ? "vector rogue ahead" : "vector rogue behind");
      if (delta == len) cover_hit("vector rogue at +H");
      if (delta == -len) cover_hit("vector rogue at -H");
      if (delta == -32768) cover_hit("vector rogue at -32768");
    end else if (result.reason == REASON_DUPLICATE) begin
      outcome = 3;
      cover_hit({alg, " duplicate"});
      if (cfg.alg == SEQ_ALG_VECTOR && delta == -(len - 1)) cover_hit("vector duplicate at -(H-1)");
    end else if (delta == 1) begin
      outcome = 1;
      cover_hit({alg, " in order"});
    end else begin
      outcome = 2;
      cover_hit({alg, " out of order"});
      if (cfg.alg == SEQ_ALG_VECTOR && delta <= 0) cover_hit("vector late accepted");
      if (cfg.alg == SEQ_ALG_VECTOR && delta == -(len - 1)) cover_hit("vector late at -(H-1)");
      if (cfg.alg == SEQ_ALG_VECTOR && delta == len - 1) cover_hit("vector ahead by H-1");
    end
    if (result.lost != 0) cover_hit("vector advance with loss");
    if (result.recovered && delta > 0 && s.op.seq_num < base) cover_hit({alg, " wrap forward"});
    if (delta < 0 && s.op.seq_num > base) cover_hit({alg, " wrap behind"});
    if (timed_out) cover_hit("timeout by frame");
    cov_outcome.sample(cfg.alg, outcome);
    count(result.drop ? result.reason.name() : (result.recovered ? "recovered" : "passed"));
  endfunction

  function automatic void step_covers(seq_state_t st, seq_step_t result, bit frame);
    if (result.latent) cover_hit(frame ? "latent flag set by frame" : "latent flag set by sweep");
    if (st.lat_run && result.st.lat_test_tick != st.lat_test_tick) begin
      cover_hit(result.st.lat_flag && !st.lat_flag ? "latent test set" : "latent test run");
    end
    if (result.inc[SCNT_LATENT_RESETS]) cover_hit("latent reset point");
    if (result.inc[SCNT_LATENT_RESETS] && result.reason == REASON_DUPLICATE)
      cover_hit("duplicate at a latent reset point");
    if (result.inc[SCNT_LATENT_RESETS] && st.lat_test_tick != result.st.lat_test_tick)
      cover_hit("latent test and reset in one op");
    if (!frame && result.inc[SCNT_RESETS]) cover_hit("timeout by sweep");
  endfunction

  function automatic void apply_step(ref slot_t s, input int unsigned f, input seq_step_t result);
    if (result.st != st_row[f]) row_write(TBL_SEQ_ST, f, 2'b00);
    else row_maybe_write(TBL_SEQ_ST, f);
    if ((result.inc[SCNT_PASSED] && cfg_row[f].alg == SEQ_ALG_VECTOR) || result.inc[SCNT_RESETS]) begin
      hist_stale[f] = 1'b0;
    end
    st_row[f] = result.st;
    s.res.drop = result.drop;
    s.res.reason = result.reason;
    s.res.recovered = result.recovered;
    s.res.upd.valid = (result.inc != '0);
    s.res.upd.func = SEQ_FN_W'(f);
    s.res.upd.inc = result.inc;
    s.res.upd.lost = result.lost;
    if (result.latent) begin
      latent_due.push_back(cyc);
      latent_expected++;
    end
    if (result.inc[SCNT_RESETS]) count("timeouts");
    if (result.inc[SCNT_LATENT_RESETS]) count("latent reset points");
    if (result.latent) count("latent flags set");
  endfunction

  function automatic void model_frame(ref slot_t s, input int unsigned f);
    row_kind_e  cfg_kind;
    seq_step_t  result;
    seq_state_t prior;
    s.func   = f;
    cfg_kind = fetch_rows(s, f, 1'b0);
    if (cfg_kind == ROW_UNCORR) begin
      s.res.drop   = 1'b1;
      s.res.reason = REASON_ECC;
      cover_hit("frame dropped on a lost configuration row");
      count("REASON_ECC");
      return;
    end
    prior  = st_row[f];
    result = seq_step(cfg_row[f], prior, 1'b1, s.op.seq_valid, s.op.seq_num, tick_now);
    frame_covers(s, f, cfg_row[f], prior, result);
    step_covers(prior, result, 1'b1);
    apply_step(s, f, result);
  endfunction

  function automatic void model_desc(ref slot_t s);
    int unsigned h;
    bit certain;
    row_kind_e kind;
    if (!s.sid.handle_valid) begin
      count("no handle");
      return;
    end
    h = s.sid.handle;
    if (h >= handles) begin
      rule_break($sformatf("handle %0d beyond the table", h));
      return;
    end
    kind = ecc_read(TBL_SEQ_MAP, h, 1'b0, certain, s);
    if (kind == ROW_UNCORR) begin
      if (!certain)
        rule_break($sformatf("lost map row %0d read within %0d cycles of its write", h, FWD_GAP));
      if (s.act_pass) begin
        s.res.drop   = 1'b1;
        s.res.reason = REASON_ECC;
        cover_hit("frame dropped on a lost map row");
        count("REASON_ECC");
      end else begin
        cover_hit("lost map row read by a dropped frame");
      end
      return;
    end
    if (!map_row[h].valid) begin
      count("unmapped");
      return;
    end
    if (!s.act_pass) begin
      count("dropped before recovery");
      return;
    end
    model_frame(s, map_row[h].func);
  endfunction

  function automatic void model_visit(ref slot_t s, input int unsigned f);
    row_kind_e  cfg_kind;
    seq_step_t  result;
    seq_state_t prior;
    s.func   = f;
    cfg_kind = fetch_rows(s, f, 1'b0);
    if (cfg_kind == ROW_UNCORR) begin
      cover_hit("sweep on a lost configuration row");
      return;
    end
    prior  = st_row[f];
    result = seq_step(cfg_row[f], prior, 1'b0, 1'b0, '0, tick_now);
    step_covers(prior, result, 1'b0);
    apply_step(s, f, result);
  endfunction

  function automatic void model_scrub(ref slot_t s, input int unsigned r);
    bit certain;
    row_kind_e kind;
    row_kind_e cfg_kind;
    if (r < handles) begin
      kind = ecc_read(TBL_SEQ_MAP, r, 1'b0, certain, s);
      if (kind == ROW_CORR) scrub_fix(TBL_SEQ_MAP, r);
    end
    if (r < funcs) begin
      cfg_kind = ecc_read(TBL_SEQ_CFG, r, 1'b0, certain, s);
      if (cfg_kind == ROW_CORR) scrub_fix(TBL_SEQ_CFG, r);
      if (state_forwarded(r)) kind = ROW_CLEAN;
      else kind = ecc_read(TBL_SEQ_ST, r, 1'b0, certain, s);
      last_step[r] = cyc;
      touch_state(r);
      row_maybe_write(TBL_SEQ_ST, r);
      if (kind == ROW_CORR) scrub_fix(TBL_SEQ_ST, r);
      if (kind == ROW_UNCORR) begin
        if (!certain || cfg_kind == ROW_UNCORR) begin
          rule_break($sformatf("scrub of lost state row %0d without a sure outcome", r));
        end
        st_row[r] = seq_lost_state(cfg_row[r], tick_now);
        hist_stale[r] = 1'b0;
        row_write(TBL_SEQ_ST, r, 2'b00);
        last_restart[r] = cyc;
        cover_hit("state row restarted by OP_SCRUB");
      end
    end
  endfunction

  // Rows that a refused command may read
  function automatic void refused_reads(ref slot_t s, input table_e tbl, input int unsigned index);
    bit certain;
    row_kind_e kind;
    if (tbl == TBL_SEQ_MAP) begin
      if (index < handles) kind = ecc_read(TBL_SEQ_MAP, index, 1'b1, certain, s);
    end else if (index < funcs) begin
      kind = ecc_read(TBL_SEQ_CFG, index, 1'b1, certain, s);
      kind = ecc_read(TBL_SEQ_ST, index, 1'b1, certain, s);
      touch_state(index);
      if (kind == ROW_UNCORR) rule_break("refused command on a lost state row");
    end
  endfunction

  function automatic void expect_state_read(int unsigned f);
    seq_state_t free_bits;
    logic [SEQ_HIST_W-1:0] mask;
    mask = hist_mask(cfg_row[f].hist_len);
    free_bits = '0;
    free_bits.history = st_row[f].history & ~mask;
    rsp_check = 1'b1;
    rsp_data[ST_W-1:0] = st_row[f];
    rsp_care[ST_W-1:0] = ~free_bits;
  endfunction

  function automatic void model_cmd(ref slot_t s);
    cmd_t c;
    int unsigned index;
    int unsigned size;
    bit op_ok;
    bit certain;
    row_kind_e kind;
    seq_cfg_t new_cfg;
    seq_map_t new_map;
    row_kind_e replaced;
    c = s.cmd;
    index = c.index;
    case (c.tbl)
      TBL_SEQ_MAP: begin
        size  = handles;
        op_ok = c.op inside {CMD_READ, CMD_WRITE};
      end
      TBL_SEQ_CFG: begin
        size  = funcs;
        op_ok = c.op inside {CMD_READ, CMD_WRITE};
      end
      TBL_SEQ_ST: begin
        size  = funcs;
        op_ok = c.op inside {CMD_READ, CMD_CLEAR, CMD_RESET};
      end
      default: begin
        rsp_forbidden = 1'b1;
        rsp_wait = 0;
        cover_hit("command on another table");
        return;
      end
    endcase

    rsp_expected = 1'b1;
    rsp_wait = 0;
    rsp_err = CERR_NONE;
    rsp_check = 1'b0;
    rsp_data = '0;
    rsp_care = '1;
    rsp_what = $sformatf("%s %s %0d", c.op.name(), c.tbl.name(), index);
    new_map = c.wdata[MAP_W-1:0];
    new_cfg = c.wdata[CFG_W-1:0];

    if (!op_ok) begin
      rsp_err = CERR_OP;
      refused_reads(s, c.tbl, index);
      cover_hit("refused CERR_OP");
      return;
    end
    if (index >= size) begin
      rsp_err = CERR_INDEX;
      cover_hit("refused CERR_INDEX");
      return;
    end
    if ((c.tbl == TBL_SEQ_MAP && c.op == CMD_WRITE && !seq_map_ok(
            new_map, funcs
        )) || (c.tbl == TBL_SEQ_CFG && c.op == CMD_WRITE && !seq_cfg_ok(
            new_cfg
        ))) begin
      rsp_err = CERR_RANGE;
      refused_reads(s, c.tbl, index);
      cover_hit("refused CERR_RANGE");
      return;
    end

    if (c.tbl == TBL_SEQ_MAP) begin
      if (c.op == CMD_READ) begin
        kind = ecc_read(TBL_SEQ_MAP, index, 1'b0, certain, s);
        rsp_check = 1'b1;
        rsp_data[MAP_W-1:0] = map_row[index];
        cover_hit("map read");
      end else begin
        kind = ecc_read(TBL_SEQ_MAP, index, 1'b1, certain, s);
        map_row[index] = new_map;
        row_write(TBL_SEQ_MAP, index, c.inject);
        cover_hit("map write");
      end
      return;
    end

    s.func = index;
    replaced = kind_of(cfg_ecc[index].flips);
    kind = fetch_rows(s, index, c.tbl == TBL_SEQ_CFG && c.op == CMD_WRITE);
    case ({
      c.tbl, c.op
    })
      {
        TBL_SEQ_CFG, CMD_READ
      } : begin
        rsp_check = 1'b1;
        rsp_data[CFG_W-1:0] = cfg_row[index];
        cover_hit(kind == ROW_UNCORR ? "lost configuration read" : "configuration read");
      end
      {
        TBL_SEQ_CFG, CMD_WRITE
      } : begin
        if (new_cfg.hist_len > cfg_row[index].hist_len) cover_hit("history longer");
        if (new_cfg.hist_len < cfg_row[index].hist_len) cover_hit("history shorter");
        if ((st_row[index].history & ~hist_mask(new_cfg.hist_len)) != '0) hist_stale[index] = 1'b1;
        case (replaced)
          ROW_CORR: cover_hit("configuration write over a corrected row");
          ROW_UNCORR: cover_hit("configuration write over a lost row");
          default: ;
        endcase
        cfg_row[index] = new_cfg;
        row_write(TBL_SEQ_CFG, index, c.inject);
        st_row[index] = seq_arm(new_cfg, st_row[index], tick_now);
        row_write(TBL_SEQ_ST, index, 2'b00);
        cover_hit(
            new_cfg.lat_en ? "configuration write with latent detection" : "configuration write");
      end
      {
        TBL_SEQ_ST, CMD_READ
      } : begin
        expect_state_read(index);
        cover_hit("state read");
      end
      {
        TBL_SEQ_ST, CMD_RESET
      } : begin
        st_row[index] = seq_recovery_reset(st_row[index]);
        hist_stale[index] = 1'b0;
        row_write(TBL_SEQ_ST, index, c.inject);
        cover_hit("state reset");
        if (st_row[index].timer_run) cover_hit("state reset with the timer running");
      end
      {
        TBL_SEQ_ST, CMD_CLEAR
      } : begin
        if (st_row[index].lat_flag) cover_hit("latent flag cleared");
        st_row[index].lat_flag = 1'b0;
        row_write(TBL_SEQ_ST, index, c.inject);
        cover_hit("state clear");
      end
      default: ;
    endcase
  endfunction

  function automatic void model_op(ref slot_t s);
    s.res = '0;
    s.lo_count = 0;
    case (s.op.kind)
      OP_DESC:  model_desc(s);
      OP_SWEEP: begin
        if (s.op.index < funcs) model_visit(s, s.op.index);
        else cover_hit("sweep beyond the functions");
      end
      OP_SCRUB: model_scrub(s, s.op.index);
      default:  model_cmd(s);
    endcase
  endfunction

  // RESET AND INIT
  // A reset drops every op in flight, and the reads they made may or may
  // not have been reported.
  function automatic void flush();
    for (int i = 0; i < RING; i++) begin
      if (ring[i].valid) begin
        for (int k = 0; k < ring[i].lo_count; k++) begin
          exp_lo[ring[i].lo_key[k]]--;
          lo_total[key_uncorr[ring[i].lo_key[k]]]--;
        end
      end
      ring[i] = empty_slot();
    end
    pend = empty_slot();
    cmd_busy = 1'b0;
    cmd_release = 1'b0;
    rsp_expected = 1'b0;
    rsp_forbidden = 1'b0;
    cmd = '0;
    latent_due.delete();
    model_init();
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
        spare_clock_on = 1'b0;
        presc = 0;
        tick_now = '0;
        model_init();
        check(tick_out == '0, $sformatf("o_tick %0d in the first cycle after reset", tick_out));
      end
    end else if (init_busy) begin
      init_step(init_rows);
    end
  endfunction

  // MONITOR
  function automatic string op_text(slot_t s);
    case (s.op.kind)
      OP_DESC:
      return $sformatf(
          "frame handle %0d%s fn %0d seq %0s pass %0b tick %0d",
          s.sid.handle,
          s.sid.handle_valid ? "" : " (none)",
          s.func,
          s.op.seq_valid ? $sformatf(
              "%0d", s.op.seq_num
          ) : "none",
          s.act_pass,
          s.tick
      );
      OP_SWEEP: return $sformatf("sweep fn %0d tick %0d", s.op.index, s.tick);
      OP_SCRUB: return $sformatf("scrub row %0d", s.op.index);
      default: return $sformatf("host %s %s %0d", s.cmd.op.name(), s.cmd.tbl.name(), s.cmd.index);
    endcase
  endfunction

  function automatic string res_text(seq_res_t r);
    return $sformatf(
        "drop %0b %s rec %0b upd %0b fn %0d inc %b lost %0d",
        r.drop,
        r.reason.name(),
        r.recovered,
        r.upd.valid,
        r.upd.func,
        r.upd.inc,
        r.upd.lost
    );
  endfunction

  function automatic void check_outcome(slot_t done);
    seq_res_t exp;
    bit ok;
    exp = done.valid ? done.res : '0;
    ok = (seq_out.drop == exp.drop) && (seq_out.reason == exp.reason) &&
        (seq_out.recovered == exp.recovered) && (seq_out.upd.valid == exp.upd.valid);
    if (exp.upd.valid) begin
      ok = ok && (seq_out.upd.func == exp.upd.func) &&
          (upd_effect(seq_out.upd.inc, seq_out.upd.lost) == upd_effect(exp.upd.inc, exp.upd.lost));
    end
    if (done.valid) begin
      check(ok, $sformatf(
            "%s: o_seq %s, expected %s", op_text(done), res_text(seq_out), res_text(exp)));
    end else begin
      check(ok, $sformatf("o_seq %s with no op at the result stage", res_text(seq_out)));
    end
  endfunction

  function automatic void check_latent();
    while (latent_due.size() > 0 && cyc > latent_due[0] + OUT_DELAY + LATENT_LATE) begin
      fail($sformatf("no latent error event for the op dispatched in cycle %0d", latent_due[0]));
      void'(latent_due.pop_front());
    end
    if (!evt_latent) return;
    latent_seen++;
    if (latent_due.size() == 0) begin
      fail("o_evt_latent with no latent flag set");
    end else begin
      longint unsigned due;
      due = latent_due.pop_front();
      check(cyc >= due + SID_DELAY, $sformatf(
            "latent error event %0d cycles after its op's dispatch", cyc - due));
    end
  endfunction

  function automatic void check_response();
    if (rsp.valid) begin
      if (!rsp_expected) begin
        fail($sformatf("response %s with no recovery command in flight", rsp.err.name()));
      end else begin
        check(rsp_wait >= SID_DELAY, $sformatf(
              "%s: response %0d cycles after dispatch", rsp_what, rsp_wait));
        check(rsp.err == rsp_err, $sformatf(
              "%s: err %s, expected %s", rsp_what, rsp.err.name(), rsp_err.name()));
        if (rsp_check && rsp_err == CERR_NONE) begin
          check(((rsp.rdata ^ rsp_data) & rsp_care) == '0, $sformatf(
                "%s: rdata %h, expected %h", rsp_what, rsp.rdata[ST_W-1:0], rsp_data[ST_W-1:0]));
        end
      end
      rsp_expected = 1'b0;
      rsp_forbidden = 1'b0;
      cmd_busy = 1'b0;
      cmd_release = 1'b1;
    end else begin
      check(rsp == '0, "response fields not zero while valid is low");
      if (rsp_expected || rsp_forbidden) begin
        rsp_wait++;
        if (rsp_expected && rsp_wait > RSP_TIMEOUT) begin
          fail($sformatf("no response to %s", rsp_what));
          rsp_expected = 1'b0;
          cmd_busy = 1'b0;
          cmd_release = 1'b1;
        end
        if (rsp_forbidden && rsp_wait > NO_RSP_WAIT) begin
          rsp_forbidden = 1'b0;
          cmd_busy = 1'b0;
          cmd_release = 1'b1;
        end
      end
    end
  endfunction

  function automatic void monitor();
    int unsigned out_slot;
    check(tick_out == tick_now, $sformatf("o_tick %0d, expected %0d", tick_out, tick_now));
    out_slot = (cyc + RING - OUT_DELAY) % RING;
    check_outcome(ring[out_slot]);
    if (ecc_rep.corr != '0 || ecc_rep.uncorr != '0) ecc_report();
    check_latent();
    check_response();
  endfunction

  // Outputs in a reset cycle
  function automatic void quiet_check();
    check(seq_out == '0, $sformatf("o_seq %s in reset", res_text(seq_out)));
    check(rsp == '0, "response in reset");
    check(ecc_rep.corr == '0 && ecc_rep.uncorr == '0, "ECC report in reset");
    check(!evt_latent, "latent error event in reset");
  endfunction

  // DRIVER
  // Inputs change on the falling edge only. An op dispatched in cycle d is
  // shown at stage 8 in cycle d + 8 and at stage 29 in cycle d + 29, and
  // its outcome is read in cycle d + 31.
  always @(negedge clk) begin
    slot_t s;
    slot_t at_sid;
    slot_t at_act;
    bit running;

    running = rst_n;
    if (running) begin
      if (presc >= tick_div) begin
        presc = 0;
        tick_now = tick_now + 1'b1;
      end else begin
        presc++;
      end
      monitor();
    end else if (cyc > 0) begin
      quiet_check();
    end
    tick_div = tick_div_next;
    reset_step();
    settle_write_backs();

    if (cmd_release) begin
      cmd = '0;
      cmd_release = 1'b0;
    end

    at_sid = ring[(cyc+RING-SID_DELAY)%RING];
    at_act = ring[(cyc+RING-ACT_DELAY)%RING];
    op_sid = at_sid.valid ? at_sid.op : '0;
    sid_in = at_sid.valid ? at_sid.sid : '0;
    op_act = at_act.valid ? at_act.op : '0;
    act_pass = at_act.valid && at_act.act_pass;

    s = empty_slot();
    if (rst_n && init_busy && first_op_set && int'(init_idx) == int'(init_rows - SID_DELAY)) begin
      s = first_op;
      first_op_set = 1'b0;
      cover_hit("op at stage 8 in the first cycle after init");
    end else if (rst_n && !init_busy) begin
      s = pend;
    end
    pend = empty_slot();
    if (s.set_cmd) cmd = s.cmd;
    if (s.set_cmd && s.valid) cmd_busy = 1'b1;
    if (s.valid) begin
      s.tick = tick_now;
      model_op(s);
    end
    ring[cyc%RING] = s;
    last_slot = s;
    count_cycle();
  end

  // STIMULUS HELPERS
  // Fields that the unit must not use get random values
  function automatic void scramble(ref slot_t s);
    s.op.port = $urandom_range(NUM_PORTS - 1);
    s.op.local_ns = {$urandom, $urandom};
    s.op.in_range = 1'b1;
    s.op.length = 64 + $urandom_range(1454);
    s.op.pcp = $urandom_range(7);
    s.op.dei = $urandom_range(1);
    if (s.op.kind != OP_DESC) begin
      s.op.seq_valid = $urandom_range(1);
      s.op.seq_num   = $urandom;
      if ($urandom_range(3) == 0) begin
        s.sid.handle_valid = 1'b1;
        s.sid.handle = $urandom_range(handles - 1);
      end
    end else begin
      s.op.index = $urandom;
    end
  endfunction

  function automatic void op_fields(ref slot_t s, input int unsigned index);
    scramble(s);
    s.op.index = index;
  endfunction

  `include "tb_unit_driver.svh"
  `include "tb_unit_ops.svh"

  function automatic slot_t frame_slot(int unsigned h, bit seq_valid, logic [SEQ_NUM_W-1:0] number,
                                       bit pass);
    slot_t s;
    s = empty_slot();
    s.valid = 1'b1;
    s.op.valid = 1'b1;
    s.op.kind = OP_DESC;
    scramble(s);
    s.op.seq_valid = seq_valid;
    s.op.seq_num = seq_valid ? number : SEQ_NUM_W'($urandom);
    s.sid.handle_valid = 1'b1;
    s.sid.handle = h;
    s.act_pass = pass;
    return s;
  endfunction

  task automatic frame(int unsigned h, logic [SEQ_NUM_W-1:0] number, bit pass = 1'b1);
    issue(frame_slot(h, 1'b1, number, pass));
  endtask

  task automatic tagless(int unsigned h, bit pass = 1'b1);
    issue(frame_slot(h, 1'b0, '0, pass));
  endtask

  // A descriptor with no stream handle, or one that failed identification
  task automatic frame_unknown();
    slot_t s;
    s = frame_slot(0, $urandom_range(1), $urandom, 1'b0);
    s.sid.handle_valid = 1'b0;
    s.sid.handle = $urandom;
    s.sid.ecc_err = $urandom_range(3) == 0;
    issue(s);
  endtask

  task automatic write_map(int unsigned h, bit valid, int unsigned f);
    logic [DATA_W-1:0] data;
    seq_map_t row;
    row.valid = valid;
    row.func = f;
    data = '0;
    data[MAP_W-1:0] = row;
    start_cmd(CMD_WRITE, TBL_SEQ_MAP, h, data);
  endtask

  task automatic write_cfg(int unsigned f, seq_cfg_t cfg);
    logic [DATA_W-1:0] data;
    data = '0;
    data[CFG_W-1:0] = cfg;
    start_cmd(CMD_WRITE, TBL_SEQ_CFG, f, data);
  endtask

  task automatic read_state(int unsigned f);
    start_cmd(CMD_READ, TBL_SEQ_ST, f);
  endtask

  task automatic read_cfg(int unsigned f);
    start_cmd(CMD_READ, TBL_SEQ_CFG, f);
  endtask

  task automatic read_map(int unsigned h);
    start_cmd(CMD_READ, TBL_SEQ_MAP, h);
  endtask

  task automatic reset_state(int unsigned f);
    start_cmd(CMD_RESET, TBL_SEQ_ST, f);
  endtask

  task automatic clear_flag(int unsigned f);
    start_cmd(CMD_CLEAR, TBL_SEQ_ST, f);
  endtask

  // Command with code bits flipped, then a pause so that the next op on
  // the row reads it from the RAM
  task automatic inject_cmd(logic [1:0] bits, cmd_op_e op, table_e tbl, int unsigned index,
                            logic [DATA_W-1:0] wdata = '0);
    inject_bits = bits;
    start_cmd(op, tbl, index, wdata);
    inject_bits = 2'b00;
    wait_cmd();
    idle(FWD_GAP);
  endtask

  task automatic reset_unit(int unsigned cycles);
    reset_left = cycles + 1;
    next();
    wait (rst_n && !init_busy);
  endtask

  // TICKS
  // Tick and prescaler of the cycle in which the next issued op is dispatched
  function automatic logic [TICK_W-1:0] next_tick();
    return (presc >= tick_div) ? tick_now + 1'b1 : tick_now;
  endfunction

  function automatic int unsigned next_presc();
    return (presc >= tick_div) ? 0 : presc + 1;
  endfunction

  // Wait until the next dispatch falls in the given cycle of a tick:
  // position 0 is its first cycle, -1 its last and -2 the one before
  task automatic wait_tick(logic [TICK_W-1:0] target, int position = 0);
    int unsigned want;
    want = (position >= 0) ? position : int'(tick_div) + 1 + position;
    forever begin
      if (next_tick() == target && next_presc() == want) break;
      if ($signed(next_tick() - target) > 0) begin
        fail($sformatf("tick %0d already passed (now %0d)", target, next_tick()));
        break;
      end
      next();
    end
  endtask

  task automatic wait_until(logic [TICK_W-1:0] target);
    while ($signed(next_tick() - target) < 0) next();
  endtask

  // STIMULUS GENERATORS
  logic [SEQ_NUM_W-1:0] gen_next[];  // next new number of each function's stream

  function automatic logic [SEQ_NUM_W-1:0] pick_num(int unsigned f);
    int unsigned pick;
    int len;
    logic [SEQ_NUM_W-1:0] number;
    len  = (cfg_row[f].hist_len == 0) ? 2 : int'(cfg_row[f].hist_len);
    pick = $urandom_range(99);
    if (pick < 50) begin
      number = gen_next[f];
      gen_next[f]++;
    end else if (pick < 62) begin
      number = gen_next[f] - SEQ_NUM_W'(1 + $urandom_range(3));
    end else if (pick < 70) begin
      number = gen_next[f] + SEQ_NUM_W'(1 + $urandom_range(2));
    end else if (pick < 80) begin
      number = st_row[f].rec_seq + SEQ_NUM_W'($urandom_range(2 * len + 4) - len - 2);
    end else if (pick < 86) begin
      number = gen_next[f] - SEQ_NUM_W'(len - 2 + $urandom_range(4));
    end else if (pick < 90) begin
      number = gen_next[f] + SEQ_NUM_W'(len - 2 + $urandom_range(4));
    end else if (pick < 93) begin
      number = $urandom;
    end else if (pick < 97) begin
      gen_next[f] = st_row[f].rec_seq + 1'b1;
      number = gen_next[f];
      gen_next[f]++;
    end else begin
      gen_next[f] += SEQ_NUM_W'($urandom_range(40));
      number = gen_next[f];
      gen_next[f]++;
    end
    return number;
  endfunction

  function automatic seq_cfg_t make_cfg(seq_alg_e alg, int unsigned len, bit take_no_seq,
                                        int unsigned reset_ticks = SEQ_PERIOD_MIN);
    seq_cfg_t cfg;
    cfg = '0;
    cfg.alg = alg;
    cfg.hist_len = len;
    cfg.take_no_seq = take_no_seq;
    cfg.reset_ticks = reset_ticks;
    return cfg;
  endfunction

  function automatic seq_cfg_t latent_cfg(seq_cfg_t base, int unsigned paths, int unsigned diff,
                                          int unsigned test_ticks, int unsigned reset_ticks);
    seq_cfg_t cfg;
    cfg = base;
    cfg.lat_en = 1'b1;
    cfg.lat_paths = paths;
    cfg.lat_diff = diff;
    cfg.lat_test_ticks = test_ticks;
    cfg.lat_reset_ticks = reset_ticks;
    return cfg;
  endfunction

  function automatic int unsigned rand_len();
    case ($urandom_range(
        5
    ))
      0: return 2;
      1: return 32;
      2: return 2 + $urandom_range(6);
      default: return 2 + $urandom_range(30);
    endcase
  endfunction

  // A random configuration. A longer history is not installed while bits
  // of an earlier longer one may remain, see the verification plan.
  function automatic seq_cfg_t rand_cfg(int unsigned f, bit latent, int unsigned period_span);
    seq_cfg_t cfg;
    cfg = make_cfg(
        seq_alg_e'($urandom_range(
            3
        ) == 0),
        rand_len(),
        $urandom_range(
            1
        ),
        SEQ_PERIOD_MIN + $urandom_range(
            period_span)
    );
    if ($urandom_range(9) == 0) cfg.reset_ticks = (1 << SEQ_PERIOD_W) - 1;
    if (latent && $urandom_range(1)) begin
      cfg = latent_cfg(
          cfg,
          2 + $urandom_range(
              13
          ),
          $urandom_range(
              3
          ) == 0 ? $urandom : $urandom_range(
              12
          ),
          SEQ_PERIOD_MIN + $urandom_range(
              period_span
          ),
          SEQ_PERIOD_MIN + $urandom_range(
              period_span)
      );
    end else if ($urandom_range(1)) begin
      // fields that count only with lat_en set
      cfg.lat_paths = $urandom;
      cfg.lat_diff = $urandom;
      cfg.lat_test_ticks = $urandom_range(SEQ_PERIOD_MIN - 1);
      cfg.lat_reset_ticks = $urandom;
    end
    if (hist_stale[f] && cfg.hist_len > cfg_row[f].hist_len) cfg.hist_len = cfg_row[f].hist_len;
    return cfg;
  endfunction

  // Function 0 vector H 16, 1 match, 2 vector H 2, 3 vector H 32 taking
  // tagless frames, the rest random. Handle h belongs to function h mod
  // funcs, except the last two handles, which stay unmapped.
  task automatic setup_default(bit latent = 1'b0, int unsigned period_span = 4000);
    write_cfg(0, make_cfg(SEQ_ALG_VECTOR, 16, 1'b0));
    write_cfg(1, make_cfg(SEQ_ALG_MATCH, 8, 1'b0));
    write_cfg(2, make_cfg(SEQ_ALG_VECTOR, 2, 1'b0));
    write_cfg(3, make_cfg(SEQ_ALG_VECTOR, 32, 1'b1));
    for (int unsigned f = 4; f < funcs; f++) write_cfg(f, rand_cfg(f, latent, period_span));
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    wait_cmd();
  endtask

  function automatic int unsigned handle_of(int unsigned f);
    int unsigned copies;
    copies = (handles - 2 + funcs - 1 - f) / funcs;
    return f + funcs * $urandom_range(copies - 1);
  endfunction

  // One random op on the functions in use
  task automatic random_op(int unsigned pct_frame, int unsigned pct_sweep, int unsigned pct_scrub,
                           int unsigned pct_host, bit latent, int unsigned period_span, bit inject);
    int unsigned pick;
    int unsigned f;
    int unsigned h;
    pick = $urandom_range(99);
    f = $urandom_range(funcs - 1);
    h = $urandom_range(handles - 1);
    if (pick < pct_frame) begin
      if ($urandom_range(39) == 0) frame_unknown();
      else if (map_row[h].valid && $urandom_range(19) == 0) tagless(h, $urandom_range(9) != 0);
      else if (map_row[h].valid) frame(h, pick_num(map_row[h].func), $urandom_range(9) != 0);
      else frame(h, $urandom, $urandom_range(1));
    end else if (pick < pct_frame + pct_sweep) begin
      sweep($urandom_range(7) == 0 ? funcs + $urandom_range(7) : f);
    end else if (pick < pct_frame + pct_sweep + pct_scrub) begin
      scrub($urandom_range(handles + 3));
    end else if (pick < pct_frame + pct_sweep + pct_scrub + pct_host && !cmd_busy) begin
      random_cmd(f, h, latent, period_span, inject);
    end else begin
      next();
    end
  endtask

  task automatic random_cmd(int unsigned f, int unsigned h, bit latent, int unsigned period_span,
                            bit inject);
    int unsigned pick;
    logic [1:0] bits;
    bits = 2'b00;
    if (inject && $urandom_range(5) == 0) bits = ($urandom_range(2) == 0) ? 2'b11 : 2'b01;
    pick = $urandom_range(99);
    if (pick < 12) begin
      if (bits == 2'b11 && kind_of(st_ecc[f].flips) == ROW_UNCORR) bits = 2'b01;
      inject_cmd_or_plain(bits, CMD_WRITE, TBL_SEQ_CFG, f, rand_cfg(f, latent, period_span));
    end else if (pick < 20) begin
      logic [DATA_W-1:0] data;
      seq_map_t row;
      row.valid = $urandom_range(7) != 0;
      row.func = $urandom_range(funcs - 1);
      data = '0;
      data[MAP_W-1:0] = row;
      inject_cmd_or_plain(bits, CMD_WRITE, TBL_SEQ_MAP, h, data);
    end else if (pick < 40) begin
      read_state(f);
    end else if (pick < 50) begin
      read_cfg(f);
    end else if (pick < 58) begin
      read_map(h);
    end else if (pick < 70) begin
      if (bits == 2'b11 && kind_of(cfg_ecc[f].flips) == ROW_UNCORR) bits = 2'b01;
      inject_cmd_or_plain(bits, CMD_RESET, TBL_SEQ_ST, f);
    end else if (pick < 80) begin
      if (bits == 2'b11 && kind_of(cfg_ecc[f].flips) == ROW_UNCORR) bits = 2'b01;
      inject_cmd_or_plain(bits, CMD_CLEAR, TBL_SEQ_ST, f);
    end else if (pick < 85) begin
      start_cmd(CMD_READ, TBL_SEQ_CNT, f * NUM_SEQ_CNT + $urandom_range(7));
    end else if (pick < 90) begin
      start_cmd(cmd_op_e'($urandom_range(9)), table_e'($urandom_range(14)), $urandom_range(63));
    end else if (!inject) begin
      start_cmd(cmd_op_e'($urandom_range(15)), table_e'(15 + $urandom_range(2)), $urandom_range(
                handles + 2));
    end else begin
      read_state(f);
    end
  endtask

  task automatic inject_cmd_or_plain(logic [1:0] bits, cmd_op_e op, table_e tbl, int unsigned index,
                                     logic [DATA_W-1:0] wdata = '0);
    if (bits == 2'b00) start_cmd(op, tbl, index, wdata);
    else inject_cmd(bits, op, tbl, index, wdata);
  endtask

  task automatic cfg_data(output logic [DATA_W-1:0] data, input seq_cfg_t cfg);
    data = '0;
    data[CFG_W-1:0] = cfg;
  endtask

  // Bring every row with a flipped code back to a clean one, so that the
  // final reads have a single outcome
  task automatic clean_rows();
    wait_cmd();
    idle(FWD_GAP);
    for (int unsigned f = 0; f < funcs; f++) begin
      if (kind_of(cfg_ecc[f].flips) != ROW_CLEAN) write_cfg(f, cfg_row[f]);
    end
    for (int unsigned h = 0; h < handles; h++) begin
      if (kind_of(map_ecc[h].flips) != ROW_CLEAN) write_map(h, map_row[h].valid, map_row[h].func);
    end
    wait_cmd();
    idle(FWD_GAP);
  endtask

  // TESTS
  // Ops on function 0 with 0 to 6 cycles of other ops between them
  task automatic test_back_to_back();
    setup_default();
    for (int unsigned round = 0; round < 2100; round++) begin
      int unsigned gap;
      int unsigned pick;
      gap  = round % 7;
      pick = $urandom_range(99);
      if (pick < 80) begin
        if ($urandom_range(29) == 0) tagless(funcs * $urandom_range(1), 1'b1);
        else frame(funcs * $urandom_range(1), pick_num(0));
      end else if (pick < 86) begin
        sweep(0);
      end else if (pick < 89) begin
        scrub(0);
      end else if (!cmd_busy) begin
        case ($urandom_range(
            5
        ))
          0: read_state(0);
          1: reset_state(0);
          2: clear_flag(0);
          3: read_cfg(0);
          4: write_cfg(0, rand_cfg(0, 1'b0, 4000));
          default: read_map(0);
        endcase
      end else begin
        frame(0, pick_num(0));
      end
      repeat (gap) begin
        int unsigned f;
        pick = $urandom_range(99);
        f = 1 + $urandom_range(funcs - 2);
        if (pick < 60) frame(handle_of(f), pick_num(f));
        else if (pick < 70) frame(funcs * $urandom_range(1), pick_num(0), 1'b0);
        else if (pick < 80) sweep(f);
        else next();
      end
    end
    for (int unsigned d = 1; d <= 7; d++)
      required.push_back($sformatf("function op %0d cycles behind", d));
  endtask

  // Vector recovery: in order, late, lost, duplicate, both history edges
  task automatic test_vector();
    int unsigned lens[8] = '{8, 2, 3, 4, 16, 31, 32, 5};
    logic [SEQ_NUM_W-1:0] steps[$];
    for (int unsigned f = 0; f < funcs; f++)
      write_cfg(f, make_cfg(SEQ_ALG_VECTOR, lens[f%8], 1'b0));
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    wait_cmd();

    // H = 8 on function 0, handles 0 and funcs
    steps = '{
        100,
        101,
        102,
        102,
        105,
        104,
        103,
        103,
        97,
        98,
        99,
        112,
        113,
        120,
        119,
        112,
        113,
        105,
        106,
        120,
        121,
        122,
        123,
        124,
        125,
        126,
        127,
        128,
        121,
        120
    };
    foreach (steps[i]) frame((i % 2) * funcs, steps[i]);
    read_state(0);
    // H = 2 on function 1: only the number before the last is in the history
    steps = '{7, 8, 7, 6, 9, 11, 10, 9, 12, 14, 13, 13, 15};
    foreach (steps[i]) frame(1, steps[i]);
    read_state(1);
    // H = 32 on function 6: the oldest bit and the bit beyond it
    steps = '{1000, 1031, 1000, 999, 1001, 1032, 1063, 1032, 1031, 1064, 1033};
    foreach (steps[i]) frame(6, steps[i]);
    read_state(6);
    wait_cmd();

    for (int n = 0; n < 6000; n++) begin
      int unsigned h;
      h = $urandom_range(handles - 3);
      if ($urandom_range(19) == 0) sweep($urandom_range(funcs - 1));
      else if ($urandom_range(99) == 0 && !cmd_busy) read_state(h % funcs);
      else frame(h, pick_num(h % funcs));
    end
    required = '{
        "vector first",
        "vector in order",
        "vector out of order",
        "vector late accepted",
        "vector duplicate",
        "vector rogue ahead",
        "vector rogue behind",
        "vector rogue at +H",
        "vector rogue at -H",
        "vector advance with loss",
        "vector ahead by H-1",
        "vector late at -(H-1)",
        "vector duplicate at -(H-1)"
    };
  endtask

  task automatic test_match();
    logic [SEQ_NUM_W-1:0] steps[$];
    for (int unsigned f = 0; f < funcs; f++)
      write_cfg(f, make_cfg(SEQ_ALG_MATCH, rand_len(), f[0]));
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    wait_cmd();
    steps = '{40, 40, 41, 41, 41, 43, 42, 42, 42, 40, 65535, 0, 0, 1, 65000, 65000, 7, 6, 7, 7};
    foreach (steps[i]) frame((i % 2) * funcs, steps[i]);
    read_state(0);
    wait_cmd();
    for (int n = 0; n < 5000; n++) begin
      int unsigned h;
      h = $urandom_range(handles - 3);
      if ($urandom_range(19) == 0) sweep($urandom_range(funcs - 1));
      else if ($urandom_range(24) == 0) tagless(h, 1'b1);
      else if ($urandom_range(99) == 0 && !cmd_busy) read_state(h % funcs);
      else frame(h, ($urandom_range(3) == 0) ? st_row[h%funcs].rec_seq : pick_num(h % funcs));
    end
    required = '{
        "match first",
        "match in order",
        "match out of order",
        "match duplicate",
        "match wrap forward",
        "match wrap behind"
    };
  endtask

  // Numbers just inside and just outside the history on both sides
  task automatic test_rogue();
    int unsigned lens[3] = '{2, 32, 8};
    for (int unsigned f = 0; f < 3; f++) write_cfg(f, make_cfg(SEQ_ALG_VECTOR, lens[f], 1'b0));
    for (int unsigned f = 0; f < 3; f++) write_map(f, 1'b1, f);
    wait_cmd();
    for (int round = 0; round < 40; round++) begin
      for (int unsigned f = 0; f < 3; f++) begin
        logic [SEQ_NUM_W-1:0] base;
        int len;
        len  = lens[f];
        base = $urandom;
        reset_state(f);
        frame(f, base);
        frame(f, base + SEQ_NUM_W'(len));
        frame(f, base - SEQ_NUM_W'(len));
        frame(f, base + SEQ_NUM_W'(len - 1));
        base = base + SEQ_NUM_W'(len - 1);
        frame(f, base - SEQ_NUM_W'(len));
        frame(f, base - SEQ_NUM_W'(len - 1));
        frame(f, base + SEQ_NUM_W'(32767));
        frame(f, base + SEQ_NUM_W'(32768));
        frame(f, base + SEQ_NUM_W'(len));
        frame(f, base + SEQ_NUM_W'(1 + $urandom_range(65533)));
        frame(f, base + 1'b1);
      end
    end
    required = '{
        "vector rogue ahead",
        "vector rogue behind",
        "vector rogue at +H",
        "vector rogue at -H",
        "vector rogue at -32768",
        "vector ahead by H-1"
    };
  endtask

  // Two paths per function, the second copy of every number some ops later
  task automatic test_duplicates();
    int unsigned copies_sent;
    int unsigned dropped_before;
    for (int unsigned f = 0; f < funcs; f++) begin
      write_cfg(f, make_cfg(f < funcs / 2 ? SEQ_ALG_VECTOR : SEQ_ALG_MATCH, 16 + f, 1'b0));
    end
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    wait_cmd();
    copies_sent = 0;
    dropped_before = tally_of("REASON_DUPLICATE");
    for (int n = 0; n < 600; n++) begin
      logic [SEQ_NUM_W-1:0] number;
      number = SEQ_NUM_W'(n + 1);
      // vector functions, copies delayed by 0 to 6 frames of other functions
      frame(0, number);
      repeat ($urandom_range(3)) frame(1 + funcs, number);
      if (n % 13 != 0) begin
        frame(funcs, number);
        copies_sent++;
      end
      frame(1, number);
      // match functions, copies back to back
      frame(funcs / 2, number);
      frame(funcs / 2 + funcs, number);
    end
    check(tally_of("REASON_DUPLICATE") - dropped_before >= copies_sent, $sformatf(
          "reference discarded %0d copies, at least %0d were sent",
          tally_of(
              "REASON_DUPLICATE"
          ) - dropped_before,
          copies_sent
          ));
    required = '{"vector duplicate", "match duplicate"};
  endtask

  task automatic test_wrap();
    logic [SEQ_NUM_W-1:0] steps[$];
    write_cfg(0, make_cfg(SEQ_ALG_VECTOR, 16, 1'b0));
    write_cfg(1, make_cfg(SEQ_ALG_MATCH, 2, 1'b0));
    write_cfg(2, make_cfg(SEQ_ALG_VECTOR, 32, 1'b0));
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    wait_cmd();
    steps = '{
        65528,
        65529,
        65531,
        65533,
        0,
        65530,
        65535,
        1,
        65534,
        2,
        65535,
        18,
        17,
        65534,
        17,
        65535,
        0
    };
    foreach (steps[i]) frame(0, steps[i]);
    read_state(0);
    steps = '{65534, 65535, 0, 0, 65535, 65535, 1, 2};
    foreach (steps[i]) frame(1, steps[i]);
    read_state(1);
    // first frame after a reset, which leaves rec_seq at 65535
    reset_state(2);
    frame(2, 0);
    frame(2, 65535);
    frame(2, 65504);
    frame(2, 65503);
    reset_state(2);
    frame(2, 65535);
    frame(2, 0);
    read_state(2);
    wait_cmd();
    for (int unsigned f = 0; f < funcs; f++) gen_next[f] = 65500;
    for (int n = 0; n < 3000; n++) begin
      int unsigned h;
      h = $urandom_range(handles - 3);
      frame(h, pick_num(h % funcs));
    end
    required = '{
        "vector wrap forward",
        "vector wrap behind",
        "match wrap forward",
        "match wrap behind"
    };
  endtask

  // History length changes in mid-stream, with frames in flight around them
  task automatic test_hist_len();
    int unsigned lens[12] = '{8, 16, 4, 2, 32, 3, 17, 31, 2, 12, 30, 9};
    write_cfg(0, make_cfg(SEQ_ALG_VECTOR, 8, 1'b0));
    write_map(0, 1'b1, 0);
    write_map(1, 1'b1, 0);
    wait_cmd();
    for (int unsigned n = 1; n <= 40; n += 1 + (n % 3)) frame(n % 2, n);
    write_cfg(0, make_cfg(SEQ_ALG_VECTOR, 16, 1'b0));
    frame(0, 30);
    frame(0, 29);
    frame(0, 27);
    read_state(0);
    frame(1, 41);
    write_cfg(0, make_cfg(SEQ_ALG_VECTOR, 4, 1'b0));
    frame(0, 38);
    frame(0, 37);
    read_state(0);
    frame(0, 42);
    read_state(0);
    write_cfg(0, make_cfg(SEQ_ALG_VECTOR, 32, 1'b0));
    frame(0, 20);
    frame(0, 39);
    read_state(0);
    wait_cmd();

    // a configuration write between frames in consecutive cycles
    for (int round = 0; round < 300; round++) begin
      seq_cfg_t cfg;
      cfg = make_cfg(SEQ_ALG_VECTOR, lens[round%12], 1'b0);
      if (hist_stale[0] && cfg.hist_len > cfg_row[0].hist_len) cfg.hist_len = cfg_row[0].hist_len;
      write_cfg(0, cfg);
      repeat (2 + $urandom_range(6)) frame($urandom_range(1), pick_num(0));
      if ($urandom_range(3) == 0) read_state(0);
      repeat ($urandom_range(4)) frame($urandom_range(1), pick_num(0));
    end
    required = '{
        "history longer",
        "history shorter",
        "vector late accepted",
        "vector duplicate",
        "vector rogue behind"
    };
  endtask

  task automatic test_take_no_seq();
    write_cfg(0, make_cfg(SEQ_ALG_VECTOR, 8, 1'b1));
    write_cfg(1, make_cfg(SEQ_ALG_VECTOR, 8, 1'b0));
    write_cfg(2, make_cfg(SEQ_ALG_MATCH, 8, 1'b1));
    write_cfg(3, make_cfg(SEQ_ALG_MATCH, 8, 1'b0));
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    wait_cmd();
    for (int unsigned f = 0; f < 4; f++) begin
      tagless(f);
      frame(f, 10);
      tagless(f);
      tagless(f + funcs);
      frame(f, 11);
      read_state(f);
      tagless(f);
      read_state(f);
    end
    wait_cmd();
    for (int n = 0; n < 3000; n++) begin
      int unsigned f;
      f = $urandom_range(3);
      if ($urandom_range(2) == 0) tagless(f + funcs * $urandom_range(1), $urandom_range(7) != 0);
      else frame(f, pick_num(f));
      if (n % 200 == 0) write_cfg(f, make_cfg(cfg_row[f].alg, 8, !cfg_row[f].take_no_seq));
      if (n % 150 == 0) read_state(f);
    end
    required = '{"tagless passed", "tagless dropped"};
  endtask

  // Reset timer: ops in the last cycles of the tick before the timeout and
  // in the first cycles of the timeout tick, with reset_ticks 1,024 and 1,500
  task automatic test_reset_timer();
    logic [TICK_W-1:0] t0;
    seq_res_t rogue;
    seq_res_t sweep_before;
    seq_res_t frame_before;
    seq_res_t sweep_at;
    seq_res_t sweep_again;
    seq_res_t late_before;
    seq_res_t at[7];
    for (int unsigned f = 0; f < funcs; f++) begin
      write_cfg(f, make_cfg(f % 2 ? SEQ_ALG_MATCH : SEQ_ALG_VECTOR, 8, 1'b0, f == 5 ? 1500 : 1024));
    end
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    wait_cmd();

    // every timer starts in tick t0
    t0 = next_tick() + 2;
    wait_tick(t0);
    for (int unsigned f = 0; f < 7; f++) frame(f, 10);
    wait_tick(t0 + 100);
    reset_state(6);
    wait_tick(t0 + 500);
    frame(4, 1000);
    rogue = last_slot.res;

    wait_tick(t0 + 1023, -2);
    sweep(3);
    sweep_before = last_slot.res;
    frame(0, 10);
    frame_before = last_slot.res;
    check(next_tick() == t0 + 1024 && next_presc() == 0, "timer ops left their cycles");
    frame(1, 10);
    at[1] = last_slot.res;
    sweep(2);
    sweep_at = last_slot.res;
    frame(3, 10);
    at[3] = last_slot.res;
    frame(4, 10);
    at[4] = last_slot.res;
    frame(0, 10);
    at[0] = last_slot.res;
    frame(6, 10);
    at[6] = last_slot.res;
    for (int unsigned f = 0; f < 7; f++) read_state(f);

    wait_tick(t0 + 1499, -1);
    frame(5, 10);
    late_before = last_slot.res;
    frame(5, 10);
    at[5] = last_slot.res;
    wait_tick(t0 + 2100);
    sweep(2);
    sweep_again = last_slot.res;
    read_state(2);
    wait_cmd();

    // outcomes the specification gives, as a check of the scenario itself
    check(rogue.reason == REASON_ROGUE && !rogue.upd.inc[SCNT_RESETS],
          "scenario: the frame at t0 + 500 is not rogue");
    check(!sweep_before.upd.valid, "scenario: a reset one tick before the timeout");
    check(frame_before.reason == REASON_DUPLICATE && !frame_before.upd.inc[SCNT_RESETS],
          "scenario: frame of function 0 one tick before the timeout");
    check(late_before.drop && !late_before.upd.inc[SCNT_RESETS],
          "scenario: frame of function 5 one tick before the timeout");
    for (int f = 0; f < 7; f++) begin
      if (f != 2) begin
        check(at[f].recovered && at[f].upd.inc[SCNT_RESETS], $sformatf(
              "scenario: no timeout for function %0d at its tick", f));
      end
    end
    check(sweep_at.upd.valid && sweep_at.upd.inc == NUM_SEQ_CNT'(1 << SCNT_RESETS),
          "scenario: sweep at the timeout");
    check(!sweep_again.upd.valid, "scenario: a silent function counted a second reset");
    required = '{"timeout by frame", "timeout by sweep", "state reset with the timer running"};
  endtask

  // Latent error detection: tests and reset points served by sweep visits
  // and frames, one tick early and exactly on time
  task automatic test_latent();
    seq_cfg_t base;
    int unsigned flags_before;
    logic [TICK_W-1:0] point;
    int unsigned order[5] = '{0, 2, 4, 6, 3};
    base = make_cfg(SEQ_ALG_VECTOR, 16, 1'b0, (1 << SEQ_PERIOD_W) - 1);
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);

    // 0: two paths in step, 1: one path lost, 2: test and reset together,
    // 3: three paths, 4: match, 5: detection off, 6: a threshold never met
    write_cfg(0, latent_cfg(base, 2, 2, 1024, 2048));
    write_cfg(1, latent_cfg(base, 2, 2, 1024, 2048));
    write_cfg(2, latent_cfg(base, 2, 2, 1024, 1024));
    write_cfg(3, latent_cfg(base, 3, 5, 1100, 3000));
    write_cfg(4, latent_cfg(
              make_cfg(SEQ_ALG_MATCH, 2, 1'b0, (1 << SEQ_PERIOD_W) - 1), 4, 3, 1024, 1500));
    write_cfg(5, base);
    write_cfg(6, latent_cfg(base, 15, 32'hFFFF_FFFF, 1024, 1024));
    wait_cmd();
    for (int unsigned n = 1; n <= 40; n++) begin
      frame(0, n);
      frame(funcs, n);
      frame(1, n);
      if (n <= 3 || n % 2 == 0) frame(2, n);
      frame(3, n);
      if (n % 3 != 0) frame(3 + funcs, n);
      frame(4, n);
      if (n % 4 == 0) frame(4 + funcs, n);
      frame(5, n);
      frame(6, n);
    end
    for (int unsigned f = 0; f < 7; f++) read_state(f);
    wait_cmd();

    // one tick before the test point of function 1, then exactly at it
    point = st_row[1].lat_test_tick;
    wait_tick(point - 1, -1);
    sweep(1);
    check(!last_slot.res.upd.valid && tally_of("latent flags set") == 0,
          "scenario: latent test ran one tick early");
    sweep(1);
    check(tally_of("latent flags set") == 1, "scenario: latent test at its tick set no flag");
    foreach (order[i]) begin
      wait_until(st_row[order[i]].lat_test_tick);
      sweep(order[i]);
    end
    for (int unsigned f = 0; f < 7; f++) read_state(f);
    wait_cmd();
    check(tally_of("latent flags set") == 4, $sformatf(
          "scenario: %0d latent flags set at the first test points, expected 4",
          tally_of(
              "latent flags set"
          )
          ));

    // the flag cleared by the host is set again by a frame at the next test
    clear_flag(1);
    read_state(1);
    wait_cmd();
    flags_before = tally_of("latent flags set");
    frame(3, 100);
    frame(3, 101);
    wait_tick(st_row[1].lat_test_tick);
    frame(1, 41);
    check(tally_of("latent flags set") == flags_before + 1,
          "scenario: the cleared flag was not set again");
    sweep(0);
    sweep(2);
    frame(4, 50);
    for (int unsigned f = 0; f < 7; f++) read_state(f);
    wait_cmd();

    // a reset point one tick early and on time
    point = st_row[3].lat_reset_tick;
    wait_tick(point - 1, -1);
    sweep(3);
    check(!last_slot.res.upd.inc[SCNT_LATENT_RESETS],
          "scenario: reset point served one tick early");
    sweep(3);
    check(last_slot.res.upd.inc[SCNT_LATENT_RESETS], "scenario: reset point not served on time");
    for (int unsigned f = 0; f < 7; f++) read_state(f);

    // a configuration write rearms the detection at its own tick
    write_cfg(1, latent_cfg(base, 2, 0, 1024, 1024));
    frame(1, 200);
    wait_cmd();
    wait_until(st_row[1].lat_test_tick);
    sweep(1);
    read_state(1);
    wait_cmd();
    required = '{
        "latent flag set by sweep",
        "latent flag set by frame",
        "latent test run",
        "latent reset point",
        "latent test and reset in one op",
        "latent flag cleared"
    };
  endtask

  // The latent error test at its threshold: |lat_acc| equal to lat_diff and
  // one above it, positive and negative, with 2 and 15 paths
  task automatic test_latent_edge();
    seq_cfg_t base;
    int unsigned accepts[8] = '{3, 4, 1, 1, 0, 1, 1, 1};
    int unsigned copies[8] = '{0, 0, 4, 5, 0, 0, 0, 1};
    int unsigned diffs[8] = '{3, 3, 3, 3, 0, 14, 13, 0};
    int unsigned paths[8] = '{2, 2, 2, 2, 2, 15, 15, 2};
    base = make_cfg(SEQ_ALG_VECTOR, 16, 1'b0, (1 << SEQ_PERIOD_W) - 1);
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    for (int unsigned f = 0; f < funcs; f++) begin
      write_cfg(f, latent_cfg(base, paths[f], diffs[f], 1024, 4096));
    end
    wait_cmd();
    for (int unsigned f = 0; f < funcs; f++) begin
      for (int unsigned n = 1; n <= accepts[f]; n++) frame(f, n);
      repeat (copies[f]) frame(f, 1);
    end
    for (int unsigned f = 0; f < funcs; f++) read_state(f);
    for (int unsigned f = 0; f < funcs; f++) begin
      wait_until(st_row[f].lat_test_tick);
      sweep(f);
    end
    for (int unsigned f = 0; f < funcs; f++) read_state(f);
    wait_cmd();
    check(tally_of("latent flags set") == 3, $sformatf(
          "scenario: %0d latent flags set at the threshold, expected 3 (functions 1, 3 and 6)",
          tally_of(
              "latent flags set"
          )
          ));
    required = '{"latent flag set by sweep", "latent test run"};
  endtask

  // Every command of the three tables between frames of the same function
  task automatic test_host_cmds();
    setup_default(1'b1, 300);
    for (int round = 0; round < 400; round++) begin
      int unsigned f;
      int unsigned h;
      f = $urandom_range(funcs - 1);
      h = handle_of(f);
      frame(h, pick_num(f));
      case (round % 9)
        0: read_state(f);
        1: reset_state(f);
        2: clear_flag(f);
        3: read_cfg(f);
        4: write_cfg(f, rand_cfg(f, 1'b1, 300));
        5: read_map(h);
        6: write_map(handles - 1 - $urandom_range(1), $urandom_range(1), $urandom_range(funcs - 1));
        7: start_cmd(CMD_READ, TBL_SEQ_CNT, f * NUM_SEQ_CNT);
        default: start_cmd(CMD_WRITE, table_e'($urandom_range(11)), $urandom_range(15));
      endcase
      frame(h, pick_num(f));
      frame(handle_of(f), pick_num(f));
      if (round % 5 == 0) sweep(f);
      if (round % 50 == 0) begin
        // a handle moved to another function and back
        write_map(h, 1'b1, (f + 1) % funcs);
        frame(h, pick_num((f + 1) % funcs));
        write_map(h, 1'b0, f);
        frame(h, pick_num(f));
        write_map(h, 1'b1, f);
      end
      idle($urandom_range(3));
    end
    wait_cmd();
    for (int unsigned h = 0; h < handles; h++) read_map(h);
    required = '{
        "map read",
        "map write",
        "configuration read",
        "configuration write",
        "configuration write with latent detection",
        "state read",
        "state reset",
        "state clear",
        "command on another table"
    };
  endtask

  // Refused commands, in the order table, op, index, range
  task automatic test_cmd_errors();
    seq_cfg_t good;
    seq_cfg_t bad;
    logic [DATA_W-1:0] data;
    setup_default();
    good = make_cfg(SEQ_ALG_VECTOR, 8, 1'b0);
    for (int op = 0; op < 16; op++) begin
      for (int t = 15; t <= 17; t++) begin
        start_cmd(cmd_op_e'(op), table_e'(t), 1);
        start_cmd(cmd_op_e'(op), table_e'(t), t == 15 ? handles : funcs);
      end
    end
    for (int i = 0; i < INDEX_W - 1; i++) begin
      start_cmd(CMD_READ, TBL_SEQ_MAP, handles + (1 << i) - 1);
      start_cmd(CMD_READ, TBL_SEQ_ST, funcs + (1 << i) - 1);
    end
    start_cmd(CMD_READ, TBL_SEQ_CFG, (1 << INDEX_W) - 1);
    start_cmd(CMD_RESET, TBL_SEQ_MAP, (1 << INDEX_W) - 1);
    write_map(2, 1'b1, funcs);
    write_map(3, 1'b1, (1 << SEQ_FN_W) - 1);
    write_map(handles, 1'b1, funcs);
    read_map(2);
    read_map(3);
    for (int variant = 0; variant < 12; variant++) begin
      bad = good;
      case (variant)
        0: bad.hist_len = 0;
        1: bad.hist_len = 1;
        2: bad.hist_len = 33;
        3: bad.hist_len = 63;
        4: bad.reset_ticks = SEQ_PERIOD_MIN - 1;
        5: bad.reset_ticks = 0;
        6: bad = latent_cfg(good, 1, 0, 1024, 1024);
        7: bad = latent_cfg(good, 0, 0, 1024, 1024);
        8: bad = latent_cfg(good, 2, 0, 1023, 1024);
        9: bad = latent_cfg(good, 2, 0, 1024, 1023);
        10: bad = latent_cfg(good, 2, 0, 0, 0);
        default: bad.hist_len = 40;
      endcase
      write_cfg(variant % funcs, bad);
      cfg_data(data, bad);
      start_cmd(CMD_WRITE, TBL_SEQ_CFG, funcs, data);
      read_cfg(variant % funcs);
      frame(variant % funcs, pick_num(variant % funcs));
    end
    // edges of the ranges that are accepted
    write_cfg(0, latent_cfg(make_cfg(SEQ_ALG_VECTOR, 2, 1'b0, SEQ_PERIOD_MIN), 2, 0, 1024, 1024));
    write_cfg(1, latent_cfg(
              make_cfg(
                  SEQ_ALG_VECTOR, 32, 1'b0, (1 << SEQ_PERIOD_W) - 1
              ),
              15,
              0,
              1024,
              (1 << SEQ_PERIOD_W) - 1
              ));
    read_cfg(0);
    read_cfg(1);
    wait_cmd();
    required = '{"refused CERR_OP", "refused CERR_INDEX", "refused CERR_RANGE"};
  endtask

  // Single and double errors written into each table, and the ops that find them
  task automatic test_ecc_inject();
    logic [DATA_W-1:0] data;
    seq_map_t row;
    setup_default();
    write_cfg(7, latent_cfg(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0), 3, 5, 1024, 2048));
    wait_cmd();
    for (int unsigned f = 0; f < funcs; f++) frame(f, 100);

    // map rows
    row.valid = 1'b1;
    row.func = 2;
    data = '0;
    data[MAP_W-1:0] = row;
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_MAP, 2, data);
    frame(2, 101);
    frame(2, 101);
    frame(2, 102, 1'b0);
    read_map(2);
    row.func = 3;
    data[MAP_W-1:0] = row;
    inject_cmd(2'b11, CMD_WRITE, TBL_SEQ_MAP, 3, data);
    frame(3, 101);
    frame(3, 102, 1'b0);
    tagless(3);
    read_map(3);
    read_state(3);
    write_map(3, 1'b1, 3);
    idle(FWD_GAP);
    frame(3, 101);

    // configuration rows
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_CFG, 4, DATA_W'(rand_cfg(4, 1'b1, 300)));
    frame(4, 200);
    frame(4 + funcs, 201);
    sweep(4);
    read_cfg(4);
    wait_cmd();
    idle(FWD_GAP);
    inject_cmd(2'b11, CMD_WRITE, TBL_SEQ_CFG, 5, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0)));
    frame(5, 300);
    frame(5 + funcs, 301, 1'b0);
    sweep(5);
    idle(FWD_GAP);
    read_cfg(5);
    wait_cmd();
    idle(FWD_GAP);
    read_state(5);
    wait_cmd();
    idle(FWD_GAP);
    write_cfg(5, make_cfg(SEQ_ALG_VECTOR, 8, 1'b0));
    wait_cmd();
    idle(FWD_GAP);
    frame(5, 300);

    // state rows: a clear with one flipped bit, a reset with two
    inject_cmd(2'b01, CMD_CLEAR, TBL_SEQ_ST, 6);
    frame(6, 400);
    frame(6, 401);
    inject_cmd(2'b11, CMD_RESET, TBL_SEQ_ST, 7);
    frame(7, 500);
    read_state(7);
    wait_cmd();
    inject_cmd(2'b11, CMD_CLEAR, TBL_SEQ_ST, 7);
    sweep(7);
    idle(FWD_GAP);
    read_state(7);
    wait_cmd();
    inject_cmd(2'b11, CMD_RESET, TBL_SEQ_ST, 7);
    read_state(7);
    wait_cmd();
    inject_cmd(2'b11, CMD_CLEAR, TBL_SEQ_ST, 7);
    write_cfg(7, make_cfg(SEQ_ALG_MATCH, 8, 1'b0));
    wait_cmd();
    idle(FWD_GAP);
    inject_cmd(2'b01, CMD_RESET, TBL_SEQ_ST, 1);
    read_state(1);
    wait_cmd();
    idle(FWD_GAP);
    read_state(1);
    wait_cmd();
    idle(FWD_GAP);
    frame(1, 7);

    // errors in rows of several tables read by one frame
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_CFG, 0, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0)));
    inject_cmd(2'b01, CMD_CLEAR, TBL_SEQ_ST, 0);
    row.func = 0;
    data[MAP_W-1:0] = row;
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_MAP, funcs, data);
    frame(funcs, 600);
    idle(FWD_GAP);
    frame(funcs, 601);
    clean_rows();
    for (int unsigned f = 0; f < funcs; f++) frame(f, 1000);
    required = '{
        "ecc read TBL_SEQ_MAP ROW_CORR",
        "ecc read TBL_SEQ_MAP ROW_UNCORR",
        "ecc read TBL_SEQ_CFG ROW_CORR",
        "ecc read TBL_SEQ_CFG ROW_UNCORR",
        "ecc read TBL_SEQ_ST ROW_CORR",
        "ecc read TBL_SEQ_ST ROW_UNCORR",
        "frame dropped on a lost map row",
        "lost map row read by a dropped frame",
        "frame dropped on a lost configuration row",
        "sweep on a lost configuration row",
        "lost configuration read",
        "state row restarted by OP_DESC",
        "state row restarted by OP_SWEEP",
        "state row restarted by OP_HOST"
    };
  endtask

  // Scrub ops on clean rows, corrected rows and lost rows
  task automatic test_scrub();
    logic [DATA_W-1:0] data;
    seq_map_t row;
    setup_default();
    write_cfg(2, latent_cfg(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0), 3, 5, 1024, 2048));
    wait_cmd();
    for (int unsigned f = 0; f < funcs; f++) frame(f, 50);

    // clean rows under traffic: a scrub changes nothing
    for (int n = 0; n < 1500; n++) begin
      int unsigned f;
      f = $urandom_range(funcs - 1);
      if (n % 3 == 0) scrub($urandom_range(handles + 2));
      else frame(handle_of(f), pick_num(f));
    end

    // corrected rows in all three tables of row 1, written back
    row.valid = 1'b1;
    row.func = 1;
    data = '0;
    data[MAP_W-1:0] = row;
    inject_cmd(2'b10, CMD_WRITE, TBL_SEQ_MAP, 1, data);
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_CFG, 1, DATA_W'(make_cfg(SEQ_ALG_MATCH, 8, 1'b0)));
    inject_cmd(2'b10, CMD_CLEAR, TBL_SEQ_ST, 1);
    scrub(1);
    idle(SETTLE + 8);
    read_map(1);
    read_cfg(1);
    read_state(1);
    scrub(1);
    wait_cmd();
    idle(SETTLE);

    // lost rows: the map and configuration rows stay lost, the state row restarts
    row.func = 2;
    data[MAP_W-1:0] = row;
    inject_cmd(2'b11, CMD_WRITE, TBL_SEQ_MAP, 2, data);
    inject_cmd(2'b11, CMD_RESET, TBL_SEQ_ST, 2);
    inject_cmd(2'b11, CMD_WRITE, TBL_SEQ_CFG, 3, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0)));
    scrub(2);
    idle(FWD_GAP);
    scrub(3);
    idle(FWD_GAP);
    scrub(2);
    scrub(3);
    read_state(2);
    wait_cmd();
    frame(2, 7);
    frame(funcs + 2, 8);
    idle(FWD_GAP);
    write_cfg(3, make_cfg(SEQ_ALG_VECTOR, 8, 1'b0));
    write_map(2, 1'b1, 2);
    wait_cmd();
    idle(FWD_GAP);

    // a host write between the scrub read and its write-back wins
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_CFG, 4, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 4, 1'b0)));
    scrub(4);
    write_cfg(4, make_cfg(SEQ_ALG_VECTOR, 20, 1'b1));
    wait_cmd();
    row.func = 5;
    data[MAP_W-1:0] = row;
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_MAP, 5, data);
    scrub(5);
    write_map(5, 1'b1, 6);
    wait_cmd();
    idle(SETTLE);
    read_cfg(4);
    read_map(5);
    frame(5, pick_num(6));

    // a corrected state row under frames of its function, one per cycle
    inject_cmd(2'b01, CMD_CLEAR, TBL_SEQ_ST, 0);
    scrub(0);
    repeat (40) frame(funcs * $urandom_range(1), pick_num(0));
    idle(SETTLE);
    read_state(0);

    // two corrected rows of one table in successive scrubs
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_CFG, 6, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0)));
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_CFG, 7, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0)));
    scrub(6);
    scrub(7);
    idle(SETTLE);
    scrub(6);
    scrub(7);
    idle(SETTLE);
    clean_rows();
    required = '{
        "ecc read TBL_SEQ_MAP ROW_CORR",
        "ecc read TBL_SEQ_CFG ROW_CORR",
        "ecc read TBL_SEQ_ST ROW_CORR",
        "ecc read TBL_SEQ_MAP ROW_UNCORR",
        "ecc read TBL_SEQ_CFG ROW_UNCORR",
        "state row restarted by OP_SCRUB"
    };
  endtask

  // Resets in mid-traffic and in initialization, each followed by an op at
  // stage 8 in the first cycle after init
  task automatic test_reset_traffic();
    for (int round = 0; round < 8; round++) begin
      setup_default(1'b1, 300);
      for (int n = 0; n < 300 + $urandom_range(300); n++) random_op(80, 8, 4, 6, 1'b1, 300, 1'b0);
      if (round % 3 == 1) begin
        start_cmd(CMD_WRITE, TBL_SEQ_CFG, 1, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0)));
        idle($urandom_range(SID_DELAY + 4));
      end
      if (round % 2) begin
        first_op = frame_slot(0, 1'b1, $urandom, 1'b1);
      end else begin
        seq_map_t row;
        row.valid = 1'b1;
        row.func = 1;
        first_op = other_slot(OP_HOST, 0);
        first_op.set_cmd = 1'b1;
        first_op.cmd.op = CMD_WRITE;
        first_op.cmd.tbl = TBL_SEQ_MAP;
        first_op.cmd.index = 0;
        first_op.cmd.wdata = DATA_W'(row);
      end
      first_op_set = 1'b1;
      if (round == 5) begin
        // a reset during initialization
        reset_left = 4;
        next();
        wait (rst_n && init_busy && init_idx == 3);
      end
      reset_unit(1 + $urandom_range(4));
      check(!first_op_set, "the first op after init was not sent");
      frame(0, 5);
      write_cfg(1, make_cfg(SEQ_ALG_MATCH, 8, 1'b0));
      frame(0, 6);
      wait_cmd();
    end
    required = '{"op at stage 8 in the first cycle after init"};
  endtask

  task automatic test_random();
    setup_default(1'b1, 300);
    for (int unsigned f = 0; f < funcs; f++) write_cfg(f, rand_cfg(f, 1'b1, 300));
    wait_cmd();
    for (int n = 0; n < 20000; n++) begin
      random_op(78, 8, 3, 8, 1'b1, 300, n > 10000);
      if (n % 2500 == 0) for (int unsigned f = 0; f < funcs; f++) read_state(f);
    end
    clean_rows();
    required = '{
        "vector in order",
        "match in order",
        "vector duplicate",
        "match duplicate",
        "vector rogue ahead",
        "tagless passed",
        "tagless dropped"
    };
  endtask

  // Sparse random ops over some 5,000 ticks, so that timeouts, tests and
  // reset points fall among frames, sweeps and commands. Functions 4 to 7
  // go silent in turns of 1,500 ops, and 4 and 5 get no sweep visits, so
  // their timeouts are served by frames.
  task automatic test_random_sparse();
    setup_default(1'b1, 120);
    for (int unsigned f = 0; f < funcs; f++) write_cfg(f, rand_cfg(f, 1'b1, 120));
    wait_cmd();
    for (int n = 0; n < 5000; n++) begin
      int unsigned pick;
      int unsigned f;
      pick = $urandom_range(99);
      f = $urandom_range(3);
      if ((n / 1500) % 2 == 1) f = 4 + $urandom_range(1);
      if ((n / 1500) % 2 == 0 && $urandom_range(3) == 0) f = 6 + $urandom_range(1);
      if (pick < 60) begin
        if ($urandom_range(19) == 0) tagless(handle_of(f), 1'b1);
        else frame(handle_of(f), pick_num(f), $urandom_range(9) != 0);
      end else if (pick < 80) begin
        f = $urandom_range(5);
        sweep(f < 4 ? f : f + 2);
      end else if (pick < 82) begin
        scrub($urandom_range(handles + 3));
      end else if (pick < 85 && !cmd_busy) begin
        case ($urandom_range(
            5
        ))
          0: clear_flag($urandom_range(funcs - 1));
          1: reset_state($urandom_range(3));
          2: read_cfg($urandom_range(funcs - 1));
          default: read_state($urandom_range(funcs - 1));
        endcase
      end else if (pick < 86 && !cmd_busy && $urandom_range(9) == 0) begin
        f = $urandom_range(funcs - 1);
        write_cfg(f, rand_cfg(f, 1'b1, 120));
      end
      idle($urandom_range(3) == 0 ? $urandom_range(600) : $urandom_range(60));
    end
    required = '{"timeout by frame", "timeout by sweep", "latent reset point", "latent test run"};
  endtask

  // Configuration writes over configuration rows with one and two flipped
  // bits. The write does not read the row it replaces, so only the frames,
  // reads, sweep visits and scrubs that read the row before the write count
  // its error.
  task automatic test_ecc_cfg_write();
    seq_cfg_t lat_cfg;
    setup_default();
    lat_cfg = latent_cfg(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0), 3, 1, 1024, 2048);
    write_cfg(4, make_cfg(SEQ_ALG_VECTOR, 8, 1'b0));
    write_cfg(5, make_cfg(SEQ_ALG_MATCH, 4, 1'b0));
    write_cfg(6, make_cfg(SEQ_ALG_VECTOR, 12, 1'b1));
    write_cfg(7, lat_cfg);
    wait_cmd();
    for (int unsigned f = 0; f < funcs; f++) frame(f, 10);
    idle(FWD_GAP);

    // the write replaces the bad row before anything reads it
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_CFG, 1, DATA_W'(make_cfg(SEQ_ALG_MATCH, 8, 1'b0)));
    write_cfg(1, make_cfg(SEQ_ALG_MATCH, 8, 1'b0));
    wait_cmd();
    inject_cmd(2'b11, CMD_WRITE, TBL_SEQ_CFG, 2, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0)));
    write_cfg(2, make_cfg(SEQ_ALG_VECTOR, 4, 1'b0));
    wait_cmd();
    idle(FWD_GAP);
    frame(1, 11);
    frame(2, 11);
    frame(2, 11);
    read_cfg(1);
    read_cfg(2);
    wait_cmd();
    idle(FWD_GAP);

    // a frame and a host read count a corrected row before the write
    inject_cmd(2'b10, CMD_WRITE, TBL_SEQ_CFG, 3, DATA_W'(make_cfg(SEQ_ALG_VECTOR, 32, 1'b1)));
    frame(3, 11);
    tagless(3);
    read_cfg(3);
    wait_cmd();
    write_cfg(3, make_cfg(SEQ_ALG_VECTOR, 32, 1'b0));
    frame(3, 12);
    tagless(3);
    wait_cmd();
    idle(FWD_GAP);
    frame(3, 13);
    read_cfg(3);
    wait_cmd();
    idle(FWD_GAP);

    // a frame, a sweep visit and a host read count a lost row before the write
    inject_cmd(2'b11, CMD_WRITE, TBL_SEQ_CFG, 4, DATA_W'(make_cfg(SEQ_ALG_MATCH, 8, 1'b0)));
    frame(4, 11);
    frame(4 + funcs, 12);
    sweep(4);
    read_cfg(4);
    wait_cmd();
    idle(FWD_GAP);
    write_cfg(4, lat_cfg);
    frame(4, 12);
    frame(4 + funcs, 12);
    read_state(4);
    wait_cmd();
    idle(FWD_GAP);
    frame(4, 13);
    read_cfg(4);
    wait_cmd();
    idle(FWD_GAP);

    // a scrub counts a corrected row, and the write cancels its write-back
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_CFG, 5, DATA_W'(make_cfg(SEQ_ALG_MATCH, 4, 1'b0)));
    scrub(5);
    write_cfg(5, make_cfg(SEQ_ALG_VECTOR, 6, 1'b0));
    wait_cmd();
    idle(SETTLE);
    frame(5, 11);
    read_cfg(5);
    wait_cmd();
    idle(FWD_GAP);

    // two writes in turn, the first with a lost code
    inject_bits = 2'b11;
    write_cfg(6, make_cfg(SEQ_ALG_MATCH, 2, 1'b0));
    inject_bits = 2'b00;
    write_cfg(6, make_cfg(SEQ_ALG_VECTOR, 12, 1'b1));
    tagless(6);
    frame(6, 11);
    wait_cmd();
    idle(FWD_GAP);
    frame(6, 12);
    read_cfg(6);
    wait_cmd();
    idle(FWD_GAP);

    // both rows of function 7 lost: the write counts the state row only and
    // restarts it before arming the latent error detection
    inject_cmd(2'b11, CMD_WRITE, TBL_SEQ_CFG, 7, DATA_W'(lat_cfg));
    inject_cmd(2'b11, CMD_RESET, TBL_SEQ_ST, 7);
    write_cfg(7, latent_cfg(make_cfg(SEQ_ALG_MATCH, 8, 1'b0), 2, 0, 1500, 1024));
    frame(7, 11);
    read_state(7);
    wait_cmd();
    idle(FWD_GAP);
    frame(7, 11);
    read_cfg(7);
    wait_cmd();
    required = '{
        "ecc read TBL_SEQ_CFG ROW_CORR",
        "ecc read TBL_SEQ_CFG ROW_UNCORR",
        "configuration write over a corrected row",
        "configuration write over a lost row",
        "frame dropped on a lost configuration row",
        "sweep on a lost configuration row",
        "lost configuration read",
        "state row restarted by OP_HOST"
    };
  endtask

  // A lost state row found by one op, and younger ops on the same function
  // one to three cycles behind it, which take the row from that op
  task automatic test_ecc_state_forward();
    int unsigned f;
    logic [SEQ_NUM_W-1:0] number;
    setup_default();
    write_cfg(4, latent_cfg(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0), 3, 5, 1024, 2048));
    write_cfg(5, latent_cfg(make_cfg(SEQ_ALG_MATCH, 8, 1'b1), 2, 0, 1100, 1024));
    write_cfg(6, make_cfg(SEQ_ALG_VECTOR, 32, 1'b0));
    write_cfg(7, make_cfg(SEQ_ALG_MATCH, 2, 1'b1));
    wait_cmd();
    for (int unsigned g = 0; g < funcs; g++) frame(g, 100);
    idle(FWD_GAP);

    for (int round = 0; round < 63; round++) begin
      int unsigned distance;
      f = round % funcs;
      distance = 1 + (round / 7) % 3;
      number = SEQ_NUM_W'(1000 + 10 * round);
      if (round % 2) inject_cmd(2'b11, CMD_RESET, TBL_SEQ_ST, f);
      else inject_cmd(2'b11, CMD_CLEAR, TBL_SEQ_ST, f);

      // the op that finds the lost row
      case (round % 7)
        0: reset_state(f);
        1: clear_flag(f);
        2: frame(f, number);
        3: sweep(f);
        4: scrub(f);
        5: write_cfg(f, cfg_row[f]);
        default: read_state(f);
      endcase
      idle(distance - 1);

      // younger ops that take the row from it
      frame((round % 2 && f + funcs + 2 < handles) ? f + funcs : f, number);
      if (round % 3 == 0) frame(f, number + 1'b1);
      else if (round % 3 == 1) frame(f, number);
      else tagless(f);
      frame(f, number + 2'd2);
      wait_cmd();
      idle(FWD_GAP);
      read_state(f);
      wait_cmd();
      idle(FWD_GAP);
    end

    // a younger sweep visit and a younger scrub
    inject_cmd(2'b11, CMD_RESET, TBL_SEQ_ST, 4);
    frame(4, 3000);
    sweep(4);
    scrub(4);
    frame(4, 3000);
    idle(FWD_GAP);
    inject_cmd(2'b11, CMD_CLEAR, TBL_SEQ_ST, 5);
    sweep(5);
    scrub(5);
    frame(5, 3000);
    idle(FWD_GAP);
    read_state(4);
    read_state(5);
    wait_cmd();
    required = '{
        "state row restarted by OP_DESC",
        "state row restarted by OP_SWEEP",
        "state row restarted by OP_SCRUB",
        "state row restarted by OP_HOST",
        "op 1 cycles behind the restart of a lost state row",
        "op 2 cycles behind the restart of a lost state row",
        "op 3 cycles behind the restart of a lost state row"
    };
  endtask

  // Resets and clears that write the state row with one or two flipped code
  // bits, each followed in the next cycle by an op on the same function.
  // That op takes the row from the command in flight and counts and handles
  // it as a read from the RAM. One bit is corrected and the row is used, and
  // two restart the row at the op's tick, so the next frame with a number is
  // accepted as the first after a reset.
  task automatic test_ecc_inject_forward();
    logic [1:0] bits;
    int unsigned f;
    int unsigned kind;
    bit two;
    bit reset;
    longint unsigned dispatch;
    string where;
    bit sure;
    bit accepted;
    logic [SEQ_NUM_W-1:0] number;
    setup_default();
    write_cfg(4, latent_cfg(make_cfg(SEQ_ALG_VECTOR, 8, 1'b0), 3, 5, 1024, 2048));
    write_cfg(5, latent_cfg(make_cfg(SEQ_ALG_MATCH, 8, 1'b0), 2, 0, 1100, 1024));
    write_cfg(6, make_cfg(SEQ_ALG_VECTOR, 32, 1'b1));
    write_cfg(7, make_cfg(SEQ_ALG_MATCH, 2, 1'b1));
    wait_cmd();
    for (int unsigned g = 0; g < funcs; g++) begin
      frame(g, 100);
      frame(g, 101);
    end
    idle(FWD_GAP);

    // every op kind after a clear and a reset, with one and two bits
    for (int round = 0; round < 32; round++) begin
      f = round % funcs;
      kind = (round + round / 8) % 4;
      reset = (round / 8) % 2;
      two = ((round / 4) + (round / 16)) % 2;
      bits = two ? 2'b11 : ((round % 3 == 0) ? 2'b10 : 2'b01);
      number = st_row[f].rec_seq;
      inject_bits = bits;
      if (reset) reset_state(f);
      else clear_flag(f);
      inject_bits = 2'b00;

      // the op in the next cycle
      dispatch = cyc;
      case (kind)
        0: frame(f, number);
        1: tagless(f);
        2: sweep(f);
        default: scrub(f);
      endcase
      where = $sformatf("scenario: round %0d, function %0d", round, f);
      sure  = last_slot.lo_count == 1 && last_slot.lo_key[0] == event_key(TBL_SEQ_ST, f, two);
      check(sure, {where, ", no sure report of the state row"});
      check(two == (last_restart[f] == dispatch), {where, ", restart of the state row"});

      // the next frame with a number, then one in order
      if (kind != 0) frame(f, number);
      if (two || reset) begin
        accepted = last_slot.res.recovered && !last_slot.res.drop;
        check(accepted, {where, ", not accepted as the first"});
      end else begin
        check(last_slot.res.reason == REASON_DUPLICATE, {where, ", not a duplicate"});
      end
      frame(f, number + 1'b1);
      wait_cmd();
      idle(FWD_GAP);
      read_state(f);
      wait_cmd();
      idle(FWD_GAP);
    end
    sure = (lo_total[0] == hi_total[0]) && (lo_total[1] == hi_total[1]);
    check(sure, "scenario: a read of a bad row that may or may not be reported");
    required = '{
        "injected state row ROW_CORR taken from the op one cycle ahead",
        "injected state row ROW_UNCORR taken from the op one cycle ahead",
        "state row restarted by OP_DESC",
        "state row restarted by OP_SWEEP",
        "state row restarted by OP_SCRUB",
        "vector duplicate",
        "match duplicate"
    };
  endtask

  // A duplicate as the first op at or after a latent error reset point: the
  // difference restarts at zero and then loses one. The test point falls with
  // the reset point on function 1 and later on the others.
  task automatic test_latent_reset_duplicate();
    seq_cfg_t base;
    seq_cfg_t match_base;
    int unsigned late[4] = '{0, 0, 3, 40};
    base = make_cfg(SEQ_ALG_VECTOR, 16, 1'b0, (1 << SEQ_PERIOD_W) - 1);
    match_base = make_cfg(SEQ_ALG_MATCH, 2, 1'b0, (1 << SEQ_PERIOD_W) - 1);
    for (int unsigned h = 0; h + 2 < handles; h++) write_map(h, 1'b1, h % funcs);
    write_cfg(0, latent_cfg(base, 3, 0, 4096, 1024));
    write_cfg(1, latent_cfg(base, 15, 0, 1024, 1024));
    write_cfg(2, latent_cfg(match_base, 2, 0, 3000, 1100));
    write_cfg(3, latent_cfg(base, 4, 1, 2500, 1200));
    wait_cmd();
    for (int unsigned f = 0; f < 4; f++) begin
      for (int unsigned n = 1; n <= 3 + f; n++) frame(f, n);
    end
    for (int unsigned f = 0; f < 4; f++) read_state(f);
    wait_cmd();

    // the first reset point: exactly at its tick, and some ticks after it
    for (int unsigned f = 0; f < 4; f++) begin
      wait_tick(st_row[f].lat_reset_tick + late[f], f % 2 ? -1 : 0);
      frame(f + funcs * (f % 2), 3 + f);
      check(last_slot.res.reason == REASON_DUPLICATE && last_slot.res.upd.inc[SCNT_LATENT_RESETS],
            $sformatf("scenario: function %0d saw no duplicate at its reset point", f));
      check(st_row[f].lat_acc == -SEQ_ACC_W'(1), $sformatf(
            "scenario: latent difference %0d on function %0d", st_row[f].lat_acc, f));
      read_state(f);
    end
    wait_cmd();

    // the second reset point on function 1, met by two duplicates in turn
    wait_tick(st_row[1].lat_reset_tick);
    frame(1, 4);
    frame(1 + funcs, 4);
    read_state(1);
    wait_cmd();

    // the next test point judges the negative difference
    for (int unsigned f = 0; f < 4; f++) begin
      wait_until(st_row[f].lat_test_tick);
      sweep(f);
      read_state(f);
    end
    wait_cmd();
    required = '{
        "duplicate at a latent reset point",
        "latent test and reset in one op",
        "latent reset point",
        "latent flag set by sweep"
    };
  endtask

  // The tick divider changed while ops run, then a timeout at the default
  task automatic test_tick_div();
    logic [TICK_DIV_W-1:0] divs[6] = '{95, 96, 127, 300, 1000, 95};
    setup_default(1'b1, 60);
    write_cfg(2, make_cfg(SEQ_ALG_VECTOR, 8, 1'b0, 1024));
    wait_cmd();
    frame(2, 7);
    for (int n = 0; n < 9000; n++) begin
      random_op(60, 20, 2, 5, 1'b1, 60, 1'b0);
      if (n % 50 == 0) tick_div_next = divs[$urandom_range(5)];
    end
    tick_div_next = TICK_DIV_MIN;
    wait_cmd();
    write_cfg(2, make_cfg(SEQ_ALG_VECTOR, 8, 1'b0, 1024));
    write_map(2, 1'b1, 2);
    reset_state(2);
    frame(2, 8);
    wait_cmd();
    wait_tick(st_row[2].timer_tick + 1024);
    sweep(2);
    required = '{"timeout by sweep"};
  endtask

  task automatic test_full_size();
    int unsigned used_h[$];
    for (int unsigned f = 0; f < 16; f++) begin
      int unsigned fn;
      fn = (f == 15) ? funcs - 1 : f * 61;
      write_cfg(fn, rand_cfg(fn, 1'b1, 300));
      for (int k = 0; k < 3; k++) begin
        int unsigned h;
        h = (f == 15 && k == 0) ? handles - 1 : $urandom_range(handles - 1);
        write_map(h, 1'b1, fn);
        used_h.push_back(h);
      end
    end
    wait_cmd();
    for (int n = 0; n < 8000; n++) begin
      int unsigned h;
      int unsigned pick;
      h = used_h[$urandom_range(used_h.size()-1)];
      pick = $urandom_range(99);
      if (pick < 80) frame(h, pick_num(map_row[h].func));
      else if (pick < 88) sweep(map_row[h].func);
      else if (pick < 92) scrub($urandom_range(handles + 10));
      else if (pick < 96) frame($urandom_range(handles - 1), $urandom);
      else if (!cmd_busy) read_state(map_row[h].func);
      else next();
    end
    wait_cmd();
    inject_cmd(2'b11, CMD_RESET, TBL_SEQ_ST, funcs - 1);
    frame(handles - 1, 9);
    inject_cmd(2'b01, CMD_WRITE, TBL_SEQ_MAP, handles - 1, DATA_W'(map_row[handles-1]));
    frame(handles - 1, 10);
    scrub(handles - 1);
    idle(SETTLE);
    required = '{"vector in order", "state row restarted by OP_DESC"};
  endtask

  // FINISH
  // Final reads of every row in use, once no op is in flight
  task automatic final_reads();
    int unsigned last;
    wait_cmd();
    idle(OUT_DELAY + SETTLE);
    last = full_size ? 16 : funcs;
    for (int unsigned f = 0; f < last; f++) begin
      int unsigned fn;
      fn = full_size ? ((f == 15) ? funcs - 1 : f * 61) : f;
      read_state(fn);
      read_cfg(fn);
    end
    wait_cmd();
    idle(OUT_DELAY + 8);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    trace_ecc = $test$plusargs("ECC_TRACE");
    full_size = test_name == "full_size";
    handles = full_size ? FULL_HANDLES : HANDLES;
    funcs = full_size ? FULL_FUNCS : FUNCS;
    init_rows = full_size ? FULL_INIT_ROWS : 2 * (HANDLES > FUNCS ? HANDLES : FUNCS);
    model_init();
    gen_next = new[funcs];
    foreach (gen_next[f]) gen_next[f] = $urandom;
    checks = 0;
    errors = 0;
    cyc = 0;
    presc = 0;
    tick_now = '0;
    pend = empty_slot();
    first_op = empty_slot();
    first_op_set = 1'b0;
    foreach (ring[i]) ring[i] = empty_slot();
    last_slot = empty_slot();
    cmd_busy = 1'b0;
    cmd_release = 1'b0;
    rsp_expected = 1'b0;
    rsp_forbidden = 1'b0;
    latent_seen = 0;
    latent_expected = 0;
    lo_total = '{0, 0};
    hi_total = '{0, 0};
    seen_total = '{0, 0};
    multi_total = '{0, 0};
    last_state_op = 0;
    inject_bits = 2'b00;
    tick_div = TICK_DIV_MIN;
    tick_div_next = TICK_DIV_MIN;
    spare_clock_on = 1'b1;
    reset_left = 5;
    rst_n = 1'b0;
    init_busy = 1'b0;
    init_idx = '0;
    op_sid = '0;
    sid_in = '0;
    op_act = '0;
    act_pass = 1'b0;
    cmd = '0;

    wait (rst_n && !init_busy);
    next();

    case (test_name)
      "back_to_back": test_back_to_back();
      "vector": test_vector();
      "match": test_match();
      "rogue": test_rogue();
      "duplicates": test_duplicates();
      "wrap": test_wrap();
      "hist_len": test_hist_len();
      "take_no_seq": test_take_no_seq();
      "reset_timer": test_reset_timer();
      "latent": test_latent();
      "latent_edge": test_latent_edge();
      "host_cmds": test_host_cmds();
      "cmd_errors": test_cmd_errors();
      "ecc_inject": test_ecc_inject();
      "ecc_cfg_write": test_ecc_cfg_write();
      "ecc_state_forward": test_ecc_state_forward();
      "ecc_inject_forward": test_ecc_inject_forward();
      "latent_reset_duplicate": test_latent_reset_duplicate();
      "scrub": test_scrub();
      "reset_traffic": test_reset_traffic();
      "random": test_random();
      "random_sparse": test_random_sparse();
      "tick_div": test_tick_div();
      "full_size": test_full_size();
      default: fail({"unknown test ", test_name});
    endcase

    final_reads();
    check(latent_due.size() == 0, $sformatf("%0d latent error events missing", latent_due.size()));
    check(latent_seen == latent_expected, $sformatf(
          "%0d latent error events, expected %0d", latent_seen, latent_expected));
    check_ecc_counts();
    foreach (required[i]) begin
      check(cover_hits.exists(required[i]), {"case not reached: ", required[i]});
    end
    $display("ECC rows reported: %0d correctable, %0d uncorrectable", seen_total[0], seen_total[1]);
    foreach (tally[name]) $display("OUTCOME %s %0d", name, tally[name]);
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    finish();
  end

endmodule
