// Row requests, one every PERIOD cycles, walking the rows round robin.
module hm_sweep
  import hm_pkg::*;
#(
    parameter int unsigned ROWS   = NUM_METERS,
    parameter int unsigned PERIOD = 1024
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_init_done,
    input  logic               i_gnt,
    output logic               o_req,
    output logic [INDEX_W-1:0] o_index
);

  localparam int unsigned COUNT_W = (PERIOD > 1) ? $clog2(PERIOD) : 1;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               tick;
  logic               req_r;
  logic               req_nxt;
  logic [  ROW_W-1:0] row_r;
  logic [  ROW_W-1:0] row_nxt;
  logic               granted;

  // PERIOD
  assign tick = i_init_done && (32'(count_r) == PERIOD - 1);

  always_comb begin
    count_nxt = count_r;
    if (i_init_done) begin
      count_nxt = tick ? '0 : count_r + 1'b1;
    end
  end

  // REQUEST
  // A tick that finds the previous request still waiting is dropped, so
  // requests never queue up behind a slow grant.
  assign granted = req_r && i_gnt;

  always_comb begin
    req_nxt = req_r;
    row_nxt = row_r;
    if (granted) begin
      req_nxt = 1'b0;
      row_nxt = (32'(row_r) == ROWS - 1) ? '0 : row_r + 1'b1;
    end
    if (tick && !req_r) begin
      req_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      req_r   <= 1'b0;
      row_r   <= '0;
    end else begin
      count_r <= count_nxt;
      req_r   <= req_nxt;
      row_r   <= row_nxt;
    end
  end

  assign o_req   = req_r;
  assign o_index = INDEX_W'(row_r);

  initial begin
    assert (ROWS >= 1 && ROW_W <= INDEX_W)
    else $error("hm_sweep: ROWS beyond the op index");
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

  a_req_held :
  assert property (@(posedge i_clk) (o_req && !i_gnt) |=> (o_req && $stable(
      o_index
  )));
  a_index_range :
  assert property (@(posedge i_clk) o_req |-> (32'(o_index) < ROWS));
  a_idle_in_init :
  assert property (@(posedge i_clk) !i_init_done |-> !o_req);
`endif

endmodule
