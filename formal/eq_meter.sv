// Miter of hm_meter and a copy with one planted fault, for equivalence proofs.
`include "fv_common.svh"

module eq_meter
  import hm_pkg::*;
#(
    parameter int unsigned METERS = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_init_busy,
    input logic      [INDEX_W-1:0] i_init_idx,
    input op_t                     i_op,
    input sid_res_t                i_sid,
    input flt_res_t                i_flt,
    input gate_res_t               i_gate,
    input cmd_t                    i_cmd
);

  // ORIGINAL
  op_t                                     gold_op;
  sid_res_t                                gold_sid;
  flt_res_t                                gold_flt;
  gate_res_t                               gold_gate;
  mtr_res_t                                gold_mtr;
  cmd_rsp_t                                gold_rsp;
  ecc_rep_t                                gold_ecc;
  logic                                    gold_mark_red;
  meter_cfg_t [             ENV_RANKS-1:0] gold_grp_cfg;
  logic       [             ENV_RANKS-1:0] gold_grp_cfg_bad;
  logic                                    gold_mtr_commit;
  logic       [hm_meter_pkg::CHARGE_W-1:0] gold_charge;
  logic                                    gold_colored;
  logic       [                METERS-1:0] gold_latch;

  hm_meter #(
      .METERS(METERS)
  ) gold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_busy      (i_init_busy),
      .i_init_idx       (i_init_idx),
      .i_op             (i_op),
      .i_sid            (i_sid),
      .i_flt            (i_flt),
      .i_gate           (i_gate),
      .i_cmd            (i_cmd),
      .o_op             (gold_op),
      .o_sid            (gold_sid),
      .o_flt            (gold_flt),
      .o_gate           (gold_gate),
      .o_mtr            (gold_mtr),
      .o_rsp            (gold_rsp),
      .o_ecc            (gold_ecc),
      .o_evt_mark_red   (gold_mark_red),
      .i_env_enable     ('0),
      .o_grp_cfg        (gold_grp_cfg),
      .o_grp_cfg_bad    (gold_grp_cfg_bad),
      .o_mtr_commit     (gold_mtr_commit),
      .i_env_member     (1'b0),
      .o_charge         (gold_charge),
      .o_colored        (gold_colored),
      .o_latch          (gold_latch),
      .i_env_latch_set  ('0),
      .i_env_latch_meter('0),
      .i_env_mtr        ('0),
      .i_env_mtr_valid  (1'b0)
  );

  // FAULTY COPY
  op_t                                     mutant_op;
  sid_res_t                                mutant_sid;
  flt_res_t                                mutant_flt;
  gate_res_t                               mutant_gate;
  mtr_res_t                                mutant_mtr;
  cmd_rsp_t                                mutant_rsp;
  ecc_rep_t                                mutant_ecc;
  logic                                    mutant_mark_red;
  meter_cfg_t [             ENV_RANKS-1:0] mutant_grp_cfg;
  logic       [             ENV_RANKS-1:0] mutant_grp_cfg_bad;
  logic                                    mutant_mtr_commit;
  logic       [hm_meter_pkg::CHARGE_W-1:0] mutant_charge;
  logic                                    mutant_colored;
  logic       [                METERS-1:0] mutant_latch;

  hm_meter_mut #(
      .METERS(METERS)
  ) mutant (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_busy      (i_init_busy),
      .i_init_idx       (i_init_idx),
      .i_op             (i_op),
      .i_sid            (i_sid),
      .i_flt            (i_flt),
      .i_gate           (i_gate),
      .i_cmd            (i_cmd),
      .o_op             (mutant_op),
      .o_sid            (mutant_sid),
      .o_flt            (mutant_flt),
      .o_gate           (mutant_gate),
      .o_mtr            (mutant_mtr),
      .o_rsp            (mutant_rsp),
      .o_ecc            (mutant_ecc),
      .o_evt_mark_red   (mutant_mark_red),
      .i_env_enable     ('0),
      .o_grp_cfg        (mutant_grp_cfg),
      .o_grp_cfg_bad    (mutant_grp_cfg_bad),
      .o_mtr_commit     (mutant_mtr_commit),
      .i_env_member     (1'b0),
      .o_charge         (mutant_charge),
      .o_colored        (mutant_colored),
      .o_latch          (mutant_latch),
      .i_env_latch_set  ('0),
      .i_env_latch_meter('0),
      .i_env_mtr        ('0),
      .i_env_mtr_valid  (1'b0)
  );

  // ENVIRONMENT
  `FV_RESET_AT_START(i_rst_n)

  // Both copies power up in the same arbitrary state. The equalities are
  // generated from the register list of hm_meter when the proof is built,
  // because a copy with its own free start state would differ in rows and
  // pipeline data that no reset touches.
  always_comb begin
    if (first_r) begin
      `include "eq_ties.svh"
    end
    if (i_init_busy) begin
      assume (!i_op.valid);
    end
  end

  // ENVIRONMENT OF THE FORWARDING UNIT
  // The forwarding miter (eq_meter_fwd) relies on no configuration op in the
  // decode stage in the cycle after a reset. Only this check runs with
  // EQ_ENV, so the proof keeps the gold copy's control pipeline alone.
`ifdef EQ_ENV
  localparam int unsigned S_DEC = ST_FLT_OUT + 2;
  logic after_reset_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= !i_rst_n;
  end

  always_comb begin
    if (!first_r) begin
      assert (!after_reset_r || !gold.cfg_op_r[S_DEC]);
    end
  end
`else
  // OUTPUTS
  always_comb begin
    assert (gold_op == mutant_op);
    assert (gold_sid == mutant_sid);
    assert (gold_flt == mutant_flt);
    assert (gold_gate == mutant_gate);
    assert (gold_mtr == mutant_mtr);
    assert (gold_rsp == mutant_rsp);
    assert (gold_ecc == mutant_ecc);
    assert (gold_mark_red == mutant_mark_red);
    assert (gold_grp_cfg == mutant_grp_cfg);
    assert (gold_grp_cfg_bad == mutant_grp_cfg_bad);
    assert (gold_mtr_commit == mutant_mtr_commit);
    assert (gold_charge == mutant_charge);
    assert (gold_colored == mutant_colored);
    assert (gold_latch == mutant_latch);
  end
`endif

endmodule
