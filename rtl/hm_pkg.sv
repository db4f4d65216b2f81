// Shared types, sizes and pipeline stage numbers of the policing subsystem.
package hm_pkg;

  // PORTS AND SIZES
  localparam int unsigned NUM_PORTS = 12;
  localparam int unsigned PORT_W = 4;

  localparam int unsigned SID_WAYS = 4;
  localparam int unsigned SID_DEPTH = 2048;
  localparam int unsigned SID_CAM_DEPTH = 32;
  localparam int unsigned NUM_HANDLES = 4096;
  localparam int unsigned NUM_PRIOS = 8;
  localparam int unsigned NUM_FILTERS = 1024;
  localparam int unsigned NUM_METERS = 1024;
  localparam int unsigned NUM_GATES = 128;
  localparam int unsigned LIST_LEN = 64;
  localparam int unsigned NUM_SEQ_FUNCS = 1024;
  localparam int unsigned NUM_ATS_SCHEDS = 1024;
  localparam int unsigned NUM_ATS_GROUPS = 256;

  localparam int unsigned HANDLE_W = 12;
  localparam int unsigned FILTER_W = 10;
  localparam int unsigned METER_W = 10;
  localparam int unsigned GATE_W = 7;
  localparam int unsigned LIST_IDX_W = 6;
  localparam int unsigned SEQ_FN_W = 10;
  localparam int unsigned ATS_W = 10;
  localparam int unsigned ATS_GROUP_W = 8;
  localparam int unsigned INDEX_W = 16;

  // PIPELINE STAGES
  // Cycle after dispatch in which a unit's output register holds the op.
  localparam int unsigned ST_OP = 2;
  localparam int unsigned ST_SID_OUT = 8;
  localparam int unsigned ST_FLT_OUT = 16;
  localparam int unsigned ST_GATE_OUT = 23;
  localparam int unsigned ENV_STAGES = 8;  // C4 to C1, then E4 to E1
  localparam int unsigned ST_ENV_FIRST = ST_GATE_OUT + 1;
  localparam int unsigned ST_MTR_OUT = ST_ENV_FIRST + ENV_STAGES + 1;
  localparam int unsigned ST_ACT_OUT = ST_MTR_OUT + 1;
  localparam int unsigned ST_ATS_OUT = ST_ACT_OUT + 2;
  localparam int unsigned ST_SEQ_OUT = ST_ATS_OUT + 2;
  localparam int unsigned LATENCY = ST_SEQ_OUT + 1;
  localparam int unsigned ST_CMD_LAST = LATENCY;  // hm_stats, last to decode the command bus

  // TIME
  localparam int unsigned TIME_W = 64;
  localparam int unsigned PTP_SEC_W = 48;
  localparam int unsigned PTP_NS_W = 32;
  localparam int unsigned SEC_LIMIT_W = 34;
  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;
  localparam int unsigned RANGE_BEHIND_LOG2 = 13;
  localparam int unsigned RANGE_AHEAD_LOG2 = 10;
  localparam int unsigned REFRESH_LAG_LOG2 = 13;
  localparam int unsigned ELAPSED_W = 27;
  localparam int unsigned REBASE_LOG2 = 20;
  localparam int unsigned GATE_REF_ALLOW_LOG2 = 18;
  localparam int unsigned ATS_NS_W = 52;  // eligibility and ATS times in whole ns

  // FRAME FIELDS
  localparam int unsigned LEN_W = 14;
  localparam int unsigned VID_W = 12;
  localparam int unsigned MAC_W = 48;
  localparam int unsigned IP_W = 128;
  localparam int unsigned IPV4_W = 32;
  localparam int unsigned L4_PORT_W = 16;
  localparam int unsigned SEQ_NUM_W = 16;

  typedef enum logic [1:0] {
    L3_NONE = 2'd0,
    L3_IPV4 = 2'd1,
    L3_IPV6 = 2'd2
  } l3_type_e;

  // The sequence fields lead, so that the fields from port on keep their
  // places in the low bits
  typedef struct packed {
    logic                 seq_valid;
    logic [SEQ_NUM_W-1:0] seq_num;
    logic [PORT_W-1:0]    port;
    logic [PTP_SEC_W-1:0] ts_sec;
    logic [PTP_NS_W-1:0]  ts_ns;
    logic [LEN_W-1:0]     length;
    logic [2:0]           pcp;
    logic                 dei;
    logic                 vlan_tagged;
    logic [VID_W-1:0]     vid;
    logic [MAC_W-1:0]     da;
    logic [MAC_W-1:0]     sa;
    l3_type_e             l3_type;
    logic [IP_W-1:0]      src_ip;
    logic [IP_W-1:0]      dst_ip;
    logic [5:0]           dscp;
    logic [7:0]           ip_proto;
    logic                 l4_valid;
    logic [L4_PORT_W-1:0] src_port;
    logic [L4_PORT_W-1:0] dst_port;
  } desc_t;

  // OPS
  typedef enum logic [1:0] {
    OP_DESC  = 2'd0,
    OP_HOST  = 2'd1,
    OP_SWEEP = 2'd2,
    OP_SCRUB = 2'd3
  } op_kind_e;

  // Requester numbers of the dispatch calendar, after the ports.
  localparam int unsigned REQ_HOST = NUM_PORTS;
  localparam int unsigned REQ_SWEEP = NUM_PORTS + 1;
  localparam int unsigned REQ_SCRUB = NUM_PORTS + 2;
  localparam int unsigned NUM_REQ = NUM_PORTS + 3;
  localparam int unsigned CAL_SLOTS = 32;

  // Op as it leaves linearization. A descriptor's time is its own
  // timestamp, every other op's time is the local time minus the lag.
  typedef struct packed {
    logic                 valid;
    op_kind_e             kind;
    logic [PORT_W-1:0]    port;
    logic [TIME_W-1:0]    time_ns;
    logic [TIME_W-1:0]    local_ns;
    logic                 in_range;
    logic                 malformed;
    logic [LEN_W-1:0]     length;
    logic [2:0]           pcp;
    logic                 dei;
    logic                 seq_valid;
    logic [SEQ_NUM_W-1:0] seq_num;
    logic [INDEX_W-1:0]   index;
  } op_t;

  // Drop reasons in falling priority; REASON_NONE is a pass.
  typedef enum logic [3:0] {
    REASON_NONE        = 4'd0,
    REASON_MALFORMED   = 4'd1,
    REASON_ECC         = 4'd2,
    REASON_BLOCKED     = 4'd3,
    REASON_SDU         = 4'd4,
    REASON_GATE_LATCH  = 4'd5,
    REASON_GATE_CLOSED = 4'd6,
    REASON_OCTETS      = 4'd7,
    REASON_RED         = 4'd8,
    REASON_YELLOW      = 4'd9,
    REASON_DUPLICATE   = 4'd10,
    REASON_ROGUE       = 4'd11,
    REASON_TAGLESS     = 4'd12,
    REASON_RESIDENCE   = 4'd13   // ranks after REASON_YELLOW
  } reason_e;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  // UNIT RESULTS
  typedef struct packed {
    logic                handle_valid;
    logic [HANDLE_W-1:0] handle;
    logic                multi_hit;
    logic                ecc_err;
  } sid_res_t;

  typedef struct packed {
    logic                filter_valid;
    logic [FILTER_W-1:0] filter_id;
    logic                gate_valid;
    logic [GATE_W-1:0]   gate_id;
    logic                meter_valid;
    logic [METER_W-1:0]  meter_id;
    logic                ats_valid;
    logic [ATS_W-1:0]    ats_id;
    logic                sdu_fail;
    logic                blocked;
    logic                ecc_err;
  } flt_res_t;

  typedef struct packed {
    logic    pass;
    reason_e reason;
    logic    ipv_valid;
    logic [2:0] ipv;
    logic    ecc_err;
  } gate_res_t;

  typedef struct packed {
    logic   metered;
    color_e color;
    logic   drop;
    logic   ecc_err;
  } mtr_res_t;

  typedef struct packed {
    logic                valid;
    logic [PORT_W-1:0]   port;
    logic                pass;
    reason_e             reason;
    logic [2:0]          ipv;
    logic                de;
    logic                handle_valid;
    logic [HANDLE_W-1:0] handle;
    logic                recovered;
    logic                elig_valid;
    logic [ATS_NS_W-1:0] elig_time;
  } result_t;

  // Counter updates handed from the result to the statistics.
  typedef enum logic [2:0] {
    FCNT_MATCH     = 3'd0,
    FCNT_PASS      = 3'd1,
    FCNT_NOT_PASS  = 3'd2,
    FCNT_SDU_PASS  = 3'd3,
    FCNT_SDU_FAIL  = 3'd4,
    FCNT_RED       = 3'd5
  } filter_cnt_e;
  localparam int unsigned NUM_FILTER_CNT = 6;
  localparam int unsigned NUM_METER_CNT = 3;
  localparam int unsigned CNT_W = 48;

  // Recovery counters of a function, by index within its row
  typedef enum logic [2:0] {
    SCNT_PASSED       = 3'd0,
    SCNT_DISCARDED    = 3'd1,
    SCNT_OUT_OF_ORDER = 3'd2,
    SCNT_ROGUE        = 3'd3,
    SCNT_LOST         = 3'd4,
    SCNT_TAGLESS      = 3'd5,
    SCNT_RESETS       = 3'd6,
    SCNT_LATENT_RESETS = 3'd7
  } seq_cnt_e;
  localparam int unsigned NUM_SEQ_CNT = 8;
  localparam int unsigned SEQ_LOST_W = 5;

  // Recovery counter update of one op; SCNT_LOST adds lost, the rest add one
  typedef struct packed {
    logic                   valid;
    logic [SEQ_FN_W-1:0]    func;
    logic [NUM_SEQ_CNT-1:0] inc;
    logic [SEQ_LOST_W-1:0]  lost;
  } seq_upd_t;

  // ATS counters of a scheduler, by index within its row
  typedef enum logic {
    ACNT_PASSED    = 1'b0,
    ACNT_RESIDENCE = 1'b1
  } ats_cnt_e;
  localparam int unsigned NUM_ATS_CNT = 2;

  typedef struct packed {
    logic                   valid;
    logic [ATS_W-1:0]       sched;
    logic [NUM_ATS_CNT-1:0] inc;
  } ats_upd_t;

  // valid marks a descriptor; seq may also be set by a sweep op
  typedef struct packed {
    logic                      valid;
    logic                      filter_valid;
    logic [FILTER_W-1:0]       filter_id;
    logic [NUM_FILTER_CNT-1:0] filter_inc;
    logic                      meter_valid;
    logic [METER_W-1:0]        meter_id;
    color_e                    color;
    seq_upd_t                  seq;
    ats_upd_t                  ats;
  } stats_upd_t;

  // HOST COMMANDS
  typedef enum logic [3:0] {
    CMD_NOP        = 4'd0,
    CMD_READ       = 4'd1,
    CMD_WRITE      = 4'd2,
    CMD_COMMIT     = 4'd3,
    CMD_CLEAR      = 4'd4,
    CMD_READ_CLEAR = 4'd5,
    CMD_CHANGE     = 4'd6,
    CMD_CANCEL     = 4'd7,
    CMD_LOOKUP     = 4'd8,
    CMD_RESET      = 4'd9
  } cmd_op_e;

  localparam int unsigned TABLE_W = 5;

  typedef enum logic [TABLE_W-1:0] {
    TBL_SID_WAY    = 5'd0,
    TBL_SID_CAM    = 5'd1,
    TBL_FILTER_IDX = 5'd2,
    TBL_FILTER     = 5'd3,
    TBL_METER_CFG  = 5'd4,
    TBL_METER_ST   = 5'd5,
    TBL_GATE_ADMIN = 5'd6,
    TBL_GATE_OPER  = 5'd7,
    TBL_GATE_CFG   = 5'd8,
    TBL_GATE_ST    = 5'd9,
    TBL_FILTER_CNT = 5'd10,
    TBL_METER_CNT  = 5'd11,
    // Log only: gate RAMs that take no host command
    TBL_GATE_WIN   = 5'd12,
    TBL_GATE_CNT   = 5'd13,
    TBL_GATE_ENG   = 5'd14,
    TBL_SEQ_MAP    = 5'd15,
    TBL_SEQ_CFG    = 5'd16,
    TBL_SEQ_ST     = 5'd17,
    TBL_SEQ_CNT    = 5'd18,
    TBL_ATS_CFG    = 5'd19,
    TBL_ATS_ST     = 5'd20,
    TBL_ATS_GRP_CFG = 5'd21,
    TBL_ATS_GRP_ST = 5'd22,
    TBL_ATS_CNT    = 5'd23,
    TBL_ENV_CFG    = 5'd24,
    TBL_ENV_ST     = 5'd25
  } table_e;

  typedef enum logic [2:0] {
    CERR_NONE     = 3'd0,
    CERR_TABLE    = 3'd1,
    CERR_INDEX    = 3'd2,
    CERR_OP       = 3'd3,
    CERR_RANGE    = 3'd4,
    CERR_PENDING  = 3'd5,
    CERR_TOO_LATE = 3'd6
  } cmd_err_e;

  localparam int unsigned DATA_WORDS = 16;
  localparam int unsigned DATA_W = 32 * DATA_WORDS;

  // Held stable by the host interface from issue to response.
  typedef struct packed {
    cmd_op_e            op;
    table_e             tbl;
    logic [INDEX_W-1:0] index;
    logic [1:0]         inject;   // code bits to flip on a table write
    logic [DATA_W-1:0]  wdata;
  } cmd_t;

  // Commit flag: refill both buckets after installing the configuration
  localparam int unsigned COMMIT_REFILL_BIT = DATA_W - 1;

  typedef struct packed {
    logic              valid;
    cmd_err_e          err;
    logic [DATA_W-1:0] rdata;
  } cmd_rsp_t;

  // STREAM IDENTIFICATION
  typedef enum logic [1:0] {
    SID_FN_OFF  = 2'd0,
    SID_FN_NULL = 2'd1,
    SID_FN_SMAC = 2'd2,
    SID_FN_IP   = 2'd3
  } sid_fn_e;

  // IP key field mask bits
  localparam int unsigned IPM_DA = 0;
  localparam int unsigned IPM_VID = 1;
  localparam int unsigned IPM_SRC_IP = 2;
  localparam int unsigned IPM_DST_IP = 3;
  localparam int unsigned IPM_DSCP = 4;
  localparam int unsigned IPM_PROTO = 5;
  localparam int unsigned IPM_SRC_PORT = 6;
  localparam int unsigned IPM_DST_PORT = 7;

  typedef struct packed {
    sid_fn_e             fn_other;
    sid_fn_e             fn_ipv4;
    sid_fn_e             fn_ipv6;
    logic [7:0]          ip_mask;
    logic                default_valid;
    logic [HANDLE_W-1:0] default_handle;
  } port_cfg_t;

  // Key of a lookup: function, frame class and the fields.
  localparam int unsigned KEY_W = 368;
  localparam int unsigned HALF_KEY_W = KEY_W / 2;
  localparam int unsigned HASH_W = 11;

  typedef struct packed {
    logic [1:0]          fn;
    logic                wide;
    logic [KEY_W-4:0]    fields;
  } sid_key_t;

  // Way row; a wide (IPv6) entry keeps one key half in each way of a pair.
  localparam int unsigned PAIR_TAG_W = 12;
  typedef struct packed {
    logic                  valid;
    logic                  wide;
    logic                  upper;
    logic [PAIR_TAG_W-1:0] pair_tag;
    logic [NUM_PORTS-1:0]  port_mask;
    logic [HANDLE_W-1:0]   handle;
    logic [HALF_KEY_W-1:0] key_half;
  } sid_way_row_t;

  typedef struct packed {
    logic                 valid;
    logic [NUM_PORTS-1:0] port_mask;
    logic [HANDLE_W-1:0]  handle;
    logic [KEY_W-1:0]     key;
  } sid_cam_row_t;

  typedef struct packed {
    logic                hit;
    logic                multi_hit;
    logic                in_cam;
    logic [12:0]         location;
    logic [HANDLE_W-1:0] handle;
  } sid_lookup_t;

  // FILTERS
  typedef struct packed {
    logic                valid;
    logic [FILTER_W-1:0] filter_id;
  } filter_idx_t;

  // The ATS fields lead, so that the older fields keep their places in the
  // low bits
  typedef struct packed {
    logic                ats_valid;
    logic [ATS_W-1:0]    ats_id;
    logic [LEN_W-1:0]    max_sdu;
    logic                block_en;
    logic                gate_valid;
    logic [GATE_W-1:0]   gate_id;
    logic                meter_valid;
    logic [METER_W-1:0]  meter_id;
  } filter_cfg_t;

  // METERS
  localparam int unsigned RATE_W = 36;
  localparam int unsigned BURST_W = 25;
  localparam int unsigned BUCKET_W = 57;
  localparam logic [RATE_W-1:0] RATE_MAX = 36'd40_000_000_000;
  localparam logic [BURST_W-1:0] BURST_MAX = 25'd16_777_216;

  typedef enum logic {
    MODE_RFC2698 = 1'b0,
    MODE_MEF     = 1'b1
  } meter_mode_e;

  typedef struct packed {
    logic [RATE_W-1:0]  cir;
    logic [BURST_W-1:0] cbs;
    logic [RATE_W-1:0]  eir;
    logic [BURST_W-1:0] ebs;
    meter_mode_e        mode;
    logic               coupling;
    logic               color_aware;
    logic               drop_yellow;
    logic               mark_red_en;
    logic signed [7:0]  overhead;
  } meter_cfg_t;

  typedef struct packed {
    logic [BUCKET_W-1:0] c_bucket;
    logic [BUCKET_W-1:0] e_bucket;
    logic [TIME_W-1:0]   t_last;
  } meter_state_t;

  // ENVELOPES
  // Meters 4e to 4e + 3 form group e, member k has rank 4 - k
  localparam int unsigned ENV_RANKS = 4;
  localparam int unsigned NUM_ENVELOPES = NUM_METERS / ENV_RANKS;
  localparam int unsigned ENV_ELAPSED_W = 51;  // elapsed saturates at 2^51 - 1 ns
  localparam int unsigned ENV_PRODUCT_LOG2 = 61;  // products saturate at 2^61 nano-bits
  localparam logic [RATE_W-1:0] ENV_RATE_MIN = 36'd1_000;  // least nonzero member rate

  typedef struct packed {
    logic [RATE_W-1:0] cir_max;
    logic [RATE_W-1:0] eir_max;
  } env_member_cfg_t;

  // Member k at index k
  typedef struct packed {
    logic                             cf0;
    env_member_cfg_t [ENV_RANKS-1:0]  member;
  } env_cfg_t;

  typedef struct packed {
    logic [TIME_W-1:0]                  t_last;
    logic [ENV_RANKS-1:0][BUCKET_W-1:0] c_bucket;
    logic [ENV_RANKS-1:0][BUCKET_W-1:0] e_bucket;
  } env_state_t;

  // STREAM GATES
  localparam int unsigned INTERVAL_W = 32;
  localparam int unsigned OCTET_W = 32;

  typedef struct packed {
    logic                  state;
    logic                  ipv_valid;
    logic [2:0]            ipv;
    logic [INTERVAL_W-1:0] interval;
    logic [OCTET_W-1:0]    octet_max;
  } gate_entry_t;

  typedef struct packed {
    logic                  enable;
    logic                  admin_state;
    logic                  admin_ipv_valid;
    logic [2:0]            admin_ipv;
    logic                  inv_rx_en;
    logic                  octets_en;
    logic [LIST_IDX_W:0]   list_len;
    logic [TIME_W-1:0]     base_time;
    logic [INTERVAL_W-1:0] cycle_time;
    logic [INTERVAL_W-1:0] cycle_ext;
  } gate_cfg_t;

  typedef struct packed {
    logic              pending;
    logic              change_known;
    logic [TIME_W-1:0] change_time;
    logic              inv_rx_latched;
    logic              octets_latched;
    logic              oper_valid;
    gate_cfg_t         oper;
  } gate_status_t;

  // SEQUENCE RECOVERY
  localparam int unsigned SEQ_HIST_W = 32;
  localparam int unsigned SEQ_HIST_LEN_W = 6;
  localparam int unsigned SEQ_HIST_MIN = 2;
  localparam int unsigned TICK_W = 32;
  localparam int unsigned SEQ_PERIOD_W = 30;
  localparam int unsigned SEQ_PERIOD_MIN = 1024;
  localparam int unsigned SEQ_PATHS_W = 4;
  localparam int unsigned SEQ_DIFF_W = 32;
  localparam int unsigned SEQ_ACC_W = 32;
  localparam int unsigned TICK_DIV_W = 16;
  localparam logic [TICK_DIV_W-1:0] TICK_DIV_MIN = 16'd95;  // 96 cycles, 1 us at 96 MHz

  typedef enum logic {
    SEQ_ALG_VECTOR = 1'b0,
    SEQ_ALG_MATCH  = 1'b1
  } seq_alg_e;

  typedef struct packed {
    logic                valid;
    logic [SEQ_FN_W-1:0] func;
  } seq_map_t;

  typedef struct packed {
    seq_alg_e                  alg;
    logic [SEQ_HIST_LEN_W-1:0] hist_len;
    logic                      take_no_seq;
    logic [SEQ_PERIOD_W-1:0]   reset_ticks;      // recovery reset timeout
    logic                      lat_en;
    logic [SEQ_PATHS_W-1:0]    lat_paths;
    logic [SEQ_DIFF_W-1:0]     lat_diff;
    logic [SEQ_PERIOD_W-1:0]   lat_test_ticks;
    logic [SEQ_PERIOD_W-1:0]   lat_reset_ticks;
  } seq_cfg_t;

  // History bit i stands for number rec_seq - i
  typedef struct packed {
    logic                        take_any;
    logic [SEQ_NUM_W-1:0]        rec_seq;
    logic [SEQ_HIST_W-1:0]       history;
    logic                        timer_run;
    logic [TICK_W-1:0]           timer_tick;     // tick of the last accepted frame
    logic                        lat_run;
    logic                        lat_flag;
    logic signed [SEQ_ACC_W-1:0] lat_acc;
    logic [TICK_W-1:0]           lat_test_tick;
    logic [TICK_W-1:0]           lat_reset_tick;
  } seq_state_t;

  // Outcome of an op at the recovery step, for the merge and the counters
  typedef struct packed {
    logic     drop;
    reason_e  reason;
    logic     recovered;
    seq_upd_t upd;
  } seq_res_t;

  // ASYNCHRONOUS TRAFFIC SHAPING
  // Times are counts of 2^-ATS_FRAC ns modulo 2^ATS_TIME_W
  localparam int unsigned ATS_FRAC = 20;
  localparam int unsigned ATS_TIME_W = 72;
  localparam int unsigned ATS_BYTE_TIME_W = 43;
  localparam int unsigned ATS_DUR_W = 57;  // n x P, n below 2^14
  localparam int unsigned ATS_FULL_W = 67;  // CBS x P
  localparam int unsigned ATS_RES_W = 32;  // MaxResidenceTime in ns
  localparam int unsigned ATS_INC_W = 32;
  localparam logic [ATS_BYTE_TIME_W-1:0] ATS_BYTE_TIME_MIN = 43'd209_716;  // 40 Gb/s
  localparam logic [ATS_BYTE_TIME_W-1:0] ATS_BYTE_TIME_MAX = 43'd8_388_608_000_000;  // 1 kb/s
  localparam logic [ATS_INC_W-1:0] ATS_INC_RESET = 32'd10_922_667;  // 96 MHz period
  localparam logic [ATS_INC_W-1:0] ATS_INC_MIN = 32'd1_048_576;  // 1 ns
  localparam logic [ATS_INC_W-1:0] ATS_INC_MAX = 32'd33_554_431;  // just under 32 ns
  localparam int unsigned ATS_D_LOG2 = 67;  // D, at least every f and n x P
  localparam int unsigned ATS_LAG_LOG2 = 33;  // 2^13 ns, the oldest arrival behind dispatch
  localparam int unsigned ATS_LEAD_LOG2 = 53;  // 2^33 ns, arrival lead plus MaxResidenceTime
  localparam int unsigned ATS_STEP_WIN_LOG2 = 33;  // 2^13 ns of dispatch arrivals after a step

  typedef struct packed {
    logic                       enable;
    logic [ATS_GROUP_W-1:0]     group_id;
    logic [ATS_BYTE_TIME_W-1:0] byte_time;
    logic [BURST_W-1:0]         cbs;
  } ats_cfg_t;

  typedef struct packed {
    logic [ATS_TIME_W-1:0] bucket_empty;
  } ats_state_t;

  typedef struct packed {
    logic [ATS_RES_W-1:0] max_residence;
  } ats_group_cfg_t;

  typedef struct packed {
    logic [ATS_TIME_W-1:0] group_elig;
  } ats_group_state_t;

  // Outcome of an op at the ATS step, for the merge and the counters
  typedef struct packed {
    logic                drop;
    reason_e             reason;
    logic                elig_valid;
    logic [ATS_NS_W-1:0] elig_time;
    ats_upd_t            upd;
  } ats_res_t;

  // INTERRUPT CAUSES
  localparam int unsigned IRQ_MALFORMED = 0;
  localparam int unsigned IRQ_RANGE = 1;
  localparam int unsigned IRQ_MULTI_HIT = 2;
  localparam int unsigned IRQ_ECC_CORR = 3;
  localparam int unsigned IRQ_ECC_UNCORR = 4;
  localparam int unsigned IRQ_CMD_DONE = 5;
  localparam int unsigned IRQ_CMD_ERR = 6;
  localparam int unsigned IRQ_BLOCKED = 7;
  localparam int unsigned IRQ_GATE_LATCH = 8;
  localparam int unsigned IRQ_MARK_RED = 9;
  localparam int unsigned IRQ_GATE_CHANGE = 10;
  localparam int unsigned IRQ_PTP_STEP = 11;
  localparam int unsigned IRQ_LATENT = 12;
  localparam int unsigned IRQ_ATS_DISCARD = 13;
  localparam int unsigned NUM_IRQ = 14;

  // ECC
  // Check bits of an extended Hamming code over WIDTH data bits
  function automatic int unsigned ecc_code_w(int unsigned width);
    int unsigned r;
    r = 1;
    while ((1 << r) < width + r + 1) r++;
    return r + 1;
  endfunction

  // Code position of data bit index, skipping the powers of two
  function automatic int unsigned ecc_data_pos(int unsigned index);
    int unsigned r;
    r = 0;
    while ((1 << r) <= index + 1 + r) r++;
    return index + 1 + r;
  endfunction

  typedef struct packed {
    logic               corr;
    logic               uncorr;
    table_e             tbl;
    logic [INDEX_W-1:0] index;
  } ecc_evt_t;

  // Error rows of one cycle, with one of them kept for the log
  localparam int unsigned ECC_COUNT_W = 4;

  typedef struct packed {
    logic [ECC_COUNT_W-1:0] corr;
    logic [ECC_COUNT_W-1:0] uncorr;
    ecc_evt_t               last;
  } ecc_rep_t;

  function automatic ecc_rep_t ecc_rep_of(ecc_evt_t evt);
    ecc_rep_t rep;
    rep.corr = ECC_COUNT_W'(evt.corr);
    rep.uncorr = ECC_COUNT_W'(evt.uncorr);
    rep.last = evt;
    return rep;
  endfunction

endpackage
