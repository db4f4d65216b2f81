`timescale 1ns / 1ps

// Random ops for the forwarding wrappers, so that their concurrent assertions run in simulation.
module tb_fv_fwd;
  import hm_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_CYCLES = 2;
  localparam int unsigned RESET_PERIOD = 3000;  // one mid-run reset in this many cycles
  localparam int unsigned METERS = 2;
  localparam int unsigned GATES = 2;
  localparam int unsigned CFG_W = $bits(meter_cfg_t);
  localparam int unsigned COUNT_W = OCTET_W + ecc_code_w(OCTET_W);
  localparam int unsigned ROW_W = NUM_SEQ_CNT * CNT_W;

  logic                       clk;
  logic                       rst_n;

  // METER STIMULUS
  logic                       m_valid;
  op_t                        m_op;
  sid_res_t                   m_sid;
  flt_res_t                   m_flt;
  gate_res_t                  m_gate;
  cmd_t                       m_cmd;

  // GATE STIMULUS
  logic                       g_valid;
  op_t                        g_op;
  flt_res_t                   g_flt;
  cmd_t                       g_cmd;
  logic         [ TIME_W-1:0] g_win_time     [hm_gate_pkg::WIN_SLOTS];
  logic         [        6:0] g_win_state    [hm_gate_pkg::WIN_SLOTS];
  logic         [OCTET_W-1:0] g_win_octet_max[hm_gate_pkg::WIN_SLOTS];
  logic         [        6:0] g_win_before   [hm_gate_pkg::WIN_SLOTS];
  logic         [        3:0] g_win_oldest;
  logic                       g_win_corr;
  logic                       g_win_uncorr;
  logic                       g_push;
  logic                       g_push_gate;
  logic         [        3:0] g_push_slot;
  logic                       g_push_flush;
  logic         [  GATES-1:0] g_cfg_bad;

  // CODEC STIMULUS
  meter_state_t               e_st;
  meter_cfg_t                 e_cfg;
  logic         [OCTET_W-1:0] e_count;
  logic         [  ROW_W-1:0] e_stats;
  logic         [        1:0] e_flip;

  fv_hm_ecc u_ecc (
      .i_clk  (clk),
      .i_st   (e_st),
      .i_cfg  (e_cfg),
      .i_count(e_count),
      .i_stats(e_stats),
      .i_flip (e_flip)
  );

  fv_hm_meter #(
      .METERS(METERS)
  ) u_meter (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(m_valid),
      .i_op   (m_op),
      .i_sid  (m_sid),
      .i_flt  (m_flt),
      .i_gate (m_gate),
      .i_cmd  (m_cmd)
  );

  fv_hm_gate_octets #(
      .GATES(GATES)
  ) u_gate (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (g_valid),
      .i_op           (g_op),
      .i_flt          (g_flt),
      .i_cmd          (g_cmd),
      .i_win_time     (g_win_time),
      .i_win_state    (g_win_state),
      .i_win_octet_max(g_win_octet_max),
      .i_win_before   (g_win_before),
      .i_win_oldest   (g_win_oldest),
      .i_win_corr     (g_win_corr),
      .i_win_uncorr   (g_win_uncorr),
      .i_push         (g_push),
      .i_push_gate    (g_push_gate),
      .i_push_slot    (g_push_slot),
      .i_push_flush   (g_push_flush),
      .i_cfg_bad      (g_cfg_bad)
  );

  // COUNT RAM SLOTS WITH AN ERROR
  logic count_dirty[GATES][hm_gate_pkg::WIN_SLOTS];

  initial begin
    for (int g = 0; g < GATES; g++) begin
      for (int s = 0; s < hm_gate_pkg::WIN_SLOTS; s++) begin
        count_dirty[g][s] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (u_gate.u_dut.u_cnt_ram.i_we) begin
      for (int s = 0; s < hm_gate_pkg::WIN_SLOTS; s++) begin
        if (u_gate.u_dut.u_cnt_ram.i_wmask[s*COUNT_W]) begin
          count_dirty[u_gate.u_dut.u_cnt_ram.i_waddr][s] = 1'b0;
        end
      end
    end
  end

  // REACHED CASES
  // Counts of the checks that did run, so that a run which never reaches a
  // case fails instead of passing quietly.
  int unsigned n_meter_ops;
  int unsigned n_meter_back_to_back;
  int unsigned n_meter_poisoned;
  int unsigned n_meter_commits;
  int unsigned n_meter_cfg_reads;
  int unsigned n_gate_decisions;
  int unsigned n_gate_octets;
  int unsigned n_gate_back_to_back;
  int unsigned n_gate_lost;
  int unsigned n_gate_scrub_zero;
  int unsigned n_gate_flush;
  int unsigned n_gate_cfg_bad;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_meter.ret_st) begin
        n_meter_ops++;
      end
      if (u_meter.ret_st && u_meter.age_st_r[u_meter.RETIRE-1]
          && (u_meter.age_meter_r[u_meter.RETIRE-1] == u_meter.ret_meter)) begin
        n_meter_back_to_back++;
      end
      if (u_meter.ret_st && u_meter.st_bad[u_meter.ret_meter]) begin
        n_meter_poisoned++;
      end
      if (u_meter.age_commit_r[u_meter.RETIRE]) begin
        n_meter_commits++;
      end
      if (u_meter.age_cfg_read_r[u_meter.RETIRE]) begin
        n_meter_cfg_reads++;
      end
      if (u_gate.age_decide_r[u_gate.RETIRE]) begin
        n_gate_decisions++;
      end
      if (u_gate.age_decide_r[u_gate.RETIRE] && (u_gate.res.reason == REASON_OCTETS)) begin
        n_gate_octets++;
      end
      if (u_gate.forwarded) begin
        n_gate_back_to_back++;
      end
      if (u_gate.age_decide_r[u_gate.AT_DEC] && u_gate.taken_lost && u_gate.u_dut.count_bad) begin
        n_gate_lost++;
      end
      if (u_gate.fix_write && (u_gate.fix_data == '0)
          && (u_gate.in_ram[u_gate.cnt_waddr][u_gate.fix_slot] != '0)) begin
        n_gate_scrub_zero++;
      end
      if (g_push && g_push_flush) begin
        n_gate_flush++;
      end
      if (u_gate.age_decide_r[u_gate.AT_DEC] && g_cfg_bad[u_gate.dec_gate]) begin
        n_gate_cfg_bad++;
      end
    end
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RANDOM FIELDS
  function automatic logic [TIME_W-1:0] near(logic [TIME_W-1:0] base);
    case ($urandom_range(
        9
    ))
      0: return base + TIME_W'($urandom_range(1 << 20));
      1: return base - TIME_W'($urandom_range(1 << 22));
      2: return {$urandom, $urandom};
      default: return base + TIME_W'($urandom_range(4000)) - TIME_W'(2000);
    endcase
  endfunction

  function automatic logic [RATE_W-1:0] pick_rate();
    case ($urandom_range(
        3
    ))
      0: return RATE_W'($urandom_range(10000));
      1: return RATE_MAX;
      2:
      return ($urandom_range(
          3
      ) == 0) ? RATE_MAX + RATE_W'($urandom_range(
          1, 3
      ))  // refused
      : RATE_W'($urandom_range(
          1000000
      ));
      default: return {4'($urandom), $urandom} % (RATE_MAX + 1);
    endcase
  endfunction

  function automatic logic [BURST_W-1:0] pick_burst();
    case ($urandom_range(
        3
    ))
      0: return BURST_W'($urandom_range(3000));
      1: return BURST_MAX;
      default: return BURST_W'($urandom_range(BURST_MAX));
    endcase
  endfunction

  function automatic logic [1:0] pick_inject();
    return ($urandom_range(7) == 0) ? 2'($urandom) : 2'b00;
  endfunction

  task automatic meter_stimulus(logic [TIME_W-1:0] now, int unsigned load);
    meter_cfg_t cfg;
    m_valid = ($urandom_range(99) < load);
    m_op = '0;
    m_op.kind = op_kind_e'($urandom_range(3));
    m_op.time_ns = near(now);
    m_op.local_ns = now;
    m_op.in_range = ($urandom_range(9) != 0);
    m_op.malformed = ($urandom_range(29) == 0);
    m_op.length = LEN_W'($urandom_range(60, 1600));
    m_op.dei = 1'($urandom);
    m_op.index = INDEX_W'($urandom_range(METERS));
    m_sid = '0;
    m_sid.ecc_err = ($urandom_range(49) == 0);
    m_flt = '0;
    m_flt.meter_valid = ($urandom_range(9) != 0);
    m_flt.meter_id = METER_W'($urandom_range(METERS));
    m_flt.sdu_fail = ($urandom_range(29) == 0);
    m_flt.blocked = ($urandom_range(29) == 0);
    m_gate = '0;
    m_gate.pass = ($urandom_range(9) != 0);
    m_gate.ecc_err = ($urandom_range(49) == 0);
    // The wrapper issues one host command at a time, held until its response
    if (!u_meter.host_busy) begin
      cfg = '0;
      cfg.cir = pick_rate();
      cfg.eir = pick_rate();
      cfg.cbs = pick_burst();
      cfg.ebs = pick_burst();
      cfg.mode = meter_mode_e'($urandom_range(1));
      cfg.coupling = 1'($urandom);
      cfg.color_aware = 1'($urandom);
      cfg.drop_yellow = 1'($urandom);
      cfg.mark_red_en = ($urandom_range(3) == 0);
      cfg.overhead = 8'($urandom_range(40)) - 8'd20;
      m_cmd = '0;
      m_cmd.tbl = ($urandom_range(7) == 0) ?
          TBL_FILTER : (1'($urandom) ? TBL_METER_CFG : TBL_METER_ST);
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: m_cmd.op = (m_cmd.tbl == TBL_METER_CFG) ? CMD_COMMIT : CMD_CLEAR;
        4, 5, 6: m_cmd.op = CMD_READ;
        default: m_cmd.op = cmd_op_e'($urandom_range(8));
      endcase
      m_cmd.index = ($urandom_range(7) == 0) ? INDEX_W'($urandom) :
          INDEX_W'($urandom_range(METERS - 1));
      m_cmd.inject = pick_inject();
      m_cmd.wdata = '0;
      m_cmd.wdata[CFG_W-1:0] = cfg;
      m_cmd.wdata[COMMIT_REFILL_BIT] = 1'($urandom);
    end
  endtask

  task automatic gate_stimulus(logic [TIME_W-1:0] now, int unsigned load);
    int unsigned flip_gate;
    int unsigned flip_slot;
    g_valid = ($urandom_range(99) < load);
    g_op = '0;
    case ($urandom_range(
        15
    ))
      0, 1: g_op.kind = OP_HOST;
      2: g_op.kind = OP_SCRUB;
      default: g_op.kind = OP_DESC;
    endcase
    g_op.time_ns = now;
    g_op.local_ns = now + TIME_W'($urandom_range(3000));
    g_op.in_range = ($urandom_range(9) != 0);
    g_op.malformed = ($urandom_range(49) == 0);
    g_op.length = LEN_W'($urandom_range(60, 1600));
    g_flt = '0;
    g_flt.gate_valid = ($urandom_range(19) != 0);
    g_flt.gate_id = GATE_W'($urandom_range(GATES));
    g_flt.sdu_fail = ($urandom_range(49) == 0);
    if (!u_gate.host_busy) begin
      g_cmd = '0;
      g_cmd.tbl = 1'($urandom) ? TBL_GATE_ST : TBL_GATE_CFG;
      g_cmd.op = 1'($urandom) ? CMD_CLEAR : CMD_READ;
      g_cmd.index = INDEX_W'($urandom_range(GATES));
    end
    // Boundaries around the op times and octet maxima of a few frames. The
    // window mostly stays put, so that frames in a row share a slot.
    if ($urandom_range(31) == 0) begin
      for (int s = 0; s < hm_gate_pkg::WIN_SLOTS; s++) begin
        g_win_time[s] = now + TIME_W'($urandom_range(8000)) - TIME_W'(6000);
        g_win_state[s] = 7'($urandom);
        g_win_state[s][4] = ($urandom_range(4) != 0);
        g_win_state[s][6] = ($urandom_range(9) == 0);
        g_win_state[s][5] = ($urandom_range(9) == 0);
        g_win_octet_max[s] = ($urandom_range(3) == 0) ? '0 : OCTET_W'($urandom_range(20000));
        g_win_before[s] = 7'($urandom);
      end
      g_win_oldest = 4'($urandom_range(hm_gate_pkg::WIN_SLOTS - 1));
    end
    g_win_corr = ($urandom_range(49) == 0);
    g_win_uncorr = ($urandom_range(99) == 0);
    g_push = ($urandom_range(19) == 0);
    g_push_gate = 1'($urandom);
    g_push_slot = 4'($urandom_range(hm_gate_pkg::WIN_SLOTS - 1));
    g_push_flush = ($urandom_range(19) == 0);
    for (int g = 0; g < GATES; g++) begin
      if ($urandom_range(g_cfg_bad[g] ? 49 : 999) == 0) begin
        g_cfg_bad[g] = !g_cfg_bad[g];
      end
    end
    // A double-bit error in a clean count RAM slot, which stays until the
    // slot is written again. A second error in the same slot would go past
    // what the code detects.
    if ($urandom_range(99) == 0) begin
      flip_gate = $urandom_range(GATES - 1);
      flip_slot = $urandom_range(hm_gate_pkg::WIN_SLOTS - 1);
      if (!count_dirty[flip_gate][flip_slot]) begin
        u_gate.u_dut.u_cnt_ram.g_array.mem[flip_gate] ^=
            (hm_gate_pkg::WIN_SLOTS * COUNT_W)'(3) << (COUNT_W * flip_slot + $urandom_range(
            OCTET_W - 2
        ));
        count_dirty[flip_gate][flip_slot] = 1'b1;
      end
    end
  endtask

  // STIMULUS
  initial begin
    int unsigned              seed;
    int unsigned              load;
    logic        [TIME_W-1:0] now;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    load  = 50;
    now   = TIME_W'(1) << 40;
    m_cmd = '0;
    g_cmd = '0;
    for (int s = 0; s < hm_gate_pkg::WIN_SLOTS; s++) begin
      g_win_time[s] = now;
      g_win_state[s] = 7'h10;
      g_win_octet_max[s] = '0;
      g_win_before[s] = '0;
    end
    g_win_oldest = '0;
    g_push_flush = 1'b0;
    g_cfg_bad = '0;
    e_st = '0;
    e_cfg = '0;
    e_count = '0;
    e_stats = '0;
    e_flip = '0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      rst_n = (c >= RESET_CYCLES) && ((c % RESET_PERIOD) != RESET_PERIOD - 1);
      if ((c % 1000) == 0) begin
        load = $urandom_range(100);
      end
      now += TIME_W'($urandom_range(20));
      e_st = {6{$urandom}};
      e_cfg = {5{$urandom}};
      e_count = $urandom;
      e_stats = ROW_W'({3{e_st}});
      e_flip = 2'($urandom);
      meter_stimulus(now, load);
      gate_stimulus(now, load);
    end
    $display("tb_fv_fwd: %0d cycles, meter ops %0d, same meter back to back %0d", CYCLES,
             n_meter_ops, n_meter_back_to_back);
    $display("tb_fv_fwd: from a poisoned row %0d, commits %0d, configuration reads %0d",
             n_meter_poisoned, n_meter_commits, n_meter_cfg_reads);
    $display("tb_fv_fwd: gate decisions %0d (octet drops %0d, counted back to back %0d)",
             n_gate_decisions, n_gate_octets, n_gate_back_to_back);
    $display(
        "tb_fv_fwd: gate counts read as lost %0d, zeroed by the scrub %0d, flushes %0d, with a bad configuration %0d",
        n_gate_lost, n_gate_scrub_zero, n_gate_flush, n_gate_cfg_bad);
    if ((n_meter_back_to_back == 0) || (n_meter_poisoned == 0) || (n_meter_commits == 0)
        || (n_meter_cfg_reads == 0) || (n_gate_octets == 0) || (n_gate_back_to_back == 0)
        || (n_gate_lost == 0) || (n_gate_scrub_zero == 0) || (n_gate_flush == 0)
        || (n_gate_cfg_bad == 0)) begin
      $error("tb_fv_fwd: a forwarding case was never reached");
    end
    $finish;
  end

endmodule
