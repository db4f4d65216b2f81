// Meter time step: elapsed time and the new last-update time.
module hm_meter_time
  import hm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_st_op,      // op that uses a state row, for the assertions
    input  logic                 i_step,       // op may advance the meter time
    input  logic                 i_no_refill,  // step without elapsed time
    input  logic                 i_reinit,     // state row lost, restart at i_restart
    input  logic                 i_hit,        // op one stage ahead is on the same meter
    input  logic [   TIME_W-1:0] i_t_base,     // last update seen by older stages or the RAM
    input  logic [   TIME_W-1:0] i_time,
    input  logic [   TIME_W-1:0] i_restart,
    output logic [   TIME_W-1:0] o_t_last,
    output logic [ELAPSED_W-1:0] o_elapsed
);

  localparam logic [TIME_W:0] REBASE = (TIME_W + 1)'(1) << REBASE_LOG2;

  logic [   TIME_W-1:0] t_prev;
  logic                 later;
  logic                 rebase;
  logic [   TIME_W-1:0] diff;
  logic [ELAPSED_W-1:0] diff_sat;
  logic [   TIME_W-1:0] t_last_nxt;
  logic [ELAPSED_W-1:0] elapsed_nxt;
  logic [   TIME_W-1:0] t_last_r;
  logic [ELAPSED_W-1:0] elapsed_r;

  // The previous op's result feeds back here, so a same-meter op in the next
  // cycle steps from it without waiting for the write-back.
  assign t_prev = i_hit ? t_last_r : i_t_base;

  assign later = (i_time >= t_prev);
  assign rebase = (({1'b0, i_time} + REBASE) < {1'b0, t_prev});
  assign diff = i_time - t_prev;
  assign diff_sat = (|diff[TIME_W-1:ELAPSED_W]) ? '1 : diff[ELAPSED_W-1:0];

  // STEP
  always_comb begin
    t_last_nxt  = t_prev;
    elapsed_nxt = '0;
    if (i_reinit) begin
      t_last_nxt = i_restart;
    end else if (i_step && later) begin
      t_last_nxt  = i_time;
      elapsed_nxt = i_no_refill ? '0 : diff_sat;
    end else if (i_step && rebase) begin
      t_last_nxt = i_time;
    end
  end

  always_ff @(posedge i_clk) begin
    t_last_r  <= t_last_nxt;
    elapsed_r <= elapsed_nxt;
  end

  assign o_t_last  = t_last_r;
  assign o_elapsed = elapsed_r;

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

  localparam logic [TIME_W-1:0] ELAPSED_MAX = TIME_W'((64'd1 << ELAPSED_W) - 1);

  logic [TIME_W-1:0] prev_q;
  logic [TIME_W-1:0] time_q;
  logic [TIME_W-1:0] restart_q;
  logic              st_op_q;
  logic              step_q;
  logic              no_refill_q;
  logic              reinit_q;
  logic [TIME_W-1:0] advance;
  logic [TIME_W-1:0] retreat;

  always_ff @(posedge i_clk) begin
    prev_q      <= t_prev;
    time_q      <= i_time;
    restart_q   <= i_restart;
    st_op_q     <= i_st_op;
    step_q      <= i_step;
    no_refill_q <= i_no_refill;
    reinit_q    <= i_reinit;
  end

  assign advance = t_last_r - prev_q;
  assign retreat = prev_q - t_last_r;

  a_elapsed_is_advance :
  assert property (@(posedge i_clk)
    (elapsed_r != '0) |-> ((t_last_r > prev_q) && ((advance == TIME_W'(elapsed_r))
        || ((advance > ELAPSED_MAX) && (TIME_W'(elapsed_r) == ELAPSED_MAX)))));
  a_forward_counts :
  assert property (@(posedge i_clk)
    (step_q && !no_refill_q && !reinit_q && (t_last_r > prev_q)) |-> (elapsed_r != '0));
  a_backward_by_rebase :
  assert property (@(posedge i_clk)
    (t_last_r < prev_q) |-> (reinit_q || (step_q && (retreat > TIME_W'(REBASE)))));
  a_small_backward_kept :
  assert property (@(posedge i_clk)
    (step_q && !reinit_q && (time_q < prev_q) && (prev_q - time_q <= TIME_W'(REBASE)))
        |-> (t_last_r == prev_q));
  a_no_step_no_elapsed :
  assert property (@(posedge i_clk) !step_q |-> (elapsed_r == '0));
  a_no_step_keeps :
  assert property (@(posedge i_clk)
    (st_op_q && !step_q && !reinit_q) |-> (t_last_r == prev_q));
  a_reinit_restarts :
  assert property (@(posedge i_clk)
    reinit_q |-> ((t_last_r == restart_q) && (elapsed_r == '0)));
  a_no_refill :
  assert property (@(posedge i_clk) no_refill_q |-> (elapsed_r == '0));
`endif

endmodule
