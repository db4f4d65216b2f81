// Meter write-back, mark-all-red latches, host responses and frame results.
module hm_meter_wb
  import hm_pkg::*;
  import hm_meter_pkg::*;
#(
    parameter int unsigned METERS = NUM_METERS,
    parameter int unsigned ADDR_W = 10
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_busy,
    input logic [INDEX_W-1:0] i_init_idx,

    // Read stage
    input logic     i_host,      // command on a meter table
    input cmd_err_e i_host_err,
    input logic     i_cfg_read,
    input logic     i_st_read,
    input logic     i_desc,      // descriptor on a meter of this unit

    // Time stage
    input meter_cfg_t              i_cfg,
    input logic       [ADDR_W-1:0] i_cfg_meter,
    input logic                    i_fix_cfg,    // corrected configuration row to write

    // Write-back stage
    input logic                      i_st_op,
    input logic                      i_commit,
    input logic       [  ADDR_W-1:0] i_meter,
    input logic                      i_reinit,
    input logic                      i_hold,
    input logic       [BUCKET_W-1:0] i_c,
    input logic       [BUCKET_W-1:0] i_e,
    input logic       [  TIME_W-1:0] i_t,
    input logic                      i_latch,
    input logic                      i_metered,
    input color_e                    i_color,
    input logic                      i_drop,
    input logic                      i_latch_set,
    input meter_cfg_t                i_cmt_cfg,
    input logic       [         1:0] i_inject,

    // Envelope
    input logic     [ENV_RANKS-1:0] i_lane_event,    // lane k from stage S_LANE + k
    input mtr_res_t                 i_env_mtr,       // stage S_ENV_RES
    input logic                     i_env_mtr_valid,

    // RAM write ports
    output logic                 o_init_wr,
    output logic                 o_st_we,
    output logic [   ADDR_W-1:0] o_st_waddr,
    output logic [ ST_ROW_W-1:0] o_st_wrow,
    output logic                 o_cfg_we,
    output logic [   ADDR_W-1:0] o_cfg_waddr,
    output logic [CFG_ROW_W-1:0] o_cfg_wrow,

    // Output stage
    output mtr_res_t o_mtr,
    output cmd_rsp_t o_rsp,
    output logic     o_evt_mark_red
);

  // HOST AND RESULT FLAGS
  logic     host_r     [S_RD+1:S_WB];
  logic     rd_cfg_r   [S_RD+1:S_WB];
  logic     rd_st_r    [S_RD+1:S_WB];
  logic     desc_r     [S_RD+1:S_WB];
  cmd_err_e host_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_WB; s++) begin
        host_r[s]   <= 1'b0;
        rd_cfg_r[s] <= 1'b0;
        rd_st_r[s]  <= 1'b0;
        desc_r[s]   <= 1'b0;
      end
    end else begin
      host_r[S_RD+1]   <= i_host;
      rd_cfg_r[S_RD+1] <= i_cfg_read;
      rd_st_r[S_RD+1]  <= i_st_read;
      desc_r[S_RD+1]   <= i_desc;
      for (int s = S_RD + 2; s <= S_WB; s++) begin
        host_r[s]   <= host_r[s-1];
        rd_cfg_r[s] <= rd_cfg_r[s-1];
        rd_st_r[s]  <= rd_st_r[s-1];
        desc_r[s]   <= desc_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_err_r <= CERR_NONE;
    end else if (i_host) begin
      host_err_r <= i_host_err;
    end
  end

  // WRITE-BACK
  // A scrub fix of a configuration row loses the port to a commit writing
  // back in the same cycle, and the next pass finds the row.
  logic                          init_wr;
  logic                          cfg_fix;
  meter_state_t                  st_wdata;
  logic         [ ST_CODE_W-1:0] st_wcode;
  logic         [ ST_CODE_W-1:0] st_wcode_flip;
  meter_cfg_t                    cfg_wdata;
  logic         [CFG_CODE_W-1:0] cfg_wcode;
  logic         [CFG_CODE_W-1:0] cfg_wcode_flip;

  assign init_wr = i_init_busy && (32'(i_init_idx) < METERS);
  assign cfg_fix = i_fix_cfg && !i_commit && !init_wr;
  assign o_init_wr = init_wr;
  assign o_st_we = init_wr || i_st_op;
  assign o_st_waddr = init_wr ? ADDR_W'(i_init_idx) : i_meter;
  assign o_cfg_we = init_wr || i_commit || cfg_fix;
  assign o_cfg_waddr = cfg_fix ? i_cfg_meter : o_st_waddr;

  always_comb begin
    st_wdata = '0;
    cfg_wdata = '0;
    st_wcode_flip = '0;
    cfg_wcode_flip = '0;
    if (!init_wr) begin
      st_wdata.c_bucket = i_c;
      st_wdata.e_bucket = i_e;
      st_wdata.t_last = i_t;
      cfg_wdata = cfg_fix ? i_cfg : i_cmt_cfg;
      if (host_r[S_WB] && !rd_st_r[S_WB]) begin
        st_wcode_flip  = ST_CODE_W'(i_inject);
        cfg_wcode_flip = cfg_fix ? '0 : CFG_CODE_W'(i_inject);
      end
    end
  end

  hm_ecc_enc #(
      .DATA_W(ST_W)
  ) u_st_enc (
      .i_data(st_wdata),
      .o_code(st_wcode)
  );

  hm_ecc_enc #(
      .DATA_W(CFG_W)
  ) u_cfg_enc (
      .i_data(cfg_wdata),
      .o_code(cfg_wcode)
  );

  assign o_st_wrow  = {st_wcode ^ st_wcode_flip, st_wdata};
  assign o_cfg_wrow = {cfg_wcode ^ cfg_wcode_flip, cfg_wdata};

  // RESPONSE AND RESULT
  meter_cfg_t host_cfg_r;
  cmd_rsp_t   rsp_nxt;

  always_ff @(posedge i_clk) begin
    if (rd_cfg_r[S_TIME]) begin
      host_cfg_r <= i_cfg;
    end
  end

  always_comb begin
    rsp_nxt = '0;
    if (host_r[S_WB]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = host_err_r;
      if (rd_cfg_r[S_WB]) begin
        rsp_nxt.rdata = DATA_W'(host_cfg_r);
      end else if (rd_st_r[S_WB]) begin
        rsp_nxt.rdata = DATA_W'({i_latch, i_c, i_e, i_t});
      end
    end
  end

  // OUTPUT DELAY
  // One host command is in flight, so its response waits in one register
  // while only the valid bit travels to the output stage. The gated response
  // is registered before the port, because the valid bit fans out to every
  // bit and the gates behind it missed the unit output budget.
  cmd_rsp_t rsp_hold_r;
  cmd_rsp_t rsp_out_r;
  logic     rsp_vld_r  [  S_RES:S_OUT-1];
  mtr_res_t mtr_r      [S_RES:S_ENV_RES];
  mtr_res_t mtr_out_r;
  logic     mark_red_r [    S_RES:S_OUT];

  always_ff @(posedge i_clk) begin
    if (rsp_nxt.valid) begin
      rsp_hold_r <= rsp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RES; s <= S_OUT - 1; s++) begin
        rsp_vld_r[s] <= 1'b0;
      end
      for (int s = S_RES; s <= S_OUT; s++) begin
        mark_red_r[s] <= 1'b0;
      end
      rsp_out_r <= '0;
      for (int s = S_RES; s <= S_ENV_RES; s++) begin
        mtr_r[s] <= '0;
      end
      mtr_out_r <= '0;
    end else begin
      rsp_vld_r[S_RES] <= rsp_nxt.valid;
      mtr_r[S_RES].metered <= i_metered;
      mtr_r[S_RES].color <= i_color;
      mtr_r[S_RES].drop <= i_drop;
      mtr_r[S_RES].ecc_err <= desc_r[S_WB] && (i_reinit || i_hold);
      mark_red_r[S_RES] <= i_latch_set;
      for (int s = S_RES + 1; s <= S_OUT - 1; s++) begin
        rsp_vld_r[s] <= rsp_vld_r[s-1];
      end
      rsp_out_r <= rsp_vld_r[S_OUT-1] ? rsp_hold_r : '0;
      for (int s = S_RES + 1; s <= S_OUT; s++) begin
        mark_red_r[s] <= mark_red_r[s-1];
        if ((s > S_LANE) && (s <= S_LANE + ENV_RANKS)) begin
          mark_red_r[s] <= mark_red_r[s-1] || i_lane_event[s-S_LANE-1];
        end
      end
      for (int s = S_RES + 1; s <= S_ENV_RES; s++) begin
        mtr_r[s] <= mtr_r[s-1];
      end
      mtr_out_r <= i_env_mtr_valid ? i_env_mtr : mtr_r[S_ENV_RES];
    end
  end

  assign o_rsp = rsp_out_r;
  assign o_mtr = mtr_out_r;
  assign o_evt_mark_red = mark_red_r[S_OUT];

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

  logic [       1:0] host_open;
  logic [ADDR_W-1:0] meter_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_open <= '0;
    end else begin
      host_open <= host_open + 2'(i_host) - 2'(o_rsp.valid);
    end
  end

  always_ff @(posedge i_clk) begin
    meter_q <= i_meter;
  end

  a_one_host_op :
  assert property (@(posedge i_clk) host_open <= 2'd1);
  a_rsp_for_host_op :
  assert property (@(posedge i_clk) o_rsp.valid |-> (host_open == 2'd1));
  a_rsp_one_cycle :
  assert property (@(posedge i_clk) o_rsp.valid |=> !o_rsp.valid);
  a_rsp_zero_idle :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
  // The delayed outputs against their values at the write-back, once the
  // reset has passed through the delay
  logic     [5:0] settled_q;
  mtr_res_t       verdict_res;

  assign verdict_res = mtr_r[S_RES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_q <= '0;
    end else if (32'(settled_q) <= S_OUT - S_WB) begin
      settled_q <= settled_q + 6'd1;
    end
  end

  a_verdict_delayed :
  assert property (@(posedge i_clk)
    ((32'(settled_q) > S_OUT - S_WB) && !$past(i_env_mtr_valid))
        |-> (o_mtr == $past(verdict_res, S_OUT - S_RES)));
  a_env_verdict :
  assert property (@(posedge i_clk)
    ((32'(settled_q) > S_OUT - S_WB) && $past(i_env_mtr_valid)) |-> (o_mtr == $past(i_env_mtr)));
  a_rsp_delayed :
  assert property (@(posedge i_clk)
    (32'(settled_q) > S_OUT - S_WB) |-> (o_rsp == $past(rsp_nxt, S_OUT - S_WB)));
  a_latch_set_needs_red :
  assert property (@(posedge i_clk)
    i_latch_set |-> (i_metered && (i_color == COLOR_RED) && i_latch));
  a_metered_is_desc :
  assert property (@(posedge i_clk) i_metered |-> desc_r[S_WB]);
  a_one_cfg_writer :
  assert property (@(posedge i_clk) $onehot0({init_wr, i_commit, cfg_fix}));
  a_commit_writes_state :
  assert property (@(posedge i_clk) i_commit |-> i_st_op);

  c_commit_then_frame :
  cover property (@(posedge i_clk)
    i_commit ##1 (desc_r[S_WB] && (i_meter == meter_q)));
`endif

endmodule
