// Gate engine boundary stages: cycle arithmetic, the cycle rule, list bank access and the next boundary.
module hm_gate_boundary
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
    localparam int unsigned ENTRY_W = ENTRY_DATA_W + ecc_code_w(ENTRY_DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Visit decoded at V_DEC
    input work_t                     i_work,
    input visit_sums_t               i_sums,
    input logic        [ TIME_W-1:0] i_local,
    input logic        [ TIME_W-1:0] i_horizon,
    input logic        [ TIME_W-1:0] i_lead,
    input logic        [EPOCH_W-1:0] i_epoch,

    // Visit stages the list access needs
    input logic                  i_act_valid,
    input logic [GATE_IDX_W-1:0] i_act_gate,
    input logic [GATE_IDX_W-1:0] i_fetch_gate,  // at V_LIST - 1
    input logic                  i_list_valid,
    input logic                  i_copy_hold,   // leave the banks to a waiting host command

    // List banks, one port each
    output logic [            1:0] o_list_re,
    output logic [            1:0] o_list_we,
    output logic [LIST_ADDR_W-1:0] o_list_addr [2],
    output logic [    ENTRY_W-1:0] o_list_wdata[2],
    input  logic [    ENTRY_W-1:0] i_list_rdata[2],

    // Result at V_LIST
    output work_t                         o_work,
    output eng_state_t                    o_state,
    output logic                          o_push,
    output logic                          o_push_flush,
    output logic       [      TIME_W-1:0] o_push_time,
    output logic       [SLOT_STATE_W-1:0] o_push_state,
    output logic       [     OCTET_W-1:0] o_push_octet_max,
    output logic       [SLOT_STATE_W-1:0] o_push_before,
    output logic       [      TIME_W-1:0] o_fill_time,       // every other slot of a flush
    output logic       [SLOT_STATE_W-1:0] o_fill_state,
    output logic       [     OCTET_W-1:0] o_fill_octet_max,
    output logic       [SLOT_STATE_W-1:0] o_fill_before,
    output logic                          o_flip,
    output logic                          o_far,
    output ecc_evt_t                      o_ecc
);
  /* verilator lint_on VARHIDDEN */

  localparam int unsigned ENTRY_CODE_W = ENTRY_W - ENTRY_DATA_W;

  // SUMS AND COMPARES, registered into V_SUM
  work_t                          ws_r;
  visit_sums_t                    sums_r;
  logic        [      TIME_W-1:0] span_r;  // OperCycleTime plus the extension
  logic                           mode_run_r;
  logic                           mode_sync_r;
  logic                           hold_change_r;
  logic        [SLOT_STATE_W-1:0] hold_state_r;
  logic                           w3_behind_r;
  logic                           w1_short_r;  // latest boundary less than the lead ahead
  logic                           next_near_r;
  logic                           idx_in_list_r;
  logic        [      TIME_W-1:0] take_second_time_r;  // ConfigChangeTime plus the held interval 0
  logic                           take_second_fit_r;  // entry 1 starts inside the first cycle

  gate_cfg_t                      hold_cfg;

  always_comb begin
    hold_cfg = i_work.oper_valid ? i_work.oper : i_work.admin;
  end

  always_ff @(posedge i_clk) begin
    ws_r <= i_work;
    sums_r <= i_sums;
    span_r <= TIME_W'(i_work.oper.cycle_time) + TIME_W'(i_work.oper.cycle_ext);
    mode_run_r <= i_work.oper_valid && i_work.oper.enable && (i_work.st.sync == SYNC_NONE);
    mode_sync_r <= i_work.oper_valid && i_work.oper.enable && (i_work.st.sync != SYNC_NONE);
    hold_state_r <= hold_of(hold_cfg);
    hold_change_r <= i_work.st.force_hold || (i_work.st.cur != hold_of(hold_cfg));
    w3_behind_r <= not_before(i_local, i_work.st.w3);
    w1_short_r <= !not_before(i_work.st.w1, i_lead);
    next_near_r <= !not_before(i_work.st.next_start, i_horizon);
    idx_in_list_r <= 32'(i_work.st.idx) < 32'(i_work.oper.list_len);
    take_second_time_r <= i_work.st.chg_time + TIME_W'(i_work.st.copy_buf.interval);
    take_second_fit_r <= i_work.admin.enable && (i_work.admin.list_len > 1)
        && (i_work.st.copy_buf.interval != '0)
        && (i_work.st.copy_buf.interval < i_work.admin.cycle_time);
  end

  // STAGE V_SUM: end of the current cycle
  // The cycle ends at ConfigChangeTime when that is at most
  // CycleStart + OperCycleTime + OperCycleTimeExtension, and no entry starts
  // past CycleStart + OperCycleTime, which extends the last one.
  work_t                    wr_r;
  logic                     chg_in_r;
  logic                     end_valid_r;
  logic  [      TIME_W-1:0] end_time_r;
  logic                     end_at_ref_r;
  logic                     end_near_r;
  logic                     next_near_rule_r;
  logic                     entry_due_r;
  logic                     entry_open_r;
  logic                     run_r;
  logic                     hold_r;
  logic                     flush_take_r;  // the flush is the change boundary
  logic                     take_second_r;  // and entry 1 follows within the cycle and the reach
  logic  [      TIME_W-1:0] second_time_r;
  logic  [SLOT_STATE_W-1:0] hold_state_rule_r;

  logic                     chg_known;
  logic                     chg_in;
  logic  [      TIME_W-1:0] end_base;  // CycleStart plus OperCycleTime

  assign end_base  = sums_r.sched_admin ? sums_r.end_admin : sums_r.end_oper;

  assign chg_known = ws_r.st.chg inside {CHG_KNOWN, CHG_REWOUND};

  // While the restart job runs, cycle_start holds its reference, which is
  // never after the restart time. A change at or before the reference
  // therefore ends the hold without waiting for the divider, which may be
  // busy with every other gate after a step.
  always_comb begin
    if (mode_run_r) begin
      chg_in = chg_known && not_before(span_r, sums_r.chg_rel);
    end else if (mode_sync_r) begin
      chg_in = chg_known && not_before(ws_r.st.cycle_start, ws_r.st.chg_time);
    end else begin
      chg_in = chg_known;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_r <= ws_r;
    chg_in_r <= chg_in;
    run_r <= mode_run_r;
    hold_r <= hold_change_r;
    flush_take_r <= ws_r.st.flush && chg_in && sums_r.chg_near;
    take_second_r <= take_second_fit_r && !not_before(take_second_time_r, i_horizon);
    second_time_r <= take_second_time_r;
    hold_state_rule_r <= hold_state_r;
    next_near_rule_r <= next_near_r;
    if (chg_in) begin
      end_valid_r  <= 1'b1;
      end_time_r   <= ws_r.st.chg_time;
      end_at_ref_r <= 1'b1;
      end_near_r   <= sums_r.chg_near;
    end else if (mode_run_r) begin
      end_valid_r  <= 1'b1;
      end_time_r   <= end_base;
      end_at_ref_r <= not_before(end_base, ws_r.st.chg_time);
      end_near_r   <= !not_before(end_base, i_horizon);
    end else begin
      end_valid_r  <= mode_sync_r && (ws_r.st.sync == SYNC_KNOWN);
      end_time_r   <= ws_r.st.cycle_start;
      end_at_ref_r <= sums_r.start_at_ref;
      end_near_r   <= sums_r.start_near;
    end
    entry_open_r <= mode_run_r && idx_in_list_r && !not_before(
        ws_r.st.next_start, end_base
    ) && !(chg_in && not_before(
        ws_r.st.next_start, ws_r.st.chg_time
    ));
    entry_due_r <= next_near_r && (w3_behind_r || w1_short_r)
        && !((ws_r.st.chg inside {CHG_REQ, CHG_DIV}) && sums_r.next_at_ref);
  end

  // Registers of V_SUM carried one more stage
  logic due_rule_r;  // fewer than three boundaries ahead, or the latest one near

  always_ff @(posedge i_clk) begin
    due_rule_r <= w3_behind_r || w1_short_r;
  end

  // STAGE V_ACT: pick the boundary, access the list banks
  // A boundary past a reference time whose ConfigChangeTime is not yet known
  // waits, because the change may cut the cycle before it. A visit that
  // serves a command still appends, from the state after the command,
  // because back-to-back commands on one gate would otherwise let its window
  // fall behind the local time. A re-sync whose hold ends at a taken change
  // within reach appends the change boundary as its flush, since the next
  // visit may already be too late to take it. That change may lie just
  // before or after the local time, so the flush also writes the start of
  // entry 1 and reads that entry, and takes entry 0 from the copy of it
  // held since the first take.
  bound_e kind;
  bound_e kind_r                                   [V_ACT+1:V_LIST];
  logic   end_change;
  logic   fetch;
  logic   fetch_bank;
  logic   copy_want_read;
  logic   copy_want_write;
  logic   copy_yield;
  logic   copy_read;
  logic   copy_write;
  logic   pending_unknown;
  logic   far;  // next boundary beyond the horizon
  logic   far_r                                    [V_ACT+1:V_LIST];
  logic   flush_take;
  logic   second_read;
  logic   [ENTRY_IDX_W-1:0] read_entry;

  assign pending_unknown = wr_r.st.chg inside {CHG_REQ, CHG_DIV};

  always_comb begin
    kind = B_NONE;
    if (i_act_valid && (wr_r.epoch == i_epoch)) begin
      if (!run_r && hold_r) begin
        kind = flush_take_r ? B_END : B_HOLD;
      end else if (entry_open_r) begin
        kind = entry_due_r ? B_ENTRY : B_NONE;
      end else if (end_valid_r && end_near_r && due_rule_r
          && !(pending_unknown && end_at_ref_r)) begin
        kind = B_END;
      end
    end
    end_change = chg_in_r;
    far = entry_open_r ? !next_near_rule_r : !end_near_r;
    flush_take = (kind == B_END) && flush_take_r;
    second_read = flush_take && take_second_r;
    fetch = (kind == B_ENTRY) || ((kind == B_END) && !flush_take) || second_read;
    fetch_bank = (kind == B_END && end_change) ? !wr_r.bank : wr_r.bank;
    // Commands of a copying gate are all refused, so the copy-back also runs
    // in their visits. It leaves the banks to a waiting host list command,
    // but never twice without an access in between, so neither the host nor
    // the copy-back waits without bound.
    copy_want_write = i_act_valid && wr_r.st.copying && wr_r.st.copy_full;
    copy_want_read = i_act_valid && wr_r.st.copying && !fetch && (32'(wr_r.st.copy_idx) < LIST_LEN);
    copy_yield = i_copy_hold && !wr_r.st.copy_yielded && (copy_want_write || copy_want_read);
    copy_write = copy_want_write && !copy_yield;
    copy_read = copy_want_read && !copy_yield;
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
        o_list_addr[b] = {i_act_gate, read_entry};
      end
      if (copy_read && (wr_r.bank == 1'(b))) begin
        o_list_re[b]   = 1'b1;
        o_list_addr[b] = {i_act_gate, ENTRY_IDX_W'(wr_r.st.copy_idx)};
      end
      if (copy_write && (wr_r.bank != 1'(b))) begin
        o_list_we[b]   = 1'b1;
        o_list_addr[b] = {i_act_gate, copy_widx};
      end
    end
  end

  // Carry the visit to the list data
  work_t                    wl_r          [V_ACT+1:V_LIST];
  logic  [      TIME_W-1:0] end_time_l_r  [V_ACT+1:V_LIST];
  logic                     end_change_l_r[V_ACT+1:V_LIST];
  logic                     read_bank_r   [V_ACT+1:V_LIST];
  logic                     copy_read_l_r [V_ACT+1:V_LIST];
  logic                     copy_write_l_r[V_ACT+1:V_LIST];
  logic                     copy_yield_l_r[V_ACT+1:V_LIST];
  logic  [SLOT_STATE_W-1:0] hold_state_l_r[V_ACT+1:V_LIST];
  logic  [ ENTRY_IDX_W-1:0] read_entry_r  [V_ACT+1:V_LIST];
  logic                     flush_take_l_r[V_ACT+1:V_LIST];
  logic                     second_l_r    [V_ACT+1:V_LIST];
  logic  [      TIME_W-1:0] second_time_l_r[V_ACT+1:V_LIST];

  always_comb begin
    if (kind == B_ENTRY) begin
      read_entry = ENTRY_IDX_W'(wr_r.st.idx);
    end else if (second_read) begin
      read_entry = ENTRY_IDX_W'(1);
    end else if (fetch) begin
      read_entry = '0;
    end else begin
      read_entry = ENTRY_IDX_W'(wr_r.st.copy_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    wl_r[V_ACT+1] <= wr_r;
    kind_r[V_ACT+1] <= kind;
    end_time_l_r[V_ACT+1] <= end_time_r;
    end_change_l_r[V_ACT+1] <= end_change;
    read_bank_r[V_ACT+1] <= fetch ? fetch_bank : wr_r.bank;
    copy_read_l_r[V_ACT+1] <= copy_read;
    copy_write_l_r[V_ACT+1] <= copy_write;
    copy_yield_l_r[V_ACT+1] <= copy_yield;
    hold_state_l_r[V_ACT+1] <= hold_state_rule_r;
    read_entry_r[V_ACT+1] <= read_entry;
    far_r[V_ACT+1] <= far && (kind == B_NONE);
    flush_take_l_r[V_ACT+1] <= flush_take;
    second_l_r[V_ACT+1] <= second_read;
    second_time_l_r[V_ACT+1] <= second_time_r;
    for (int s = V_ACT + 2; s <= V_LIST; s++) begin
      wl_r[s] <= wl_r[s-1];
      kind_r[s] <= kind_r[s-1];
      end_time_l_r[s] <= end_time_l_r[s-1];
      end_change_l_r[s] <= end_change_l_r[s-1];
      read_bank_r[s] <= read_bank_r[s-1];
      copy_read_l_r[s] <= copy_read_l_r[s-1];
      copy_write_l_r[s] <= copy_write_l_r[s-1];
      copy_yield_l_r[s] <= copy_yield_l_r[s-1];
      hold_state_l_r[s] <= hold_state_l_r[s-1];
      read_entry_r[s] <= read_entry_r[s-1];
      far_r[s] <= far_r[s-1];
      flush_take_l_r[s] <= flush_take_l_r[s-1];
      second_l_r[s] <= second_l_r[s-1];
      second_time_l_r[s] <= second_time_l_r[s-1];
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
  assign list_read_l = ((kind_r[V_LIST-1] inside {B_ENTRY, B_END}) && !flush_take_l_r[V_LIST-1])
      || second_l_r[V_LIST-1] || copy_read_l_r[V_LIST-1];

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
        // A rewound gate sees its banks swapped against the host's view
        list_evt_r.tbl <= ((read_bank_r[V_LIST-1] == wl_r[V_LIST-1].bank)
            != (wl_r[V_LIST-1].st.chg == CHG_REWOUND)) ? TBL_GATE_OPER : TBL_GATE_ADMIN;
        list_evt_r.index <= INDEX_W'(i_fetch_gate) * INDEX_W'(LIST_LEN)
            + INDEX_W'(read_entry_r[V_LIST-1]);
      end
    end
  end

  // STAGE V_LIST: the boundary and the next engine state
  work_t                         wv;
  work_t                         wv_out;
  bound_e                        kv;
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
  logic                          late_done;
  logic       [      TIME_W-1:0] run_start;
  logic                          new_enabled;
  logic       [SLOT_STATE_W-1:0] entry_state;
  logic       [SLOT_STATE_W-1:0] admin_hold;
  logic       [SLOT_STATE_W-1:0] cycle_hold;
  logic                          list_end;
  logic                          take_flush;  // the flush takes the change
  logic                          take_second;  // and appends entry 1 after it
  gate_entry_t                   entry;  // entry of the boundary appended first

  assign wv = wl_r[V_LIST];
  // A visit that a step overtook makes no schedule step, because its times
  // were worked out against the local time before the step
  assign kv = (wv.epoch == i_epoch) ? kind_r[V_LIST] : B_NONE;
  // The take by a flush starts from entry 0 as held since the first take,
  // and the entry read in its visit is entry 1
  assign take_flush = (kv == B_END) && flush_take_l_r[V_LIST];
  assign take_second = take_flush && second_l_r[V_LIST] && (entry_r.interval != '0);
  assign entry = take_flush ? wv.st.copy_buf : entry_r;
  assign entry_state = slot_state(
      (kv == B_END && end_change_l_r[V_LIST]) ? wv.admin : wv.oper,
      entry.state,
      entry.ipv_valid,
      entry.ipv
  );
  assign admin_hold = hold_of(wv.admin);
  assign new_enabled = wv.admin.enable;
  assign run_start = (kv == B_ENTRY) ? wv.st.next_start : end_time_l_r[V_LIST];

  // An entry of zero interval (a row never written) ends the list for this
  // cycle. The index is parked past every list length, so the cycle end is
  // the next boundary and the zero entry is not fetched again this cycle.
  assign list_end = (kv inside {B_ENTRY, B_END}) && (entry.interval == '0);
  assign cycle_hold = (kv == B_END && end_change_l_r[V_LIST]) ? admin_hold : hold_of(wv.oper);

  always_comb begin
    st_new = wv.st;
    push_nxt = 1'b0;
    push_time_nxt = run_start;
    push_state_nxt = entry_state;
    push_octet_nxt = entry.octet_max;
    flip_nxt = 1'b0;
    late_done = 1'b0;
    unique case (kv)
      B_HOLD: begin
        push_nxt = 1'b1;
        push_time_nxt = i_local;
        push_state_nxt = hold_state_l_r[V_LIST];
        push_octet_nxt = '0;
      end
      B_ENTRY: begin
        push_nxt = !list_end;
        st_new.next_start = run_start + TIME_W'(entry.interval);
        st_new.idx = list_end ? '1 : wv.st.idx + 1'b1;
      end
      B_END: begin
        push_nxt = 1'b1;
        st_new.cycle_start = run_start;
        st_new.next_start = run_start + TIME_W'(entry.interval);
        st_new.idx = 1;
        st_new.sync = SYNC_NONE;
        // Entry 0 of interval zero: the cycle runs on the hold state
        if (list_end) begin
          push_state_nxt = cycle_hold;
          push_octet_nxt = '0;
          st_new.idx = '1;
        end
        if (end_change_l_r[V_LIST]) begin
          flip_nxt   = 1'b1;
          st_new.chg = CHG_TAKEN;
          if (!new_enabled) begin
            push_state_nxt = admin_hold;
            push_octet_nxt = '0;
          end
          st_new.copy_buf = entry;
        end
        // Entry 1, read by the take of a flush, follows entry 0 when it
        // starts within the first cycle. An entry 1 of interval zero ends
        // the list.
        if (take_flush) begin
          if (take_second) begin
            st_new.next_start = second_time_l_r[V_LIST] + TIME_W'(entry_r.interval);
            st_new.idx = 2;
          end else if (second_l_r[V_LIST]) begin
            st_new.idx = '1;
          end
          // A change already due completes here, so the hold ends at its time
          if (wv.chg_late) begin
            late_done = 1'b1;
            st_new = completed(st_new);
          end
        end
      end
      default: begin
      end
    endcase

    // A pending flush goes with the visit's push, the hold or the change
    // boundary that ends it. Every other slot then holds that boundary, with
    // the hold as the state before it. Entry 1 after a change goes into the
    // pushed slot, which is the newest.
    push_flush_nxt = push_nxt && wv.st.flush;
    push_before_nxt = wv.st.flush ? hold_state_l_r[V_LIST] : wv.st.cur;
    fill_time_nxt = push_time_nxt;
    fill_state_nxt = push_state_nxt;
    fill_octet_nxt = push_octet_nxt;
    fill_before_nxt = push_before_nxt;
    if (take_second) begin
      push_time_nxt   = second_time_l_r[V_LIST];
      push_state_nxt  = slot_state(wv.admin, entry_r.state, entry_r.ipv_valid, entry_r.ipv);
      push_octet_nxt  = entry_r.octet_max;
      push_before_nxt = fill_state_nxt;
    end

    if (push_nxt) begin
      st_new.cur = push_state_nxt;
      if ((kv == B_HOLD) || wv.st.flush) begin
        st_new.force_hold = 1'b0;
        st_new.flush = 1'b0;
        st_new.w1 = push_time_nxt;
        st_new.w2 = fill_time_nxt;
        st_new.w3 = fill_time_nxt;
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
    if (copy_yield_l_r[V_LIST]) begin
      st_new.copy_yielded = 1'b1;
    end else if (copy_read_l_r[V_LIST] || copy_write_l_r[V_LIST]) begin
      st_new.copy_yielded = 1'b0;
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

  always_comb begin
    wv_out = wv;
    wv_out.flip_done = wv.flip_done || late_done;
  end

  assign o_work = wv_out;
  assign o_state = st_new;
  assign o_push = push_nxt;
  assign o_push_flush = push_flush_nxt;
  assign o_push_time = push_time_nxt;
  assign o_push_state = push_state_nxt;
  assign o_push_octet_max = push_octet_nxt;
  assign o_push_before = push_before_nxt;
  assign o_fill_time = fill_time_nxt;
  assign o_fill_state = fill_state_nxt;
  assign o_fill_octet_max = fill_octet_nxt;
  assign o_fill_before = fill_before_nxt;
  assign o_flip = flip_nxt;
  assign o_far = far_r[V_LIST];
  assign o_ecc = list_evt_r;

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

  a_end_base :
  assert property (@(posedge i_clk)
    mode_run_r |-> (end_base == ws_r.st.cycle_start + TIME_W'(ws_r.oper.cycle_time)));
  a_chg_rel :
  assert property (@(posedge i_clk)
    (mode_run_r && chg_known) |-> (sums_r.chg_rel == ws_r.st.chg_time - ws_r.st.cycle_start));
  a_bank_one_user :
  assert property (@(posedge i_clk)
    !(o_list_re[0] && o_list_we[0]) && !(o_list_re[1] && o_list_we[1]));
  // Each compare of the visit sums equals the one on the visit's result
  // wherever it is used
  logic [TIME_W-1:0] horizon_prev_r;

  always_ff @(posedge i_clk) begin
    horizon_prev_r <= i_horizon;
  end

  a_chg_near :
  assert property (@(posedge i_clk)
    chg_known |-> (sums_r.chg_near == !not_before(
      ws_r.st.chg_time, horizon_prev_r
  )));
  a_start_near :
  assert property (@(posedge i_clk)
    (ws_r.st.sync == SYNC_KNOWN)
        |-> (sums_r.start_near == !not_before(
      ws_r.st.cycle_start, horizon_prev_r
  )));
  a_start_at_ref :
  assert property (@(posedge i_clk)
    ((ws_r.st.sync == SYNC_KNOWN) && (ws_r.st.chg inside {CHG_REQ, CHG_DIV}))
        |-> (sums_r.start_at_ref == not_before(
      ws_r.st.cycle_start, ws_r.st.chg_time
  )));
  a_next_at_ref :
  assert property (@(posedge i_clk)
    (ws_r.st.chg inside {CHG_REQ, CHG_DIV})
        |-> (sums_r.next_at_ref == not_before(
      ws_r.st.next_start, ws_r.st.chg_time
  )));
  a_no_yield_twice :
  assert property (@(posedge i_clk) copy_yield |-> !wr_r.st.copy_yielded);
  a_no_copy_while_pending :
  assert property (@(posedge i_clk)
    (i_act_valid && wr_r.st.copying) |-> (wr_r.st.chg == CHG_NONE));
  // A flush is the hold of a re-sync or the change boundary that ends it,
  // with the hold as the state before it
  a_flush_kind :
  assert property (@(posedge i_clk)
    (i_list_valid && push_flush_nxt)
        |-> ((kv == B_HOLD) || ((kv == B_END) && end_change_l_r[V_LIST])));
  a_flush_before_hold :
  assert property (@(posedge i_clk)
    (i_list_valid && push_flush_nxt)
        |-> (fill_before_nxt == hold_of(
      wv.oper_valid ? wv.oper : wv.admin
  )));
  // Only the flush of a rewound change takes it, and a late change
  // completes there
  a_take_flush_rewound :
  assert property (@(posedge i_clk)
    (i_list_valid && take_flush) |-> (wv.st.flush && (wv.st.chg == CHG_REWOUND)));
  a_late_taken_by_flush :
  assert property (@(posedge i_clk)
    (i_list_valid && wv.chg_late && (wv.epoch == i_epoch)) |-> take_flush);
  a_zero_entry_no_push :
  assert property (@(posedge i_clk)
    (i_list_valid && (kv == B_ENTRY) && list_end) |-> !push_nxt);
  a_zero_cycle_holds :
  assert property (@(posedge i_clk)
    (i_list_valid && (kv == B_END) && list_end)
        |-> (push_nxt && (push_state_nxt == cycle_hold) && (push_octet_nxt == '0)));
  a_parked_index :
  assert property (@(posedge i_clk)
    (i_list_valid && list_end) |-> (32'(st_new.idx) >= LIST_LEN));
  // Every appended boundary lies ahead of the local time, except the hold
  // boundary, which is placed at it, a change that a flush takes, which the
  // step may have landed just before, and a rewound change, which the local
  // time may reach between the decode stage and this one. Entry 1 after a
  // change taken by a flush lies ahead.
  localparam int unsigned DECODE_LAG_NS = ((V_LIST - V_DEC) * CLOCK_PS + 999) / 1000 + 1;

  a_push_ahead :
  assert property (@(posedge i_clk)
    (push_nxt && i_list_valid && (kv != B_HOLD) && !(take_flush && !take_second))
        |-> not_before(
      push_time_nxt + ((kv == B_END && end_change_l_r[V_LIST] && !take_flush) ?
          TIME_W'(DECODE_LAG_NS) : '0),
      i_local
  ));
  // A running gate has its next boundary ahead of the local time at every visit
  a_next_ahead :
  assert property (@(posedge i_clk)
    (i_act_valid && run_r && (wr_r.st.chg == CHG_NONE) && (wr_r.epoch == i_epoch))
        |-> (entry_open_r ? !not_before(
      i_local, wr_r.st.next_start
  ) : !not_before(
      i_local, end_time_r
  )));
`endif

endmodule
