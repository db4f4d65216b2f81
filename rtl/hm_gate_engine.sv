// Gate engine: round-robin visits that run every gate's schedule and append its window.
module hm_gate_engine
  import hm_pkg::*;
#(
    parameter int unsigned GATES = NUM_GATES,
    // The parameter keeps the package constant's name, as the top level uses it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LIST_LEN = hm_pkg::LIST_LEN,
    localparam int unsigned GATE_IDX_W = (GATES > 1) ? $clog2(GATES) : 1,
    localparam int unsigned ENTRY_IDX_W = (LIST_LEN > 1) ? $clog2(LIST_LEN) : 1,
    localparam int unsigned LIST_ADDR_W = GATE_IDX_W + ENTRY_IDX_W,
    localparam int unsigned ENTRY_DATA_W = $bits(gate_entry_t),
    localparam int unsigned ENTRY_W = ENTRY_DATA_W + ecc_code_w(ENTRY_DATA_W),
    localparam int unsigned STATE_W = 7
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_busy,
    input logic [INDEX_W-1:0] i_init_idx,
    input logic               i_init_done,
    input logic [ TIME_W-1:0] i_local_ns,
    input logic               i_ptp_step,

    // Configuration and status commands, served in the visit of their gate
    input  logic                 i_host_wait,
    input  cmd_t                 i_cmd,
    output logic                 o_host_taken,
    output cmd_rsp_t             o_host_rsp,
    input  logic     [GATES-1:0] i_inv_rx_latched,
    input  logic     [GATES-1:0] i_octets_latched,

    // List banks, one port each; the engine has priority
    output logic [            1:0] o_list_re,
    output logic [            1:0] o_list_we,
    output logic [LIST_ADDR_W-1:0] o_list_addr [2],
    output logic [    ENTRY_W-1:0] o_list_wdata[2],
    input  logic [    ENTRY_W-1:0] i_list_rdata[2],

    // Window append
    output logic                  o_push,
    output logic [GATE_IDX_W-1:0] o_push_gate,
    output logic [    TIME_W-1:0] o_push_time,
    output logic [   STATE_W-1:0] o_push_state,
    output logic [   OCTET_W-1:0] o_push_octet_max,
    output logic [   STATE_W-1:0] o_push_before,

    // Per-gate flags
    output logic [GATES-1:0] o_oper_bank,
    output logic [GATES-1:0] o_admin_locked,
    output logic [GATES-1:0] o_running,       // list running, next boundary near

    output ecc_evt_t o_ecc,
    output logic     o_evt_change
);
  /* verilator lint_on VARHIDDEN */

  // VISIT STAGES
  localparam int unsigned V_DEC = 3;  // state and configuration decoded
  localparam int unsigned V_SUM = 4;  // sums and compares, then the cycle end
  localparam int unsigned V_ACT = 5;  // cycle end known, boundary chosen, list read
  localparam int unsigned V_LIST = 8;  // list entry decoded
  localparam int unsigned V_WB = 9;  // write-back
  localparam int unsigned MIN_PERIOD = 16;
  localparam int unsigned PERIOD = (GATES > MIN_PERIOD) ? GATES : MIN_PERIOD;
  localparam int unsigned VISIT_W = $clog2(PERIOD);

  localparam int unsigned EPOCH_W = 4;

  // Boundaries are appended at most this far ahead of the local time. Below
  // the 2^18 ns reference allowance, so no boundary at or after a
  // ConfigChangeTime is ever appended before that time is known, and none
  // has to be replaced.
  localparam int unsigned HORIZON_LOG2 = 17;

  localparam logic [INTERVAL_W-1:0] MIN_CYCLE_NS = INTERVAL_W'(16_000);

  typedef enum logic [2:0] {
    CHG_NONE,
    CHG_REQ,    // reference time held, waiting for the divider
    CHG_DIV,
    CHG_KNOWN,  // ConfigChangeTime held
    CHG_TAKEN   // in the window, switch-over not yet reached
  } chg_e;

  typedef enum logic [1:0] {
    SYNC_NONE,
    SYNC_REQ,
    SYNC_DIV,
    SYNC_KNOWN  // restart time held in cycle_start
  } sync_e;

  typedef enum logic [1:0] {
    B_NONE,
    B_HOLD,
    B_ENTRY,
    B_END
  } bound_e;

  typedef struct packed {
    chg_e                 chg;
    logic [TIME_W-1:0]    chg_time;
    sync_e                sync;
    logic                 force_hold;
    logic                 copying;
    logic [TIME_W-1:0]    cycle_start;
    logic [TIME_W-1:0]    next_start;   // start of entry idx
    logic [ENTRY_IDX_W:0] idx;
    logic [STATE_W-1:0]   cur;          // state after the last boundary appended
    logic [TIME_W-1:0]    w1;           // last three boundaries appended
    logic [TIME_W-1:0]    w2;
    logic [TIME_W-1:0]    w3;
    logic [ENTRY_IDX_W:0] copy_idx;
    logic                 copy_full;
    gate_entry_t          copy_buf;
  } eng_state_t;

  localparam int unsigned ST_DATA_W = $bits(eng_state_t);
  localparam int unsigned ST_CODE_W = ecc_code_w(ST_DATA_W);
  localparam int unsigned ST_ROW_W = ST_DATA_W + ST_CODE_W;
  localparam int unsigned CFG_DATA_W = $bits(gate_cfg_t);
  localparam int unsigned CFG_CODE_W = ecc_code_w(CFG_DATA_W);
  localparam int unsigned CFG_HALF_W = CFG_DATA_W + CFG_CODE_W;
  localparam int unsigned CFG_ROW_W = 2 * CFG_HALF_W;
  localparam int unsigned ENTRY_CODE_W = ENTRY_W - ENTRY_DATA_W;

  typedef struct packed {
    logic                  valid;
    logic [GATE_IDX_W-1:0] gate;
    logic                  host;
  } visit_t;

  // Visit data once decoded
  typedef struct packed {
    eng_state_t         st;
    gate_cfg_t          admin;
    gate_cfg_t          oper;
    logic               oper_valid;
    logic               bank;
    logic               host_mod;     // command changes this gate: no schedule step
    logic               sync_taken;
    logic [EPOCH_W-1:0] epoch;
    logic               flip_done;    // switch-over time reached
    logic               admin_write;
    gate_cfg_t          admin_new;
    cmd_rsp_t           rsp;
  } work_t;

  // VISIT COUNTER
  logic   [VISIT_W-1:0] visit_r;
  visit_t               visit_in;
  visit_t               visit_r_pipe [1:V_WB];
  logic                 host_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_r <= '0;
    end else if (i_init_done) begin
      visit_r <= (32'(visit_r) == PERIOD - 1) ? '0 : visit_r + 1'b1;
    end
  end

  always_comb begin
    visit_in.valid = i_init_done && (32'(visit_r) < GATES);
    visit_in.gate = GATE_IDX_W'(visit_r);
    visit_in.host = visit_in.valid && i_host_wait && !host_taken_r
        && (32'(i_cmd.index) == 32'(visit_r));
  end

  assign o_host_taken = visit_in.host;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_taken_r <= 1'b0;
    end else if (visit_in.host) begin
      host_taken_r <= 1'b1;
    end else if (!i_host_wait) begin
      host_taken_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= V_WB; s++) begin
        visit_r_pipe[s] <= '0;
      end
    end else begin
      visit_r_pipe[1] <= visit_in;
      for (int s = 2; s <= V_WB; s++) begin
        visit_r_pipe[s] <= visit_r_pipe[s-1];
      end
    end
  end

  // LOCAL TIME
  logic [ TIME_W-1:0] local_r;
  logic [ TIME_W-1:0] horizon_r;
  logic [ TIME_W-1:0] step_ref_r;
  logic [EPOCH_W-1:0] epoch_r;

  always_ff @(posedge i_clk) begin
    local_r   <= i_local_ns;
    horizon_r <= i_local_ns + (TIME_W'(1) << HORIZON_LOG2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
      step_ref_r <= '0;
    end else if (i_ptp_step) begin
      epoch_r <= epoch_r + 1'b1;
      step_ref_r <= i_local_ns + (TIME_W'(1) << GATE_REF_ALLOW_LOG2);
    end
  end

  // STATE AND CONFIGURATION RAMS
  logic                  st_we;
  logic [GATE_IDX_W-1:0] st_waddr;
  logic [  ST_ROW_W-1:0] st_wdata;
  logic [  ST_ROW_W-1:0] st_rdata;
  logic                  cfg_we;
  logic [GATE_IDX_W-1:0] cfg_waddr;
  logic [ CFG_ROW_W-1:0] cfg_wdata;
  logic [ CFG_ROW_W-1:0] cfg_wmask;
  logic [ CFG_ROW_W-1:0] cfg_rdata;

  hm_ram_2p #(
      .DEPTH(GATES),
      .WIDTH(ST_ROW_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (visit_in.valid),
      .i_raddr(visit_in.gate),
      .o_rdata(st_rdata),
      .i_we   (st_we),
      .i_waddr(st_waddr),
      .i_wdata(st_wdata),
      .i_wmask('1)
  );

  hm_ram_2p #(
      .DEPTH(GATES),
      .WIDTH(CFG_ROW_W)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (visit_in.valid),
      .i_raddr(visit_in.gate),
      .o_rdata(cfg_rdata),
      .i_we   (cfg_we),
      .i_waddr(cfg_waddr),
      .i_wdata(cfg_wdata),
      .i_wmask(cfg_wmask)
  );

  // DECODE (stage V_DEC - 1)
  eng_state_t st_dec;
  gate_cfg_t admin_dec;
  gate_cfg_t oper_dec;
  logic [2:0] dec_corr;
  logic [2:0] dec_uncorr;

  hm_ecc_dec #(
      .DATA_W(ST_DATA_W)
  ) u_st_dec (
      .i_data  (st_rdata[ST_DATA_W-1:0]),
      .i_code  (st_rdata[ST_DATA_W+:ST_CODE_W]),
      .o_data  (st_dec),
      .o_corr  (dec_corr[0]),
      .o_uncorr(dec_uncorr[0])
  );

  hm_ecc_dec #(
      .DATA_W(CFG_DATA_W)
  ) u_oper_dec (
      .i_data  (cfg_rdata[CFG_DATA_W-1:0]),
      .i_code  (cfg_rdata[CFG_DATA_W+:CFG_CODE_W]),
      .o_data  (oper_dec),
      .o_corr  (dec_corr[1]),
      .o_uncorr(dec_uncorr[1])
  );

  hm_ecc_dec #(
      .DATA_W(CFG_DATA_W)
  ) u_admin_dec (
      .i_data  (cfg_rdata[CFG_HALF_W+:CFG_DATA_W]),
      .i_code  (cfg_rdata[CFG_HALF_W+CFG_DATA_W+:CFG_CODE_W]),
      .o_data  (admin_dec),
      .o_corr  (dec_corr[2]),
      .o_uncorr(dec_uncorr[2])
  );

  eng_state_t st_d_r;
  gate_cfg_t  admin_d_r;
  gate_cfg_t  oper_d_r;

  always_ff @(posedge i_clk) begin
    st_d_r <= st_dec;
    admin_d_r <= admin_dec;
    oper_d_r <= oper_dec;
  end

  // PER-GATE FLAGS
  logic [     GATES-1:0] oper_bank_r;
  logic [     GATES-1:0] oper_valid_r;
  logic [     GATES-1:0] locked_r;
  logic [     GATES-1:0] sync_req_r;
  logic [     GATES-1:0] running_r;

  // DIVIDER
  logic                  div_start;
  logic                  div_busy;
  logic                  div_valid;
  logic [GATE_IDX_W-1:0] div_gate;
  logic                  div_sync;
  logic [   EPOCH_W-1:0] div_epoch;
  logic [    TIME_W-1:0] div_time;
  logic                  div_take;
  logic                  job_sync;
  logic [    TIME_W-1:0] job_base;
  logic [INTERVAL_W-1:0] job_cycle;
  logic [    TIME_W-1:0] job_ref;

  // Result buffer, so the divider runs the next job while a result waits
  // for the visit of its gate
  logic                  res_valid_r;
  logic [GATE_IDX_W-1:0] res_gate_r;
  logic                  res_sync_r;
  logic [   EPOCH_W-1:0] res_epoch_r;
  logic [    TIME_W-1:0] res_time_r;
  logic                  res_pick;

  hm_gate_div #(
      .GATES  (GATES),
      .EPOCH_W(EPOCH_W)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(div_start),
      .i_gate (visit_r_pipe[V_DEC].gate),
      .i_sync (job_sync),
      .i_epoch(epoch_r),
      .i_base (job_base),
      .i_cycle(job_cycle),
      .i_ref  (job_ref),
      .o_busy (div_busy),
      .o_valid(div_valid),
      .o_gate (div_gate),
      .o_sync (div_sync),
      .o_epoch(div_epoch),
      .o_time (div_time),
      .i_take (div_take)
  );

  assign div_take = div_valid && !res_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else if (div_take) begin
      res_valid_r <= 1'b1;
    end else if (res_pick) begin
      res_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_take) begin
      res_gate_r  <= div_gate;
      res_sync_r  <= div_sync;
      res_epoch_r <= div_epoch;
      res_time_r  <= div_time;
    end
  end

  // STAGE V_DEC: step, divider, switch-over and commands
  visit_t                  vd;
  work_t                   wd;
  eng_state_t              st;
  logic                    cmd_cfg;
  logic                    cmd_st;
  logic                    admin_range_bad;
  gate_cfg_t               cmd_row;
  logic                    run_enabled;
  logic                    reached;
  logic       [TIME_W-1:0] reached_diff;

  assign vd = visit_r_pipe[V_DEC];
  assign cmd_cfg = i_cmd.tbl == TBL_GATE_CFG;
  assign cmd_st = i_cmd.tbl == TBL_GATE_ST;
  assign cmd_row = gate_cfg_t'(i_cmd.wdata[CFG_DATA_W-1:0]);
  assign reached_diff = local_r - st_d_r.chg_time;
  assign reached = !reached_diff[TIME_W-1];

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cfg_range_bad(gate_cfg_t cfg);  // range fields only
    return (cfg.cycle_time < MIN_CYCLE_NS) || (cfg.list_len == '0)
        || (32'(cfg.list_len) > LIST_LEN);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign admin_range_bad = cfg_range_bad(cmd_row);

  gate_status_t status;

  always_comb begin
    status.pending = st_d_r.chg != CHG_NONE;
    status.change_known = st_d_r.chg inside {CHG_KNOWN, CHG_TAKEN};
    status.change_time = status.change_known ? st_d_r.chg_time : '0;
    status.inv_rx_latched = i_inv_rx_latched[vd.gate];
    status.octets_latched = i_octets_latched[vd.gate];
    status.oper_valid = oper_valid_r[vd.gate];
    status.oper = oper_d_r;
  end

  always_comb begin
    st = st_d_r;
    wd = '0;
    wd.admin = admin_d_r;
    wd.oper = oper_d_r;
    wd.oper_valid = oper_valid_r[vd.gate];
    wd.bank = oper_bank_r[vd.gate];
    wd.epoch = epoch_r;
    wd.host_mod = vd.host && !(i_cmd.op == CMD_READ);
    run_enabled = oper_valid_r[vd.gate] && oper_d_r.enable;
    div_start = 1'b0;
    job_sync = 1'b0;
    job_base = admin_d_r.base_time;
    job_cycle = admin_d_r.cycle_time;
    job_ref = st_d_r.chg_time;
    res_pick = 1'b0;

    // Commands
    if (vd.host) begin
      wd.rsp.valid = 1'b1;
      unique case (i_cmd.op)
        CMD_READ: begin
          if (cmd_cfg) begin
            wd.rsp.rdata = DATA_W'(admin_d_r);
          end else if (cmd_st) begin
            wd.rsp.rdata = DATA_W'(status);
          end else begin
            wd.rsp.err = CERR_OP;
          end
        end
        CMD_WRITE: begin
          if (!cmd_cfg) begin
            wd.rsp.err = CERR_OP;
          end else if ((st_d_r.chg != CHG_NONE) || st_d_r.copying) begin
            wd.rsp.err = CERR_PENDING;
          end else if (admin_range_bad) begin
            wd.rsp.err = CERR_RANGE;
          end else begin
            wd.admin_write = 1'b1;
            wd.admin_new = cmd_row;
            wd.admin = cmd_row;
          end
        end
        CMD_CHANGE: begin
          if (!cmd_cfg) begin
            wd.rsp.err = CERR_OP;
          end else if ((st_d_r.chg != CHG_NONE) || st_d_r.copying) begin
            wd.rsp.err = CERR_PENDING;
          end else if (cfg_range_bad(admin_d_r)) begin
            wd.rsp.err = CERR_RANGE;
          end else begin
            st.chg = CHG_REQ;
            st.chg_time = local_r + (TIME_W'(1) << GATE_REF_ALLOW_LOG2);
          end
        end
        CMD_CANCEL: begin
          if (!cmd_cfg) begin
            wd.rsp.err = CERR_OP;
          end else if (st_d_r.chg inside {CHG_NONE, CHG_TAKEN}) begin
            wd.rsp.err = CERR_TOO_LATE;
          end else begin
            st.chg = CHG_NONE;
          end
        end
        default: begin
          wd.rsp.err = CERR_OP;
        end
      endcase
    end

    if (vd.valid && !wd.host_mod) begin
      // Step: hold the admin state, recompute every pending change
      if (sync_req_r[vd.gate]) begin
        wd.sync_taken = 1'b1;
        st.force_hold = 1'b1;
        st.sync = run_enabled ? SYNC_REQ : SYNC_NONE;
        if (st.chg inside {CHG_REQ, CHG_DIV, CHG_KNOWN}) begin
          st.chg = CHG_REQ;
          st.chg_time = step_ref_r;
        end
      end

      // Divider result; one from before a step is dropped
      if (res_valid_r && (res_gate_r == vd.gate)) begin
        res_pick = 1'b1;
        if (res_epoch_r == epoch_r) begin
          if (res_sync_r && (st.sync == SYNC_DIV)) begin
            st.sync = SYNC_KNOWN;
            st.cycle_start = res_time_r;
          end else if (!res_sync_r && (st.chg == CHG_DIV)) begin
            st.chg = CHG_KNOWN;
            st.chg_time = res_time_r;
          end
        end
      end

      // Divider job, re-sync first
      if (!div_busy) begin
        if (st.sync == SYNC_REQ) begin
          div_start = 1'b1;
          job_sync  = 1'b1;
          job_base  = oper_d_r.base_time;
          job_cycle = oper_d_r.cycle_time;
          job_ref   = step_ref_r;
          st.sync   = SYNC_DIV;
        end else if (st.chg == CHG_REQ) begin
          div_start = 1'b1;
          job_ref = st.chg_time;
          st.chg = CHG_DIV;
        end
      end

      // Switch-over time reached: the change is complete, copy the list back
      if ((st_d_r.chg == CHG_TAKEN) && reached && !wd.sync_taken) begin
        wd.flip_done = 1'b1;
        st.chg = CHG_NONE;
        st.copying = 1'b1;
        st.copy_idx = '0;
        st.copy_full = 1'b0;
      end
    end

    wd.st = st;
  end

  // ECC EVENTS OF THE VISIT
  ecc_evt_t dec_evt_r;
  logic [2:0] dec_corr_r;
  logic [2:0] dec_uncorr_r;

  always_ff @(posedge i_clk) begin
    dec_corr_r   <= dec_corr;
    dec_uncorr_r <= dec_uncorr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_evt_r <= '0;
    end else begin
      dec_evt_r <= '0;
      if (vd.valid && ((dec_corr_r != '0) || (dec_uncorr_r != '0))) begin
        dec_evt_r.uncorr <= dec_uncorr_r != '0;
        dec_evt_r.corr <= dec_uncorr_r == '0;
        dec_evt_r.tbl <= (dec_corr_r[0] || dec_uncorr_r[0]) ? TBL_GATE_ST : TBL_GATE_CFG;
        dec_evt_r.index <= INDEX_W'(vd.gate);
      end
    end
  end

  // SUMS AND COMPARES, registered into V_SUM
  work_t               ws_r;
  logic  [ TIME_W-1:0] end_base_r;
  logic  [ TIME_W-1:0] chg_rel_r;  // ConfigChangeTime less CycleStart
  logic  [ TIME_W-1:0] span_r;  // OperCycleTime plus the extension
  logic                mode_run_r;
  logic                mode_sync_r;
  logic                hold_change_r;
  logic  [STATE_W-1:0] hold_state_r;
  logic                w3_behind_r;
  logic                next_near_r;
  logic                chg_near_r;
  logic                start_near_r;
  logic                next_at_ref_r;
  logic                start_at_ref_r;
  logic                idx_in_list_r;

  function automatic logic not_before(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return !diff[TIME_W-1];
  endfunction

  // State pushed into the window: latch enables, gate state and IPV
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [STATE_W-1:0] slot_state(gate_cfg_t cfg, logic state, logic ipv_valid,
                                                    logic [2:0] ipv);
    // Only the latch enables of the configuration are taken
    return {cfg.inv_rx_en, cfg.octets_en, state, ipv_valid, ipv};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [STATE_W-1:0] hold_of(gate_cfg_t cfg);
    return slot_state(cfg, cfg.admin_state, cfg.admin_ipv_valid, cfg.admin_ipv);
  endfunction

  gate_cfg_t hold_cfg;

  always_comb begin
    hold_cfg = wd.oper_valid ? wd.oper : wd.admin;
  end

  always_ff @(posedge i_clk) begin
    ws_r <= wd;
    end_base_r <= wd.st.cycle_start + TIME_W'(wd.oper.cycle_time);
    chg_rel_r <= wd.st.chg_time - wd.st.cycle_start;
    span_r <= TIME_W'(wd.oper.cycle_time) + TIME_W'(wd.oper.cycle_ext);
    mode_run_r <= wd.oper_valid && wd.oper.enable && (wd.st.sync == SYNC_NONE);
    mode_sync_r <= wd.oper_valid && wd.oper.enable && (wd.st.sync != SYNC_NONE);
    hold_state_r <= hold_of(hold_cfg);
    hold_change_r <= wd.st.force_hold || (wd.st.cur != hold_of(hold_cfg));
    w3_behind_r <= not_before(local_r, wd.st.w3);
    next_near_r <= not_before(horizon_r, wd.st.next_start);
    chg_near_r <= not_before(horizon_r, wd.st.chg_time);
    start_near_r <= not_before(horizon_r, wd.st.cycle_start);
    next_at_ref_r <= not_before(wd.st.next_start, wd.st.chg_time);
    start_at_ref_r <= not_before(wd.st.cycle_start, wd.st.chg_time);
    idx_in_list_r <= 32'(wd.st.idx) < 32'(wd.oper.list_len);
  end

  // STAGE V_SUM: end of the current cycle
  // The cycle ends at ConfigChangeTime when that is at most
  // CycleStart + OperCycleTime + OperCycleTimeExtension, and no entry starts
  // past CycleStart + OperCycleTime, which extends the last one.
  work_t               wr_r;
  logic                chg_in_r;
  logic                end_valid_r;
  logic  [ TIME_W-1:0] end_time_r;
  logic                end_at_ref_r;
  logic                end_near_r;
  logic                next_near_rule_r;
  logic                entry_due_r;
  logic                entry_open_r;
  logic                run_r;
  logic                hold_r;
  logic  [STATE_W-1:0] hold_state_rule_r;

  logic                chg_known;
  logic                chg_in;

  assign chg_known = ws_r.st.chg == CHG_KNOWN;

  always_comb begin
    if (mode_run_r) begin
      chg_in = chg_known && not_before(span_r, chg_rel_r);
    end else if (mode_sync_r) begin
      chg_in = chg_known && (ws_r.st.sync == SYNC_KNOWN) &&
          not_before(ws_r.st.cycle_start, ws_r.st.chg_time);
    end else begin
      chg_in = chg_known;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_r <= ws_r;
    chg_in_r <= chg_in;
    run_r <= mode_run_r;
    hold_r <= hold_change_r;
    hold_state_rule_r <= hold_state_r;
    next_near_rule_r <= next_near_r;
    if (chg_in) begin
      end_valid_r  <= 1'b1;
      end_time_r   <= ws_r.st.chg_time;
      end_at_ref_r <= 1'b1;
      end_near_r   <= chg_near_r;
    end else if (mode_run_r) begin
      end_valid_r  <= 1'b1;
      end_time_r   <= end_base_r;
      end_at_ref_r <= not_before(end_base_r, ws_r.st.chg_time);
      end_near_r   <= not_before(horizon_r, end_base_r);
    end else begin
      end_valid_r  <= mode_sync_r && (ws_r.st.sync == SYNC_KNOWN);
      end_time_r   <= ws_r.st.cycle_start;
      end_at_ref_r <= start_at_ref_r;
      end_near_r   <= start_near_r;
    end
    entry_open_r <= mode_run_r && idx_in_list_r && !not_before(
        ws_r.st.next_start, end_base_r
    ) && !(chg_in && not_before(
        ws_r.st.next_start, ws_r.st.chg_time
    ));
    entry_due_r <= next_near_r && w3_behind_r
        && !((ws_r.st.chg inside {CHG_REQ, CHG_DIV}) && next_at_ref_r);
  end

  // Registers of V_SUM carried one more stage
  logic w3_behind_rule_r;

  always_ff @(posedge i_clk) begin
    w3_behind_rule_r <= w3_behind_r;
  end

  // STAGE V_ACT: pick the boundary, access the list banks
  // A boundary past a reference time whose ConfigChangeTime is not yet known
  // waits, because the change may cut the cycle before it.
  bound_e kind;
  bound_e kind_r                                   [V_ACT+1:V_LIST];
  logic   end_change;
  logic   fetch;
  logic   fetch_bank;
  logic   copy_read;
  logic   copy_write;
  /* verilator lint_off UNUSEDSIGNAL */
  visit_t va;  // host flag not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic   pending_unknown;
  logic   far;  // next boundary beyond the horizon
  logic   far_r                                    [  V_ACT+1:V_WB];

  assign va = visit_r_pipe[V_ACT];
  assign pending_unknown = wr_r.st.chg inside {CHG_REQ, CHG_DIV};

  always_comb begin
    kind = B_NONE;
    if (va.valid && !wr_r.host_mod) begin
      if (!run_r && hold_r) begin
        kind = B_HOLD;
      end else if (entry_open_r) begin
        kind = entry_due_r ? B_ENTRY : B_NONE;
      end else if (end_valid_r && end_near_r && w3_behind_rule_r
          && !(pending_unknown && end_at_ref_r)) begin
        kind = B_END;
      end
    end
    end_change = chg_in_r;
    far = entry_open_r ? !next_near_rule_r : !end_near_r;
    fetch = (kind == B_ENTRY) || (kind == B_END);
    fetch_bank = (kind == B_END && end_change) ? !wr_r.bank : wr_r.bank;
    copy_write = va.valid && !wr_r.host_mod && wr_r.st.copying && wr_r.st.copy_full;
    copy_read = va.valid && !wr_r.host_mod && wr_r.st.copying && !fetch
        && (32'(wr_r.st.copy_idx) < LIST_LEN);
  end

  // List bank ports
  logic [ENTRY_CODE_W-1:0] copy_code;
  logic [ ENTRY_IDX_W-1:0] copy_widx;

  hm_ecc_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_copy_enc (
      .i_data(wr_r.st.copy_buf),
      .o_code(copy_code)
  );

  assign copy_widx = ENTRY_IDX_W'(wr_r.st.copy_idx - 1'b1);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_list_re[b] = 1'b0;
      o_list_we[b] = 1'b0;
      o_list_addr[b] = '0;
      o_list_wdata[b] = {copy_code, wr_r.st.copy_buf};
      if (fetch && (fetch_bank == 1'(b))) begin
        o_list_re[b]   = 1'b1;
        o_list_addr[b] = {va.gate, (kind == B_ENTRY) ? ENTRY_IDX_W'(wr_r.st.idx) : '0};
      end
      if (copy_read && (wr_r.bank == 1'(b))) begin
        o_list_re[b]   = 1'b1;
        o_list_addr[b] = {va.gate, ENTRY_IDX_W'(wr_r.st.copy_idx)};
      end
      if (copy_write && (wr_r.bank != 1'(b))) begin
        o_list_we[b]   = 1'b1;
        o_list_addr[b] = {va.gate, copy_widx};
      end
    end
  end

  // Carry the visit to the list data
  work_t                   wl_r          [V_ACT+1:V_LIST];
  logic  [     TIME_W-1:0] end_time_l_r  [V_ACT+1:V_LIST];
  logic                    end_change_l_r[V_ACT+1:V_LIST];
  logic                    read_bank_r   [V_ACT+1:V_LIST];
  logic                    copy_read_l_r [V_ACT+1:V_LIST];
  logic                    copy_write_l_r[V_ACT+1:V_LIST];
  logic  [    STATE_W-1:0] hold_state_l_r[V_ACT+1:V_LIST];
  logic  [ENTRY_IDX_W-1:0] read_entry_r  [V_ACT+1:V_LIST];
  logic  [ENTRY_IDX_W-1:0] read_entry;

  assign read_entry = (kind == B_ENTRY) ? ENTRY_IDX_W'(wr_r.st.idx)
                    : fetch ? '0 : ENTRY_IDX_W'(wr_r.st.copy_idx);

  always_ff @(posedge i_clk) begin
    wl_r[V_ACT+1] <= wr_r;
    kind_r[V_ACT+1] <= kind;
    end_time_l_r[V_ACT+1] <= end_time_r;
    end_change_l_r[V_ACT+1] <= end_change;
    read_bank_r[V_ACT+1] <= fetch ? fetch_bank : wr_r.bank;
    copy_read_l_r[V_ACT+1] <= copy_read;
    copy_write_l_r[V_ACT+1] <= copy_write;
    hold_state_l_r[V_ACT+1] <= hold_state_rule_r;
    read_entry_r[V_ACT+1] <= read_entry;
    far_r[V_ACT+1] <= far && (kind == B_NONE);
    for (int s = V_ACT + 2; s <= V_LIST; s++) begin
      wl_r[s] <= wl_r[s-1];
      kind_r[s] <= kind_r[s-1];
      end_time_l_r[s] <= end_time_l_r[s-1];
      end_change_l_r[s] <= end_change_l_r[s-1];
      read_bank_r[s] <= read_bank_r[s-1];
      copy_read_l_r[s] <= copy_read_l_r[s-1];
      copy_write_l_r[s] <= copy_write_l_r[s-1];
      hold_state_l_r[s] <= hold_state_l_r[s-1];
      read_entry_r[s] <= read_entry_r[s-1];
      far_r[s] <= far_r[s-1];
    end
  end

  // List data decode (stage V_LIST - 1)
  gate_entry_t               entry_dec;
  gate_entry_t               entry_r;
  logic                      list_corr;
  logic                      list_uncorr;
  logic                      list_read_l;
  ecc_evt_t                  list_evt_r;
  logic        [ENTRY_W-1:0] list_word;

  assign list_word   = i_list_rdata[read_bank_r[V_LIST-1]];
  assign list_read_l = (kind_r[V_LIST-1] inside {B_ENTRY, B_END}) || copy_read_l_r[V_LIST-1];

  hm_ecc_dec #(
      .DATA_W(ENTRY_DATA_W)
  ) u_list_dec (
      .i_data  (list_word[ENTRY_DATA_W-1:0]),
      .i_code  (list_word[ENTRY_DATA_W+:ENTRY_CODE_W]),
      .o_data  (entry_dec),
      .o_corr  (list_corr),
      .o_uncorr(list_uncorr)
  );

  always_ff @(posedge i_clk) begin
    entry_r <= entry_dec;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_evt_r <= '0;
    end else begin
      list_evt_r <= '0;
      if (list_read_l && (list_corr || list_uncorr)) begin
        list_evt_r.corr <= !list_uncorr;
        list_evt_r.uncorr <= list_uncorr;
        list_evt_r.tbl <= (read_bank_r[V_LIST-1] == wl_r[V_LIST-1].bank)
            ? TBL_GATE_OPER : TBL_GATE_ADMIN;
        list_evt_r.index <= INDEX_W'(visit_r_pipe[V_LIST-1].gate) * INDEX_W'(LIST_LEN)
            + INDEX_W'(read_entry_r[V_LIST-1]);
      end
    end
  end

  // STAGE V_LIST: the boundary and the next engine state
  work_t                    wv;
  bound_e                   kv;
  eng_state_t               st_new;
  logic                     push_nxt;
  logic       [ TIME_W-1:0] push_time_nxt;
  logic       [STATE_W-1:0] push_state_nxt;
  logic       [OCTET_W-1:0] push_octet_nxt;
  logic                     flip_nxt;
  logic       [ TIME_W-1:0] run_start;
  logic                     new_enabled;
  logic       [STATE_W-1:0] entry_state;
  logic       [STATE_W-1:0] admin_hold;

  assign wv = wl_r[V_LIST];
  assign kv = kind_r[V_LIST];
  assign entry_state = slot_state(
      (kv == B_END && end_change_l_r[V_LIST]) ? wv.admin : wv.oper,
      entry_r.state,
      entry_r.ipv_valid,
      entry_r.ipv
  );
  assign admin_hold = hold_of(wv.admin);
  assign new_enabled = wv.admin.enable;
  assign run_start = (kv == B_ENTRY) ? wv.st.next_start : end_time_l_r[V_LIST];

  always_comb begin
    st_new = wv.st;
    push_nxt = 1'b0;
    push_time_nxt = run_start;
    push_state_nxt = entry_state;
    push_octet_nxt = entry_r.octet_max;
    flip_nxt = 1'b0;
    unique case (kv)
      B_HOLD: begin
        push_nxt = 1'b1;
        push_time_nxt = local_r;
        push_state_nxt = hold_state_l_r[V_LIST];
        push_octet_nxt = '0;
        st_new.force_hold = 1'b0;
      end
      B_ENTRY: begin
        push_nxt = 1'b1;
        st_new.next_start = run_start + TIME_W'(entry_r.interval);
        st_new.idx = wv.st.idx + 1'b1;
      end
      B_END: begin
        push_nxt = 1'b1;
        st_new.cycle_start = run_start;
        st_new.next_start = run_start + TIME_W'(entry_r.interval);
        st_new.idx = 1;
        st_new.sync = SYNC_NONE;
        if (end_change_l_r[V_LIST]) begin
          flip_nxt   = 1'b1;
          st_new.chg = CHG_TAKEN;
          if (!new_enabled) begin
            push_state_nxt = admin_hold;
            push_octet_nxt = '0;
          end
        end
      end
      default: begin
      end
    endcase

    if (push_nxt) begin
      st_new.cur = push_state_nxt;
      if (kv == B_HOLD) begin
        st_new.w1 = push_time_nxt;
        st_new.w2 = push_time_nxt;
        st_new.w3 = push_time_nxt;
      end else begin
        st_new.w1 = push_time_nxt;
        st_new.w2 = wv.st.w1;
        st_new.w3 = wv.st.w2;
      end
    end

    // Copy-back: one entry read and one written per visit
    if (copy_write_l_r[V_LIST]) begin
      st_new.copy_full = 1'b0;
    end
    if (copy_read_l_r[V_LIST]) begin
      st_new.copy_buf  = entry_r;
      st_new.copy_full = 1'b1;
      st_new.copy_idx  = wv.st.copy_idx + 1'b1;
    end
    if (wv.st.copying && (32'(st_new.copy_idx) >= LIST_LEN) && !st_new.copy_full) begin
      st_new.copying = 1'b0;
    end
  end

  // STAGE V_WB: write-back
  // Only part of the carried visit is needed at the write-back
  /* verilator lint_off UNUSEDSIGNAL */
  visit_t                      vw;
  work_t                       ww_r;
  /* verilator lint_on UNUSEDSIGNAL */
  eng_state_t                  st_wb_r;
  logic                        push_r;
  logic       [    TIME_W-1:0] push_time_r;
  logic       [   STATE_W-1:0] push_state_r;
  logic       [   OCTET_W-1:0] push_octet_r;
  logic       [   STATE_W-1:0] push_before_r;
  logic                        flip_r;
  logic       [ ST_CODE_W-1:0] st_code;
  logic       [CFG_CODE_W-1:0] admin_code;
  logic       [CFG_CODE_W-1:0] oper_code;
  logic                        oper_valid_wb;

  assign vw = visit_r_pipe[V_WB];

  always_ff @(posedge i_clk) begin
    far_r[V_WB] <= far_r[V_LIST];
    st_wb_r <= st_new;
    ww_r <= wv;
    push_time_r <= push_time_nxt;
    push_state_r <= push_state_nxt;
    push_octet_r <= push_octet_nxt;
    push_before_r <= wv.st.cur;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
      flip_r <= 1'b0;
    end else begin
      push_r <= push_nxt && visit_r_pipe[V_LIST].valid;
      flip_r <= flip_nxt && visit_r_pipe[V_LIST].valid;
    end
  end

  hm_ecc_enc #(
      .DATA_W(ST_DATA_W)
  ) u_st_enc (
      .i_data(st_wb_r),
      .o_code(st_code)
  );

  hm_ecc_enc #(
      .DATA_W(CFG_DATA_W)
  ) u_admin_enc (
      .i_data(ww_r.admin_new),
      .o_code(admin_code)
  );

  hm_ecc_enc #(
      .DATA_W(CFG_DATA_W)
  ) u_oper_enc (
      .i_data(ww_r.admin),
      .o_code(oper_code)
  );

  always_comb begin
    if (i_init_busy) begin
      st_we = 32'(i_init_idx) < GATES;
      st_waddr = GATE_IDX_W'(i_init_idx);
      st_wdata = '0;
      cfg_we = 32'(i_init_idx) < GATES;
      cfg_waddr = GATE_IDX_W'(i_init_idx);
      cfg_wdata = '0;
      cfg_wmask = '1;
    end else begin
      st_we = vw.valid;
      st_waddr = vw.gate;
      st_wdata = {st_code, st_wb_r};
      cfg_we = vw.valid && (ww_r.admin_write || flip_r);
      cfg_waddr = vw.gate;
      if (ww_r.admin_write) begin
        cfg_wdata = {admin_code ^ CFG_CODE_W'(i_cmd.inject), ww_r.admin_new, CFG_HALF_W'(0)};
        cfg_wmask = {{CFG_HALF_W{1'b1}}, {CFG_HALF_W{1'b0}}};
      end else begin
        cfg_wdata = {CFG_HALF_W'(0), oper_code, ww_r.admin};
        cfg_wmask = {{CFG_HALF_W{1'b0}}, {CFG_HALF_W{1'b1}}};
      end
    end
  end

  assign oper_valid_wb = ww_r.oper_valid || flip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oper_bank_r <= '0;
      oper_valid_r <= '0;
      locked_r <= '0;
      sync_req_r <= '0;
      running_r <= '0;
    end else begin
      if (vw.valid) begin
        if (flip_r) begin
          oper_bank_r[vw.gate] <= !ww_r.bank;
        end
        oper_valid_r[vw.gate] <= oper_valid_wb;
        locked_r[vw.gate] <= (st_wb_r.chg != CHG_NONE) || st_wb_r.copying;
        running_r[vw.gate] <= oper_valid_wb && (flip_r ? ww_r.admin.enable : ww_r.oper.enable)
            && (st_wb_r.sync == SYNC_NONE) && (st_wb_r.chg == CHG_NONE) && !far_r[V_WB];
        if (ww_r.sync_taken && (ww_r.epoch == epoch_r)) begin
          sync_req_r[vw.gate] <= 1'b0;
        end
      end
      if (i_ptp_step) begin
        sync_req_r <= '1;
        running_r  <= '0;
      end
    end
  end

  // Outputs of the write-back
  cmd_rsp_t host_rsp_r;
  logic     evt_change_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_rsp_r   <= '0;
      evt_change_r <= 1'b0;
    end else begin
      host_rsp_r <= '0;
      if (visit_r_pipe[V_LIST].host) begin
        host_rsp_r <= wv.rsp;
      end
      evt_change_r <= visit_r_pipe[V_LIST].valid && wv.flip_done;
    end
  end

  assign o_host_rsp = host_rsp_r;
  assign o_evt_change = evt_change_r;
  assign o_push = push_r;
  assign o_push_gate = vw.gate;
  assign o_push_time = push_time_r;
  assign o_push_state = push_state_r;
  assign o_push_octet_max = push_octet_r;
  assign o_push_before = push_before_r;
  assign o_oper_bank = oper_bank_r;
  assign o_admin_locked = locked_r;
  assign o_running = running_r;

  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(dec_evt_r),
      .i_evt_b(list_evt_r),
      .o_evt  (o_ecc)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((PERIOD > V_WB) && (V_SUM == V_DEC + 1) && (V_ACT == V_SUM + 1))
    else $error("hm_gate_engine: visit stages do not fit the visit period");
  end
  a_no_visit_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_busy |-> !visit_in.valid);
  a_one_host_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    visit_in.host |=> !visit_in.host [* V_WB]);
  a_bank_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_list_re[0] && o_list_we[0]) && !(o_list_re[1] && o_list_we[1]));
  a_no_copy_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (va.valid && wr_r.st.copying) |-> (wr_r.st.chg == CHG_NONE));
  a_div_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);
  // Every appended boundary lies ahead of the local time, except the hold
  // boundary, which is placed at it
  a_push_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (push_nxt && visit_r_pipe[V_LIST].valid && (kv != B_HOLD))
        |-> not_before(
      push_time_nxt, local_r
  ));
  // A running gate has its next boundary ahead of the local time at every visit
  a_next_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (visit_r_pipe[V_ACT].valid && run_r && (wr_r.st.chg == CHG_NONE) && !wr_r.host_mod)
        |-> (entry_open_r ? !not_before(
      local_r, wr_r.st.next_start
  ) : !not_before(
      local_r, end_time_r
  )));
`endif

endmodule
