// GATE RAMS UNDER THE SCRUBBER
// Bits are flipped in the RAM models of the gate window, octet counts and
// engine state, which no host write reaches. The gates get no frames, so
// their owners never rewrite the rows and the scrubbing alone finds them.
localparam int unsigned GATE_SCRUB_PASS = FAST_SCRUB_PERIOD * GATES * hm_gate_pkg::WIN_SLOTS;
localparam int unsigned GATE_ECC_SINGLE = 20;  // never configured
localparam int unsigned GATE_ECC_DOUBLE = 21;  // configured, disabled
localparam int unsigned GATE_ECC_SLOT = 5;
localparam int unsigned GATE_WIN_DATA_W = TIME_W + 7 + OCTET_W + 7;
localparam int unsigned GATE_WIN_SLOT_W = GATE_WIN_DATA_W + ecc_code_w(GATE_WIN_DATA_W);
localparam int unsigned GATE_CNT_SLOT_W = OCTET_W + ecc_code_w(OCTET_W);
localparam int unsigned GATE_ENG_SAFE_BIT = 2;  // in copy_buf, rewritten only at a take and by a copy-back
localparam int unsigned GATE_ROW_MAX_W = 2048;
localparam logic [31:0] ECC_IRQ_BITS = (32'd1 << IRQ_ECC_CORR) | (32'd1 << IRQ_ECC_UNCORR);

// Rows are reached in the instance that runs the test. The tiled build holds
// the gate RAMs in macro models, and the netlist build has neither the scrub
// instance nor the RTL gate, so these paths reach nothing there and the
// tests refuse to run.
`ifdef HM_RAM_TILES
  `define TB_NO_GATE_RAMS
`endif
`ifdef NETLIST
  `define TB_NO_GATE_RAMS
`endif

`ifndef TB_NO_GATE_RAMS
function automatic int unsigned gate_engine_visit();
  if (!fast_scrub) return int'(u_dut.u_gate.u_engine.visit_r);
  return int'(u_dut_scrub.u_gate.u_engine.visit_r);
endfunction

function automatic logic [GATE_ROW_MAX_W-1:0] gate_ram_row(table_e tbl, int unsigned g);
  if (!fast_scrub) begin
    case (tbl)
      TBL_GATE_WIN: return GATE_ROW_MAX_W'(u_dut.u_gate.u_window.u_ram.g_array.mem[g]);
      TBL_GATE_CNT: return GATE_ROW_MAX_W'(u_dut.u_gate.u_decide.u_cnt_ram.g_array.mem[g]);
      default: return GATE_ROW_MAX_W'(u_dut.u_gate.u_engine.u_state_ram.g_array.mem[g]);
    endcase
  end
  case (tbl)
    TBL_GATE_WIN: return GATE_ROW_MAX_W'(u_dut_scrub.u_gate.u_window.u_ram.g_array.mem[g]);
    TBL_GATE_CNT: return GATE_ROW_MAX_W'(u_dut_scrub.u_gate.u_decide.u_cnt_ram.g_array.mem[g]);
    default: return GATE_ROW_MAX_W'(u_dut_scrub.u_gate.u_engine.u_state_ram.g_array.mem[g]);
  endcase
endfunction

function automatic void gate_ram_put(table_e tbl, int unsigned g, logic [GATE_ROW_MAX_W-1:0] row);
  if (!fast_scrub) begin
    case (tbl)
      TBL_GATE_WIN:
      u_dut.u_gate.u_window.u_ram.g_array.mem[g] =
          row[$bits(u_dut.u_gate.u_window.u_ram.g_array.mem[0])-1:0];
      TBL_GATE_CNT:
      u_dut.u_gate.u_decide.u_cnt_ram.g_array.mem[g] =
          row[$bits(u_dut.u_gate.u_decide.u_cnt_ram.g_array.mem[0])-1:0];
      default:
      u_dut.u_gate.u_engine.u_state_ram.g_array.mem[g] =
          row[$bits(u_dut.u_gate.u_engine.u_state_ram.g_array.mem[0])-1:0];
    endcase
    return;
  end
  case (tbl)
    TBL_GATE_WIN:
    u_dut_scrub.u_gate.u_window.u_ram.g_array.mem[g] =
        row[$bits(u_dut_scrub.u_gate.u_window.u_ram.g_array.mem[0])-1:0];
    TBL_GATE_CNT:
    u_dut_scrub.u_gate.u_decide.u_cnt_ram.g_array.mem[g] =
        row[$bits(u_dut_scrub.u_gate.u_decide.u_cnt_ram.g_array.mem[0])-1:0];
    default:
    u_dut_scrub.u_gate.u_engine.u_state_ram.g_array.mem[g] =
        row[$bits(u_dut_scrub.u_gate.u_engine.u_state_ram.g_array.mem[0])-1:0];
  endcase
endfunction
`else
function automatic int unsigned gate_engine_visit();
  fail("the gate engine is not reachable in this build");
  return 0;
