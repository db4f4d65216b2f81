// GATE HOLD UNDER A HOST WRITE IN EVERY VISIT
// Gates 35, 77 and 120 take a write of their own admin configuration in
// every engine visit across a PTP step, while gate 99 takes none. Each gate
// must hold until the first cycle boundary B at or after the step reference
// and run its list from entry 0 at B.
localparam int unsigned CMD_STEP_COUNT = 4;
localparam int unsigned CMD_STEP_WRITTEN = 3;  // the first three gates take the writes
localparam int unsigned CMD_STEP_GATE[CMD_STEP_COUNT] = '{35, 77, 120, 99};
localparam int unsigned CMD_STEP_ROUND = GATES > 16 ? GATES : 16;
localparam int unsigned CMD_STEP_GAP_LIMIT = CMD_STEP_ROUND + CMD_STEP_ROUND / 2;

// The visit after the re-sync visit, which comes by n + max(GATES, 16) + 9
// after the strobe in cycle n, answers the first write at the latest
localparam int unsigned CMD_STEP_FIRST_LIMIT = 2 * CMD_STEP_ROUND + 24;

localparam longint unsigned CMD_STEP_CYCLE = 16_000;
localparam longint unsigned CMD_STEP_INTERVAL = 4_000;
localparam int unsigned CMD_STEP_ENTRIES = 4;
localparam bit CMD_STEP_OPEN[CMD_STEP_ENTRIES] = '{1, 0, 1, 1};
localparam int CMD_STEP_IPV[CMD_STEP_ENTRIES] = '{1, -1, 3, 4};
localparam bit CMD_STEP_HOLD_OPEN[CMD_STEP_COUNT] = '{0, 1, 1, 0};
localparam int CMD_STEP_HOLD_IPV[CMD_STEP_COUNT] = '{-1, 6, -1, -1};
localparam longint unsigned CMD_STEP_OFFSET[CMD_STEP_COUNT] = '{0, 1_111, 5_555, 9_999};
localparam longint unsigned CMD_STEP_REF = 64'd1 << GATE_REF_ALLOW_LOG2;
localparam longint unsigned CMD_STEP_AFTER = 40_000;  // writes and frames past the reference
localparam longint unsigned CMD_STEP_EARLY = 5_000;  // writes ahead of some steps
localparam longint unsigned CMD_STEP_BEFORE = 2_500;  // one frame per gate stamped before the step
localparam int unsigned CMD_STEP_FRAME_CYCLES = 40;
localparam int unsigned CMD_STEP_STATES = 1 + CMD_STEP_ENTRIES;  // hold, then entries 0 to 3
localparam int unsigned CMD_STEP_PRINT_LIMIT = 8;

// The spec bound for the copy-back with no host list command
localparam longint unsigned CMD_STEP_COPY_SPAN = 400_000;

localparam longint signed CMD_STEP_PROBES[10] = '{
    -1, 0, 3_999, 4_000, 7_999, 8_000, 11_999, 12_000, 15_999, 16_000
};

bit cmd_step_watching;
bit cmd_step_judging;
bit cmd_step_writing;
bit cmd_step_writer_done;
int unsigned cmd_step_round_index;
longint unsigned cmd_step_base[CMD_STEP_COUNT];
longint unsigned cmd_step_end[CMD_STEP_COUNT];  // B, the first boundary after the hold

// ROUND COUNTS
int unsigned cmd_step_writes[CMD_STEP_COUNT];
longint unsigned cmd_step_answer[CMD_STEP_COUNT];  // cycle of the last answer
longint unsigned cmd_step_first_answer[CMD_STEP_COUNT];
longint unsigned cmd_step_last_local[CMD_STEP_COUNT];
int unsigned cmd_step_gap_max[CMD_STEP_COUNT];
int unsigned cmd_step_seen[CMD_STEP_COUNT][CMD_STEP_STATES];
int unsigned cmd_step_wrong[CMD_STEP_COUNT];
bit cmd_step_end_seen[CMD_STEP_COUNT];
int unsigned cmd_step_printed;

