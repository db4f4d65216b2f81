// Envelope time step: elapsed time and the new last-update time of one envelope.
module hm_envelope_time
  import hm_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,         // op updates the envelope (not hold)
    input  logic                     i_hit,           // op one cycle older on the same envelope
    input  logic                     i_restart,       // lost state row: t_last = i_restart_time
    input  logic                     i_zero,          // step without elapsed time
    input  logic                     i_set,           // enable or reset: t_last = i_time
    input  logic [       TIME_W-1:0] i_t_base,        // t_last from the RAM or older ops
    input  logic [       TIME_W-1:0] i_time,          // tE
    input  logic [       TIME_W-1:0] i_restart_time,
    output logic [       TIME_W-1:0] o_t_last,
    output logic [ENV_ELAPSED_W-1:0] o_elapsed
);

  localparam logic [TIME_W-1:0] OLDER = TIME_W'(1) << REBASE_LOG2;

  logic [       TIME_W-1:0] t_prev;
  logic [       TIME_W-1:0] diff;
  logic [       TIME_W-1:0] back;
  logic                     later;
  logic                     rebase;
  logic [ENV_ELAPSED_W-1:0] diff_sat;
  logic [       TIME_W-1:0] t_last_nxt;
  logic [ENV_ELAPSED_W-1:0] elapsed_nxt;
  logic [       TIME_W-1:0] t_last_r;
  logic [ENV_ELAPSED_W-1:0] elapsed_r;

  // The previous op's result feeds back here, so a same-envelope op in the
  // next cycle steps from it without waiting for the write-back.
  assign t_prev = i_hit ? t_last_r : i_t_base;

  // Differences are signed, so the timeline may wrap
  assign diff = i_time - t_prev;
  assign back = t_prev - i_time;
  assign later = !diff[TIME_W-1];
  assign rebase = !later && (back > OLDER);
  assign diff_sat = (|diff[TIME_W-1:ENV_ELAPSED_W]) ? '1 : diff[ENV_ELAPSED_W-1:0];

  // STEP
  always_comb begin
    t_last_nxt  = t_prev;
    elapsed_nxt = '0;
    if (i_restart) begin
      t_last_nxt = i_restart_time;
    end else if (i_set) begin
      t_last_nxt = i_time;
    end else if (i_valid && (later || rebase)) begin
      t_last_nxt  = i_time;
      elapsed_nxt = (i_zero || !later) ? '0 : diff_sat;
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

  logic [TIME_W-1:0] prev_q;
  logic [TIME_W-1:0] time_q;
  logic [TIME_W-1:0] restart_time_q;
  logic              valid_q;
  logic              restart_q;
  logic              zero_q;
  logic              set_q;
  logic [TIME_W-1:0] advance;
  logic [TIME_W-1:0] retreat;

  always_ff @(posedge i_clk) begin
    prev_q         <= t_prev;
    time_q         <= i_time;
    restart_time_q <= i_restart_time;
    valid_q        <= i_valid;
    restart_q      <= i_restart;
    zero_q         <= i_zero;
    set_q          <= i_set;
  end

  assign advance = t_last_r - prev_q;
  assign retreat = prev_q - t_last_r;

  a_elapsed_is_advance :
  assert property (@(posedge i_clk)
    (elapsed_r != '0) |-> (!advance[TIME_W-1] && ((advance == TIME_W'(elapsed_r))
        || ((advance > TIME_W'(elapsed_r)) && (elapsed_r == '1)))));
  a_forward_counts :
  assert property (@(posedge i_clk)
    (valid_q && !zero_q && !restart_q && !set_q && !advance[TIME_W-1] && (advance != '0))
        |-> (elapsed_r != '0));
  a_backward_by_rebase :
  assert property (@(posedge i_clk)
    (advance[TIME_W-1] && !restart_q && !set_q) |-> (valid_q && (retreat > OLDER)));
  a_older_kept :
  assert property (@(posedge i_clk)
    (valid_q && !restart_q && !set_q && (prev_q - time_q <= OLDER) && (time_q != prev_q)
        && (prev_q - time_q < (TIME_W'(1) << (TIME_W - 1)))) |-> (t_last_r == prev_q));
  a_quiet_keeps :
  assert property (@(posedge i_clk)
    (!valid_q && !restart_q && !set_q) |-> ((t_last_r == prev_q) && (elapsed_r == '0)));
  a_restart :
  assert property (@(posedge i_clk)
    restart_q |-> ((t_last_r == restart_time_q) && (elapsed_r == '0)));
  a_set :
  assert property (@(posedge i_clk)
    (set_q && !restart_q) |-> ((t_last_r == time_q) && (elapsed_r == '0)));
  a_zero :
  assert property (@(posedge i_clk) zero_q |-> (elapsed_r == '0));
`endif

endmodule
