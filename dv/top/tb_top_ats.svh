// ASYNCHRONOUS TRAFFIC SHAPING: TIME, HOST HELPERS AND CHECKS

localparam logic [15:0] REG_ATS_INC = 16'h0080;
localparam logic [15:0] REG_ATS_TIME_LO = 16'h0084;
localparam logic [15:0] REG_ATS_TIME_MID = 16'h0088;
localparam logic [15:0] REG_ATS_TIME_HI = 16'h008C;

localparam longint unsigned ATS_OCTET_UNITS = 64'd8_000_000_000 << ATS_FRAC;  // 8e9 x 2^20

// HOST HELPERS
// Octet time in units of 2^-20 ns, rounded up, so the programmed rate never
// exceeds rate_bps. A rate of zero gives zero, which a test can use to
// provoke CERR_RANGE.
function automatic longint unsigned ats_byte_time(longint unsigned rate_bps);
  /*verilator no_inline_task*/
  if (rate_bps == 0) return 0;
  return (ATS_OCTET_UNITS + rate_bps - 1) / rate_bps;
endfunction

function automatic ats_cfg_t ats_cfg(bit enable, int unsigned group, longint unsigned rate_bps,
                                     int unsigned cbs);
  /*verilator no_inline_task*/
  ats_cfg_t c;
  c = '0;
  c.enable = enable;
  c.group_id = ATS_GROUP_W'(group);
  c.byte_time = ATS_BYTE_TIME_W'(ats_byte_time(rate_bps));
  c.cbs = BURST_W'(cbs);
  return c;
endfunction

// Filter row with an ATS scheduler; ats below zero leaves ats_valid clear
function automatic filter_cfg_t filter_cfg_ats(int unsigned max_sdu, bit block_en, int gate,
                                               int meter, int ats);
  /*verilator no_inline_task*/
  return filter_cfg(max_sdu, block_en, gate, meter, ats);
endfunction

task automatic ats_sched_write(int unsigned s, ats_cfg_t cfg, cmd_err_e exp_err = CERR_NONE);
  simple_cmd(CMD_WRITE, TBL_ATS_CFG, s, DATA_W'(cfg), $bits(ats_cfg_t), exp_err);
endtask

task automatic ats_group_write(int unsigned g, int unsigned max_residence_ns,
                               cmd_err_e exp_err = CERR_NONE);
  ats_group_cfg_t c;
  c.max_residence = ATS_RES_W'(max_residence_ns);
  simple_cmd(CMD_WRITE, TBL_ATS_GRP_CFG, g, DATA_W'(c), $bits(ats_group_cfg_t), exp_err);
endtask

task automatic ats_sched_reset(int unsigned s);
  simple_cmd(CMD_RESET, TBL_ATS_ST, s, '0, 0, CERR_NONE);
endtask

task automatic ats_group_reset(int unsigned g);
  simple_cmd(CMD_RESET, TBL_ATS_GRP_ST, g, '0, 0, CERR_NONE);
endtask

// Reads are compared with the model at their dispatch by the host driver
task automatic ats_state_read(int unsigned s, output ats_state_t st);
  logic [DATA_W-1:0] rdata;
  table_read(TBL_ATS_ST, s, $bits(ats_state_t), rdata);
  st = rdata[$bits(ats_state_t)-1:0];
endtask

task automatic ats_group_read(int unsigned g, output ats_group_state_t st);
  logic [DATA_W-1:0] rdata;
  table_read(TBL_ATS_GRP_ST, g, $bits(ats_group_state_t), rdata);
  st = rdata[$bits(ats_group_state_t)-1:0];
endtask

task automatic ats_state_check(int unsigned s);
  ats_state_t st;
  ats_state_read(s, st);
endtask

task automatic ats_group_check(int unsigned g);
  ats_group_state_t st;
  ats_group_read(g, st);
endtask

task automatic ats_counter_read(int unsigned s, ats_cnt_e c, bit clear,
                                output logic [CNT_W-1:0] value);
  counter_read(TBL_ATS_CNT, s * NUM_ATS_CNT + c, clear, value);
endtask

task automatic ats_counters_check(int unsigned s);
  logic [CNT_W-1:0] value;
  for (int c = 0; c < NUM_ATS_CNT; c++) ats_counter_read(s, ats_cnt_e'(c), 0, value);
endtask

task automatic ats_inc_write(logic [31:0] value);
  reg_write(REG_ATS_INC, value);
endtask

// The low words are held by the block, and the write of the high word loads
task automatic ats_time_load(logic [71:0] value);
  reg_write(REG_ATS_TIME_LO, value[31:0]);
  reg_write(REG_ATS_TIME_MID, value[63:32]);
  reg_write(REG_ATS_TIME_HI, 32'(value[71:64]));
endtask

// Each word is compared with the model by the host driver
task automatic ats_time_read(output logic [71:0] value);
  logic [31:0] word;
  reg_read(REG_ATS_TIME_LO, word);
  value[31:0] = word;
  reg_read(REG_ATS_TIME_MID, word);
  value[63:32] = word;
  reg_read(REG_ATS_TIME_HI, word);
  value[71:64] = word[7:0];
endtask