// TOTALS
int unsigned cmd_step_total[CMD_STEP_STATES];
int unsigned cmd_step_wrong_total;
int unsigned cmd_step_model_differs;
int unsigned cmd_step_writes_total;

function automatic int cmd_step_index(int unsigned g);
  for (int k = 0; k < CMD_STEP_COUNT; k++) if (CMD_STEP_GATE[k] == g) return k;
  return -1;
endfunction

function automatic string cmd_step_at(int unsigned k, longint unsigned t);
  if (t >= cmd_step_end[k]) return $sformatf("B+%0d", t - cmd_step_end[k]);
  return $sformatf("B-%0d", cmd_step_end[k] - t);
endfunction

// Hold before B, else the entry running at t on the list resumed at B
function automatic int unsigned cmd_step_state(int unsigned k, longint unsigned t);
  if (t < cmd_step_end[k]) return 0;
  return 1 + ((t - cmd_step_end[k]) % CMD_STEP_CYCLE) / CMD_STEP_INTERVAL;
endfunction

function automatic string cmd_step_state_name(int unsigned state);
  if (state == 0) return "the hold";
  return $sformatf("entry %0d", state - 1);
endfunction

function automatic gate_cfg_t cmd_step_cfg(int unsigned k);
  gate_cfg_t cfg;
  cfg = '0;
  cfg.enable = 1;
  cfg.admin_state = CMD_STEP_HOLD_OPEN[k];
  cfg.admin_ipv_valid = CMD_STEP_HOLD_IPV[k] >= 0;
  cfg.admin_ipv = CMD_STEP_HOLD_IPV[k] >= 0 ? 3'(CMD_STEP_HOLD_IPV[k]) : '0;
  cfg.list_len = CMD_STEP_ENTRIES;
  cfg.cycle_time = CMD_STEP_CYCLE;
  cfg.base_time = cmd_step_base[k];
  return cfg;
endfunction

// FRAMES
task automatic cmd_step_send(int unsigned k, longint unsigned ts, bit bound);
  tb_frame_t frame;
  frame.desc = stream_desc(CMD_STEP_GATE[k], 1);
  frame.desc.port = k;
  split_time(ts, frame.desc.ts_sec, frame.desc.ts_ns);
  frame.ts = ts;
  frame.ready_ps = now_ps;
  frame.check_bound = bound;
  ports[k].queue.push_back(frame);
endtask

// One frame per gate every 40 cycles stamped at the local time, and the
// probes around B and the entry starts after it, each sent once the local
// time reaches its stamp
task automatic cmd_step_frames(longint unsigned t_step, longint unsigned t_last);
  longint unsigned probes[CMD_STEP_COUNT][$];
  longint unsigned next;
  for (int k = 0; k < CMD_STEP_COUNT; k++) begin
    foreach (CMD_STEP_PROBES[i]) probes[k].push_back(cmd_step_end[k] + CMD_STEP_PROBES[i]);
    cmd_step_send(k, t_step - CMD_STEP_BEFORE, 0);
  end
  next = cycle;
  while (ptp_now() < t_last) begin
    @(negedge clk);
    if (cycle >= next) begin
      for (int k = 0; k < CMD_STEP_COUNT; k++) cmd_step_send(k, ptp_now(), 1);
      next = cycle + CMD_STEP_FRAME_CYCLES;
    end
    for (int k = 0; k < CMD_STEP_COUNT; k++) begin
      while (probes[k].size() > 0 && ptp_now() >= probes[k][0]) begin
        cmd_step_send(k, probes[k].pop_front(), 1);
      end
    end
  end
endtask

