// Overflow CAM of stream identification: whole-key entries in flops.
module hm_sid_cam
  import hm_pkg::*;
#(
    parameter  int unsigned DEPTH = SID_CAM_DEPTH,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write, in the same stage as the compare; clear empties every entry
    input logic                     i_clear,
    input logic                     i_we,
    input logic         [IDX_W-1:0] i_waddr,
    input sid_cam_row_t             i_wdata,

    // Compare
    input logic              i_lookup,
    input logic [ KEY_W-1:0] i_key,
    input logic [PORT_W-1:0] i_port,

    // Summary, two cycles after the compare
    output logic                o_hit,
    output logic [   IDX_W-1:0] o_index,
    output logic [HANDLE_W-1:0] o_handle,
    output logic [HANDLE_W-1:0] o_ones,    // OR of the matching handles
    output logic [HANDLE_W-1:0] o_zeros,   // OR of their complements

    // Host read
    input  logic         [IDX_W-1:0] i_raddr,
    output sid_cam_row_t             o_rdata
);

  // ENTRIES
  // Packed, so that synthesis keeps them as flops and not as a memory
  logic [    DEPTH-1:0]                valid_r;
  logic [    DEPTH-1:0][NUM_PORTS-1:0] port_mask_r;
  logic [    DEPTH-1:0][ HANDLE_W-1:0] handle_r;
  logic [    DEPTH-1:0][    KEY_W-1:0] key_r;

  logic [NUM_PORTS-1:0]                port_sel;
  logic [    DEPTH-1:0]                match;
  logic [    DEPTH-1:0]                match_r;
  logic [    DEPTH-1:0]                first;
  logic                                hit_nxt;
  logic [    IDX_W-1:0]                index_nxt;
  logic [ HANDLE_W-1:0]                handle_nxt;
  logic [ HANDLE_W-1:0]                ones_nxt;
  logic [ HANDLE_W-1:0]                zeros_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_clear) begin
      valid_r <= '0;
    end else if (i_we) begin
      valid_r[i_waddr] <= i_wdata.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int e = 0; e < DEPTH; e++) begin
        port_mask_r[e] <= '0;
        handle_r[e] <= '0;
        key_r[e] <= '0;
      end
    end else if (i_we) begin
      port_mask_r[i_waddr] <= i_wdata.port_mask;
      handle_r[i_waddr] <= i_wdata.handle;
      key_r[i_waddr] <= i_wdata.key;
    end
  end

  // COMPARE
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_sel[p] = (i_port == PORT_W'(p));
    end
  end

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      match[e] = i_lookup && valid_r[e] && (key_r[e] == i_key) && |(port_mask_r[e] & port_sel);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      match_r <= match;
    end
  end

  // SUMMARY
  // The handles are read one cycle after the compare. A write lands at the
  // end of the cycle of its own compare stage, so no write can fall between
  // a lookup's compare and its handle read.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      first[e] = match_r[e] && !(|(match_r & ((DEPTH'(1) << e) - DEPTH'(1))));
    end
  end

  always_comb begin
    hit_nxt = |match_r;
    index_nxt = '0;
    handle_nxt = '0;
    ones_nxt = '0;
    zeros_nxt = '0;
    for (int e = 0; e < DEPTH; e++) begin
      index_nxt |= first[e] ? IDX_W'(e) : '0;
      handle_nxt |= first[e] ? handle_r[e] : '0;
      ones_nxt |= match_r[e] ? handle_r[e] : '0;
      zeros_nxt |= match_r[e] ? ~handle_r[e] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hit <= 1'b0;
    end else begin
      o_hit <= hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_index  <= index_nxt;
    o_handle <= handle_nxt;
    o_ones   <= ones_nxt;
    o_zeros  <= zeros_nxt;
  end

  // HOST READ
  assign o_rdata = '{
          valid: valid_r[i_raddr],
          port_mask: port_mask_r[i_raddr],
          handle: handle_r[i_raddr],
          key: key_r[i_raddr]
      };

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

  initial begin
    assert (DEPTH == (1 << IDX_W))
    else $error("hm_sid_cam: DEPTH must be a power of two");
  end
  a_first_onehot :
  assert property (@(posedge i_clk) $onehot0(
      first
  ) && ((first != '0) == (match_r != '0)));
  a_first_lowest :
  assert property (@(posedge i_clk)
    hit_nxt |-> match_r[index_nxt] && ((match_r & ((DEPTH'(1) << index_nxt) - DEPTH'(1))) == '0));
`endif

endmodule
