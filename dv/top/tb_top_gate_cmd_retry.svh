// ADMIN WRITES RETRIED ACROSS A CONFIG CHANGE
// Two gates per round take CMD_CHANGE and then a TBL_GATE_CFG write in every
// engine visit, each refused with CERR_PENDING, until the change has
// completed. Their frames must follow the old list up to C and the new one
// from C.
localparam int unsigned RETRY_SLOTS = 2;  // gates 64 cycles apart in the engine round
localparam int unsigned RETRY_ROUNDS = 3;
localparam int unsigned RETRY_GATE[RETRY_ROUNDS*RETRY_SLOTS] = '{34, 98, 2, 66, 18, 82};
localparam int unsigned RETRY_ROUND = GATES > 16 ? GATES : 16;  // engine round, cycles
localparam longint unsigned RETRY_ALLOW = 64'd1 << GATE_REF_ALLOW_LOG2;
localparam longint unsigned RETRY_ENTRY = 4_000;
localparam longint unsigned RETRY_CYCLE = 16_000;
localparam int unsigned RETRY_EXT_GATE = 82;
localparam longint unsigned RETRY_EXT = 4_000;
localparam longint unsigned RETRY_SETUP = 50_000;  // commands before the first change time
localparam longint unsigned RETRY_PREP = 2_000;  // configuration writes before the commands
localparam longint unsigned RETRY_KNOWN_LEAD = 12_000;  // status read before the reference time
localparam longint unsigned RETRY_PAST = 4_000;  // writes go on this long after C
localparam longint unsigned RETRY_TAIL = 2 * RETRY_CYCLE;  // boundaries probed after C
localparam longint unsigned RETRY_LAG = 3_000;
localparam longint unsigned RETRY_AHEAD = 950;
localparam longint unsigned RETRY_SPACING = 10_000;  // between the change times of a round
localparam int unsigned RETRY_FRAME_GAP = 40;  // cycles between frames of one gate
localparam int unsigned RETRY_CHANGE_BOUND = GATES + 16;
localparam int unsigned RETRY_IRQ_WATCH = 4 * RETRY_CHANGE_BOUND;
localparam int unsigned RETRY_GAP_LIMIT = RETRY_ROUND + RETRY_ROUND / 2;
localparam int unsigned RETRY_PRINT_LIMIT = 20;

// Copy-back of the first list: 65 visits and one more for each fetch, of
// which four entries in 16,000 ns make one in three, so about 100 visits
// (130 us)
localparam longint unsigned RETRY_COPY_SPAN = 160_000;

localparam bit RETRY_OLD_OPEN[4] = '{1, 0, 1, 1};
localparam int RETRY_OLD_IPV[4] = '{1, -1, 3, 4};
localparam bit RETRY_NEW_OPEN[16] = '{0, 1, 1, 0, 1, 1, 0, 1, 1, 0, 1, 1, 0, 1, 0, 1};
localparam int RETRY_NEW_IPV[16] = '{-1, 5, 6, -1, 7, 0, -1, -1, 2, -1, 5, 6, -1, 6, -1, 7};

// Where C lies: on a cycle of the new list from an AdminBaseTime in the
// past, at a fixed distance after the planned reference time, or at a phase
// of the old cycle past that distance
typedef enum int unsigned {
  RETRY_PAST_BASE,
  RETRY_AT_OFFSET,
  RETRY_ON_GRID
} retry_place_e;

localparam retry_place_e RETRY_PLACE[RETRY_ROUNDS*RETRY_SLOTS] = '{
    RETRY_AT_OFFSET,
    RETRY_PAST_BASE,
    RETRY_ON_GRID,
    RETRY_ON_GRID,
    RETRY_ON_GRID,
    RETRY_ON_GRID
};
localparam longint unsigned RETRY_OFFSET[RETRY_ROUNDS*RETRY_SLOTS] = '{
    96_500,
    0,
    30_000,
    132_000,
    5_000,
    55_000
};
localparam longint unsigned RETRY_PHASE[RETRY_ROUNDS*RETRY_SLOTS] = '{
    0,
    5_000,
    6_001,
    12_000,
    1,
    2_000
};

// Status reads while pending, from the command. The first two rounds read
// only ahead of the reference time, and the last one reads earlier too.
localparam longint unsigned RETRY_EARLY[RETRY_ROUNDS*RETRY_SLOTS] = '{0, 0, 0, 0, 3_000, 12_000};