// Each result against the rule of its stamp, from the RTL and from the
// model, which the scoreboard also compares
function automatic void cmd_step_result(tb_expect_t entry);
  longint unsigned ts;
  int              k;
  int unsigned     state;
  bit              open;
  int              ipv_rule;
  bit              pass;
  reason_e         reason;
  logic            [2:0] ipv;
  bit              model_ok;
  bit              rtl_ok;
  string           text;
  if (!cmd_step_judging || !entry.res.handle_valid) return;
  k = cmd_step_index(entry.res.handle);
  if (k < 0) return;
  ts = hm_ref_psfp::linearize(entry.desc.ts_sec, entry.desc.ts_ns);
  state = cmd_step_state(k, ts);
  if (state == 0) begin
    open = CMD_STEP_HOLD_OPEN[k];
    ipv_rule = CMD_STEP_HOLD_IPV[k];
  end else begin
    open = CMD_STEP_OPEN[state-1];
    ipv_rule = CMD_STEP_IPV[state-1];
  end
  pass = open;
  reason = open ? REASON_NONE : REASON_GATE_CLOSED;
  ipv = open && ipv_rule >= 0 ? 3'(ipv_rule) : entry.desc.pcp;

  model_ok = entry.res.pass == pass && entry.res.reason == reason && entry.res.ipv == ipv;
  if (!model_ok) cmd_step_model_differs++;
  check(model_ok, $sformatf(
        "round %0d gate %0d stamped %s: the model gives pass %0d %s IPV %0d, the rule %s",
        cmd_step_round_index,
        CMD_STEP_GATE[k],
        cmd_step_at(k, ts),
        entry.res.pass,
        entry.res.reason.name(),
        entry.res.ipv,
        cmd_step_state_name(state)
        ));

  rtl_ok = res_pass == pass && res_reason == reason && res_ipv == ipv;
  text = $sformatf(
      {
        "round %0d gate %0d stamped %s dispatched at T_local %s: pass %0d %s IPV %0d, ",
        "expected %s (pass %0d %s IPV %0d)"
      },
      cmd_step_round_index,
      CMD_STEP_GATE[k],
      cmd_step_at(k, ts),
      cmd_step_at(k, entry.t_local),
      res_pass,
      res_reason.name(),
      res_ipv,
      cmd_step_state_name(state),
      pass,
      reason.name(),
      ipv
  );
  check(rtl_ok, text);
  if (!rtl_ok) begin
    cmd_step_wrong[k]++;
    cmd_step_wrong_total++;
    if (cmd_step_printed < CMD_STEP_PRINT_LIMIT) begin
      cmd_step_printed++;
      $display("CASE %s %s", test_name, text);
    end
    return;
  end
  cmd_step_seen[k][state]++;
  cmd_step_total[state]++;
  if (ts == cmd_step_end[k]) cmd_step_end_seen[k] = 1;
endfunction

// At the falling edge, the result that the scoreboard takes at the next edge
task automatic cmd_step_watch();
  int leaving;
  while (cmd_step_watching) begin
    @(negedge clk);
    leaving = leaving_entry();
    if (leaving >= 0) cmd_step_result(expected[leaving]);
  end
endtask

// WRITES
// The gates take turns, one command at a time, and the answer to each
// write comes in the visit of its gate. The written gates lie about a third
// of a round apart, so the next write reaches its gate ahead of that gate's
// visit.
task automatic cmd_step_writer();
  int unsigned k;
  int unsigned g;
  int unsigned gap;
  k = 0;
  while (cmd_step_writing) begin
    g = CMD_STEP_GATE[k];
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(model.gate.admin_config(g)), $bits(gate_cfg_t),
               CERR_NONE);
    if (cmd_step_answer[k] != 0) begin
      gap = int'(cycle - cmd_step_answer[k]);
      if (gap > cmd_step_gap_max[k]) cmd_step_gap_max[k] = gap;
    end else begin
      cmd_step_first_answer[k] = cycle;
    end
    cmd_step_answer[k] = cycle;
    cmd_step_last_local[k] = ptp_now();
    cmd_step_writes[k]++;
    cmd_step_writes_total++;
    k = (k + 1) % CMD_STEP_WRITTEN;
  end
  cmd_step_writer_done = 1;
endtask

task automatic cmd_step_writer_start();
  cmd_step_writing = 1;
  cmd_step_writer_done = 0;
  fork
    cmd_step_writer();
  join_none
endtask

