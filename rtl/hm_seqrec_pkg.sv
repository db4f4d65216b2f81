// Stage numbers, row widths and op kinds shared by the sequence recovery modules.
package hm_seqrec_pkg;
  import hm_pkg::*;

  // PIPELINE STAGES
  localparam int unsigned S_MAP = ST_SID_OUT;  // map read or host map access
  localparam int unsigned S_MAP_DEC = S_MAP + 2;  // map row out of the RAM, decode
  localparam int unsigned S_MAP_OUT = S_MAP + 3;  // map result registered
  localparam int unsigned S_RD = ST_ATS_OUT - 2;  // state read issued
  localparam int unsigned S_CFG = S_RD - 2;  // configuration read or write
  localparam int unsigned S_CFG_OUT = S_CFG + 4;  // configuration registered
  localparam int unsigned S_DEC = S_RD + 2;  // state row out of the RAM, decode and merge
  localparam int unsigned S_STEP = S_RD + 3;  // the step
  localparam int unsigned S_WB = S_STEP + 1;  // state write-back, outcome registered

  // ROWS
  localparam int unsigned MAP_W = $bits(seq_map_t);
  localparam int unsigned CFG_W = $bits(seq_cfg_t);
  localparam int unsigned ST_W = $bits(seq_state_t);
  localparam int unsigned MAP_CODE_W = ecc_code_w(MAP_W);
  localparam int unsigned CFG_CODE_W = ecc_code_w(CFG_W);
  localparam int unsigned ST_CODE_W = ecc_code_w(ST_W);
  localparam int unsigned MAP_ROW_W = MAP_W + MAP_CODE_W;
  localparam int unsigned CFG_ROW_W = CFG_W + CFG_CODE_W;
  localparam int unsigned ST_ROW_W = ST_W + ST_CODE_W;

  // What an op does at the configuration and state rows
  typedef enum logic [3:0] {
    SEQ_KIND_NONE      = 4'd0,
    SEQ_KIND_LOOKUP    = 4'd1,  // descriptor before its map row is known
    SEQ_KIND_FRAME     = 4'd2,  // descriptor with a valid map row
    SEQ_KIND_VISIT     = 4'd3,
    SEQ_KIND_SCRUB     = 4'd4,
    SEQ_KIND_CFG_READ  = 4'd5,
    SEQ_KIND_CFG_WRITE = 4'd6,
    SEQ_KIND_ST_READ   = 4'd7,
    SEQ_KIND_ST_CLEAR  = 4'd8,
    SEQ_KIND_ST_RESET  = 4'd9
  } seq_kind_e;

  localparam logic [SEQ_NUM_W-1:0] SEQ_NUM_RESET = '1;

  // State row written by initialization and by the rewrite of a lost row
  function automatic seq_state_t seq_reset_row();
    seq_state_t row;
    row = '0;
    row.take_any = 1'b1;
    row.rec_seq = SEQ_NUM_RESET;
    return row;
  endfunction

endpackage
