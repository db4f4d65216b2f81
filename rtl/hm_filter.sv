// Stream filter: filter-index lookup, filter configuration, SDU check and stream block.
module hm_filter
  import hm_pkg::*;
#(
    parameter int unsigned HANDLES = NUM_HANDLES,
    parameter int unsigned FILTERS = NUM_FILTERS,
    parameter int unsigned GATES = NUM_GATES,
    parameter int unsigned METERS = NUM_METERS,
    parameter int unsigned ATS_SCHEDS = NUM_ATS_SCHEDS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_init_busy,
    input  logic     [INDEX_W-1:0] i_init_idx,
    input  op_t                    i_op,
    input  sid_res_t               i_sid,
    input  cmd_t                   i_cmd,
    output op_t                    o_op,
    output sid_res_t               o_sid,
    output flt_res_t               o_flt,
    output cmd_rsp_t               o_rsp,
    output ecc_rep_t               o_ecc,
    output logic                   o_evt_blocked
);

  // STAGES
  localparam int unsigned S_IN = ST_SID_OUT;  // index read issued
  localparam int unsigned S_IDX = S_IN + 3;  // index entry decoded, config read issued
  localparam int unsigned S_CFG = S_IDX + 3;  // configuration decoded
  localparam int unsigned S_SDU = S_CFG + 1;  // SDU result, latch stage
  localparam int unsigned S_OUT = S_SDU + 1;
  localparam int unsigned DEPTH = S_OUT - S_IN;

  // ROW LAYOUT
  localparam int unsigned IDX_DATA_W = $bits(filter_idx_t);
  localparam int unsigned IDX_ENTRIES = HANDLES * NUM_PRIOS;
  localparam int unsigned CFG_DATA_W = $bits(filter_cfg_t);

  // PIPELINE REGISTERS
  logic valid_r[S_IN+1:S_OUT];
  op_t op_r[S_IN+1:S_OUT];  // valid bit unused
  sid_res_t sid_r[S_IN+1:S_OUT];
  logic look_r[S_IN+1:S_IDX];  // descriptor looks up the index
  logic host_r[S_IN+1:S_OUT];  // command on one of our tables
  logic host_cfg_r[S_IN+1:S_OUT];  // ... on the filter table
  cmd_err_e host_err_r[S_IN+1:S_OUT];
  logic scrub_r[S_IN+1:S_CFG];  // scrub op

  // COMMAND DECODE
  logic op_desc;
  logic op_host;
  logic op_scrub;
  logic cmd_idx;
  logic cmd_cfg;
  cmd_err_e cmd_err;
  filter_idx_t cmd_idx_row;
  filter_cfg_t cmd_cfg_row;
  logic cmd_read;
  logic cmd_write;
  logic cmd_clear;

  // INDEX AND FILTER STAGES
  logic lookup_in;
  filter_idx_t idx_entry_r;
  logic idx_uncorr_r;
  ecc_evt_t idx_evt_r;
  filter_cfg_t cfg_sdu;
  logic blocked_now;
  logic block_clear;
  flt_res_t flt_r;
  logic evt_blocked_r;
  ecc_evt_t cfg_evt_r;

  // RESPONSE
  filter_idx_t rsp_hold_r;
  cmd_rsp_t rsp_nxt;
  cmd_rsp_t rsp_r;

  // COMMAND DECODE
  // The command bus is held from issue to response, so later stages read it
  // directly and only the decode travels with the op.
  assign op_desc = i_op.valid && (i_op.kind == OP_DESC);
  assign op_host = i_op.valid && (i_op.kind == OP_HOST);
  assign op_scrub = i_op.valid && (i_op.kind == OP_SCRUB);
  assign cmd_idx = op_host && (i_cmd.tbl == TBL_FILTER_IDX);
  assign cmd_cfg = op_host && (i_cmd.tbl == TBL_FILTER);
  assign cmd_idx_row = filter_idx_t'(i_cmd.wdata[IDX_DATA_W-1:0]);
  assign cmd_cfg_row = filter_cfg_t'(i_cmd.wdata[CFG_DATA_W-1:0]);
  assign cmd_read = (i_cmd.op == CMD_READ);
  assign cmd_write = (i_cmd.op == CMD_WRITE);
  assign cmd_clear = (i_cmd.op == CMD_CLEAR);

  always_comb begin
    cmd_err = CERR_NONE;
    if (cmd_idx) begin
      if (!cmd_read && !cmd_write) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= IDX_ENTRIES) begin
        cmd_err = CERR_INDEX;
      end else if (cmd_write && cmd_idx_row.valid && (32'(cmd_idx_row.filter_id) >= FILTERS)) begin
        cmd_err = CERR_RANGE;
      end
    end else if (cmd_cfg) begin
      if (!cmd_read && !cmd_write && !cmd_clear) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= FILTERS) begin
        cmd_err = CERR_INDEX;
      end else if (cmd_write && ((cmd_cfg_row.gate_valid && (32'(cmd_cfg_row.gate_id) >= GATES))
          || (cmd_cfg_row.meter_valid && (32'(cmd_cfg_row.meter_id) >= METERS))
          || (cmd_cfg_row.ats_valid && (32'(cmd_cfg_row.ats_id) >= ATS_SCHEDS)))) begin
        cmd_err = CERR_RANGE;
      end
    end
  end

  // OP AND CONTROL PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_IN + 1; s <= S_OUT; s++) begin
        valid_r[s] <= 1'b0;
        host_r[s]  <= 1'b0;
      end
      for (int s = S_IN + 1; s <= S_IDX; s++) begin
        look_r[s] <= 1'b0;
      end
      for (int s = S_IN + 1; s <= S_CFG; s++) begin
        scrub_r[s] <= 1'b0;
      end
    end else begin
      valid_r[S_IN+1] <= i_op.valid;
      host_r[S_IN+1]  <= cmd_idx || cmd_cfg;
      look_r[S_IN+1]  <= lookup_in;
      scrub_r[S_IN+1] <= op_scrub;
      for (int s = S_IN + 2; s <= S_CFG; s++) begin
        scrub_r[s] <= scrub_r[s-1];
      end
      for (int s = S_IN + 2; s <= S_OUT; s++) begin
        valid_r[s] <= valid_r[s-1];
        host_r[s]  <= host_r[s-1];
      end
      for (int s = S_IN + 2; s <= S_IDX; s++) begin
        look_r[s] <= look_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[S_IN+1] <= i_op;
    sid_r[S_IN+1] <= i_sid;
    host_cfg_r[S_IN+1] <= cmd_cfg;
    host_err_r[S_IN+1] <= cmd_err;
    for (int s = S_IN + 2; s <= S_OUT; s++) begin
      op_r[s] <= op_r[s-1];
      sid_r[s] <= sid_r[s-1];
      host_cfg_r[s] <= host_cfg_r[s-1];
      host_err_r[s] <= host_err_r[s-1];
    end
  end

  // INDEX STAGE
  assign lookup_in = op_desc && !i_op.malformed && i_sid.handle_valid
      && (32'(i_sid.handle) < HANDLES);

  hm_filter_idx #(
      .HANDLES(HANDLES),
      .S_IN   (S_IN),
      .S_IDX  (S_IDX)
  ) u_idx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_busy (i_init_busy),
      .i_init_idx  (i_init_idx),
      .i_lookup    (lookup_in),
      .i_host_read (cmd_idx && (cmd_err == CERR_NONE) && cmd_read),
      .i_host_write(cmd_idx && (cmd_err == CERR_NONE) && cmd_write),
      .i_op_host   (op_host),
      .i_op_scrub  (op_scrub),
      .i_op_index  (i_op.index),
      .i_op_pcp    (i_op.pcp),
      .i_handle    (i_sid.handle),
      .i_cmd_index (i_cmd.index),
      .i_cmd_entry (cmd_idx_row),
      .i_inject    (i_cmd.inject),
      .i_out_scrub (scrub_r[S_IDX-1]),
      .i_out_host  (host_r[S_IDX-1]),
      .i_out_index (INDEX_W'({sid_r[S_IDX-1].handle, op_r[S_IDX-1].pcp})),
      .o_entry     (idx_entry_r),
      .o_uncorr    (idx_uncorr_r),
      .o_evt       (idx_evt_r)
  );

  // FILTER STAGE
  assign block_clear = host_r[S_SDU] && host_cfg_r[S_SDU] && (host_err_r[S_SDU] == CERR_NONE)
      && cmd_clear;

  hm_filter_cfg #(
      .FILTERS(FILTERS),
      .S_IDX  (S_IDX),
      .S_CFG  (S_CFG),
      .S_SDU  (S_SDU)
  ) u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_busy   (i_init_busy),
      .i_init_idx    (i_init_idx),
      .i_look        (look_r[S_IDX]),
      .i_entry       (idx_entry_r),
      .i_entry_uncorr(idx_uncorr_r),
      .i_host        (host_r[S_IDX]),
      .i_host_read   (host_cfg_r[S_IDX] && (host_err_r[S_IDX] == CERR_NONE) && cmd_read),
      .i_host_write  (host_cfg_r[S_IDX] && (host_err_r[S_IDX] == CERR_NONE) && cmd_write),
      .i_scrub       (scrub_r[S_IDX]),
      .i_scrub_index (op_r[S_IDX].index),
      .i_cmd_filter  (FILTER_W'(i_cmd.index)),
      .i_cmd_cfg     (cmd_cfg_row),
      .i_inject      (i_cmd.inject),
      .i_scrub_cfg   (scrub_r[S_CFG]),
      .i_length      (op_r[S_CFG].length),
      .i_desc        (valid_r[S_SDU] && (op_r[S_SDU].kind == OP_DESC)),
      .i_sid_ecc_err (sid_r[S_SDU].ecc_err),
      .i_clear       (block_clear),
      .o_cfg         (cfg_sdu),
      .o_blocked     (blocked_now),
      .o_flt         (flt_r),
      .o_evt_blocked (evt_blocked_r),
      .o_evt         (cfg_evt_r)
  );

  // RESPONSE
  // One command is in flight, so one register holds an index entry read
  // from its decode to the response.
  always_ff @(posedge i_clk) begin
    if (host_r[S_IDX] && !host_cfg_r[S_IDX]) begin
      rsp_hold_r <= idx_entry_r;
    end
  end

  always_comb begin
    rsp_nxt = '0;
    if (host_r[S_SDU]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = host_err_r[S_SDU];
      if ((host_err_r[S_SDU] == CERR_NONE) && cmd_read) begin
        if (host_cfg_r[S_SDU]) begin
          rsp_nxt.rdata = DATA_W'({blocked_now, cfg_sdu});
        end else begin
          rsp_nxt.rdata = DATA_W'(rsp_hold_r);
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

  // ECC EVENTS
  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(idx_evt_r)),
      .i_evt_b(ecc_rep_of(cfg_evt_r)),
      .o_evt  (o_ecc)
  );

  // OUTPUTS
  always_comb begin
    o_op = op_r[S_OUT];
    o_op.valid = valid_r[S_OUT];
  end

  assign o_sid = sid_r[S_OUT];
  assign o_flt = flt_r;
  assign o_rsp = rsp_r;
  assign o_evt_blocked = evt_blocked_r;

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

  logic host_in_flight;

  always_comb begin
    host_in_flight = 1'b0;
    for (int s = S_IN + 1; s <= S_OUT; s++) begin
      host_in_flight |= host_r[s];
    end
  end

  initial begin
    assert (S_OUT == ST_FLT_OUT)
    else $error("hm_filter: stage plan does not end at ST_FLT_OUT");
  end

  a_no_op_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !i_op.valid);
  a_one_command :
  assert property (@(posedge i_clk)
    (cmd_idx || cmd_cfg) |-> !host_in_flight);
  a_rsp_per_command :
  assert property (@(posedge i_clk)
    (cmd_idx || cmd_cfg) |-> ##DEPTH o_rsp.valid);
  a_rsp_only_for_command :
  assert property (@(posedge i_clk) o_rsp.valid |-> $past(
      cmd_idx || cmd_cfg, DEPTH
  ));
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
  a_op_in_order :
  assert property (@(posedge i_clk)
    i_op.valid |-> ##DEPTH o_op.valid);
  a_blocked_needs_filter :
  assert property (@(posedge i_clk)
    (o_flt.blocked || o_flt.sdu_fail || o_flt.gate_valid || o_flt.meter_valid
        || o_flt.ats_valid)
        |-> o_flt.filter_valid);
  a_block_event :
  assert property (@(posedge i_clk)
    o_evt_blocked |-> (o_flt.sdu_fail && !o_flt.blocked && !o_flt.ecc_err));
  a_clear_only_filter_table :
  assert property (@(posedge i_clk)
    block_clear |-> (valid_r[S_SDU] && (op_r[S_SDU].kind == OP_HOST)));
`endif

endmodule
