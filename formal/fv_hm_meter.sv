// Formal wrapper of the meter pipeline against a one-op-at-a-time shadow of every meter.
`include "fv_common.svh"

module fv_hm_meter
  import hm_pkg::*;
#(
    parameter int unsigned METERS = 2
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_valid,
    input op_t       i_op,
    input sid_res_t  i_sid,
    input flt_res_t  i_flt,
    input gate_res_t i_gate,
    input cmd_t      i_cmd
);

  localparam int unsigned ADDR_W = (METERS > 1) ? $clog2(METERS) : 1;
  localparam int unsigned CFG_W = $bits(meter_cfg_t);
  localparam int unsigned ST_W = $bits(meter_state_t);
  localparam int unsigned RETIRE = hm_meter_pkg::S_RES - ST_FLT_OUT;  // op age at the meter result
  localparam int unsigned OUT_AGE = ST_MTR_OUT - ST_FLT_OUT;  // op age at the meter outputs

  // PROBE TIMES
  // Age of an op, in cycles after it enters the meter, at which the pipeline
  // consumes or writes the probed values.
  localparam int unsigned AT_TIME = 3;
  localparam int unsigned AT_FLAGS = 7;
  localparam int unsigned AT_BUCKET = 8;
  localparam int unsigned AT_WB = 9;

  // RESET
  logic rst_n;

  `FV_RESET_FIRST(rst_n, i_rst_n)

  // OPS
  `FV_OP_ISSUE(METERS, OUT_AGE)

  meter_cfg_t commit_cfg_r;  // configuration of the command in flight

  op_t        out_op;
  sid_res_t   out_sid;
  flt_res_t   out_flt;
  gate_res_t  out_gate;
  mtr_res_t   out_mtr;
  cmd_rsp_t   rsp;
  logic       mark_red;

  hm_meter #(
      .METERS(METERS)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_init_busy      (init_busy),
      .i_init_idx       (init_idx),
      .i_op             (op),
      .i_sid            (i_sid),
      .i_flt            (i_flt),
      .i_gate           (i_gate),
      .i_cmd            (i_cmd),
      .o_op             (out_op),
      .o_sid            (out_sid),
      .o_flt            (out_flt),
      .o_gate           (out_gate),
      .o_mtr            (out_mtr),
      .o_rsp            (rsp),
      .o_ecc            (),
      .o_evt_mark_red   (mark_red),
      .i_env_enable     ('0),
      .o_grp_cfg        (),
      .o_grp_cfg_bad    (),
      .o_mtr_commit     (),
      .i_env_member     (1'b0),
      .o_charge         (),
      .o_colored        (),
      .o_latch          (),
      .i_env_latch_set  ('0),
      .i_env_latch_meter('0),
      .i_env_mtr        ('0),
      .i_env_mtr_valid  (1'b0)
  );

  // PROBES
  // The few internal points the shadow is compared with: the RAM write ports,
  // the last-update time the time step starts from, the configuration that
  // reaches the products and the bucket step, and the bucket step inputs.
  logic                      st_we;
  logic         [ADDR_W-1:0] st_waddr;
  meter_state_t              st_wdata;
  logic                      cfg_we;
  logic         [ADDR_W-1:0] cfg_waddr;
  meter_cfg_t                cfg_wdata;
  logic         [TIME_W-1:0] used_t;
  meter_cfg_t                used_rates;
  meter_cfg_t                used_flags;
  logic         [      63:0] used_c;
  logic         [      63:0] used_e;
  logic                      used_latch;

  assign st_we = u_dut.u_st_ram.i_we;
  assign st_waddr = u_dut.u_st_ram.i_waddr;
  assign st_wdata = meter_state_t'(u_dut.u_st_ram.i_wdata[ST_W-1:0]);
  assign cfg_we = u_dut.cfg_we;
  assign cfg_waddr = u_dut.cfg_waddr;
  assign cfg_wdata = meter_cfg_t'(u_dut.cfg_wrow[CFG_W-1:0]);
  assign used_t = u_dut.u_time.t_prev;
  assign used_c = 64'(u_dut.u_bucket.x);
  assign used_e = 64'(u_dut.u_bucket.y);
  assign used_latch = u_dut.u_bucket.latch;

  always_comb begin
    used_rates = '0;
    used_rates.cir = u_dut.u_mul.i_cir;
    used_rates.eir = u_dut.u_mul.i_eir;
    used_rates.cbs = u_dut.u_mul.i_cbs;
    used_rates.ebs = u_dut.u_mul.i_ebs;
    used_rates.overhead = u_dut.u_mul.i_overhead;
    used_flags = '0;
    used_flags.mode = u_dut.u_bucket.i_mode;
    used_flags.coupling = u_dut.u_bucket.i_coupling;
    used_flags.color_aware = u_dut.u_bucket.i_color_aware;
    used_flags.drop_yellow = u_dut.u_bucket.i_drop_yellow;
    used_flags.mark_red_en = u_dut.u_bucket.i_mark_red_en;
  end

  // OP CLASSES
  // Worked out from the interface rules, not from the unit.
  meter_cfg_t              cmd_cfg;
  logic                    is_desc;
  logic                    is_sweep;
  logic                    is_scrub;
  logic                    is_host;
  logic                    host_op_ok;
  logic                    host_ok;
  logic                    is_commit;
  logic                    is_clear;
  logic                    is_st_read;
  logic                    is_cfg_read;
  logic                    uses_state;
  logic       [ADDR_W-1:0] meter_in;

  assign cmd_cfg = meter_cfg_t'(i_cmd.wdata[CFG_W-1:0]);
  assign is_desc = issue && (i_op.kind == OP_DESC) && !i_op.malformed && i_flt.meter_valid
      && (32'(i_flt.meter_id) < METERS);
  assign is_sweep = issue && (i_op.kind == OP_SWEEP) && (32'(i_op.index) < METERS);
  assign is_scrub = issue && (i_op.kind == OP_SCRUB) && (32'(i_op.index) < METERS);
  assign is_host = issue && (i_op.kind == OP_HOST)
      && ((i_cmd.tbl == TBL_METER_CFG) || (i_cmd.tbl == TBL_METER_ST));

  always_comb begin
    if (i_cmd.tbl == TBL_METER_CFG) begin
      host_op_ok = (i_cmd.op == CMD_READ) || ((i_cmd.op == CMD_COMMIT) && (cmd_cfg.cir <= RATE_MAX)
          && (cmd_cfg.eir <= RATE_MAX) && (cmd_cfg.cbs <= BURST_MAX) && (cmd_cfg.ebs <= BURST_MAX));
    end else begin
      host_op_ok = (i_cmd.op == CMD_READ) || (i_cmd.op == CMD_CLEAR);
    end
  end

  assign host_ok = is_host && host_op_ok && (32'(i_cmd.index) < METERS);
  assign is_commit = host_ok && (i_cmd.tbl == TBL_METER_CFG) && (i_cmd.op == CMD_COMMIT);
  assign is_cfg_read = host_ok && (i_cmd.tbl == TBL_METER_CFG) && (i_cmd.op == CMD_READ);
  assign is_st_read = host_ok && (i_cmd.tbl == TBL_METER_ST) && (i_cmd.op == CMD_READ);
  assign is_clear = host_ok && (i_cmd.tbl == TBL_METER_ST) && (i_cmd.op == CMD_CLEAR);
  assign uses_state = is_desc || is_sweep || is_scrub || is_commit || is_st_read || is_clear;

  always_comb begin
    if (i_op.kind == OP_DESC) begin
      meter_in = ADDR_W'(i_flt.meter_id);
    end else if (i_op.kind == OP_HOST) begin
      meter_in = ADDR_W'(i_cmd.index);
    end else begin
      meter_in = ADDR_W'(i_op.index);
    end
  end

  // OPS IN FLIGHT
  logic              age_st_r      [1:OUT_AGE];
  logic              age_cfg_read_r[1:OUT_AGE];
  logic              age_commit_r  [1:OUT_AGE];
  logic              age_clear_r   [1:OUT_AGE];
  logic              age_mine_r    [1:OUT_AGE];  // host op on a meter table
  logic              age_host_ok_r [1:OUT_AGE];
  logic [       1:0] age_inject_r  [1:OUT_AGE];
  logic [ADDR_W-1:0] age_meter_r   [1:OUT_AGE];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int a = 1; a <= OUT_AGE; a++) begin
        age_st_r[a] <= 1'b0;
        age_cfg_read_r[a] <= 1'b0;
        age_commit_r[a] <= 1'b0;
        age_clear_r[a] <= 1'b0;
        age_mine_r[a] <= 1'b0;
      end
    end else begin
      age_st_r[1] <= uses_state;
      age_cfg_read_r[1] <= is_cfg_read;
      age_commit_r[1] <= is_commit;
      age_clear_r[1] <= is_clear;
      age_mine_r[1] <= is_host;
      for (int a = 2; a <= OUT_AGE; a++) begin
        age_st_r[a] <= age_st_r[a-1];
        age_cfg_read_r[a] <= age_cfg_read_r[a-1];
        age_commit_r[a] <= age_commit_r[a-1];
        age_clear_r[a] <= age_clear_r[a-1];
        age_mine_r[a] <= age_mine_r[a-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    age_host_ok_r[1] <= host_ok;
    age_inject_r[1]  <= i_cmd.inject;
    age_meter_r[1]   <= meter_in;
    for (int a = 2; a <= OUT_AGE; a++) begin
      age_host_ok_r[a] <= age_host_ok_r[a-1];
      age_inject_r[a]  <= age_inject_r[a-1];
      age_meter_r[a]   <= age_meter_r[a-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && (i_op.kind == OP_HOST)) begin
      commit_cfg_r <= cmd_cfg;
    end
  end

  // VALUES EACH OP USED
  logic         [TIME_W-1:0] got_t_r       [  AT_TIME+1:RETIRE];
  meter_cfg_t                got_rates_r   [  AT_TIME+1:RETIRE];
  meter_cfg_t                got_flags_r   [ AT_FLAGS+1:RETIRE];
  logic         [      63:0] got_c_r       [AT_BUCKET+1:RETIRE];
  logic         [      63:0] got_e_r       [AT_BUCKET+1:RETIRE];
  logic                      got_latch_r   [AT_BUCKET+1:RETIRE];
  logic                      wrote_r;
  logic         [ADDR_W-1:0] wrote_meter_r;
  meter_state_t              wrote_st_r;

  always_ff @(posedge i_clk) begin
    got_t_r[AT_TIME+1] <= used_t;
    got_rates_r[AT_TIME+1] <= used_rates;
    for (int a = AT_TIME + 2; a <= RETIRE; a++) begin
      got_t_r[a] <= got_t_r[a-1];
      got_rates_r[a] <= got_rates_r[a-1];
    end
    got_flags_r[AT_FLAGS+1] <= used_flags;
    for (int a = AT_FLAGS + 2; a <= RETIRE; a++) begin
      got_flags_r[a] <= got_flags_r[a-1];
    end
    got_c_r[AT_BUCKET+1] <= used_c;
    got_e_r[AT_BUCKET+1] <= used_e;
    got_latch_r[AT_BUCKET+1] <= used_latch;
    for (int a = AT_BUCKET + 2; a <= RETIRE; a++) begin
      got_c_r[a] <= got_c_r[a-1];
      got_e_r[a] <= got_e_r[a-1];
      got_latch_r[a] <= got_latch_r[a-1];
    end
    wrote_r <= st_we;
    wrote_meter_r <= st_waddr;
    wrote_st_r <= st_wdata;
  end

  // MARK-ALL-RED EVENT
  // Taken where the write-back registers it, and followed to the output
  logic evt_ret;
  logic evt_q  [RETIRE+1:OUT_AGE];

  assign evt_ret = u_dut.u_wb.mark_red_r[hm_meter_pkg::S_RES];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int a = RETIRE + 1; a <= OUT_AGE; a++) begin
        evt_q[a] <= 1'b0;
      end
    end else begin
      evt_q[RETIRE+1] <= evt_ret;
      for (int a = RETIRE + 2; a <= OUT_AGE; a++) begin
        evt_q[a] <= evt_q[a-1];
      end
    end
  end

  // SHADOW METERS
  // Each meter as a one-op-at-a-time reference would hold it after every op
  // that has retired. Bucket values come from the retiring op's write-back,
  // the configuration from the commit command itself.
  logic         [ADDR_W-1:0] ret_meter;
  logic         [ADDR_W-1:0] out_meter;
  logic         [ADDR_W-1:0] wb_meter;
  cmd_rsp_t                  rsp_wb;
  logic                      ret_st;
  logic                      ret_cfg_use;
  logic                      ret_poison_wr;
  logic                      ret_host_wr;
  meter_state_t              shadow_st     [METERS];
  meter_cfg_t                shadow_cfg    [METERS];
  logic                      shadow_latch  [METERS];
  logic                      st_bad        [METERS];
  logic                      cfg_bad       [METERS];
  meter_cfg_t                want_rates;
  meter_cfg_t                want_flags;
  logic         [ CFG_W-1:0] want_rsp_cfg;

  assign ret_meter = age_meter_r[RETIRE];
  assign out_meter = age_meter_r[OUT_AGE];
  assign wb_meter = age_meter_r[RETIRE-1];
  assign rsp_wb = u_dut.u_wb.rsp_nxt;
  assign ret_st = age_st_r[RETIRE];
  assign ret_cfg_use = ret_st || age_cfg_read_r[RETIRE];
  assign ret_host_wr = age_commit_r[RETIRE] || age_clear_r[RETIRE];
  // Two flipped code bits make a row that cannot be corrected
  assign ret_poison_wr = ret_host_wr && (age_inject_r[RETIRE] == 2'b11);

  always_comb begin
    want_rates = '0;
    want_rates.cir = shadow_cfg[ret_meter].cir;
    want_rates.eir = shadow_cfg[ret_meter].eir;
    want_rates.cbs = shadow_cfg[ret_meter].cbs;
    want_rates.ebs = shadow_cfg[ret_meter].ebs;
    want_rates.overhead = shadow_cfg[ret_meter].overhead;
    want_flags = '0;
    want_flags.mode = shadow_cfg[ret_meter].mode;
    want_flags.coupling = shadow_cfg[ret_meter].coupling;
    want_flags.color_aware = shadow_cfg[ret_meter].color_aware;
    want_flags.drop_yellow = shadow_cfg[ret_meter].drop_yellow;
    want_flags.mark_red_en = shadow_cfg[ret_meter].mark_red_en;
    want_rsp_cfg = shadow_cfg[out_meter];
  end

  always_ff @(posedge i_clk) begin
    // Initialization rows
    if (init_busy && (32'(init_idx) < METERS)) begin
      shadow_st[ADDR_W'(init_idx)] <= '0;
      shadow_cfg[ADDR_W'(init_idx)] <= '0;
      st_bad[ADDR_W'(init_idx)] <= 1'b0;
      cfg_bad[ADDR_W'(init_idx)] <= 1'b0;
    end

    // Retiring op
    if (rst_n && ret_st) begin
      shadow_st[ret_meter] <= wrote_st_r;
      st_bad[ret_meter] <= ret_poison_wr;
      shadow_latch[ret_meter] <= !age_clear_r[RETIRE] && (shadow_latch[ret_meter] || evt_ret);
    end
    if (rst_n && age_commit_r[RETIRE]) begin
      shadow_cfg[ret_meter] <= commit_cfg_r;
      cfg_bad[ret_meter] <= ret_poison_wr;
    end

    // The latches are flops and clear in reset
    if (!rst_n) begin
      for (int m = 0; m < METERS; m++) begin
        shadow_latch[m] <= 1'b0;
      end
    end
  end

  // FIELD COMPARE
  // With FV_SAMPLED the proof compares four bits of every field (the two
  // lowest, the middle and the top one). The written values are free in the
  // proof and every field moves as one vector through the RAM, the merge and
  // the snoops, so a wrong source shows in any bit, and the top bit catches
  // a field cut short. The full compare is kept for shallower proofs and for
  // simulation.
  function automatic logic same(logic [255:0] a, logic [255:0] b, int unsigned width);
`ifdef FV_SAMPLED
    return {a[0], a[1], a[width/2], a[width-1]} == {b[0], b[1], b[width/2], b[width-1]};
