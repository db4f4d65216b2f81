`timescale 1ns / 1ps

module tb_top;
  import hm_pkg::*;
  import hm_ref_pkg::*;
  import hm_ref_top_pkg::*;
  import tb_top_pkg::*;

  localparam int unsigned STREAMS = NUM_HANDLES;
  localparam int unsigned ROWS = SID_DEPTH;
  localparam int unsigned FILTERS = NUM_FILTERS;
  localparam int unsigned METERS = NUM_METERS;
  localparam int unsigned GATES = NUM_GATES;
  localparam int unsigned GATE_LIST = LIST_LEN;
  localparam int unsigned SEQ_FUNCS = NUM_SEQ_FUNCS;
  localparam int unsigned ATS_SCHEDS = NUM_ATS_SCHEDS;
  localparam int unsigned ATS_GROUPS = NUM_ATS_GROUPS;
  localparam int unsigned ERROR_PRINT_LIMIT = 30;
  localparam int unsigned FAST_SCRUB_PERIOD = 4;
  localparam int unsigned FAST_SWEEP_PERIOD = 8;

  // DUT SIGNALS
  logic                    clk;
  logic                    rst_n;
  logic    [NUM_PORTS-1:0] desc_valid;
  logic    [NUM_PORTS-1:0] desc_ready;
  desc_t                   desc             [NUM_PORTS];
  logic    [PTP_SEC_W-1:0] ptp_sec;
  logic    [ PTP_NS_W-1:0] ptp_ns;
  logic                    ptp_step;

  logic                    axi_awvalid;
  logic                    axi_awready;
  logic    [         15:0] axi_awaddr;
  logic                    axi_wvalid;
  logic                    axi_wready;
  logic    [         31:0] axi_wdata;
  logic    [          3:0] axi_wstrb;
  logic                    axi_bvalid;
  logic                    axi_bready;
  logic    [          1:0] axi_bresp;
  logic                    axi_arvalid;
  logic                    axi_arready;
  logic    [         15:0] axi_araddr;
  logic                    axi_rvalid;
  logic                    axi_rready;
  logic    [         31:0] axi_rdata;
  logic    [          1:0] axi_rresp;

  logic                    res_valid;
  logic    [   PORT_W-1:0] res_port;
  logic                    res_pass;
  reason_e                 res_reason;
  logic    [          2:0] res_ipv;
  logic                    res_de;
  logic                    res_handle_valid;
  logic    [ HANDLE_W-1:0] res_handle;
  logic                    res_recovered;
  logic                    res_elig_valid;
  logic    [ ATS_NS_W-1:0] res_elig_time;
  logic    [ ATS_NS_W-1:0] ats_time;
  logic                    disp_valid;
  logic    [   PORT_W-1:0] disp_port;
  logic                    disp_op_valid;
  logic    [          1:0] disp_op_kind;
  logic    [  INDEX_W-1:0] disp_op_index;
  logic                    irq;

  // Second and third builds of the block with a short scrub period and a
  // short sweep period. Only the selected instance is clocked, and its
  // outputs drive the testbench.
  bit                      fast_scrub;
  bit                      fast_sweep;
  logic                    clk_main;
  logic                    clk_scrub;
  logic                    clk_sweep;

  assign clk_main  = clk & !fast_scrub & !fast_sweep;
  assign clk_scrub = clk & fast_scrub;
  assign clk_sweep = clk & fast_sweep;

  logic    [NUM_PORTS-1:0] desc_ready_main;
  logic    [NUM_PORTS-1:0] desc_ready_scrub;
  logic    [NUM_PORTS-1:0] desc_ready_sweep;
  logic                    axi_awready_main;
  logic                    axi_awready_scrub;
  logic                    axi_awready_sweep;
  logic                    axi_wready_main;
  logic                    axi_wready_scrub;
  logic                    axi_wready_sweep;
  logic                    axi_bvalid_main;
  logic                    axi_bvalid_scrub;
  logic                    axi_bvalid_sweep;
  logic    [          1:0] axi_bresp_main;
  logic    [          1:0] axi_bresp_scrub;
  logic    [          1:0] axi_bresp_sweep;
  logic                    axi_arready_main;
  logic                    axi_arready_scrub;
  logic                    axi_arready_sweep;
  logic                    axi_rvalid_main;
  logic                    axi_rvalid_scrub;
  logic                    axi_rvalid_sweep;
  logic    [         31:0] axi_rdata_main;
  logic    [         31:0] axi_rdata_scrub;
  logic    [         31:0] axi_rdata_sweep;
  logic    [          1:0] axi_rresp_main;
  logic    [          1:0] axi_rresp_scrub;
  logic    [          1:0] axi_rresp_sweep;
  logic                    res_valid_main;
  logic                    res_valid_scrub;
  logic                    res_valid_sweep;
  logic    [   PORT_W-1:0] res_port_main;
  logic    [   PORT_W-1:0] res_port_scrub;
  logic    [   PORT_W-1:0] res_port_sweep;
  logic                    res_pass_main;
  logic                    res_pass_scrub;
  logic                    res_pass_sweep;
  reason_e                 res_reason_main;
  reason_e                 res_reason_scrub;
  reason_e                 res_reason_sweep;
  logic    [          2:0] res_ipv_main;
  logic    [          2:0] res_ipv_scrub;
  logic    [          2:0] res_ipv_sweep;
  logic                    res_de_main;
  logic                    res_de_scrub;
  logic                    res_de_sweep;
  logic                    res_handle_valid_main;
  logic                    res_handle_valid_scrub;
  logic                    res_handle_valid_sweep;
  logic    [ HANDLE_W-1:0] res_handle_main;
  logic    [ HANDLE_W-1:0] res_handle_scrub;
  logic    [ HANDLE_W-1:0] res_handle_sweep;
  logic                    res_recovered_main;
  logic                    res_recovered_scrub;
  logic                    res_recovered_sweep;
  logic                    res_elig_valid_main;
  logic                    res_elig_valid_scrub;
  logic                    res_elig_valid_sweep;
  logic    [ ATS_NS_W-1:0] res_elig_time_main;
  logic    [ ATS_NS_W-1:0] res_elig_time_scrub;
  logic    [ ATS_NS_W-1:0] res_elig_time_sweep;
  logic    [ ATS_NS_W-1:0] ats_time_main;
  logic    [ ATS_NS_W-1:0] ats_time_scrub;
  logic    [ ATS_NS_W-1:0] ats_time_sweep;
  logic                    disp_valid_main;
  logic                    disp_valid_scrub;
  logic                    disp_valid_sweep;
  logic    [   PORT_W-1:0] disp_port_main;
  logic    [   PORT_W-1:0] disp_port_scrub;
  logic    [   PORT_W-1:0] disp_port_sweep;
  logic                    disp_op_valid_main;
  logic                    disp_op_valid_scrub;
  logic                    disp_op_valid_sweep;
  logic    [          1:0] disp_op_kind_main;
  logic    [          1:0] disp_op_kind_scrub;
  logic    [          1:0] disp_op_kind_sweep;
  logic    [  INDEX_W-1:0] disp_op_index_main;
  logic    [  INDEX_W-1:0] disp_op_index_scrub;
  logic    [  INDEX_W-1:0] disp_op_index_sweep;
  logic                    irq_main;
  logic                    irq_scrub;
  logic                    irq_sweep;

  assign desc_ready = fast_scrub ? desc_ready_scrub :
      fast_sweep ? desc_ready_sweep : desc_ready_main;
  assign axi_awready = fast_scrub ? axi_awready_scrub :
      fast_sweep ? axi_awready_sweep : axi_awready_main;
  assign axi_wready = fast_scrub ? axi_wready_scrub :
      fast_sweep ? axi_wready_sweep : axi_wready_main;
  assign axi_bvalid = fast_scrub ? axi_bvalid_scrub :
      fast_sweep ? axi_bvalid_sweep : axi_bvalid_main;
  assign axi_bresp = fast_scrub ? axi_bresp_scrub : fast_sweep ? axi_bresp_sweep : axi_bresp_main;
  assign axi_arready = fast_scrub ? axi_arready_scrub :
      fast_sweep ? axi_arready_sweep : axi_arready_main;
  assign axi_rvalid = fast_scrub ? axi_rvalid_scrub :
      fast_sweep ? axi_rvalid_sweep : axi_rvalid_main;
  assign axi_rdata = fast_scrub ? axi_rdata_scrub : fast_sweep ? axi_rdata_sweep : axi_rdata_main;
  assign axi_rresp = fast_scrub ? axi_rresp_scrub : fast_sweep ? axi_rresp_sweep : axi_rresp_main;
  assign res_valid = fast_scrub ? res_valid_scrub : fast_sweep ? res_valid_sweep : res_valid_main;
  assign res_port = fast_scrub ? res_port_scrub : fast_sweep ? res_port_sweep : res_port_main;
  assign res_pass = fast_scrub ? res_pass_scrub : fast_sweep ? res_pass_sweep : res_pass_main;
  assign res_reason = fast_scrub ? res_reason_scrub :
      fast_sweep ? res_reason_sweep : res_reason_main;
  assign res_ipv = fast_scrub ? res_ipv_scrub : fast_sweep ? res_ipv_sweep : res_ipv_main;
  assign res_de = fast_scrub ? res_de_scrub : fast_sweep ? res_de_sweep : res_de_main;
  assign res_handle_valid = fast_scrub ? res_handle_valid_scrub :
      fast_sweep ? res_handle_valid_sweep : res_handle_valid_main;
  assign res_handle = fast_scrub ? res_handle_scrub :
      fast_sweep ? res_handle_sweep : res_handle_main;
  assign res_recovered = fast_scrub ? res_recovered_scrub :
      fast_sweep ? res_recovered_sweep : res_recovered_main;
  assign res_elig_valid = fast_scrub ? res_elig_valid_scrub :
      fast_sweep ? res_elig_valid_sweep : res_elig_valid_main;
  assign res_elig_time = fast_scrub ? res_elig_time_scrub :
      fast_sweep ? res_elig_time_sweep : res_elig_time_main;
  assign ats_time = fast_scrub ? ats_time_scrub : fast_sweep ? ats_time_sweep : ats_time_main;
  assign disp_valid = fast_scrub ? disp_valid_scrub :
      fast_sweep ? disp_valid_sweep : disp_valid_main;
  assign disp_port = fast_scrub ? disp_port_scrub : fast_sweep ? disp_port_sweep : disp_port_main;
  assign disp_op_valid = fast_scrub ? disp_op_valid_scrub : fast_sweep ? disp_op_valid_sweep :
      disp_op_valid_main;
  assign disp_op_kind = fast_scrub ? disp_op_kind_scrub : fast_sweep ? disp_op_kind_sweep :
      disp_op_kind_main;
  assign disp_op_index = fast_scrub ? disp_op_index_scrub : fast_sweep ? disp_op_index_sweep :
      disp_op_index_main;
  assign irq = fast_scrub ? irq_scrub : fast_sweep ? irq_sweep : irq_main;

  // The netlist build runs the gate netlist of the top level in its place
`ifdef NETLIST
  `define TB_DUT tb_psfp_netlist
`else
  `define TB_DUT hm_psfp
`endif

  `TB_DUT #(
      .NUM_STREAMS  (STREAMS),
      .SID_ROWS     (ROWS),
      .FILTERS      (FILTERS),
      .METERS       (METERS),
      .GATES        (GATES),
      .GATE_LIST_LEN(GATE_LIST),
      .SEQ_FUNCS    (SEQ_FUNCS),
      .ATS_SCHEDS   (ATS_SCHEDS),
      .ATS_GROUPS   (ATS_GROUPS)
  ) u_dut (
      .i_clk             (clk_main),
      .i_rst_n           (rst_n),
      .i_desc_valid      (desc_valid),
      .o_desc_ready      (desc_ready_main),
      .i_desc            (desc),
      .i_ptp_sec         (ptp_sec),
      .i_ptp_ns          (ptp_ns),
      .i_ptp_step        (ptp_step),
      .i_axi_awvalid     (axi_awvalid),
      .o_axi_awready     (axi_awready_main),
      .i_axi_awaddr      (axi_awaddr),
      .i_axi_awprot      (3'b000),
      .i_axi_wvalid      (axi_wvalid),
      .o_axi_wready      (axi_wready_main),
      .i_axi_wdata       (axi_wdata),
      .i_axi_wstrb       (axi_wstrb),
      .o_axi_bvalid      (axi_bvalid_main),
      .i_axi_bready      (axi_bready),
      .o_axi_bresp       (axi_bresp_main),
      .i_axi_arvalid     (axi_arvalid),
      .o_axi_arready     (axi_arready_main),
      .i_axi_araddr      (axi_araddr),
      .i_axi_arprot      (3'b000),
      .o_axi_rvalid      (axi_rvalid_main),
      .i_axi_rready      (axi_rready),
      .o_axi_rdata       (axi_rdata_main),
      .o_axi_rresp       (axi_rresp_main),
      .o_res_valid       (res_valid_main),
      .o_res_port        (res_port_main),
      .o_res_pass        (res_pass_main),
      .o_res_reason      (res_reason_main),
      .o_res_ipv         (res_ipv_main),
      .o_res_de          (res_de_main),
      .o_res_handle_valid(res_handle_valid_main),
      .o_res_handle      (res_handle_main),
      .o_res_recovered   (res_recovered_main),
      .o_res_elig_valid  (res_elig_valid_main),
      .o_res_elig_time   (res_elig_time_main),
      .o_ats_time        (ats_time_main),
      .o_disp_valid      (disp_valid_main),
      .o_disp_port       (disp_port_main),
      .o_disp_op_valid   (disp_op_valid_main),
      .o_disp_op_kind    (disp_op_kind_main),
      .o_disp_op_index   (disp_op_index_main),
      .o_irq             (irq_main)
  );

  // The netlist exists in one build only, so the scrubber tests do not run on it
`ifndef NETLIST
  hm_psfp #(
      .NUM_STREAMS  (STREAMS),
      .SID_ROWS     (ROWS),
      .FILTERS      (FILTERS),
      .METERS       (METERS),
      .GATES        (GATES),
      .GATE_LIST_LEN(GATE_LIST),
      .SEQ_FUNCS    (SEQ_FUNCS),
      .ATS_SCHEDS   (ATS_SCHEDS),
      .ATS_GROUPS   (ATS_GROUPS),
      .SCRUB_PERIOD (FAST_SCRUB_PERIOD)
  ) u_dut_scrub (
      .i_clk             (clk_scrub),
      .i_rst_n           (rst_n),
      .i_desc_valid      (desc_valid),
      .o_desc_ready      (desc_ready_scrub),
      .i_desc            (desc),
      .i_ptp_sec         (ptp_sec),
      .i_ptp_ns          (ptp_ns),
      .i_ptp_step        (ptp_step),
      .i_axi_awvalid     (axi_awvalid),
      .o_axi_awready     (axi_awready_scrub),
      .i_axi_awaddr      (axi_awaddr),
      .i_axi_awprot      (3'b000),
      .i_axi_wvalid      (axi_wvalid),
      .o_axi_wready      (axi_wready_scrub),
      .i_axi_wdata       (axi_wdata),
      .i_axi_wstrb       (axi_wstrb),
      .o_axi_bvalid      (axi_bvalid_scrub),
      .i_axi_bready      (axi_bready),
      .o_axi_bresp       (axi_bresp_scrub),
      .i_axi_arvalid     (axi_arvalid),
      .o_axi_arready     (axi_arready_scrub),
      .i_axi_araddr      (axi_araddr),
      .i_axi_arprot      (3'b000),
      .o_axi_rvalid      (axi_rvalid_scrub),
      .i_axi_rready      (axi_rready),
      .o_axi_rdata       (axi_rdata_scrub),
      .o_axi_rresp       (axi_rresp_scrub),
      .o_res_valid       (res_valid_scrub),
      .o_res_port        (res_port_scrub),
      .o_res_pass        (res_pass_scrub),
      .o_res_reason      (res_reason_scrub),
      .o_res_ipv         (res_ipv_scrub),
      .o_res_de          (res_de_scrub),
      .o_res_handle_valid(res_handle_valid_scrub),
      .o_res_handle      (res_handle_scrub),
      .o_res_recovered   (res_recovered_scrub),
      .o_res_elig_valid  (res_elig_valid_scrub),
      .o_res_elig_time   (res_elig_time_scrub),
      .o_ats_time        (ats_time_scrub),
      .o_disp_valid      (disp_valid_scrub),
      .o_disp_port       (disp_port_scrub),
      .o_disp_op_valid   (disp_op_valid_scrub),
      .o_disp_op_kind    (disp_op_kind_scrub),
      .o_disp_op_index   (disp_op_index_scrub),
      .o_irq             (irq_scrub)
  );
`else
  assign desc_ready_scrub = '0;
  assign axi_awready_scrub = 0;
  assign axi_wready_scrub = 0;
  assign axi_bvalid_scrub = 0;
  assign axi_bresp_scrub = '0;
  assign axi_arready_scrub = 0;
  assign axi_rvalid_scrub = 0;
  assign axi_rdata_scrub = '0;
  assign axi_rresp_scrub = '0;
  assign res_valid_scrub = 0;
  assign res_port_scrub = '0;
  assign res_pass_scrub = 0;
  assign res_reason_scrub = reason_e'(0);
  assign res_ipv_scrub = '0;
  assign res_de_scrub = 0;
  assign res_handle_valid_scrub = 0;
  assign res_handle_scrub = '0;
  assign res_recovered_scrub = 0;
  assign res_elig_valid_scrub = 0;
  assign res_elig_time_scrub = '0;
  assign ats_time_scrub = '0;
  assign disp_valid_scrub = 0;
  assign disp_port_scrub = '0;
  assign irq_scrub = 0;
`endif

`ifndef NETLIST
  hm_psfp #(
      .NUM_STREAMS  (STREAMS),
      .SID_ROWS     (ROWS),
      .FILTERS      (FILTERS),
      .METERS       (METERS),
      .GATES        (GATES),
      .GATE_LIST_LEN(GATE_LIST),
      .SEQ_FUNCS    (SEQ_FUNCS),
      .ATS_SCHEDS   (ATS_SCHEDS),
      .ATS_GROUPS   (ATS_GROUPS),
      .SWEEP_PERIOD (FAST_SWEEP_PERIOD)
  ) u_dut_sweep (
      .i_clk             (clk_sweep),
      .i_rst_n           (rst_n),
      .i_desc_valid      (desc_valid),
      .o_desc_ready      (desc_ready_sweep),
      .i_desc            (desc),
      .i_ptp_sec         (ptp_sec),
      .i_ptp_ns          (ptp_ns),
      .i_ptp_step        (ptp_step),
      .i_axi_awvalid     (axi_awvalid),
      .o_axi_awready     (axi_awready_sweep),
      .i_axi_awaddr      (axi_awaddr),
      .i_axi_awprot      (3'b000),
      .i_axi_wvalid      (axi_wvalid),
      .o_axi_wready      (axi_wready_sweep),
      .i_axi_wdata       (axi_wdata),
      .i_axi_wstrb       (axi_wstrb),
      .o_axi_bvalid      (axi_bvalid_sweep),
      .i_axi_bready      (axi_bready),
      .o_axi_bresp       (axi_bresp_sweep),
      .i_axi_arvalid     (axi_arvalid),
      .o_axi_arready     (axi_arready_sweep),
      .i_axi_araddr      (axi_araddr),
      .i_axi_arprot      (3'b000),
      .o_axi_rvalid      (axi_rvalid_sweep),
      .i_axi_rready      (axi_rready),
      .o_axi_rdata       (axi_rdata_sweep),
      .o_axi_rresp       (axi_rresp_sweep),
      .o_res_valid       (res_valid_sweep),
      .o_res_port        (res_port_sweep),
      .o_res_pass        (res_pass_sweep),
      .o_res_reason      (res_reason_sweep),
      .o_res_ipv         (res_ipv_sweep),
      .o_res_de          (res_de_sweep),
      .o_res_handle_valid(res_handle_valid_sweep),
      .o_res_handle      (res_handle_sweep),
      .o_res_recovered   (res_recovered_sweep),
      .o_res_elig_valid  (res_elig_valid_sweep),
      .o_res_elig_time   (res_elig_time_sweep),
      .o_ats_time        (ats_time_sweep),
      .o_disp_valid      (disp_valid_sweep),
      .o_disp_port       (disp_port_sweep),
      .o_disp_op_valid   (disp_op_valid_sweep),
      .o_disp_op_kind    (disp_op_kind_sweep),
      .o_disp_op_index   (disp_op_index_sweep),
      .o_irq             (irq_sweep)
  );
`endif

  // TESTBENCH STATE
  hm_ref_psfp      model;
  tb_port          ports             [NUM_PORTS];
  tb_frame_t       current           [NUM_PORTS];
  tb_frame_t       accepted          [NUM_PORTS]    [$];
  tb_expect_t      expected          [        $];

  string           test_name;
  int unsigned     errors;
  int unsigned     checks;
  longint unsigned cycle;
  longint unsigned now_ps;
  longint unsigned ptp_total;
  longint unsigned ptp_frac_ps;
  longint signed   step_request;
  longint unsigned last_step_cycle;
  bit              init_seen;
  bit              ports_muted;

  // Copies of the block's reset synchronizer and PTP input registers. The
  // block's own copies are unknown until rst_n has passed all three stages,
  // so nothing is checked against the reset before rst_fill reaches 3.
  logic            [          3:0] rst_pipe;  // rst_n one to four cycles late
  logic                            rst_int;  // internal reset, rst_n three cycles late
  logic                            rst_int_prev;
  int unsigned                     rst_fill;
  logic            [         63:0] ptp_local;
  logic            [         63:0] ptp_local_last;  // of the cycle before
  logic                            ptp_step_local;
  longint unsigned                 ptp_history       [8];
  bit                              rst_int_last;

  // Reset events, in monitor cycles
  int unsigned                     resets_seen;
  longint unsigned                 rst_n_low_cycle;  // first cycle of the last rst_n pulse
  longint unsigned                 reset_first_cycle;  // first cycle of internal reset
  longint unsigned                 reset_end_cycle;  // first cycle after it
  longint unsigned                 init_end_cycle;  // first cycle with a ready port after it
  longint unsigned                 first_accept_cycle[NUM_PORTS];
  int unsigned                     reset_transfers;
  int unsigned                     delay_accepted;
  int unsigned                     delay_results;
  int unsigned                     lost_in_reset;
  bit                              watch_bus_ready;
  longint unsigned                 bus_ready_low     [$];

  // Host bus as seen at the ports
  logic            [         15:0] bus_aw            [$];
  logic            [         31:0] bus_w             [$];
  logic            [         15:0] bus_ar            [$];
  longint unsigned                 bus_aw_cycle;
  longint unsigned                 bus_w_cycle;
  longint unsigned                 bus_b_cycle;
  longint unsigned                 bus_ar_cycle;
  longint unsigned                 bus_r_cycle;
  logic            [         15:0] bus_r_addr;
  logic            [         31:0] bus_r_data;
  bit                              bus_log_on;
  tb_read_t                        bus_r_log         [$];
  tb_read_t                        bus_b_log         [$];  // writes by BVALID cycle
  longint unsigned                 cmd_b_cycle;
  longint unsigned                 cmd_ref_local;  // local time at the gate for CMD_CHANGE
  bit                              cmd_ref_wait;

  // Offers in the first cycle after the internal reset
  bit                              first_offer_armed;
  logic            [NUM_PORTS-1:0] first_offer_ports;
  tb_frame_t                       first_offer       [NUM_PORTS];
  longint signed                   first_offer_step;
  longint unsigned                 first_offer_cycle;

  // Measurements
  longint unsigned dispatched;
  longint unsigned results;
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     mismatches;
  int unsigned     bucket_mismatches;
  int unsigned     bound_errors;
  int unsigned     ready_low_errors;
  int unsigned     host_commands;

  // Scoreboard options
  bit              trace;
  int unsigned     stream_kind       [int unsigned];

  // Streams whose results a test checks itself, and those results as seen
  // at the port, in dispatch order
  bit              judged_handles    [int unsigned];
  tb_expect_t      judged_results    [$];

  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $display("ERROR %0t cycle %0d: %s", $time, cycle, message);
  endfunction

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // T_local of an op dispatched in the cycle that ends at this edge
  function automatic longint unsigned ptp_now();
    return ptp_local;
  endfunction

  // RECOVERY TICKS AND HELPERS
  `include "tb_top_seqrec.svh"

  // COVERAGE
  covergroup cg_result with function sample (
      reason_e reason, bit de, bit fast, bit identified, bit recovered
  );
    cp_reason: coverpoint reason {bins reason[] = {[REASON_NONE : REASON_RESIDENCE]};}
    cp_de: coverpoint de;
    cp_fast: coverpoint fast;
    cp_identified: coverpoint identified;
    cp_recovered: coverpoint recovered;
    x_reason_port: cross cp_reason, cp_fast;
  endgroup

  covergroup cg_command with function sample (cmd_op_e op, table_e tbl, cmd_err_e err);
    cp_op: coverpoint op {bins op[] = {[CMD_READ : CMD_RESET]};}
    cp_table: coverpoint tbl {
      bins tbl[] = {[TBL_SID_WAY : TBL_METER_CNT], [TBL_SEQ_MAP : TBL_ATS_CNT]};
      bins refused[] = {[TBL_GATE_WIN : TBL_GATE_ENG], [TBL_ENV_ST + 1 : 5'd31]};
    }
    cp_err: coverpoint err {bins err[] = {[CERR_NONE : CERR_TOO_LATE]};}
  endgroup

  covergroup cg_ecc with function sample (table_e tbl, bit uncorr);
    cp_table: coverpoint tbl {bins tbl[] = {[TBL_SID_WAY : TBL_GATE_ENG], [TBL_SEQ_MAP : TBL_ATS_CNT]};}
    cp_uncorr: coverpoint uncorr;
    x_table_kind: cross cp_table, cp_uncorr;
  endgroup

  // ATS commands by table, op, counter and error
  typedef enum int unsigned {
    ACMD_CFG_READ,
    ACMD_CFG_WRITE,
    ACMD_ST_READ,
    ACMD_ST_RESET,
    ACMD_GCFG_READ,
    ACMD_GCFG_WRITE,
    ACMD_GST_READ,
    ACMD_GST_RESET,
    ACMD_PASSED_READ,
    ACMD_PASSED_CLEAR,
    ACMD_RESIDENCE_READ,
    ACMD_RESIDENCE_CLEAR,
    ACMD_CFG_OP,
    ACMD_CFG_INDEX,
    ACMD_CFG_RANGE,
    ACMD_ST_OP,
    ACMD_ST_INDEX,
    ACMD_GCFG_OP,
    ACMD_GCFG_INDEX,
    ACMD_GST_OP,
    ACMD_GST_INDEX,
    ACMD_CNT_OP,
    ACMD_CNT_INDEX,
    ACMD_TABLE,
    ACMD_OTHER
  } ats_cmd_case_e;

  function automatic ats_cmd_case_e ats_cmd_case(cmd_op_e op, table_e tbl, int unsigned index,
                                                 cmd_err_e err);
    if (err == CERR_TABLE) return ACMD_TABLE;
    case (tbl)
      TBL_ATS_CFG: begin
        if (err == CERR_OP) return ACMD_CFG_OP;
        if (err == CERR_INDEX) return ACMD_CFG_INDEX;
        if (err == CERR_RANGE) return ACMD_CFG_RANGE;
        if (err == CERR_NONE) return op == CMD_WRITE ? ACMD_CFG_WRITE : ACMD_CFG_READ;
      end
      TBL_ATS_ST: begin
        if (err == CERR_OP) return ACMD_ST_OP;
        if (err == CERR_INDEX) return ACMD_ST_INDEX;
        if (err == CERR_NONE) return op == CMD_RESET ? ACMD_ST_RESET : ACMD_ST_READ;
      end
      TBL_ATS_GRP_CFG: begin
        if (err == CERR_OP) return ACMD_GCFG_OP;
        if (err == CERR_INDEX) return ACMD_GCFG_INDEX;
        if (err == CERR_NONE) return op == CMD_WRITE ? ACMD_GCFG_WRITE : ACMD_GCFG_READ;
      end
      TBL_ATS_GRP_ST: begin
        if (err == CERR_OP) return ACMD_GST_OP;
        if (err == CERR_INDEX) return ACMD_GST_INDEX;
        if (err == CERR_NONE) return op == CMD_RESET ? ACMD_GST_RESET : ACMD_GST_READ;
      end
      TBL_ATS_CNT: begin
        if (err == CERR_OP) return ACMD_CNT_OP;
        if (err == CERR_INDEX) return ACMD_CNT_INDEX;
        if (err == CERR_NONE && index % NUM_ATS_CNT == ACNT_PASSED) begin
          return op == CMD_READ_CLEAR ? ACMD_PASSED_CLEAR : ACMD_PASSED_READ;
        end
        if (err == CERR_NONE) begin
          return op == CMD_READ_CLEAR ? ACMD_RESIDENCE_CLEAR : ACMD_RESIDENCE_READ;
        end
      end
      default: ;
    endcase
    return ACMD_OTHER;
  endfunction

  covergroup cg_ats_command with function sample (ats_cmd_case_e kind);
    cp_case: coverpoint kind {
      bins cfg_read = {ACMD_CFG_READ};
      bins cfg_write = {ACMD_CFG_WRITE};
      bins st_read = {ACMD_ST_READ};
      bins st_reset = {ACMD_ST_RESET};
      bins gcfg_read = {ACMD_GCFG_READ};
      bins gcfg_write = {ACMD_GCFG_WRITE};
      bins gst_read = {ACMD_GST_READ};
      bins gst_reset = {ACMD_GST_RESET};
      bins passed_read = {ACMD_PASSED_READ};
      bins passed_clear = {ACMD_PASSED_CLEAR};
      bins residence_read = {ACMD_RESIDENCE_READ};
      bins residence_clear = {ACMD_RESIDENCE_CLEAR};
      bins cfg_op_err = {ACMD_CFG_OP};
      bins cfg_index_err = {ACMD_CFG_INDEX};
      bins cfg_range_err = {ACMD_CFG_RANGE};
      bins st_op_err = {ACMD_ST_OP};
      bins st_index_err = {ACMD_ST_INDEX};
      bins gcfg_op_err = {ACMD_GCFG_OP};
      bins gcfg_index_err = {ACMD_GCFG_INDEX};
      bins gst_op_err = {ACMD_GST_OP};
      bins gst_index_err = {ACMD_GST_INDEX};
      bins cnt_op_err = {ACMD_CNT_OP};
      bins cnt_index_err = {ACMD_CNT_INDEX};
      bins table_err = {ACMD_TABLE};
    }
  endgroup

  cg_result      result_cover = new();
  cg_command     command_cover = new();
  cg_ecc         ecc_cover = new();
  cg_ats_command ats_command_cover = new();

  // CLOCK
  initial begin
    clk = 0;
    forever #5.2085 clk = ~clk;
  end

  // INTERNAL RESET AND PTP REGISTERS
  always @(posedge clk) begin
    rst_pipe <= {rst_pipe[2:0], rst_n};
    if (rst_fill < 4) rst_fill <= rst_fill + 1;
    ptp_local <= hm_ref_psfp::linearize(ptp_sec, ptp_ns);
    ptp_local_last <= ptp_local;
    ptp_step_local <= ptp_step;
  end
  assign rst_int = rst_pipe[2];
  assign rst_int_prev = rst_pipe[3];

  // Returns right after the edge that ends the last cycle of internal reset,
  // so that whatever the caller drives next shows in the first cycle after
  // it. It must be called before that edge.
  task automatic to_first_cycle();
    do @(posedge clk); while (!(rst_int === 1'b0 && rst_pipe[1] === 1'b1));
  endtask

  // PTP SOURCE AND PORT MODELS
  // The source adds 10.417 ns per cycle in whole nanoseconds and applies a
  // requested step with a one-cycle strobe in the first cycle that shows it.
  task automatic drive_step();
    logic      [PTP_SEC_W-1:0] sec;
    logic      [ PTP_NS_W-1:0] ns;
    tb_frame_t                 frame;
    bit                        first;

    cycle++;
    now_ps = now_ps + CYCLE_PS;

    // Offers armed for the first cycle after the internal reset
    first = first_offer_armed && rst_int === 1'b0 && rst_pipe[1] === 1'b1;
    if (first) begin
      first_offer_armed = 0;
      first_offer_cycle = cycle;
      step_request = first_offer_step;
    end

    ptp_frac_ps = ptp_frac_ps + CYCLE_PS;
    ptp_total = ptp_total + ptp_frac_ps / PS_PER_NS;
    ptp_frac_ps = ptp_frac_ps % PS_PER_NS;
    ptp_step <= step_request != 0;
    if (step_request != 0) begin
      ptp_total = ptp_total + step_request;
      step_request = 0;
      last_step_cycle = cycle;
    end
    split_time(ptp_total, sec, ns);
    ptp_sec <= sec;
    ptp_ns  <= ns;
    ptp_history[cycle%8] = ptp_total;

    for (int p = 0; p < NUM_PORTS; p++) begin
      ports[p].generate_frames(now_ps, longint'(ptp_total) - longint'(now_ps / PS_PER_NS));

      // Frames that arrive while the block is in reset or initializing are
      // dropped at the port; only the descriptor already offered waits.
      if (ports_muted) ports[p].flush();
      if (desc_valid[p] && desc_ready[p] && rst_int) desc_valid[p] <= 0;
      if (first && first_offer_ports[p]) begin
        first_offer[p].ts = ptp_total;
        split_time(ptp_total, first_offer[p].desc.ts_sec, first_offer[p].desc.ts_ns);
        current[p] = first_offer[p];
        desc[p] <= first_offer[p].desc;
        desc_valid[p] <= 1;
        ports[p].offered++;
      end else if (!(desc_valid[p] && !(desc_ready[p] && rst_int))) begin
        if (ports[p].next_offer(now_ps, frame)) begin
          current[p] = frame;
          desc[p] <= frame.desc;
          desc_valid[p] <= 1;
        end
      end
    end
  endtask

  // The monitor samples the cycle that ends at this edge before the drivers
  // move on to the next one.
  always @(posedge clk) begin
    monitor_step();
    drive_step();
  end

  // MONITOR AND SCOREBOARD
  task automatic monitor_step();
    if (rst_n === 1'b0 && rst_pipe[0] === 1'b1) rst_n_low_cycle = cycle;
    if (rst_int !== 1'b1) begin
      if (rst_int_last) reset_begin();
      reset_cycle();
    end else begin
      if (!rst_int_last) reset_end_cycle = cycle;
      run_cycle();
    end
    rst_int_last = rst_int === 1'b1;
  endtask

  // First cycle of internal reset. The outputs still show their last value,
  // so a result due in this cycle is checked. Everything else in flight is
  // lost: accepted descriptors, ops, commands and open bus transactions.
  function automatic void reset_begin();
    if (rst_fill >= 3) begin
      check_results();
      while (expected.size() > 0 && expected[0].disp_cycle + LATENCY <= cycle) begin
        fail($sformatf("no result for port %0d dispatched in cycle %0d, due in the first cycle of reset",
                       expected[0].res.port, expected[0].disp_cycle));
        void'(expected.pop_front());
      end
    end
    if (rst_fill >= 3) resets_seen++;
    reset_first_cycle = cycle;
    lost_in_reset = expected.size();
    foreach (accepted[p]) lost_in_reset += accepted[p].size();
    ats_harvest();
    env_harvest();
    model.reset();
    bus_aw.delete();
    bus_w.delete();
    bus_ar.delete();
    cmd_ref_wait = 0;
    order_reset();
  endfunction

  // Every cycle of internal reset
  function automatic void reset_cycle();
    if (rst_fill >= 3) begin
      if ((desc_valid & desc_ready) != '0 || (axi_awvalid && axi_awready) ||
          (axi_wvalid && axi_wready) || (axi_arvalid && axi_arready) ||
          (axi_bvalid && axi_bready) || (axi_rvalid && axi_rready)) begin
        reset_transfers++;
        fail("transfer in a cycle of internal reset");
      end
    end
    if (watch_bus_ready && !(axi_awready && axi_wready && axi_arready)) begin
      bus_ready_low.push_back(cycle);
    end
    seq_tick_reset();
    ats_time_reset();
    foreach (accepted[p]) accepted[p].delete();
    foreach (current[p]) current[p].check_bound = 0;
    expected.delete();
    init_seen   = 0;
    ports_muted = 1;
    env_cycle_end();
  endfunction

  // Results due by this cycle, exactly LATENCY cycles after dispatch and in
  // dispatch order
  function automatic void check_results();
    tb_expect_t  entry;
    int unsigned latency;
    while (expected.size() > 0 && expected[0].disp_cycle + LATENCY < cycle && !res_valid) begin
      fail($sformatf(
           "no result for port %0d dispatched in cycle %0d",
           expected[0].res.port,
           expected[0].disp_cycle
           ));
      void'(expected.pop_front());
    end
    if (res_valid) begin
      results++;
      if (in_delay()) delay_results++;
      if (expected.size() == 0) begin
        fail($sformatf("result on port %0d without a dispatched descriptor", res_port));
      end else begin
        entry   = expected.pop_front();
        latency = cycle - entry.disp_cycle;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        check(latency == LATENCY, $sformatf("latency %0d", latency));
        if (entry.judged) judged_seen(entry);
        else compare_result(entry);
      end
    end
  endfunction

  // A cycle between a low rst_n and the internal reset that follows it, or
  // the first cycle of that reset
  function automatic bit in_delay();
    return rst_n === 1'b0 || rst_pipe[0] === 1'b0 || rst_pipe[1] === 1'b0 || rst_pipe[2] === 1'b0;
  endfunction

  // Handshakes on the host bus. A response must belong to an access that the
  // block took since the last reset.
  function automatic void bus_step();
    logic [15:0] addr;
    logic [31:0] data;
    if (watch_bus_ready && !(axi_awready && axi_wready && axi_arready)) begin
      bus_ready_low.push_back(cycle);
    end
    if (axi_awvalid && axi_awready) begin
      bus_aw.push_back(axi_awaddr);
      bus_aw_cycle = cycle;
    end
    if (axi_wvalid && axi_wready) begin
      bus_w.push_back(axi_wdata);
      bus_w_cycle = cycle;
    end
    if (axi_arvalid && axi_arready) begin
      bus_ar.push_back(axi_araddr);
      bus_ar_cycle = cycle;
    end
    if (axi_bvalid && axi_bready) begin
      bus_b_cycle = cycle;
      if (bus_aw.size() == 0 || bus_w.size() == 0) begin
        fail("BVALID with no write taken since the last reset");
      end else begin
        addr = bus_aw.pop_front();
        data = bus_w.pop_front();
        if (bus_log_on) bus_b_log.push_back('{addr, data, cycle});
        if (addr == REG_SEQ_TICK) seq_tick_written(data[TICK_DIV_W-1:0]);
        ats_reg_written(addr, data);
        if (addr == REG_CMD) begin
          cmd_b_cycle  = cycle;
          cmd_ref_wait = !init_seen;
          if (init_seen) cmd_ref_local = ptp_history[(cycle-3)%8];
        end
      end
    end
    if (axi_rvalid && axi_rready) begin
      bus_r_cycle = cycle;
      bus_r_data  = axi_rdata;
      if (bus_ar.size() == 0) fail("RVALID with no read taken since the last reset");
      else bus_r_addr = bus_ar.pop_front();
      if (bus_log_on) bus_r_log.push_back('{bus_r_addr, bus_r_data, cycle});
    end
  endfunction

  task automatic run_cycle();
    tb_frame_t       frame;
    tb_expect_t      entry;
    longint unsigned t_local;
    int unsigned     open_before;

    if (|desc_ready && !init_seen) begin
      init_seen = 1;
      init_end_cycle = cycle;
      foreach (first_accept_cycle[p]) first_accept_cycle[p] = 0;

      // A command that reached the gate during initialization takes its
      // reference time here
      if (cmd_ref_wait) cmd_ref_local = ptp_history[(cycle-3)%8];
      cmd_ref_wait = 0;
    end
    if (init_seen) ports_muted = 0;
    bus_step();
    env_cycle_begin();
    seq_tick_begin();
    ats_time_begin();

    // A step acts one cycle after its strobe, and a descriptor dispatched in
    // that cycle already sees the new local time. The gates first catch up
    // with the local time of the cycle before, which decides the takes.
    if (ptp_step_local) begin
      env_strobe();
      model.gate.advance(ptp_local_last);
      model.gate.step(ptp_now());
      ats_ptp_step();
      order_step(ptp_local_last, ptp_now());
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < accepted[p].size(); i++) accepted[p][i].check_bound = 0;
      end
      foreach (ports[p]) begin
        foreach (ports[p].queue[i]) ports[p].queue[i].check_bound = 0;
      end
      foreach (current[p]) current[p].check_bound = 0;
    end

    check_results();
    ats_keep_cycle();

    // Dispatch: run the descriptor through the model
    if (disp_valid) begin
      dispatched++;
      if (accepted[disp_port].size() == 0) begin
        fail($sformatf("dispatch on port %0d with no accepted descriptor", disp_port));
      end else begin
        frame   = accepted[disp_port].pop_front();
        t_local = ptp_now();
        if (frame.check_bound) begin
          check(t_local <= frame.ts + DISPATCH_BOUND_NS, $sformatf(
                "port %0d dispatched %0d ns after its timestamp",
                disp_port,
                longint'(t_local) - longint'(frame.ts)
                ));
        end
        open_before  = model.gate.open_decisions;
        entry.res    = model.descriptor(disp_port, frame.desc, t_local, seq_tick);
        entry.judged = entry.res.handle_valid && judged_handles.exists(entry.res.handle);

        // The model does not fix the result of such a frame, so only a test
        // that checks the result itself may send one
        if (model.gate.open_decisions != open_before && !entry.judged) begin
          fail($sformatf(
               {
                 "port %0d: frame stamped %0d decided at local time %0d, ",
                 "before its gate surely re-synchronized"
               },
               disp_port,
               frame.ts,
               t_local
               ));
        end
        seq_dispatch_seen(entry.res);
        order_desc(disp_port, frame.desc, t_local, seq_tick, entry.res);
        entry.disp_cycle = cycle;
        entry.desc = frame.desc;
        entry.t_local = t_local;
        expected.push_back(entry);
      end
    end

    // Commands, refreshes and scrubs in their place among the descriptors
    if (disp_op_valid) order_op(op_kind_e'(disp_op_kind), disp_op_index, disp_valid);

    // Acceptance, and ready for ports that keep to their line rate
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (desc_valid[p] && desc_ready[p]) begin
        accepted[p].push_back(current[p]);
        if (first_accept_cycle[p] == 0) first_accept_cycle[p] = cycle;
        if (in_delay()) delay_accepted++;
      end
      if (desc_valid[p] && !desc_ready[p] && init_seen && ports[p].keeps_rate) begin
        ready_low_errors++;
        fail($sformatf("ready low on port %0d", p));
      end
    end
    seq_cover_step();
    seq_tick_end();
    ats_time_end();
    env_cycle_end();
  endtask

  function automatic void compare_result(tb_expect_t entry);
    result_t exp;
    bit      ok;
    exp = entry.res;
    ok = res_port == exp.port && res_pass == exp.pass && res_reason == exp.reason &&
      res_ipv == exp.ipv && res_de == exp.de && res_handle_valid == exp.handle_valid &&
      res_recovered == exp.recovered && res_elig_valid == exp.elig_valid &&
      res_elig_time == exp.elig_time;
    if (exp.handle_valid) ok = ok && res_handle == exp.handle;
    checks++;
    result_cover.sample(res_reason, res_de, res_port < FAST_PORTS, res_handle_valid, res_recovered);
    seq_result_seen(entry);
    if (trace) begin
      $display(
          "RESULT cycle %0d port %0d reason %s ipv %0d de %0d handle %0d/%0d rec %0d expected %s %0d",
          entry.disp_cycle, res_port, res_reason.name(), res_ipv, res_de, res_handle_valid,
          res_handle, res_recovered, exp.reason.name(), exp.recovered);
    end
    if (!ok) begin
      mismatches++;
      fail($sformatf(
           {
             "result of cycle %0d: port %0d pass %0d reason %s ipv %0d de %0d ",
             "handle %0d/%0d recovered %0d elig %0d/%0d, expected port %0d pass %0d reason %s ",
             "ipv %0d de %0d handle %0d/%0d recovered %0d elig %0d/%0d"
           },
           entry.disp_cycle,
           res_port,
           res_pass,
           res_reason.name(),
           res_ipv,
           res_de,
           res_handle_valid,
           res_handle,
           res_recovered,
           res_elig_valid,
           res_elig_time,
           exp.port,
           exp.pass,
           exp.reason.name(),
           exp.ipv,
           exp.de,
           exp.handle_valid,
           exp.handle,
           exp.recovered,
           exp.elig_valid,
           exp.elig_time
           ));
      if (errors <= ERROR_PRINT_LIMIT) describe(entry);
    end
  endfunction

  // Expected entry whose result is on the outputs at the falling edge, -1
  // when none
  function automatic int leaving_entry();
    if (res_valid !== 1'b1) return -1;
    foreach (expected[i]) begin
      if (expected[i].disp_cycle == cycle - LATENCY) return i;
    end
    return -1;
  endfunction

  function automatic void judged_seen(tb_expect_t entry);
    entry.res.port = res_port;
    entry.res.pass = res_pass;
    entry.res.reason = res_reason;
    entry.res.ipv = res_ipv;
    entry.res.de = res_de;
    entry.res.handle_valid = res_handle_valid;
    entry.res.handle = res_handle;
    entry.res.recovered = res_recovered;
    entry.res.elig_valid = res_elig_valid;
    entry.res.elig_time = res_elig_time;
    judged_results.push_back(entry);
  endfunction

  // Context of a mismatch: the descriptor and its filter, gate and meter
  function automatic void describe(tb_expect_t entry);
    filter_idx_t fidx;
    filter_cfg_t fcfg;
    meter_cfg_t  mcfg;
    $display("  desc len %0d pcp %0d dei %0d ts %0d.%09d local %0d", entry.desc.length,
             entry.desc.pcp, entry.desc.dei, entry.desc.ts_sec, entry.desc.ts_ns, entry.t_local);
    if (!entry.res.handle_valid) return;
    fidx = model.filter.idx[entry.res.handle*NUM_PRIOS+entry.desc.pcp];
    if (!fidx.valid) return;
    fcfg = model.filter.cfg[fidx.filter_id];
    $display("  filter %0d max_sdu %0d block %0d gate %0d/%0d meter %0d/%0d", fidx.filter_id,
             fcfg.max_sdu, fcfg.block_en, fcfg.gate_valid, fcfg.gate_id, fcfg.meter_valid,
             fcfg.meter_id);
    if (!fcfg.meter_valid) return;
    mcfg = model.meter.cfg(fcfg.meter_id);
    $display(
        "  meter mode %s cir %0d cbs %0d eir %0d ebs %0d coupling %0d aware %0d dropy %0d red %0d oh %0d",
        mcfg.mode.name(), mcfg.cir, mcfg.cbs, mcfg.eir, mcfg.ebs, mcfg.coupling, mcfg.color_aware,
        mcfg.drop_yellow, mcfg.mark_red_en, mcfg.overhead);
  endfunction

  // INTERFACE ASSERTIONS
  // The block's reset is known from the fourth cycle, and its outputs show
  // reset values from the second cycle of internal reset.
  logic rst_known;
  logic rst_settled;
  assign rst_known   = rst_fill >= 3;
  assign rst_settled = rst_fill >= 4;

  a_bvalid_hold :
  assert property (@(posedge clk) rst_known && rst_int && axi_bvalid && !axi_bready |=>
    !rst_int || axi_bvalid);
  a_rvalid_hold :
  assert property (@(posedge clk) rst_known && rst_int && axi_rvalid && !axi_rready |=>
    !rst_int || (axi_rvalid && $stable(axi_rdata)));
  a_ready_in_reset :
  assert property (@(posedge clk) rst_known && !rst_int |->
    desc_ready == '0 && !axi_awready && !axi_wready && !axi_arready && !axi_bvalid && !axi_rvalid);
  a_bus_ready_after_reset :
  assert property (@(posedge clk) rst_settled && rst_int && !rst_int_prev |->
    axi_awready && axi_wready && axi_arready);
  a_reset_values :
  assert property (@(posedge clk) rst_settled && !rst_int && !rst_int_prev |->
    !res_valid && !disp_valid && !disp_op_valid && !irq);
  a_no_result_after_reset :
  assert property (@(posedge clk) rst_known && !rst_int |=> !res_valid);
  // Compared with a copy taken at every edge, as in the block's own check,
  // because the $stable form failed in Verilator after a reset
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_assert
    logic [$bits(desc_t)-1:0] offered;
    logic [$bits(desc_t)-1:0] offered_last;
    assign offered = desc[p];
    always @(posedge clk) offered_last <= offered;
    a_valid_held :
    assert property (@(posedge clk) rst_known && rst_int && desc_valid[p] && !desc_ready[p] |=>
      desc_valid[p] && (offered == offered_last));
  end
  a_known_outputs :
  assert property (@(posedge clk) rst_settled && (rst_int || !rst_int_prev) |-> !$isunknown(
      {
        res_valid,
        disp_valid,
        disp_op_valid,
        desc_ready,
        irq,
        axi_awready,
        axi_wready,
        axi_bvalid,
        axi_arready,
        axi_rvalid
      }
  ));

  // HOST, ENVIRONMENT AND TESTS
  `include "tb_top_order.svh"
  `include "tb_top_ats.svh"
  `include "tb_top_host.svh"
  `include "tb_top_env.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_follow.svh"
  `include "tb_top_follow_direct.svh"
  `include "tb_top_reset.svh"
  `include "tb_top_scrub.svh"
  `include "tb_top_scrub_stuck.svh"
  `include "tb_top_order_tests.svh"
  `include "tb_top_gate_ecc.svh"
  `include "tb_top_gate_hold.svh"
  `include "tb_top_gate_inflight.svh"
  `include "tb_top_gate_late.svh"
  `include "tb_top_gate_restart.svh"
  `include "tb_top_gate_cmd_retry.svh"
  `include "tb_top_gate_busy.svh"
  `include "tb_top_gate_cmd_step.svh"
  `include "tb_top_gate_cmd_irq.svh"
  `include "tb_top_gate_cmd_churn.svh"
  `include "tb_top_ecc_count.svh"
  `include "tb_top_ecc_log.svh"
  `include "tb_top_seqrec_tests.svh"
  `include "tb_top_seqrec_tests2.svh"
  `include "tb_top_seqrec_scrub.svh"
  `include "tb_top_ats_tests.svh"
  `include "tb_top_ats_tests2.svh"
  `include "tb_top_envelope.svh"
  `include "tb_top_envelope_tests.svh"

  // Every cover group is read once at the end. A Verilator build whose
  // tests never sample a group drops its handle otherwise, and the bins
  // are then written from freed memory.
  final begin
    void'(result_cover.get_inst_coverage());
    void'(command_cover.get_inst_coverage());
    void'(ecc_cover.get_inst_coverage());
    void'(ats_command_cover.get_inst_coverage());
    void'(ats_cover.get_inst_coverage());
    void'(seq_outcome_cover.get_inst_coverage());
    void'(seq_counter_cover.get_inst_coverage());
    void'(seq_command_cover.get_inst_coverage());
  end

  // The scrubber and sweep tests run on the builds with the short periods
  initial begin
    string name;
    fast_scrub = $value$plusargs("TEST=%s", name) &&
        (name.substr(0, 5) == "scrub_" || name.substr(0, 9) == "seq_scrub_");
    fast_sweep = $value$plusargs("TEST=%s", name) && name.substr(0, 5) == "sweep_";
  end

  // MAIN
  initial begin
    longint unsigned timeout;
    rst_n = 0;
    cycle = 0;
    now_ps = 0;
    ptp_total = 64'd1_000 * NS_PER_S;
    ptp_frac_ps = 0;
    step_request = 0;
    last_step_cycle = 0;
    desc_valid = '0;
    ptp_step = 0;
    ptp_sec = '0;
    ptp_ns = '0;
    axi_awvalid = 0;
    axi_wvalid = 0;
    axi_arvalid = 0;
    axi_bready = 1;
    axi_rready = 1;
    axi_awaddr = '0;
    axi_wdata = '0;
    axi_wstrb = '0;
    axi_araddr = '0;
    foreach (desc[p]) desc[p] = '0;
    foreach (ports[p]) ports[p] = new(p);
    model = new(STREAMS, ROWS, FILTERS, METERS, GATES, GATE_LIST, SEQ_FUNCS, ATS_SCHEDS, ATS_GROUPS);
    errors = 0;
    checks = 0;
    dispatched = 0;
    results = 0;
    latency_min = '1;
    latency_max = 0;
    mismatches = 0;
    bucket_mismatches = 0;
    bound_errors = 0;
    ready_low_errors = 0;
    host_commands = 0;
    ports_muted = 0;
    trace = $test$plusargs("TRACE");
    init_seen = 0;
    gate_cmd_max = 0;
    measured_mpps = 0.0;
    rst_pipe = '0;
    rst_fill = 0;
    rst_int_last = 1;
    ptp_local = '0;
    ptp_local_last = '0;
    ptp_step_local = 0;
    foreach (ptp_history[i]) ptp_history[i] = 0;
    resets_seen = 0;
    rst_n_low_cycle = 0;
    reset_first_cycle = 0;
    reset_end_cycle = 0;
    init_end_cycle = 0;
    foreach (first_accept_cycle[p]) first_accept_cycle[p] = 0;
    reset_transfers = 0;
    delay_accepted = 0;
    delay_results = 0;
    lost_in_reset = 0;
    watch_bus_ready = 0;
    bus_log_on = 0;
    bus_aw_cycle = 0;
    bus_w_cycle = 0;
    bus_b_cycle = 0;
    bus_ar_cycle = 0;
    bus_r_cycle = 0;
    cmd_b_cycle = 0;
    cmd_ref_local = 0;
    cmd_ref_wait = 0;
    first_offer_armed = 0;
    first_offer_ports = '0;
    first_offer_step = 0;
    first_offer_cycle = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("TIMEOUT=%d", timeout)) timeout = 2_000_000;

    fork
      begin
        run_test(test_name);
      end
      begin
        repeat (timeout) @(posedge clk);
        fail($sformatf("watchdog after %0d cycles", timeout));
      end
    join_any
    finish_test();
  end

endmodule
