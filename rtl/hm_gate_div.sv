// Shared radix-4 divider that finds the first cycle boundary at or after a reference time.
module hm_gate_div
  import hm_pkg::*;
#(
    parameter int unsigned GATES = NUM_GATES,
    parameter int unsigned EPOCH_W = 4,
    localparam int unsigned GATE_IDX_W = (GATES > 1) ? $clog2(GATES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job, taken when i_start is high and o_busy low
    input  logic                  i_start,
    input  logic [GATE_IDX_W-1:0] i_gate,
    input  logic                  i_sync,   // step re-sync, else config change
    input  logic [   EPOCH_W-1:0] i_epoch,
    input  logic [    TIME_W-1:0] i_base,
    input  logic [INTERVAL_W-1:0] i_cycle,
    input  logic [    TIME_W-1:0] i_ref,
    output logic                  o_busy,

    // Result, valid for one cycle
    output logic                  o_valid,
    output logic [GATE_IDX_W-1:0] o_gate,
    output logic                  o_sync,
    output logic [   EPOCH_W-1:0] o_epoch,
    output logic [    TIME_W-1:0] o_time
);

  localparam int unsigned DIGITS = TIME_W / 2;
  localparam int unsigned REM_W = INTERVAL_W + 2;  // holds 4 x remainder + 3
  localparam int unsigned STEP_W = $clog2(DIGITS + 1);

  typedef enum logic [2:0] {
    DS_IDLE,
    DS_CHECK,
    DS_ITER,
    DS_GAP,
    DS_SUM,
    DS_DONE
  } div_state_e;

  div_state_e                  state_r;
  logic       [GATE_IDX_W-1:0] gate_r;
  logic                        sync_r;
  logic       [   EPOCH_W-1:0] epoch_r;
  logic       [    TIME_W-1:0] base_r;
  logic       [    TIME_W-1:0] ref_r;
  logic       [INTERVAL_W-1:0] cycle_r;
  logic       [     REM_W-1:0] cycle_x3_r;
  logic       [    TIME_W-1:0] diff_r;
  logic       [INTERVAL_W-1:0] rem_r;
  logic       [    STEP_W-1:0] step_r;
  logic       [INTERVAL_W-1:0] gap_r;
  logic       [    TIME_W-1:0] time_r;
  logic                        at_base_r;  // base at or after the reference: no division

  logic       [    TIME_W-1:0] diff;
  logic       [     REM_W-1:0] rem_shift;
  logic       [       REM_W:0] rem_sub1;
  logic       [       REM_W:0] rem_sub2;
  logic       [       REM_W:0] rem_sub3;
  logic       [INTERVAL_W-1:0] rem_next;

  // ITERATION
  // Only the remainder of (ref - base) by the cycle is needed:
  // base + N x cycle = ref + (cycle - rem) when rem is not zero. Each
  // iteration takes two dividend bits and subtracts the largest of one,
  // two or three cycles that fits.
  assign diff = ref_r - base_r;
  assign rem_shift = {rem_r, diff_r[TIME_W-1-:2]};
  assign rem_sub1 = {1'b0, rem_shift} - (REM_W + 1)'(cycle_r);
  assign rem_sub2 = {1'b0, rem_shift} - (REM_W + 1)'({cycle_r, 1'b0});
  assign rem_sub3 = {1'b0, rem_shift} - (REM_W + 1)'(cycle_x3_r);

  always_comb begin
    if (!rem_sub3[REM_W]) begin
      rem_next = INTERVAL_W'(rem_sub3);
    end else if (!rem_sub2[REM_W]) begin
      rem_next = INTERVAL_W'(rem_sub2);
    end else if (!rem_sub1[REM_W]) begin
      rem_next = INTERVAL_W'(rem_sub1);
    end else begin
      rem_next = INTERVAL_W'(rem_shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DS_IDLE;
    end else begin
      unique case (state_r)
        DS_IDLE: begin
          if (i_start) begin
            state_r <= DS_CHECK;
          end
        end
        // Every job runs the full iteration, also one that needs no division,
        // so that results come at most one per job length and the result
        // buffer never fills
        DS_CHECK: begin
          state_r <= DS_ITER;
        end
        DS_ITER: begin
          if (step_r == STEP_W'(DIGITS - 1)) begin
            state_r <= DS_GAP;
          end
        end
        DS_GAP: begin
          state_r <= DS_SUM;
        end
        DS_SUM: begin
          state_r <= DS_DONE;
        end
        DS_DONE: begin
          state_r <= DS_IDLE;
        end
        default: begin
          state_r <= DS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      DS_IDLE: begin
        gate_r  <= i_gate;
        sync_r  <= i_sync;
        epoch_r <= i_epoch;
        base_r  <= i_base;
        cycle_r <= i_cycle;
        ref_r   <= i_ref;
      end
      DS_CHECK: begin
        diff_r <= diff;
        rem_r <= '0;
        step_r <= '0;
        cycle_x3_r <= REM_W'(cycle_r) + REM_W'({cycle_r, 1'b0});
        at_base_r <= diff[TIME_W-1] || (diff == '0);
      end
      DS_ITER: begin
        diff_r <= {diff_r[TIME_W-3:0], 2'b00};
        rem_r  <= rem_next;
        step_r <= step_r + 1'b1;
      end
      DS_GAP: begin
        gap_r <= (rem_r == '0) ? '0 : cycle_r - rem_r;
      end
      DS_SUM: begin
        time_r <= at_base_r ? base_r : ref_r + TIME_W'(gap_r);
      end
      default: begin
      end
    endcase
  end

  assign o_busy  = state_r != DS_IDLE;
  assign o_valid = state_r == DS_DONE;
  assign o_gate  = gate_r;
  assign o_sync  = sync_r;
  assign o_epoch = epoch_r;
  assign o_time  = time_r;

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

  logic [TIME_W-1:0] early;

  assign early = time_r - ref_r;

  a_cycle_nonzero :
  assert property (@(posedge i_clk)
    (state_r == DS_ITER && !at_base_r) |-> (cycle_r != '0));
  a_rem_below_cycle :
  assert property (@(posedge i_clk)
    (state_r == DS_ITER && !at_base_r) |-> (rem_next < cycle_r));
  a_result_not_early :
  assert property (@(posedge i_clk) o_valid |-> !early[TIME_W-1]);
  a_fixed_length :
  assert property (@(posedge i_clk)
    (state_r == DS_CHECK) |-> ##(hm_gate_pkg::DIV_JOB_CYCLES - 2) (state_r == DS_DONE));
`endif

endmodule
