// Table command sequencer: static checks, issue and completion.
module hm_cmd_ctrl
  import hm_pkg::*;
#(
    parameter int unsigned SID_ROWS = SID_DEPTH,
    parameter int unsigned HANDLES = NUM_HANDLES,
    parameter int unsigned FILTERS = NUM_FILTERS,
    parameter int unsigned METERS = NUM_METERS,
    parameter int unsigned GATES = NUM_GATES,
    parameter int unsigned GATE_LIST_LEN = LIST_LEN,
    parameter int unsigned SEQ_FUNCS = NUM_SEQ_FUNCS,
    parameter int unsigned ATS_SCHEDS = NUM_ATS_SCHEDS,
    parameter int unsigned ATS_GROUPS = NUM_ATS_GROUPS,
    parameter int unsigned NUM_RSP = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command registers
    input logic               i_start,
    input logic [        3:0] i_op,
    input logic [TABLE_W-1:0] i_tbl,
    input logic [INDEX_W-1:0] i_index,
    input logic [        1:0] i_inject,
    input logic [ DATA_W-1:0] i_wdata,
    input logic               i_init_done,

    // Units
    output cmd_t     o_cmd,
    output logic     o_host_req,
    input  logic     i_host_gnt,
    output logic     o_cmd_direct,
    input  cmd_rsp_t i_rsp       [NUM_RSP],

    // Completion
    output logic                  o_busy,
    output logic                  o_done,
    output cmd_err_e              o_err,
    output logic                  o_load,
    output logic     [DATA_W-1:0] o_rdata
);

  localparam logic [2:0] CS_IDLE = 3'd0;
  localparam logic [2:0] CS_CHECK = 3'd1;
  localparam logic [2:0] CS_WAIT = 3'd2;  // initialization or the drain
  localparam logic [2:0] CS_REQ = 3'd3;
  localparam logic [2:0] CS_WAIT_RSP = 3'd4;

  localparam logic [INTERVAL_W-1:0] MIN_INTERVAL_NS = INTERVAL_W'(2_000);
  localparam logic [INTERVAL_W-1:0] MIN_CYCLE_NS = INTERVAL_W'(16_000);

  // Rows per table
  localparam int unsigned SID_WAY_ROWS = SID_WAYS * SID_ROWS;
  localparam int unsigned FILTER_IDX_ROWS = HANDLES * NUM_PRIOS;
  localparam int unsigned GATE_LIST_ROWS = GATES * GATE_LIST_LEN;
  localparam int unsigned ENVELOPES = METERS / ENV_RANKS;
  localparam int unsigned ENV_PARTS = 2;  // buckets, then t_last
  localparam int unsigned FILTER_SLOT_W = 3;
  localparam int unsigned METER_SLOT_W = 2;
  localparam int unsigned SEQ_SLOT_W = 3;
  localparam int unsigned ATS_SLOT_W = 1;

  // Recovery configuration ranges
  localparam int unsigned SEQ_PATHS_MIN = 2;

  // Units decode a host op from the command bus up to hm_stats at stage
  // ST_CMD_LAST, so a pipeline command waits until the op of the one before
  // has reached it. The count starts at the grant, a cycle ahead of the
  // dispatch, and runs out in the cycle in which hm_stats decodes the op.
  // An issue in that cycle is safe, because the bus changes at its end.
  localparam int unsigned DRAIN_CYCLES = ST_CMD_LAST;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic        [        2:0] state_r;
  logic        [        2:0] state_nxt;

  cmd_op_e                   cmd_op_r;
  table_e                    cmd_tbl_r;
  logic        [INDEX_W-1:0] cmd_index_r;
  logic        [        1:0] cmd_inject_r;
  logic        [        1:0] inject_r;  // taken with the CMD write
  logic                      host_req_r;
  logic                      direct_r;
  logic        [DRAIN_W-1:0] drain_r;

  logic                      issue;
  logic                      issue_ok;
  logic                      direct_nxt;
  cmd_err_e                  static_err;
  cmd_rsp_t                  rsp_any;
  logic                      rsp_done;
  logic                      read_op;

  // STATIC CHECKS
  logic                      tbl_known;
  logic                      op_allowed;
  logic                      index_ok;
  logic                      range_bad;
  // Only the fields with a range rule are read
  /* verilator lint_off UNUSEDSIGNAL */
  filter_idx_t               data_filter_idx;
  filter_cfg_t               data_filter;
  meter_cfg_t                data_meter;
  gate_entry_t               data_entry;
  gate_cfg_t                 data_gate;
  seq_map_t                  data_seq_map;
  seq_cfg_t                  data_seq_cfg;
  ats_cfg_t                  data_ats_cfg;
  env_cfg_t                  data_env_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      seq_cfg_bad;
  logic                      seq_lat_bad;
  logic                      ats_cfg_bad;
  logic                      env_cfg_bad;

  assign data_filter_idx = filter_idx_t'(i_wdata[$bits(filter_idx_t)-1:0]);
  assign data_filter = filter_cfg_t'(i_wdata[$bits(filter_cfg_t)-1:0]);
  assign data_meter = meter_cfg_t'(i_wdata[$bits(meter_cfg_t)-1:0]);
  assign data_entry = gate_entry_t'(i_wdata[$bits(gate_entry_t)-1:0]);
  assign data_gate = gate_cfg_t'(i_wdata[$bits(gate_cfg_t)-1:0]);
  assign data_seq_map = seq_map_t'(i_wdata[$bits(seq_map_t)-1:0]);
  assign data_seq_cfg = seq_cfg_t'(i_wdata[$bits(seq_cfg_t)-1:0]);
  assign data_ats_cfg = ats_cfg_t'(i_wdata[$bits(ats_cfg_t)-1:0]);
  assign data_env_cfg = env_cfg_t'(i_wdata[$bits(env_cfg_t)-1:0]);

  // Tables 12 to 14 exist only in the error log
  assign tbl_known = (i_tbl <= TABLE_W'(TBL_METER_CNT))
      || ((i_tbl >= TABLE_W'(TBL_SEQ_MAP)) && (i_tbl <= TABLE_W'(TBL_ENV_ST)));

  always_comb begin
    op_allowed = 1'b0;
    unique case (i_tbl)
      TBL_SID_WAY: op_allowed = i_op inside {CMD_READ, CMD_WRITE, CMD_LOOKUP};
      TBL_SID_CAM, TBL_FILTER_IDX, TBL_GATE_ADMIN: op_allowed = i_op inside {CMD_READ, CMD_WRITE};
      TBL_FILTER: op_allowed = i_op inside {CMD_READ, CMD_WRITE, CMD_CLEAR};
      TBL_METER_CFG: op_allowed = i_op inside {CMD_READ, CMD_COMMIT};
      TBL_METER_ST, TBL_GATE_ST: op_allowed = i_op inside {CMD_READ, CMD_CLEAR};
      TBL_GATE_OPER: op_allowed = i_op == CMD_READ;
      TBL_GATE_CFG: op_allowed = i_op inside {CMD_READ, CMD_WRITE, CMD_CHANGE, CMD_CANCEL};
      TBL_FILTER_CNT, TBL_METER_CNT, TBL_SEQ_CNT, TBL_ATS_CNT:
      op_allowed = i_op inside {CMD_READ, CMD_READ_CLEAR};
      TBL_SEQ_MAP, TBL_SEQ_CFG, TBL_ATS_CFG, TBL_ATS_GRP_CFG:
      op_allowed = i_op inside {CMD_READ, CMD_WRITE};
      TBL_ATS_ST, TBL_ATS_GRP_ST: op_allowed = i_op inside {CMD_READ, CMD_RESET};
      TBL_SEQ_ST: op_allowed = i_op inside {CMD_READ, CMD_CLEAR, CMD_RESET};
      TBL_ENV_CFG: op_allowed = i_op inside {CMD_READ, CMD_COMMIT};
      TBL_ENV_ST: op_allowed = i_op inside {CMD_READ, CMD_RESET};
      default: op_allowed = 1'b0;
    endcase
  end

  // Counter slots 6 and 7 of a filter and slot 3 of a meter hold no counter
  // and are refused like rows beyond the table.
  always_comb begin
    index_ok = 1'b0;
    unique case (i_tbl)
      TBL_SID_WAY: index_ok = 32'(i_index) < SID_WAY_ROWS;
      TBL_SID_CAM: index_ok = 32'(i_index) < SID_CAM_DEPTH;
      TBL_FILTER_IDX: index_ok = 32'(i_index) < FILTER_IDX_ROWS;
      TBL_FILTER: index_ok = 32'(i_index) < FILTERS;
      TBL_METER_CFG, TBL_METER_ST: index_ok = 32'(i_index) < METERS;
      TBL_GATE_ADMIN, TBL_GATE_OPER: index_ok = 32'(i_index) < GATE_LIST_ROWS;
      TBL_GATE_CFG, TBL_GATE_ST: index_ok = 32'(i_index) < GATES;
      TBL_FILTER_CNT:
      index_ok = (32'(i_index) < (FILTERS << FILTER_SLOT_W))
            && (32'(i_index[FILTER_SLOT_W-1:0]) < NUM_FILTER_CNT);
      TBL_METER_CNT:
      index_ok = (32'(i_index) < (METERS << METER_SLOT_W))
            && (32'(i_index[METER_SLOT_W-1:0]) < NUM_METER_CNT);
      TBL_SEQ_MAP: index_ok = 32'(i_index) < HANDLES;
      TBL_SEQ_CFG, TBL_SEQ_ST: index_ok = 32'(i_index) < SEQ_FUNCS;
      TBL_SEQ_CNT: index_ok = 32'(i_index) < (SEQ_FUNCS << SEQ_SLOT_W);
      TBL_ATS_CFG, TBL_ATS_ST: index_ok = 32'(i_index) < ATS_SCHEDS;
      TBL_ATS_GRP_CFG, TBL_ATS_GRP_ST: index_ok = 32'(i_index) < ATS_GROUPS;
      TBL_ATS_CNT: index_ok = 32'(i_index) < (ATS_SCHEDS << ATS_SLOT_W);
      TBL_ENV_CFG: index_ok = 32'(i_index) < ENVELOPES;
      TBL_ENV_ST: index_ok = 32'(i_index) < ENVELOPES * ENV_PARTS;
      default: index_ok = 1'b0;
    endcase
  end

  assign seq_cfg_bad = (32'(data_seq_cfg.hist_len) < SEQ_HIST_MIN)
      || (32'(data_seq_cfg.hist_len) > SEQ_HIST_W)
      || (32'(data_seq_cfg.reset_ticks) < SEQ_PERIOD_MIN);
  assign seq_lat_bad = data_seq_cfg.lat_en && ((32'(data_seq_cfg.lat_paths) < SEQ_PATHS_MIN)
      || (32'(data_seq_cfg.lat_test_ticks) < SEQ_PERIOD_MIN)
      || (32'(data_seq_cfg.lat_reset_ticks) < SEQ_PERIOD_MIN));

  assign ats_cfg_bad = (32'(data_ats_cfg.group_id) >= ATS_GROUPS)
      || (data_ats_cfg.enable && ((data_ats_cfg.byte_time < ATS_BYTE_TIME_MIN)
      || (data_ats_cfg.byte_time > ATS_BYTE_TIME_MAX) || (data_ats_cfg.cbs > BURST_MAX)));

  // A cap is 0 or within the rates of a meter
  function automatic logic env_cap_out(logic [RATE_W-1:0] cap);
    return (cap != '0) && ((cap < ENV_RATE_MIN) || (cap > RATE_MAX));
  endfunction

  always_comb begin
    env_cfg_bad = 1'b0;
    for (int k = 0; k < ENV_RANKS; k++) begin
      env_cfg_bad |= env_cap_out(data_env_cfg.member[k].cir_max);
      env_cfg_bad |= env_cap_out(data_env_cfg.member[k].eir_max);
    end
  end

  always_comb begin
    range_bad = 1'b0;
    if (i_tbl == TBL_FILTER_IDX && i_op == CMD_WRITE) begin
      range_bad = data_filter_idx.valid && (32'(data_filter_idx.filter_id) >= FILTERS);
    end
    if (i_tbl == TBL_FILTER && i_op == CMD_WRITE) begin
      range_bad = (data_filter.gate_valid && (32'(data_filter.gate_id) >= GATES))
          || (data_filter.meter_valid && (32'(data_filter.meter_id) >= METERS))
          || (data_filter.ats_valid && (32'(data_filter.ats_id) >= ATS_SCHEDS));
    end
    if (i_tbl == TBL_METER_CFG && i_op == CMD_COMMIT) begin
      range_bad = (data_meter.cir > RATE_MAX) || (data_meter.eir > RATE_MAX)
          || (data_meter.cbs > BURST_MAX) || (data_meter.ebs > BURST_MAX);
    end
    if (i_tbl == TBL_GATE_ADMIN && i_op == CMD_WRITE) begin
      range_bad = data_entry.interval < MIN_INTERVAL_NS;
    end
    if (i_tbl == TBL_GATE_CFG && i_op == CMD_WRITE) begin
      range_bad = (data_gate.cycle_time < MIN_CYCLE_NS) || (data_gate.list_len == '0)
          || (32'(data_gate.list_len) > GATE_LIST_LEN);
    end
    if (i_tbl == TBL_SEQ_MAP && i_op == CMD_WRITE) begin
      range_bad = data_seq_map.valid && (32'(data_seq_map.func) >= SEQ_FUNCS);
    end
    if (i_tbl == TBL_SEQ_CFG && i_op == CMD_WRITE) begin
      range_bad = seq_cfg_bad || seq_lat_bad;
    end
    if (i_tbl == TBL_ATS_CFG && i_op == CMD_WRITE) begin
      range_bad = ats_cfg_bad;
    end
    if (i_tbl == TBL_ENV_CFG && i_op == CMD_COMMIT) begin
      range_bad = env_cfg_bad;
    end
  end

  always_comb begin
    if (!tbl_known) begin
      static_err = CERR_TABLE;
    end else if (!op_allowed) begin
      static_err = CERR_OP;
    end else if (!index_ok && i_op != CMD_LOOKUP) begin
      static_err = CERR_INDEX;
    end else if (range_bad) begin
      static_err = CERR_RANGE;
    end else begin
      static_err = CERR_NONE;
    end
  end

  // Gate tables bypass the pipeline except for latch clears
  assign direct_nxt = (i_tbl inside {TBL_GATE_ADMIN, TBL_GATE_OPER, TBL_GATE_CFG, TBL_GATE_ST})
      && (i_op != CMD_CLEAR);

  // RESPONSE
  always_comb begin
    rsp_any = '0;
    for (int i = 0; i < NUM_RSP; i++) begin
      rsp_any = rsp_any | i_rsp[i];
    end
  end

  assign rsp_done = (state_r == CS_WAIT_RSP) && rsp_any.valid;
  assign read_op  = cmd_op_r inside {CMD_READ, CMD_READ_CLEAR, CMD_LOOKUP};

  // DRAIN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else if (i_host_gnt) begin
      drain_r <= DRAIN_W'(DRAIN_CYCLES);
    end else if (drain_r != '0) begin
      drain_r <= drain_r - 1'b1;
    end
  end

  // Direct gate commands skip the drain. The pipeline units act on no gate
  // table but for a latch clear, which is a pipeline command.
  assign issue_ok = i_init_done && (direct_nxt || (drain_r == '0));

  // SEQUENCE
  always_comb begin
    state_nxt = state_r;
    issue = 1'b0;
    o_done = 1'b0;
    o_err = CERR_NONE;
    unique case (state_r)
      CS_IDLE: begin
        if (i_start) begin
          state_nxt = CS_CHECK;
        end
      end
      CS_CHECK: begin
        if (static_err != CERR_NONE) begin
          o_done = 1'b1;
          o_err = static_err;
          state_nxt = CS_IDLE;
        end else if (issue_ok) begin
          issue = 1'b1;
          state_nxt = direct_nxt ? CS_WAIT_RSP : CS_REQ;
        end else begin
          state_nxt = CS_WAIT;
        end
      end
      CS_WAIT: begin
        if (issue_ok) begin
          issue = 1'b1;
          state_nxt = direct_nxt ? CS_WAIT_RSP : CS_REQ;
        end
      end
      CS_REQ: begin
        if (i_host_gnt) begin
          state_nxt = CS_WAIT_RSP;
        end
      end
      CS_WAIT_RSP: begin
        if (rsp_any.valid) begin
          o_done = 1'b1;
          o_err = rsp_any.err;
          state_nxt = CS_IDLE;
        end
      end
      default: begin
        state_nxt = CS_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CS_IDLE;
      cmd_op_r <= CMD_NOP;
      cmd_tbl_r <= TBL_SID_WAY;
      cmd_index_r <= '0;
      cmd_inject_r <= '0;
      inject_r <= '0;
      host_req_r <= 1'b0;
      direct_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      direct_r <= issue && direct_nxt;

      // Injection is taken with the CMD write, like the rest of the command,
      // and reaches the bus only at the issue, which may be after the drain
      if (i_start) begin
        inject_r <= i_inject;
      end

      if (issue) begin
        cmd_op_r <= cmd_op_e'(i_op);
        cmd_tbl_r <= table_e'(i_tbl);
        cmd_index_r <= i_index;
        cmd_inject_r <= inject_r;
      end else if (rsp_done) begin
        cmd_op_r <= CMD_NOP;
      end

      if (issue && !direct_nxt) begin
        host_req_r <= 1'b1;
      end else if (i_host_gnt) begin
        host_req_r <= 1'b0;
      end
    end
  end

  // OUTPUTS
  always_comb begin
    o_cmd.op = cmd_op_r;
    o_cmd.tbl = cmd_tbl_r;
    o_cmd.index = cmd_index_r;
    o_cmd.inject = cmd_inject_r;
    o_cmd.wdata = i_wdata;
  end

  assign o_host_req = host_req_r;
  assign o_cmd_direct = direct_r;
  assign o_busy = state_r != CS_IDLE;
  assign o_load = rsp_done && (rsp_any.err == CERR_NONE) && read_op;
  assign o_rdata = rsp_any.rdata;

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

  localparam int unsigned RSP_TIMEOUT = 1024;

  logic               cmd_live;
  logic [        1:0] open_count_r;
  logic [       10:0] wait_count_r;
  logic [NUM_RSP-1:0] rsp_valid;

  assign cmd_live = (state_r == CS_REQ) || (state_r == CS_WAIT_RSP);

  always_comb begin
    for (int i = 0; i < NUM_RSP; i++) begin
      rsp_valid[i] = i_rsp[i].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_count_r <= '0;
      wait_count_r <= '0;
    end else begin
      open_count_r <= open_count_r + 2'(issue) - 2'(rsp_done);
      wait_count_r <= (state_r == CS_WAIT_RSP && !rsp_any.valid) ? wait_count_r + 11'd1 : '0;
    end
  end

  a_one_command :
  assert property (@(posedge i_clk) i_start |-> state_r == CS_IDLE);
  a_open_at_most_one :
  assert property (@(posedge i_clk) open_count_r <= 2'd1);
  a_cmd_stable :
  assert property (@(posedge i_clk) cmd_live && !rsp_any.valid |=> $stable(
      o_cmd
  ));
  a_rsp_expected :
  assert property (@(posedge i_clk)
    rsp_any.valid |-> state_r == CS_WAIT_RSP);
  a_rsp_single :
  assert property (@(posedge i_clk) $onehot0(rsp_valid));
  a_rsp_in_time :
  assert property (@(posedge i_clk) wait_count_r < 11'(RSP_TIMEOUT));
  a_req_hold :
  assert property (@(posedge i_clk)
    o_host_req && !i_host_gnt |=> o_host_req);
  a_direct_pulse :
  assert property (@(posedge i_clk) o_cmd_direct |=> !o_cmd_direct);
  a_direct_or_req :
  assert property (@(posedge i_clk) !(o_cmd_direct && o_host_req));
  a_issue_after_init :
  assert property (@(posedge i_clk) issue |-> i_init_done);
  a_init_stays_done :
  assert property (@(posedge i_clk) i_init_done |=> i_init_done);
  a_no_issue_in_drain :
  assert property (@(posedge i_clk) (issue && !direct_nxt) |-> (drain_r == '0));
`endif

endmodule
