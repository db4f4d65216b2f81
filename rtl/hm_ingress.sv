// Port FIFOs, dispatch arbiter and timestamp checks of the ingress.
module hm_ingress
  import hm_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_next_n,
    input logic i_init_done,

    // Descriptors
    input  logic  [NUM_PORTS-1:0] i_desc_valid,
    output logic  [NUM_PORTS-1:0] o_desc_ready,
    input  desc_t                 i_desc      [NUM_PORTS],

    // Local PTP time
    input logic [PTP_SEC_W-1:0] i_ptp_sec,
    input logic [ PTP_NS_W-1:0] i_ptp_ns,
    input logic                 i_ptp_step,

    // Other requesters
    input  logic               i_host_req,
    output logic               o_host_gnt,
    input  logic               i_sweep_req,
    input  logic [INDEX_W-1:0] i_sweep_index,
    output logic               o_sweep_gnt,
    input  logic               i_scrub_req,
    input  logic [INDEX_W-1:0] i_scrub_index,
    output logic               o_scrub_gnt,

    // Stage 0
    output logic                   o_disp_valid,
    output logic     [ PORT_W-1:0] o_disp_port,
    output logic                   o_disp_op_valid,
    output op_kind_e               o_disp_op_kind,
    output logic     [INDEX_W-1:0] o_disp_op_index,
    output op_kind_e               o_key_kind,
    output desc_t                  o_key_desc,

    // Stage 2
    output op_t               o_op,
    output logic [TIME_W-1:0] o_local_ns,
    output logic              o_ptp_step,
    output logic [TIME_W-1:0] o_env_jump,
    output logic              o_env_window,
    output logic              o_evt_malformed,
    output logic              o_evt_range
);

  localparam int unsigned DESC_W = $bits(desc_t);
  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  localparam int unsigned NS_DIFF_W = PTP_NS_W + 1;
  localparam logic signed [NS_DIFF_W-1:0] BEHIND = NS_DIFF_W'(1) << RANGE_BEHIND_LOG2;
  localparam logic signed [NS_DIFF_W-1:0] AHEAD = NS_DIFF_W'(1) << RANGE_AHEAD_LOG2;
  localparam logic signed [NS_DIFF_W-1:0] SEC_NS = NS_DIFF_W'(NS_PER_SEC);
  // A descriptor can be this far behind the local time, so its timestamp may
  // lie before a step for this long after the strobe
  localparam int unsigned STEP_WINDOW_LOG2 = RANGE_BEHIND_LOG2;

  // End of initialization, registered
  logic                        init_done_r;

  // Arbitration
  logic        [NUM_PORTS-1:0] fifo_nonempty;
  logic        [   DESC_W-1:0] fifo_head          [NUM_PORTS];
  logic        [  NUM_REQ-1:0] req;
  logic        [  NUM_REQ-1:0] gnt;
  logic                        gnt_valid;
  logic        [    REQ_W-1:0] gnt_idx;
  logic                        gnt_port;
  logic        [   DESC_W-1:0] gnt_desc;
  op_kind_e                    gnt_kind;
  logic        [  INDEX_W-1:0] gnt_index;

  // Registered PTP inputs
  logic        [PTP_SEC_W-1:0] ptp_sec_r;
  logic        [ PTP_NS_W-1:0] ptp_ns_r;
  logic                        ptp_step_r;

  // Stage 0
  logic                        s0_valid_r;
  logic                        s0_disp_r;
  logic                        s0_op_r;
  op_kind_e                    s0_kind_r;
  logic        [   PORT_W-1:0] s0_port_r;
  logic        [  INDEX_W-1:0] s0_index_r;
  desc_t                       s0_desc_r;
  logic                        s0_is_desc;
  logic                        s0_malformed;
  logic        [PTP_SEC_W-1:0] op_sec;
  logic        [ PTP_NS_W-1:0] op_ns;

  // Stage 1
  logic                        s1_valid_r;
  op_kind_e                    s1_kind_r;
  logic        [   PORT_W-1:0] s1_port_r;
  logic        [  INDEX_W-1:0] s1_index_r;
  logic        [    LEN_W-1:0] s1_length_r;
  logic        [          2:0] s1_pcp_r;
  logic                        s1_dei_r;
  logic                        s1_seq_valid_r;
  logic        [SEQ_NUM_W-1:0] s1_seq_num_r;
  logic                        s1_malformed_r;
  logic                        s1_sec_same_r;
  logic                        s1_sec_ahead_r;
  logic                        s1_sec_behind_r;
  logic signed [NS_DIFF_W-1:0] s1_ns_diff_r;
  logic                        s1_step_r;
  logic                        s1_in_range;

  // Stage 2
  logic                        s2_valid_r;
  op_kind_e                    s2_kind_r;
  logic        [   PORT_W-1:0] s2_port_r;
  logic        [  INDEX_W-1:0] s2_index_r;
  logic        [    LEN_W-1:0] s2_length_r;
  logic        [          2:0] s2_pcp_r;
  logic                        s2_dei_r;
  logic                        s2_seq_valid_r;
  logic        [SEQ_NUM_W-1:0] s2_seq_num_r;
  logic                        s2_malformed_r;
  logic                        s2_in_range_r;
  logic                        s2_step_r;
  logic                        s2_evt_malformed_r;
  logic                        s2_evt_range_r;
  logic        [   TIME_W-1:0] op_time;
  logic        [   TIME_W-1:0] local_time;
  logic        [   TIME_W-1:0] local_next;

  // Envelope timeline
  logic        [   TIME_W-1:0] jump_r;
  logic        [   TIME_W-1:0] jump_nxt;
  logic        [   TIME_W-1:0] step_local_r;
  logic        [   TIME_W-1:0] since_step;
  logic                        step_seen_r;
  logic                        window_r;
  logic                        window_nxt;

  // INIT
  // The end of initialization enters the unit in a register, and only that
  // copy enables the FIFOs and the arbiter, so the input reaches no logic.
  // Ready thus first rises two cycles after i_init_done does.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_init_done;
    end
  end

  // PORT FIFOS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    hm_ingress_fifo #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH(DESC_W)
    ) u_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rst_next_n(i_rst_next_n),
        .i_en        (init_done_r),
        .i_valid     (i_desc_valid[p]),
        .o_ready     (o_desc_ready[p]),
        .i_data      (i_desc[p]),
        .o_nonempty  (fifo_nonempty[p]),
        .o_head      (fifo_head[p]),
        .i_pop       (gnt[p])
    );
  end

  // ARBITER
  always_comb begin
    req = '0;
    req[NUM_PORTS-1:0] = fifo_nonempty;
    req[REQ_HOST] = i_host_req;
    req[REQ_SWEEP] = i_sweep_req;
    req[REQ_SCRUB] = i_scrub_req;
  end

  hm_arbiter u_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (init_done_r),
      .i_req      (req),
      .o_gnt      (gnt),
      .o_gnt_valid(gnt_valid),
      .o_gnt_idx  (gnt_idx)
  );

  assign o_host_gnt = gnt[REQ_HOST];
  assign o_sweep_gnt = gnt[REQ_SWEEP];
  assign o_scrub_gnt = gnt[REQ_SCRUB];
  assign gnt_port = |gnt[NUM_PORTS-1:0];

  // One-hot select of the granted FIFO head
  always_comb begin
    gnt_desc = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      gnt_desc = gnt_desc | (gnt[p] ? fifo_head[p] : '0);
    end
  end

  always_comb begin
    gnt_kind = OP_DESC;
    if (gnt[REQ_HOST]) begin
      gnt_kind = OP_HOST;
    end else if (gnt[REQ_SWEEP]) begin
      gnt_kind = OP_SWEEP;
    end else if (gnt[REQ_SCRUB]) begin
      gnt_kind = OP_SCRUB;
    end
  end

  assign gnt_index = gnt[REQ_SWEEP] ? i_sweep_index : gnt[REQ_SCRUB] ? i_scrub_index : '0;

  // PTP INPUTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptp_step_r <= 1'b0;
    end else begin
      ptp_step_r <= i_ptp_step;
    end
  end

  always_ff @(posedge i_clk) begin
    ptp_sec_r <= i_ptp_sec;
    ptp_ns_r  <= i_ptp_ns;
  end

  // STAGE 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      s0_disp_r  <= 1'b0;
      s0_op_r    <= 1'b0;
      s0_kind_r  <= OP_DESC;
      s0_port_r  <= '0;
    end else begin
      s0_valid_r <= gnt_valid;
      s0_disp_r  <= gnt_port;
      s0_op_r    <= gnt_valid && !gnt_port;
      s0_kind_r  <= gnt_kind;
      s0_port_r  <= gnt_port ? PORT_W'(gnt_idx) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_index_r <= gnt_index;
    if (gnt_port) begin
      s0_desc_r <= desc_t'(gnt_desc);
    end
  end

  assign o_disp_valid = s0_disp_r;
  assign o_disp_port = s0_port_r;
  assign o_disp_op_valid = s0_op_r;
  assign o_disp_op_kind = s0_kind_r;
  assign o_disp_op_index = s0_index_r;
  assign o_key_kind = s0_kind_r;
  assign o_key_desc = s0_desc_r;

  // STAGE 1
  assign s0_is_desc = (s0_kind_r == OP_DESC);
  assign op_sec = s0_is_desc ? s0_desc_r.ts_sec : ptp_sec_r;
  assign op_ns = s0_is_desc ? s0_desc_r.ts_ns : ptp_ns_r;

  // Op time, lagged for host, sweep and scrub
  hm_linearize u_lin_op (
      .i_clk      (i_clk),
      .i_sec      (op_sec),
      .i_ns       (op_ns),
      .i_lag      (!s0_is_desc),
      .o_time     (op_time),
      // Only the local time is needed a cycle early
      /* verilator lint_off PINCONNECTEMPTY */
      .o_time_next()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Local time
  hm_linearize u_lin_local (
      .i_clk      (i_clk),
      .i_sec      (ptp_sec_r),
      .i_ns       (ptp_ns_r),
      .i_lag      (1'b0),
      .o_time     (local_time),
      .o_time_next(local_next)
  );

  // Malformed and second tests
  assign s0_malformed = (s0_desc_r.port != s0_port_r)
                     || (s0_desc_r.ts_ns >= NS_PER_SEC)
                     || (s0_desc_r.ts_sec[PTP_SEC_W-1:SEC_LIMIT_W] != '0)
                     || (s0_desc_r.length == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_step_r  <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
      s1_step_r  <= ptp_step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_kind_r <= s0_kind_r;
    s1_port_r <= s0_port_r;
    s1_index_r <= s0_index_r;
    s1_length_r <= s0_is_desc ? s0_desc_r.length : '0;
    s1_pcp_r <= s0_is_desc ? s0_desc_r.pcp : '0;
    s1_dei_r <= s0_is_desc && s0_desc_r.dei;
    s1_seq_valid_r <= s0_is_desc && s0_desc_r.seq_valid;
    s1_seq_num_r <= s0_is_desc ? s0_desc_r.seq_num : '0;
    s1_malformed_r <= s0_is_desc && s0_malformed;
    s1_sec_same_r <= (s0_desc_r.ts_sec == ptp_sec_r);
    s1_sec_ahead_r <= (s0_desc_r.ts_sec == ptp_sec_r + 1'b1);
    s1_sec_behind_r <= (s0_desc_r.ts_sec + 1'b1 == ptp_sec_r);
    s1_ns_diff_r <= $signed({1'b0, s0_desc_r.ts_ns}) - $signed({1'b0, ptp_ns_r});
  end

  // STAGE 2
  // The nanosecond difference is under one second in magnitude, so only a
  // second difference of -1, 0 or 1 can land in the window.
  always_comb begin
    s1_in_range = 1'b1;
    if (s1_kind_r == OP_DESC && !s1_malformed_r) begin
      s1_in_range = (s1_sec_same_r && (s1_ns_diff_r >= -BEHIND) && (s1_ns_diff_r <= AHEAD))
                 || (s1_sec_ahead_r && (s1_ns_diff_r <= AHEAD - SEC_NS))
                 || (s1_sec_behind_r && (s1_ns_diff_r >= SEC_NS - BEHIND));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_step_r <= 1'b0;
      s2_evt_malformed_r <= 1'b0;
      s2_evt_range_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_step_r <= s1_step_r;
      s2_evt_malformed_r <= s1_valid_r && (s1_kind_r == OP_DESC) && s1_malformed_r;
      s2_evt_range_r <= s1_valid_r && (s1_kind_r == OP_DESC) && !s1_in_range;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_kind_r <= s1_kind_r;
    s2_port_r <= s1_port_r;
    s2_index_r <= s1_index_r;
    s2_length_r <= s1_length_r;
    s2_pcp_r <= s1_pcp_r;
    s2_dei_r <= s1_dei_r;
    s2_seq_valid_r <= s1_seq_valid_r;
    s2_seq_num_r <= s1_seq_num_r;
    s2_malformed_r <= s1_malformed_r;
    s2_in_range_r <= s1_in_range;
  end

  // ENVELOPE TIMELINE
  // Both registers are loaded one stage early from the local time of the
  // next op, so that they leave the unit aligned with the op. Between two
  // strobes the jump sum holds, so the envelope time since the last strobe
  // equals the local time since it.
  assign jump_nxt = s1_step_r ? jump_r + local_next - local_time : jump_r;
  assign since_step = local_next - step_local_r;
  assign window_nxt = s1_step_r || (step_seen_r && (since_step < (TIME_W'(1) << STEP_WINDOW_LOG2)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_r <= '0;
      step_seen_r <= 1'b0;
      window_r <= 1'b0;
    end else begin
      jump_r <= jump_nxt;
      step_seen_r <= step_seen_r || s1_step_r;
      window_r <= window_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_step_r) begin
      step_local_r <= local_next;
    end
  end

  // OUTPUTS
  always_comb begin
    o_op.valid = s2_valid_r;
    o_op.kind = s2_kind_r;
    o_op.port = s2_port_r;
    o_op.time_ns = op_time;
    o_op.local_ns = local_time;
    o_op.in_range = s2_in_range_r;
    o_op.malformed = s2_malformed_r;
    o_op.length = s2_length_r;
    o_op.pcp = s2_pcp_r;
    o_op.dei = s2_dei_r;
    o_op.seq_valid = s2_seq_valid_r;
    o_op.seq_num = s2_seq_num_r;
    o_op.index = s2_index_r;
  end

  assign o_local_ns = local_time;
  assign o_ptp_step = s2_step_r;
  assign o_env_jump = jump_r;
  assign o_env_window = window_r;
  assign o_evt_malformed = s2_evt_malformed_r;
  assign o_evt_range = s2_evt_range_r;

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

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assume
    // The port holds a descriptor until it is taken. This is written with
    // explicit registers because Verilator 5.052 samples $stable in a |=>
    // consequent a cycle early.
    logic [DESC_W-1:0] desc_bits;
    logic [DESC_W-1:0] desc_prev_r;
    logic              held_r;
    assign desc_bits = i_desc[p];
    always_ff @(posedge i_clk) begin
      desc_prev_r <= desc_bits;
      held_r <= i_desc_valid[p] && !o_desc_ready[p];
    end
    m_valid_held :
    assume property (@(posedge i_clk) held_r |-> i_desc_valid[p]);
    m_desc_stable :
    assume property (@(posedge i_clk)
      held_r |-> (desc_bits == desc_prev_r));
  end

  a_one_grant :
  assert property (@(posedge i_clk) $onehot0(gnt));
  a_no_ready_before_init :
  assert property (@(posedge i_clk) !i_init_done |-> (o_desc_ready == '0));
  a_no_op_before_init :
  assert property (@(posedge i_clk) !i_init_done |-> !gnt_valid);
  a_host_gnt_requested :
  assert property (@(posedge i_clk) o_host_gnt |-> i_host_req);
  a_sweep_gnt_requested :
  assert property (@(posedge i_clk) o_sweep_gnt |-> i_sweep_req);
  a_scrub_gnt_requested :
  assert property (@(posedge i_clk) o_scrub_gnt |-> i_scrub_req);
  a_pop_nonempty :
  assert property (@(posedge i_clk)
    (gnt[NUM_PORTS-1:0] & ~fifo_nonempty) == '0);
  a_disp_op_kind :
  assert property (@(posedge i_clk)
    s0_op_r == (s0_valid_r && s0_kind_r != OP_DESC));
  // A check of the reset itself, never disabled
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_next_n |=> (o_desc_ready == '0));
  a_disp_is_op :
  assert property (@(posedge i_clk)
    s0_disp_r |-> (s0_valid_r && s0_kind_r == OP_DESC));
  a_disp_exclusive :
  assert property (@(posedge i_clk) !(o_disp_valid && o_disp_op_valid));
  a_events_with_op :
  assert property (@(posedge i_clk)
    (o_evt_malformed || o_evt_range) |-> (o_op.valid && o_op.kind == OP_DESC));
  a_events_exclusive :
  assert property (@(posedge i_clk) !(o_evt_malformed && o_evt_range));

  // Envelope timeline, checked on the envelope time itself
  logic [TIME_W-1:0] env_time;
  logic [TIME_W-1:0] env_time_prev_r;
  logic [TIME_W-1:0] env_jump_prev_r;
  logic [TIME_W-1:0] env_step_time_r;
  logic              env_step_seen_r;

  assign env_time = o_local_ns - o_env_jump;

  always_ff @(posedge i_clk) begin
    env_time_prev_r <= env_time;
    env_jump_prev_r <= o_env_jump;
    if (o_ptp_step) begin
      env_step_time_r <= env_time;
    end
    if (!i_rst_n) begin
      env_step_seen_r <= 1'b0;
    end else if (o_ptp_step) begin
      env_step_seen_r <= 1'b1;
    end
  end

  a_env_jump_zero :
  assert property (@(posedge i_clk) !(env_step_seen_r || o_ptp_step) |-> (o_env_jump == '0));
  a_env_jump_held :
  assert property (@(posedge i_clk) !o_ptp_step |-> (o_env_jump == env_jump_prev_r));
  a_env_time_still :
  assert property (@(posedge i_clk) o_ptp_step |-> (env_time == env_time_prev_r));
  a_env_window_opens :
  assert property (@(posedge i_clk) o_ptp_step |-> o_env_window);
  a_env_window_closed :
  assert property (@(posedge i_clk) !(env_step_seen_r || o_ptp_step) |-> !o_env_window);
  a_env_window_span :
  assert property (@(posedge i_clk)
    (env_step_seen_r && !o_ptp_step)
    |-> (o_env_window == ((env_time - env_step_time_r) < (TIME_W'(1) << STEP_WINDOW_LOG2))));
  c_env_window_closes :
  cover property (@(posedge i_clk) env_step_seen_r && !o_env_window);
`endif

endmodule
