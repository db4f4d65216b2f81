// ATS time, its copy two cycles late for the ops at the linearization stage, and the step window.
module hm_ats_time
  import hm_pkg::*;
  import hm_ats_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [ ATS_INC_W-1:0] i_inc,
    input  logic                  i_load,        // A holds the value from the next cycle on
    input  logic [ATS_TIME_W-1:0] i_load_value,
    input  logic                  i_ptp_step,    // window opened in the dispatch cycle two ago
    output logic [ATS_TIME_W-1:0] o_time,        // A(k)
    output logic [  ATS_NS_W-1:0] o_ns,
    // Dispatch cycle of the op now at the linearization stage
    output logic [ATS_TIME_W-1:0] o_disp_time,
    output logic                  o_disp_window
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
  a_window_bound :
  assert property (@(posedge i_clk)
    (o_disp_window && !opens) |-> (since < (ATS_TIME_W'(1) << ATS_STEP_WIN_LOG2)));
  c_window_closes :
  cover property (@(posedge i_clk) active_r && !open);
`endif

endmodule
