`timescale 1ns / 1ps

// Random stimulus for the formal wrappers, so that their concurrent assertions run in simulation.
module tb_fv;
  import hm_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_CYCLES = 2;
  // One mid-run reset in this many cycles
  localparam int unsigned RESET_PERIOD = 3000;
  localparam int unsigned STATS_ROWS = 4;
  localparam int unsigned STATS_ROW_W = $clog2(STATS_ROWS);
  localparam int unsigned STATS_TRACK_W = 2 + STATS_ROW_W + 3;

  logic                           clk;
  logic                           rst_n;

  // ARBITER AND FIFO STIMULUS
  logic                           arb_en;
  logic      [       NUM_REQ-1:0] arb_req;
  logic                           fifo_en;
  logic                           fifo_valid;
  logic                           fifo_pop;

  // INGRESS STIMULUS
  logic      [     NUM_PORTS-1:0] desc_valid;
  logic      [     NUM_PORTS-1:0] desc_taken;
  logic                           host_req;
  logic                           sweep_req;
  logic                           scrub_req;

  // STATS STIMULUS
  logic                           upd_req;
  logic                           upd_filter_valid;
  logic      [   STATS_ROW_W-1:0] upd_filter_row;
  logic      [NUM_FILTER_CNT-1:0] upd_filter_inc;
  logic                           upd_meter_valid;
  logic      [   STATS_ROW_W-1:0] upd_meter_row;
  logic      [               1:0] upd_color;
  logic                           upd_sweep;
  logic                           upd_seq_valid;
  logic      [   STATS_ROW_W-1:0] upd_seq_row;
  logic      [   NUM_SEQ_CNT-1:0] upd_seq_inc;
  logic      [    SEQ_LOST_W-1:0] upd_seq_lost;
  logic                           upd_ats_valid;
  logic      [   STATS_ROW_W-1:0] upd_ats_row;
  logic      [   NUM_ATS_CNT-1:0] upd_ats_inc;
  logic                           cmd_req;
  logic                           cmd_meter;
  logic                           cmd_seq;
  logic                           cmd_ats;
  logic      [               1:0] cmd_kind;
  logic      [     STATS_ROW_W:0] cmd_row;
  logic      [               2:0] cmd_sel;
  logic      [ STATS_TRACK_W-1:0] track;

  // TOP-LEVEL ORDER STIMULUS
  logic      [     NUM_PORTS-1:0] order_desc_valid;
  logic      [     NUM_PORTS-1:0] order_desc_taken;
  logic      [         LEN_W-1:0] order_count      [NUM_PORTS];
  desc_t                          order_desc       [NUM_PORTS];

  // SID STIMULUS
  op_t                            sid_op;
  cmd_t                           sid_cmd;
  desc_t                          sid_key_desc;
  port_cfg_t                      sid_port_cfg     [NUM_PORTS];
  logic                           sid_cmd_busy;

  fv_hm_arbiter u_arbiter (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (arb_en),
      .i_req  (arb_req)
  );

  fv_hm_ingress_fifo #(
      .DEPTH(4)
  ) u_fifo (
      .i_clk       (clk),
      .i_rst_next_n(rst_n),
      .i_en        (fifo_en),
      .i_valid     (fifo_valid),
      .i_pop_req   (fifo_pop)
  );

  fv_hm_ingress #(
      .FIFO_DEPTH(4),
      .INIT_ROWS (3)
  ) u_ingress (
      .i_clk       (clk),
      .i_rst_next_n(rst_n),
      .i_desc_valid(desc_valid),
      .i_host_req  (host_req),
      .i_sweep_req (sweep_req),
      .i_scrub_req (scrub_req)
  );

  fv_hm_stats #(
      .ROWS(STATS_ROWS)
  ) u_stats (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_upd_req         (upd_req),
      .i_upd_filter_valid(upd_filter_valid),
      .i_upd_filter_row  (upd_filter_row),
      .i_upd_filter_inc  (upd_filter_inc),
      .i_upd_meter_valid (upd_meter_valid),
      .i_upd_meter_row   (upd_meter_row),
      .i_upd_color       (upd_color),
      .i_upd_sweep       (upd_sweep),
      .i_upd_seq_valid   (upd_seq_valid),
      .i_upd_seq_row     (upd_seq_row),
      .i_upd_seq_inc     (upd_seq_inc),
      .i_upd_seq_lost    (upd_seq_lost),
      .i_upd_ats_valid   (upd_ats_valid),
      .i_upd_ats_row     (upd_ats_row),
      .i_upd_ats_inc     (upd_ats_inc),
      .i_cmd_req         (cmd_req),
      .i_cmd_meter       (cmd_meter),
      .i_cmd_seq         (cmd_seq),
      .i_cmd_ats         (cmd_ats),
      .i_cmd_kind        (cmd_kind),
      .i_cmd_row         (cmd_row),
      .i_cmd_sel         (cmd_sel),
      .i_track           (track)
  );

  fv_hm_order u_order (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_desc_valid (order_desc_valid),
      .i_desc       (order_desc),
      .i_ptp_sec    ('0),
      .i_ptp_ns     ('0),
      .i_ptp_step   (1'b0),
      .i_axi_awvalid(1'b0),
      .i_axi_awaddr ('0),
      .i_axi_awprot ('0),
      .i_axi_wvalid (1'b0),
      .i_axi_wdata  ('0),
      .i_axi_wstrb  ('0),
      .i_axi_bready (1'b1),
      .i_axi_arvalid(1'b0),
      .i_axi_araddr ('0),
      .i_axi_arprot ('0),
      .i_axi_rready (1'b1)
  );

  fv_hm_sid_row_ok u_sid (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_key_kind(sid_op.kind),
      .i_key_desc(sid_key_desc),
      .i_op      (sid_op),
      .i_port_cfg(sid_port_cfg),
      .i_cmd     (sid_cmd)
  );

  // A port holds its descriptor until it is taken
  always @(posedge clk) begin
    desc_taken <= desc_valid & u_ingress.desc_ready;
    order_desc_taken <= order_desc_valid & u_order.desc_ready;
  end

  // Ops and results seen at the end of the top-level pipeline
  int unsigned order_ops;
  int unsigned order_results;

  always @(posedge clk) begin
    if (u_order.rst_n) begin
      order_ops <= order_ops + 32'(u_order.op_done.valid);
      order_results <= order_results + 32'(u_order.res_valid);
    end
  end

  // Each top-level port offers descriptors numbered in the length field. The
  // ports follow the block's internal reset, which is three cycles behind.
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!u_order.rst_n) begin
        order_count[p] <= LEN_W'(1);
      end else if (order_desc_valid[p] && u_order.desc_ready[p]) begin
        order_count[p] <= order_count[p] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      order_desc[p] = '0;
      order_desc[p].port = PORT_W'(p);
      order_desc[p].length = order_count[p];
    end
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Tracked counter: a legal filter, meter, recovery or ATS counter, fixed for the run
  function automatic logic [STATS_TRACK_W-1:0] pick_track();
    logic [            1:0] table_code;
    logic [STATS_ROW_W-1:0] row;
    logic [            2:0] sel;
    table_code = 2'($urandom_range(3));
    row = STATS_ROW_W'($urandom_range(STATS_ROWS - 1));
    case (table_code)
      2'd0: sel = 3'($urandom_range(NUM_FILTER_CNT - 1));
      2'd1: sel = 3'($urandom_range(NUM_METER_CNT - 1));
      2'd2: sel = 3'($urandom_range(NUM_SEQ_CNT - 1));
      default: sel = 3'($urandom_range(NUM_ATS_CNT - 1));
    endcase
    return {table_code, row, sel};
  endfunction

  // STIMULUS
  initial begin
    int unsigned seed;
    int unsigned load;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    track = pick_track();
    rst_n = 1'b0;
    arb_en = 1'b0;
    desc_valid = '0;
    order_desc_valid = '0;
    order_ops = 0;
    order_results = 0;
    sid_cmd_busy = 1'b0;
    load = 50;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      rst_n = (c >= RESET_CYCLES) && ((c % RESET_PERIOD) != RESET_PERIOD - 1);
      if ((c % 1000) == 0) begin
        load = $urandom_range(100);
      end
      arb_en = (c >= 10);
      for (int r = 0; r < NUM_REQ; r++) begin
        arb_req[r] = ($urandom_range(99) < load);
      end
      fifo_en = (c >= 10);
      fifo_valid = ($urandom_range(99) < load);
      fifo_pop = 1'($urandom);
      for (int p = 0; p < NUM_PORTS; p++) begin
        desc_valid[p] = (desc_valid[p] && !desc_taken[p] && u_ingress.rst_n_r) ||
            ($urandom_range(99) < load);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        order_desc_valid[p] = (order_desc_valid[p] && !order_desc_taken[p] && u_order.rst_n)
            || ($urandom_range(99) < load);
      end
      // One host command at a time, held until its response
      sid_op = op_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      sid_op.valid = ($urandom_range(99) < load);
      if (sid_op.kind == OP_HOST && (sid_cmd_busy || u_sid.rsp.valid)) begin
        sid_op.kind = OP_DESC;
      end
      if (!rst_n || u_sid.rsp.valid) begin
        sid_cmd_busy = 1'b0;
      end
      if (!sid_cmd_busy) begin
        sid_cmd = cmd_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      end
      if (rst_n && !u_sid.init_busy && sid_op.valid && sid_op.kind == OP_HOST) begin
        sid_cmd_busy = 1'b1;
      end
      sid_key_desc = desc_t'({$urandom, $urandom, $urandom, $urandom});
      for (int p = 0; p < NUM_PORTS; p++) begin
        sid_port_cfg[p] = port_cfg_t'($urandom);
      end
      host_req = ($urandom_range(99) < load);
      sweep_req = ($urandom_range(99) < load);
      scrub_req = ($urandom_range(99) < load);
      upd_req = ($urandom_range(99) < load);
      upd_filter_valid = 1'($urandom);
      upd_filter_row = STATS_ROW_W'($urandom);
      upd_filter_inc = NUM_FILTER_CNT'($urandom);
      upd_meter_valid = 1'($urandom);
      upd_meter_row = STATS_ROW_W'($urandom);
      upd_color = 2'($urandom);
      upd_sweep = ($urandom_range(9) == 0);
      upd_seq_valid = 1'($urandom);
      upd_seq_row = STATS_ROW_W'($urandom);
      upd_seq_inc = NUM_SEQ_CNT'($urandom);
      upd_seq_lost = SEQ_LOST_W'($urandom);
      upd_ats_valid = 1'($urandom);
      upd_ats_row = STATS_ROW_W'($urandom);
      upd_ats_inc = NUM_ATS_CNT'($urandom);
      cmd_req = ($urandom_range(99) < 10);
      cmd_meter = 1'($urandom);
      cmd_seq = ($urandom_range(2) == 0);
      cmd_ats = ($urandom_range(3) == 0);
      cmd_kind = 2'($urandom);
      cmd_row = (STATS_ROW_W + 1)'($urandom);
      cmd_sel = 3'($urandom);
      // Aim half of the commands at the tracked counter
      if (1'($urandom)) begin
        cmd_seq   = (track[STATS_TRACK_W-1-:2] == 2'd2);
        cmd_ats   = (track[STATS_TRACK_W-1-:2] == 2'd3);
        cmd_meter = (track[STATS_TRACK_W-1-:2] == 2'd1);
        cmd_row   = (STATS_ROW_W + 1)'(track[3+:STATS_ROW_W]);
        cmd_sel   = track[2:0];
      end
    end
    $display("tb_fv: %0d cycles done, %0d ops and %0d results through the top level", CYCLES,
             order_ops, order_results);
    $display("tb_fv: tracked counter table %0d, row %0d, counter %0d", track[STATS_TRACK_W-1-:2],
             track[3+:STATS_ROW_W], track[2:0]);
    $finish;
  end

endmodule
