// Formal wrapper of the top level that follows every dispatched op to the end of the pipeline.
`include "fv_common.svh"

module fv_hm_order
  import hm_pkg::*;
#(
    parameter int unsigned STREAMS  = 16,
    parameter int unsigned SID_ROWS = 4,
    parameter int unsigned FILTERS  = 2,
    parameter int unsigned METERS   = 4,
    parameter int unsigned GATES    = 2,
    parameter int unsigned GATE_LIST_LEN = 4,
    parameter int unsigned SEQ_FUNCS = 2,
    parameter int unsigned ATS_SCHEDS = 2,
    parameter int unsigned ATS_GROUPS = 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic  [NUM_PORTS-1:0] i_desc_valid,
    input desc_t                 i_desc       [NUM_PORTS],
    input logic  [PTP_SEC_W-1:0] i_ptp_sec,
    input logic  [ PTP_NS_W-1:0] i_ptp_ns,
    input logic                  i_ptp_step,
    input logic                  i_axi_awvalid,
    input logic  [         15:0] i_axi_awaddr,
    input logic  [          2:0] i_axi_awprot,
    input logic                  i_axi_wvalid,
    input logic  [         31:0] i_axi_wdata,
    input logic  [          3:0] i_axi_wstrb,
    input logic                  i_axi_bready,
    input logic                  i_axi_arvalid,
    input logic  [         15:0] i_axi_araddr,
    input logic  [          2:0] i_axi_arprot,
    input logic                  i_axi_rready
);

  // Ops are followed from the dispatch outputs (stage 0) and from the
  // ingress op (stage ST_OP) to the op that leaves the pipeline
  localparam int unsigned OP_HOPS = LATENCY - ST_OP;
  localparam int unsigned RESET_DELAY = 3;

  // INTERNAL RESET
  // The reset input delayed as the block delays it, which the checks use.
  // Both start in reset, as the block's synchronizer does.
  logic [RESET_DELAY-1:0] rst_delay_r = '0;
  logic                   rst_n;

  always_ff @(posedge i_clk) begin
    rst_delay_r <= {rst_delay_r[RESET_DELAY-2:0], i_rst_n};
  end

  assign rst_n = rst_delay_r[RESET_DELAY-1];

  // DUT SIGNALS
  logic     [NUM_PORTS-1:0] desc_ready;
  logic                     axi_awready;
  logic                     axi_wready;
  logic                     axi_bvalid;
  logic     [          1:0] axi_bresp;
  logic                     axi_arready;
  logic                     axi_rvalid;
  logic     [         31:0] axi_rdata;
  logic     [          1:0] axi_rresp;
  logic                     res_valid;
  logic     [   PORT_W-1:0] res_port;
  logic                     res_pass;
  reason_e                  res_reason;
  logic     [          2:0] res_ipv;
  logic                     res_de;
  logic                     res_handle_valid;
  logic     [ HANDLE_W-1:0] res_handle;
  logic                     res_recovered;
  logic                     res_elig_valid;
  logic     [ ATS_NS_W-1:0] res_elig_time;
  logic     [ ATS_NS_W-1:0] ats_time;
  logic                     disp_valid;
  logic     [   PORT_W-1:0] disp_port;
  logic                     disp_op_valid;
  op_kind_e                 disp_op_kind;
  logic     [  INDEX_W-1:0] disp_op_index;
  logic                     irq;

  // DISPATCH RECORD
  typedef struct packed {
    logic               valid;
    logic               desc;
    op_kind_e           kind;
    logic [PORT_W-1:0]  port;
    logic [INDEX_W-1:0] index;
  } disp_rec_t;

  disp_rec_t disp_now;
  disp_rec_t disp_hist_r [1:LATENCY];
  op_t       op_hist_r   [1:OP_HOPS];
  op_t       op_lin;
  op_t       op_done;
  op_t       op_expect;
  disp_rec_t disp_expect;
  logic      disp_ok;
  logic      res_ok;
  logic      op_ok;
  logic      reset_ok;
  logic      quiet_ok;

  hm_psfp #(
      .NUM_STREAMS  (STREAMS),
      .SID_ROWS     (SID_ROWS),
      .FILTERS      (FILTERS),
      .METERS       (METERS),
      .GATES        (GATES),
      .GATE_LIST_LEN(GATE_LIST_LEN),
      .SEQ_FUNCS    (SEQ_FUNCS),
      .ATS_SCHEDS   (ATS_SCHEDS),
      .ATS_GROUPS   (ATS_GROUPS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (i_desc_valid),
      .o_desc_ready      (desc_ready),
      .i_desc            (i_desc),
      .i_ptp_sec         (i_ptp_sec),
      .i_ptp_ns          (i_ptp_ns),
      .i_ptp_step        (i_ptp_step),
      .i_axi_awvalid     (i_axi_awvalid),
      .o_axi_awready     (axi_awready),
      .i_axi_awaddr      (i_axi_awaddr),
      .i_axi_awprot      (i_axi_awprot),
      .i_axi_wvalid      (i_axi_wvalid),
      .o_axi_wready      (axi_wready),
      .i_axi_wdata       (i_axi_wdata),
      .i_axi_wstrb       (i_axi_wstrb),
      .o_axi_bvalid      (axi_bvalid),
      .i_axi_bready      (i_axi_bready),
      .o_axi_bresp       (axi_bresp),
      .i_axi_arvalid     (i_axi_arvalid),
      .o_axi_arready     (axi_arready),
      .i_axi_araddr      (i_axi_araddr),
      .i_axi_arprot      (i_axi_arprot),
      .o_axi_rvalid      (axi_rvalid),
      .i_axi_rready      (i_axi_rready),
      .o_axi_rdata       (axi_rdata),
      .o_axi_rresp       (axi_rresp),
      .o_res_valid       (res_valid),
      .o_res_port        (res_port),
      .o_res_pass        (res_pass),
      .o_res_reason      (res_reason),
      .o_res_ipv         (res_ipv),
      .o_res_de          (res_de),
      .o_res_handle_valid(res_handle_valid),
      .o_res_handle      (res_handle),
      .o_res_recovered   (res_recovered),
      .o_res_elig_valid  (res_elig_valid),
      .o_res_elig_time   (res_elig_time),
      .o_ats_time        (ats_time),
      .o_disp_valid      (disp_valid),
      .o_disp_port       (disp_port),
      .o_disp_op_valid   (disp_op_valid),
      .o_disp_op_kind    (disp_op_kind),
      .o_disp_op_index   (disp_op_index),
      .o_irq             (irq)
  );

  // The op between ingress and identification, and the op that leaves
  assign op_lin  = u_dut.op_lin;
  assign op_done = u_dut.op_done;

  // DISPATCH HISTORY
  always_comb begin
    disp_now = '0;
    disp_now.valid = disp_valid || disp_op_valid;
    disp_now.desc = disp_valid;
    disp_now.kind = disp_valid ? OP_DESC : disp_op_kind;
    disp_now.port = disp_valid ? disp_port : '0;
    disp_now.index = disp_op_valid ? disp_op_index : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= LATENCY; s++) begin
        disp_hist_r[s] <= '0;
      end
      for (int s = 1; s <= OP_HOPS; s++) begin
        op_hist_r[s] <= '0;
      end
    end else begin
      disp_hist_r[1] <= disp_now;
      for (int s = 2; s <= LATENCY; s++) begin
        disp_hist_r[s] <= disp_hist_r[s-1];
      end
      op_hist_r[1] <= op_lin.valid ? op_lin : '0;
      for (int s = 2; s <= OP_HOPS; s++) begin
        op_hist_r[s] <= op_hist_r[s-1];
      end
    end
  end

  assign disp_expect = disp_hist_r[LATENCY];
  assign op_expect   = op_hist_r[OP_HOPS];

  // CHECKS
  // An op leaves exactly when one was dispatched L cycles before, with its
  // kind, port or index, and unchanged since the ingress stage.
  always_comb begin
    disp_ok = (op_done.valid == disp_expect.valid);
    if (disp_expect.valid) begin
      disp_ok &= (op_done.kind == disp_expect.kind);
      if (disp_expect.desc) begin
        disp_ok &= (op_done.port == disp_expect.port);
      end else begin
        disp_ok &= (op_done.index == disp_expect.index);
      end
    end
    res_ok = (res_valid == (disp_expect.valid && disp_expect.desc))
          && (!res_valid || res_port == disp_expect.port);
    op_ok = (op_done.valid == op_expect.valid) && (!op_done.valid || op_done == op_expect);
  end

  // Every unit takes the delayed reset, and no port moves while it is low
  always_comb begin
    reset_ok = rst_n ? (u_dut.unit_rst_n == '1) : (u_dut.unit_rst_n == '0);
    quiet_ok = (desc_ready == '0) && !axi_awready && !axi_wready && !axi_arready && !axi_bvalid
            && !axi_rvalid;
  end

`ifdef FORMAL
  // RESET AT START
  `FV_RESET_AT_START(i_rst_n)

  // PROOF LEMMAS
  // Formal only. The synchronizer holds the reset input of the last two
  // cycles, and the op valid of dispatch follows the stage 0 kind.
  logic reset_chain_ok;
  logic disp_op_ok;

  assign reset_chain_ok = (u_dut.u_reset.u_sync.stage_r == rst_delay_r[RESET_DELAY-2:0]);
  assign disp_op_ok = (u_dut.u_ingress.s0_op_r
      == (u_dut.u_ingress.s0_valid_r && u_dut.u_ingress.s0_kind_r != OP_DESC));

  // PROPERTIES
  // The reset checks are a task of their own (FV_RESET). Beside the order
  // checks they kept the induction from closing within the time limit.
  always_comb begin
    if (!first_r) begin
      f_reset_chain : assert (reset_chain_ok);
    end
`ifdef FV_RESET
    if (!first_r) begin
      f_internal_reset : assert (reset_ok);
    end
    if (!rst_n && !first_r) begin
      f_no_transfer_in_reset : assert (quiet_ok);
    end
