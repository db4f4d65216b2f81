// Stage numbers, row widths, op kinds and time offsets of the ATS modules.
package hm_ats_pkg;
  import hm_pkg::*;

  // PIPELINE STAGES
  localparam int unsigned S_TIME = ST_OP;  // arrival time formed
  localparam int unsigned S_CFG = ST_FLT_OUT;  // scheduler configuration read or write
  localparam int unsigned S_CFG_OUT = S_CFG + 4;  // scheduler configuration registered
  localparam int unsigned S_MUL = ST_ACT_OUT - 1;  // d and f registered
  localparam int unsigned S_GCFG = S_CFG_OUT + 1;  // group configuration read or write
  localparam int unsigned S_GCFG_OUT = S_GCFG + 4;  // group configuration registered
  localparam int unsigned S_RD = ST_ACT_OUT - 2;  // state reads issued
  localparam int unsigned S_DEC = S_RD + 2;  // state rows out of the RAMs, decode and merge
  localparam int unsigned S_STEP = S_DEC + 1;  // the step
  localparam int unsigned S_WB = S_STEP + 1;  // state write-back, outcome registered

  // ROWS
  localparam int unsigned CFG_W = $bits(ats_cfg_t);
  localparam int unsigned GCFG_W = $bits(ats_group_cfg_t);
  localparam int unsigned TIME_ROW_W = ATS_TIME_W + ecc_code_w(ATS_TIME_W);

  // The state rows are 96 bits wide in their RAMs and the group configuration
  // rows 64, so that the wrappers choose the 32-bit two-port macros already in
  // the design instead of a 16-bit one.
  localparam int unsigned TIME_RAM_W = 96;
  localparam int unsigned GCFG_RAM_W = 64;

  // What an op does at the ATS rows
  typedef enum logic [3:0] {
    ATS_KIND_NONE       = 4'd0,
    ATS_KIND_FRAME      = 4'd1,
    ATS_KIND_VISIT      = 4'd2,
    ATS_KIND_SCRUB      = 4'd3,
    ATS_KIND_CFG_READ   = 4'd4,
    ATS_KIND_CFG_WRITE  = 4'd5,
    ATS_KIND_GCFG_READ  = 4'd6,
    ATS_KIND_GCFG_WRITE = 4'd7,
    ATS_KIND_ST_READ    = 4'd8,
    ATS_KIND_ST_RESET   = 4'd9,
    ATS_KIND_GST_READ   = 4'd10,
    ATS_KIND_GST_RESET  = 4'd11
  } ats_kind_e;

  // TIME OFFSETS
  // Floors, lost-row values and initial rows, relative to the op's ATS time
  localparam logic [ATS_TIME_W-1:0] ATS_D = ATS_TIME_W'(1) << ATS_D_LOG2;
  localparam logic [ATS_TIME_W-1:0] ATS_LAG = ATS_TIME_W'(1) << ATS_LAG_LOG2;
  localparam logic [ATS_TIME_W-1:0] ATS_LEAD = ATS_TIME_W'(1) << ATS_LEAD_LOG2;
  localparam logic [ATS_TIME_W-1:0] BET_FLOOR_OFS = -(ATS_LAG + ATS_D);
  localparam logic [ATS_TIME_W-1:0] GET_FLOOR_OFS = -ATS_LAG;
  localparam logic [ATS_TIME_W-1:0] BET_LOST_OFS = ATS_LEAD + ATS_D;
  localparam logic [ATS_TIME_W-1:0] GET_LOST_OFS = ATS_LEAD;
  localparam logic [ATS_TIME_W-1:0] CEIL_OFS = (ATS_TIME_W'(1) << ATS_FRAC) - 1'b1;

  // Age of an in-range descriptor in ns, from -2^10 to 2^13
  localparam int unsigned AGE_W = 16;

  // LATE COPY OF THE ATS TIME
  localparam int unsigned TIME_LAG = S_MUL - 1;  // cycles behind A
  localparam int unsigned TIME_LOADS = 2;  // loads waiting to be replayed
  localparam int unsigned TIME_INCS = 4;  // ATS_INC changes waiting to be replayed

endpackage
