// Formal wrapper of stream identification: where the row enables of a lookup can be read.
`include "fv_common.svh"

module fv_hm_sid_row_ok
  import hm_pkg::*;
#(
    parameter int unsigned ROWS      = 4,
    parameter int unsigned HANDLES   = 16,
    parameter int unsigned INIT_ROWS = 5
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input op_kind_e  i_key_kind,
    input desc_t     i_key_desc,
    input op_t       i_op,
    input port_cfg_t i_port_cfg[NUM_PORTS],
    input cmd_t      i_cmd
);

  localparam int unsigned S_ECC = ST_OP + 3;
  localparam int unsigned S_SEL = S_ECC + 2;

  // DUT SIGNALS
  logic                    init_busy;
  logic                    init_done;
  logic     [ INDEX_W-1:0] init_idx;
  op_t                     op;
  op_t                     op_out;
  sid_res_t                sid;
  cmd_rsp_t                rsp;
  ecc_evt_t                ecc;
  logic                    evt_multi_hit;

  // ROW ENABLES
  logic     [SID_WAYS-1:0] row_and;
  logic     [SID_WAYS-1:0] row_or;
  logic                    differ;
  logic                    differ_r      [S_ECC+1:S_SEL];
  logic                    masked;

  hm_init #(
      .ROWS(INIT_ROWS)
  ) u_init (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_busy (init_busy),
      .o_idx  (init_idx),
      .o_done (init_done)
  );

  // No op during initialization, as the arbiter holds them
  always_comb begin
    op = i_op;
    op.valid = i_op.valid && !init_busy;
  end

  hm_sid #(
      .ROWS   (ROWS),
      .HANDLES(HANDLES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_busy    (init_busy),
      .i_init_idx     (init_idx),
      .i_key_kind     (i_key_kind),
      .i_key_desc     (i_key_desc),
      .i_op           (op),
      .i_port_cfg     (i_port_cfg),
      .i_cmd          (i_cmd),
      .o_op           (op_out),
      .o_sid          (sid),
      .o_rsp          (rsp),
      .o_ecc          (ecc),
      .o_evt_multi_hit(evt_multi_hit)
  );

  // The match takes the rows read only for a lookup. An OR in place of the
  // AND would differ where an op reads rows without a lookup, and the match
  // results of that op, two stages on, must then go unread.
  assign row_and = u_dut.read_r[S_ECC] & {SID_WAYS{u_dut.look_r[S_ECC]}};
  assign row_or  = u_dut.read_r[S_ECC] | {SID_WAYS{u_dut.look_r[S_ECC]}};
  assign differ  = (row_and != row_or);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_ECC + 1; s <= S_SEL; s++) begin
        differ_r[s] <= 1'b0;
      end
    end else begin
      differ_r[S_ECC+1] <= differ;
      for (int s = S_ECC + 2; s <= S_SEL; s++) begin
        differ_r[s] <= differ_r[s-1];
      end
    end
  end

  // The selected match is read for a descriptor result or a host lookup only
  assign masked = !u_dut.desc_r[S_SEL] && !(u_dut.u_host.host_r[S_SEL] && u_dut.u_host.host_look_r[S_SEL]);

`ifdef FORMAL
  // RESET AT START
  `FV_RESET_AT_START(i_rst_n)

  // PROPERTIES
  always_comb begin
    if (i_rst_n && !first_r) begin
      f_lookup_reads_all : assert (!u_dut.look_r[S_ECC] || u_dut.read_r[S_ECC] == '1);
      f_match_unread : assert (!differ_r[S_SEL] || masked);
    end
  end

  // COVERS
  always_comb begin
    if (i_rst_n && !first_r) begin
      c_differ : cover (differ_r[S_SEL]);
      c_lookup_read : cover (u_dut.look_r[S_ECC] && u_dut.desc_r[S_ECC]);
    end
  end
`else
  // CONCURRENT FORM
  a_lookup_reads_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.look_r[S_ECC] |-> u_dut.read_r[S_ECC] == '1);
  a_match_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) differ |-> ##2 masked);
`endif

endmodule
