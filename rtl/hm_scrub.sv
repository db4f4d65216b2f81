// Scrub requests, one every PERIOD cycles, walking the table rows.
module hm_scrub
  import hm_pkg::*;
#(
    parameter int unsigned ROWS   = NUM_HANDLES,
    parameter int unsigned PERIOD = 256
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
  // A period that ends with the last request still waiting adds none, so
  // requests never pile up behind a late grant.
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

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ROWS >= 1 && ROW_W <= INDEX_W)
    else $error("hm_scrub: ROWS beyond the op index");
  end

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req && !i_gnt) |=> (o_req && $stable(
      o_index
  )));
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |-> (32'(o_index) < ROWS));
  a_idle_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_req);
`endif

endmodule
