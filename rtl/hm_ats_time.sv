// ATS time, its late copies for the ops at the linearization and term stages, and the step window.
module hm_ats_time
  import hm_pkg::*;
  import hm_ats_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [ ATS_INC_W-1:0] i_inc,
    input  logic                  i_load,         // A holds the value from the next cycle on
    input  logic [ATS_TIME_W-1:0] i_load_value,
    input  logic                  i_ptp_step,     // window opened in the dispatch cycle two ago
    output logic [ATS_TIME_W-1:0] o_time,         // A(k)
    output logic [  ATS_NS_W-1:0] o_ns,
    // Dispatch cycle of the op now at the linearization stage
    output logic [ATS_TIME_W-1:0] o_disp_time,
    output logic                  o_disp_window,
    // Dispatch cycle of the ops now at S_MUL - 1 and S_DEC
    output logic [ATS_TIME_W-1:0] o_mul_time,
    output logic [ATS_TIME_W-1:0] o_dec_time,
    output logic                  o_busy          // no further load or increment change yet
);

  localparam int unsigned LATE = S_TIME;

  // TIME
  logic [ATS_TIME_W-1:0] time_r;
  logic [ATS_TIME_W-1:0] time_nxt;
  logic [  ATS_NS_W-1:0] ns_r;

  assign time_nxt = i_load ? i_load_value : time_r + ATS_TIME_W'(i_inc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
      ns_r   <= '0;
    end else begin
      time_r <= time_nxt;
      ns_r   <= time_nxt[ATS_TIME_W-1:ATS_FRAC];
    end
  end

  assign o_time = time_r;
  assign o_ns   = ns_r;

  // LATE COPY
  // A load opens the window in the first cycle that holds the loaded time,
  // so its strobe runs one cycle longer than the time.
  logic [ATS_TIME_W-1:0] late_r [1:LATE];
  logic [      LATE+1:1] load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= LATE; s++) begin
        late_r[s] <= '0;
      end
      load_r <= '0;
    end else begin
      late_r[1] <= time_r;
      for (int s = 2; s <= LATE; s++) begin
        late_r[s] <= late_r[s-1];
      end
      load_r <= {load_r[LATE:1], i_load};
    end
  end

  // STEP WINDOW
  logic                  opens;
  logic [ATS_TIME_W-1:0] since;
  logic                  open;
  logic                  active_r;
  logic [ATS_TIME_W-1:0] base_r;

  assign opens = i_ptp_step || load_r[LATE+1];
  assign since = late_r[LATE] - base_r;
  assign open  = opens || (active_r && (since < (ATS_TIME_W'(1) << ATS_STEP_WIN_LOG2)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= open;
    end
  end

  always_ff @(posedge i_clk) begin
    if (opens) begin
      base_r <= late_r[LATE];
    end
  end

  assign o_disp_time   = late_r[LATE];
  assign o_disp_window = open;

  // OP TIME COPY
  // A second counter runs LAG cycles behind A and replays its loads and
  // increment changes that much later, in place of a 72-bit time carried
  // with every op. The values wait in two short queues, and o_busy holds
  // off further changes before they overflow.
  localparam int unsigned LAG = TIME_LAG;
  localparam int unsigned DEC_LAG = S_DEC - LAG;
  localparam int unsigned LOADS = TIME_LOADS;
  localparam int unsigned INCS = TIME_INCS;
  localparam int unsigned LOAD_PTR_W = (LOADS > 1) ? $clog2(LOADS) : 1;
  localparam int unsigned INC_PTR_W = (INCS > 1) ? $clog2(INCS) : 1;

  logic [ATS_INC_W-1:0] inc_prev_r;
  logic                 inc_change;
  logic [        LAG:1] load_line_r;  // a load j cycles ago
  logic [      LAG-1:1] inc_line_r;  // an increment change j cycles ago
  logic                 load_due;
  logic                 inc_due;

  assign inc_change = (i_inc != inc_prev_r);
  assign load_due   = load_line_r[LAG];
  assign inc_due    = inc_line_r[LAG-1];

  // The reset value 0 of inc_prev_r makes the first increment after reset a
  // change, so the copy takes it up LAG cycles later like any other.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_prev_r  <= '0;
      load_line_r <= '0;
      inc_line_r  <= '0;
    end else begin
      inc_prev_r  <= i_inc;
      load_line_r <= {load_line_r[LAG-1:1], i_load};
      inc_line_r  <= {inc_line_r[LAG-2:1], inc_change};
    end
  end

  // Queue of load values
  logic [ATS_TIME_W-1:0] load_q_r     [LOADS];
  logic [LOAD_PTR_W-1:0] load_wr_r;
  logic [LOAD_PTR_W-1:0] load_rd_r;
  logic [  LOAD_PTR_W:0] load_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_wr_r    <= '0;
      load_rd_r    <= '0;
      load_count_r <= '0;
    end else begin
      if (i_load) begin
        load_wr_r <= (32'(load_wr_r) == LOADS - 1) ? '0 : load_wr_r + 1'b1;
      end
      if (load_due) begin
        load_rd_r <= (32'(load_rd_r) == LOADS - 1) ? '0 : load_rd_r + 1'b1;
      end
      load_count_r <= load_count_r + (LOAD_PTR_W + 1)'(i_load) - (LOAD_PTR_W + 1)'(load_due);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_load) begin
      load_q_r[load_wr_r] <= i_load_value;
    end
  end

  // Queue of increments
  logic [ATS_INC_W-1:0] inc_q_r     [INCS];
  logic [INC_PTR_W-1:0] inc_wr_r;
  logic [INC_PTR_W-1:0] inc_rd_r;
  logic [  INC_PTR_W:0] inc_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_wr_r    <= '0;
      inc_rd_r    <= '0;
      inc_count_r <= '0;
    end else begin
      if (inc_change) begin
        inc_wr_r <= (32'(inc_wr_r) == INCS - 1) ? '0 : inc_wr_r + 1'b1;
      end
      if (inc_due) begin
        inc_rd_r <= (32'(inc_rd_r) == INCS - 1) ? '0 : inc_rd_r + 1'b1;
      end
      inc_count_r <= inc_count_r + (INC_PTR_W + 1)'(inc_change) - (INC_PTR_W + 1)'(inc_due);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && inc_change) begin
      inc_q_r[inc_wr_r] <= i_inc;
    end
  end

  // Copy of A, LAG cycles late
  logic [ATS_TIME_W-1:0] copy_r;
  logic [ ATS_INC_W-1:0] copy_inc_r;
  logic [ATS_TIME_W-1:0] dec_r      [1:DEC_LAG];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r     <= '0;
      copy_inc_r <= '0;
    end else begin
      copy_r <= load_due ? load_q_r[load_rd_r] : copy_r + ATS_TIME_W'(copy_inc_r);
      if (inc_due) begin
        copy_inc_r <= inc_q_r[inc_rd_r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r[1] <= copy_r;
    for (int s = 2; s <= DEC_LAG; s++) begin
      dec_r[s] <= dec_r[s-1];
    end
  end

  assign o_mul_time = copy_r;
  assign o_dec_time = dec_r[DEC_LAG];

  // Busy while either queue has room for one change at most. The host
  // interface registers the flag, so one more change can still come after
  // it rises.
  assign o_busy = (32'(load_count_r) >= LOADS - 1) || (32'(inc_count_r) >= INCS - 1);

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

  initial begin
    assert (LATE >= 1)
    else $error("hm_ats_time: the linearization stage comes after dispatch");
    assert (LAG >= 3 && DEC_LAG >= 1)
    else $error("hm_ats_time: the term stages come too early for the late copy");
  end

  // Reference copy of A taken beside the delay line
  logic        [ATS_TIME_W-1:0] ref_q    [1:LATE];
  int unsigned                  cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= 0;
    end else if (cycles_r < LATE) begin
      cycles_r <= cycles_r + 1;
    end
    ref_q[1] <= time_r;
    for (int s = 2; s <= LATE; s++) begin
      ref_q[s] <= ref_q[s-1];
    end
  end

  a_late_copy :
  assert property (@(posedge i_clk)
    (cycles_r >= LATE) |-> (o_disp_time == ref_q[LATE]));

  // Every change finds room in its queue, and each queue holds exactly the
  // changes still on their line
  a_load_room :
  assert property (@(posedge i_clk)
    i_load |-> ((32'(load_count_r) < LOADS) || load_due));
  a_inc_room :
  assert property (@(posedge i_clk)
    inc_change |-> ((32'(inc_count_r) < INCS) || inc_due));
  a_load_count :
  assert property (@(posedge i_clk) 32'(load_count_r) == $countones(load_line_r));
  a_inc_count :
  assert property (@(posedge i_clk) 32'(inc_count_r) == $countones(inc_line_r));
  c_busy :
  cover property (@(posedge i_clk) o_busy);
  c_incs_queued :
  cover property (@(posedge i_clk) 32'(inc_count_r) == INCS);
  a_window_bound :
  assert property (@(posedge i_clk)
    (o_disp_window && !opens) |-> (since < (ATS_TIME_W'(1) << ATS_STEP_WIN_LOG2)));
  c_window_closes :
  cover property (@(posedge i_clk) active_r && !open);
`endif

endmodule