endfunction

function automatic logic [GATE_ROW_MAX_W-1:0] gate_ram_row(table_e tbl, int unsigned g);
  fail("gate RAM rows are not reachable in the tiled build");
  return '0;
endfunction

function automatic void gate_ram_put(table_e tbl, int unsigned g, logic [GATE_ROW_MAX_W-1:0] row);
  fail("gate RAM rows are not reachable in the tiled build");
endfunction
`endif
`undef TB_NO_GATE_RAMS

// An engine state row is flipped just after its gate's visit wrote it back,
// so that the next visit reads the flipped row.
task automatic gate_ram_flip(table_e tbl, int unsigned g, int unsigned bits);
  logic [GATE_ROW_MAX_W-1:0] row;
  int unsigned first;
  if (tbl == TBL_GATE_ENG) begin
    while (gate_engine_visit() != (g + 12) % GATES) @(posedge clk);
  end
  @(negedge clk);
  case (tbl)
    TBL_GATE_WIN: first = GATE_ECC_SLOT * GATE_WIN_SLOT_W + 9;
    TBL_GATE_CNT: first = GATE_ECC_SLOT * GATE_CNT_SLOT_W + 9;
    default: first = GATE_ENG_SAFE_BIT;
  endcase
  row = gate_ram_row(tbl, g);
  for (int unsigned k = 0; k < bits; k++) row[first+k] = !row[first+k];
  gate_ram_put(tbl, g, row);
endtask

task automatic irq_expect(bit corr, bit uncorr, string what);
  logic [31:0] value;
  reg_read(REG_INT_STATUS, value);
  check(value[IRQ_ECC_CORR] == corr && value[IRQ_ECC_UNCORR] == uncorr, $sformatf(
        "%s: INT_STATUS 0x%08h, expected corrected %0b uncorrectable %0b", what, value, corr, uncorr
        ));
  check(irq == (corr || uncorr), $sformatf("%s: interrupt line %0b", what, irq));
  reg_write(REG_INT_STATUS, ECC_IRQ_BITS);
endtask

// Cycles from the flip until ECC_CORR_COUNT or ECC_UNCORR_COUNT moves
task automatic gate_ecc_wait(longint unsigned limit, output longint unsigned taken);
  longint unsigned start;
  int unsigned     corr;
  int unsigned     uncorr;
  start = cycle;
  do begin
    run_cycles(50);
    ecc_counts(corr, uncorr);
  end while (corr == corr_seen && uncorr == uncorr_seen && cycle - start < limit);
  taken = cycle - start;
endtask

