// Meter op classes, stage flags, host command registers and the op pass-through.
module hm_meter_stage
  import hm_pkg::*;
  import hm_meter_pkg::*;
#(
    parameter int unsigned METERS  = NUM_METERS,
    parameter int unsigned ADDR_W  = 10,
    parameter int unsigned GROUPS  = NUM_ENVELOPES,
    parameter int unsigned GROUP_W = 8
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input op_t       i_op,
    input sid_res_t  i_sid,
    input flt_res_t  i_flt,
    input gate_res_t i_gate,
    input cmd_t      i_cmd,

    input logic [GROUPS-1:0] i_env_enable,

    // Read stage
    output logic     [ ADDR_W-1:0] o_rd_meter,
    output logic                   o_rd_grp,      // reads the group rows
    output logic     [GROUP_W-1:0] o_rd_group,
    output logic                   o_rd_st_op,
    output logic                   o_host,        // command on a meter table
    output cmd_err_e               o_host_err,
    output logic                   o_host_write,  // accepted commit or clear
    output logic                   o_cfg_read,
    output logic                   o_st_read,
    output logic                   o_desc,        // descriptor on a meter of this unit
    output logic     [        1:0] o_inject,

    // Stage flags
    output logic [  S_WB:S_RD+1][ADDR_W-1:0] o_meter,
    output logic [  S_WB:S_RD+1]             o_st_op,
    output logic [S_TIME:S_RD+1]             o_cfg_op,
    output logic [  S_WB:S_TIME]             o_commit,
    output logic                             o_step,       // time stage
    output logic                             o_scrub,      // time stage
    output logic                             o_color_ok,   // gate stage
    output logic                             o_clear,      // gate stage
    output logic                             o_desc_time,  // time stage
    output logic                             o_grp_op,     // time stage, host op on group rows

    // Op data
    output logic [TIME_W-1:0] o_time,     // time stage
    output logic [TIME_W-1:0] o_restart,  // time stage, t_last of a lost state row
    output logic [ LEN_W-1:0] o_length,   // time stage
    output logic              o_dei,      // gate stage

    // Command in flight
    output meter_cfg_t               o_cmt_cfg,
    output logic                     o_cmt_refill,
    output logic                     o_env_clear,   // clear on a member of an enabled group
    output logic       [LIMIT_W-1:0] o_cmt_cbs_nb,
    output logic       [LIMIT_W-1:0] o_cmt_ebs_nb,

    // Output stage
    output op_t       o_op,
    output sid_res_t  o_sid,
    output flt_res_t  o_flt,
    output gate_res_t o_gate
);

  localparam int unsigned BANK_W = $clog2(ENV_RANKS);
  localparam int unsigned ENV_ENABLE_BIT = $bits(env_cfg_t);  // enable bit of an envelope commit

  // OP CLASSES AT THE READ STAGE
  logic                    desc_use;
  logic                    sweep_use;
  logic                    scrub_use;
  logic                    host_mine;
  logic                    host_op_ok;
  logic                    host_idx_ok;
  logic                    host_range_ok;
  logic                    host_env_ok;
  cmd_err_e                host_err;
  logic                    host_ok;
  logic                    rd_commit;
  logic                    rd_clear;
  logic                    rd_cfg_read;
  logic                    rd_st_read;
  logic                    rd_st_op;
  logic                    rd_cfg_op;
  logic                    rd_step;
  logic                    rd_colorable;
  logic       [ADDR_W-1:0] rd_meter;
  meter_cfg_t              cmd_cfg;

  assign cmd_cfg = meter_cfg_t'(i_cmd.wdata[CFG_W-1:0]);

  assign desc_use = i_op.valid && (i_op.kind == OP_DESC) && !i_op.malformed && i_flt.meter_valid
      && (32'(i_flt.meter_id) < METERS);
  assign sweep_use = i_op.valid && (i_op.kind == OP_SWEEP) && (32'(i_op.index) < METERS);
  assign scrub_use = i_op.valid && (i_op.kind == OP_SCRUB) && (32'(i_op.index) < METERS);
  assign host_mine = i_op.valid && (i_op.kind == OP_HOST)
      && ((i_cmd.tbl == TBL_METER_CFG) || (i_cmd.tbl == TBL_METER_ST));

  always_comb begin
    host_op_ok = 1'b0;
    if (i_cmd.tbl == TBL_METER_CFG) begin
      host_op_ok = (i_cmd.op == CMD_READ) || (i_cmd.op == CMD_COMMIT);
    end else begin
      host_op_ok = (i_cmd.op == CMD_READ) || (i_cmd.op == CMD_CLEAR);
    end
  end

  assign host_idx_ok = (32'(i_cmd.index) < METERS);
  // The host interface checks these too; a refused command changes nothing
  assign host_range_ok = (i_cmd.op != CMD_COMMIT) || ((cmd_cfg.cir <= RATE_MAX)
      && (cmd_cfg.eir <= RATE_MAX) && (cmd_cfg.cbs <= BURST_MAX) && (cmd_cfg.ebs <= BURST_MAX));
  // A member of an enabled group must stay in the CIR/EIR mode with rates
  // the envelope saturation allows
  logic cmd_member;
  logic env_rates_ok;

  assign cmd_member = host_idx_ok && i_env_enable[GROUP_W'(32'(i_cmd.index)>>BANK_W)];
  assign env_rates_ok = (cmd_cfg.mode == MODE_MEF)
      && ((cmd_cfg.cir == '0) || (cmd_cfg.cir >= ENV_RATE_MIN))
      && ((cmd_cfg.eir == '0) || (cmd_cfg.eir >= ENV_RATE_MIN));
  assign host_env_ok = (i_cmd.op != CMD_COMMIT) || !cmd_member || env_rates_ok;

  assign host_err = !host_op_ok ? CERR_OP : !host_idx_ok ? CERR_INDEX
                  : !(host_range_ok && host_env_ok) ? CERR_RANGE : CERR_NONE;
  assign host_ok = host_mine && (host_err == CERR_NONE);

  assign rd_commit = host_ok && (i_cmd.tbl == TBL_METER_CFG) && (i_cmd.op == CMD_COMMIT);
  assign rd_cfg_read = host_ok && (i_cmd.tbl == TBL_METER_CFG) && (i_cmd.op == CMD_READ);
  assign rd_st_read = host_ok && (i_cmd.tbl == TBL_METER_ST) && (i_cmd.op == CMD_READ);
  assign rd_clear = host_ok && (i_cmd.tbl == TBL_METER_ST) && (i_cmd.op == CMD_CLEAR);

  // Every op that uses the state also reads the configuration and writes the
  // state back, a host read included, so the write-back is the single place
  // where a meter's state changes. A scrub is such an op without a time
  // step, and it holds the buckets, so its write-back only renews the code.
  assign rd_st_op = desc_use || sweep_use || scrub_use || rd_commit || rd_st_read || rd_clear;
  assign rd_cfg_op = rd_st_op || rd_cfg_read;
  assign rd_step = (desc_use && i_op.in_range) || sweep_use || rd_commit;
  assign rd_colorable = desc_use && !i_sid.ecc_err && !i_flt.ecc_err && !i_flt.sdu_fail
      && !i_flt.blocked;

  // Host ops on the envelope tables read the group rows for the envelope
  logic               env_host;
  logic [GROUP_W-1:0] env_group;

  assign env_host = i_op.valid && (i_op.kind == OP_HOST)
      && (((i_cmd.tbl == TBL_ENV_CFG) && (32'(i_cmd.index) < GROUPS))
      || ((i_cmd.tbl == TBL_ENV_ST) && (32'(i_cmd.index) < 2 * GROUPS)));
  assign env_group = (i_cmd.tbl == TBL_ENV_CFG) ? GROUP_W'(i_cmd.index)
      : GROUP_W'(32'(i_cmd.index) >> 1);

  // An envelope commit that sets the enable bit, an envelope reset and a
  // commit on a member of an enabled group report every member row of the
  // group. The envelope commit counts them also when it is refused later.
  logic env_members;
  logic rd_grp_op;

  assign env_members = env_host && (((i_cmd.tbl == TBL_ENV_CFG) && (i_cmd.op == CMD_COMMIT)
      && i_cmd.wdata[ENV_ENABLE_BIT]) || ((i_cmd.tbl == TBL_ENV_ST) && (i_cmd.op == CMD_RESET)));
  assign rd_grp_op = env_members || (rd_commit && cmd_member);

  always_comb begin
    if (i_op.kind == OP_DESC) begin
      rd_meter = ADDR_W'(i_flt.meter_id);
    end else if ((i_op.kind == OP_SWEEP) || (i_op.kind == OP_SCRUB)) begin
      rd_meter = ADDR_W'(i_op.index);
    end else begin
      rd_meter = ADDR_W'(i_cmd.index);
    end
  end

  assign o_rd_meter = rd_meter;
  assign o_rd_grp = rd_cfg_op || env_host;
  assign o_rd_group = env_host ? env_group : GROUP_W'(32'(rd_meter) >> BANK_W);
  assign o_rd_st_op = rd_st_op;
  assign o_host = host_mine;
  assign o_host_err = host_err;
  assign o_host_write = rd_commit || rd_clear;
  assign o_cfg_read = rd_cfg_read;
  assign o_st_read = rd_st_read;
  assign o_desc = desc_use;
  assign o_inject = i_cmd.inject;

  // STAGE FLAGS
  logic [  S_WB:S_RD+1]             st_op_r;
  logic [S_TIME:S_RD+1]             cfg_op_r;
  logic [S_TIME:S_RD+1]             step_r;
  logic [ S_PRE:S_RD+1]             color_ok_r;
  logic [  S_WB:S_RD+1]             commit_r;
  logic [ S_PRE:S_RD+1]             clear_r;
  logic [S_TIME:S_RD+1]             scrub_r;
  logic [S_TIME:S_RD+1]             desc_r;
  logic [S_TIME:S_RD+1]             grp_op_r;
  logic [  S_WB:S_RD+1][ADDR_W-1:0] meter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_WB; s++) begin
        st_op_r[s]  <= 1'b0;
        commit_r[s] <= 1'b0;
      end
      for (int s = S_RD + 1; s <= S_TIME; s++) begin
        cfg_op_r[s] <= 1'b0;
        step_r[s]   <= 1'b0;
        scrub_r[s]  <= 1'b0;
        desc_r[s]   <= 1'b0;
        grp_op_r[s] <= 1'b0;
      end
      for (int s = S_RD + 1; s <= S_PRE; s++) begin
        color_ok_r[s] <= 1'b0;
        clear_r[s] <= 1'b0;
      end
    end else begin
      st_op_r[S_RD+1] <= rd_st_op;
      cfg_op_r[S_RD+1] <= rd_cfg_op;
      step_r[S_RD+1] <= rd_step;
      color_ok_r[S_RD+1] <= rd_colorable;
      commit_r[S_RD+1] <= rd_commit;
      clear_r[S_RD+1] <= rd_clear;
      scrub_r[S_RD+1] <= scrub_use;
      desc_r[S_RD+1] <= desc_use;
      grp_op_r[S_RD+1] <= rd_grp_op;
      for (int s = S_RD + 2; s <= S_WB; s++) begin
        st_op_r[s]  <= st_op_r[s-1];
        commit_r[s] <= commit_r[s-1];
      end
      for (int s = S_RD + 2; s <= S_TIME; s++) begin
        cfg_op_r[s] <= cfg_op_r[s-1];
        step_r[s]   <= step_r[s-1];
        scrub_r[s]  <= scrub_r[s-1];
        desc_r[s]   <= desc_r[s-1];
        grp_op_r[s] <= grp_op_r[s-1];
      end
      for (int s = S_RD + 2; s <= S_PRE; s++) begin
        color_ok_r[s] <= color_ok_r[s-1];
        clear_r[s] <= clear_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    meter_r[S_RD+1] <= rd_meter;
    for (int s = S_RD + 2; s <= S_WB; s++) begin
      meter_r[s] <= meter_r[s-1];
    end
  end

  assign o_meter = meter_r;
  assign o_st_op = st_op_r;
  assign o_cfg_op = cfg_op_r;
  assign o_commit = commit_r[S_WB:S_TIME];
  assign o_step = step_r[S_TIME];
  assign o_scrub = scrub_r[S_TIME];
  assign o_desc_time = desc_r[S_TIME];
  assign o_grp_op = grp_op_r[S_TIME];
  assign o_color_ok = color_ok_r[S_PRE];
  assign o_clear = clear_r[S_PRE];

  // HOST COMMAND
  // hm_csr runs one command at a time, so one set of registers holds the
  // command in flight from the read stage to its response.
  meter_cfg_t               cmt_cfg_r;
  logic                     cmt_refill_r;
  logic       [LIMIT_W-1:0] cmt_cbs_nb_r;
  logic       [LIMIT_W-1:0] cmt_ebs_nb_r;

  always_ff @(posedge i_clk) begin
    if (rd_commit) begin
      cmt_cfg_r <= cmd_cfg;
      cmt_refill_r <= i_cmd.wdata[COMMIT_REFILL_BIT];
    end
    cmt_cbs_nb_r <= LIMIT_W'(cmt_cfg_r.cbs) * LIMIT_W'(NB_PER_BYTE);
    cmt_ebs_nb_r <= LIMIT_W'(cmt_cfg_r.ebs) * LIMIT_W'(NB_PER_BYTE);
  end

  // The enable of the group is stable while the clear is in flight, because
  // only a command changes it.
  logic clear_member_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_member_r <= 1'b0;
    end else if (rd_clear) begin
      clear_member_r <= cmd_member;
    end
  end

  assign o_cmt_cfg = cmt_cfg_r;
  assign o_cmt_refill = cmt_refill_r;
  assign o_env_clear = clear_member_r;
  assign o_cmt_cbs_nb = cmt_cbs_nb_r;
  assign o_cmt_ebs_nb = cmt_ebs_nb_r;

  // OP DATA DELAY
  logic [TIME_W-1:0] op_time_r[S_RD+1:S_TIME];
  logic [ LEN_W-1:0] op_len_r [S_RD+1:S_TIME];
  logic              op_dei_r [ S_RD+1:S_PRE];

  always_ff @(posedge i_clk) begin
    op_time_r[S_RD+1] <= i_op.time_ns;
    op_len_r[S_RD+1]  <= i_op.length;
    op_dei_r[S_RD+1]  <= i_op.dei;
    for (int s = S_RD + 2; s <= S_TIME; s++) begin
      op_time_r[s] <= op_time_r[s-1];
      op_len_r[s]  <= op_len_r[s-1];
    end
    for (int s = S_RD + 2; s <= S_PRE; s++) begin
      op_dei_r[s] <= op_dei_r[s-1];
    end
  end

  assign o_time = op_time_r[S_TIME];
  assign o_length = op_len_r[S_TIME];
  assign o_dei = op_dei_r[S_PRE];

  // PASS-THROUGH
  op_t       op_d_r  [ S_RD+1:S_OUT];
  logic      op_vld_r[ S_RD+1:S_OUT];
  sid_res_t  sid_d_r [ S_RD+1:S_OUT];
  flt_res_t  flt_d_r [ S_RD+1:S_OUT];
  gate_res_t gate_d_r[S_PRE+1:S_OUT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_OUT; s++) begin
        op_vld_r[s] <= 1'b0;
      end
    end else begin
      op_vld_r[S_RD+1] <= i_op.valid;
      for (int s = S_RD + 2; s <= S_OUT; s++) begin
        op_vld_r[s] <= op_vld_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_d_r[S_RD+1] <= i_op;
    sid_d_r[S_RD+1] <= i_sid;
    flt_d_r[S_RD+1] <= i_flt;
    gate_d_r[S_PRE+1] <= i_gate;
    for (int s = S_RD + 2; s <= S_OUT; s++) begin
      op_d_r[s]  <= op_d_r[s-1];
      sid_d_r[s] <= sid_d_r[s-1];
      flt_d_r[s] <= flt_d_r[s-1];
    end
    for (int s = S_PRE + 2; s <= S_OUT; s++) begin
      gate_d_r[s] <= gate_d_r[s-1];
    end
  end

  always_comb begin
    o_op = op_d_r[S_OUT];
    o_op.valid = op_vld_r[S_OUT];
  end

  assign o_sid  = sid_d_r[S_OUT];
  assign o_flt  = flt_d_r[S_OUT];
  assign o_gate = gate_d_r[S_OUT];

  // RESTART TIME
  // A lost state row restarts at the latest time that an in-range op
  // dispatched up to now can carry, so no op has stepped the meter past it
  // and the restart adds no refill.
  localparam logic [TIME_W-1:0] AHEAD = TIME_W'(1) << RANGE_AHEAD_LOG2;

  logic [TIME_W-1:0] restart_r;

  always_ff @(posedge i_clk) begin
    restart_r <= op_d_r[S_DEC].local_ns + AHEAD;
  end

  assign o_restart = restart_r;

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

  a_one_class :
  assert property (@(posedge i_clk) $onehot0(
      {desc_use, sweep_use, scrub_use, host_mine}
  ));
  a_host_one_kind :
  assert property (@(posedge i_clk) $onehot0(
      {rd_commit, rd_clear, rd_cfg_read, rd_st_read}
  ));
  a_accepted_no_error :
  assert property (@(posedge i_clk)
    (rd_commit || rd_clear || rd_cfg_read || rd_st_read) |-> (host_err == CERR_NONE));
  a_meter_in_range :
  assert property (@(posedge i_clk) rd_cfg_op |-> (32'(rd_meter) < METERS));
  a_step_uses_state :
  assert property (@(posedge i_clk) rd_step |-> rd_st_op);
  a_colored_is_desc :
  assert property (@(posedge i_clk) rd_colorable |-> desc_use);
  a_state_reads_cfg :
  assert property (@(posedge i_clk) rd_st_op |-> rd_cfg_op);
  a_out_of_range_no_step :
  assert property (@(posedge i_clk)
    (desc_use && !i_op.in_range) |-> !rd_step);
  a_group_op_not_meter_op :
  assert property (@(posedge i_clk) env_members |-> !rd_cfg_op);
  a_flags_follow_valid :
  assert property (@(posedge i_clk) (rd_cfg_op || host_mine) |-> i_op.valid);
`endif

endmodule
