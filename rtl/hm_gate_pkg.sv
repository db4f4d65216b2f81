// Types and helpers shared by the stages of the gate engine.
package hm_gate_pkg;
  import hm_pkg::*;

  // VISIT STAGES
  localparam int unsigned V_DEC = 3;  // state and configuration decoded
  localparam int unsigned V_SUM = 4;  // sums and compares, then the cycle end
  localparam int unsigned V_ACT = 5;  // cycle end known, boundary chosen, list read
  localparam int unsigned V_LIST = 8;  // list entry decoded
  localparam int unsigned V_WB = 9;  // write-back

  localparam int unsigned SLOT_STATE_W = 7;  // latch enables, gate state, IPV
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned MIN_PERIOD = 16;  // engine round of a few gates
  localparam int unsigned DIV_JOB_CYCLES = TIME_W / 2 + 5;  // divider start to its next start

  // WINDOW RING
  localparam int unsigned WIN_SLOTS = 10;
  localparam int unsigned WIN_SLOT_IDX_W = 4;
  localparam int unsigned CLOCK_PS = 10_417;  // 96 MHz, rounded up

  typedef enum logic [2:0] {
    CHG_NONE,
    CHG_REQ,  // reference time held, waiting for the divider
    CHG_DIV,
    CHG_KNOWN,  // ConfigChangeTime held
    CHG_TAKEN,  // in the window, switch-over not yet reached
    CHG_REWOUND  // taken, then put ahead again by a backward step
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

  // Entry indexes are sized for the full list, so that one state row fits
  // every build of the unit
  typedef struct packed {
    chg_e                    chg;
    logic [TIME_W-1:0]       chg_time;
    sync_e                   sync;
    logic                    force_hold;
    logic                    flush;         // the hold rewrites every window slot
    logic                    copying;
    logic [TIME_W-1:0]       cycle_start;
    logic [TIME_W-1:0]       next_start;    // start of entry idx
    logic [LIST_IDX_W:0]     idx;
    logic [SLOT_STATE_W-1:0] cur;           // state after the last boundary appended
    logic [TIME_W-1:0]       w1;            // last three boundaries appended
    logic [TIME_W-1:0]       w2;
    logic [TIME_W-1:0]       w3;
    logic [LIST_IDX_W:0]     copy_idx;
    logic                    copy_full;
    logic                    copy_yielded;  // left its last access to the host
    gate_entry_t             copy_buf;      // entry 0 of a pending change until the copy-back
  } eng_state_t;

  // Visit data once decoded
  typedef struct packed {
    eng_state_t         st;
    gate_cfg_t          admin;
    gate_cfg_t          oper;
    logic               oper_valid;   // schedule runs on oper (completed or taken)
    logic               bank;
    logic               sync_taken;
    logic [EPOCH_W-1:0] epoch;
    logic               flip_done;    // switch-over time reached
    logic               chg_late;     // rewound change already due, completes at its take
    logic               admin_write;
    gate_cfg_t          admin_new;
    cmd_rsp_t           rsp;
  } work_t;

  // Sums and compares of a visit, worked out from the decoded row and the
  // divider results instead of the visit's result
  typedef struct packed {
    logic [TIME_W-1:0] end_admin;     // CycleStart plus each cycle time
    logic [TIME_W-1:0] end_oper;
    logic              sched_admin;   // the schedule runs on the admin row
    logic [TIME_W-1:0] chg_rel;       // ConfigChangeTime less CycleStart
    logic              chg_near;      // ConfigChangeTime before the horizon
    logic              start_near;    // CycleStart before the horizon
    logic              start_at_ref;  // CycleStart at or after ConfigChangeTime
    logic              next_at_ref;   // next entry start at or after ConfigChangeTime
  } visit_sums_t;

  // Cycles of one engine round, which visits every gate once
  function automatic int unsigned visit_period(int unsigned gates);
    return (gates > MIN_PERIOD) ? gates : MIN_PERIOD;
  endfunction

  function automatic logic not_before(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return !diff[TIME_W-1];
  endfunction

  function automatic logic [WIN_SLOT_IDX_W-1:0] slot_after(logic [WIN_SLOT_IDX_W-1:0] slot);
    return (32'(slot) == WIN_SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  // State pushed into the window
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_STATE_W-1:0] slot_state(gate_cfg_t cfg, logic state,
                                                         logic ipv_valid, logic [2:0] ipv);
    // Only the latch enables of the configuration are taken
    return {cfg.inv_rx_en, cfg.octets_en, state, ipv_valid, ipv};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SLOT_STATE_W-1:0] hold_of(gate_cfg_t cfg);
    return slot_state(cfg, cfg.admin_state, cfg.admin_ipv_valid, cfg.admin_ipv);
  endfunction

  // A completed change leaves pending, and its list is copied back from entry 0
  function automatic eng_state_t completed(eng_state_t st);
    eng_state_t done;
    done = st;
    done.chg = CHG_NONE;
    done.copying = 1'b1;
    done.copy_idx = '0;
    done.copy_full = 1'b0;
    done.copy_yielded = 1'b0;
    return done;
  endfunction

endpackage
