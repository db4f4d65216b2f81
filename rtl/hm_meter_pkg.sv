// Stage numbers and widths shared by the meter modules.
package hm_meter_pkg;
  import hm_pkg::*;

  // PIPELINE STAGES
  localparam int unsigned S_RD = ST_FLT_OUT;  // RAM reads issued
  localparam int unsigned S_DEC = S_RD + 2;  // RAM data, ECC decode
  localparam int unsigned S_TIME = S_RD + 3;  // time step
  localparam int unsigned S_MUL = S_TIME + 1;  // product inputs
  localparam int unsigned S_PRE = S_MUL + 3;  // product out, gate result in
  localparam int unsigned S_BKT = S_PRE + 1;  // bucket step
  localparam int unsigned S_WB = S_BKT + 1;  // write-back
  localparam int unsigned S_RES = S_WB + 1;  // standalone verdict
  localparam int unsigned S_LANE = ST_ENV_FIRST + ENV_RANKS;  // excess stage of envelope member 0
  localparam int unsigned S_ENV_RES = ST_MTR_OUT - 1;  // envelope verdict
  localparam int unsigned S_OUT = ST_MTR_OUT;

  // ROWS
  localparam int unsigned CFG_W = $bits(meter_cfg_t);
  localparam int unsigned ST_W = $bits(meter_state_t);
  localparam int unsigned CFG_CODE_W = ecc_code_w(CFG_W);
  localparam int unsigned ST_CODE_W = ecc_code_w(ST_W);
  localparam int unsigned CFG_ROW_W = CFG_W + CFG_CODE_W;
  localparam int unsigned ST_ROW_W = ST_W + ST_CODE_W;

  // PRODUCTS
  localparam int unsigned LIMIT_W = BUCKET_W + 1;
  localparam int unsigned REFILL_W = LIMIT_W + 1;
  localparam int unsigned BYTES_W = LEN_W + 1;
  localparam int unsigned NB_PER_BYTE_W = 34;
  localparam int unsigned CHARGE_W = BYTES_W + NB_PER_BYTE_W - 1;
  localparam logic [NB_PER_BYTE_W-1:0] NB_PER_BYTE = 34'd8_000_000_000;

endpackage
