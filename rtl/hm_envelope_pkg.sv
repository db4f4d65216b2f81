// Widths and constants shared by the envelope modules.
package hm_envelope_pkg;
  import hm_pkg::*;

  // DATAPATH WIDTHS
  localparam int unsigned ENV_OFFER_W = 66;  // offers and overflows, exact below 2^65
  localparam int unsigned ENV_PROD_W = ENV_PRODUCT_LOG2 + 1;  // products, at most 2^61
  localparam int unsigned ENV_LIMIT_W = hm_meter_pkg::LIMIT_W;  // limits in nano-bits
  localparam int unsigned ENV_CHARGE_W = ENV_LIMIT_W;  // a charge or a new limit
  localparam int unsigned ENV_RATES = 4;  // products per member
  localparam int unsigned ENV_RATE_CIR = 0;
  localparam int unsigned ENV_RATE_CIR_MAX = 1;
  localparam int unsigned ENV_RATE_EIR = 2;
  localparam int unsigned ENV_RATE_EIR_MAX = 3;
  localparam logic [ENV_PROD_W-1:0] ENV_PROD_MAX = ENV_PROD_W'(1) << ENV_PRODUCT_LOG2;
  localparam int unsigned ENV_WORK_W = ENV_OFFER_W + 2;  // signed sums of offers and limits

  // Carry-save pair of the bucket stage
  typedef struct packed {
    logic [ENV_WORK_W-1:0] sum;
    logic [ENV_WORK_W-1:0] carry;
  } env_redundant_t;

endpackage
