// Per-filter, per-meter, recovery and ATS 48-bit counters with read and atomic read-and-clear.
module hm_stats
  import hm_pkg::*;
#(
    parameter int unsigned FILTERS   = NUM_FILTERS,
    parameter int unsigned METERS    = NUM_METERS,
    parameter int unsigned SEQ_FUNCS = NUM_SEQ_FUNCS,
    parameter int unsigned ATS_SCHEDS = NUM_ATS_SCHEDS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_init_busy,
    input  logic       [INDEX_W-1:0] i_init_idx,
    input  stats_upd_t               i_upd,
    input  op_t                      i_op,
    input  cmd_t                     i_cmd,
    output cmd_rsp_t                 o_rsp,
    output ecc_rep_t                 o_ecc
);

  localparam int unsigned F_ROW_W = (FILTERS > 1) ? $clog2(FILTERS) : 1;
  localparam int unsigned M_ROW_W = (METERS > 1) ? $clog2(METERS) : 1;
  localparam int unsigned S_ROW_W = (SEQ_FUNCS > 1) ? $clog2(SEQ_FUNCS) : 1;
  localparam int unsigned A_ROW_W = (ATS_SCHEDS > 1) ? $clog2(ATS_SCHEDS) : 1;
  // Counter index strides of the host index: filter x 8, meter x 4, function x 8,
  // scheduler x 2
  localparam int unsigned F_STRIDE_LOG2 = 3;
  localparam int unsigned M_STRIDE_LOG2 = 2;
  localparam int unsigned S_STRIDE_LOG2 = 3;
  localparam int unsigned A_STRIDE_LOG2 = 1;
  // Command to response: read in the pipelines' stage 0, count in stage 4
  localparam int unsigned RSP_STAGE = 4;

  // COMMAND DECODE
  logic                          op_host;
  logic                          op_scrub;
  logic                          cmd_filter;
  logic                          cmd_meter;
  logic                          cmd_seq;
  logic                          cmd_ats;
  logic                          cmd_clear;
  cmd_err_e                      cmd_err;
  logic                          cmd_ok;
  logic                          cmd_any;
  logic     [       INDEX_W-1:0] f_index_row;
  logic     [       INDEX_W-1:0] m_index_row;
  logic     [ F_STRIDE_LOG2-1:0] f_index_sel;
  logic     [ M_STRIDE_LOG2-1:0] m_index_sel;
  logic     [       INDEX_W-1:0] s_index_row;
  logic     [ S_STRIDE_LOG2-1:0] s_index_sel;
  logic     [       INDEX_W-1:0] a_index_row;
  logic     [ A_STRIDE_LOG2-1:0] a_index_sel;

  // PIPELINE INPUTS
  logic                          f_valid;
  logic     [       F_ROW_W-1:0] f_row;
  logic     [NUM_FILTER_CNT-1:0] f_inc;
  logic     [NUM_FILTER_CNT-1:0] f_clear;
  logic     [ F_STRIDE_LOG2-1:0] f_sel;
  logic     [               1:0] f_inject;
  logic                          m_valid;
  logic     [       M_ROW_W-1:0] m_row;
  logic     [ NUM_METER_CNT-1:0] m_inc;
  logic     [ NUM_METER_CNT-1:0] m_clear;
  logic     [ M_STRIDE_LOG2-1:0] m_sel;
  logic     [               1:0] m_inject;
  logic                          s_valid;
  logic     [       S_ROW_W-1:0] s_row;
  logic     [   NUM_SEQ_CNT-1:0] s_inc;
  logic     [    SEQ_LOST_W-1:0] s_add;
  logic     [   NUM_SEQ_CNT-1:0] s_clear;
  logic     [ S_STRIDE_LOG2-1:0] s_sel;
  logic     [               1:0] s_inject;
  logic                          a_valid;
  logic     [       A_ROW_W-1:0] a_row;
  logic     [   NUM_ATS_CNT-1:0] a_inc;
  logic     [   NUM_ATS_CNT-1:0] a_clear;
  logic     [ A_STRIDE_LOG2-1:0] a_sel;
  logic     [               1:0] a_inject;

  // PIPELINE OUTPUTS
  logic     [         CNT_W-1:0] f_count;
  logic                          f_corr;
  logic                          f_uncorr;
  logic     [       F_ROW_W-1:0] f_err_row;
  logic     [         CNT_W-1:0] m_count;
  logic                          m_corr;
  logic                          m_uncorr;
  logic     [       M_ROW_W-1:0] m_err_row;
  logic     [         CNT_W-1:0] s_count;
  logic                          s_corr;
  logic                          s_uncorr;
  logic     [       S_ROW_W-1:0] s_err_row;
  logic     [         CNT_W-1:0] a_count;
  logic                          a_corr;
  logic                          a_uncorr;
  logic     [       A_ROW_W-1:0] a_err_row;
  ecc_evt_t                      f_evt;
  ecc_evt_t                      m_evt;
  ecc_evt_t                      s_evt;
  ecc_evt_t                      a_evt;
  ecc_rep_t                      fm_rep;
  ecc_rep_t                      sa_rep;

  // RESPONSE
  logic                          rsp_valid_r   [1:RSP_STAGE];
  logic                          rsp_meter_r   [1:RSP_STAGE];
  logic                          rsp_seq_r     [1:RSP_STAGE];
  logic                          rsp_ats_r     [1:RSP_STAGE];
  cmd_err_e                      rsp_err_r     [1:RSP_STAGE];
  cmd_rsp_t                      rsp_nxt;
  cmd_rsp_t                      rsp_r;

  // Only the op kind and the command fields below are used here
  logic                          unused_inputs;
  assign unused_inputs = ^{i_op[$bits(op_t)-4:0], i_cmd.wdata};

  // COMMAND DECODE
  assign op_host = i_op.valid && (i_op.kind == OP_HOST);
  assign op_scrub = i_op.valid && (i_op.kind == OP_SCRUB);
  assign cmd_filter = op_host && (i_cmd.tbl == TBL_FILTER_CNT);
  assign cmd_meter = op_host && (i_cmd.tbl == TBL_METER_CNT);
  assign cmd_seq = op_host && (i_cmd.tbl == TBL_SEQ_CNT);
  assign cmd_ats = op_host && (i_cmd.tbl == TBL_ATS_CNT);
  assign cmd_clear = (i_cmd.op == CMD_READ_CLEAR);
  assign f_index_row = i_cmd.index >> F_STRIDE_LOG2;
  assign m_index_row = i_cmd.index >> M_STRIDE_LOG2;
  assign f_index_sel = i_cmd.index[F_STRIDE_LOG2-1:0];
  assign m_index_sel = i_cmd.index[M_STRIDE_LOG2-1:0];
  assign s_index_row = i_cmd.index >> S_STRIDE_LOG2;
  assign s_index_sel = i_cmd.index[S_STRIDE_LOG2-1:0];
  assign a_index_row = i_cmd.index >> A_STRIDE_LOG2;
  assign a_index_sel = i_cmd.index[A_STRIDE_LOG2-1:0];

  always_comb begin
    cmd_err = CERR_NONE;
    if ((i_cmd.op != CMD_READ) && !cmd_clear) begin
      cmd_err = CERR_OP;
    end else if (cmd_filter && ((32'(f_index_row) >= FILTERS)
        || (32'(f_index_sel) >= NUM_FILTER_CNT))) begin
      cmd_err = CERR_INDEX;
    end else if (cmd_meter && ((32'(m_index_row) >= METERS)
        || (32'(m_index_sel) >= NUM_METER_CNT))) begin
      cmd_err = CERR_INDEX;
    end else if (cmd_seq && (32'(s_index_row) >= SEQ_FUNCS)) begin
      cmd_err = CERR_INDEX;
    end else if (cmd_ats && (32'(a_index_row) >= ATS_SCHEDS)) begin
      cmd_err = CERR_INDEX;
    end
  end

  assign cmd_any = cmd_filter || cmd_meter || cmd_seq || cmd_ats;
  assign cmd_ok  = cmd_any && (cmd_err == CERR_NONE);

  // FILTER COUNTERS
  // A command or scrub op never carries an update, so each pipeline takes
  // one of them. A scrub adds nothing and rewrites the row with a fresh code.
  always_comb begin
    f_valid = i_upd.valid && i_upd.filter_valid;
    f_row = F_ROW_W'(i_upd.filter_id);
    f_inc = i_upd.filter_inc;
    f_clear = '0;
    f_sel = '0;
    f_inject = '0;
    if (op_scrub) begin
      f_valid = 32'(i_op.index) < FILTERS;
      f_row   = F_ROW_W'(i_op.index);
      f_inc   = '0;
    end
    if (cmd_filter) begin
      f_valid = cmd_ok;
      f_sel   = f_index_sel;
      f_row   = F_ROW_W'(f_index_row);
      f_inc   = '0;
      if (cmd_clear) begin
        f_clear[f_index_sel] = 1'b1;
        f_inject = i_cmd.inject;
      end
    end
  end

  hm_stats_rmw #(
      .ROWS    (FILTERS),
      .COUNTERS(NUM_FILTER_CNT)
  ) u_filter_cnt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx (i_init_idx),
      .i_valid    (f_valid),
      .i_row      (f_row),
      .i_inc      (f_inc),
      .i_add      (1'b0),
      .i_clear    (f_clear),
      .i_sel      (f_sel),
      .i_inject   (f_inject),
      .o_count    (f_count),
      .o_corr     (f_corr),
      .o_uncorr   (f_uncorr),
      .o_err_row  (f_err_row)
  );

  // METER COUNTERS
  always_comb begin
    m_valid = i_upd.valid && i_upd.meter_valid;
    m_row = M_ROW_W'(i_upd.meter_id);
    m_inc = '0;
    m_inc[i_upd.color] = i_upd.meter_valid;
    m_clear = '0;
    m_sel = '0;
    m_inject = '0;
    if (op_scrub) begin
      m_valid = 32'(i_op.index) < METERS;
      m_row   = M_ROW_W'(i_op.index);
      m_inc   = '0;
    end
    if (cmd_meter) begin
      m_valid = cmd_ok;
      m_sel   = m_index_sel;
      m_row   = M_ROW_W'(m_index_row);
      m_inc   = '0;
      if (cmd_clear) begin
        m_clear[m_index_sel] = 1'b1;
        m_inject = i_cmd.inject;
      end
    end
  end

  hm_stats_rmw #(
      .ROWS    (METERS),
      .COUNTERS(NUM_METER_CNT)
  ) u_meter_cnt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx (i_init_idx),
      .i_valid    (m_valid),
      .i_row      (m_row),
      .i_inc      (m_inc),
      .i_add      (1'b0),
      .i_clear    (m_clear),
      .i_sel      (m_sel),
      .i_inject   (m_inject),
      .o_count    (m_count),
      .o_corr     (m_corr),
      .o_uncorr   (m_uncorr),
      .o_err_row  (m_err_row)
  );

  // RECOVERY COUNTERS
  // One update carries every counter of a function, so a read-and-clear
  // never sees a frame half counted. Sweep ops bring updates as well.
  always_comb begin
    s_valid = i_upd.seq.valid;
    s_row = S_ROW_W'(i_upd.seq.func);
    s_inc = i_upd.seq.inc;
    s_add = i_upd.seq.lost;
    s_clear = '0;
    s_sel = '0;
    s_inject = '0;
    if (op_scrub) begin
      s_valid = 32'(i_op.index) < SEQ_FUNCS;
      s_row   = S_ROW_W'(i_op.index);
      s_inc   = '0;
      s_add   = '0;
    end
    if (cmd_seq) begin
      s_valid = cmd_ok;
      s_sel   = s_index_sel;
      s_row   = S_ROW_W'(s_index_row);
      s_inc   = '0;
      s_add   = '0;
      if (cmd_clear) begin
        s_clear[s_index_sel] = 1'b1;
        s_inject = i_cmd.inject;
      end
    end
  end

  hm_stats_rmw #(
      .ROWS    (SEQ_FUNCS),
      .COUNTERS(NUM_SEQ_CNT),
      .ADD_SLOT(32'(SCNT_LOST)),
      .ADD_W   (SEQ_LOST_W)
  ) u_seq_cnt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx (i_init_idx),
      .i_valid    (s_valid),
      .i_row      (s_row),
      .i_inc      (s_inc),
      .i_add      (s_add),
      .i_clear    (s_clear),
      .i_sel      (s_sel),
      .i_inject   (s_inject),
      .o_count    (s_count),
      .o_corr     (s_corr),
      .o_uncorr   (s_uncorr),
      .o_err_row  (s_err_row)
  );

  // ATS COUNTERS
  // Passed and residence counts of a scheduler share one row, so an
  // uncorrectable row clears both.
  always_comb begin
    a_valid = i_upd.ats.valid;
    a_row = A_ROW_W'(i_upd.ats.sched);
    a_inc = i_upd.ats.inc;
    a_clear = '0;
    a_sel = '0;
    a_inject = '0;
    if (op_scrub) begin
      a_valid = 32'(i_op.index) < ATS_SCHEDS;
      a_row   = A_ROW_W'(i_op.index);
      a_inc   = '0;
    end
    if (cmd_ats) begin
      a_valid = cmd_ok;
      a_sel   = a_index_sel;
      a_row   = A_ROW_W'(a_index_row);
      a_inc   = '0;
      if (cmd_clear) begin
        a_clear[a_index_sel] = 1'b1;
        a_inject = i_cmd.inject;
      end
    end
  end

  hm_stats_rmw #(
      .ROWS    (ATS_SCHEDS),
      .COUNTERS(NUM_ATS_CNT)
  ) u_ats_cnt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx (i_init_idx),
      .i_valid    (a_valid),
      .i_row      (a_row),
      .i_inc      (a_inc),
      .i_add      (1'b0),
      .i_clear    (a_clear),
      .i_sel      (a_sel),
      .i_inject   (a_inject),
      .o_count    (a_count),
      .o_corr     (a_corr),
      .o_uncorr   (a_uncorr),
      .o_err_row  (a_err_row)
  );

  // RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= RSP_STAGE; s++) begin
        rsp_valid_r[s] <= 1'b0;
      end
    end else begin
      rsp_valid_r[1] <= cmd_any;
      for (int s = 2; s <= RSP_STAGE; s++) begin
        rsp_valid_r[s] <= rsp_valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_meter_r[1] <= cmd_meter;
    rsp_seq_r[1]   <= cmd_seq;
    rsp_ats_r[1]   <= cmd_ats;
    rsp_err_r[1]   <= cmd_err;
    for (int s = 2; s <= RSP_STAGE; s++) begin
      rsp_meter_r[s] <= rsp_meter_r[s-1];
      rsp_seq_r[s]   <= rsp_seq_r[s-1];
      rsp_ats_r[s]   <= rsp_ats_r[s-1];
      rsp_err_r[s]   <= rsp_err_r[s-1];
    end
  end

  always_comb begin
    rsp_nxt = '0;
    if (rsp_valid_r[RSP_STAGE]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = rsp_err_r[RSP_STAGE];
      if (rsp_err_r[RSP_STAGE] == CERR_NONE) begin
        if (rsp_meter_r[RSP_STAGE]) begin
          rsp_nxt.rdata = DATA_W'(m_count);
        end else if (rsp_seq_r[RSP_STAGE]) begin
          rsp_nxt.rdata = DATA_W'(s_count);
        end else if (rsp_ats_r[RSP_STAGE]) begin
          rsp_nxt.rdata = DATA_W'(a_count);
        end else begin
          rsp_nxt.rdata = DATA_W'(f_count);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_rsp = rsp_r;

  // ECC EVENTS
  always_comb begin
    f_evt = '0;
    f_evt.corr = f_corr;
    f_evt.uncorr = f_uncorr;
    f_evt.tbl = TBL_FILTER_CNT;
    f_evt.index = INDEX_W'(f_err_row) << F_STRIDE_LOG2;
    m_evt = '0;
    m_evt.corr = m_corr;
    m_evt.uncorr = m_uncorr;
    m_evt.tbl = TBL_METER_CNT;
    m_evt.index = INDEX_W'(m_err_row) << M_STRIDE_LOG2;
    s_evt = '0;
    s_evt.corr = s_corr;
    s_evt.uncorr = s_uncorr;
    s_evt.tbl = TBL_SEQ_CNT;
    s_evt.index = INDEX_W'(s_err_row) << S_STRIDE_LOG2;
    a_evt = '0;
    a_evt.corr = a_corr;
    a_evt.uncorr = a_uncorr;
    a_evt.tbl = TBL_ATS_CNT;
    a_evt.index = INDEX_W'(a_err_row) << A_STRIDE_LOG2;
  end

  hm_ecc_join u_ecc_join_fm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(f_evt)),
      .i_evt_b(ecc_rep_of(m_evt)),
      .o_evt  (fm_rep)
  );

  hm_ecc_join u_ecc_join_sa (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(s_evt)),
      .i_evt_b(ecc_rep_of(a_evt)),
      .o_evt  (sa_rep)
  );

  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(fm_rep),
      .i_evt_b(sa_rep),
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

  logic cmd_in_flight;

  always_comb begin
    cmd_in_flight = 1'b0;
    for (int s = 1; s <= RSP_STAGE; s++) begin
      cmd_in_flight |= rsp_valid_r[s];
    end
    cmd_in_flight |= rsp_r.valid;
  end

  a_no_op_in_init :
  assert property (@(posedge i_clk)
    i_init_busy |-> !i_op.valid && !i_upd.valid && !i_upd.seq.valid && !i_upd.ats.valid);
  a_update_is_descriptor :
  assert property (@(posedge i_clk)
    i_upd.valid |-> (i_op.valid && (i_op.kind == OP_DESC)));
  a_seq_update_source :
  assert property (@(posedge i_clk)
    i_upd.seq.valid |-> (i_op.valid && (i_op.kind inside {OP_DESC, OP_SWEEP})));
  a_seq_update_row :
  assert property (@(posedge i_clk)
    i_upd.seq.valid |-> (32'(i_upd.seq.func) < SEQ_FUNCS));
  a_ats_update_source :
  assert property (@(posedge i_clk)
    i_upd.ats.valid |-> (i_upd.valid && (32'(i_upd.ats.sched) < ATS_SCHEDS)));
  a_update_ids :
  assert property (@(posedge i_clk)
    i_upd.valid |-> (!i_upd.filter_valid || (32'(i_upd.filter_id) < FILTERS))
        && (!i_upd.meter_valid || ((32'(i_upd.meter_id) < METERS)
        && (32'(i_upd.color) < NUM_METER_CNT))));
  a_one_command :
  assert property (@(posedge i_clk) cmd_any |-> !cmd_in_flight);
  a_rsp_per_command :
  assert property (@(posedge i_clk)
    cmd_any |-> ##(RSP_STAGE + 1) o_rsp.valid);
  a_rsp_only_for_command :
  assert property (@(posedge i_clk) o_rsp.valid |-> $past(
      cmd_any, RSP_STAGE + 1
  ));
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
`endif

endmodule
