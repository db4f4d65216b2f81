// Gate engine: round-robin visits that run every gate's schedule and append its window.
module hm_gate_engine
  import hm_pkg::*;
  import hm_gate_pkg::*;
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
    localparam int unsigned STATE_W = SLOT_STATE_W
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
    input  logic                 i_host_list_wait,  // host list access waits for a bank
    input  cmd_t                 i_cmd,
    input  logic                 i_cmd_direct,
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
    output logic                  o_push_flush,      // the boundary fills every slot of the gate
    output logic [GATE_IDX_W-1:0] o_push_gate,
    output logic [    TIME_W-1:0] o_push_time,
    output logic [   STATE_W-1:0] o_push_state,
    output logic [   OCTET_W-1:0] o_push_octet_max,
    output logic [   STATE_W-1:0] o_push_before,
    output logic [    TIME_W-1:0] o_fill_time,       // every other slot of a flush
    output logic [   STATE_W-1:0] o_fill_state,
    output logic [   OCTET_W-1:0] o_fill_octet_max,
    output logic [   STATE_W-1:0] o_fill_before,

    // Per-gate flags
    output logic [GATES-1:0] o_oper_bank,
    output logic [GATES-1:0] o_admin_locked,
    output logic [GATES-1:0] o_cfg_bad,       // a configuration half is uncorrectable

    // Window rows with an uncorrectable slot, cleared by the flush
    input logic [GATES-1:0] i_win_bad,

    output ecc_rep_t o_ecc,
    output logic     o_evt_change
);
  /* verilator lint_on VARHIDDEN */

  // VISIT PERIOD
  localparam int unsigned PERIOD = visit_period(GATES);
  localparam int unsigned VISIT_W = $clog2(PERIOD);

  // Boundaries are appended only while less than this far ahead of the
  // local time. Below the 2^18 ns reference allowance, so no boundary at or
  // after a ConfigChangeTime is ever appended before that time is known,
  // and none has to be replaced.
  localparam int unsigned HORIZON_LOG2 = 17;

  // Boundaries are also appended while the latest one lies less than this
  // far ahead. A cut and a truncation can put three boundaries within 2 ns,
  // which take three visits to append, and the latest appended boundary
  // must stay 2^10 ns ahead of the local time until the third one lands.
  localparam int unsigned LEAD_NS = (1 << RANGE_AHEAD_LOG2)
      + ((3 * PERIOD + 16) * CLOCK_PS + 999) / 1000;

  localparam int unsigned ST_DATA_W = $bits(eng_state_t);
  localparam int unsigned ST_CODE_W = ecc_code_w(ST_DATA_W);
  localparam int unsigned ST_ROW_W = ST_DATA_W + ST_CODE_W;
  localparam int unsigned CFG_DATA_W = $bits(gate_cfg_t);
  localparam int unsigned CFG_CODE_W = ecc_code_w(CFG_DATA_W);
  localparam int unsigned CFG_HALF_W = CFG_DATA_W + CFG_CODE_W;
  localparam int unsigned CFG_ROW_W = 2 * CFG_HALF_W;

  typedef struct packed {
    logic                  valid;
    logic [GATE_IDX_W-1:0] gate;
    logic                  host;
  } visit_t;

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
  logic [ TIME_W-1:0] lead_r;
  logic [ TIME_W-1:0] step_ref_r;
  logic [ TIME_W-1:0] step_local_r;
  logic [EPOCH_W-1:0] epoch_r;

  logic [ TIME_W-1:0] restart_ref_r;

  always_ff @(posedge i_clk) begin
    local_r <= i_local_ns;
    horizon_r <= i_local_ns + (TIME_W'(1) << HORIZON_LOG2);
    lead_r <= i_local_ns + TIME_W'(LEAD_NS);
    restart_ref_r <= i_local_ns + (TIME_W'(1) << GATE_REF_ALLOW_LOG2);
  end

  // The reference time of a change is taken in the cycle its command
  // starts, so it does not depend on how long the command waits for the
  // visit of its gate. A step while the command waits moves it to the step
  // reference, as for a change already pending.
  logic [TIME_W-1:0] cmd_ref_r;

  always_ff @(posedge i_clk) begin
    if (i_cmd_direct || i_ptp_step) begin
      cmd_ref_r <= i_local_ns + (TIME_W'(1) << GATE_REF_ALLOW_LOG2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
      step_ref_r <= '0;
      step_local_r <= '0;
    end else if (i_ptp_step) begin
      epoch_r <= epoch_r + 1'b1;
      step_ref_r <= i_local_ns + (TIME_W'(1) << GATE_REF_ALLOW_LOG2);
      step_local_r <= i_local_ns;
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

  // PER-GATE FLAGS
  logic       [     GATES-1:0] oper_bank_r;
  logic       [     GATES-1:0] oper_valid_r;
  logic       [     GATES-1:0] locked_r;
  logic       [     GATES-1:0] sync_req_r;
  logic       [     GATES-1:0] running_r;
  logic       [     GATES-1:0] taken_r;  // change in the window
  logic       [     GATES-1:0] copying_r;
  logic       [     GATES-1:0] admin_bad_r;
  logic       [     GATES-1:0] oper_bad_r;

  // STATE ROW REBUILD
  // A state row that cannot be corrected is replaced from the per-gate
  // flags of the last write-back. The gate then restarts as after a step.
  // A taken change has lost its time, so it completes at once, and a change
  // not yet taken is recomputed. A copy-back starts again from entry 0.
  logic       [GATE_IDX_W-1:0] rb_gate;
  eng_state_t                  st_rebuilt;

  assign rb_gate = visit_r_pipe[V_DEC-1].gate;

  always_comb begin
    st_rebuilt = '0;
    st_rebuilt.idx = '1;
    st_rebuilt.w1 = local_r;
    st_rebuilt.w2 = local_r;
    st_rebuilt.w3 = local_r;
    if (copying_r[rb_gate]) begin
      st_rebuilt.copying = 1'b1;
    end else if (taken_r[rb_gate]) begin
      st_rebuilt.chg = CHG_TAKEN;
      st_rebuilt.chg_time = local_r;
    end else if (locked_r[rb_gate]) begin
      st_rebuilt.chg = CHG_REQ;
      st_rebuilt.chg_time = restart_ref_r;
    end
  end

  eng_state_t st_d_r;
  gate_cfg_t  admin_d_r;
  gate_cfg_t  oper_d_r;

  always_ff @(posedge i_clk) begin
    st_d_r <= dec_uncorr[0] ? st_rebuilt : st_dec;
    admin_d_r <= admin_dec;
    oper_d_r <= oper_dec;
  end

  // STAGE V_DEC: commands, step, divider and completion
  visit_t            vd;
  work_t             wd;
  visit_sums_t       sums;
  logic              restart;
  logic              admin_bad;
  logic              oper_bad;
  logic        [2:0] dec_corr_r;
  logic        [2:0] dec_uncorr_r;

  assign vd = visit_r_pipe[V_DEC];

  // A bad window row restarts the gate once. A step that overtakes the
  // restart visit leaves its flush pending, and the step's re-sync writes it.
  assign restart = vd.valid && (dec_uncorr_r[0] || (i_win_bad[vd.gate] && !st_d_r.flush));
  assign admin_bad = admin_bad_r[vd.gate] || dec_uncorr_r[2];
  assign oper_bad = oper_bad_r[vd.gate] || dec_uncorr_r[1];

  hm_gate_sequence #(
      .GATES   (GATES),
      .LIST_LEN(LIST_LEN)
  ) u_sequence (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_visit_valid   (vd.valid),
      .i_visit_gate    (vd.gate),
      .i_next_gate     (visit_r_pipe[V_DEC-1].gate),
      .i_visit_host    (vd.host),
      .i_state         (st_d_r),
      .i_admin         (admin_d_r),
      .i_oper          (oper_d_r),
      .i_oper_valid    (oper_valid_r[vd.gate]),
      .i_bank          (oper_bank_r[vd.gate]),
      .i_sync_req      (sync_req_r[vd.gate]),
      .i_restart       (restart),
      .i_state_lost    (dec_uncorr_r[0]),
      .i_admin_bad     (admin_bad),
      .i_oper_bad      (oper_bad),
      .i_inv_rx_latched(i_inv_rx_latched[vd.gate]),
      .i_octets_latched(i_octets_latched[vd.gate]),
      .i_local         (local_r),
      .i_horizon       (horizon_r),
      .i_step_ref      (step_ref_r),
      .i_step_local    (step_local_r),
      .i_restart_ref   (restart_ref_r),
      .i_cmd_ref       (cmd_ref_r),
      .i_epoch         (epoch_r),
      .i_cmd           (i_cmd),
      .o_work          (wd),
      .o_sums          (sums)
  );

  // ECC EVENTS OF THE VISIT
  // The visit is the scrub of the state row: it is rewritten in every visit,
  // and a configuration half with a corrected error is repaired below.
  ecc_rep_t dec_rep_r;
  ecc_evt_t dec_last;
  logic [2:0] dec_new_uncorr;

  always_ff @(posedge i_clk) begin
    dec_corr_r   <= dec_corr;
    dec_uncorr_r <= dec_uncorr;
  end

  // A configuration half is reported when its flag is clear, so a bad
  // half is counted once and not at every visit.
  assign dec_new_uncorr = dec_uncorr_r & {!admin_bad_r[vd.gate], !oper_bad_r[vd.gate], 1'b1};

  // The log keeps an uncorrectable row, the state row first
  always_comb begin
    dec_last = '0;
    dec_last.index = INDEX_W'(vd.gate);
    if (dec_new_uncorr != '0) begin
      dec_last.uncorr = 1'b1;
      dec_last.tbl = dec_new_uncorr[0] ? TBL_GATE_ENG : TBL_GATE_CFG;
    end else begin
      dec_last.corr = 1'b1;
      dec_last.tbl  = dec_corr_r[0] ? TBL_GATE_ENG : TBL_GATE_CFG;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_rep_r <= '0;
    end else begin
      dec_rep_r <= '0;
      if (vd.valid && ((dec_corr_r != '0) || (dec_new_uncorr != '0))) begin
        dec_rep_r.corr   <= ECC_COUNT_W'($countones(dec_corr_r));
        dec_rep_r.uncorr <= ECC_COUNT_W'($countones(dec_new_uncorr));
        dec_rep_r.last   <= dec_last;
      end
    end
  end

  // STAGES V_SUM TO V_LIST: cycle rule, list access, next boundary
  work_t                         wv;
  eng_state_t                    st_new;
  logic                          push_nxt;
  logic                          push_flush_nxt;
  logic       [      TIME_W-1:0] push_time_nxt;
  logic       [SLOT_STATE_W-1:0] push_state_nxt;
  logic       [     OCTET_W-1:0] push_octet_nxt;
  logic       [SLOT_STATE_W-1:0] push_before_nxt;
  logic       [      TIME_W-1:0] fill_time_nxt;
  logic       [SLOT_STATE_W-1:0] fill_state_nxt;
  logic       [     OCTET_W-1:0] fill_octet_nxt;
  logic       [SLOT_STATE_W-1:0] fill_before_nxt;
  logic                          flip_nxt;
  logic                          far_nxt;
  ecc_evt_t                      list_evt;

  hm_gate_boundary #(
      .GATES   (GATES),
      .LIST_LEN(LIST_LEN)
  ) u_boundary (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_work          (wd),
      .i_sums          (sums),
      .i_local         (local_r),
      .i_horizon       (horizon_r),
      .i_lead          (lead_r),
      .i_epoch         (epoch_r),
      .i_act_valid     (visit_r_pipe[V_ACT].valid),
      .i_act_gate      (visit_r_pipe[V_ACT].gate),
      .i_fetch_gate    (visit_r_pipe[V_LIST-1].gate),
      .i_list_valid    (visit_r_pipe[V_LIST].valid),
      .i_copy_hold     (i_host_list_wait),
      .o_list_re       (o_list_re),
      .o_list_we       (o_list_we),
      .o_list_addr     (o_list_addr),
      .o_list_wdata    (o_list_wdata),
      .i_list_rdata    (i_list_rdata),
      .o_work          (wv),
      .o_state         (st_new),
      .o_push          (push_nxt),
      .o_push_flush    (push_flush_nxt),
      .o_push_time     (push_time_nxt),
      .o_push_state    (push_state_nxt),
      .o_push_octet_max(push_octet_nxt),
      .o_push_before   (push_before_nxt),
      .o_fill_time     (fill_time_nxt),
      .o_fill_state    (fill_state_nxt),
      .o_fill_octet_max(fill_octet_nxt),
      .o_fill_before   (fill_before_nxt),
      .o_flip          (flip_nxt),
      .o_far           (far_nxt),
      .o_ecc           (list_evt)
  );

  // STAGE V_WB: write-back
  // Only part of the carried visit is needed at the write-back
  /* verilator lint_off UNUSEDSIGNAL */
  visit_t                      vw;
  work_t                       ww_r;
  /* verilator lint_on UNUSEDSIGNAL */
  eng_state_t                  st_wb_r;
  logic                        push_r;
  logic                        push_flush_r;
  logic       [    TIME_W-1:0] push_time_r;
  logic       [   STATE_W-1:0] push_state_r;
  logic       [   OCTET_W-1:0] push_octet_r;
  logic       [   STATE_W-1:0] push_before_r;
  logic       [    TIME_W-1:0] fill_time_r;
  logic       [   STATE_W-1:0] fill_state_r;
  logic       [   OCTET_W-1:0] fill_octet_r;
  logic       [   STATE_W-1:0] fill_before_r;
  logic                        flip_r;
  logic       [ ST_CODE_W-1:0] st_code;
  logic       [CFG_CODE_W-1:0] admin_code;
  logic       [CFG_CODE_W-1:0] oper_code;
  logic                        cfg_fix;
  logic                        sched_valid_wb;
  logic                        far_wb_r;

  assign vw = visit_r_pipe[V_WB];

  always_ff @(posedge i_clk) begin
    far_wb_r <= far_nxt;
    st_wb_r <= st_new;
    ww_r <= wv;
    push_time_r <= push_time_nxt;
    push_state_r <= push_state_nxt;
    push_octet_r <= push_octet_nxt;
    push_before_r <= push_before_nxt;
    fill_time_r <= fill_time_nxt;
    fill_state_r <= fill_state_nxt;
    fill_octet_r <= fill_octet_nxt;
    fill_before_r <= fill_before_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
      push_flush_r <= 1'b0;
      flip_r <= 1'b0;
    end else begin
      push_r <= push_nxt && visit_r_pipe[V_LIST].valid;
      push_flush_r <= push_flush_nxt && visit_r_pipe[V_LIST].valid;
      flip_r <= flip_nxt && visit_r_pipe[V_LIST].valid;
    end
  end

  hm_ecc_enc #(
      .DATA_W(ST_DATA_W)
  ) u_st_enc (
      .i_data(st_wb_r),
      .o_code(st_code)
  );

  // CONFIGURATION REPAIR
  // A configuration half read with a corrected error is written back from
  // the decode stage, so the next round reads it clean. Visits of one gate
  // never overlap, so no other write to the row lies between. When the visit
  // in the write-back stage writes its own row, it keeps the port and the
  // next round repairs the row.
  assign cfg_fix = vd.valid && (dec_corr_r[2:1] != '0)
      && !(vw.valid && (ww_r.admin_write || ww_r.flip_done));

  hm_ecc_enc #(
      .DATA_W(CFG_DATA_W)
  ) u_admin_enc (
      .i_data(cfg_fix ? admin_d_r : ww_r.admin_new),
      .o_code(admin_code)
  );

  hm_ecc_enc #(
      .DATA_W(CFG_DATA_W)
  ) u_oper_enc (
      .i_data(cfg_fix ? oper_d_r : ww_r.admin),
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
      cfg_we = vw.valid && (ww_r.admin_write || ww_r.flip_done);
      cfg_waddr = vw.gate;
      if (ww_r.admin_write) begin
        cfg_wdata = {admin_code ^ CFG_CODE_W'(i_cmd.inject), ww_r.admin_new, CFG_HALF_W'(0)};
        cfg_wmask = {{CFG_HALF_W{1'b1}}, {CFG_HALF_W{1'b0}}};
      end else begin
        // An admin half that cannot be read passes its error on to the
        // operational half, so the copy is never taken as good
        cfg_wdata = {
          CFG_HALF_W'(0),
          oper_code ^ CFG_CODE_W'({admin_bad_r[vw.gate], admin_bad_r[vw.gate]}),
          ww_r.admin
        };
        cfg_wmask = {{CFG_HALF_W{1'b0}}, {CFG_HALF_W{1'b1}}};
      end
      if (cfg_fix) begin
        cfg_we = 1'b1;
        cfg_waddr = vd.gate;
        cfg_wdata = {admin_code, admin_d_r, oper_code, oper_d_r};
        cfg_wmask = {{CFG_HALF_W{dec_corr_r[2]}}, {CFG_HALF_W{dec_corr_r[1]}}};
      end
    end
  end

  assign sched_valid_wb = ww_r.oper_valid || flip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oper_bank_r <= '0;
      oper_valid_r <= '0;
      locked_r <= '0;
      sync_req_r <= '0;
      running_r <= '0;
      taken_r <= '0;
      copying_r <= '0;
      admin_bad_r <= '0;
      oper_bad_r <= '0;
    end else begin
      if (vw.valid) begin
        if (flip_r) begin
          oper_bank_r[vw.gate] <= !ww_r.bank;
        end
        if (ww_r.flip_done) begin
          oper_valid_r[vw.gate] <= 1'b1;
        end
        locked_r[vw.gate]  <= (st_wb_r.chg != CHG_NONE) || st_wb_r.copying;
        taken_r[vw.gate]   <= st_wb_r.chg inside {CHG_TAKEN, CHG_REWOUND};
        copying_r[vw.gate] <= st_wb_r.copying;
        if (ww_r.admin_write) begin
          admin_bad_r[vw.gate] <= 1'b0;
        end
        if (ww_r.flip_done) begin
          oper_bad_r[vw.gate] <= admin_bad_r[vw.gate];
        end
        running_r[vw.gate] <= sched_valid_wb && (ww_r.epoch == epoch_r)
            && (flip_r ? ww_r.admin.enable : ww_r.oper.enable)
            && (st_wb_r.sync == SYNC_NONE) && !far_wb_r;
        if (ww_r.sync_taken && (ww_r.epoch == epoch_r)) begin
          sync_req_r[vw.gate] <= 1'b0;
        end
      end
      if (vd.valid) begin
        if (dec_uncorr_r[2]) begin
          admin_bad_r[vd.gate] <= 1'b1;
        end
        if (dec_uncorr_r[1]) begin
          oper_bad_r[vd.gate] <= 1'b1;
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
  assign o_push_flush = push_flush_r;
  assign o_cfg_bad = admin_bad_r | oper_bad_r;
  assign o_push_gate = vw.gate;
  assign o_push_time = push_time_r;
  assign o_push_state = push_state_r;
  assign o_push_octet_max = push_octet_r;
  assign o_push_before = push_before_r;
  assign o_fill_time = fill_time_r;
  assign o_fill_state = fill_state_r;
  assign o_fill_octet_max = fill_octet_r;
  assign o_fill_before = fill_before_r;
  assign o_oper_bank = oper_bank_r;
  assign o_admin_locked = locked_r;

  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(dec_rep_r),
      .i_evt_b(ecc_rep_of(list_evt)),
      .o_evt  (o_ecc)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every concurrent assertion here is off while the reset is low and in the
  // cycle after it, see doc/verification.rst (Assertions and reset)
  logic assert_off;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  initial begin
    assert ((PERIOD > V_WB) && (V_SUM == V_DEC + 1) && (V_ACT == V_SUM + 1))
    else $error("hm_gate_engine: visit stages do not fit the visit period");
  end
  // With the lead below three intervals of 2,000 ns, at most six slots lie
  // ahead after an append
  initial begin
    assert (LEAD_NS < 6_000)
    else $error("hm_gate_engine: the append lead reaches past three minimum intervals");
  end
  initial begin
    assert (LIST_LEN <= hm_pkg::LIST_LEN)
    else $error("hm_gate_engine: the engine state is sized for at most hm_pkg::LIST_LEN entries");
  end
  a_state_written_every_visit :
  assert property (@(posedge i_clk)
    vw.valid |-> (st_we && (st_waddr == vw.gate)));
  a_decode_kind :
  assert property (@(posedge i_clk)
    vd.valid |-> ((dec_corr_r & dec_uncorr_r) == '0));
  a_no_visit_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !visit_in.valid);
  a_flush_is_push :
  assert property (@(posedge i_clk) o_push_flush |-> o_push);
  // A visit with a flush pending that no step overtook, every step or
  // restart re-sync among them, writes the whole window row of its gate
  a_pending_flush_written :
  assert property (@(posedge i_clk)
    (vw.valid && ww_r.st.flush && (ww_r.epoch == epoch_r))
        |-> (o_push_flush && (o_push_gate == vw.gate) && !st_wb_r.flush));
  // Visits of one gate never overlap, so a flag set at decode and a
  // write-back of the same gate never meet
  a_flags_one_gate :
  assert property (@(posedge i_clk)
    (vd.valid && vw.valid) |-> (vd.gate != vw.gate));
  // A write is refused while a change is taken, so it never meets a
  // completion, also one at the take of a late change
  a_write_not_completing :
  assert property (@(posedge i_clk) vw.valid |-> !(ww_r.admin_write && ww_r.flip_done));
  a_one_host_visit :
  assert property (@(posedge i_clk)
    visit_in.host |=> !visit_in.host [* V_WB]);

  // REACH
  // Every boundary of a running gate up to the local time plus 2^10 ns is in
  // its window in every cycle, so a frame at the far end of the range finds
  // every boundary up to its timestamp. The first boundary not yet appended
  // is worked out at every write-back from the state written, as the next
  // visit of the gate will, and must lie past that time. The write-back
  // cycle counts with the new state, because the RAM forwards the append to
  // a read in the same cycle. The engine drops the running flags on a step.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TIME_W-1:0] first_unappended(eng_state_t s, gate_cfg_t cfg);
    logic [TIME_W-1:0] end_base;
    logic              chg_in;
    logic              entry_open;
    end_base = s.cycle_start + TIME_W'(cfg.cycle_time);
    chg_in = (s.chg inside {CHG_KNOWN, CHG_REWOUND})
        && not_before(TIME_W'(cfg.cycle_time) + TIME_W'(cfg.cycle_ext), s.chg_time - s.cycle_start);
    entry_open = (32'(s.idx) < 32'(cfg.list_len)) && !not_before(s.next_start, end_base)
        && !(chg_in && not_before(s.next_start, s.chg_time));
    if (entry_open) begin
      return s.next_start;
    end
    return chg_in ? s.chg_time : end_base;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic      [ TIME_W-1:0] follow_r [GATES];
  logic      [ TIME_W-1:0] follow_wb;
  gate_cfg_t               sched_wb;
  logic      [ TIME_W-1:0] reach_time;
  logic      [ GATES-1:0] has_reach;

  always_comb begin
    sched_wb = (flip_r || ww_r.flip_done || (st_wb_r.chg == CHG_TAKEN)) ? ww_r.admin : ww_r.oper;
    follow_wb = first_unappended(st_wb_r, sched_wb);
  end

  always_ff @(posedge i_clk) begin
    if (vw.valid) begin
      follow_r[vw.gate] <= follow_wb;
    end
  end

  always_comb begin
    reach_time = i_local_ns + (TIME_W'(1) << RANGE_AHEAD_LOG2);
    for (int g = 0; g < GATES; g++) begin
      has_reach[g] = !not_before(reach_time, follow_r[g]);
    end
    if (vw.valid) begin
      has_reach[vw.gate] = !not_before(reach_time, follow_wb);
    end
  end

  a_boundary_reach :
  assert property (@(posedge i_clk)
    !i_ptp_step |-> ((running_r & ~has_reach) == '0));
`endif

endmodule
