// Handle select over the way matches and the CAM, with the multi-hit check.
module hm_sid_select
  import hm_pkg::*;
#(
    parameter  int unsigned ROWS  = SID_DEPTH,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned WAY_W = $clog2(SID_WAYS),
    localparam int unsigned CAM_W = $clog2(SID_CAM_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SID_WAYS-1:0] i_narrow,
    input logic [SID_WAYS/2-1:0] i_pair,
    input sid_way_row_t i_row[SID_WAYS],
    input logic [SID_WAYS-1:0][ROW_W-1:0] i_addr,  // one stage after the rows
    input logic i_cam_hit,
    input logic [CAM_W-1:0] i_cam_index,
    input logic [HANDLE_W-1:0] i_cam_handle,
    input logic [HANDLE_W-1:0] i_cam_ones,
    input logic [HANDLE_W-1:0] i_cam_zeros,
    output logic o_hit,
    output logic o_multi,
    output logic o_in_cam,
    output logic [WAY_W+ROW_W-1:0] o_loc,
    output logic [HANDLE_W-1:0] o_handle
);

  localparam int unsigned NUM_CAND = 3 * SID_WAYS / 2;  // way candidates: pair, even way, odd way
  localparam logic [SID_WAYS-1:0] ODD_WAYS = {(SID_WAYS / 2) {2'b10}};

  logic [   SID_WAYS-1:0] narrow_r;
  logic [ SID_WAYS/2-1:0] pair_r;
  logic [   HANDLE_W-1:0] way_handle_r[SID_WAYS];

  logic [   NUM_CAND-1:0] cand_hit;
  logic [   HANDLE_W-1:0] cand_handle [NUM_CAND];
  logic [      WAY_W-1:0] cand_way    [NUM_CAND];
  logic [   HANDLE_W-1:0] any_one;
  logic [   HANDLE_W-1:0] any_zero;
  logic                   sel_hit;
  logic                   sel_multi;
  logic                   sel_in_cam;
  logic [WAY_W+ROW_W-1:0] sel_loc;
  logic [   HANDLE_W-1:0] sel_handle;

  logic                   hit_r;
  logic                   multi_r;
  logic                   in_cam_r;
  logic [WAY_W+ROW_W-1:0] loc_r;
  logic [   HANDLE_W-1:0] handle_r;

  // MATCH REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      narrow_r <= '0;
      pair_r   <= '0;
    end else begin
      narrow_r <= i_narrow;
      pair_r   <= i_pair;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < SID_WAYS; w++) begin
      way_handle_r[w] <= i_row[w].handle;
    end
  end

  // CANDIDATES
  // Order: pair 0/1, way 0, way 1, pair 2/3, way 2, way 3, CAM.
  always_comb begin
    for (int p = 0; p < SID_WAYS / 2; p++) begin
      cand_hit[3*p] = pair_r[p];
      cand_handle[3*p] = way_handle_r[2*p];
      cand_way[3*p] = WAY_W'(2 * p);
      cand_hit[3*p+1] = narrow_r[2*p];
      cand_handle[3*p+1] = way_handle_r[2*p];
      cand_way[3*p+1] = WAY_W'(2 * p);
      cand_hit[3*p+2] = narrow_r[2*p+1];
      cand_handle[3*p+2] = way_handle_r[2*p+1];
      cand_way[3*p+2] = WAY_W'(2 * p + 1);
    end
  end

  // MULTI-HIT
  // Two matches differ when some handle bit is one in one and zero in the other
  always_comb begin
    any_one  = i_cam_ones;
    any_zero = i_cam_zeros;
    for (int c = 0; c < NUM_CAND; c++) begin
      any_one |= cand_hit[c] ? cand_handle[c] : '0;
      any_zero |= cand_hit[c] ? ~cand_handle[c] : '0;
    end
    sel_multi = |(any_one & any_zero);
  end

  // FIRST MATCH
  always_comb begin
    sel_hit = i_cam_hit;
    sel_in_cam = i_cam_hit;
    sel_handle = i_cam_handle;
    sel_loc = (WAY_W + ROW_W)'(i_cam_index);
    for (int c = NUM_CAND - 1; c >= 0; c--) begin
      if (cand_hit[c]) begin
        sel_hit = 1'b1;
        sel_in_cam = 1'b0;
        sel_handle = cand_handle[c];
        sel_loc = {cand_way[c], i_addr[cand_way[c]]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r   <= 1'b0;
      multi_r <= 1'b0;
    end else begin
      hit_r   <= sel_hit;
      multi_r <= sel_multi;
    end
  end

  always_ff @(posedge i_clk) begin
    in_cam_r <= sel_in_cam;
    loc_r <= sel_loc;
    handle_r <= sel_handle;
  end

  assign o_hit    = hit_r;
  assign o_multi  = multi_r;
  assign o_in_cam = in_cam_r;
  assign o_loc    = loc_r;
  assign o_handle = handle_r;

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

  // A pair reports its even way, so an odd way comes only from a narrow match
  a_odd_way_narrow :
  assert property (@(posedge i_clk)
    (sel_hit && !sel_in_cam && sel_loc[ROW_W]) |-> ((narrow_r & ODD_WAYS) != '0));
  a_cam_last :
  assert property (@(posedge i_clk)
    sel_in_cam |-> (i_cam_hit && (cand_hit == '0)));
  a_multi_needs_two :
  assert property (@(posedge i_clk) sel_multi |-> (($countones(
      cand_hit
  ) + 32'(i_cam_hit) >= 2) || ((i_cam_ones & i_cam_zeros) != '0)));
  a_hit_when_any :
  assert property (@(posedge i_clk)
    sel_hit == ((cand_hit != '0) || i_cam_hit));
`endif

endmodule
