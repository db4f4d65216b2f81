// Scrub check and write-back of one slot of a per-gate RAM row with a code per slot.
module hm_gate_slot_scrub
  import hm_pkg::*;
#(
    parameter  int unsigned GATES       = NUM_GATES,
    parameter  int unsigned SLOTS       = 8,
    parameter  int unsigned SLOT_W      = 32,
    parameter  int unsigned LAG         = 3,                                // read to capture
    parameter  table_e      TBL         = TBL_GATE_WIN,
    // Uncorrectable slots are rewritten with zero and reported here, or
    // left to the owner, who reports them
    parameter  bit          ZERO_UNCORR = 1'b0,
    localparam int unsigned GATE_IDX_W  = (GATES > 1) ? $clog2(GATES) : 1,
    localparam int unsigned SLOT_IDX_W  = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Row of a scrub read, decoded and registered
    input logic                  i_check,
    input logic [GATE_IDX_W-1:0] i_gate,
    input logic [SLOT_IDX_W-1:0] i_slot,
    input logic [    SLOT_W-1:0] i_data  [SLOTS],
    input logic [     SLOTS-1:0] i_corr,
    input logic [     SLOTS-1:0] i_uncorr,

    // Write port of the owner
    input logic                  i_port_busy,
    input logic                  i_owner_write,
    input logic                  i_owner_row,    // the write covers every slot of the gate
    input logic [GATE_IDX_W-1:0] i_owner_gate,
    input logic [SLOT_IDX_W-1:0] i_owner_slot,

    // Corrected slot
    output logic                  o_we,
    output logic [GATE_IDX_W-1:0] o_gate,
    output logic [SLOT_IDX_W-1:0] o_slot,
    output logic [    SLOT_W-1:0] o_data,

    output ecc_rep_t o_ecc
);

  localparam int unsigned ADDR_W = GATE_IDX_W + SLOT_IDX_W;

  // SLOT SELECT
  // The slot index may have spare codes above SLOTS - 1, which read zero.
  logic [ SLOTS-1:0] slot_hot;
  logic              slot_corr;
  logic              slot_uncorr;
  logic [SLOT_W-1:0] slot_data;
  logic              corr;
  logic              uncorr;
  logic [SLOT_W-1:0] data;

  always_comb begin
    slot_data = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_hot[s] = i_slot == SLOT_IDX_W'(s);
      slot_data   = slot_data | (i_data[s] & {SLOT_W{slot_hot[s]}});
    end
  end

  assign slot_corr = |(i_corr & slot_hot);
  assign slot_uncorr = |(i_uncorr & slot_hot);
  assign corr = i_check && slot_corr && !slot_uncorr;
  assign uncorr = i_check && slot_uncorr && ZERO_UNCORR;
  assign data = uncorr ? '0 : slot_data;

  // ROW WRITES SINCE THE READ
  // A write of the whole row refuses the capture of any slot of its gate
  // read before it. The hold compares single slots only.
  logic                  row_seen_r[1:LAG-1];
  logic [GATE_IDX_W-1:0] row_gate_r[1:LAG-1];
  logic                  row_stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s < LAG; s++) begin
        row_seen_r[s] <= 1'b0;
      end
    end else begin
      row_seen_r[1] <= i_owner_write && i_owner_row;
      for (int s = 2; s < LAG; s++) begin
        row_seen_r[s] <= row_seen_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row_gate_r[1] <= i_owner_gate;
    for (int s = 2; s < LAG; s++) begin
      row_gate_r[s] <= row_gate_r[s-1];
    end
  end

  always_comb begin
    row_stale = i_owner_write && i_owner_row && (i_owner_gate == i_gate);
    for (int s = 1; s < LAG; s++) begin
      row_stale |= row_seen_r[s] && (row_gate_r[s] == i_gate);
    end
  end

  // HOLD
  // The owner's writes since the read refuse the capture, and its later
  // writes to the held slot drop it, so the owner's value always wins. A
  // row write is shown to the hold as a write of the held slot.
  logic [    ADDR_W-1:0] held_addr;
  logic                  drain;
  logic [SLOT_IDX_W-1:0] owner_slot;

  assign owner_slot = i_owner_row ? held_addr[SLOT_IDX_W-1:0] : i_owner_slot;

  hm_scrub_hold #(
      .ADDR_W(ADDR_W),
      .DATA_W(SLOT_W),
      .LAG   (LAG)
  ) u_hold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture     ((corr || uncorr) && !row_stale),
      .i_capture_addr({i_gate, i_slot}),
      .i_capture_data(data),
      .i_write       (i_owner_write),
      .i_write_addr  ({i_owner_gate, owner_slot}),
      .i_port_free   (!i_port_busy),
      .o_drain       (drain),
      .o_addr        (held_addr),
      .o_data        (o_data)
  );

  assign o_we   = drain;
  assign o_gate = held_addr[ADDR_W-1:SLOT_IDX_W];
  assign o_slot = held_addr[SLOT_IDX_W-1:0];

  // REPORT
  ecc_evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= '0;
      if (corr || uncorr) begin
        evt_r.corr <= corr;
        evt_r.uncorr <= uncorr;
        evt_r.tbl <= TBL;
        evt_r.index <= INDEX_W'(i_gate);
      end
    end
  end

  assign o_ecc = ecc_rep_of(evt_r);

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

  a_write_when_free :
  assert property (@(posedge i_clk) o_we |-> !i_port_busy);
  a_owner_busy :
  assert property (@(posedge i_clk) i_owner_write |-> i_port_busy);
  a_check_gate_range :
  assert property (@(posedge i_clk) i_check |-> (32'(i_gate) < GATES));
  a_write_gate_range :
  assert property (@(posedge i_clk) o_we |-> (32'(o_gate) < GATES));
  a_one_kind :
  assert property (@(posedge i_clk) !(corr && uncorr));
  // No slot of a gate is written back in the LAG cycles after a write of
  // its whole row: those captures were read before it
  logic                  row_write_r     [1:LAG];
  logic [GATE_IDX_W-1:0] row_write_gate_r[1:LAG];
  logic                  row_recent;

  always_ff @(posedge i_clk) begin
    row_write_r[1] <= i_rst_n && i_owner_write && i_owner_row;
    row_write_gate_r[1] <= i_owner_gate;
    for (int s = 2; s <= LAG; s++) begin
      row_write_r[s] <= row_write_r[s-1];
      row_write_gate_r[s] <= row_write_gate_r[s-1];
    end
  end

  always_comb begin
    row_recent = 1'b0;
    for (int s = 1; s <= LAG; s++) begin
      row_recent |= row_write_r[s] && (row_write_gate_r[s] == o_gate);
    end
  end

  a_no_write_back_after_row :
  assert property (@(posedge i_clk) o_we |-> !row_recent);
`endif

endmodule
