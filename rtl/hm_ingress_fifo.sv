// Descriptor FIFO of one port, built from flops.
module hm_ingress_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_rst_next_n,
    input  logic             i_en,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_nonempty,
    output logic [WIDTH-1:0] o_head,
    input  logic             i_pop
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] mem        [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic             ready_r;
  logic             ready_nxt;
  logic [DEPTH-1:0] load_r;
  logic             nonempty_r;
  logic             push;

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // OCCUPANCY
  assign push = i_valid && ready_r;

  always_comb begin
    count_nxt = count_r;
    if (push && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (i_pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  assign wr_ptr_nxt = push ? ptr_inc(wr_ptr_r) : wr_ptr_r;
  // Ready also loads from the early reset, so that it is low in every reset
  // cycle
  assign ready_nxt  = i_rst_next_n && i_en && (32'(count_nxt) < DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      ready_r <= 1'b0;
      load_r <= '0;
      nonempty_r <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      if (i_pop) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      count_r <= count_nxt;
      // Flags from the next count so that they leave registers
      ready_r <= ready_nxt;
      for (int i = 0; i < DEPTH; i++) begin
        load_r[i] <= ready_nxt && (32'(wr_ptr_nxt) == i);
      end
      nonempty_r <= (count_nxt != '0);
    end
  end

  // STORAGE
  // The free entry at the write pointer loads in every cycle with ready
  // high, and only the pointer waits for valid. Each entry has its own
  // registered enable, so neither valid nor ready reaches the wide entry.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (load_r[i]) begin
        mem[i] <= i_data;
      end
    end
  end

  assign o_ready = ready_r;
  assign o_nonempty = nonempty_r;
  assign o_head = mem[rd_ptr_r];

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

  a_no_overflow :
  assert property (@(posedge i_clk) push |-> (32'(count_r) < DEPTH));
  a_no_underflow :
  assert property (@(posedge i_clk) i_pop |-> (count_r != '0));
  a_count_range :
  assert property (@(posedge i_clk) 32'(count_r) <= DEPTH);
  a_nonempty :
  assert property (@(posedge i_clk) nonempty_r == (count_r != '0));
  a_no_ready_when_disabled :
  assert property (@(posedge i_clk) !i_en |=> !o_ready);
  a_no_ready_when_full :
  assert property (@(posedge i_clk) o_ready |-> (32'(count_r) < DEPTH));
  a_load_at_write_pointer :
  assert property (@(posedge i_clk)
    load_r == (ready_r ? (DEPTH'(1) << wr_ptr_r) : '0));
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_next_n |=> !o_ready);
`endif

endmodule
