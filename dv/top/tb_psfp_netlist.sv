// Gate netlist of the top level behind the port list of the RTL.
module tb_psfp_netlist
  import hm_pkg::*;
#(
    parameter int unsigned NUM_STREAMS   = NUM_HANDLES,
    parameter int unsigned SID_ROWS      = SID_DEPTH,
    parameter int unsigned FILTERS       = NUM_FILTERS,
    parameter int unsigned METERS        = NUM_METERS,
    parameter int unsigned GATES         = NUM_GATES,
    parameter int unsigned GATE_LIST_LEN = LIST_LEN,
    parameter int unsigned SEQ_FUNCS     = NUM_SEQ_FUNCS,
    parameter int unsigned ATS_SCHEDS    = NUM_ATS_SCHEDS,
    parameter int unsigned ATS_GROUPS    = NUM_ATS_GROUPS,
    parameter int unsigned FIFO_DEPTH    = 4,
    parameter int unsigned SWEEP_PERIOD  = 64,
    parameter int unsigned SCRUB_PERIOD  = 256
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic    [NUM_PORTS-1:0] i_desc_valid,
    output logic    [NUM_PORTS-1:0] o_desc_ready,
    input  desc_t                   i_desc            [NUM_PORTS],
    input  logic    [PTP_SEC_W-1:0] i_ptp_sec,
    input  logic    [ PTP_NS_W-1:0] i_ptp_ns,
    input  logic                    i_ptp_step,
    input  logic                    i_axi_awvalid,
    output logic                    o_axi_awready,
    input  logic    [         15:0] i_axi_awaddr,
    input  logic    [          2:0] i_axi_awprot,
    input  logic                    i_axi_wvalid,
    output logic                    o_axi_wready,
    input  logic    [         31:0] i_axi_wdata,
    input  logic    [          3:0] i_axi_wstrb,
    output logic                    o_axi_bvalid,
    input  logic                    i_axi_bready,
    output logic    [          1:0] o_axi_bresp,
    input  logic                    i_axi_arvalid,
    output logic                    o_axi_arready,
    input  logic    [         15:0] i_axi_araddr,
    input  logic    [          2:0] i_axi_arprot,
    output logic                    o_axi_rvalid,
    input  logic                    i_axi_rready,
    output logic    [         31:0] o_axi_rdata,
    output logic    [          1:0] o_axi_rresp,
    output logic                    o_res_valid,
    output logic    [   PORT_W-1:0] o_res_port,
    output logic                    o_res_pass,
    output reason_e                 o_res_reason,
    output logic    [          2:0] o_res_ipv,
    output logic                    o_res_de,
    output logic                    o_res_handle_valid,
    output logic    [ HANDLE_W-1:0] o_res_handle,
    output logic                    o_res_recovered,
    output logic                    o_res_elig_valid,
    output logic    [ ATS_NS_W-1:0] o_res_elig_time,
    output logic    [ ATS_NS_W-1:0] o_ats_time,
    output logic                    o_disp_valid,
    output logic    [   PORT_W-1:0] o_disp_port,
    output logic                    o_disp_op_valid,
    output op_kind_e                o_disp_op_kind,
    output logic    [  INDEX_W-1:0] o_disp_op_index,
    output logic                    o_irq
);

  localparam int unsigned DESC_W = $bits(desc_t);

  // The netlist is synthesized at the default sizes only
  initial begin
    if (NUM_STREAMS != NUM_HANDLES || SID_ROWS != SID_DEPTH || FILTERS != NUM_FILTERS ||
        METERS != NUM_METERS || GATES != NUM_GATES || GATE_LIST_LEN != LIST_LEN ||
        SEQ_FUNCS != NUM_SEQ_FUNCS || ATS_SCHEDS != NUM_ATS_SCHEDS ||
        ATS_GROUPS != NUM_ATS_GROUPS || FIFO_DEPTH != 4 || SWEEP_PERIOD != 64 ||
        SCRUB_PERIOD != 256) begin
      $fatal(1, "the netlist exists at the default parameters only");
    end
  end

  // FLAT PORTS
  // Synthesis writes an unpacked array port as one vector with element 0 in
  // the top bits, and an enum port as a plain vector.
  logic [NUM_PORTS*DESC_W-1:0] desc_bits;
  logic [ $bits(reason_e)-1:0] res_reason_bits;
  logic [$bits(op_kind_e)-1:0] disp_op_kind_bits;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_desc
    assign desc_bits[(NUM_PORTS-1-p)*DESC_W+:DESC_W] = i_desc[p];
  end
  assign o_res_reason = reason_e'(res_reason_bits);
  assign o_disp_op_kind = op_kind_e'(disp_op_kind_bits);

  hm_psfp u_netlist (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (i_desc_valid),
      .o_desc_ready      (o_desc_ready),
      .i_desc            (desc_bits),
      .i_ptp_sec         (i_ptp_sec),
      .i_ptp_ns          (i_ptp_ns),
      .i_ptp_step        (i_ptp_step),
      .i_axi_awvalid     (i_axi_awvalid),
      .o_axi_awready     (o_axi_awready),
      .i_axi_awaddr      (i_axi_awaddr),
      .i_axi_awprot      (i_axi_awprot),
      .i_axi_wvalid      (i_axi_wvalid),
      .o_axi_wready      (o_axi_wready),
      .i_axi_wdata       (i_axi_wdata),
      .i_axi_wstrb       (i_axi_wstrb),
      .o_axi_bvalid      (o_axi_bvalid),
      .i_axi_bready      (i_axi_bready),
      .o_axi_bresp       (o_axi_bresp),
      .i_axi_arvalid     (i_axi_arvalid),
      .o_axi_arready     (o_axi_arready),
      .i_axi_araddr      (i_axi_araddr),
      .i_axi_arprot      (i_axi_arprot),
      .o_axi_rvalid      (o_axi_rvalid),
      .i_axi_rready      (i_axi_rready),
      .o_axi_rdata       (o_axi_rdata),
      .o_axi_rresp       (o_axi_rresp),
      .o_res_valid       (o_res_valid),
      .o_res_port        (o_res_port),
      .o_res_pass        (o_res_pass),
      .o_res_reason      (res_reason_bits),
      .o_res_ipv         (o_res_ipv),
      .o_res_de          (o_res_de),
      .o_res_handle_valid(o_res_handle_valid),
      .o_res_handle      (o_res_handle),
      .o_res_recovered   (o_res_recovered),
      .o_res_elig_valid  (o_res_elig_valid),
      .o_res_elig_time   (o_res_elig_time),
      .o_ats_time        (o_ats_time),
      .o_disp_valid      (o_disp_valid),
      .o_disp_port       (o_disp_port),
      .o_disp_op_valid   (o_disp_op_valid),
      .o_disp_op_kind    (disp_op_kind_bits),
      .o_disp_op_index   (o_disp_op_index),
      .o_irq             (o_irq)
  );

endmodule
