// Formal wrapper of one port FIFO carrying acceptance numbers as data.
`include "fv_common.svh"

module fv_hm_ingress_fifo #(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_next_n,
    input logic i_en,
    input logic i_valid,
    input logic i_pop_req
);

  // Numbers count modulo a power of two above the depth
  localparam int unsigned TAG_W = $clog2(DEPTH + 1) + 1;

  logic             ready;
  logic             nonempty;
  logic [TAG_W-1:0] head;
  logic             pop;
  logic [TAG_W-1:0] accepted_r;
  logic [TAG_W-1:0] popped_r;
  logic [TAG_W-1:0] pending;
  logic             en_r;
  // The unit reset is the early reset one cycle later, as in the block
  logic             rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_next_n;
  end

  // The arbiter grants only a non-empty FIFO
  assign pop = i_pop_req && nonempty;

  hm_ingress_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(TAG_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_rst_next_n(i_rst_next_n),
      .i_en        (i_en),
      .i_valid     (i_valid),
      .o_ready     (ready),
      .i_data      (accepted_r),
      .o_nonempty  (nonempty),
      .o_head      (head),
      .i_pop       (pop)
  );

  // SCOREBOARD
  assign pending = accepted_r - popped_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      accepted_r <= '0;
      popped_r <= '0;
      en_r <= 1'b0;
    end else begin
      if (i_valid && ready) begin
        accepted_r <= accepted_r + 1'b1;
      end
      if (pop) begin
        popped_r <= popped_r + 1'b1;
      end
      en_r <= i_en;
    end
  end

`ifdef FORMAL
  // RESET AT START
  `FV_RESET_AT_START(i_rst_next_n)

  // PROPERTIES
  always_comb begin
    if (!rst_n_r && !first_r) begin
      f_ready_in_reset : assert (!ready);
    end
    if (rst_n_r && !first_r) begin
      f_order : assert (!pop || head == popped_r);
      f_bound : assert (32'(pending) <= DEPTH);
      f_nonempty : assert (nonempty == (pending != '0));
      f_ready : assert (ready == (en_r && 32'(pending) < DEPTH));
    end
  end

  // COVERS
  always_comb begin
    if (rst_n_r && !first_r) begin
      c_full_pop_push : cover (32'(pending) == DEPTH && pop && en_r);
      c_wrap : cover (pop && popped_r == TAG_W'(2 * DEPTH + 1));
      c_push_pop_one : cover (i_valid && ready && pop && pending == TAG_W'(1));
    end
  end
`else
  // CONCURRENT FORM
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_next_n |=> !ready);
  a_order :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) pop |-> head == popped_r);
  a_bound :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) 32'(pending) <= DEPTH);
  a_nonempty :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) nonempty == (pending != '0));
  a_ready :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
    rst_n_r |-> ready == (en_r && 32'(pending) < DEPTH));
`endif

endmodule