longint unsigned retry_old_base;
int unsigned retry_round;
bit retry_changed;  // every CMD_CHANGE of the round answered
bit retry_watching;

// ROUND STATE, BY SLOT
int unsigned retry_gate[RETRY_SLOTS];
int unsigned retry_list[RETRY_SLOTS];
gate_cfg_t retry_cfg[RETRY_SLOTS];
longint unsigned retry_change[RETRY_SLOTS];
longint unsigned retry_ref[RETRY_SLOTS];
longint unsigned retry_cmd_local[RETRY_SLOTS];
longint unsigned retry_last_answer[RETRY_SLOTS];
int unsigned retry_max_gap[RETRY_SLOTS];
int unsigned retry_over[RETRY_SLOTS];  // answers more than a visit apart
int unsigned retry_writes[RETRY_SLOTS];
int unsigned retry_after_c[RETRY_SLOTS];
bit retry_early_done[RETRY_SLOTS];
bit retry_early_known[RETRY_SLOTS];
bit retry_known_done[RETRY_SLOTS];
bit retry_known[RETRY_SLOTS];
longint unsigned retry_known_at[RETRY_SLOTS];  // of the read, from the command
bit retry_done[RETRY_SLOTS];
int retry_irq_rise[RETRY_SLOTS];
int unsigned retry_order[RETRY_SLOTS];  // slots by change time
int unsigned retry_irq_cleared;
bit retry_irq_due;
int unsigned retry_slot_of[int unsigned];

// TOTALS
int unsigned retry_hits[2][2];  // old or new list, closed or open
int unsigned retry_wrong[2][2];
int unsigned retry_round_hits[2][2];
int unsigned retry_model_differs;
int unsigned retry_probes;
int unsigned retry_refused;
int unsigned retry_printed;

function automatic string retry_at(int unsigned k, longint unsigned t);
  if (t >= retry_change[k]) return $sformatf("C+%0d", t - retry_change[k]);
  return $sformatf("C-%0d", retry_change[k] - t);
endfunction

// New list of slot s of all rounds
function automatic int unsigned retry_variant(int unsigned s);
  return (s % RETRY_SLOTS + s / RETRY_SLOTS) % 4;
endfunction

function automatic longint unsigned retry_grid(longint unsigned t);
  return hm_ref_gate::grid_at_or_after(retry_old_base, RETRY_CYCLE, t);
endfunction

// SCHEDULE BY THE SPECIFICATION
// The old list runs from its base time in cycles of 16,000 ns. The cycle
// rule ends the first cycle whose end plus extension reaches C at C, which
// cuts it or holds its last entry up to C. The new list runs from C.
function automatic void retry_rule(int unsigned k, longint unsigned t, output bit new_list,
                                   output bit open, output int ipv);
  longint unsigned last_start;
  longint unsigned start;
  longint unsigned offset;
  longint unsigned ext;
  int unsigned     entry;
  new_list = t >= retry_change[k];
  if (new_list) begin
    entry = ((t - retry_change[k]) % RETRY_CYCLE) / RETRY_ENTRY;
    open  = RETRY_NEW_OPEN[retry_list[k]*4+entry];
    ipv   = RETRY_NEW_IPV[retry_list[k]*4+entry];
    return;
  end
  ext = retry_gate[k] == RETRY_EXT_GATE ? RETRY_EXT : 0;
  last_start = retry_grid(retry_change[k] - RETRY_CYCLE - ext);
  start = t >= last_start ? last_start : retry_grid(t + 1) - RETRY_CYCLE;
  offset = t - start;
  entry = offset >= RETRY_CYCLE ? 3 : offset / RETRY_ENTRY;
  open = RETRY_OLD_OPEN[entry];
  ipv = RETRY_OLD_IPV[entry];
endfunction

// FRAMES
task automatic retry_send(int unsigned k, longint unsigned stamp);
  tb_frame_t frame;
  frame.desc = stream_desc(retry_gate[k], 1);
  frame.desc.pcp = 3'($urandom_range(7));
  frame.desc.port = k;
  split_time(stamp, frame.desc.ts_sec, frame.desc.ts_ns);
  frame.ts = stamp;
  frame.ready_ps = now_ps;
  frame.check_bound = 1;
  ports[k].queue.push_back(frame);
endtask

