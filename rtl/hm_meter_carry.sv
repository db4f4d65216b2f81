// Meter state and configuration carried from the time step to the bucket step.
module hm_meter_carry
  import hm_pkg::*;
  import hm_meter_pkg::*;
#(
    parameter int unsigned ADDR_W = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decode stage, buckets after the merge
    input logic [BUCKET_W-1:0] i_dec_c,
    input logic [BUCKET_W-1:0] i_dec_e,

    // Stages from the time step to the bucket step
    input logic [S_PRE:S_TIME] i_st_op,
    input logic [S_PRE:S_TIME][ADDR_W-1:0] i_meter,
    input logic [S_PRE:S_TIME] i_reinit,
    input meter_mode_e i_mode,  // time stage
    input logic [3:0] i_flags,  // coupling, color-aware, drop-yellow, mark-red
    input logic [TIME_W-1:0] i_t_step,  // stage after the time step

    // Write-back bus
    input logic                i_wb_st,
    input logic [  ADDR_W-1:0] i_wb_meter,
    input logic [BUCKET_W-1:0] i_wb_c,
    input logic [BUCKET_W-1:0] i_wb_e,

    // Gate stage
    output logic        [BUCKET_W-1:0] o_c,
    output logic        [BUCKET_W-1:0] o_e,
    output meter_mode_e                o_mode,
    output logic                       o_coupling,
    output logic                       o_color_aware,
    output logic                       o_drop_yellow,
    output logic                       o_mark_red_en,

    output logic [S_WB:S_MUL][TIME_W-1:0] o_t  // last update time of each stage
);

  // WRITE-BACK SNOOP
  // The op in the write-back stage is the source of every late forward: each
  // younger op on the same meter replaces its copy while it waits.
  logic [S_PRE:S_TIME] snoop;

  always_comb begin
    snoop[S_TIME] = i_wb_st && i_st_op[S_TIME] && (i_wb_meter == i_meter[S_TIME]);
    // A reinitialized op starts from empty buckets, not from the older op
    for (int s = S_MUL; s <= S_PRE; s++) begin
      snoop[s] = i_wb_st && i_st_op[s] && (i_wb_meter == i_meter[s]) && !i_reinit[s];
    end
  end

  // BUCKETS
  logic [BUCKET_W-1:0] base_c_r;
  logic [BUCKET_W-1:0] base_e_r;
  logic [BUCKET_W-1:0] snap_c_r [S_MUL:S_PRE];
  logic [BUCKET_W-1:0] snap_e_r [S_MUL:S_PRE];

  always_ff @(posedge i_clk) begin
    base_c_r <= i_dec_c;
    base_e_r <= i_dec_e;
  end

  always_ff @(posedge i_clk) begin
    if (i_reinit[S_TIME]) begin
      snap_c_r[S_MUL] <= '0;
      snap_e_r[S_MUL] <= '0;
    end else if (snoop[S_TIME]) begin
      snap_c_r[S_MUL] <= i_wb_c;
      snap_e_r[S_MUL] <= i_wb_e;
    end else begin
      snap_c_r[S_MUL] <= base_c_r;
      snap_e_r[S_MUL] <= base_e_r;
    end
    for (int s = S_MUL + 1; s <= S_PRE; s++) begin
      snap_c_r[s] <= snoop[s-1] ? i_wb_c : snap_c_r[s-1];
      snap_e_r[s] <= snoop[s-1] ? i_wb_e : snap_e_r[s-1];
    end
  end

  assign o_c = snoop[S_PRE] ? i_wb_c : snap_c_r[S_PRE];
  assign o_e = snoop[S_PRE] ? i_wb_e : snap_e_r[S_PRE];

  // CONFIGURATION
  meter_mode_e       mode_r [S_MUL:S_PRE];
  logic        [3:0] flags_r[S_MUL:S_PRE];  // coupling, color-aware, drop-yellow, mark-red

  always_ff @(posedge i_clk) begin
    mode_r[S_MUL]  <= i_mode;
    flags_r[S_MUL] <= i_flags;
    for (int s = S_MUL + 1; s <= S_PRE; s++) begin
      mode_r[s]  <= mode_r[s-1];
      flags_r[s] <= flags_r[s-1];
    end
  end

  assign o_mode = mode_r[S_PRE];
  assign o_coupling = flags_r[S_PRE][3];
  assign o_color_aware = flags_r[S_PRE][2];
  assign o_drop_yellow = flags_r[S_PRE][1];
  assign o_mark_red_en = flags_r[S_PRE][0];

  // LAST UPDATE TIME
  logic [TIME_W-1:0] t_late_r[S_MUL+1:S_WB];

  always_ff @(posedge i_clk) begin
    t_late_r[S_MUL+1] <= i_t_step;
    for (int s = S_MUL + 2; s <= S_WB; s++) begin
      t_late_r[s] <= t_late_r[s-1];
    end
  end

  always_comb begin
    o_t[S_MUL] = i_t_step;
    for (int s = S_MUL + 1; s <= S_WB; s++) begin
      o_t[s] = t_late_r[s];
    end
  end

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

  a_fresh_starts_empty :
  assert property (@(posedge i_clk)
    i_reinit[S_TIME] |=> ((snap_c_r[S_MUL] == '0) && (snap_e_r[S_MUL] == '0)));
  a_fresh_stays_empty :
  assert property (@(posedge i_clk)
    (i_st_op[S_PRE] && i_reinit[S_PRE]) |-> ((o_c == '0) && (o_e == '0)));
`endif

endmodule
