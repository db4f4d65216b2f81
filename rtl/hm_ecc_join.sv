// Merges two ECC event sources onto one event port.
module hm_ecc_join
  import hm_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  ecc_evt_t i_evt_a,
    input  ecc_evt_t i_evt_b,
    output ecc_evt_t o_evt
);

  logic     a_valid;
  logic     b_valid;
  logic     keep_b;
  ecc_evt_t out_nxt;
  ecc_evt_t out_r;
  ecc_evt_t hold_nxt;
  ecc_evt_t hold_r;
  logic     hold_valid_nxt;
  logic     hold_valid_r;
  logic     lost;

  assign a_valid = i_evt_a.corr | i_evt_a.uncorr;
  assign b_valid = i_evt_b.corr | i_evt_b.uncorr;

  // When the hold is full and both sources report, one event is lost.
  // The uncorrectable one is kept.
  assign keep_b  = b_valid && (!a_valid || (i_evt_b.uncorr && !i_evt_a.uncorr));

  // ARBITRATION
  always_comb begin
    out_nxt = '0;
    hold_nxt = hold_r;
    hold_valid_nxt = hold_valid_r;
    lost = 1'b0;
    if (hold_valid_r) begin
      out_nxt = hold_r;
      hold_valid_nxt = a_valid || b_valid;
      hold_nxt = keep_b ? i_evt_b : i_evt_a;
      lost = a_valid && b_valid;
    end else if (a_valid) begin
      out_nxt = i_evt_a;
      hold_valid_nxt = b_valid;
      hold_nxt = i_evt_b;
    end else if (b_valid) begin
      out_nxt = i_evt_b;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
      hold_valid_r <= 1'b0;
    end else begin
      out_r <= out_nxt;
      hold_valid_r <= hold_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= hold_nxt;
  end

  assign o_evt = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_source_a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_evt_a.corr && i_evt_a.uncorr));
  a_source_b_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_evt_b.corr && i_evt_b.uncorr));
  c_event_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lost);
`endif

endmodule
