// Formal wrapper of the dispatch calendar arbiter at its full size.
`include "fv_common.svh"

module fv_hm_arbiter
  import hm_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_en,
    input logic [NUM_REQ-1:0] i_req
);

  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  // Every requester owns a slot of the 32-slot calendar
  localparam int unsigned WAIT_LIMIT = CAL_SLOTS;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam int unsigned PORT_1G = 4;

  logic [NUM_REQ-1:0] gnt;
  logic               gnt_valid;
  logic [  REQ_W-1:0] gnt_idx;
  logic [ WAIT_W-1:0] wait_r    [NUM_REQ];

  hm_arbiter u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_en),
      .i_req      (i_req),
      .o_gnt      (gnt),
      .o_gnt_valid(gnt_valid),
      .o_gnt_idx  (gnt_idx)
  );

  // WAIT COUNTERS
  // Cycles that a requester has asked without a grant, counted while enabled
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait_r[r] <= '0;
      end else if (i_en && i_req[r] && !gnt[r] && (32'(wait_r[r]) < WAIT_LIMIT)) begin
        wait_r[r] <= wait_r[r] + 1'b1;
      end else if (!(i_en && i_req[r])) begin
        wait_r[r] <= '0;
      end else if (gnt[r]) begin
        wait_r[r] <= '0;
      end
    end
  end

`ifdef FORMAL
  // RESET AT START
  `FV_RESET_AT_START(i_rst_n)

  // PROPERTIES
  always_comb begin
    if (i_rst_n && !first_r) begin
      f_one_grant : assert ((gnt & (gnt - 1'b1)) == '0);
      f_grant_requested : assert ((gnt & ~i_req) == '0);
      f_no_grant_disabled : assert (i_en || (gnt == '0));
      f_grant_valid : assert (gnt_valid == (gnt != '0));
      f_grant_index : assert (!gnt_valid || gnt[gnt_idx]);
      f_work_conserving : assert (!(i_en && (i_req != '0)) || gnt_valid);
    end
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_progress
    always_comb begin
      if (i_rst_n && !first_r) begin
        f_progress : assert (32'(wait_r[r]) < WAIT_LIMIT);
      end
    end
  end

  // COVERS
  // A 1GbE port that just missed its own slot waits the full calendar
  always_comb begin
    if (i_rst_n && !first_r) begin
      c_wait_full : cover (32'(wait_r[PORT_1G]) == WAIT_LIMIT - 1 && gnt[PORT_1G]);
      c_spare_grant : cover (i_en && gnt_valid && gnt[REQ_SCRUB] && (i_req != '1));
      c_all_request : cover (i_en && (i_req == '1) && gnt[REQ_HOST]);
    end
  end
`else
  // CONCURRENT FORM
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt & ~i_req) == '0);
  a_no_grant_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |-> (gnt == '0));
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_valid == (gnt != '0));
  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_valid |-> gnt[gnt_idx]);
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_en && (i_req != '0)) |-> gnt_valid);
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_progress_sva
    a_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_en && i_req[r] && !gnt[r]) [* WAIT_LIMIT] |-> 1'b0);
  end
`endif

endmodule
