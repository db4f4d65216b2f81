// Asynchronous traffic shaping: scheduler and group tables, ATS time and the eligibility step.
module hm_ats
  import hm_pkg::*;
#(
    parameter int unsigned SCHEDS = NUM_ATS_SCHEDS,
    parameter int unsigned GROUPS = NUM_ATS_GROUPS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_init_busy,
    input  logic [    INDEX_W-1:0] i_init_idx,
    input  op_t                    i_op_lin,
    input  op_t                    i_op_flt,
    input  flt_res_t               i_flt,
    input  op_t                    i_op_act,
    input  logic                   i_act_pass,
    input  cmd_t                   i_cmd,
    input  logic                   i_ptp_step,
    input  logic [  ATS_INC_W-1:0] i_ats_inc,
    input  logic                   i_ats_load,
    input  logic [ ATS_TIME_W-1:0] i_ats_load_value,
    output logic [ ATS_TIME_W-1:0] o_ats_time,
    output logic [   ATS_NS_W-1:0] o_ats_ns,
    output ats_res_t               o_ats,
    output cmd_rsp_t               o_rsp,
    output ecc_rep_t               o_ecc,
    output logic                   o_evt_discard
);

  logic unused_inputs;
  assign unused_inputs = ^{i_init_busy, i_init_idx, i_op_lin, i_op_flt, i_flt, i_op_act,
      i_act_pass, i_cmd, i_ptp_step, SCHEDS, GROUPS};

  logic [ATS_TIME_W-1:0] time_r;
  logic [ATS_TIME_W-1:0] time_nxt;
  logic [  ATS_NS_W-1:0] ns_r;

  assign time_nxt = i_ats_load ? i_ats_load_value : time_r + ATS_TIME_W'(i_ats_inc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
      ns_r   <= '0;
    end else begin
      time_r <= time_nxt;
      ns_r   <= time_nxt[ATS_TIME_W-1:ATS_FRAC];
    end
  end

  assign o_ats_time = time_r;
  assign o_ats_ns = ns_r;
  assign o_ats = '0;
  assign o_rsp = '0;
  assign o_ecc = '0;
  assign o_evt_discard = 1'b0;

endmodule
