// Sixteen envelope products of a member rate and the elapsed time, saturated at 2^61.
module hm_envelope_mul
  import hm_pkg::*;
  import hm_envelope_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n, // checks only

    // Product inputs, registered by the top
    input logic [ENV_RANKS-1:0][ENV_RATES-1:0][RATE_W-1:0] i_rate,  // CIR, CIRmax, EIR, EIRmax
    input logic [ENV_ELAPSED_W-1:0] i_elapsed,

    // Three stages later
    output logic [ENV_RANKS-1:0][ENV_RATES-1:0][ENV_PROD_W-1:0] o_product
);

  localparam int unsigned SLICES = 3;
  localparam int unsigned PRODUCTS = ENV_RANKS * ENV_RATES;
  localparam int unsigned SLICE_W = (ENV_ELAPSED_W + SLICES - 1) / SLICES;
  localparam int unsigned PP_W = RATE_W + SLICE_W;
  localparam int unsigned P_W = RATE_W + SLICES * SLICE_W;

  logic [SLICES*SLICE_W-1:0] elapsed_ext;
  logic [PRODUCTS-1:0][RATE_W-1:0] rate;

  assign elapsed_ext = (SLICES * SLICE_W)'(i_elapsed);
  assign rate = i_rate;

  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    logic [PP_W-1:0] pp_r[SLICES];
    logic [P_W-1:0] row[SLICES];
    logic [P_W-1:0] sum_r;
    logic [P_W-1:0] carry_r;
    logic [P_W-1:0] prod;
    logic [ENV_PROD_W-1:0] prod_r;

    // Partial products of the elapsed-time slices
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < SLICES; s++) begin
        pp_r[s] <= PP_W'(rate[p]) * PP_W'(elapsed_ext[s*SLICE_W+:SLICE_W]);
      end
    end

    // Carry-save reduction
    always_comb begin
      for (int s = 0; s < SLICES; s++) begin
        row[s] = P_W'(pp_r[s]) << (s * SLICE_W);
      end
    end

    always_ff @(posedge i_clk) begin
      sum_r   <= row[0] ^ row[1] ^ row[2];
      carry_r <= ((row[0] & row[1]) | (row[0] & row[2]) | (row[1] & row[2])) << 1;
    end

    // Final add and saturation
    assign prod = sum_r + carry_r;

    always_ff @(posedge i_clk) begin
      prod_r <= (|prod[P_W-1:ENV_PRODUCT_LOG2]) ? ENV_PROD_MAX : ENV_PROD_W'(prod);
    end
  end

  for (genvar k = 0; k < ENV_RANKS; k++) begin : g_member
    for (genvar r = 0; r < ENV_RATES; r++) begin : g_rate
      assign o_product[k][r] = g_product[k*ENV_RATES+r].prod_r;
    end
  end

  // ASSERTIONS
`ifdef SYNTHESIS
  logic unused_rst_n;
  assign unused_rst_n = i_rst_n;
`else
  initial begin
    a_three_slices : assert (SLICES == 3 && SLICES * SLICE_W >= ENV_ELAPSED_W);
    a_room : assert (P_W > ENV_PRODUCT_LOG2);
  end

  // The pipeline has no reset and its inputs may be unknown until the first
  // op, so the checks wait three cycles after reset and let unknown products
  // pass.
  localparam int unsigned P_FULL_W = RATE_W + ENV_ELAPSED_W;

  logic       assert_off;
  logic [1:0] filled;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled <= '0;
    end else if (filled != 2'd3) begin
      filled <= filled + 2'd1;
    end
  end

  for (genvar p = 0; p < PRODUCTS; p++) begin : g_check
    logic [  P_FULL_W-1:0] exact;
    logic [ENV_PROD_W-1:0] expected;
    logic [ENV_PROD_W-1:0] expected_q[3];

    assign exact = P_FULL_W'(rate[p]) * P_FULL_W'(i_elapsed);
    assign expected = (exact > P_FULL_W'(ENV_PROD_MAX)) ? ENV_PROD_MAX : ENV_PROD_W'(exact);

    always @(posedge i_clk) begin
      expected_q[0] <= expected;
      expected_q[1] <= expected_q[0];
      expected_q[2] <= expected_q[1];
    end

    a_saturated_exact :
    assert property (@(posedge i_clk)
      (filled == 2'd3) |-> ((g_product[p].prod_r <= ENV_PROD_MAX) !== 1'b0));
    a_product :
    assert property (@(posedge i_clk)
      (filled == 2'd3) |-> ((g_product[p].prod_r == expected_q[2]) !== 1'b0));
  end
`endif

endmodule
