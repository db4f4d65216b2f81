// Reference of the IEEE 802.1Qcr ATS schedulers, their groups and the ATS time.
class hm_ref_ats;

  typedef logic [ATS_TIME_W-1:0] atime_t;
  typedef logic signed [127:0] wide_t;

  localparam atime_t D = atime_t'(1) << ATS_D_LOG2;
  localparam atime_t LAG = atime_t'(1) << ATS_LAG_LOG2;
  localparam atime_t LEAD = atime_t'(1) << ATS_LEAD_LOG2;
  localparam atime_t STEP_WINDOW = atime_t'(1) << ATS_STEP_WIN_LOG2;
  localparam atime_t NS = atime_t'(1) << ATS_FRAC;
  localparam int unsigned NOTE_LIMIT = 20;

  typedef enum int unsigned {
    OUT_PASS,
    OUT_DISABLED,
    OUT_RESIDENCE,
    OUT_ECC_CFG,
    OUT_ECC_GROUP_CFG,
    OUT_ECC_STATE,
    OUT_DELAYED,  // held back by its bucket or its group
    OUT_LONG,  // frame longer than cbs
    OUT_WINDOW,  // arrival taken at dispatch in the step window
    OUT_VISIT_RAISE,
    OUT_RESTART,
    OUT_COUNTERS_LOST,
    OUT_KINDS
  } outcome_e;

  typedef enum int unsigned {
    CHECK_BURST,
    CHECK_ORDER,
    CHECK_RESIDENCE,
    CHECK_ROUNDING,
    CHECK_KINDS
  } check_e;

  int unsigned scheds;
  int unsigned groups;

  // ATS TIME
  atime_t now;  // A in the sampled cycle
  atime_t now_last;  // A in the cycle before it
  logic [ATS_INC_W-1:0] inc;  // ATS_INC in the sampled cycle
  logic [ATS_INC_W-1:0] inc_last;
  bit step_valid;
  bit window_on;
  atime_t window_start;
  logic [31:0] held_lo;
  logic [31:0] held_mid;
  logic [39:0] read_upper;  // upper bits kept by the last read of ATS_TIME_LO

  // TABLES
  ats_cfg_t cfg[];
  atime_t bet[];
  ats_group_cfg_t gcfg[];
  atime_t get[];
  logic [CNT_W-1:0] cnt[][NUM_ATS_CNT];

  // Rows written with an uncorrectable code
  bit cfg_poison[];
  bit st_poison[];
  bit gcfg_poison[];
  bit gst_poison[];
  bit cnt_poison[];

  // Last frame, and whether it raised the discard interrupt
  bit last_reached;
  int unsigned last_sched;
  bit discard_raised;

  // Own checks: burst segments per scheduler, last time per group
  bit seg_on[];
  atime_t seg_first[];
  wide_t seg_sum[];
  wide_t seg_min[];
  bit order_on[];
  atime_t order_last[];
  longint unsigned violations[CHECK_KINDS];
  longint unsigned checked[CHECK_KINDS];
  string notes[$];

  longint unsigned outcomes[OUT_KINDS];

  function new(int unsigned scheds, int unsigned groups);
    this.scheds = scheds;
    this.groups = groups;
    cfg = new[scheds];
    bet = new[scheds];
    cnt = new[scheds];
    cfg_poison = new[scheds];
    st_poison = new[scheds];
    cnt_poison = new[scheds];
    seg_on = new[scheds];
    seg_first = new[scheds];
    seg_sum = new[scheds];
    seg_min = new[scheds];
    gcfg = new[groups];
    get = new[groups];
    gcfg_poison = new[groups];
    gst_poison = new[groups];
    order_on = new[groups];
    order_last = new[groups];
    reset();
  endfunction

  // Initialization: zero configuration, state rows at their floors for A = 0
  function void reset();
    foreach (cfg[s]) begin
      cfg[s] = '0;
      bet[s] = floor_bet(0);
      cfg_poison[s] = 0;
      st_poison[s] = 0;
      cnt_poison[s] = 0;
      seg_on[s] = 0;
      for (int c = 0; c < NUM_ATS_CNT; c++) cnt[s][c] = '0;
    end
    foreach (gcfg[g]) begin
      gcfg[g] = '0;
      get[g] = floor_get(0);
      gcfg_poison[g] = 0;
      gst_poison[g] = 0;
      order_on[g] = 0;
    end
    foreach (violations[k]) begin
      violations[k] = 0;
      checked[k] = 0;
    end
    foreach (outcomes[k]) outcomes[k] = 0;
    notes.delete();
    last_reached = 0;
    last_sched = 0;
    discard_raised = 0;
    time_reset();
  endfunction

  function hm_ref_ats copy();
    hm_ref_ats self;
    hm_ref_ats c;
    self = this;
    c = new self;
    return c;
  endfunction

  // TIME ARITHMETIC
  // X is later than Y when X - Y, taken as a signed 72-bit number, is positive
  static function bit later(atime_t x, atime_t y);
    atime_t diff;
    diff = x - y;
    return !diff[ATS_TIME_W-1] && diff != '0;
  endfunction

  static function atime_t latest(atime_t x, atime_t y);
    return later(x, y) ? x : y;
  endfunction

  function atime_t floor_bet(atime_t tau);
    return tau - LAG - D;
  endfunction

  function atime_t floor_get(atime_t tau);
    return tau - LAG;
  endfunction

  // ceil(E / 2^20) modulo 2^52
  static function logic [ATS_NS_W-1:0] round_up(atime_t e);
    logic [ATS_TIME_W:0] sum;
    sum = {1'b0, e} + (NS - 1);
    return sum[ATS_FRAC+:ATS_NS_W];
  endfunction

  // ATS TIME
  function void time_reset();
    now = '0;
    now_last = '0;
    inc = ATS_INC_RESET;
    inc_last = ATS_INC_RESET;
    step_valid = 0;
    window_on = 0;
    window_start = '0;
    held_lo = '0;
    held_mid = '0;
    read_upper = '0;
  endfunction

  static function logic [ATS_INC_W-1:0] inc_clamp(logic [31:0] value);
    if (value < ATS_INC_MIN) return ATS_INC_MIN;
    if (value > ATS_INC_MAX) return ATS_INC_MAX;
    return value;
  endfunction

  // End of a sampled cycle
  function void advance();
    if (window_on && !window_open()) window_on = 0;
    now_last = now;
    inc_last = inc;
    now = now + inc;
    step_valid = 1;
  endfunction

  // An ATS_INC write is in force from the cycle before its response, so the
  // step into the sampled cycle is made again with the new value.
  function void inc_written(logic [31:0] value);
    inc = inc_clamp(value);
    if (step_valid) begin
      inc_last = inc;
      now = now_last + inc;
    end
  endfunction

  // A load that holds in the sampled cycle, before its ops
  function void load(logic [7:0] high);
    now = {high, held_mid, held_lo};
    window_on = 1;
    window_start = now;
  endfunction

  // A load that held in the cycle before the sampled one, which had no op
  function void load_before(logic [7:0] high);
    load(high);
    if (!step_valid) return;
    now_last = now;
    now = now + inc_last;
  endfunction

  // A PTP step acts in the sampled cycle
  function void step();
    window_on = 1;
    window_start = now;
  endfunction

  function bit window_open();
    return window_on && (now - window_start) < STEP_WINDOW;
  endfunction

  // Arrival of a descriptor dispatched in the sampled cycle. age is
  // T_local - t in ns.
  function atime_t arrival(longint age, bit range_ok);
    atime_t a;
    if (!range_ok || window_open()) begin
      if (range_ok) note(OUT_WINDOW);
      return now;
    end
    a = now - (atime_t'(age) << ATS_FRAC);
    return a;
  endfunction

  // Register reads: ATS_TIME_LO returns A at its sample and keeps the upper
  // bits for the other two
  function logic [31:0] read_lo(atime_t sampled);
    read_upper = sampled[ATS_TIME_W-1:32];
    return sampled[31:0];
  endfunction

  function logic [31:0] read_mid();
    return read_upper[31:0];
  endfunction

  function logic [31:0] read_hi();
    return 32'(read_upper[39:32]);
  endfunction

  // HELPERS
  function void note(outcome_e k);
    outcomes[k]++;
  endfunction

  function void violation(check_e k, string text);
    violations[k]++;
    if (notes.size() < NOTE_LIMIT) notes.push_back(text);
  endfunction

  function longint unsigned violation_count();
    longint unsigned total;
    total = 0;
    foreach (violations[k]) total += violations[k];
    return total;
  endfunction

  static function bit cfg_ok(ats_cfg_t c, int unsigned groups);
    if (c.group_id >= groups) return 0;
    if (!c.enable) return 1;
    return c.byte_time >= ATS_BYTE_TIME_MIN && c.byte_time <= ATS_BYTE_TIME_MAX &&
      c.cbs <= BURST_MAX;
  endfunction

  // A lost state row is rewritten with the latest value it could have held
  function bit restart_sched(int unsigned s);
    if (!st_poison[s]) return 0;
    st_poison[s] = 0;
    bet[s] = now + LEAD + D;
    note(OUT_RESTART);
    return 1;
  endfunction

  function bit restart_group(int unsigned g);
    if (!gst_poison[g]) return 0;
    gst_poison[g] = 0;
    get[g] = now + LEAD;
    note(OUT_RESTART);
    return 1;
  endfunction

  function void counter_row_read(int unsigned s);
    if (!cnt_poison[s]) return;
    cnt_poison[s] = 0;
    note(OUT_COUNTERS_LOST);
    for (int c = 0; c < NUM_ATS_CNT; c++) cnt[s][c] = '0;
  endfunction

  // FRAMES
  // A frame of n octets that passed every earlier stage, on scheduler s,
  // arriving at a
  function ats_res_t frame(int unsigned s, int unsigned n, atime_t a);
    ats_res_t res;
    ats_cfg_t c;
    int unsigned g;
    bit lost;
    atime_t d;
    atime_t f;
    atime_t t;
    atime_t e;
    atime_t limit;

    res = '0;
    res.reason = REASON_NONE;
    discard_raised = 0;
    last_reached = 1;
    last_sched = s;
    if (s >= scheds) return res;

    if (cfg_poison[s]) begin
      note(OUT_ECC_CFG);
      res.drop   = 1;
      res.reason = REASON_ECC;
      return res;
    end
    c = cfg[s];
    if (!c.enable) begin
      note(OUT_DISABLED);
      return res;
    end
    g = c.group_id;

    // Lost state rows are rewritten even when the frame is dropped for a
    // lost group configuration
    lost = restart_sched(s);
    lost |= restart_group(g);
    if (gcfg_poison[g]) note(OUT_ECC_GROUP_CFG);
    else if (lost) note(OUT_ECC_STATE);
    if (lost || gcfg_poison[g]) begin
      res.drop   = 1;
      res.reason = REASON_ECC;
      return res;
    end
    counter_row_read(s);
    res.upd.valid = 1;
    res.upd.sched = ATS_W'(s);

    // The step
    d = atime_t'(n) * atime_t'(c.byte_time);
    f = atime_t'(c.cbs) * atime_t'(c.byte_time);
    t = bet[s] + d;
    e = latest(latest(a, get[g]), t);
    limit = atime_t'(gcfg[g].max_residence) << ATS_FRAC;
    if (e - a > limit) begin
      note(OUT_RESIDENCE);
      res.drop = 1;
      res.reason = REASON_RESIDENCE;
      res.upd.inc[ACNT_RESIDENCE] = 1;
      cnt[s][ACNT_RESIDENCE]++;
      discard_raised = 1;
      return res;
    end
    if (later(e, a)) note(OUT_DELAYED);
    if (n > c.cbs) note(OUT_LONG);
    note(OUT_PASS);
    get[g] = e;
    bet[s] = latest(t, e - f + d);
    cnt[s][ACNT_PASSED]++;
    res.upd.inc[ACNT_PASSED] = 1;
    res.elig_valid = 1;
    res.elig_time = round_up(e);

    check_burst(s, e, d, f);
    check_order(g, e);
    check_residence(g, e, a);
    check_rounding(e, res.elig_time);
    return res;
  endfunction

  // OWN CHECKS
  // Octets eligible in a window [t1, t2]. Between two frames BET only grows
  // by the frames' durations and by raises, and after the last frame of the
  // window it is at most t2 + max(0, d - f), so the window holds at most
  // max(f, d_last) + (t2 - t1). The longest frame of the window is at least
  // d_last, so this implies the bound with the longest frame. Every window
  // is checked at its last frame through the least of S(i-1) - e(i), with S
  // the running sum of durations and e the time since the segment began.
  // A configuration write or reset of the scheduler starts a new segment.
  function void check_burst(int unsigned s, atime_t e, atime_t d, atime_t f);
    wide_t offset;
    wide_t candidate;
    wide_t bound;
    checked[CHECK_BURST]++;
    if (!seg_on[s]) begin
      seg_on[s] = 1;
      seg_first[s] = e;
      seg_sum[s] = 0;
      seg_min[s] = 0;
    end
    offset = wide_t'($signed(e - seg_first[s]));
    candidate = seg_sum[s] - offset;
    if (candidate < seg_min[s]) seg_min[s] = candidate;
    seg_sum[s] = seg_sum[s] + wide_t'(d);
    bound = wide_t'(d) > wide_t'(f) ? wide_t'(d) : wide_t'(f);
    if (seg_sum[s] - offset - seg_min[s] > bound) begin
      violation(CHECK_BURST, $sformatf(
                "scheduler %0d: a window ending at %0h holds %0d units beyond its bound",
                s,
                e,
                seg_sum[s] - offset - seg_min[s] - bound
                ));
    end
  endfunction

  function void segment_end(int unsigned s);
    seg_on[s] = 0;
  endfunction

  function void check_order(int unsigned g, atime_t e);
    checked[CHECK_ORDER]++;
    if (order_on[g] && later(order_last[g], e)) begin
      violation(CHECK_ORDER, $sformatf(
                "group %0d: eligibility time %0h before the previous one %0h", g, e, order_last[g]
                ));
    end
    order_on[g]   = 1;
    order_last[g] = e;
  endfunction

  function void check_residence(int unsigned g, atime_t e, atime_t a);
    atime_t stay;
    checked[CHECK_RESIDENCE]++;
    stay = e - a;
    if (stay[ATS_TIME_W-1] || stay > (atime_t'(gcfg[g].max_residence) << ATS_FRAC)) begin
      violation(CHECK_RESIDENCE, $sformatf(
                "group %0d: eligibility %0h is %0d units after arrival %0h, limit %0d ns",
                g,
                e,
                $signed(
                    stay
                ),
                a,
                gcfg[g].max_residence
                ));
    end
  endfunction

  // The whole ns r on the result must satisfy 0 <= r x 2^20 - E < 2^20
  function void check_rounding(atime_t e, logic [ATS_NS_W-1:0] r);
    atime_t gap;
    checked[CHECK_ROUNDING]++;
    gap = {r, ATS_FRAC'(0)} - e;
    if (gap >= NS) begin
      violation(CHECK_ROUNDING, $sformatf("eligibility %0h rounded to %0d ns", e, r));
    end
  endfunction

  // SWEEP AND SCRUB
  // A visit raises both state rows to their floors
  function void visit(int unsigned row);
    if (row < scheds) begin
      void'(restart_sched(row));
      if (later(floor_bet(now), bet[row])) begin
        bet[row] = floor_bet(now);
        note(OUT_VISIT_RAISE);
      end
    end
    if (row < groups) begin
      void'(restart_group(row));
      if (later(floor_get(now), get[row])) begin
        get[row] = floor_get(now);
        note(OUT_VISIT_RAISE);
      end
    end
  endfunction

  // A scrub rewrites lost state rows and leaves every other row as it is
  function void scrub(int unsigned row);
    if (row < scheds) void'(restart_sched(row));
    if (row < groups) void'(restart_group(row));
  endfunction

  // HOST COMMANDS
  function int unsigned rows(table_e tbl);
    case (tbl)
      TBL_ATS_CFG:     return scheds;
      TBL_ATS_ST:      return scheds;
      TBL_ATS_GRP_CFG: return groups;
      TBL_ATS_GRP_ST:  return groups;
      TBL_ATS_CNT:     return scheds * NUM_ATS_CNT;
      default:         return 0;
    endcase
  endfunction

  static function bit op_allowed(table_e tbl, cmd_op_e op);
    case (tbl)
      TBL_ATS_CFG:     return op inside {CMD_READ, CMD_WRITE};
      TBL_ATS_ST:      return op inside {CMD_READ, CMD_RESET};
      TBL_ATS_GRP_CFG: return op inside {CMD_READ, CMD_WRITE};
      TBL_ATS_GRP_ST:  return op inside {CMD_READ, CMD_RESET};
      TBL_ATS_CNT:     return op inside {CMD_READ, CMD_READ_CLEAR};
      default:         return 0;
    endcase
  endfunction

  function bit row_ok(cmd_t c);
    if (c.op != CMD_WRITE || c.tbl != TBL_ATS_CFG) return 1;
    return cfg_ok(ats_cfg_t'(c.wdata), groups);
  endfunction

  // A command that passed the static checks, at its dispatch. poison tells
  // whether the row it writes gets an uncorrectable code.
  function void command(cmd_t c, bit poison, output logic [DATA_W-1:0] rdata,
                        output bit rdata_valid);
    int unsigned s;
    rdata = '0;
    rdata_valid = 1;
    case (c.tbl)
      TBL_ATS_CFG: begin
        if (c.op == CMD_READ) begin
          rdata = DATA_W'(cfg[c.index]);
        end else begin
          cfg[c.index] = ats_cfg_t'(c.wdata);
          cfg_poison[c.index] = poison;
          segment_end(c.index);
          rdata_valid = 0;
        end
      end
      TBL_ATS_ST: begin
        void'(restart_sched(c.index));
        if (c.op == CMD_READ) begin
          bet[c.index] = latest(bet[c.index], floor_bet(now));
          rdata = DATA_W'(bet[c.index]);
        end else begin
          bet[c.index] = floor_bet(now);
          st_poison[c.index] = poison;
          segment_end(c.index);
          rdata_valid = 0;
        end
      end
      TBL_ATS_GRP_CFG: begin
        if (c.op == CMD_READ) begin
          rdata = DATA_W'(gcfg[c.index]);
        end else begin
          gcfg[c.index] = ats_group_cfg_t'(c.wdata);
          gcfg_poison[c.index] = poison;
          rdata_valid = 0;
        end
      end
      TBL_ATS_GRP_ST: begin
        void'(restart_group(c.index));
        if (c.op == CMD_READ) begin
          get[c.index] = latest(get[c.index], floor_get(now));
          rdata = DATA_W'(get[c.index]);
        end else begin
          get[c.index] = floor_get(now);
          gst_poison[c.index] = poison;
          order_on[c.index] = 0;
          rdata_valid = 0;
        end
      end
      TBL_ATS_CNT: begin
        s = c.index / NUM_ATS_CNT;
        counter_row_read(s);
        rdata = DATA_W'(cnt[s][c.index%NUM_ATS_CNT]);
        if (c.op == CMD_READ_CLEAR) begin
          cnt[s][c.index%NUM_ATS_CNT] = '0;
          cnt_poison[s] = poison;
        end
      end
      default: rdata_valid = 0;
    endcase
  endfunction

  function logic [CNT_W-1:0] counter(int unsigned s, ats_cnt_e c);
    return cnt[s][c];
  endfunction

  // Normalized state as a read at the sampled cycle would return it
  function atime_t state(int unsigned s);
    return latest(bet[s], floor_bet(now));
  endfunction

  function atime_t group_state(int unsigned g);
    return latest(get[g], floor_get(now));
  endfunction

endclass