// One frame per gate every 40 cycles, the gates 10 cycles apart
task automatic retry_traffic();
  int unsigned k;
  bit          live;
  while (!retry_changed) @(negedge clk);
  k = 0;
  do begin
    repeat (RETRY_FRAME_GAP / RETRY_SLOTS) @(negedge clk);
    k = (k + 1) % RETRY_SLOTS;
    if (ptp_now() < retry_change[k] + RETRY_TAIL + RETRY_LAG) begin
      retry_send(k, ptp_now() - $urandom_range(RETRY_LAG));
    end
    live = 0;
    for (int i = 0; i < RETRY_SLOTS; i++) begin
      live |= ptp_now() < retry_change[i] + RETRY_TAIL + RETRY_LAG;
    end
  end while (live);
endtask

// Frames 1 ns before and at every boundary from the commands on, offered
// 950 ns ahead of it and again up to 3 us after it
task automatic retry_probe();
  longint unsigned keys    [$];
  longint unsigned offer_at[$];
  longint unsigned point_at[$];
  int unsigned     slot    [$];
  longint unsigned from;
  longint unsigned b;
  int unsigned     i;
  while (!retry_changed) @(negedge clk);
  from = ptp_now() + RETRY_AHEAD + 100;
  for (int k = 0; k < RETRY_SLOTS; k++) begin
    b = retry_old_base + hm_ref_gate::ceil_steps(from - retry_old_base, RETRY_ENTRY) * RETRY_ENTRY;
    while (b < retry_change[k] + RETRY_TAIL) begin
      offer_at.push_back(b - RETRY_AHEAD);
      offer_at.push_back(b + $urandom_range(100, RETRY_LAG - 500));
      repeat (2) begin
        point_at.push_back(b);
        slot.push_back(k);
      end
      if (b < retry_change[k] && b + RETRY_ENTRY > retry_change[k]) b = retry_change[k];
      else b += RETRY_ENTRY;
    end
  end
  foreach (offer_at[j]) keys.push_back(offer_at[j] * 4096 + j);
  keys.sort();
  foreach (keys[j]) begin
    i = keys[j] % 4096;
    while (ptp_now() < offer_at[i]) @(negedge clk);
    retry_send(slot[i], point_at[i] - 1);
    retry_send(slot[i], point_at[i]);
    retry_probes += 2;
  end
endtask

