// One envelope update computed with exact and with saturated elapsed time and products.
module fv_env_saturation #(
    // Products from rates and elapsed time (FREE = 0), or free products
    // bounded as multiplication bounds them (FREE = 1)
    parameter bit                FREE      = 1'b0,
    parameter bit                SAT_SUMS  = 1'b1,    // offers and overflows passed on saturate too
    parameter int unsigned       W         = 24,      // exact work width
    parameter int unsigned       LIMIT_W   = 4,
    parameter longint unsigned   LIMIT_MAX = 15,      // largest CBS or EBS
    parameter int unsigned       RATE_W    = 4,
    parameter longint unsigned   RATE_MIN  = 3,       // least nonzero rate or cap
    parameter int unsigned       D_W       = 8,
    parameter longint unsigned   D_MAX     = 63,      // elapsed saturates here
    parameter int unsigned       PROD_W    = 15,      // free exact products
    parameter int unsigned       P_LOG2    = 8        // products saturate at 2^P_LOG2
) (
    input logic                                 i_clk,
    input logic [        D_W-1:0]               i_elapsed,
    input logic [        3:0][3:0][RATE_W-1:0]  i_rate,       // member k: CIR, CIRmax, EIR, EIRmax
    input logic                                 i_d_saturates,
    input logic [        3:0][3:0]              i_zero,
    input logic [        3:0][3:0][PROD_W-1:0]  i_exact,
    input logic [        3:0][3:0][PROD_W-1:0]  i_saturated,
    input logic [        3:0][LIMIT_W-1:0]      i_cbs,
    input logic [        3:0][LIMIT_W-1:0]      i_ebs,
    input logic [        3:0][LIMIT_W-1:0]      i_c,
    input logic [        3:0][LIMIT_W-1:0]      i_e,
    input logic [        3:0]                   i_coupling,
    input logic                                 i_cf0,
    input logic [        1:0]                   i_member,     // the op's member
    input logic                                 i_colored,
    input logic                                 i_yellow_in,
    input logic [  LIMIT_W:0]                   i_charge
);

  localparam logic [W-1:0] P = W'(1) << P_LOG2;
  localparam logic [W-1:0] SAT_MIN = W'(RATE_MIN) * W'(D_MAX);  // a saturated elapsed time at the least rate
  localparam int unsigned CIR = 0;
  localparam int unsigned CIR_MAX = 1;
  localparam int unsigned EIR = 2;
  localparam int unsigned EIR_MAX = 3;

  // The bounds that make saturation exact must hold at these widths
  if (W'(9) * W'(LIMIT_MAX) >= P || W'(9) * W'(LIMIT_MAX) >= SAT_MIN) begin : g_bounds
    $error("saturation bounds do not hold at these widths");
  end

  typedef struct packed {
    logic [3:0][W-1:0] c;
    logic [3:0][W-1:0] e;
    logic [1:0]        color;  // 0 green, 1 yellow, 2 red, 3 not colored
  } update_t;

  function automatic logic [W-1:0] min2(logic [W-1:0] x, logic [W-1:0] y);
    return (x < y) ? x : y;
  endfunction

  function automatic logic [W-1:0] sat(logic [W-1:0] x, logic on);
    return on ? min2(x, P) : x;
  endfunction

  // PRODUCTS
  logic [3:0][3:0][W-1:0] prod_exact;
  logic [3:0][3:0][W-1:0] prod_sat;
  logic                   d_saturates;
  logic                   product_saturates;
  logic                   products_legal;

  always_comb begin
    logic [W-1:0] d_sat;
    d_sat = (W'(i_elapsed) > W'(D_MAX)) ? W'(D_MAX) : W'(i_elapsed);
    products_legal = 1'b1;
    product_saturates = 1'b0;
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < 4; j++) begin
        if (FREE) begin
          prod_exact[k][j] = W'(i_exact[k][j]);
          prod_sat[k][j] = W'(i_saturated[k][j]);
          // What multiplication guarantees: a zero rate gives zero; with a
          // saturated elapsed time a nonzero rate gives at least SAT_MIN and
          // the exact product is no smaller; otherwise the product is
          // saturated at P alone
          if (i_zero[k][j]) begin
            products_legal &= (prod_exact[k][j] == '0) && (prod_sat[k][j] == '0);
          end else if (i_d_saturates) begin
            products_legal &= (prod_sat[k][j] >= SAT_MIN) && (prod_sat[k][j] <= P)
                && (prod_exact[k][j] >= prod_sat[k][j]);
          end else begin
            products_legal &= (prod_sat[k][j] == min2(prod_exact[k][j], P));
          end
        end else begin
          prod_exact[k][j] = W'(i_rate[k][j]) * W'(i_elapsed);
          prod_sat[k][j] = min2(W'(i_rate[k][j]) * d_sat, P);
          if (i_rate[k][j] != '0 && i_rate[k][j] < RATE_W'(RATE_MIN)) products_legal = 1'b0;
        end
        if (prod_exact[k][j] > P) product_saturates = 1'b1;
      end
    end
    d_saturates = FREE ? i_d_saturates : (W'(i_elapsed) > W'(D_MAX));
  end

  // One update with the committed chain, the excess chain and the coloring
  // of the op's member. With saturate set, the saturated products are used
  // and, with SAT_SUMS, every offer and every overflow passed on saturates.
  function automatic update_t update(logic saturate, logic [3:0][3:0][W-1:0] prod);
    update_t r;
    logic [3:0][W-1:0] o_c;
    logic [W-1:0] offer;
    logic [W-1:0] carry;
    logic [W-1:0] level;
    logic sums;
    sums = saturate && SAT_SUMS;

    // Committed chain, rank 4 (member 0) first
    carry = '0;
    for (int k = 0; k < 4; k++) begin
      offer = sat(prod[k][CIR] + carry, sums);
      level = W'(i_c[k]) + min2(offer, prod[k][CIR_MAX]);
      r.c[k] = min2(level, W'(i_cbs[k]));
      o_c[k] = (W'(i_c[k]) + offer > W'(i_cbs[k])) ? W'(i_c[k]) + offer - W'(i_cbs[k]) : '0;
      o_c[k] = sat(o_c[k], sums);
      carry = i_coupling[k] ? '0 : o_c[k];
    end

    // Excess chain, fed by what rank 1 overflows when CF0 is set
    carry = (i_cf0 && !i_coupling[3]) ? o_c[3] : '0;
    for (int k = 0; k < 4; k++) begin
      offer = sat(prod[k][EIR] + carry + (i_coupling[k] ? o_c[k] : '0), sums);
      level = W'(i_e[k]) + min2(offer, prod[k][EIR_MAX]);
      r.e[k] = min2(level, W'(i_ebs[k]));
      carry = (W'(i_e[k]) + offer > W'(i_ebs[k])) ? W'(i_e[k]) + offer - W'(i_ebs[k]) : '0;
      carry = sat(carry, sums);
    end

    // Coloring of the op's member on its refreshed buckets
    r.color = 2'd3;
    if (i_colored) begin
      if (!i_yellow_in && r.c[i_member] >= W'(i_charge)) begin
        r.color = 2'd0;
        r.c[i_member] = r.c[i_member] - W'(i_charge);
      end else if (r.e[i_member] >= W'(i_charge)) begin
        r.color = 2'd1;
        r.e[i_member] = r.e[i_member] - W'(i_charge);
      end else begin
        r.color = 2'd2;
      end
    end
    return r;
  endfunction

  update_t exact;
  update_t saturated;
  logic    legal;
  logic    same;

  always_comb begin
    exact = update(1'b0, prod_exact);
    saturated = update(1'b1, prod_sat);
    same = (exact == saturated);
    legal = products_legal;
    for (int k = 0; k < 4; k++) begin
      if (W'(i_cbs[k]) > W'(LIMIT_MAX) || W'(i_ebs[k]) > W'(LIMIT_MAX)) legal = 1'b0;
      if (i_c[k] > i_cbs[k] || i_e[k] > i_ebs[k]) legal = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (legal);
    f_saturation_exact : assert (same);
`ifdef FV_COVER
    c_d_saturates : cover (d_saturates && exact.color == 2'd0);
    c_product_saturates : cover (!d_saturates && product_saturates && exact.color == 2'd1);
`endif
  end
`else
  // CONCURRENT FORM
  a_saturation_exact :
  assert property (@(posedge i_clk) legal |-> same);
`endif

endmodule
