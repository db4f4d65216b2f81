// Host register block with table commands and interrupts.
module hm_csr
  import hm_pkg::*;
#(
    parameter int unsigned SID_ROWS = SID_DEPTH,
    parameter int unsigned HANDLES = NUM_HANDLES,
    parameter int unsigned FILTERS = NUM_FILTERS,
    parameter int unsigned METERS = NUM_METERS,
    parameter int unsigned GATES = NUM_GATES,
    parameter int unsigned SEQ_FUNCS = NUM_SEQ_FUNCS,
    parameter int unsigned ATS_SCHEDS = NUM_ATS_SCHEDS,
    parameter int unsigned ATS_GROUPS = NUM_ATS_GROUPS,
    // The top level names this parameter after the package constant
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LIST_LEN = hm_pkg::LIST_LEN,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned NUM_RSP = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_next_n,

    // AXI4-Lite
    input  logic        i_axi_awvalid,
    output logic        o_axi_awready,
    input  logic [15:0] i_axi_awaddr,
    // Protection attributes are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] i_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_axi_wvalid,
    output logic        o_axi_wready,
    input  logic [31:0] i_axi_wdata,
    input  logic [ 3:0] i_axi_wstrb,
    output logic        o_axi_bvalid,
    input  logic        i_axi_bready,
    output logic [ 1:0] o_axi_bresp,
    input  logic        i_axi_arvalid,
    output logic        o_axi_arready,
    input  logic [15:0] i_axi_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] i_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_axi_rvalid,
    input  logic        i_axi_rready,
    output logic [31:0] o_axi_rdata,
    output logic [ 1:0] o_axi_rresp,

    // Table commands
    input  logic     i_init_done,
    output cmd_t     o_cmd,
    output logic     o_host_req,
    input  logic     i_host_gnt,
    output logic     o_cmd_direct,
    input  cmd_rsp_t i_rsp       [NUM_RSP],

    // Configuration and events
    output port_cfg_t                  o_port_cfg        [NUM_PORTS],
    input  logic      [   NUM_IRQ-1:0] i_irq_evt,
    input  logic      [          31:0] i_ecc_corr_count,
    input  logic      [          31:0] i_ecc_uncorr_count,
    input  ecc_evt_t                   i_ecc_last,
    output logic      [TICK_DIV_W-1:0] o_seq_tick,
    input  logic      [    TICK_W-1:0] i_seq_tick_count,
    output logic      [ ATS_INC_W-1:0] o_ats_inc,
    output logic                       o_ats_load,
    output logic      [ATS_TIME_W-1:0] o_ats_load_value,
    input  logic      [ATS_TIME_W-1:0] i_ats_time,
    input  logic                       i_ats_busy,        // ATS_INC and ATS_TIME_HI writes wait from the next cycle
    output logic                       o_irq
);

  localparam int unsigned ADDR_W = 16;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned STRB_W = WORD_W / 8;
  localparam int unsigned PORT_CFG_W = $bits(port_cfg_t);

  // REGISTER MAP
  localparam logic [ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 16'h0004;
  localparam logic [ADDR_W-1:0] ADDR_INT_STATUS = 16'h0008;
  localparam logic [ADDR_W-1:0] ADDR_INT_ENABLE = 16'h000C;
  localparam logic [ADDR_W-1:0] ADDR_CMD = 16'h0010;
  localparam logic [ADDR_W-1:0] ADDR_CMD_INDEX = 16'h0014;
  localparam logic [ADDR_W-1:0] ADDR_CMD_STATUS = 16'h0018;
  localparam logic [ADDR_W-1:0] ADDR_ECC_INJECT = 16'h001C;
  localparam logic [ADDR_W-1:0] ADDR_MALFORMED_COUNT = 16'h0020;
  localparam logic [ADDR_W-1:0] ADDR_RANGE_COUNT = 16'h0024;
  localparam logic [ADDR_W-1:0] ADDR_MULTI_HIT_COUNT = 16'h0028;
  localparam logic [ADDR_W-1:0] ADDR_ECC_CORR_COUNT = 16'h002C;
  localparam logic [ADDR_W-1:0] ADDR_ECC_UNCORR_COUNT = 16'h0030;
  localparam logic [ADDR_W-1:0] ADDR_ECC_LAST = 16'h0034;
  localparam logic [ADDR_W-1:0] ADDR_SEQ_TICK = 16'h0038;
  localparam logic [ADDR_W-1:0] ADDR_SEQ_TICK_COUNT = 16'h003C;
  localparam logic [ADDR_W-1:0] ADDR_DATA = 16'h0040;
  localparam logic [ADDR_W-1:0] ADDR_ATS_INC = 16'h0080;
  localparam logic [ADDR_W-1:0] ADDR_ATS_TIME_LO = 16'h0084;
  localparam logic [ADDR_W-1:0] ADDR_ATS_TIME_MID = 16'h0088;
  localparam logic [ADDR_W-1:0] ADDR_ATS_TIME_HI = 16'h008C;
  localparam logic [ADDR_W-1:0] ADDR_PORT_CFG = 16'h0100;

  // DATA and PORT_CFG each sit in one 64-byte block
  localparam int unsigned BLOCK_LSB = 6;
  localparam int unsigned WORD_LSB = 2;

  localparam logic [WORD_W-1:0] BLOCK_ID = 32'h484D_5046;
  localparam int unsigned CMD_OP_LSB = 0;
  localparam int unsigned CMD_TBL_LSB = 8;

  // Register selects, one bit each
  localparam int unsigned SEL_ID = 0;
  localparam int unsigned SEL_STATUS = 1;
  localparam int unsigned SEL_INT_STATUS = 2;
  localparam int unsigned SEL_INT_ENABLE = 3;
  localparam int unsigned SEL_CMD = 4;
  localparam int unsigned SEL_CMD_INDEX = 5;
  localparam int unsigned SEL_CMD_STATUS = 6;
  localparam int unsigned SEL_ECC_INJECT = 7;
  localparam int unsigned SEL_MALFORMED_COUNT = 8;
  localparam int unsigned SEL_RANGE_COUNT = 9;
  localparam int unsigned SEL_MULTI_HIT_COUNT = 10;
  localparam int unsigned SEL_ECC_CORR_COUNT = 11;
  localparam int unsigned SEL_ECC_UNCORR_COUNT = 12;
  localparam int unsigned SEL_ECC_LAST = 13;
  localparam int unsigned SEL_DATA = 14;
  localparam int unsigned SEL_PORT_CFG = 15;
  localparam int unsigned SEL_SEQ_TICK = 16;
  localparam int unsigned SEL_SEQ_TICK_COUNT = 17;
  localparam int unsigned SEL_ATS_INC = 18;
  localparam int unsigned SEL_ATS_TIME_LO = 19;
  localparam int unsigned SEL_ATS_TIME_MID = 20;
  localparam int unsigned SEL_ATS_TIME_HI = 21;
  localparam int unsigned NUM_SEL = 22;

  localparam int unsigned ATS_HI_W = ATS_TIME_W - 2 * WORD_W;
  localparam int unsigned ATS_UPPER_W = ATS_TIME_W - WORD_W;

  // REGISTER SLICES
  logic                        aw_valid;
  logic                        aw_ready;
  logic      [     ADDR_W-1:0] aw_addr;
  logic                        w_valid;
  logic                        w_ready;
  logic      [     WORD_W-1:0] w_data;
  logic      [     STRB_W-1:0] w_strb;
  logic                        b_valid;
  logic                        b_ready;
  logic      [            1:0] b_resp;
  logic                        ar_valid;
  logic                        ar_ready;
  logic      [     ADDR_W-1:0] ar_addr;
  logic                        r_valid;
  logic                        r_ready;
  logic      [     WORD_W-1:0] r_data;
  logic      [            1:0] r_resp;

  // HOST PORT
  logic                        wr_valid;
  logic      [     ADDR_W-1:0] wr_addr;
  logic      [     WORD_W-1:0] wr_data;
  logic      [     STRB_W-1:0] wr_strb;
  logic                        wr_ready;
  logic                        wr_error;
  logic                        rd_valid;
  logic      [     ADDR_W-1:0] rd_addr;
  logic                        rd_ready;
  logic      [     WORD_W-1:0] rd_data;
  logic                        rd_error;

  logic      [    NUM_SEL-1:0] wr_sel;
  logic      [    NUM_SEL-1:0] rd_sel;
  logic      [            3:0] wr_word;
  logic      [            3:0] rd_word;
  logic                        wr_fire;
  logic      [     WORD_W-1:0] wr_mask;

  // REGISTERS
  logic      [    NUM_IRQ-1:0] int_status_r;
  logic      [    NUM_IRQ-1:0] int_status_nxt;
  logic      [    NUM_IRQ-1:0] int_enable_r;
  logic      [    NUM_IRQ-1:0] int_enable_nxt;
  logic      [    NUM_IRQ-1:0] irq_raise;
  logic      [    NUM_IRQ-1:0] irq_clear;
  logic                        irq_r;
  logic      [            3:0] cmd_op_r;
  logic      [    TABLE_W-1:0] cmd_tbl_r;
  // Only the op and table fields of a CMD write are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     WORD_W-1:0] cmd_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    INDEX_W-1:0] cmd_index_r;
  cmd_err_e                    cmd_err_r;
  logic      [            1:0] ecc_inject_r;
  logic      [ TICK_DIV_W-1:0] seq_tick_r;
  logic      [ TICK_DIV_W-1:0] seq_tick_word;
  logic      [     WORD_W-1:0] malformed_count_r;
  logic      [     WORD_W-1:0] range_count_r;
  logic      [     WORD_W-1:0] multi_hit_count_r;
  logic      [     WORD_W-1:0] data_r                                             [DATA_WORDS];
  logic      [     DATA_W-1:0] data_flat;
  port_cfg_t                   port_cfg_read;
  port_cfg_t                   port_cfg_r                                         [ NUM_PORTS];

  // ATS TIME
  logic      [  ATS_INC_W-1:0] ats_inc_r;
  logic      [  ATS_INC_W-1:0] ats_inc_word;
  logic      [     WORD_W-1:0] ats_lo_r;  // written words, loaded by the HI write
  logic      [     WORD_W-1:0] ats_mid_r;
  logic      [   ATS_HI_W-1:0] ats_hi_word;
  logic      [ATS_UPPER_W-1:0] ats_upper_r;  // upper bits kept by a LO read
  logic                        ats_sample;
  logic                        ats_busy_r;

  // COMMAND SEQUENCER
  logic                        cmd_start;
  logic                        cmd_busy;
  logic                        cmd_done;
  cmd_err_e                    cmd_err;
  logic                        cmd_load;
  logic      [     DATA_W-1:0] cmd_rdata;

  // HOST SLICES
  // Every channel passes a register slice at the port, so that the host
  // inputs land in registers and the outputs leave from them.
  hm_axil_slice #(
      .WIDTH(ADDR_W)
  ) u_aw_slice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rst_next_n(i_rst_next_n),
      .i_valid     (i_axi_awvalid),
      .o_ready     (o_axi_awready),
      .i_data      (i_axi_awaddr),
      .o_valid     (aw_valid),
      .i_ready     (aw_ready),
      .o_data      (aw_addr)
  );

  hm_axil_slice #(
      .WIDTH(WORD_W + STRB_W)
  ) u_w_slice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rst_next_n(i_rst_next_n),
      .i_valid     (i_axi_wvalid),
      .o_ready     (o_axi_wready),
      .i_data      ({i_axi_wdata, i_axi_wstrb}),
      .o_valid     (w_valid),
      .i_ready     (w_ready),
      .o_data      ({w_data, w_strb})
  );

  hm_axil_slice #(
      .WIDTH(ADDR_W)
  ) u_ar_slice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rst_next_n(i_rst_next_n),
      .i_valid     (i_axi_arvalid),
      .o_ready     (o_axi_arready),
      .i_data      (i_axi_araddr),
      .o_valid     (ar_valid),
      .i_ready     (ar_ready),
      .o_data      (ar_addr)
  );

  hm_axil_slice #(
      .WIDTH(2)
  ) u_b_slice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rst_next_n(i_rst_next_n),
      .i_valid     (b_valid),
      .o_ready     (b_ready),
      .i_data      (b_resp),
      .o_valid     (o_axi_bvalid),
      .i_ready     (i_axi_bready),
      .o_data      (o_axi_bresp)
  );

  hm_axil_slice #(
      .WIDTH(WORD_W + 2)
  ) u_r_slice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rst_next_n(i_rst_next_n),
      .i_valid     (r_valid),
      .o_ready     (r_ready),
      .i_data      ({r_data, r_resp}),
      .o_valid     (o_axi_rvalid),
      .i_ready     (i_axi_rready),
      .o_data      ({o_axi_rdata, o_axi_rresp})
  );

  hm_axil_slave #(
      .ADDR_W(ADDR_W),
      .DATA_W(WORD_W)
  ) u_axil_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_axi_awvalid(aw_valid),
      .o_axi_awready(aw_ready),
      .i_axi_awaddr (aw_addr),
      .i_axi_wvalid (w_valid),
      .o_axi_wready (w_ready),
      .i_axi_wdata  (w_data),
      .i_axi_wstrb  (w_strb),
      .o_axi_bvalid (b_valid),
      .i_axi_bready (b_ready),
      .o_axi_bresp  (b_resp),
      .i_axi_arvalid(ar_valid),
      .o_axi_arready(ar_ready),
      .i_axi_araddr (ar_addr),
      .o_axi_rvalid (r_valid),
      .i_axi_rready (r_ready),
      .o_axi_rdata  (r_data),
      .o_axi_rresp  (r_resp),
      .o_wr_valid   (wr_valid),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .o_wr_strb    (wr_strb),
      .i_wr_ready   (wr_ready),
      .i_wr_error   (wr_error),
      .o_rd_valid   (rd_valid),
      .o_rd_addr    (rd_addr),
      .i_rd_ready   (rd_ready),
      .i_rd_data    (rd_data),
      .i_rd_error   (rd_error)
  );

  // ADDRESS DECODE
  // The two low address bits are ignored, so every access is a word access.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NUM_SEL-1:0] decode(logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] word_addr;
    logic [ADDR_W-1:0] block_addr;
    decode = '0;
    word_addr = {addr[ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
    block_addr = {addr[ADDR_W-1:BLOCK_LSB], BLOCK_LSB'(0)};
    decode[SEL_ID] = word_addr == ADDR_ID;
    decode[SEL_STATUS] = word_addr == ADDR_STATUS;
    decode[SEL_INT_STATUS] = word_addr == ADDR_INT_STATUS;
    decode[SEL_INT_ENABLE] = word_addr == ADDR_INT_ENABLE;
    decode[SEL_CMD] = word_addr == ADDR_CMD;
    decode[SEL_CMD_INDEX] = word_addr == ADDR_CMD_INDEX;
    decode[SEL_CMD_STATUS] = word_addr == ADDR_CMD_STATUS;
    decode[SEL_ECC_INJECT] = word_addr == ADDR_ECC_INJECT;
    decode[SEL_MALFORMED_COUNT] = word_addr == ADDR_MALFORMED_COUNT;
    decode[SEL_RANGE_COUNT] = word_addr == ADDR_RANGE_COUNT;
    decode[SEL_MULTI_HIT_COUNT] = word_addr == ADDR_MULTI_HIT_COUNT;
    decode[SEL_ECC_CORR_COUNT] = word_addr == ADDR_ECC_CORR_COUNT;
    decode[SEL_ECC_UNCORR_COUNT] = word_addr == ADDR_ECC_UNCORR_COUNT;
    decode[SEL_ECC_LAST] = word_addr == ADDR_ECC_LAST;
    decode[SEL_SEQ_TICK] = word_addr == ADDR_SEQ_TICK;
    decode[SEL_SEQ_TICK_COUNT] = word_addr == ADDR_SEQ_TICK_COUNT;
    decode[SEL_ATS_INC] = word_addr == ADDR_ATS_INC;
    decode[SEL_ATS_TIME_LO] = word_addr == ADDR_ATS_TIME_LO;
    decode[SEL_ATS_TIME_MID] = word_addr == ADDR_ATS_TIME_MID;
    decode[SEL_ATS_TIME_HI] = word_addr == ADDR_ATS_TIME_HI;
    decode[SEL_DATA] = block_addr == ADDR_DATA;
    decode[SEL_PORT_CFG] = (block_addr == ADDR_PORT_CFG)
        && (32'(addr[BLOCK_LSB-1:WORD_LSB]) < NUM_PORTS);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_sel = decode(wr_addr);
  assign rd_sel = decode(rd_addr);
  assign wr_word = wr_addr[BLOCK_LSB-1:WORD_LSB];
  assign rd_word = rd_addr[BLOCK_LSB-1:WORD_LSB];

  // Command registers and data are held while a command runs, and the ATS
  // time writes in the cycle after the ATS unit is busy
  assign wr_error = wr_sel == '0;
  assign wr_ready = !(cmd_busy && (wr_sel[SEL_CMD] || wr_sel[SEL_CMD_INDEX] || wr_sel[SEL_DATA]))
      && !(ats_busy_r && (wr_sel[SEL_ATS_INC] || wr_sel[SEL_ATS_TIME_HI]));
  assign rd_error = rd_sel == '0;
  assign rd_ready = !(cmd_busy && (rd_sel[SEL_CMD] || rd_sel[SEL_CMD_INDEX] || rd_sel[SEL_DATA]));

  assign wr_fire = wr_valid && wr_ready && !wr_error;
  assign cmd_start = wr_fire && wr_sel[SEL_CMD];

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb[b]}};
    end
  end

  function automatic logic [WORD_W-1:0] merge(logic [WORD_W-1:0] old, logic [WORD_W-1:0] data,
                                              logic [WORD_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // INTERRUPTS
  always_comb begin
    irq_raise = i_irq_evt;
    irq_raise[IRQ_CMD_DONE] = irq_raise[IRQ_CMD_DONE] | cmd_done;
    irq_raise[IRQ_CMD_ERR] = irq_raise[IRQ_CMD_ERR] | (cmd_done && cmd_err != CERR_NONE);

    irq_clear = '0;
    if (wr_fire && wr_sel[SEL_INT_STATUS]) begin
      irq_clear = wr_data[NUM_IRQ-1:0] & wr_mask[NUM_IRQ-1:0];
    end

    int_enable_nxt = int_enable_r;
    if (wr_fire && wr_sel[SEL_INT_ENABLE]) begin
      int_enable_nxt = NUM_IRQ'(merge(WORD_W'(int_enable_r), wr_data, wr_mask));
    end

    // A cause raised in the cycle of its clear wins
    int_status_nxt = (int_status_r & ~irq_clear) | irq_raise;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      int_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      int_status_r <= int_status_nxt;
      int_enable_r <= int_enable_nxt;
      irq_r <= |(int_status_nxt & int_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // CONTROL REGISTERS
  assign cmd_word = merge({19'd0, cmd_tbl_r, 4'd0, cmd_op_r}, wr_data, wr_mask);
  assign seq_tick_word = TICK_DIV_W'(merge(WORD_W'(seq_tick_r), wr_data, wr_mask));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_op_r <= '0;
      cmd_tbl_r <= '0;
      cmd_index_r <= '0;
      cmd_err_r <= CERR_NONE;
      ecc_inject_r <= '0;
      seq_tick_r <= TICK_DIV_MIN;
    end else begin
      if (wr_fire && wr_sel[SEL_CMD]) begin
        cmd_op_r  <= cmd_word[CMD_OP_LSB+:4];
        cmd_tbl_r <= cmd_word[CMD_TBL_LSB+:TABLE_W];
      end
      // A tick shorter than 96 cycles could let a recovery timeout pass
      // between two sweep visits, so such a value is raised to the minimum.
      if (wr_fire && wr_sel[SEL_SEQ_TICK]) begin
        seq_tick_r <= (seq_tick_word < TICK_DIV_MIN) ? TICK_DIV_MIN : seq_tick_word;
      end
      if (wr_fire && wr_sel[SEL_CMD_INDEX]) begin
        cmd_index_r <= INDEX_W'(merge(WORD_W'(cmd_index_r), wr_data, wr_mask));
      end
      if (wr_fire && wr_sel[SEL_ECC_INJECT]) begin
        ecc_inject_r <= 2'(merge(WORD_W'(ecc_inject_r), wr_data, wr_mask));
      end
      if (cmd_done) begin
        cmd_err_r <= cmd_err;
      end
    end
  end

  // EVENT COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      malformed_count_r <= '0;
      range_count_r <= '0;
      multi_hit_count_r <= '0;
    end else begin
      malformed_count_r <= malformed_count_r + WORD_W'(i_irq_evt[IRQ_MALFORMED]);
      range_count_r <= range_count_r + WORD_W'(i_irq_evt[IRQ_RANGE]);
      multi_hit_count_r <= multi_hit_count_r + WORD_W'(i_irq_evt[IRQ_MULTI_HIT]);
    end
  end

  // COMMAND DATA
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DATA_WORDS; k++) begin
        data_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < DATA_WORDS; k++) begin
        if (cmd_load) begin
          data_r[k] <= cmd_rdata[WORD_W*k+:WORD_W];
        end else if (wr_fire && wr_sel[SEL_DATA] && 32'(wr_word) == k) begin
          data_r[k] <= merge(data_r[k], wr_data, wr_mask);
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < DATA_WORDS; k++) begin
      data_flat[WORD_W*k+:WORD_W] = data_r[k];
    end
  end

  // PORT CONFIGURATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_cfg_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wr_fire && wr_sel[SEL_PORT_CFG] && 32'(wr_word) == p) begin
          port_cfg_r[p] <=
              port_cfg_t'(PORT_CFG_W'(merge(WORD_W'(port_cfg_r[p]), wr_data, wr_mask)));
        end
      end
    end
  end

  assign o_port_cfg   = port_cfg_r;
  assign o_seq_tick   = seq_tick_r;

  // ATS TIME REGISTERS
  // An increment outside the range is taken as the nearest bound, so that the
  // sweep still visits every stored time within its comparison window.
  assign ats_inc_word = ATS_INC_W'(merge(WORD_W'(ats_inc_r), wr_data, wr_mask));
  assign ats_hi_word  = ATS_HI_W'(merge('0, wr_data, wr_mask));
  assign ats_sample   = rd_valid && rd_ready && rd_sel[SEL_ATS_TIME_LO];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ats_inc_r <= ATS_INC_RESET;
      ats_lo_r <= '0;
      ats_mid_r <= '0;
      ats_upper_r <= '0;
      ats_busy_r <= 1'b0;
    end else begin
      ats_busy_r <= i_ats_busy;
      if (wr_fire && wr_sel[SEL_ATS_INC]) begin
        if (ats_inc_word < ATS_INC_MIN) begin
          ats_inc_r <= ATS_INC_MIN;
        end else if (ats_inc_word > ATS_INC_MAX) begin
          ats_inc_r <= ATS_INC_MAX;
        end else begin
          ats_inc_r <= ats_inc_word;
        end
      end
      if (wr_fire && wr_sel[SEL_ATS_TIME_LO]) begin
        ats_lo_r <= merge(ats_lo_r, wr_data, wr_mask);
      end
      if (wr_fire && wr_sel[SEL_ATS_TIME_MID]) begin
        ats_mid_r <= merge(ats_mid_r, wr_data, wr_mask);
      end
      if (ats_sample) begin
        ats_upper_r <= i_ats_time[ATS_TIME_W-1:WORD_W];
      end
    end
  end

  assign o_ats_inc = ats_inc_r;
  assign o_ats_load = wr_fire && wr_sel[SEL_ATS_TIME_HI];
  assign o_ats_load_value = {ats_hi_word, ats_mid_r, ats_lo_r};

  // READ MUX
  // PORT_CFG has 12 of the 16 words in its block, so it is read by compare
  // to keep the select inside the array.
  always_comb begin
    port_cfg_read = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(rd_word) == p) begin
        port_cfg_read = port_cfg_r[p];
      end
    end
  end

  always_comb begin
    rd_data = '0;
    unique case (1'b1)
      rd_sel[SEL_ID]: rd_data = BLOCK_ID;
      rd_sel[SEL_STATUS]: rd_data = {30'd0, cmd_busy, i_init_done};
      rd_sel[SEL_INT_STATUS]: rd_data = WORD_W'(int_status_r);
      rd_sel[SEL_INT_ENABLE]: rd_data = WORD_W'(int_enable_r);
      rd_sel[SEL_CMD]: rd_data = {19'd0, cmd_tbl_r, 4'd0, cmd_op_r};
      rd_sel[SEL_CMD_INDEX]: rd_data = WORD_W'(cmd_index_r);
      rd_sel[SEL_CMD_STATUS]: rd_data = {25'd0, cmd_err_r, 3'd0, cmd_busy};
      rd_sel[SEL_ECC_INJECT]: rd_data = WORD_W'(ecc_inject_r);
      rd_sel[SEL_MALFORMED_COUNT]: rd_data = malformed_count_r;
      rd_sel[SEL_RANGE_COUNT]: rd_data = range_count_r;
      rd_sel[SEL_MULTI_HIT_COUNT]: rd_data = multi_hit_count_r;
      rd_sel[SEL_ECC_CORR_COUNT]: rd_data = i_ecc_corr_count;
      rd_sel[SEL_ECC_UNCORR_COUNT]: rd_data = i_ecc_uncorr_count;
      rd_sel[SEL_ECC_LAST]:
      rd_data = {i_ecc_last.uncorr, i_ecc_last.corr, 9'd0, i_ecc_last.tbl, i_ecc_last.index};
      rd_sel[SEL_SEQ_TICK]: rd_data = WORD_W'(seq_tick_r);
      rd_sel[SEL_SEQ_TICK_COUNT]: rd_data = i_seq_tick_count;
      rd_sel[SEL_ATS_INC]: rd_data = WORD_W'(ats_inc_r);
      rd_sel[SEL_ATS_TIME_LO]: rd_data = i_ats_time[WORD_W-1:0];
      rd_sel[SEL_ATS_TIME_MID]: rd_data = ats_upper_r[WORD_W-1:0];
      rd_sel[SEL_ATS_TIME_HI]: rd_data = WORD_W'(ats_upper_r[ATS_UPPER_W-1:WORD_W]);
      rd_sel[SEL_DATA]: rd_data = data_r[rd_word];
      rd_sel[SEL_PORT_CFG]: rd_data = WORD_W'(port_cfg_read);
      default: rd_data = '0;
    endcase
  end

  hm_cmd_ctrl #(
      .SID_ROWS(SID_ROWS),
      .HANDLES (HANDLES),
      .FILTERS (FILTERS),
      .METERS  (METERS),
      .GATES   (GATES),
      .GATE_LIST_LEN(LIST_LEN),
      .SEQ_FUNCS(SEQ_FUNCS),
      .ATS_SCHEDS(ATS_SCHEDS),
      .ATS_GROUPS(ATS_GROUPS),
      .NUM_RSP (NUM_RSP)
  ) u_cmd_ctrl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (cmd_start),
      .i_op        (cmd_op_r),
      .i_tbl       (cmd_tbl_r),
      .i_index     (cmd_index_r),
      .i_inject    (ecc_inject_r),
      .i_wdata     (data_flat),
      .i_init_done (i_init_done),
      .o_cmd       (o_cmd),
      .o_host_req  (o_host_req),
      .i_host_gnt  (i_host_gnt),
      .o_cmd_direct(o_cmd_direct),
      .i_rsp       (i_rsp),
      .o_busy      (cmd_busy),
      .o_done      (cmd_done),
      .o_err       (cmd_err),
      .o_load      (cmd_load),
      .o_rdata     (cmd_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every concurrent assertion here is off while the reset is low and in the
  // cycle after it, see doc/verification.rst (Assertions and reset)
  logic assert_off;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  a_read_sel_onehot :
  assert property (@(posedge i_clk) rd_valid |-> $onehot0(rd_sel));
  a_write_sel_onehot :
  assert property (@(posedge i_clk) wr_valid |-> $onehot0(wr_sel));
  a_no_write_while_busy :
  assert property (@(posedge i_clk)
    cmd_busy |-> !(wr_fire && (wr_sel[SEL_CMD] || wr_sel[SEL_CMD_INDEX] || wr_sel[SEL_DATA])));
  a_load_while_busy :
  assert property (@(posedge i_clk) cmd_load |-> cmd_busy);
`endif

endmodule