// Seen at the falling edge before the scoreboard takes the result, which
// compares it with the model
function automatic void retry_result(tb_expect_t entry);
  hm_ref_gate_point_t       point;
  longint unsigned          ts;
  int unsigned              k;
  bit                       new_list;
  bit                       open;
  int                       ipv;
  logic               [2:0] exp_ipv;
  bit                       agree;
  bit                       ok;
  if (!entry.res.handle_valid || !retry_slot_of.exists(entry.res.handle)) return;
  k  = retry_slot_of[entry.res.handle];
  ts = hm_ref_psfp::linearize(entry.desc.ts_sec, entry.desc.ts_ns);
  retry_rule(k, ts, new_list, open, ipv);
  exp_ipv = ipv >= 0 ? 3'(ipv) : entry.desc.pcp;

  point = model.gate.point(retry_gate[k], ts);
  agree = point.open == open && (ipv < 0 ? !point.ipv_valid : point.ipv_valid && point.ipv == 3'(ipv));
  if (!agree) retry_model_differs++;
  check(agree, $sformatf(
        "round %0d gate %0d stamped %s: the model shows open %0d IPV %0d/%0d, the lists give open %0d IPV %0d",
        retry_round,
        retry_gate[k],
        retry_at(
            k, ts
        ),
        point.open,
        point.ipv_valid,
        point.ipv,
        open,
        ipv
        ));

  ok = res_pass == open && res_reason == (open ? REASON_NONE : REASON_GATE_CLOSED) && res_ipv == exp_ipv;
  retry_hits[new_list][open]++;
  retry_round_hits[new_list][open]++;
  if (ok) return;
  retry_wrong[new_list][open]++;
  if (retry_printed >= RETRY_PRINT_LIMIT) return;
  retry_printed++;
  $display(
      "CASE %s round %0d gate %0d stamped %s (ref %s) at T_local %s: pass %0d %s IPV %0d, expected %s IPV %0d",
      test_name, retry_round, retry_gate[k], retry_at(k, ts), retry_at(k, retry_ref[k]), retry_at(
      k, entry.t_local), res_pass, res_reason.name(), res_ipv, open ? "pass" : "GATE_CLOSED",
      exp_ipv);
endfunction

task automatic retry_watch();
  while (retry_watching) begin
    @(negedge clk);
    if (res_valid === 1'b1 && expected.size() > 0 && expected[0].disp_cycle == cycle - LATENCY) begin
      retry_result(expected[0]);
    end
  end
endtask

// INTERRUPT
// The gates complete in the order of their change times, each alone on the
// line, because the host clears the cause after each one
task automatic retry_irq_watch();
  int unsigned     k;
  longint unsigned c_cycle;
  while (!retry_changed) @(negedge clk);
  for (int n = 0; n < RETRY_SLOTS; n++) begin
    k = retry_order[n];
    while (retry_irq_cleared <= n) @(negedge clk);
    check(ptp_now() + RETRY_SPACING / 2 < retry_change[k], $sformatf(
          "round %0d gate %0d: IRQ_GATE_CHANGE cleared at %s",
          retry_round,
          retry_gate[k],
          retry_at(
              k, ptp_now()
          )
          ));
    c_cycle = 0;
    retry_irq_rise[k] = -1;
    while (c_cycle == 0 || cycle < c_cycle + RETRY_IRQ_WATCH) begin
      @(negedge clk);
      if (c_cycle == 0 && ptp_now() >= retry_change[k]) c_cycle = cycle;
      if (irq === 1'b1 && retry_irq_rise[k] < 0) begin
        check(c_cycle != 0, $sformatf(
              "round %0d gate %0d: IRQ_GATE_CHANGE at local time %s",
              retry_round,
              retry_gate[k],
              retry_at(
                  k, ptp_now()
              )
              ));
        retry_irq_rise[k] = c_cycle == 0 ? 0 : int'(cycle - c_cycle);
      end
    end
    check(retry_irq_rise[k] >= 0 && retry_irq_rise[k] <= RETRY_CHANGE_BOUND, $sformatf(
          "round %0d gate %0d: IRQ_GATE_CHANGE rose %0d cycles after the local time reached C, bound %0d",
          retry_round,
          retry_gate[k],
          retry_irq_rise[k],
          RETRY_CHANGE_BOUND
          ));
    retry_irq_due = n + 1 < RETRY_SLOTS;
  end
endtask

// HOST
// The status command returns DATA[0] alone, and the words above the
// operational configuration are read after it. A read of every word takes
// about 30 cycles longer, and the command on the other gate would then miss
// its visit.
task automatic retry_status(int unsigned k, output gate_status_t status);
  cmd_err_e              err;
  logic     [DATA_W-1:0] rdata;
  logic     [      31:0] word;
  host_cmd(CMD_READ, TBL_GATE_ST, retry_gate[k], '0, 1, err, rdata);
  check(err == CERR_NONE, $sformatf("status read of gate %0d answered %s", retry_gate[k], err.name()
        ));
  for (int w = $bits(gate_cfg_t) / 32; w < words_of($bits(gate_status_t)); w++) begin
    reg_read(REG_DATA + 16'(4 * w), word);
    rdata[32*w+:32] = word;
  end
  status = rdata[$bits(gate_status_t)-1:0];
endtask

// One command on the gate of slot k: a status read when one is due, a
// write of the next configuration otherwise
task automatic retry_serve(int unsigned k, int unsigned s);
  gate_status_t                 status;
  gate_cfg_t                    next;
  cmd_err_e                     err;
  logic            [DATA_W-1:0] rdata;
  longint unsigned              now;
  int unsigned                  gap;
  int unsigned                  g;
  g   = retry_gate[k];
  now = ptp_now();
  if (now >= retry_change[k] + RETRY_PAST) begin
    retry_status(k, status);
    check(!status.pending && !status.change_known && status.change_time == 0 && status.oper_valid,
          $sformatf(
          "round %0d gate %0d status at %s: pending %0d known %0d change %0d oper valid %0d, expected the change complete",
          retry_round,
          g,
          retry_at(
              k, now
          ),
          status.pending,
          status.change_known,
          status.change_time,
          status.oper_valid
          ));
    retry_done[k] = 1;
  end else if (RETRY_EARLY[s] != 0 && !retry_early_done[k] &&
               now >= retry_cmd_local[k] + RETRY_EARLY[s]) begin
    retry_status(k, status);
    check(status.pending && (!status.change_known || status.change_time == retry_change[k]),
          $sformatf(
          "round %0d gate %0d status %0d ns after the command: pending %0d known %0d change %0d, C %0d",
          retry_round,
          g,
          now - retry_cmd_local[k],
          status.pending,
          status.change_known,
          status.change_time,
          retry_change[k]
          ));
    retry_early_done[k]  = 1;
    retry_early_known[k] = status.change_known;
  end else if (!retry_known_done[k] && now + RETRY_KNOWN_LEAD >= retry_ref[k]) begin
    retry_status(k, status);
    check(status.pending && status.change_known && status.change_time == retry_change[k], $sformatf(
          "round %0d gate %0d status at the reference time less %0d ns: pending %0d known %0d change %0d, C %0d",
          retry_round,
          g,
          retry_ref[k] - now,
          status.pending,
          status.change_known,
          status.change_time,
          retry_change[k]
          ));
    retry_known_done[k] = 1;
    retry_known[k]      = status.change_known;
    retry_known_at[k]   = now - retry_cmd_local[k];
  end else begin
    next = retry_cfg[k];
    next.admin_state = !next.admin_state;
    next.base_time += 64 * RETRY_CYCLE;
    host_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(next), words_of($bits(gate_cfg_t)), err, rdata);
    check(err == CERR_PENDING, $sformatf(
          "round %0d gate %0d write at %s answered %s", retry_round, g, retry_at(k, now), err.name()
          ));
    retry_refused += err == CERR_PENDING;
    retry_writes[k]++;
    if (now >= retry_change[k]) retry_after_c[k]++;
  end

  // The next command must meet the gate's next visit
  gap = cycle - retry_last_answer[k];
  if (gap > retry_max_gap[k]) retry_max_gap[k] = gap;
  if (gap > RETRY_GAP_LIMIT) retry_over[k]++;
  retry_last_answer[k] = cycle;
endtask

task automatic retry_host(int unsigned r);
  longint unsigned keys [$];
  bit              busy;
  for (int k = 0; k < RETRY_SLOTS; k++) begin
    simple_cmd(CMD_CHANGE, TBL_GATE_CFG, retry_gate[k], '0, 0, CERR_NONE);
    retry_last_answer[k] = cycle;
    retry_cmd_local[k] = cmd_ref_local;
    retry_ref[k] = cmd_ref_local + RETRY_ALLOW;
    retry_change[k] = model.gate.change_time(retry_gate[k]);
  end
  for (int k = 0; k < RETRY_SLOTS; k++) keys.push_back(retry_change[k] * RETRY_SLOTS + k);
  keys.sort();
  foreach (keys[n]) retry_order[n] = keys[n] % RETRY_SLOTS;
  retry_changed = 1;
  do begin
    busy = 0;
    for (int k = 0; k < RETRY_SLOTS; k++) begin
      if (retry_done[k]) continue;
      busy = 1;
      retry_serve(k, r * RETRY_SLOTS + k);
    end
    if (retry_irq_due) begin
      retry_irq_due = 0;
      reg_write(REG_INT_STATUS, 32'd1 << IRQ_GATE_CHANGE);
      retry_irq_cleared++;
    end
  end while (busy);
endtask

// ROUND
function automatic gate_cfg_t retry_new_cfg(int unsigned r, int unsigned k, longint unsigned base);
  gate_cfg_t cfg;
  cfg = '0;
  cfg.enable = 1;
  cfg.admin_state = (r + k) % 2;
  cfg.list_len = 4;
  cfg.cycle_time = RETRY_CYCLE;
  cfg.base_time = base;
  return cfg;
endfunction

task automatic retry_round_run(int unsigned r);
  logic            [DATA_W-1:0] rdata;
  gate_status_t                 status;
  longint unsigned              ref_plan;
  longint unsigned              base;
  int unsigned                  s;
  retry_round   = r;
  retry_changed = 0;
  retry_irq_due = 0;
  retry_slot_of.delete();
  foreach (retry_round_hits[i, j]) retry_round_hits[i][j] = 0;

  // New configurations, the change times planned from the time of the commands
  ref_plan = ptp_now() + RETRY_PREP + RETRY_ALLOW;
  for (int k = 0; k < RETRY_SLOTS; k++) begin
    s = r * RETRY_SLOTS + k;
    retry_gate[k] = RETRY_GATE[s];
    retry_list[k] = retry_variant(s);
    retry_slot_of[retry_gate[k]] = k;
    case (RETRY_PLACE[s])
      RETRY_PAST_BASE: base = retry_old_base - 40 * RETRY_CYCLE + RETRY_PHASE[s];
      RETRY_AT_OFFSET: base = ref_plan + RETRY_OFFSET[s];
      default: base = retry_grid(ref_plan + RETRY_OFFSET[s]) + RETRY_PHASE[s];
    endcase
    retry_cfg[k] = retry_new_cfg(r, k, base);
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, retry_gate[k], DATA_W'(retry_cfg[k]), $bits(gate_cfg_t),
               CERR_NONE);
    retry_max_gap[k] = 0;
    retry_over[k] = 0;
    retry_writes[k] = 0;
    retry_after_c[k] = 0;
    retry_early_done[k] = 0;
    retry_early_known[k] = 0;
    retry_known_done[k] = 0;
    retry_known[k] = 0;
    retry_known_at[k] = 0;
    retry_done[k] = 0;
    retry_irq_rise[k] = -1;
  end
  reg_write(REG_INT_STATUS, 32'd1 << IRQ_GATE_CHANGE);
  retry_irq_cleared = 1;

  fork
    retry_host(r);
    retry_traffic();
    retry_probe();
    retry_irq_watch();
  join
  drain();

  // Operational configuration after the change, read in full
  for (int k = 0; k < RETRY_SLOTS; k++) begin
    table_read(TBL_GATE_ST, retry_gate[k], $bits(gate_status_t), rdata);
    status = rdata[$bits(gate_status_t)-1:0];
    check(!status.pending && status.oper_valid && status.oper == retry_cfg[k], $sformatf(
          "round %0d gate %0d after the change: pending %0d oper valid %0d base %0d cycle %0d, expected base %0d",
          r,
          retry_gate[k],
          status.pending,
          status.oper_valid,
          status.oper.base_time,
          status.oper.cycle_time,
          retry_cfg[k].base_time
          ));
  end

  // Change times as planned and far enough apart for the interrupt checks
  for (int k = 0; k < RETRY_SLOTS; k++) begin
    s = r * RETRY_SLOTS + k;
    if (RETRY_PLACE[s] != RETRY_PAST_BASE) begin
      check(retry_change[k] == retry_cfg[k].base_time, $sformatf(
            "round %0d gate %0d: change at %0d, AdminBaseTime %0d is before the reference %0d",
            r,
            retry_gate[k],
            retry_change[k],
            retry_cfg[k].base_time,
            retry_ref[k]
            ));
    end
    check(retry_change[k] >= retry_ref[k], $sformatf(
          "round %0d gate %0d: change before its reference time", r, retry_gate[k]));
    check(retry_over[k] == 0, $sformatf(
          "round %0d gate %0d: %0d commands missed a visit, answers up to %0d cycles apart",
          r,
          retry_gate[k],
          retry_over[k],
          retry_max_gap[k]
          ));
    check(retry_after_c[k] > 0, $sformatf(
          "round %0d gate %0d: no write at or after C", r, retry_gate[k]));
  end
  foreach (retry_order[n]) begin
    if (n > 0) begin
      check(retry_change[retry_order[n]] >= retry_change[retry_order[n-1]] + RETRY_SPACING,
            $sformatf(
            "round %0d: gates %0d and %0d change less than %0d ns apart",
            r,
            retry_gate[retry_order[n-1]],
            retry_gate[retry_order[n]],
            RETRY_SPACING
            ));
    end
  end

  for (int k = 0; k < RETRY_SLOTS; k++) begin
    s = r * RETRY_SLOTS + k;
    $display($sformatf({"MEASURE %s round=%0d gate=%0d change_after_ref=%0d old_phase=%0d ",
                        "early_read_after_cmd=%0d early_known=%0d read_after_cmd=%0d known_at_read=%0d ",
                        "writes=%0d writes_after_c=%0d answer_gap_max=%0d irq_cycles=%0d"},
                         test_name, r, retry_gate[k], retry_change[k] - retry_ref[k],
                         (retry_change[k] - retry_old_base) % RETRY_CYCLE, RETRY_EARLY[s],
                         retry_early_known[k], retry_known_at[k], retry_known[k], retry_writes[k],
                         retry_after_c[k], retry_max_gap[k], retry_irq_rise[k]));
  end
  $display(
      "MEASURE %s round=%0d frames=%0d old_open=%0d old_closed=%0d new_open=%0d new_closed=%0d",
      test_name, r,
      retry_round_hits[0][1] + retry_round_hits[0][0] + retry_round_hits[1][1] + retry_round_hits[1][0],
      retry_round_hits[0][1], retry_round_hits[0][0], retry_round_hits[1][1],
      retry_round_hits[1][0]);
endtask

task automatic test_gate_cmd_retry();
  gate_cfg_t   cfg;
  int unsigned g;
  start_block();
  reg_write(REG_INT_ENABLE, 32'd1 << IRQ_GATE_CHANGE);
  foreach (RETRY_GATE[s]) stream_setup(RETRY_GATE[s], 1, filter_cfg(0, 0, RETRY_GATE[s], -1));

  // Old list in force on every gate, the hold closed
  retry_old_base = ptp_now() + RETRY_ALLOW + RETRY_SETUP;
  foreach (RETRY_GATE[s]) begin
    g = RETRY_GATE[s];
    for (int i = 0; i < 4; i++) begin
      gate_entry_write(g, i, gate_entry(RETRY_OLD_OPEN[i], RETRY_OLD_IPV[i], RETRY_ENTRY, 0));
    end
    cfg = '0;
    cfg.enable = 1;
    cfg.list_len = 4;
    cfg.cycle_time = RETRY_CYCLE;
    cfg.cycle_ext = g == RETRY_EXT_GATE ? RETRY_EXT : 0;
    cfg.base_time = retry_old_base;
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(cfg), $bits(gate_cfg_t), CERR_NONE);
  end
  foreach (RETRY_GATE[s]) begin
    simple_cmd(CMD_CHANGE, TBL_GATE_CFG, RETRY_GATE[s], '0, 0, CERR_NONE);
    check(model.gate.change_time(RETRY_GATE[s]) == retry_old_base, $sformatf(
          "gate %0d: first change at %0d, expected %0d",
          RETRY_GATE[s],
          model.gate.change_time(
              RETRY_GATE[s]
          ),
          retry_old_base
          ));
  end

  // New lists once the copy-back has ended
  wait_gate_time(retry_old_base + RETRY_COPY_SPAN);
  foreach (RETRY_GATE[s]) begin
    for (int i = 0; i < 4; i++) begin
      gate_entry_write(
          RETRY_GATE[s], i, gate_entry(
          RETRY_NEW_OPEN[retry_variant(s)*4+i], RETRY_NEW_IPV[retry_variant(s)*4+i], RETRY_ENTRY, 0
          ));
    end
  end

  foreach (retry_hits[i, j]) begin
    retry_hits[i][j]  = 0;
    retry_wrong[i][j] = 0;
  end
  retry_model_differs = 0;
  retry_probes = 0;
  retry_refused = 0;
  retry_printed = 0;
  retry_watching = 1;
  fork
    retry_watch();
  join_none
  for (int r = 0; r < RETRY_ROUNDS; r++) begin
    retry_round_run(r);
  end
  retry_watching = 0;

  $display($sformatf(
               {"MEASURE %s frames=%0d probes=%0d old_open=%0d old_closed=%0d new_open=%0d ",
                "new_closed=%0d wrong=%0d model_differs=%0d refused=%0d"}, test_name,
                 retry_hits[0][1] + retry_hits[0][0] + retry_hits[1][1] + retry_hits[1][0],
                 retry_probes, retry_hits[0][1], retry_hits[0][0], retry_hits[1][1],
                 retry_hits[1][0],
                 retry_wrong[0][0] + retry_wrong[0][1] + retry_wrong[1][0] + retry_wrong[1][1],
                 retry_model_differs, retry_refused));
  for (int i = 0; i < 2; i++) begin
    for (int j = 0; j < 2; j++) begin
      check(retry_hits[i][j] > 0, $sformatf(
            "no frame on the %s list while %s", i ? "new" : "old", j ? "open" : "closed"));
      check(retry_wrong[i][j] == 0, $sformatf(
            "%0d frames on the %s list while %s got another gate decision",
            retry_wrong[i][j],
            i ? "new" : "old",
            j ? "open" : "closed"
            ));
    end
  end
  check(model.range_count == 0, "a frame was out of range");
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
endtask