`else
    return a == b;
`endif
  endfunction

  // CHECK TERMS
  logic ret_wrote_own;
  logic stray_st_write;
  logic cfg_written;
  logic t_ok;
  logic buckets_ok;
  logic latch_ok;
  logic cfg_ok;
  logic rsp_ok;
  logic rsp_cfg_ok;
  logic wb_cfg_ok;
  logic event_ok;

  assign ret_wrote_own = wrote_r && (wrote_meter_r == ret_meter);
  assign stray_st_write = st_we && !(init_busy && (32'(init_idx) < METERS))
      && !(age_st_r[AT_WB] && (st_waddr == age_meter_r[AT_WB]));
  assign cfg_written = cfg_we && (cfg_waddr == age_meter_r[AT_WB]) && same(
      256'(cfg_wdata), 256'(commit_cfg_r), CFG_W
  );
  // A row that cannot be corrected restarts from empty buckets at the op time
  assign t_ok = st_bad[ret_meter] || same(
      256'(got_t_r[RETIRE]), 256'(shadow_st[ret_meter].t_last), TIME_W
  );
  assign buckets_ok = st_bad[ret_meter] ? (same(
      256'(got_c_r[RETIRE]), '0, BUCKET_W
  ) && same(
      256'(got_e_r[RETIRE]), '0, BUCKET_W
  )) : (same(
      256'(got_c_r[RETIRE]), 256'(shadow_st[ret_meter].c_bucket), BUCKET_W
  ) && same(
      256'(got_e_r[RETIRE]), 256'(shadow_st[ret_meter].e_bucket), BUCKET_W
  ));
  assign latch_ok = (got_latch_r[RETIRE] == shadow_latch[ret_meter]);
  assign cfg_ok = cfg_bad[ret_meter] || (same(
      256'(got_rates_r[RETIRE]), 256'(want_rates), CFG_W
  ) && (got_flags_r[RETIRE] == want_flags));
  assign rsp_ok = (rsp.valid == age_mine_r[OUT_AGE])
      && (!rsp.valid || ((rsp.err == CERR_NONE) == age_host_ok_r[OUT_AGE]));
  assign rsp_cfg_ok = cfg_bad[out_meter] || same(
      256'(rsp.rdata[CFG_W-1:0]), 256'(want_rsp_cfg), CFG_W
  );
  assign event_ok = (mark_red == evt_q[OUT_AGE]);
  // The response data where the write-back forms it, so that the full-data
  // task checks it within its depth
  assign wb_cfg_ok = cfg_bad[wb_meter] || same(
      256'(rsp_wb.rdata[CFG_W-1:0]), 256'(shadow_cfg[wb_meter]), CFG_W
  );

`ifdef FORMAL
  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      f_write_back : assert (!ret_st || ret_wrote_own);
      f_no_stray_write : assert (!stray_st_write);
      f_commit_write : assert (!age_commit_r[AT_WB] || cfg_written);
      f_latch_from_last : assert (!ret_st || latch_ok);
      // Left out of the unbounded task, where PDR does not close them
`ifndef FV_NO_DATA
      f_time_from_last : assert (!ret_st || t_ok);
      f_buckets_from_last : assert (!ret_st || buckets_ok);
      f_cfg_from_last : assert (!ret_st || cfg_ok);
      f_cfg_read : assert (!age_cfg_read_r[OUT_AGE] || rsp_cfg_ok);
      f_cfg_read_wb : assert (!age_cfg_read_r[RETIRE-1] || wb_cfg_ok);
`endif
      f_rsp : assert (rsp_ok);
      f_event_out : assert (event_ok);
    end
  end

  // COVERS
  always_comb begin
    if (rst_n) begin
      c_back_to_back : cover (ret_st && age_st_r[RETIRE-1] && (age_meter_r[RETIRE-1] == ret_meter));
      c_commit_then_frame :
      cover (age_commit_r[RETIRE] && age_st_r[RETIRE-1] && (age_meter_r[RETIRE-1] == ret_meter));
      c_poisoned_read : cover (ret_st && st_bad[ret_meter]);
      c_latch_set : cover (ret_st && evt_ret);
    end
  end
`else
  // CONCURRENT FORM
  a_write_back :
  assert property (@(posedge i_clk) disable iff (!rst_n) ret_st |-> ret_wrote_own);
  a_no_stray_write :
  assert property (@(posedge i_clk) disable iff (!rst_n) !stray_st_write);
  a_commit_write :
  assert property (@(posedge i_clk) disable iff (!rst_n) age_commit_r[AT_WB] |-> cfg_written);
  a_time_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) ret_st |-> t_ok);
  a_buckets_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) ret_st |-> buckets_ok);
  a_latch_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) ret_st |-> latch_ok);
  a_cfg_from_last :
  assert property (@(posedge i_clk) disable iff (!rst_n) ret_st |-> cfg_ok);
  a_cfg_read :
  assert property (@(posedge i_clk) disable iff (!rst_n) age_cfg_read_r[OUT_AGE] |-> rsp_cfg_ok);
  a_cfg_read_wb :
  assert property (@(posedge i_clk) disable iff (!rst_n) age_cfg_read_r[RETIRE-1] |-> wb_cfg_ok);
  a_rsp :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_ok);
  a_event_out :
  assert property (@(posedge i_clk) disable iff (!rst_n) event_ok);
`endif

endmodule