`else
    if (rst_n && !first_r) begin
      f_disp_op_state : assert (disp_op_ok);
      f_op_after_dispatch : assert (disp_ok);
      f_result_after_dispatch : assert (res_ok);
      f_op_unchanged : assert (op_ok);
    end
`endif
  end

  // COVERS
  logic done_prev_r;
  logic result_seen_r = 1'b0;
  always_ff @(posedge i_clk) begin
    done_prev_r   <= op_done.valid;
    result_seen_r <= result_seen_r || (rst_n && res_valid);
  end

  always_comb begin
    if (!rst_n && !first_r) begin
      c_reset_after_result : cover (result_seen_r);
    end
    if (rst_n && !first_r) begin
      c_result : cover (res_valid);
      c_host_op : cover (op_done.valid && op_done.kind == OP_HOST);
      c_back_to_back : cover (op_done.valid && done_prev_r && op_done.kind == OP_DESC);
    end
  end
`else
  // CONCURRENT FORM
  a_internal_reset :
  assert property (@(posedge i_clk) reset_ok);
  a_no_transfer_in_reset :
  assert property (@(posedge i_clk) !rst_delay_r[RESET_DELAY-2] |=> quiet_ok);
  a_op_after_dispatch :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (rst_n && (disp_valid || disp_op_valid)) |-> ##LATENCY op_done.valid
        && op_done.kind == $past(
      disp_now.kind, LATENCY
  ) && (op_done.kind == OP_DESC ? op_done.port == $past(
      disp_now.port, LATENCY
  ) : op_done.index == $past(
      disp_now.index, LATENCY
  )));
  a_op_from_dispatch :
  assert property (@(posedge i_clk) disable iff (!rst_n) op_done.valid |-> $past(
      disp_now.valid, LATENCY
  ));
  a_result_after_dispatch :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (rst_n && disp_valid) |-> ##LATENCY res_valid && res_port == $past(
      disp_port, LATENCY
  ));
  a_result_from_dispatch :
  assert property (@(posedge i_clk) disable iff (!rst_n) res_valid |-> $past(disp_valid, LATENCY));
  a_op_unchanged :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (rst_n && op_lin.valid) |-> ##OP_HOPS op_done == $past(
      op_lin, OP_HOPS
  ));
`endif

endmodule
