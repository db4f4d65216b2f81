// Per-stream filtering and policing subsystem top level.
module hm_psfp
  import hm_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = NUM_HANDLES,
  parameter int unsigned SID_ROWS = SID_DEPTH,
  parameter int unsigned FILTERS = NUM_FILTERS,
  parameter int unsigned METERS = NUM_METERS,
  parameter int unsigned GATES = NUM_GATES,
  parameter int unsigned GATE_LIST_LEN = LIST_LEN,
  parameter int unsigned SEQ_FUNCS = NUM_SEQ_FUNCS,
  parameter int unsigned ATS_SCHEDS = NUM_ATS_SCHEDS,
  parameter int unsigned ATS_GROUPS = NUM_ATS_GROUPS,
  parameter int unsigned FIFO_DEPTH = 4,
  parameter int unsigned SWEEP_PERIOD = 64,
  parameter int unsigned SCRUB_PERIOD = 256
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // Descriptors
  input  logic [NUM_PORTS-1:0] i_desc_valid,
  output logic [NUM_PORTS-1:0] o_desc_ready,
  input  desc_t                i_desc       [NUM_PORTS],

  // Local PTP time
  input  logic [PTP_SEC_W-1:0] i_ptp_sec,
  input  logic [PTP_NS_W-1:0]  i_ptp_ns,
  input  logic                 i_ptp_step,

  // Host
  input  logic                 i_axi_awvalid,
  output logic                 o_axi_awready,
  input  logic [15:0]          i_axi_awaddr,
  input  logic [2:0]           i_axi_awprot,
  input  logic                 i_axi_wvalid,
  output logic                 o_axi_wready,
  input  logic [31:0]          i_axi_wdata,
  input  logic [3:0]           i_axi_wstrb,
  output logic                 o_axi_bvalid,
  input  logic                 i_axi_bready,
  output logic [1:0]           o_axi_bresp,
  input  logic                 i_axi_arvalid,
  output logic                 o_axi_arready,
  input  logic [15:0]          i_axi_araddr,
  input  logic [2:0]           i_axi_arprot,
  output logic                 o_axi_rvalid,
  input  logic                 i_axi_rready,
  output logic [31:0]          o_axi_rdata,
  output logic [1:0]           o_axi_rresp,

  // Results
  output logic                 o_res_valid,
  output logic [PORT_W-1:0]    o_res_port,
  output logic                 o_res_pass,
  output reason_e              o_res_reason,
  output logic [2:0]           o_res_ipv,
  output logic                 o_res_de,
  output logic                 o_res_handle_valid,
  output logic [HANDLE_W-1:0]  o_res_handle,
  output logic                 o_res_recovered,
  output logic                 o_res_elig_valid,
  output logic [ATS_NS_W-1:0]  o_res_elig_time,

  // ATS time
  output logic [ATS_NS_W-1:0]  o_ats_time,

  // Dispatch
  output logic                 o_disp_valid,
  output logic [PORT_W-1:0]    o_disp_port,
  output logic                 o_disp_op_valid,
  output op_kind_e             o_disp_op_kind,
  output logic [INDEX_W-1:0]   o_disp_op_index,

  output logic                 o_irq
);

  localparam int unsigned NUM_RSP = 8;
  localparam int unsigned NUM_ECC_SRC = 8;
  localparam int unsigned ENVELOPES = METERS / ENV_RANKS;
  // A sweep row refreshes a meter and visits a recovery function, an ATS
  // scheduler and an ATS group
  localparam int unsigned SWEEP_ROWS_MS = (METERS > SEQ_FUNCS) ? METERS : SEQ_FUNCS;
  localparam int unsigned SWEEP_ROWS = (SWEEP_ROWS_MS > ATS_SCHEDS) ? SWEEP_ROWS_MS : ATS_SCHEDS;
  // Deepest pipeline table, which the scrubber walks
  localparam int unsigned SCRUB_ROWS_SF = (SID_ROWS > FILTERS) ? SID_ROWS : FILTERS;
  localparam int unsigned SCRUB_ROWS_HM = (NUM_STREAMS > SWEEP_ROWS) ? NUM_STREAMS : SWEEP_ROWS;
  localparam int unsigned SCRUB_ROWS_SE = (SCRUB_ROWS_SF > ENVELOPES) ? SCRUB_ROWS_SF : ENVELOPES;
  localparam int unsigned SCRUB_ROWS = (SCRUB_ROWS_SE > SCRUB_ROWS_HM) ? SCRUB_ROWS_SE
      : SCRUB_ROWS_HM;
  // Deepest table that initialization writes
  localparam int unsigned INIT_ROWS_G = GATES * GATE_LIST_LEN;
  localparam int unsigned INIT_ROWS_S = (NUM_STREAMS > SEQ_FUNCS) ? NUM_STREAMS : SEQ_FUNCS;
  localparam int unsigned INIT_ROWS_A = (ATS_SCHEDS > ATS_GROUPS) ? ATS_SCHEDS : ATS_GROUPS;
  localparam int unsigned INIT_ROWS_SA = (INIT_ROWS_S > INIT_ROWS_A) ? INIT_ROWS_S : INIT_ROWS_A;
  localparam int unsigned INIT_ROWS_GE = (INIT_ROWS_G > ENVELOPES) ? INIT_ROWS_G : ENVELOPES;
  localparam int unsigned INIT_ROWS = (INIT_ROWS_GE > INIT_ROWS_SA) ? INIT_ROWS_GE : INIT_ROWS_SA;
  // Cycles of the shortest recovery timeout or period: 1,024 ticks of 96
  localparam int unsigned SEQ_MIN_PERIOD_CYCLES = SEQ_PERIOD_MIN * (32'(TICK_DIV_MIN) + 1);

  // A recovery function must be visited before its shortest timeout or period
  // can fall due twice, or the sweep could miss a reset or a latent test.
  if (SWEEP_ROWS * SWEEP_PERIOD + CAL_SLOTS >= SEQ_MIN_PERIOD_CYCLES) begin : g_sweep_bound
    $error("hm_psfp: max(METERS, SEQ_FUNCS, ATS_SCHEDS) x SWEEP_PERIOD + 32 must stay below 98,304 cycles");
  end

  // Envelope groups take the meters by four
  if (METERS % ENV_RANKS != 0) begin : g_meter_groups
    $error("hm_psfp: METERS must be a multiple of 4");
  end

  // A group beyond the sweep rows would never be raised to its floor
  if (ATS_GROUPS > SWEEP_ROWS) begin : g_group_bound
    $error("hm_psfp: ATS_GROUPS must not exceed max(METERS, SEQ_FUNCS, ATS_SCHEDS)");
  end

  // RESET
  // One reset copy per unit, in the order of the instances below
  localparam int unsigned RST_INIT = 0;
  localparam int unsigned RST_INGRESS = 1;
  localparam int unsigned RST_SID = 2;
  localparam int unsigned RST_FILTER = 3;
  localparam int unsigned RST_GATE = 4;
  localparam int unsigned RST_METER = 5;
  localparam int unsigned RST_ENVELOPE = 6;
  localparam int unsigned RST_SWEEP = 7;
  localparam int unsigned RST_ACTION = 8;
  localparam int unsigned RST_ATS = 9;
  localparam int unsigned RST_SEQREC = 10;
  localparam int unsigned RST_STATS = 11;
  localparam int unsigned RST_SCRUB = 12;
  localparam int unsigned RST_ECC_LOG = 13;
  localparam int unsigned RST_CSR = 14;
  localparam int unsigned NUM_RST = 15;

  logic               rst_next_n;
  logic [NUM_RST-1:0] unit_rst_n;

  // INIT
  logic               init_busy;
  logic               init_done;
  logic [INDEX_W-1:0] init_idx;

  // DISPATCH AND OPS
  logic               host_req;
  logic               host_gnt;
  logic               sweep_req;
  logic               sweep_gnt;
  logic [INDEX_W-1:0] sweep_index;
  logic               scrub_req;
  logic               scrub_gnt;
  logic [INDEX_W-1:0] scrub_index;
  op_kind_e           key_kind;
  desc_t              key_desc;
  op_t                op_lin;
  logic [TIME_W-1:0]  local_ns;
  logic               ptp_step;
  logic [TIME_W-1:0]  env_jump;
  logic               env_window;
  logic               evt_malformed;
  logic               evt_range;

  op_t                op_sid;
  sid_res_t           sid_sid;
  op_t                op_flt;
  sid_res_t           sid_flt;
  flt_res_t           flt_flt;
  gate_res_t          gate_res;
  op_t                op_mtr;
  sid_res_t           sid_mtr;
  flt_res_t           flt_mtr;
  gate_res_t          gate_mtr;
  mtr_res_t           mtr_mtr;
  op_t                op_act;
  logic               act_pass;
  ats_res_t           ats_res;
  op_t                op_ats;
  logic               ats_pass;
  seq_res_t           seq_res;

  result_t            result;
  stats_upd_t         stats_upd;
  op_t                op_done;

  // ENVELOPES
  logic [ENVELOPES-1:0] env_enable;
  meter_cfg_t [ENV_RANKS-1:0] grp_cfg;
  logic [ENV_RANKS-1:0] grp_cfg_bad;
  logic               mtr_commit;
  logic               env_member;
  logic [hm_meter_pkg::CHARGE_W-1:0] mtr_charge;
  logic               mtr_colored;
  logic [METERS-1:0]  mtr_latch;
  logic [ENV_RANKS-1:0] env_latch_set;
  logic [ENV_RANKS-1:0][METER_W-1:0] env_latch_meter;
  mtr_res_t           env_mtr;
  logic               env_mtr_valid;

  // HOST
  cmd_t               cmd;
  logic               cmd_direct;
  port_cfg_t          port_cfg  [NUM_PORTS];
  cmd_rsp_t           rsp       [NUM_RSP];
  ecc_rep_t           ecc_evt   [NUM_ECC_SRC];
  logic [NUM_IRQ-1:0] irq_evt;
  logic               evt_multi_hit;
  logic               evt_blocked;
  logic               evt_gate_latch;
  logic               evt_gate_change;
  logic               evt_mark_red;
  logic               evt_latent;
  logic [TICK_DIV_W-1:0] seq_tick;
  logic [TICK_W-1:0]  seq_tick_count;
  logic [ATS_INC_W-1:0] ats_inc;
  logic               ats_load;
  logic [ATS_TIME_W-1:0] ats_load_value;
  logic [ATS_TIME_W-1:0] ats_time;
  logic               ats_busy;
  logic               evt_ats_discard;

  logic [31:0]        ecc_corr_count;
  logic [31:0]        ecc_uncorr_count;
  ecc_evt_t           ecc_last;

  hm_reset #(
    .UNITS(NUM_RST)
  ) u_reset (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_rst_next_n(rst_next_n),
    .o_rst_n     (unit_rst_n)
  );

  hm_init #(
    .ROWS(INIT_ROWS)
  ) u_init (
    .i_clk      (i_clk),
    .i_rst_n    (unit_rst_n[RST_INIT]),
    .o_busy     (init_busy),
    .o_idx      (init_idx),
    .o_done     (init_done)
  );

  hm_ingress #(
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_ingress (
    .i_clk          (i_clk),
    .i_rst_n        (unit_rst_n[RST_INGRESS]),
    .i_rst_next_n   (rst_next_n),
    .i_init_done    (init_done),
    .i_desc_valid   (i_desc_valid),
    .o_desc_ready   (o_desc_ready),
    .i_desc         (i_desc),
    .i_ptp_sec      (i_ptp_sec),
    .i_ptp_ns       (i_ptp_ns),
    .i_ptp_step     (i_ptp_step),
    .i_host_req     (host_req),
    .o_host_gnt     (host_gnt),
    .i_sweep_req    (sweep_req),
    .i_sweep_index  (sweep_index),
    .o_sweep_gnt    (sweep_gnt),
    .i_scrub_req    (scrub_req),
    .i_scrub_index  (scrub_index),
    .o_scrub_gnt    (scrub_gnt),
    .o_disp_valid   (o_disp_valid),
    .o_disp_port    (o_disp_port),
    .o_disp_op_valid(o_disp_op_valid),
    .o_disp_op_kind (o_disp_op_kind),
    .o_disp_op_index(o_disp_op_index),
    .o_key_kind     (key_kind),
    .o_key_desc     (key_desc),
    .o_op           (op_lin),
    .o_local_ns     (local_ns),
    .o_ptp_step     (ptp_step),
    .o_env_jump     (env_jump),
    .o_env_window   (env_window),
    .o_evt_malformed(evt_malformed),
    .o_evt_range    (evt_range)
  );

  hm_sid #(
    .ROWS   (SID_ROWS),
    .HANDLES(NUM_STREAMS)
  ) u_sid (
    .i_clk          (i_clk),
    .i_rst_n        (unit_rst_n[RST_SID]),
    .i_init_busy    (init_busy),
    .i_init_idx     (init_idx),
    .i_key_kind     (key_kind),
    .i_key_desc     (key_desc),
    .i_op           (op_lin),
    .i_port_cfg     (port_cfg),
    .i_cmd          (cmd),
    .o_op           (op_sid),
    .o_sid          (sid_sid),
    .o_rsp          (rsp[0]),
    .o_ecc          (ecc_evt[0]),
    .o_evt_multi_hit(evt_multi_hit)
  );

  hm_filter #(
    .HANDLES(NUM_STREAMS),
    .FILTERS(FILTERS),
    .GATES  (GATES),
    .METERS (METERS),
    .ATS_SCHEDS(ATS_SCHEDS)
  ) u_filter (
    .i_clk        (i_clk),
    .i_rst_n      (unit_rst_n[RST_FILTER]),
    .i_init_busy  (init_busy),
    .i_init_idx   (init_idx),
    .i_op         (op_sid),
    .i_sid        (sid_sid),
    .i_cmd        (cmd),
    .o_op         (op_flt),
    .o_sid        (sid_flt),
    .o_flt        (flt_flt),
    .o_rsp        (rsp[1]),
    .o_ecc        (ecc_evt[1]),
    .o_evt_blocked(evt_blocked)
  );

  hm_gate #(
    .GATES   (GATES),
    .LIST_LEN(GATE_LIST_LEN)
  ) u_gate (
    .i_clk          (i_clk),
    .i_rst_n        (unit_rst_n[RST_GATE]),
    .i_init_busy    (init_busy),
    .i_init_idx     (init_idx),
    .i_init_done    (init_done),
    .i_op           (op_flt),
    .i_flt          (flt_flt),
    .i_local_ns     (local_ns),
    .i_ptp_step     (ptp_step),
    .i_cmd          (cmd),
    .i_cmd_direct   (cmd_direct),
    .o_gate         (gate_res),
    .o_rsp          (rsp[2]),
    .o_ecc          (ecc_evt[2]),
    .o_evt_latch    (evt_gate_latch),
    .o_evt_change   (evt_gate_change)
  );

  hm_meter #(
    .METERS(METERS)
  ) u_meter (
    .i_clk            (i_clk),
    .i_rst_n          (unit_rst_n[RST_METER]),
    .i_init_busy      (init_busy),
    .i_init_idx       (init_idx),
    .i_op             (op_flt),
    .i_sid            (sid_flt),
    .i_flt            (flt_flt),
    .i_gate           (gate_res),
    .i_cmd            (cmd),
    .o_op             (op_mtr),
    .o_sid            (sid_mtr),
    .o_flt            (flt_mtr),
    .o_gate           (gate_mtr),
    .o_mtr            (mtr_mtr),
    .o_rsp            (rsp[3]),
    .o_ecc            (ecc_evt[3]),
    .o_evt_mark_red   (evt_mark_red),
    .i_env_enable     (env_enable),
    .o_grp_cfg        (grp_cfg),
    .o_grp_cfg_bad    (grp_cfg_bad),
    .o_mtr_commit     (mtr_commit),
    .i_env_member     (env_member),
    .o_charge         (mtr_charge),
    .o_colored        (mtr_colored),
    .o_latch          (mtr_latch),
    .i_env_latch_set  (env_latch_set),
    .i_env_latch_meter(env_latch_meter),
    .i_env_mtr        (env_mtr),
    .i_env_mtr_valid  (env_mtr_valid)
  );

  hm_envelope #(
    .METERS(METERS)
  ) u_envelope (
    .i_clk        (i_clk),
    .i_rst_n      (unit_rst_n[RST_ENVELOPE]),
    .i_init_busy  (init_busy),
    .i_init_idx   (init_idx),
    .i_env_jump   (env_jump),
    .i_env_window (env_window),
    .i_op         (op_flt),
    .i_sid        (sid_flt),
    .i_flt        (flt_flt),
    .i_cmd        (cmd),
    .i_grp_cfg    (grp_cfg),
    .i_grp_cfg_bad(grp_cfg_bad),
    .i_mtr_commit (mtr_commit),
    .i_charge     (mtr_charge),
    .i_colored    (mtr_colored),
    .i_latch      (mtr_latch),
    .o_latch_set  (env_latch_set),
    .o_latch_meter(env_latch_meter),
    .o_enable     (env_enable),
    .o_member     (env_member),
    .o_mtr        (env_mtr),
    .o_mtr_valid  (env_mtr_valid),
    .o_rsp        (rsp[5]),
    .o_ecc        (ecc_evt[5])
  );

  hm_sweep #(
    .ROWS  (SWEEP_ROWS),
    .PERIOD(SWEEP_PERIOD)
  ) u_sweep (
    .i_clk      (i_clk),
    .i_rst_n    (unit_rst_n[RST_SWEEP]),
    .i_init_done(init_done),
    .i_gnt      (sweep_gnt),
    .o_req      (sweep_req),
    .o_index    (sweep_index)
  );

  hm_action u_action (
    .i_clk    (i_clk),
    .i_rst_n  (unit_rst_n[RST_ACTION]),
    .i_op     (op_mtr),
    .i_sid    (sid_mtr),
    .i_flt    (flt_mtr),
    .i_gate   (gate_mtr),
    .i_mtr    (mtr_mtr),
    .o_op_act (op_act),
    .o_act_pass(act_pass),
    .i_ats    (ats_res),
    .o_op_ats (op_ats),
    .o_ats_pass(ats_pass),
    .i_seq    (seq_res),
    .o_result (result),
    .o_stats  (stats_upd),
    .o_op     (op_done)
  );

  hm_ats #(
    .SCHEDS(ATS_SCHEDS),
    .GROUPS(ATS_GROUPS)
  ) u_ats (
    .i_clk           (i_clk),
    .i_rst_n         (unit_rst_n[RST_ATS]),
    .i_init_busy     (init_busy),
    .i_init_idx      (init_idx),
    .i_op_lin        (op_lin),
    .i_op_flt        (op_flt),
    .i_flt           (flt_flt),
    .i_op_act        (op_act),
    .i_act_pass      (act_pass),
    .i_cmd           (cmd),
    .i_ptp_step      (ptp_step),
    .i_ats_inc       (ats_inc),
    .i_ats_load      (ats_load),
    .i_ats_load_value(ats_load_value),
    .o_ats_time      (ats_time),
    .o_ats_ns        (o_ats_time),
    .o_ats_busy      (ats_busy),
    .o_ats           (ats_res),
    .o_rsp           (rsp[7]),
    .o_ecc           (ecc_evt[7]),
    .o_evt_discard   (evt_ats_discard)
  );

  hm_seqrec #(
    .HANDLES(NUM_STREAMS),
    .FUNCS  (SEQ_FUNCS)
  ) u_seqrec (
    .i_clk       (i_clk),
    .i_rst_n     (unit_rst_n[RST_SEQREC]),
    .i_init_busy (init_busy),
    .i_init_idx  (init_idx),
    .i_op_sid    (op_sid),
    .i_sid       (sid_sid),
    .i_op_ats    (op_ats),
    .i_ats_pass  (ats_pass),
    .i_cmd       (cmd),
    .i_tick_div  (seq_tick),
    .o_tick      (seq_tick_count),
    .o_seq       (seq_res),
    .o_rsp       (rsp[6]),
    .o_ecc       (ecc_evt[6]),
    .o_evt_latent(evt_latent)
  );

  hm_stats #(
    .FILTERS  (FILTERS),
    .METERS   (METERS),
    .SEQ_FUNCS(SEQ_FUNCS),
    .ATS_SCHEDS(ATS_SCHEDS)
  ) u_stats (
    .i_clk      (i_clk),
    .i_rst_n    (unit_rst_n[RST_STATS]),
    .i_init_busy(init_busy),
    .i_init_idx (init_idx),
    .i_upd      (stats_upd),
    .i_op       (op_done),
    .i_cmd      (cmd),
    .o_rsp      (rsp[4]),
    .o_ecc      (ecc_evt[4])
  );

  hm_sweep #(
    .ROWS  (SCRUB_ROWS),
    .PERIOD(SCRUB_PERIOD)
  ) u_scrub (
    .i_clk      (i_clk),
    .i_rst_n    (unit_rst_n[RST_SCRUB]),
    .i_init_done(init_done),
    .i_gnt      (scrub_gnt),
    .o_req      (scrub_req),
    .o_index    (scrub_index)
  );

  hm_ecc_log #(
    .SOURCES(NUM_ECC_SRC)
  ) u_ecc_log (
    .i_clk         (i_clk),
    .i_rst_n       (unit_rst_n[RST_ECC_LOG]),
    .i_evt         (ecc_evt),
    .o_corr_count  (ecc_corr_count),
    .o_uncorr_count(ecc_uncorr_count),
    .o_last        (ecc_last)
  );

  // INTERRUPT CAUSES
  always_comb begin
    irq_evt = '0;
    irq_evt[IRQ_MALFORMED] = evt_malformed;
    irq_evt[IRQ_RANGE] = evt_range;
    irq_evt[IRQ_MULTI_HIT] = evt_multi_hit;
    irq_evt[IRQ_BLOCKED] = evt_blocked;
    irq_evt[IRQ_GATE_LATCH] = evt_gate_latch;
    irq_evt[IRQ_MARK_RED] = evt_mark_red;
    irq_evt[IRQ_GATE_CHANGE] = evt_gate_change;
    irq_evt[IRQ_PTP_STEP] = ptp_step;
    irq_evt[IRQ_LATENT] = evt_latent;
    irq_evt[IRQ_ATS_DISCARD] = evt_ats_discard;
    for (int i = 0; i < NUM_ECC_SRC; i++) begin
      irq_evt[IRQ_ECC_CORR] |= (ecc_evt[i].corr != '0);
      irq_evt[IRQ_ECC_UNCORR] |= (ecc_evt[i].uncorr != '0);
    end
  end

  hm_csr #(
    .SID_ROWS     (SID_ROWS),
    .HANDLES      (NUM_STREAMS),
    .FILTERS      (FILTERS),
    .METERS       (METERS),
    .GATES        (GATES),
    .SEQ_FUNCS    (SEQ_FUNCS),
    .ATS_SCHEDS   (ATS_SCHEDS),
    .ATS_GROUPS   (ATS_GROUPS),
    .LIST_LEN     (GATE_LIST_LEN)
  ) u_csr (
    .i_clk           (i_clk),
    .i_rst_n         (unit_rst_n[RST_CSR]),
    .i_rst_next_n    (rst_next_n),
    .i_axi_awvalid   (i_axi_awvalid),
    .o_axi_awready   (o_axi_awready),
    .i_axi_awaddr    (i_axi_awaddr),
    .i_axi_awprot    (i_axi_awprot),
    .i_axi_wvalid    (i_axi_wvalid),
    .o_axi_wready    (o_axi_wready),
    .i_axi_wdata     (i_axi_wdata),
    .i_axi_wstrb     (i_axi_wstrb),
    .o_axi_bvalid    (o_axi_bvalid),
    .i_axi_bready    (i_axi_bready),
    .o_axi_bresp     (o_axi_bresp),
    .i_axi_arvalid   (i_axi_arvalid),
    .o_axi_arready   (o_axi_arready),
    .i_axi_araddr    (i_axi_araddr),
    .i_axi_arprot    (i_axi_arprot),
    .o_axi_rvalid    (o_axi_rvalid),
    .i_axi_rready    (i_axi_rready),
    .o_axi_rdata     (o_axi_rdata),
    .o_axi_rresp     (o_axi_rresp),
    .i_init_done     (init_done),
    .o_cmd           (cmd),
    .o_host_req      (host_req),
    .i_host_gnt      (host_gnt),
    .o_cmd_direct    (cmd_direct),
    .i_rsp           (rsp),
    .o_port_cfg      (port_cfg),
    .i_irq_evt       (irq_evt),
    .i_ecc_corr_count  (ecc_corr_count),
    .i_ecc_uncorr_count(ecc_uncorr_count),
    .i_ecc_last      (ecc_last),
    .o_seq_tick      (seq_tick),
    .i_seq_tick_count(seq_tick_count),
    .o_ats_inc       (ats_inc),
    .o_ats_load      (ats_load),
    .o_ats_load_value(ats_load_value),
    .i_ats_time      (ats_time),
    .i_ats_busy      (ats_busy),
    .o_irq           (o_irq)
  );

  // RESULT PORT
  assign o_res_valid = result.valid;
  assign o_res_port = result.port;
  assign o_res_pass = result.pass;
  assign o_res_reason = result.reason;
  assign o_res_ipv = result.ipv;
  assign o_res_de = result.de;
  assign o_res_handle_valid = result.handle_valid;
  assign o_res_handle = result.handle;
  assign o_res_recovered = result.recovered;
  assign o_res_elig_valid = result.elig_valid;
  assign o_res_elig_time = result.elig_time;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every copy carries the same internal reset, which the checks use
  logic              rst_n;
  logic              check_valid_r[1:LATENCY];
  logic [PORT_W-1:0] check_port_r [1:LATENCY];

  assign rst_n = unit_rst_n[RST_CSR];

  // Every concurrent assertion here is off while the reset is low and in the
  // cycle after it, see doc/verification.rst (Assertions and reset)
  logic assert_off;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  // Checks of the reset itself, never disabled
  a_reset_copies_equal :
  assert property (@(posedge i_clk) disable iff (1'b0)
    1'b1 |=> (unit_rst_n == '0 || unit_rst_n == '1));

  // No transfer on any port while the internal reset is low. Checked from the
  // early reset, so that the random start state of a simulation is left out.
  a_no_transfer_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0)
    !rst_next_n |=> (!rst_n && o_desc_ready == '0 && !o_axi_awready && !o_axi_wready
      && !o_axi_arready && !o_axi_bvalid && !o_axi_rvalid));

  // Dispatch delayed by L, which the result must match
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= LATENCY; s++) begin
        check_valid_r[s] <= 1'b0;
        check_port_r[s]  <= '0;
      end
    end else begin
      check_valid_r[1] <= o_disp_valid;
      check_port_r[1]  <= o_disp_port;
      for (int s = 2; s <= LATENCY; s++) begin
        check_valid_r[s] <= check_valid_r[s-1];
        check_port_r[s]  <= check_port_r[s-1];
      end
    end
  end

  // Host command of each host op in flight, taken at its dispatch
  logic host_op_r    [1:ST_CMD_LAST];
  cmd_t host_cmd_r   [1:ST_CMD_LAST];
  logic host_direct_r[1:ST_CMD_LAST];  // a direct gate command was issued since

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= ST_CMD_LAST; s++) begin
        host_op_r[s] <= 1'b0;
        host_direct_r[s] <= 1'b0;
      end
    end else begin
      host_op_r[1] <= o_disp_op_valid && (o_disp_op_kind == OP_HOST);
      host_direct_r[1] <= cmd_direct;
      for (int s = 2; s <= ST_CMD_LAST; s++) begin
        host_op_r[s] <= host_op_r[s-1];
        host_direct_r[s] <= host_direct_r[s-1] || cmd_direct;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    host_cmd_r[1] <= cmd;
    for (int s = 2; s <= ST_CMD_LAST; s++) begin
      host_cmd_r[s] <= host_cmd_r[s-1];
    end
  end

  // Units decode a host op from the command bus up to hm_stats at op_done
  // (stage ST_CMD_LAST). Until then the bus must keep the op's command, with
  // the op fallen to CMD_NOP after the response. A direct gate command
  // replaces the bus at once, which no unit acts on after dispatch.
  for (genvar s = 1; s <= ST_CMD_LAST; s++) begin : g_host_cmd_check
    a_host_cmd_held :
    assert property (@(posedge i_clk)
      (host_op_r[s] && !host_direct_r[s] && !cmd_direct) |-> ((cmd.tbl == host_cmd_r[s].tbl)
        && (cmd.index == host_cmd_r[s].index) && (cmd.inject == host_cmd_r[s].inject)
        && ((cmd.op == host_cmd_r[s].op) || (cmd.op == CMD_NOP))));
  end

  a_host_op_done :
  assert property (@(posedge i_clk)
    (op_done.valid && (op_done.kind == OP_HOST)) |-> host_op_r[ST_CMD_LAST]);

  a_result_after_latency :
  assert property (@(posedge i_clk) o_res_valid == check_valid_r[LATENCY]);
  a_result_port :
  assert property (@(posedge i_clk)
    o_res_valid |-> (o_res_port == check_port_r[LATENCY]));
  a_dispatch_kinds_exclusive :
  assert property (@(posedge i_clk) !(o_disp_valid && o_disp_op_valid));
  a_dispatch_port_range :
  assert property (@(posedge i_clk)
    o_disp_valid |-> (o_disp_port < PORT_W'(NUM_PORTS)));

  // Descriptor ports: valid and descriptor held until ready
  // The held descriptor is compared with a copy taken at every edge. The
  // same check written with $stable failed in Verilator two edges after a
  // reset, with the descriptor held (tb_top.seq_reset).
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    desc_t desc;
    desc_t desc_last;
    assign desc = i_desc[p];
    always_ff @(posedge i_clk) desc_last <= desc;

    a_desc_valid_held :
    assert property (@(posedge i_clk)
      (i_desc_valid[p] && !o_desc_ready[p]) |=> i_desc_valid[p]);
    a_desc_stable :
    assert property (@(posedge i_clk)
      (i_desc_valid[p] && !o_desc_ready[p]) |=> (desc == desc_last));
  end

  // AXI4-Lite: every channel holds valid and payload until ready
  a_axi_aw_held :
  assert property (@(posedge i_clk)
    (i_axi_awvalid && !o_axi_awready) |=> (i_axi_awvalid && $stable(i_axi_awaddr)
      && $stable(i_axi_awprot)));
  a_axi_w_held :
  assert property (@(posedge i_clk)
    (i_axi_wvalid && !o_axi_wready) |=> (i_axi_wvalid && $stable(i_axi_wdata)
      && $stable(i_axi_wstrb)));
  a_axi_ar_held :
  assert property (@(posedge i_clk)
    (i_axi_arvalid && !o_axi_arready) |=> (i_axi_arvalid && $stable(i_axi_araddr)
      && $stable(i_axi_arprot)));
  a_axi_b_held :
  assert property (@(posedge i_clk)
    (o_axi_bvalid && !i_axi_bready) |=> (o_axi_bvalid && $stable(o_axi_bresp)));
  a_axi_r_held :
  assert property (@(posedge i_clk)
    (o_axi_rvalid && !i_axi_rready) |=> (o_axi_rvalid && $stable(o_axi_rdata)
      && $stable(o_axi_rresp)));
`endif

endmodule
