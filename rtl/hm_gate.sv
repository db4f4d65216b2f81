// Stream gates: control lists, gate engine, window and the per-frame gate decision.
module hm_gate
  import hm_pkg::*;
#(
    parameter int unsigned GATES = NUM_GATES,
    // The parameter keeps the package constant's name, as the top level uses it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LIST_LEN = hm_pkg::LIST_LEN
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_init_busy,
    input  logic      [INDEX_W-1:0] i_init_idx,
    input  logic                    i_init_done,
    input  op_t                     i_op,
    input  flt_res_t                i_flt,
    input  logic      [ TIME_W-1:0] i_local_ns,
    input  logic                    i_ptp_step,
    input  cmd_t                    i_cmd,
    input  logic                    i_cmd_direct,
    output gate_res_t               o_gate,
    output cmd_rsp_t                o_rsp,
    output ecc_rep_t                o_ecc,
    output logic                    o_evt_latch,
    output logic                    o_evt_change
);
  /* verilator lint_on VARHIDDEN */

  localparam int unsigned GATE_IDX_W = (GATES > 1) ? $clog2(GATES) : 1;
  localparam int unsigned ENTRY_IDX_W = (LIST_LEN > 1) ? $clog2(LIST_LEN) : 1;
  localparam int unsigned LIST_ADDR_W = GATE_IDX_W + ENTRY_IDX_W;
  localparam int unsigned LIST_ROWS = 1 << LIST_ADDR_W;
  localparam int unsigned ENTRY_DATA_W = $bits(gate_entry_t);
  localparam int unsigned ENTRY_W = ENTRY_DATA_W + ecc_code_w(ENTRY_DATA_W);
  localparam int unsigned SLOTS = hm_gate_pkg::WIN_SLOTS;
  localparam int unsigned SLOT_IDX_W = hm_gate_pkg::WIN_SLOT_IDX_W;
  localparam int unsigned STATE_W = 7;

  // INIT
  // Registered here because it fans out to the write port of every RAM.
  logic               init_busy_r;
  logic               init_done_r;
  logic [INDEX_W-1:0] init_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b0;
      init_done_r <= 1'b0;
    end else begin
      init_busy_r <= i_init_busy;
      init_done_r <= i_init_done;
    end
  end

  always_ff @(posedge i_clk) begin
    init_idx_r <= i_init_idx;
  end

  // ENGINE
  logic                       host_wait;
  logic                       host_list_wait;
  logic                       host_taken;
  cmd_rsp_t                   engine_rsp;
  logic     [            1:0] eng_list_re;
  logic     [            1:0] eng_list_we;
  logic     [LIST_ADDR_W-1:0] eng_list_addr  [2];
  logic     [    ENTRY_W-1:0] eng_list_wdata [2];
  logic     [    ENTRY_W-1:0] list_rdata     [2];
  logic                       push;
  logic     [ GATE_IDX_W-1:0] push_gate;
  logic     [     TIME_W-1:0] push_time;
  logic     [    STATE_W-1:0] push_state;
  logic     [    OCTET_W-1:0] push_octet_max;
  logic     [    STATE_W-1:0] push_before;
  logic     [     TIME_W-1:0] fill_time;
  logic     [    STATE_W-1:0] fill_state;
  logic     [    OCTET_W-1:0] fill_octet_max;
  logic     [    STATE_W-1:0] fill_before;
  logic     [ SLOT_IDX_W-1:0] push_slot;
  logic                       push_flush;
  logic     [      GATES-1:0] cfg_bad;
  logic     [      GATES-1:0] win_bad;
  logic     [      GATES-1:0] oper_bank;
  logic     [      GATES-1:0] admin_locked;
  logic     [      GATES-1:0] inv_rx_latched;
  logic     [      GATES-1:0] octets_latched;
  ecc_rep_t                   engine_ecc;

  hm_gate_engine #(
      .GATES   (GATES),
      .LIST_LEN(LIST_LEN)
  ) u_engine (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_busy     (init_busy_r),
      .i_init_idx      (init_idx_r),
      .i_init_done     (init_done_r),
      .i_local_ns      (i_local_ns),
      .i_ptp_step      (i_ptp_step),
      .i_host_wait     (host_wait),
      .i_host_list_wait(host_list_wait),
      .i_cmd           (i_cmd),
      .i_cmd_direct    (i_cmd_direct),
      .o_host_taken    (host_taken),
      .o_host_rsp      (engine_rsp),
      .i_inv_rx_latched(inv_rx_latched),
      .i_octets_latched(octets_latched),
      .o_list_re       (eng_list_re),
      .o_list_we       (eng_list_we),
      .o_list_addr     (eng_list_addr),
      .o_list_wdata    (eng_list_wdata),
      .i_list_rdata    (list_rdata),
      .o_push          (push),
      .o_push_flush    (push_flush),
      .o_push_gate     (push_gate),
      .o_push_time     (push_time),
      .o_push_state    (push_state),
      .o_push_octet_max(push_octet_max),
      .o_push_before   (push_before),
      .o_fill_time     (fill_time),
      .o_fill_state    (fill_state),
      .o_fill_octet_max(fill_octet_max),
      .o_fill_before   (fill_before),
      .o_oper_bank     (oper_bank),
      .o_admin_locked  (admin_locked),
      .o_cfg_bad       (cfg_bad),
      .i_win_bad       (win_bad),
      .o_ecc           (engine_ecc),
      .o_evt_change    (o_evt_change)
  );

  // HOST
  logic     [            1:0] host_list_re;
  logic     [            1:0] host_list_we;
  logic     [LIST_ADDR_W-1:0] host_list_addr;
  logic     [    ENTRY_W-1:0] host_list_wdata;
  cmd_rsp_t                   host_rsp;
  ecc_evt_t                   host_ecc;

  hm_gate_host #(
      .GATES   (GATES),
      .LIST_LEN(LIST_LEN)
  ) u_host (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd         (i_cmd),
      .i_cmd_direct  (i_cmd_direct),
      .o_engine_wait (host_wait),
      .o_list_wait   (host_list_wait),
      .i_engine_taken(host_taken),
      .i_engine_rsp  (engine_rsp),
      .i_engine_busy (eng_list_re | eng_list_we | {2{init_busy_r}}),
      .i_oper_bank   (oper_bank),
      .i_admin_locked(admin_locked),
      .o_list_re     (host_list_re),
      .o_list_we     (host_list_we),
      .o_list_addr   (host_list_addr),
      .o_list_wdata  (host_list_wdata),
      .i_list_rdata  (list_rdata),
      .o_rsp         (host_rsp),
      .o_ecc         (host_ecc)
  );

  // LIST SCRUB
  logic     [            1:0] bank_busy;
  logic     [            1:0] bank_write;
  logic     [LIST_ADDR_W-1:0] bank_write_addr[2];
  logic     [            1:0] scrub_re;
  logic     [            1:0] scrub_we;
  logic     [LIST_ADDR_W-1:0] scrub_addr;
  logic     [    ENTRY_W-1:0] scrub_wdata;
  ecc_evt_t                   scrub_ecc;
  ecc_evt_t                   host_side_ecc;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_busy[b] = init_busy_r || eng_list_re[b] || eng_list_we[b] || host_list_re[b]
          || host_list_we[b];
      bank_write[b] = eng_list_we[b] || host_list_we[b];
      bank_write_addr[b] = eng_list_we[b] ? eng_list_addr[b] : host_list_addr;
    end
  end

  hm_gate_scrub #(
      .GATES   (GATES),
      .LIST_LEN(LIST_LEN)
  ) u_scrub (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (init_done_r),
      .i_busy      (bank_busy),
      .i_write     (bank_write),
      .i_write_addr(bank_write_addr),
      .i_oper_bank (oper_bank),
      .i_evt_busy  (host_ecc.corr || host_ecc.uncorr),
      .o_re        (scrub_re),
      .o_we        (scrub_we),
      .o_addr      (scrub_addr),
      .o_wdata     (scrub_wdata),
      .i_rdata     (list_rdata),
      .o_ecc       (scrub_ecc)
  );

  // The scrubber holds its event while the host reports one
  assign host_side_ecc = host_ecc | scrub_ecc;

  // LIST BANKS
  // Which bank is operational is a per-gate flag; a switch-over flips it.
  // The scrubber takes a bank only in a cycle nobody else uses it.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                   re;
    logic                   we;
    logic [LIST_ADDR_W-1:0] addr;
    logic [    ENTRY_W-1:0] wdata;

    // An all-zero row has an all-zero code, so init writes plain zeros.
    always_comb begin
      if (init_busy_r) begin
        re = 1'b0;
        we = 32'(init_idx_r) < LIST_ROWS;
        addr = LIST_ADDR_W'(init_idx_r);
        wdata = '0;
      end else if (eng_list_re[b] || eng_list_we[b]) begin
        re = eng_list_re[b];
        we = eng_list_we[b];
        addr = eng_list_addr[b];
        wdata = eng_list_wdata[b];
      end else if (host_list_re[b] || host_list_we[b]) begin
        re = host_list_re[b];
        we = host_list_we[b];
        addr = host_list_addr;
        wdata = host_list_wdata;
      end else begin
        re = scrub_re[b];
        we = scrub_we[b];
        addr = scrub_addr;
        wdata = scrub_wdata;
      end
    end

    hm_ram_1p #(
        .DEPTH(LIST_ROWS),
        .WIDTH(ENTRY_W)
    ) u_list_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (re),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .i_wmask('1),
        .o_rdata(list_rdata[b])
    );
  end

  // WINDOW
  logic                      win_read;
  logic     [GATE_IDX_W-1:0] win_gate;
  logic     [    TIME_W-1:0] win_time       [SLOTS];
  logic     [   STATE_W-1:0] win_state      [SLOTS];
  logic     [   OCTET_W-1:0] win_octet_max  [SLOTS];
  logic     [   STATE_W-1:0] win_before     [SLOTS];
  logic     [SLOT_IDX_W-1:0] win_oldest;
  logic                      win_corr;
  logic                      win_uncorr;
  logic                      win_scrub;
  logic     [GATE_IDX_W-1:0] win_scrub_gate;
  logic     [SLOT_IDX_W-1:0] win_scrub_slot;
  ecc_rep_t                  window_ecc;

  hm_gate_window #(
      .GATES(GATES)
  ) u_window (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_busy     (init_busy_r),
      .i_init_idx      (init_idx_r),
      .i_push          (push),
      .i_push_flush    (push_flush),
      .i_push_gate     (push_gate),
      .i_push_time     (push_time),
      .i_push_state    (push_state),
      .i_push_octet_max(push_octet_max),
      .i_push_before   (push_before),
      .i_fill_time     (fill_time),
      .i_fill_state    (fill_state),
      .i_fill_octet_max(fill_octet_max),
      .i_fill_before   (fill_before),
      .o_push_slot     (push_slot),
      .i_read          (win_read),
      .i_read_gate     (win_gate),
      .o_time          (win_time),
      .o_state         (win_state),
      .o_octet_max     (win_octet_max),
      .o_before        (win_before),
      .o_oldest        (win_oldest),
      .o_corr          (win_corr),
      .o_uncorr        (win_uncorr),
      .i_scrub         (win_scrub),
      .i_scrub_gate    (win_scrub_gate),
      .i_scrub_slot    (win_scrub_slot),
      .o_ecc           (window_ecc),
      .o_bad           (win_bad)
  );

  // DECISION
  cmd_rsp_t clear_rsp;
  ecc_rep_t decide_ecc;

  hm_gate_decide #(
      .GATES(GATES)
  ) u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_busy     (init_busy_r),
      .i_init_idx      (init_idx_r),
      .i_op            (i_op),
      .i_flt           (i_flt),
      .i_cmd           (i_cmd),
      .o_win_read      (win_read),
      .o_win_gate      (win_gate),
      .i_win_time      (win_time),
      .i_win_state     (win_state),
      .i_win_octet_max (win_octet_max),
      .i_win_before    (win_before),
      .i_win_oldest    (win_oldest),
      .i_win_corr      (win_corr),
      .i_win_uncorr    (win_uncorr),
      .o_win_scrub     (win_scrub),
      .o_win_scrub_gate(win_scrub_gate),
      .o_win_scrub_slot(win_scrub_slot),
      .i_push          (push),
      .i_push_gate     (push_gate),
      .i_push_slot     (push_slot),
      .i_push_flush    (push_flush),
      .i_cfg_bad       (cfg_bad),
      .o_gate          (o_gate),
      .o_rsp           (clear_rsp),
      .o_ecc           (decide_ecc),
      .o_evt_latch     (o_evt_latch),
      .o_inv_rx_latched(inv_rx_latched),
      .o_octets_latched(octets_latched)
  );

  // RESPONSES AND ECC EVENTS
  ecc_rep_t side_ecc;
  ecc_rep_t pipe_ecc;

  assign o_rsp = host_rsp | clear_rsp;

  hm_ecc_join u_ecc_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(engine_ecc),
      .i_evt_b(ecc_rep_of(host_side_ecc)),
      .o_evt  (side_ecc)
  );

  hm_ecc_join u_ecc_pipe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(decide_ecc),
      .i_evt_b(window_ecc),
      .o_evt  (pipe_ecc)
  );

  hm_ecc_join u_ecc_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(pipe_ecc),
      .i_evt_b(side_ecc),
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

  // Window boundaries ahead of the local time, kept beside the RAM. A step
  // marks every slot stale, because a backward step leaves old boundaries
  // ahead of the new local time. A flush fills the row with copies of one
  // boundary, which counts once, and may push a later one into the newest
  // slot. At most six ahead leaves four behind.
  localparam int unsigned AHEAD_MAX = 6;

  logic        [    TIME_W-1:0] shadow_time_r[GATES] [SLOTS];
  logic        [     SLOTS-1:0] shadow_live_r[GATES];
  logic        [GATE_IDX_W-1:0] last_gate_r;
  logic        [SLOT_IDX_W-1:0] fill_slot;  // the copy of the fill that counts
  int unsigned                  ahead_count;
  logic        [    TIME_W-1:0] ahead_diff;

  assign fill_slot = (push_slot == '0) ? SLOT_IDX_W'(SLOTS - 1) : push_slot - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < GATES; g++) begin
        shadow_live_r[g] <= '0;
        for (int s = 0; s < SLOTS; s++) begin
          shadow_time_r[g][s] <= '0;
        end
      end
      last_gate_r <= '0;
    end else begin
      if (i_ptp_step) begin
        for (int g = 0; g < GATES; g++) begin
          shadow_live_r[g] <= '0;
        end
      end
      if (push) begin
        shadow_time_r[push_gate][push_slot] <= push_time;
        shadow_live_r[push_gate][push_slot] <= 1'b1;
        last_gate_r <= push_gate;
      end
      if (push && push_flush) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (SLOT_IDX_W'(s) != push_slot) begin
            shadow_time_r[push_gate][s] <= fill_time;
          end
        end
        shadow_live_r[push_gate] <= (SLOTS'(1) << push_slot)
            | ((fill_time != push_time) ? (SLOTS'(1) << fill_slot) : '0);
      end
    end
  end

  always_comb begin
    ahead_count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      ahead_diff = shadow_time_r[last_gate_r][s] - i_local_ns;
      if (shadow_live_r[last_gate_r][s] && !ahead_diff[TIME_W-1] && (ahead_diff != '0)) begin
        ahead_count++;
      end
    end
  end

  initial begin
    assert ((1 << ENTRY_IDX_W) == LIST_LEN)
    else $error("hm_gate: LIST_LEN must be a power of two");
  end

  a_at_most_six_ahead :
  assert property (@(posedge i_clk) push |=> (ahead_count <= AHEAD_MAX));
  a_one_response :
  assert property (@(posedge i_clk) !(host_rsp.valid && clear_rsp.valid));
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
  a_bank_single_access :
  assert property (@(posedge i_clk)
    ((host_list_re | host_list_we) & (eng_list_re | eng_list_we)) == 2'b00);
`endif

endmodule
