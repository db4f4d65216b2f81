// Formal wrapper of the ingress with tagged descriptors on every port.
`include "fv_common.svh"

module fv_hm_ingress
  import hm_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 2,
    parameter int unsigned INIT_ROWS  = 3
) (
    input logic                 i_clk,
    input logic                 i_rst_next_n,
    input logic [NUM_PORTS-1:0] i_desc_valid,
    input logic                 i_host_req,
    input logic                 i_sweep_req,
    input logic                 i_scrub_req
);

  // Tags count modulo 8, more than a FIFO and the dispatch register hold
  localparam int unsigned TAG_W = 3;
  localparam int unsigned WAIT_LIMIT = CAL_SLOTS;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam int unsigned NUM_OTHER = NUM_REQ - NUM_PORTS;

  // The unit reset is the early reset one cycle later, as in the block
  logic                     rst_n_r = 1'b0;

  // DUT SIGNALS
  logic                     init_busy;
  logic                     init_done;
  logic     [  INDEX_W-1:0] init_idx;
  logic     [NUM_PORTS-1:0] desc_ready;
  desc_t                    desc           [NUM_PORTS];
  logic                     host_gnt;
  logic                     sweep_gnt;
  logic                     scrub_gnt;
  logic                     disp_valid;
  logic     [   PORT_W-1:0] disp_port;
  op_kind_e                 key_kind;
  desc_t                    key_desc;

  // SCOREBOARD
  logic     [    TAG_W-1:0] accepted_r     [NUM_PORTS];
  logic     [    TAG_W-1:0] dispatched_r   [NUM_PORTS];
  logic     [    TAG_W-1:0] pending        [NUM_PORTS];
  logic     [NUM_PORTS-1:0] disp_hit;
  logic     [    TAG_W-1:0] key_tag;
  logic     [   WAIT_W-1:0] port_wait_r    [NUM_PORTS];
  logic     [NUM_OTHER-1:0] other_req;
  logic     [NUM_OTHER-1:0] other_gnt;
  logic     [NUM_OTHER-1:0] other_gnt_r;
  logic     [   WAIT_W-1:0] other_wait_r   [NUM_OTHER];

  // The unit registers init_done, and that copy enables its arbiter and its
  // FIFOs, so grants start one cycle after init_done rises (init_en_r) and
  // ready rises two cycles after it, in the first cycle of ready_en_r
  logic                     init_en_r;
  logic                     ready_en_r;
  logic                     ready_seen_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_next_n;
  end

  hm_init #(
      .ROWS(INIT_ROWS)
  ) u_init (
      .i_clk  (i_clk),
      .i_rst_n(rst_n_r),
      .o_busy (init_busy),
      .o_idx  (init_idx),
      .o_done (init_done)
  );

  // TAGGED DESCRIPTORS
  // Each port offers its next acceptance number in the length field
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_desc
    always_comb begin
      desc[p] = '0;
      desc[p].port = PORT_W'(p);
      desc[p].length = LEN_W'(accepted_r[p]);
    end
  end

  hm_ingress #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_rst_next_n   (i_rst_next_n),
      .i_init_done    (init_done),
      .i_desc_valid   (i_desc_valid),
      .o_desc_ready   (desc_ready),
      .i_desc         (desc),
      .i_ptp_sec      ('0),
      .i_ptp_ns       ('0),
      .i_ptp_step     (1'b0),
      .i_host_req     (i_host_req),
      .o_host_gnt     (host_gnt),
      .i_sweep_req    (i_sweep_req),
      .i_sweep_index  ('0),
      .o_sweep_gnt    (sweep_gnt),
      .i_scrub_req    (i_scrub_req),
      .i_scrub_index  ('0),
      .o_scrub_gnt    (scrub_gnt),
      .o_disp_valid   (disp_valid),
      .o_disp_port    (disp_port),
      .o_key_kind     (key_kind),
      .o_key_desc     (key_desc),
      .o_op           (),
      .o_local_ns     (),
      .o_ptp_step     (),
      .o_env_jump     (),
      .o_env_window   (),
      .o_evt_malformed(),
      .o_evt_range    ()
  );

  // ACCEPTED AND DISPATCHED COUNTS
  assign key_tag = TAG_W'(key_desc.length);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_count
    assign disp_hit[p] = disp_valid && (32'(disp_port) == p);
    assign pending[p]  = accepted_r[p] - dispatched_r[p];

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        accepted_r[p]   <= '0;
        dispatched_r[p] <= '0;
      end else begin
        if (i_desc_valid[p] && desc_ready[p]) begin
          accepted_r[p] <= accepted_r[p] + 1'b1;
        end
        if (disp_hit[p]) begin
          dispatched_r[p] <= dispatched_r[p] + 1'b1;
        end
      end
    end

    // Cycles with a descriptor held and none of the port dispatched
    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        port_wait_r[p] <= '0;
      end else if (pending[p] == '0 || disp_hit[p]) begin
        port_wait_r[p] <= '0;
      end else if (32'(port_wait_r[p]) <= WAIT_LIMIT) begin
        port_wait_r[p] <= port_wait_r[p] + 1'b1;
      end
    end
  end

  // OTHER REQUESTERS
  assign other_req = {i_scrub_req, i_sweep_req, i_host_req};
  assign other_gnt = {scrub_gnt, sweep_gnt, host_gnt};

  for (genvar r = 0; r < NUM_OTHER; r++) begin : g_other
    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        other_wait_r[r] <= '0;
      end else if (!(init_en_r && other_req[r]) || other_gnt[r]) begin
        other_wait_r[r] <= '0;
      end else if (32'(other_wait_r[r]) < WAIT_LIMIT) begin
        other_wait_r[r] <= other_wait_r[r] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      other_gnt_r  <= '0;
      init_en_r    <= 1'b0;
      ready_en_r   <= 1'b0;
      ready_seen_r <= 1'b0;
    end else begin
      other_gnt_r  <= other_gnt;
      init_en_r    <= init_done;
      ready_en_r   <= init_en_r;
      ready_seen_r <= ready_en_r;
    end
  end

`ifdef FORMAL
  // PROOF INVARIANTS
  // Formal only. Induction needs the scoreboard tied to the FIFOs and the
  // waits tied to the calendar. A requester that has waited w cycles saw none
  // of its own slots in them, so w is at most the cycles since its last slot.
  localparam logic [CAL_SLOTS-1:0][7:0] CALENDAR = u_dut.u_arbiter.CALENDAR;
  localparam int unsigned SLOT_W = $clog2(CAL_SLOTS);
  localparam int unsigned PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;

  typedef logic [CAL_SLOTS-1:0][WAIT_W-1:0] since_table_t;

  // Cycles since requester r last owned the slot, for each current slot
  function automatic since_table_t since_own(int unsigned r);
    since_table_t table_v;
    for (int unsigned s = 0; s < CAL_SLOTS; s++) begin
      table_v[s] = '0;
      for (int unsigned k = CAL_SLOTS; k >= 1; k--) begin
        if (32'(CALENDAR[(s+CAL_SLOTS-k)%CAL_SLOTS]) == r) begin
          table_v[s] = WAIT_W'(k - 1);
        end
      end
    end
    return table_v;
  endfunction

  logic [   SLOT_W-1:0] slot;
  logic [NUM_PORTS-1:0] fifo_ok;
  logic [NUM_PORTS-1:0] port_wait_ok;
  logic [NUM_OTHER-1:0] other_wait_ok;
  logic                 init_ok;

  assign slot = u_dut.u_arbiter.slot_r;
  assign init_ok = (init_busy != init_done) && (init_done || desc_ready == '0)
      && (u_dut.init_done_r == init_en_r) && (!init_en_r || init_done)
      && (!ready_en_r || init_en_r) && (!ready_seen_r || ready_en_r);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_fifo_inv
    localparam since_table_t SINCE = since_own(p);
    logic [PTR_W-1:0]    rd_ptr;
    logic [PTR_W-1:0]    wr_ptr;
    logic [WAIT_W-1:0]   count;
    logic [FIFO_DEPTH-1:0] entry_ok;
    logic [WAIT_W-1:0]   since;

    assign rd_ptr = u_dut.g_port[p].u_fifo.rd_ptr_r;
    assign wr_ptr = u_dut.g_port[p].u_fifo.wr_ptr_r;
    assign count  = WAIT_W'(u_dut.g_port[p].u_fifo.count_r);

    for (genvar i = 0; i < FIFO_DEPTH; i++) begin : g_entry
      logic  [PTR_W-1:0] index;
      desc_t             entry;
      assign index = PTR_W'((32'(rd_ptr) + i) % FIFO_DEPTH);
      assign entry = u_dut.g_port[p].u_fifo.mem[index];
      assign entry_ok[i] = (32'(count) <= i)
          || ((TAG_W'(entry.length) == dispatched_r[p] + TAG_W'(disp_hit[p]) + TAG_W'(i))
              && entry.port == PORT_W'(p));
    end

    assign since = SINCE[slot];
    assign fifo_ok[p] = (32'(count) <= FIFO_DEPTH)
        && (32'(rd_ptr) < FIFO_DEPTH)
        && (32'(wr_ptr) == (32'(rd_ptr) + 32'(count)) % FIFO_DEPTH)
        && (u_dut.g_port[p].u_fifo.nonempty_r == (count != '0))
        && (32'(pending[p]) == 32'(count) + 32'(disp_hit[p]))
        && (pending[p] == '0 || init_done)
        && (pending[p] == '0 || ready_seen_r)
        && (entry_ok == '1);
    assign port_wait_ok[p] = (since == '0) ? (port_wait_r[p] == '0 || disp_hit[p])
                                           : (port_wait_r[p] <= since);
  end

  for (genvar r = 0; r < NUM_OTHER; r++) begin : g_other_inv
    localparam since_table_t SINCE = since_own(NUM_PORTS + r);
    assign other_wait_ok[r] = other_wait_r[r] <= SINCE[slot];
  end

  // RESET AT START
  `FV_RESET_AT_START(i_rst_next_n)

  // PROPERTIES
  always_comb begin
    if (rst_n_r && !first_r) begin
      f_one_op : assert (({disp_valid, other_gnt_r} & ({disp_valid, other_gnt_r} - 1'b1)) == '0);
      f_disp_kind : assert (!disp_valid || key_kind == OP_DESC);
      f_host_kind : assert (!other_gnt_r[0] || key_kind == OP_HOST);
      f_sweep_kind : assert (!other_gnt_r[1] || key_kind == OP_SWEEP);
      f_scrub_kind : assert (!other_gnt_r[2] || key_kind == OP_SCRUB);
      f_grant_requested : assert ((other_gnt & ~other_req) == '0);
      f_disp_port_range : assert (!disp_valid || 32'(disp_port) < NUM_PORTS);
      f_ready_until_init : assert (ready_en_r || desc_ready == '0);
      f_ready_at_init : assert (!ready_en_r || ready_seen_r || desc_ready == '1);
      f_no_grant_until_init : assert (init_en_r || other_gnt == '0);
      f_init_state : assert (init_ok);
      f_fifo_state : assert (fifo_ok == '1);
      f_port_wait_state : assert (port_wait_ok == '1);
      f_other_wait_state : assert (other_wait_ok == '1);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_props
    always_comb begin
      if (rst_n_r && !first_r) begin
        f_disp_pending : assert (!disp_hit[p] || pending[p] != '0);
        f_disp_order : assert (!disp_hit[p] || key_tag == dispatched_r[p]);
        f_disp_port_field : assert (!disp_hit[p] || key_desc.port == PORT_W'(p));
        f_pending_bound : assert (32'(pending[p]) <= FIFO_DEPTH);
        f_port_progress : assert (32'(port_wait_r[p]) <= WAIT_LIMIT);
      end
    end
  end

  for (genvar r = 0; r < NUM_OTHER; r++) begin : g_other_props
    always_comb begin
      if (rst_n_r && !first_r) begin
        f_other_progress : assert (32'(other_wait_r[r]) < WAIT_LIMIT);
      end
    end
  end

  // Ready low in every reset cycle, mid-traffic resets included
`ifdef FV_RESET_READY
  always_comb begin
    if (!rst_n_r && !first_r) begin
      f_ready_in_reset : assert (desc_ready == '0);
    end
  end
`endif

  // COVERS
  always_comb begin
    if (rst_n_r && !first_r) begin
      c_full_fifo : cover (ready_en_r && pending[4] == TAG_W'(FIFO_DEPTH) && !desc_ready[4]);
      c_port_wait_full : cover (32'(port_wait_r[4]) == WAIT_LIMIT && disp_hit[4]);
      c_back_to_back : cover (disp_hit[0] && dispatched_r[0] == TAG_W'(FIFO_DEPTH + 1));
      c_host_after_port : cover (other_gnt_r[0] && pending[0] != '0);
    end
  end
`else
  // CONCURRENT FORM
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) $onehot0({disp_valid, other_gnt_r}));
  a_disp_kind :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) disp_valid |-> key_kind == OP_DESC);
  a_host_kind :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) other_gnt_r[0] |-> key_kind == OP_HOST);
  a_sweep_kind :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) other_gnt_r[1] |-> key_kind == OP_SWEEP);
  a_scrub_kind :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) other_gnt_r[2] |-> key_kind == OP_SCRUB);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) (other_gnt & ~other_req) == '0);
  a_disp_port_range :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
    disp_valid |-> 32'(disp_port) < NUM_PORTS);
  a_ready_until_init :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) !ready_en_r |-> desc_ready == '0);
  a_ready_at_init :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
    (ready_en_r && !ready_seen_r) |-> desc_ready == '1);
  a_no_grant_until_init :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) !init_en_r |-> other_gnt == '0);
`ifdef FV_RESET_READY
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_next_n |=> desc_ready == '0);
`endif
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_sva
    a_disp_pending :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) disp_hit[p] |-> pending[p] != '0);
    a_disp_order :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
      disp_hit[p] |-> key_tag == dispatched_r[p]);
    a_disp_port_field :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
      disp_hit[p] |-> key_desc.port == PORT_W'(p));
    a_pending_bound :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) 32'(pending[p]) <= FIFO_DEPTH);
    a_port_progress :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
      ((pending[p] != '0) && !disp_hit[p]) [* WAIT_LIMIT + 1] |-> 1'b0);
  end
  for (genvar r = 0; r < NUM_OTHER; r++) begin : g_other_sva
    a_other_progress :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
      (init_en_r && other_req[r] && !other_gnt[r]) [* WAIT_LIMIT] |-> 1'b0);
  end
`endif

endmodule
