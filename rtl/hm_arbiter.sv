// Slot calendar arbiter that grants one requester per cycle.
module hm_arbiter
  import hm_pkg::*;
#(
    parameter int unsigned REQS = NUM_REQ,
    parameter int unsigned SLOTS = CAL_SLOTS,
    parameter logic [SLOTS-1:0][7:0] CALENDAR = {
      {8'd11, 8'd14, 8'd10, 8'd3, 8'd2, 8'd1, 8'd0},  // slots 31 to 25
      {8'd9, 8'd13, 8'd3, 8'd2, 8'd1, 8'd0},  // slots 24 to 19
      {8'd8, 8'd12, 8'd7, 8'd3, 8'd2, 8'd1, 8'd0},  // slots 18 to 12
      {8'd6, 8'd5, 8'd3, 8'd2, 8'd1, 8'd0},  // slots 11 to 6
      {8'd4, 8'd12, 8'd3, 8'd2, 8'd1, 8'd0}  // slots 5 to 0
    },
    localparam int unsigned REQ_W = $clog2(REQS),
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_en,
    input  logic [ REQS-1:0] i_req,
    output logic [ REQS-1:0] o_gnt,
    output logic             o_gnt_valid,
    output logic [REQ_W-1:0] o_gnt_idx
);

  logic [SLOT_W-1:0] slot_r;
  logic [ REQ_W-1:0] rr_ptr_r;
  logic [ REQ_W-1:0] owner;
  logic [  REQS-1:0] req;
  logic              owner_req;
  logic              spare_found;
  logic [ REQ_W-1:0] spare_idx;

  // SLOT OWNER
  assign req   = i_en ? i_req : '0;
  assign owner = REQ_W'(CALENDAR[slot_r]);

  always_comb begin
    owner_req = 1'b0;
    for (int r = 0; r < REQS; r++) begin
      owner_req = owner_req | (req[r] && (owner == REQ_W'(r)));
    end
  end

  // SPARE SLOT
  // First requester at or after the round-robin pointer
  always_comb begin
    logic [2*REQS-1:0] req_dbl;
    logic [2*REQS-1:0] at_or_after;
    req_dbl = {req, req};
    at_or_after = '0;
    for (int i = 0; i < 2 * REQS; i++) begin
      at_or_after[i] = (i >= 32'(rr_ptr_r));
    end
    req_dbl = req_dbl & at_or_after;
    spare_found = 1'b0;
    spare_idx = '0;
    for (int i = 2 * REQS - 1; i >= 0; i--) begin
      if (req_dbl[i]) begin
        spare_found = 1'b1;
        spare_idx   = REQ_W'((i >= REQS) ? i - REQS : i);
      end
    end
  end

  // GRANT
  always_comb begin
    o_gnt = '0;
    o_gnt_valid = 1'b0;
    o_gnt_idx = '0;
    if (owner_req) begin
      o_gnt_valid = 1'b1;
      o_gnt_idx   = owner;
    end else if (spare_found) begin
      o_gnt_valid = 1'b1;
      o_gnt_idx   = spare_idx;
    end
    for (int r = 0; r < REQS; r++) begin
      o_gnt[r] = o_gnt_valid && (o_gnt_idx == REQ_W'(r));
    end
  end

  // SLOT AND POINTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r   <= '0;
      rr_ptr_r <= '0;
    end else begin
      slot_r <= (32'(slot_r) == SLOTS - 1) ? '0 : slot_r + 1'b1;
      if (!owner_req && spare_found) begin
        rr_ptr_r <= (32'(spare_idx) == REQS - 1) ? '0 : spare_idx + 1'b1;
      end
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
    for (int s = 0; s < SLOTS; s++) begin
      assert (32'(CALENDAR[s]) < REQS)
      else $error("hm_arbiter: calendar slot %0d names no requester", s);
    end
  end
  a_one_grant :
  assert property (@(posedge i_clk) $onehot0(o_gnt));
  a_grant_requested :
  assert property (@(posedge i_clk) (o_gnt & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge i_clk) (req != '0) |-> o_gnt_valid);
  a_owner_served :
  assert property (@(posedge i_clk) owner_req |-> (o_gnt_idx == owner));
  a_ptr_range :
  assert property (@(posedge i_clk) 32'(rr_ptr_r) < REQS);
`endif

endmodule
