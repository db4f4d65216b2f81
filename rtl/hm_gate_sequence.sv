// Gate engine decode stage: host commands, step re-sync, divider jobs and change completion.
module hm_gate_sequence
  import hm_pkg::*;
  import hm_gate_pkg::*;
#(
    parameter int unsigned GATES = NUM_GATES,
    // The parameter keeps the package constant's name, as the top level uses it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LIST_LEN = hm_pkg::LIST_LEN,
    localparam int unsigned GATE_IDX_W = (GATES > 1) ? $clog2(GATES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Visit at V_DEC
    input logic                  i_visit_valid,
    input logic [GATE_IDX_W-1:0] i_visit_gate,
    input logic [GATE_IDX_W-1:0] i_next_gate,    // gate of the visit a stage behind
    input logic                  i_visit_host,

    // Rows and flags of the visited gate
    input eng_state_t i_state,
    input gate_cfg_t  i_admin,
    input gate_cfg_t  i_oper,
    input logic       i_oper_valid,
    input logic       i_bank,
    input logic       i_sync_req,
    input logic       i_restart,         // re-sync after an uncorrectable error
    input logic       i_state_lost,      // the state row was rebuilt
    input logic       i_admin_bad,       // configuration half holds an uncorrectable error
    input logic       i_oper_bad,
    input logic       i_inv_rx_latched,
    input logic       i_octets_latched,

    input logic [ TIME_W-1:0] i_local,
    input logic [ TIME_W-1:0] i_horizon,
    input logic [ TIME_W-1:0] i_step_ref,
    input logic [ TIME_W-1:0] i_step_local,   // local time after the last step
    input logic [ TIME_W-1:0] i_restart_ref,
    input logic [ TIME_W-1:0] i_cmd_ref,      // reference time of a change command
    input logic [EPOCH_W-1:0] i_epoch,
    // The index and code flips of the command are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t               i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    output work_t       o_work,
    output visit_sums_t o_sums
);
  /* verilator lint_on VARHIDDEN */

  localparam int unsigned CFG_DATA_W = $bits(gate_cfg_t);
  localparam logic [INTERVAL_W-1:0] MIN_CYCLE_NS = INTERVAL_W'(16_000);
  localparam int unsigned PERIOD = visit_period(GATES);
  // A result waits at most PERIOD - DIV_JOB_CYCLES + 1 cycles for its visit, and
  // results come at least DIV_JOB_CYCLES apart, so the buffer never fills
  localparam int unsigned RESULTS = (PERIOD / DIV_JOB_CYCLES + 1 > 4) ?
      PERIOD / DIV_JOB_CYCLES + 1 : 4;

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

  // Results wait here for the visit of their gate, so the divider can run
  // the next jobs meanwhile
  typedef struct packed {
    logic [GATE_IDX_W-1:0] gate;
    logic                  sync;
    logic [EPOCH_W-1:0]    epoch;
    logic [TIME_W-1:0]     time_ns;
  } result_t;

  logic    [RESULTS-1:0] res_valid_r;
  result_t [RESULTS-1:0] res_r;
  logic    [RESULTS-1:0] res_pick;
  logic    [RESULTS-1:0] res_fill;

  // Divider order, see below
  logic    [  GATES-1:0] waiting_r;
  logic    [  GATES-1:0] old_r;
  logic    [  GATES-1:0] waiting_next;
  logic    [  GATES-1:0] old_next;
  logic                  start_allowed_r;  // for the visit of the next cycle

  hm_gate_div #(
      .GATES  (GATES),
      .EPOCH_W(EPOCH_W)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(div_start),
      .i_gate (i_visit_gate),
      .i_sync (job_sync),
      .i_epoch(i_epoch),
      .i_base (job_base),
      .i_cycle(job_cycle),
      .i_ref  (job_ref),
      .o_busy (div_busy),
      .o_valid(div_valid),
      .o_gate (div_gate),
      .o_sync (div_sync),
      .o_epoch(div_epoch),
      .o_time (div_time)
  );

  // Lowest free entry takes the result
  assign res_fill = ~res_valid_r & (res_valid_r + 1'b1);
  assign div_take = div_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= '0;
    end else begin
      res_valid_r <= (res_valid_r & ~res_pick) | (div_take ? res_fill : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RESULTS; r++) begin
      if (div_take && res_fill[r]) begin
        res_r[r].gate <= div_gate;
        res_r[r].sync <= div_sync;
        res_r[r].epoch <= div_epoch;
        res_r[r].time_ns <= div_time;
      end
    end
  end

  // CHECKS
  logic                   cmd_cfg;
  logic                   cmd_st;
  logic                   admin_range_bad;
  gate_cfg_t              cmd_row;
  logic                   complete;
  logic                   taken_view;
  gate_cfg_t              sched_cfg;
  logic                   sched_valid;
  logic                   run_enabled;
  logic                   reached;
  logic      [TIME_W-1:0] reached_diff;
  logic                   step_passed;  // the last step landed at or past ConfigChangeTime
  logic      [TIME_W-1:0] step_diff;
  logic                   late;
  logic                   resync;
  logic      [TIME_W-1:0] sync_ref;
  logic                   chg_issued;  // a change command taken in this visit
  logic                   chg_requeued;  // a change recomputed by a re-sync
  logic                   job_waits;  // a job of the gate still waits after the visit

  assign cmd_cfg = i_cmd.tbl == TBL_GATE_CFG;
  assign cmd_st = i_cmd.tbl == TBL_GATE_ST;
  assign cmd_row = gate_cfg_t'(i_cmd.wdata[CFG_DATA_W-1:0]);
  assign reached_diff = i_local - i_state.chg_time;
  assign reached = !reached_diff[TIME_W-1];
  assign step_diff = i_step_local - i_state.chg_time;
  assign step_passed = !step_diff[TIME_W-1];

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cfg_range_bad(gate_cfg_t cfg);  // range fields only
    return (cfg.cycle_time < MIN_CYCLE_NS) || (cfg.list_len == '0)
        || (32'(cfg.list_len) > LIST_LEN);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign admin_range_bad = cfg_range_bad(cmd_row);

  // VISIT
  work_t        wd;
  eng_state_t   st;
  gate_status_t status;

  always_comb begin
    st = i_state;
    wd = '0;
    wd.admin = i_admin;
    wd.epoch = i_epoch;
    div_start = 1'b0;
    job_sync = 1'b0;
    job_base = i_admin.base_time;
    job_cycle = i_admin.cycle_time;
    job_ref = i_state.chg_time;
    res_pick = '0;
    chg_issued = 1'b0;
    chg_requeued = 1'b0;

    // Commands
    if (i_visit_host) begin
      wd.rsp.valid = 1'b1;
      unique case (i_cmd.op)
        CMD_READ: begin
          if (cmd_cfg) begin
            wd.rsp.rdata = DATA_W'(i_admin);
          end else if (!cmd_st) begin
            wd.rsp.err = CERR_OP;
          end
        end
        CMD_WRITE: begin
          if (!cmd_cfg) begin
            wd.rsp.err = CERR_OP;
          end else if ((i_state.chg != CHG_NONE) || i_state.copying) begin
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
          end else if ((i_state.chg != CHG_NONE) || i_state.copying) begin
            wd.rsp.err = CERR_PENDING;
          end else if (cfg_range_bad(i_admin) || i_admin_bad) begin
            wd.rsp.err = CERR_RANGE;
          end else begin
            st.chg = CHG_REQ;
            st.chg_time = i_cmd_ref;
            chg_issued = 1'b1;
          end
        end
        CMD_CANCEL: begin
          if (!cmd_cfg) begin
            wd.rsp.err = CERR_OP;
          end else if (i_state.chg inside {CHG_NONE, CHG_TAKEN, CHG_REWOUND}) begin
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

    // A taken change that the step landed before is not complete when this
    // re-sync visit comes after its time. It is rewound as below, and it
    // completes at its take by the flush, so the hold ends there. A rebuilt
    // state row holds no change time, so its change completes at once.
    late = i_visit_valid && i_sync_req && !i_state_lost
        && (i_state.chg inside {CHG_TAKEN, CHG_REWOUND}) && reached && !step_passed;
    wd.chg_late = late;

    // Switch-over time reached: the change is complete, copy the list back.
    // A forward step past the change completes it in the re-sync visit.
    // Every command but a read is refused while a change is taken, so a
    // visit that serves one completes the change as well.
    complete = i_visit_valid && (i_state.chg inside {CHG_TAKEN, CHG_REWOUND}) && reached && !late;
    if (complete) begin
      wd.flip_done = 1'b1;
      st = completed(st);
    end

    // Step: hold the admin state and recompute every change not yet taken.
    // A taken change still ahead of the local time after the step is
    // rewound: the old schedule runs until the cycle rule takes the change
    // once more, or the flush takes it when it ends the hold. This also
    // runs in a visit that serves a command, so that every gate re-syncs in
    // its first visit, but a change that the command itself issued or
    // cancelled is left alone. Every re-sync flushes the window, because a
    // slot from before it would decide a frame stamped before the hold
    // boundary.
    resync   = i_visit_valid && (i_sync_req || i_restart);
    sync_ref = i_restart ? i_restart_ref : i_step_ref;
    if (resync) begin
      wd.sync_taken = i_sync_req;
      st.force_hold = 1'b1;
      st.flush = 1'b1;
      if ((st.chg inside {CHG_REQ, CHG_DIV, CHG_KNOWN})
          && (i_state.chg inside {CHG_REQ, CHG_DIV, CHG_KNOWN})) begin
        st.chg = CHG_REQ;
        st.chg_time = sync_ref;
        chg_requeued = 1'b1;
      end else if ((st.chg == CHG_TAKEN) && (late || !reached)) begin
        st.chg = CHG_REWOUND;
      end
    end

    // The schedule runs on the new configuration from the take, while
    // oper_valid and the operational row follow at the completion
    taken_view = (st.chg == CHG_TAKEN) || wd.flip_done;
    sched_cfg = taken_view ? i_admin : i_oper;
    // A bad operational half is run as no operational configuration
    sched_valid = (i_oper_valid && !i_oper_bad) || taken_view;
    run_enabled = sched_valid && sched_cfg.enable;
    wd.oper = sched_cfg;
    wd.oper_valid = sched_valid;
    wd.bank = (st.chg == CHG_REWOUND) ? !i_bank : i_bank;
    // The restart reference waits in cycle_start until the divider is free
    if (resync) begin
      st.sync = run_enabled ? SYNC_REQ : SYNC_NONE;
      if (run_enabled) begin
        st.cycle_start = sync_ref;
      end
    end

    // The divider work follows the command, so a host that reaches the gate
    // in every visit cannot hold it up. A result of a change that the
    // command cancelled is dropped, and a change it issued starts its job.
    if (i_visit_valid) begin
      // Divider results of this gate; one from before a step is dropped.
      // A gate has at most one re-sync and one change job in flight.
      for (int r = 0; r < RESULTS; r++) begin
        if (res_valid_r[r] && (res_r[r].gate == i_visit_gate)) begin
          res_pick[r] = 1'b1;
          if (res_r[r].epoch == i_epoch) begin
            if (res_r[r].sync && (st.sync == SYNC_DIV)) begin
              st.sync = SYNC_KNOWN;
              st.cycle_start = res_r[r].time_ns;
            end else if (!res_r[r].sync && (st.chg == CHG_DIV)) begin
              st.chg = CHG_KNOWN;
              st.chg_time = res_r[r].time_ns;
            end
          end
        end
      end

      // Divider job, re-sync first
      if (!div_busy && start_allowed_r) begin
        if (st.sync == SYNC_REQ) begin
          div_start = 1'b1;
          job_sync  = 1'b1;
          job_base  = sched_cfg.base_time;
          job_cycle = sched_cfg.cycle_time;
          job_ref   = st.cycle_start;
          st.sync   = SYNC_DIV;
        end else if (st.chg == CHG_REQ) begin
          div_start = 1'b1;
          job_ref = st.chg_time;
          st.chg = CHG_DIV;
        end
      end
    end

    job_waits = i_visit_valid && ((st.sync == SYNC_REQ) || (st.chg == CHG_REQ));
    wd.st = st;

    // Status after the visit's own updates, so a read in the re-sync visit
    // already shows the recomputed or completed change
    status.pending = st.chg != CHG_NONE;
    status.change_known = st.chg inside {CHG_KNOWN, CHG_TAKEN, CHG_REWOUND};
    status.change_time = status.change_known ? st.chg_time : '0;
    status.inv_rx_latched = i_inv_rx_latched;
    status.octets_latched = i_octets_latched;
    status.oper_valid = i_oper_valid || wd.flip_done;
    status.oper = ((st.chg inside {CHG_TAKEN, CHG_REWOUND}) || wd.flip_done) ? i_admin : i_oper;
    if (i_visit_host && (i_cmd.op == CMD_READ) && cmd_st) begin
      wd.rsp.rdata = DATA_W'(status);
    end
  end

  assign o_work = wd;

  // DIVIDER ORDER
  // A job starts only in the visit of its gate, so a host that keeps the
  // neighbours of a gate dividing could hold off its job for good. A gate
  // whose job finds the divider busy waits, and the gates waiting when no
  // older one is left become the old generation. While any old gate waits,
  // only old gates start, each at most its re-sync and its change job, so
  // a job waits for at most two generations whatever the host does. A
  // restart leaves the old generation, so a state row that fails in every
  // visit holds up no other gate.
  logic [GATES-1:0] visit_mask;
  logic             others_old;
  logic             others_waiting;
  logic             keep_old;
  logic             flip;
  logic             allowed_next;

  // The late job_waits enters each term last, because the OR over every
  // gate and the mux of the next gate would otherwise follow the visit decode
  always_comb begin
    visit_mask = '0;
    if (i_visit_valid) begin
      visit_mask[i_visit_gate] = 1'b1;
    end
    others_old = (old_r & ~visit_mask) != '0;
    others_waiting = (waiting_r & ~visit_mask) != '0;
    keep_old = i_visit_valid && old_r[i_visit_gate] && !i_restart;
    flip = !others_old && !(keep_old && job_waits);
    waiting_next = waiting_r;
    old_next = old_r;
    if (i_visit_valid) begin
      waiting_next[i_visit_gate] = job_waits;
      old_next[i_visit_gate] = keep_old && job_waits;
    end
    if (flip) begin
      old_next = waiting_next;
    end
    // The next visit is of another gate, so its own bits are the registered ones
    allowed_next = flip ? (waiting_r[i_next_gate] || (!others_waiting && !job_waits))
        : old_r[i_next_gate];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      old_r <= '0;
      start_allowed_r <= 1'b1;
    end else begin
      waiting_r <= waiting_next;
      old_r <= old_next;
      start_allowed_r <= allowed_next;
    end
  end

  // SUMS AND COMPARES
  // Worked out from the decoded row and the divider results, because after
  // the visit's muxes they were the unit's longest paths. Each is used only
  // in states where its inputs have few sources, and the boundary stage
  // asserts it there against the visit's result.
  logic                     chg_found;
  logic        [TIME_W-1:0] chg_result;
  logic                     start_found;
  logic        [TIME_W-1:0] start_result;
  logic                     chg_found_r;
  logic        [TIME_W-1:0] chg_result_r;
  logic                     start_found_r;
  logic        [TIME_W-1:0] start_result_r;
  logic                     chg_from_result;
  logic                     start_from_result;
  visit_sums_t              sums;

  // Results are picked a cycle ahead of the visit, so that the sums start
  // from registers. A result that the divider hands over in that cycle is
  // taken from its output.
  always_comb begin
    chg_found = 1'b0;
    chg_result = div_time;
    start_found = 1'b0;
    start_result = div_time;
    for (int r = 0; r < RESULTS; r++) begin
      if (res_valid_r[r] && (res_r[r].gate == i_next_gate) && (res_r[r].epoch == i_epoch)) begin
        if (res_r[r].sync) begin
          start_found  = 1'b1;
          start_result = res_r[r].time_ns;
        end else begin
          chg_found  = 1'b1;
          chg_result = res_r[r].time_ns;
        end
      end
    end
    if (div_take && (div_gate == i_next_gate) && (div_epoch == i_epoch)) begin
      chg_found   = chg_found || !div_sync;
      start_found = start_found || div_sync;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chg_found_r   <= 1'b0;
      start_found_r <= 1'b0;
    end else begin
      chg_found_r   <= chg_found;
      start_found_r <= start_found;
    end
  end

  always_ff @(posedge i_clk) begin
    chg_result_r   <= chg_result;
    start_result_r <= start_result;
  end

  assign chg_from_result   = chg_found_r && (i_state.chg == CHG_DIV);
  assign start_from_result = start_found_r && (i_state.sync == SYNC_DIV);

  always_comb begin
    sums.end_admin = i_state.cycle_start + TIME_W'(i_admin.cycle_time);
    sums.end_oper = i_state.cycle_start + TIME_W'(i_oper.cycle_time);
    sums.sched_admin = taken_view;
    sums.chg_rel = chg_from_result ? chg_result_r - i_state.cycle_start
        : i_state.chg_time - i_state.cycle_start;
    sums.chg_near = chg_from_result ? !not_before(chg_result_r, i_horizon) :
        !not_before(i_state.chg_time, i_horizon);
    sums.start_near = start_from_result ? !not_before(start_result_r, i_horizon) :
        !not_before(i_state.cycle_start, i_horizon);
    if (chg_issued && start_from_result) begin
      sums.start_at_ref = not_before(start_result_r, i_cmd_ref);
    end else if (chg_issued) begin
      sums.start_at_ref = not_before(i_state.cycle_start, i_cmd_ref);
    end else if (start_from_result) begin
      sums.start_at_ref = not_before(start_result_r, i_state.chg_time);
    end else begin
      sums.start_at_ref = not_before(i_state.cycle_start, i_state.chg_time);
    end
    if (chg_requeued) begin
      sums.next_at_ref = i_restart ? not_before(i_state.next_start, i_restart_ref) :
          not_before(i_state.next_start, i_step_ref);
    end else if (chg_issued) begin
      sums.next_at_ref = not_before(i_state.next_start, i_cmd_ref);
    end else begin
      sums.next_at_ref = not_before(i_state.next_start, i_state.chg_time);
    end
  end

  assign o_sums = sums;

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

  a_div_start_idle :
  assert property (@(posedge i_clk) div_start |-> !div_busy);
  a_result_room :
  assert property (@(posedge i_clk) div_valid |-> (res_valid_r != '1));
  a_old_waits :
  assert property (@(posedge i_clk) (old_r & ~waiting_r) == '0);
  // Visits of a waiting gate: a generation ends once each of its gates has
  // started its jobs. Jobs of old gates visited up to DIV_JOB_CYCLES - 1 cycles
  // before a visit block it, and a job that started before the flip blocks
  // the visits within its length.
  localparam int unsigned SPAN_VISITS = (DIV_JOB_CYCLES - 1 + PERIOD - 1) / PERIOD;
  localparam int unsigned COVER_VISITS = (PERIOD >= DIV_JOB_CYCLES) ? 2 * (DIV_JOB_CYCLES - 1) :
      2 * GATES * SPAN_VISITS;
  localparam int unsigned WAIT_VISITS_MAX = 2 * (COVER_VISITS + SPAN_VISITS + 2);

  int unsigned wait_visits[GATES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < GATES; g++) wait_visits[g] <= 0;
    end else if (i_visit_valid) begin
      if (!job_waits || i_sync_req || i_restart) begin
        wait_visits[i_visit_gate] <= 0;
      end else begin
        wait_visits[i_visit_gate] <= wait_visits[i_visit_gate] + 1;
      end
    end
  end

  a_start_allowed :
  assert property (@(posedge i_clk)
    i_visit_valid |-> (start_allowed_r == (old_r[i_visit_gate] || (old_r == '0))));
  a_job_wait_bounded :
  assert property (@(posedge i_clk)
    i_visit_valid |-> (wait_visits[i_visit_gate] <= WAIT_VISITS_MAX));
  // At most one result of each kind per gate, which the early pick relies on
  logic [RESULTS-1:0] same_kind;

  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      same_kind[r] = res_valid_r[r] && (res_r[r].gate == div_gate) && (res_r[r].sync == div_sync);
    end
  end

  a_one_result_each :
  assert property (@(posedge i_clk) div_take |-> (same_kind == '0));
  a_pick_in_visit :
  assert property (@(posedge i_clk) (res_pick != '0) |-> i_visit_valid);
  a_restart_in_visit :
  assert property (@(posedge i_clk) i_restart |-> i_visit_valid);
  a_resync_flushes :
  assert property (@(posedge i_clk)
    (i_visit_valid && (i_sync_req || i_restart)) |-> (o_work.st.force_hold && o_work.st.flush));
  // A late change waits rewound for its take, which ends the hold
  a_late_rewound :
  assert property (@(posedge i_clk) late |-> (o_work.st.chg == CHG_REWOUND));
`endif

endmodule