// ROUND
task automatic cmd_step_round(int unsigned r, longint signed delta, bit early);
  longint unsigned last_resync;
  longint unsigned strobe;
  longint unsigned t_step;
  longint unsigned t_last;
  longint signed   first;
  string           end_text;

  cmd_step_round_index = r;
  for (int k = 0; k < CMD_STEP_COUNT; k++) begin
    cmd_step_writes[k] = 0;
    cmd_step_answer[k] = 0;
    cmd_step_first_answer[k] = 0;
    cmd_step_last_local[k] = 0;
    cmd_step_gap_max[k] = 0;
    cmd_step_wrong[k] = 0;
    cmd_step_end_seen[k] = 0;
    for (int s = 0; s < CMD_STEP_STATES; s++) cmd_step_seen[k][s] = 0;
  end

  // Step, with the writes running ahead of it or from it on
  if (early) begin
    cmd_step_writer_start();
    wait_gate_time(ptp_now() + CMD_STEP_EARLY);
  end
  last_resync = model.gate.resync_at(CMD_STEP_GATE[0]);
  @(negedge clk);
  step_request = delta;
  do @(posedge clk); while (model.gate.resync_at(CMD_STEP_GATE[0]) == last_resync);
  if (!early) cmd_step_writer_start();
  strobe = last_step_cycle;
  t_step = model.gate.resync_at(CMD_STEP_GATE[0]);
  t_last = t_step + CMD_STEP_REF + CMD_STEP_AFTER;
  for (int k = 0; k < CMD_STEP_COUNT; k++) begin
    cmd_step_end[k] = cmd_step_base[k] + hm_ref_gate::ceil_steps(
        t_step + CMD_STEP_REF - cmd_step_base[k], CMD_STEP_CYCLE) * CMD_STEP_CYCLE;
    check(model.gate.next_boundary(CMD_STEP_GATE[k], t_step) == cmd_step_end[k], $sformatf(
          "round %0d gate %0d: the model ends the hold at %s",
          r,
          CMD_STEP_GATE[k],
          cmd_step_at(k, model.gate.next_boundary(CMD_STEP_GATE[k], t_step))
          ));
  end
  cmd_step_judging = 1;

  // Frames once the re-sync round is surely over, writes up to the last
  wait_gate_time(model.gate.resync_by(CMD_STEP_GATE[0]));
  cmd_step_frames(t_step, t_last);
  cmd_step_writing = 0;
  while (!cmd_step_writer_done) @(posedge clk);
  drain();
  cmd_step_judging = 0;

  // Writes in every visit over the whole span, and the hold end seen
  for (int k = 0; k < CMD_STEP_COUNT; k++) begin
    first = cmd_step_writes[k] > 0 ? longint'(cmd_step_first_answer[k]) - longint'(strobe) : 0;
    end_text = cmd_step_end_seen[k] ? "B" : "none";
    $display($sformatf({"MEASURE %s round=%0d step=%0d early=%0d gate=%0d writes=%0d ",
                        "gap_max=%0d first_answer=%0d hold=%0d entry0=%0d entry1=%0d ",
                        "entry2=%0d entry3=%0d wrong=%0d hold_end=%s"}, test_name, r, delta,
                         early, CMD_STEP_GATE[k], cmd_step_writes[k], cmd_step_gap_max[k], first,
                         cmd_step_seen[k][0], cmd_step_seen[k][1], cmd_step_seen[k][2],
                         cmd_step_seen[k][3], cmd_step_seen[k][4], cmd_step_wrong[k], end_text));
    if (k < CMD_STEP_WRITTEN) begin
      check(cmd_step_writes[k] > 0 && first <= longint'(CMD_STEP_FIRST_LIMIT), $sformatf(
            "round %0d gate %0d: first write answered %0d cycles after the strobe",
            r,
            CMD_STEP_GATE[k],
            first
            ));
      check(cmd_step_gap_max[k] <= CMD_STEP_GAP_LIMIT, $sformatf(
            "round %0d gate %0d: %0d cycles between two write answers, so a visit served none",
            r,
            CMD_STEP_GATE[k],
            cmd_step_gap_max[k]
            ));
      check(cmd_step_last_local[k] >= cmd_step_end[k] + CMD_STEP_CYCLE, $sformatf(
            "round %0d gate %0d: last write answered at %s, before the first cycle after B ended",
            r,
            CMD_STEP_GATE[k],
            cmd_step_at(k, cmd_step_last_local[k])
            ));
    end else begin
      check(cmd_step_writes[k] == 0, $sformatf("round %0d: gate %0d was written", r, CMD_STEP_GATE[k]
            ));
    end
    check(cmd_step_end_seen[k], $sformatf(
          "round %0d gate %0d: the frame stamped B did not see entry 0", r, CMD_STEP_GATE[k]));
    for (int s = 0; s < CMD_STEP_STATES; s++) begin
      check(cmd_step_seen[k][s] > 0, $sformatf(
            "round %0d gate %0d: no frame saw %s as the rule gives",
            r,
            CMD_STEP_GATE[k],
            cmd_step_state_name(s)
            ));
    end
  end
