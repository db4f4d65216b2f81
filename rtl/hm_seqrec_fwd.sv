// Recovery state merge: the RAM row overridden by older ops on the function that have not written back.
module hm_seqrec_fwd
  import hm_pkg::*;
  import hm_seqrec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Op with its RAM read in flight
    input logic                i_rd_use,
    input logic [SEQ_FN_W-1:0] i_rd_func,

    // Op with its RAM row
    input logic                      i_dec_use,
    input logic       [SEQ_FN_W-1:0] i_dec_func,
    input seq_state_t                i_dec_state,
    input logic                      i_dec_corr,
    input logic                      i_dec_uncorr,
    input seq_state_t                i_lost_row,    // what a lost row is rewritten with

    // Op in the step
    input logic                      i_step_writes,
    input logic       [SEQ_FN_W-1:0] i_step_func,
    input logic       [         1:0] i_step_inject,
    input seq_state_t                i_next_state,

    // Write-back
    input logic                      i_wb_we,
    input logic       [SEQ_FN_W-1:0] i_wb_func,
    input seq_state_t                i_wb_state,
    input logic       [         1:0] i_wb_inject,

    // Step stage, registered
    output seq_state_t o_state,  // row the step goes on from
    output logic       o_corr,   // errors of the row the op read
    output logic       o_uncorr
);

  // A forwarded row that was written with flipped code bits must look to the
  // reader exactly as the RAM row would: one bit is corrected, two are not.
  logic wb_corr;
  logic wb_uncorr;
  logic step_corr;
  logic step_uncorr;

  assign wb_corr = ^i_wb_inject;
  assign wb_uncorr = &i_wb_inject;
  assign step_corr = ^i_step_inject;
  assign step_uncorr = &i_step_inject;

  // WRITE LANDING WHILE THE READ IS IN FLIGHT
  logic       ovr_r;
  logic       ovr_corr_r;
  logic       ovr_uncorr_r;
  seq_state_t ovr_state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_r <= 1'b0;
    end else begin
      ovr_r <= i_wb_we && i_rd_use && (i_wb_func == i_rd_func);
    end
  end

  always_ff @(posedge i_clk) begin
    ovr_corr_r   <= wb_corr;
    ovr_uncorr_r <= wb_uncorr;
    ovr_state_r  <= i_wb_state;
  end

  // MERGE
  // The youngest older op wins: the one stepping now, then the write landing
  // now, then the one captured while the read was in flight, then the RAM.
  logic       hit;
  logic       snoop;
  seq_state_t early;
  logic       early_corr;
  logic       early_uncorr;
  seq_state_t early_state;
  logic       take_next;
  logic       found_corr;
  logic       found_uncorr;
  seq_state_t state_nxt;

  assign hit   = i_step_writes && i_dec_use && (i_step_func == i_dec_func);
  assign snoop = i_wb_we && i_dec_use && (i_wb_func == i_dec_func);

  always_comb begin
    if (snoop) begin
      early = i_wb_state;
      early_corr = wb_corr;
      early_uncorr = wb_uncorr;
    end else if (ovr_r) begin
      early = ovr_state_r;
      early_corr = ovr_corr_r;
      early_uncorr = ovr_uncorr_r;
    end else begin
      early = i_dec_state;
      early_corr = i_dec_corr;
      early_uncorr = i_dec_uncorr;
    end
  end

  assign early_state = early_uncorr ? i_lost_row : early;

  // The step's own result enters last, through one 2:1 mux with an early
  // select, so the feedback path is the step itself.
  assign take_next = hit && !step_uncorr;
  assign found_corr = hit ? step_corr : early_corr;
  assign found_uncorr = hit ? step_uncorr : early_uncorr;

  always_comb begin
    if (take_next) begin
      state_nxt = i_next_state;
    end else if (hit) begin
      state_nxt = i_lost_row;
    end else begin
      state_nxt = early_state;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_corr   <= 1'b0;
      o_uncorr <= 1'b0;
    end else begin
      o_corr   <= i_dec_use && found_corr;
      o_uncorr <= i_dec_use && found_uncorr;
    end
  end

  always_ff @(posedge i_clk) begin
    o_state <= state_nxt;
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

  logic hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
    end else begin
      hit_r <= hit;
    end
  end

  a_hit_writes_back :
  assert property (@(posedge i_clk) hit_r |-> i_wb_we);
  a_inject_is_write :
  assert property (@(posedge i_clk)
    ((i_wb_inject != '0) |-> i_wb_we) and ((i_step_inject != '0) |-> i_step_writes));
  a_one_kind :
  assert property (@(posedge i_clk) !(o_corr && o_uncorr));

  c_snoop_and_ovr :
  cover property (@(posedge i_clk) snoop && ovr_r);
  c_hit :
  cover property (@(posedge i_clk) hit);
  c_all_sources :
  cover property (@(posedge i_clk) hit && snoop && ovr_r);
`endif

endmodule