task automatic test_scrub_gate_rams();
  table_e                               rams   [3];
  logic            [GATE_ROW_MAX_W-1:0] clean;
  int unsigned                          corr;
  int unsigned                          uncorr;
  gate_cfg_t                            cfg;
  longint unsigned                      taken;
  longint unsigned                      bound;
  rams = '{TBL_GATE_WIN, TBL_GATE_CNT, TBL_GATE_ENG};
  start_block();
  cfg = '0;
  cfg.admin_state = 1'b1;
  cfg.list_len = 1;
  cfg.cycle_time = 20_000;
  gate_entry_write(GATE_ECC_DOUBLE, 0, gate_entry(1, 2, 10_000, 0));
  gate_cfg_write(GATE_ECC_DOUBLE, cfg);
  simple_cmd(CMD_CHANGE, TBL_GATE_CFG, GATE_ECC_DOUBLE, '0, 32, CERR_NONE);

  // past the change time (2^18 ns ahead) and the copy-back behind it
  run_cycles(40_000);
  ecc_counts(corr_seen, uncorr_seen);
  check(corr_seen == 0 && uncorr_seen == 0, "ECC errors logged on clean gate RAMs");
  reg_write(REG_INT_ENABLE, ECC_IRQ_BITS);
  reg_write(REG_INT_STATUS, ECC_IRQ_BITS);

  foreach (rams[r]) begin
    table_e tbl;
    tbl   = rams[r];

    // Single bit: found within the specified visit period (a scrub pass or
    // an engine round, plus the register reads), reported once and written
    // back corrected
    bound = (tbl == TBL_GATE_ENG) ? GATES + 200 : GATE_SCRUB_PASS + 200;
    clean = gate_ram_row(tbl, GATE_ECC_SINGLE);
    gate_ram_flip(tbl, GATE_ECC_SINGLE, 1);
    gate_ecc_wait(2 * GATE_SCRUB_PASS, taken);
    check(taken <= bound, $sformatf(
          "%s single-bit error found after %0d cycles, bound %0d", tbl.name(), taken, bound));
    $display("%s single-bit error found after %0d cycles", tbl.name(), taken);
    run_cycles(GATE_SCRUB_PASS + 500);
    ecc_expect(1, 0, {tbl.name(), " single-bit error"});
    ecc_last_expect(0, tbl, GATE_ECC_SINGLE, {tbl.name(), " single-bit error"});
    irq_expect(1, 0, {tbl.name(), " single-bit error"});
    check(gate_ram_row(tbl, GATE_ECC_SINGLE) == clean, {
          tbl.name(), ": row not written back corrected"});
    irq_expect(0, 0, {tbl.name(), " after the clear"});

    // Double bit: reported once over two passes. A bad window slot or
    // engine state row restarts the gate, which rewrites the row, and a bad
    // count is rewritten with zero, its value on a gate without frames.
    clean = gate_ram_row(tbl, GATE_ECC_DOUBLE);
    gate_ram_flip(tbl, GATE_ECC_DOUBLE, 2);
    run_cycles(2 * GATE_SCRUB_PASS + 500);
    ecc_counts(corr, uncorr);
    check(corr == corr_seen, $sformatf(
          "%s double-bit error: ECC_CORR_COUNT rose by %0d", tbl.name(), corr - corr_seen));
    check(uncorr - uncorr_seen == 1, $sformatf(
          "%s double-bit error: ECC_UNCORR_COUNT rose by %0d over two passes, expected 1",
          tbl.name(),
          uncorr - uncorr_seen
          ));
    if (tbl == TBL_GATE_CNT) begin
      check(gate_ram_row(tbl, GATE_ECC_DOUBLE) == clean, "count not rewritten with zero");
    end
    corr_seen   = corr;
    uncorr_seen = uncorr;
    ecc_last_expect(1, tbl, GATE_ECC_DOUBLE, {tbl.name(), " double-bit error"});
    irq_expect(0, 1, {tbl.name(), " double-bit error"});

    run_cycles(GATE_SCRUB_PASS + 500);
    ecc_expect(0, 0, {tbl.name(), " pass after the error left"});
    irq_expect(0, 0, {tbl.name(), " pass after the error left"});
  end
endtask

// ENGINE STATE RESTART
// A running gate loses its engine state row. It is reported once, the gate
// holds its admin state (closed) from the visit that found it and runs its
// list again from entry 0 at the first cycle boundary at or after that
// visit's local time plus 2^18 ns. Frames 1 ns before and at that boundary
// and in the hold are checked against the model.
localparam int unsigned GATE_RESTART = 30;
localparam longint unsigned GATE_RESTART_CYCLE = 40_000;
// the resume, entry 1, the next cycle and its entry 1
localparam longint unsigned GATE_RESTART_PROBES[5] = '{0, 10_000, 40_000, 50_000, 80_000};

task automatic test_scrub_gate_restart();
  gate_cfg_t       cfg;
  desc_t           d;
  bit              placed;
  int unsigned     corr;
  int unsigned     uncorr;
  longint unsigned span;
  longint unsigned resume;
  longint unsigned t;
  int unsigned     tries;
  start_block();
  d = stream_desc(GATE_RESTART, 1);
  d.pcp = 0;
  sid_place(key_of(d, 0), HANDLE_W'(GATE_RESTART), '1, placed);
  check(placed, "no room for the gate stream");
  filter_idx_write(GATE_RESTART, 0, GATE_RESTART);
  filter_write(GATE_RESTART, filter_cfg(0, 0, GATE_RESTART, -1));
  gate_entry_write(GATE_RESTART, 0, gate_entry(1, 5, 10_000, 0));
  gate_entry_write(GATE_RESTART, 1, gate_entry(1, 2, 12_000, 0));
  cfg = '0;
  cfg.enable = 1;
  cfg.admin_state = 0;
  cfg.list_len = 2;
  cfg.cycle_time = GATE_RESTART_CYCLE;
  cfg.base_time = ptp_now() + (1 << GATE_REF_ALLOW_LOG2) + 100_000;
  gate_cfg_write(GATE_RESTART, cfg);
  simple_cmd(CMD_CHANGE, TBL_GATE_CFG, GATE_RESTART, '0, 32, CERR_NONE);
  wait_gate_time(cfg.base_time + 3 * GATE_RESTART_CYCLE);
  ecc_counts(corr_seen, uncorr_seen);

  // a time where every visit within two rounds gives the same restart
  span  = 2 * model.gate.round_ns + 500;
  tries = 0;
  while ((model.gate.restart_key(
      GATE_RESTART, ptp_now(), 1
  ) == "" || model.gate.restart_key(
      GATE_RESTART, ptp_now(), 1
  ) != model.gate.restart_key(
      GATE_RESTART, ptp_now() + span, 1
  )) && tries < 1_000) begin
    run_cycles(100);
    tries++;
  end
  check(tries < 1_000, "no time found for the error");
  gate_ram_flip(TBL_GATE_ENG, GATE_RESTART, 2);
  t = ptp_now();
  model.gate.restart(GATE_RESTART, t, 1);
  resume = hm_ref_gate::grid_at_or_after(cfg.base_time, cfg.cycle_time,
                                         t + (64'd1 << GATE_REF_ALLOW_LOG2));
  check(resume == model.gate.next_boundary(GATE_RESTART, t + span), $sformatf(
        "restart at %0d: model resumes at %0d, expected %0d",
        t,
        model.gate.next_boundary(
            GATE_RESTART, t + span
        ),
        resume
        ));
  $display("engine state lost at %0d, list resumes at %0d", t, resume);

  // frames in the hold, then around the resume boundary and the next ones
  wait_gate_time(t + span);
  for (int k = 0; k < 4; k++) begin
    send(k % FAST_PORTS, d, ptp_now() - 300, 300 + $urandom_range(1_500));
    run_cycles(2_000);
  end
  foreach (GATE_RESTART_PROBES[k]) begin
    longint unsigned b;
    b = resume + GATE_RESTART_PROBES[k];
    wait_gate_time(b - 1_500);
    send(k % FAST_PORTS, d, b - 1, 300 + $urandom_range(1_500));
    send(k % FAST_PORTS, d, b, 300 + $urandom_range(1_500));
  end
  drain();

  ecc_counts(corr, uncorr);
  check(corr == corr_seen && uncorr - uncorr_seen == 1, $sformatf(
        "engine state loss: ECC counts rose by %0d/%0d, expected 0/1",
        corr - corr_seen,
        uncorr - uncorr_seen
        ));
  ecc_last_expect(1, TBL_GATE_ENG, GATE_RESTART, "engine state loss");
endtask