endtask

task automatic test_gate_cmd_step();
  longint signed   steps[4] = '{1_000, -2_000, 3_000, -3_000};
  bit              early[4] = '{0, 1, 1, 0};
  longint unsigned base;
  longint unsigned last;
  int unsigned     g;
  start_block();
  for (int k = 0; k < CMD_STEP_COUNT; k++) begin
    stream_setup(CMD_STEP_GATE[k], 1, filter_cfg(0, 0, CMD_STEP_GATE[k], -1));
  end

  // Four entries of 4,000 ns on every gate, base times well in the past
  base = (ptp_now() / CMD_STEP_CYCLE - 64) * CMD_STEP_CYCLE;
  last = 0;
  for (int k = 0; k < CMD_STEP_COUNT; k++) begin
    g = CMD_STEP_GATE[k];
    cmd_step_base[k] = base + CMD_STEP_OFFSET[k];
    for (int i = 0; i < CMD_STEP_ENTRIES; i++) begin
      gate_entry_write(g, i, gate_entry(CMD_STEP_OPEN[i], CMD_STEP_IPV[i], CMD_STEP_INTERVAL, 0));
    end
    simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(cmd_step_cfg(k)), $bits(gate_cfg_t), CERR_NONE);
    hold_change(g);
    if (model.gate.change_time(g) > last) last = model.gate.change_time(g);
  end
  wait_gate_time(last + CMD_STEP_COPY_SPAN);
  model.gate.advance(ptp_now());
  for (int k = 0; k < CMD_STEP_COUNT; k++) hold_status_check(CMD_STEP_GATE[k], "before the steps");

  foreach (cmd_step_total[s]) cmd_step_total[s] = 0;
  cmd_step_wrong_total = 0;
  cmd_step_model_differs = 0;
  cmd_step_writes_total = 0;
  cmd_step_printed = 0;
  cmd_step_judging = 0;
  cmd_step_writing = 0;
  cmd_step_writer_done = 1;
  cmd_step_watching = 1;
  fork
    cmd_step_watch();
  join_none

  foreach (steps[r]) cmd_step_round(r, steps[r], early[r]);
  cmd_step_watching = 0;
  @(negedge clk);

  $display($sformatf({"MEASURE %s writes=%0d hold=%0d entry0=%0d entry1=%0d entry2=%0d ",
                      "entry3=%0d wrong=%0d model_differs=%0d"}, test_name,
                       cmd_step_writes_total, cmd_step_total[0], cmd_step_total[1],
                       cmd_step_total[2], cmd_step_total[3], cmd_step_total[4],
                       cmd_step_wrong_total, cmd_step_model_differs));
  for (int k = 0; k < CMD_STEP_COUNT; k++) hold_status_check(CMD_STEP_GATE[k], "after the steps");
  reg_expect(REG_RANGE_COUNT, model.range_count, "RANGE_COUNT");
  for (int k = 0; k < CMD_STEP_COUNT; k++) begin
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, CMD_STEP_GATE[k] * 8 + c);
  end
endtask
