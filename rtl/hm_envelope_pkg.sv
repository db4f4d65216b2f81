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

  // PIPELINE STAGES
  localparam int unsigned S_RD = ST_FLT_OUT;  // op classes, RAM reads issued
  localparam int unsigned S_DEC = S_RD + 2;  // RAM data, decode and merge
  localparam int unsigned S_TIME = S_RD + 3;  // time step, enable and commit checks
  localparam int unsigned S_MUL = S_TIME + 1;  // product inputs, commit writes
  localparam int unsigned S_PRE = S_MUL + 3;  // products out, charge in
  localparam int unsigned S_WAVE = ST_ENV_FIRST;  // C4, the first wavefront stage
  localparam int unsigned S_WB = S_WAVE + ENV_STAGES;  // write-back, verdict
  localparam int unsigned S_OUT = S_WB + 1;  // response
  localparam int unsigned ENV_BUCKETS = 2 * ENV_RANKS;  // C of members 0 to 3, then E

  // ROWS
  localparam int unsigned ENV_CFG_W = $bits(env_cfg_t);
  localparam int unsigned ENV_CFG_CODE_W = ecc_code_w(ENV_CFG_W);
  localparam int unsigned ENV_CFG_ROW_W = ENV_CFG_W + ENV_CFG_CODE_W;
  localparam int unsigned ENV_ST_W = $bits(env_state_t);
  localparam int unsigned ENV_ST_CODE_W = ecc_code_w(ENV_ST_W);
  localparam int unsigned ENV_ST_ROW_W = ENV_ST_W + ENV_ST_CODE_W;
  localparam int unsigned ENV_ENABLE_BIT = ENV_CFG_W;  // enable bit of a commit and a read
  localparam int unsigned ENV_LANE_W = 64;  // one bucket of a state read

  // What an op does at the envelope
  typedef enum logic [2:0] {
    ENV_KIND_NONE       = 3'd0,
    ENV_KIND_DESC       = 3'd1,
    ENV_KIND_MTR_COMMIT = 3'd2,
    ENV_KIND_CFG_COMMIT = 3'd3,
    ENV_KIND_CFG_READ   = 3'd4,
    ENV_KIND_ST_READ    = 3'd5,
    ENV_KIND_ST_RESET   = 3'd6,
    ENV_KIND_SCRUB      = 3'd7
  } env_kind_e;

  // Fields of a member row that the wavefront uses
  typedef struct packed {
    logic               coupling;
    logic [BURST_W-1:0] cbs;
    logic [BURST_W-1:0] ebs;
  } env_member_t;

  // What one wavefront stage does with its bucket
  typedef enum logic [1:0] {
    ENV_MODE_UPDATE = 2'd0,
    ENV_MODE_HOLD   = 2'd1,
    ENV_MODE_CLAMP  = 2'd2,
    ENV_MODE_FILL   = 2'd3
  } env_mode_e;

endpackage
