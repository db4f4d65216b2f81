// AXI4-Lite slave front end with one transaction in flight per channel.
module hm_axil_slave #(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned DATA_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite
    input  logic                i_axi_awvalid,
    output logic                o_axi_awready,
    input  logic [  ADDR_W-1:0] i_axi_awaddr,
    input  logic                i_axi_wvalid,
    output logic                o_axi_wready,
    input  logic [  DATA_W-1:0] i_axi_wdata,
    input  logic [DATA_W/8-1:0] i_axi_wstrb,
    output logic                o_axi_bvalid,
    input  logic                i_axi_bready,
    output logic [         1:0] o_axi_bresp,
    input  logic                i_axi_arvalid,
    output logic                o_axi_arready,
    input  logic [  ADDR_W-1:0] i_axi_araddr,
    output logic                o_axi_rvalid,
    input  logic                i_axi_rready,
    output logic [  DATA_W-1:0] o_axi_rdata,
    output logic [         1:0] o_axi_rresp,

    // Register write
    output logic                o_wr_valid,
    output logic [  ADDR_W-1:0] o_wr_addr,
    output logic [  DATA_W-1:0] o_wr_data,
    output logic [DATA_W/8-1:0] o_wr_strb,
    input  logic                i_wr_ready,
    input  logic                i_wr_error,

    // Register read
    output logic              o_rd_valid,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  logic              i_rd_ready,
    input  logic [DATA_W-1:0] i_rd_data,
    input  logic              i_rd_error
);

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // WRITE ADDRESS AND DATA
  logic              aw_full_r;
  logic              aw_full_nxt;
  logic [ADDR_W-1:0] aw_addr_r;
  logic              awready_r;
  logic              w_full_r;
  logic              w_full_nxt;
  logic [DATA_W-1:0] w_data_r;
  logic [STRB_W-1:0] w_strb_r;
  logic              wready_r;
  logic              aw_take;
  logic              w_take;
  logic              wr_done;

  // WRITE RESPONSE
  logic              bvalid_r;
  logic [       1:0] bresp_r;

  // READ
  logic              ar_full_r;
  logic              ar_full_nxt;
  logic [ADDR_W-1:0] ar_addr_r;
  logic              arready_r;
  logic              ar_take;
  logic              rd_done;
  logic              rvalid_r;
  logic [DATA_W-1:0] rdata_r;
  logic [       1:0] rresp_r;

  assign aw_take = i_axi_awvalid && o_axi_awready;
  assign w_take = i_axi_wvalid && o_axi_wready;
  assign ar_take = i_axi_arvalid && o_axi_arready;

  assign o_wr_valid = aw_full_r && w_full_r && !bvalid_r;
  assign o_wr_addr = aw_addr_r;
  assign o_wr_data = w_data_r;
  assign o_wr_strb = w_strb_r;
  assign wr_done = o_wr_valid && i_wr_ready;

  assign o_rd_valid = ar_full_r && !rvalid_r;
  assign o_rd_addr = ar_addr_r;
  assign rd_done = o_rd_valid && i_rd_ready;

  // A holding register frees only after its access is done, so ready is
  // the registered inverse of the next fill state and is low in reset.
  always_comb begin
    aw_full_nxt = aw_full_r;
    w_full_nxt  = w_full_r;
    ar_full_nxt = ar_full_r;
    if (wr_done) begin
      aw_full_nxt = 1'b0;
      w_full_nxt  = 1'b0;
    end
    if (aw_take) begin
      aw_full_nxt = 1'b1;
    end
    if (w_take) begin
      w_full_nxt = 1'b1;
    end
    if (rd_done) begin
      ar_full_nxt = 1'b0;
    end
    if (ar_take) begin
      ar_full_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      ar_full_r <= 1'b0;
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      arready_r <= 1'b0;
    end else begin
      aw_full_r <= aw_full_nxt;
      w_full_r  <= w_full_nxt;
      ar_full_r <= ar_full_nxt;
      awready_r <= !aw_full_nxt;
      wready_r  <= !w_full_nxt;
      arready_r <= !ar_full_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_axi_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_axi_wdata;
      w_strb_r <= i_axi_wstrb;
    end
    if (ar_take) begin
      ar_addr_r <= i_axi_araddr;
    end
  end

  // RESPONSES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
      rresp_r  <= RESP_OKAY;
    end else begin
      if (wr_done) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (i_axi_bready) begin
        bvalid_r <= 1'b0;
      end

      if (rd_done) begin
        rvalid_r <= 1'b1;
        rdata_r  <= i_rd_error ? '0 : i_rd_data;
        rresp_r  <= i_rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (i_axi_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_axi_awready = awready_r;
  assign o_axi_wready  = wready_r;
  assign o_axi_bvalid  = bvalid_r;
  assign o_axi_bresp   = bresp_r;
  assign o_axi_arready = arready_r;
  assign o_axi_rvalid  = rvalid_r;
  assign o_axi_rdata   = rdata_r;
  assign o_axi_rresp   = rresp_r;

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

  // Transaction counts for the response checks
  logic [7:0] aw_count_r;
  logic [7:0] w_count_r;
  logic [7:0] b_count_r;
  logic [7:0] ar_count_r;
  logic [7:0] r_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      b_count_r  <= '0;
      ar_count_r <= '0;
      r_count_r  <= '0;
    end else begin
      aw_count_r <= aw_count_r + 8'(aw_take);
      w_count_r  <= w_count_r + 8'(w_take);
      b_count_r  <= b_count_r + 8'(bvalid_r && i_axi_bready);
      ar_count_r <= ar_count_r + 8'(ar_take);
      r_count_r  <= r_count_r + 8'(rvalid_r && i_axi_rready);
    end
  end

  // Master side
  a_aw_hold :
  assert property (@(posedge i_clk)
    i_axi_awvalid && !o_axi_awready |=> i_axi_awvalid && $stable(
      i_axi_awaddr
  ));
  a_w_hold :
  assert property (@(posedge i_clk)
    i_axi_wvalid && !o_axi_wready |=> i_axi_wvalid && $stable(
      i_axi_wdata
  ) && $stable(
      i_axi_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge i_clk)
    i_axi_arvalid && !o_axi_arready |=> i_axi_arvalid && $stable(
      i_axi_araddr
  ));

  // Slave side
  a_b_hold :
  assert property (@(posedge i_clk)
    o_axi_bvalid && !i_axi_bready |=> o_axi_bvalid && $stable(
      o_axi_bresp
  ));
  a_r_hold :
  assert property (@(posedge i_clk)
    o_axi_rvalid && !i_axi_rready |=> o_axi_rvalid && $stable(
      o_axi_rdata
  ) && $stable(
      o_axi_rresp
  ));

  // Every response has its request
  a_b_has_request :
  assert property (@(posedge i_clk)
    o_axi_bvalid |-> (aw_count_r != b_count_r) && (w_count_r != b_count_r));
  a_r_has_request :
  assert property (@(posedge i_clk)
    o_axi_rvalid |-> ar_count_r != r_count_r);
  a_write_in_flight :
  assert property (@(posedge i_clk)
    (8'(aw_count_r - b_count_r) <= 8'd2) && (8'(w_count_r - b_count_r) <= 8'd2));
  a_read_in_flight :
  assert property (@(posedge i_clk) 8'(ar_count_r - r_count_r) <= 8'd2);

  // A check of the reset itself, never disabled
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0)
    !i_rst_n |=> !o_axi_awready && !o_axi_wready && !o_axi_arready);
`endif

endmodule
