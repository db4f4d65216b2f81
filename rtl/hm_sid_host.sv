// Host commands on the SID tables: decode, row capture and response.
module hm_sid_host
  import hm_pkg::*;
#(
    parameter  int unsigned ROWS        = SID_DEPTH,
    parameter  int unsigned S_READ      = ST_OP,                  // op decode, RAM access
    parameter  int unsigned S_ECC       = S_READ + 3,             // decoded rows
    parameter  int unsigned S_SEL       = S_READ + 5,             // selected handle
    localparam int unsigned ROW_W       = $clog2(ROWS),
    localparam int unsigned WAY_W       = $clog2(SID_WAYS),
    localparam int unsigned CAM_W       = $clog2(SID_CAM_DEPTH),
    localparam int unsigned ROW_BITS    = $bits(sid_way_row_t),
    localparam int unsigned CAM_BITS    = $bits(sid_cam_row_t),
    localparam int unsigned LOOKUP_BITS = $bits(sid_lookup_t)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_host_op,              // host op in the RAM stage
    input  cmd_t                           i_cmd,
    output logic                           o_op_host,
    output logic                           o_way_read,
    output logic                           o_way_write,
    output logic                           o_lookup,
    output logic                           o_cam_write,
    output logic         [      WAY_W-1:0] o_way,
    output logic         [      CAM_W-1:0] o_cam_entry,            // entry of a CAM read, held
    input  sid_way_row_t                   i_row      [SID_WAYS],
    input  logic                           i_hit,
    input  logic                           i_multi,
    input  logic                           i_in_cam,
    input  logic         [WAY_W+ROW_W-1:0] i_loc,
    input  logic         [   HANDLE_W-1:0] i_handle,
    input  sid_cam_row_t                   i_cam_row,
    output cmd_rsp_t                       o_rsp
);

  logic                     cmd_way;
  logic                     cmd_cam;
  logic                     cam_read;
  cmd_err_e                 host_err;

  logic                     host_r                               [S_READ+1:S_SEL];
  logic                     way_read_r                           [S_READ+1:S_SEL];
  logic                     host_look_r                          [S_READ+1:S_SEL];
  logic                     cam_read_r                           [S_READ+1:S_SEL];
  cmd_err_e                 host_err_r                           [S_READ+1:S_SEL];
  logic         [WAY_W-1:0] cmd_way_r;  // way of a host row read
  logic         [CAM_W-1:0] cmd_entry_r;
  sid_way_row_t             host_row_r;

  sid_lookup_t              lookup_res;
  cmd_rsp_t                 rsp_nxt;

  // DECODE
  // The command bus is held from issue to response, so it is read here
  // directly and only the decode travels with the op.
  assign cmd_way = (i_cmd.tbl == TBL_SID_WAY);
  assign cmd_cam = (i_cmd.tbl == TBL_SID_CAM);
  assign o_op_host = i_host_op && (cmd_way || cmd_cam);
  assign o_way_read = o_op_host && cmd_way && (i_cmd.op == CMD_READ);
  assign o_way_write = o_op_host && cmd_way && (i_cmd.op == CMD_WRITE);
  assign o_lookup = o_op_host && cmd_way && (i_cmd.op == CMD_LOOKUP);
  assign cam_read = o_op_host && cmd_cam && (i_cmd.op == CMD_READ);
  assign o_cam_write = o_op_host && cmd_cam && (i_cmd.op == CMD_WRITE);
  assign o_way = i_cmd.index[ROW_W+:WAY_W];
  assign host_err = (o_way_read || o_way_write || o_lookup || cam_read || o_cam_write)
    ? CERR_NONE : CERR_OP;

  // COMMAND PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_READ + 1; s <= S_SEL; s++) begin
        host_r[s] <= 1'b0;
        way_read_r[s] <= 1'b0;
        host_look_r[s] <= 1'b0;
        cam_read_r[s] <= 1'b0;
      end
    end else begin
      host_r[S_READ+1] <= o_op_host;
      way_read_r[S_READ+1] <= o_way_read;
      host_look_r[S_READ+1] <= o_lookup;
      cam_read_r[S_READ+1] <= cam_read;
      for (int s = S_READ + 2; s <= S_SEL; s++) begin
        host_r[s] <= host_r[s-1];
        way_read_r[s] <= way_read_r[s-1];
        host_look_r[s] <= host_look_r[s-1];
        cam_read_r[s] <= cam_read_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    host_err_r[S_READ+1] <= host_err;
    for (int s = S_READ + 2; s <= S_SEL; s++) begin
      host_err_r[s] <= host_err_r[s-1];
    end
    if (o_op_host) begin
      cmd_way_r   <= o_way;
      cmd_entry_r <= i_cmd.index[CAM_W-1:0];
    end
    if (way_read_r[S_ECC]) begin
      host_row_r <= i_row[cmd_way_r];
    end
  end

  assign o_cam_entry = cmd_entry_r;

  // RESPONSE
  always_comb begin
    lookup_res = '0;
    lookup_res.hit = i_hit;
    lookup_res.multi_hit = i_multi;
    lookup_res.in_cam = i_hit && i_in_cam;
    lookup_res.location = i_hit ? $bits(lookup_res.location)'(i_loc) : '0;
    lookup_res.handle = i_hit ? i_handle : '0;
  end

  always_comb begin
    rsp_nxt = '0;
    if (host_r[S_SEL]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = host_err_r[S_SEL];
      if (host_look_r[S_SEL]) begin
        rsp_nxt.rdata[LOOKUP_BITS-1:0] = lookup_res;
      end else if (cam_read_r[S_SEL]) begin
        rsp_nxt.rdata[CAM_BITS-1:0] = i_cam_row;
      end else if (way_read_r[S_SEL]) begin
        rsp_nxt.rdata[ROW_BITS-1:0] = host_row_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp <= '0;
    end else begin
      o_rsp <= rsp_nxt;
    end
  end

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
    assert (S_READ < S_ECC && S_ECC < S_SEL)
    else $error("hm_sid_host: stage order");
    assert (WAY_W + ROW_W <= $bits(lookup_res.location))
    else $error("hm_sid_host: ROWS too large for the lookup location");
  end

  logic outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 1'b0;
    end else if (o_op_host) begin
      outstanding_r <= 1'b1;
    end else if (o_rsp.valid) begin
      outstanding_r <= 1'b0;
    end
  end

  a_one_cmd_in_flight :
  assert property (@(posedge i_clk) o_op_host |-> !outstanding_r);
  a_rsp_follows_cmd :
  assert property (@(posedge i_clk) o_rsp.valid |-> outstanding_r);
  a_rsp_latency :
  assert property (@(posedge i_clk)
    o_op_host |-> ##(S_SEL + 1 - S_READ) o_rsp.valid);
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
  a_cmd_stable :
  assert property (@(posedge i_clk)
    (outstanding_r && !o_rsp.valid) |-> $stable(
      i_cmd
  ));
  a_one_decode :
  assert property (@(posedge i_clk) $onehot0(
      {o_way_read, o_way_write, o_lookup, cam_read, o_cam_write}
  ));
  a_refused_changes_nothing :
  assert property (@(posedge i_clk)
    (host_err != CERR_NONE) |-> !(o_way_write || o_cam_write));
`endif

endmodule
