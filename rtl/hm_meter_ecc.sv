// Meter ECC handling: error injection, error reports, lost rows and scrub fixes.
module hm_meter_ecc
  import hm_pkg::*;
  import hm_meter_pkg::*;
#(
    parameter int unsigned ADDR_W  = 10,
    parameter int unsigned GROUP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read stage
    input logic       i_host,        // command on a meter table
    input logic       i_host_write,  // accepted commit or clear
    input logic [1:0] i_inject,

    // Decode stage, rows after the merge
    input logic [ADDR_W-1:0] i_dec_meter,
    input logic              i_dec_cfg_op,
    input logic              i_dec_hit,        // the op one stage ahead is on this meter
    input logic              i_dec_st_corr,
    input logic              i_dec_st_uncorr,
    input logic              i_dec_cfg_corr,
    input logic              i_dec_cfg_uncorr,

    // Time stage
    input logic [ADDR_W-1:0] i_meter,
    input logic              i_st_op,
    input logic              i_scrub,

    // Time stage, the four member rows of a group after forwarding
    input logic                 i_grp_count,  // op reports the group rows instead of its own
    input logic [  GROUP_W-1:0] i_grp_group,
    input logic [ENV_RANKS-1:0] i_grp_corr,
    input logic [ENV_RANKS-1:0] i_grp_uncorr,

    output logic     [        1:0] o_inject,
    output logic     [S_WB:S_TIME] o_inj,      // op writes its rows with flipped code bits
    output logic                   o_hit,      // time stage
    output logic                   o_cfg_bad,  // time stage, configuration unusable
    output logic     [S_WB:S_TIME] o_reinit,   // state row lost, buckets restart empty
    output logic     [ S_WB:S_PRE] o_hold,     // buckets kept unchanged
    output logic                   o_fix_cfg,  // time stage, corrected configuration row
    output ecc_rep_t               o_ecc
);

  // INJECTION
  logic [1:0] inject_r;
  logic       inj_r    [S_RD+1:S_WB];  // writes the state row with flipped code bits

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_r <= '0;
    end else if (i_host) begin
      inject_r <= i_inject;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_RD + 1; s <= S_WB; s++) begin
        inj_r[s] <= 1'b0;
      end
    end else begin
      inj_r[S_RD+1] <= i_host_write && (i_inject != 2'b00);
      for (int s = S_RD + 2; s <= S_WB; s++) begin
        inj_r[s] <= inj_r[s-1];
      end
    end
  end

  always_comb begin
    for (int s = S_TIME; s <= S_WB; s++) begin
      o_inj[s] = inj_r[s];
    end
  end

  assign o_inject = inject_r;

  // TIME STAGE REGISTERS
  logic     hit_r;
  logic     st_corr_r;
  logic     st_uncorr_r;
  logic     cfg_bad_r;
  ecc_evt_t cfg_evt_r;
  ecc_evt_t cfg_evt_nxt;

  always_comb begin
    cfg_evt_nxt = '0;
    if (i_dec_cfg_op) begin
      cfg_evt_nxt.corr = i_dec_cfg_corr;
      cfg_evt_nxt.uncorr = i_dec_cfg_uncorr;
      cfg_evt_nxt.tbl = TBL_METER_CFG;
      cfg_evt_nxt.index = INDEX_W'(i_dec_meter);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
      cfg_bad_r <= 1'b0;
      cfg_evt_r <= '0;
    end else begin
      hit_r <= i_dec_hit;
      cfg_bad_r <= i_dec_cfg_op && i_dec_cfg_uncorr;
      cfg_evt_r <= cfg_evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    st_corr_r   <= i_dec_st_corr;
    st_uncorr_r <= i_dec_st_uncorr;
  end

  assign o_hit = hit_r;
  assign o_cfg_bad = cfg_bad_r;

  // STATE ROW
  logic     src_corr;
  logic     src_uncorr;
  logic     reinit;
  ecc_evt_t st_evt_r;
  ecc_evt_t st_evt_nxt;

  // The row this op reads is the one its youngest older op writes
  assign src_corr = hit_r ? (inj_r[S_MUL] && (^inject_r)) : st_corr_r;
  assign src_uncorr = hit_r ? (inj_r[S_MUL] && (&inject_r)) : st_uncorr_r;
  assign reinit = i_st_op && src_uncorr;

  always_comb begin
    st_evt_nxt = '0;
    if (i_st_op) begin
      st_evt_nxt.corr = src_corr;
      st_evt_nxt.uncorr = src_uncorr;
      st_evt_nxt.tbl = TBL_METER_ST;
      st_evt_nxt.index = INDEX_W'(i_meter);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_evt_r <= '0;
    end else begin
      st_evt_r <= st_evt_nxt;
    end
  end

  // CONFIGURATION ROWS
  // The own row is one of the group rows, so an op that reports the group
  // counts it once. The log takes the lowest row of the worse kind.
  ecc_rep_t cfg_rep_nxt;
  ecc_rep_t cfg_rep_r;

  always_comb begin
    cfg_rep_nxt = ecc_rep_of(cfg_evt_r);
    if (i_grp_count) begin
      cfg_rep_nxt = '0;
      for (int k = ENV_RANKS - 1; k >= 0; k--) begin
        cfg_rep_nxt.corr   = cfg_rep_nxt.corr + ECC_COUNT_W'(i_grp_corr[k]);
        cfg_rep_nxt.uncorr = cfg_rep_nxt.uncorr + ECC_COUNT_W'(i_grp_uncorr[k]);
        if (i_grp_corr[k] && !(|i_grp_uncorr)) begin
          cfg_rep_nxt.last.corr  = 1'b1;
          cfg_rep_nxt.last.index = INDEX_W'(ENV_RANKS * 32'(i_grp_group) + k);
        end
        if (i_grp_uncorr[k]) begin
          cfg_rep_nxt.last.uncorr = 1'b1;
          cfg_rep_nxt.last.index  = INDEX_W'(ENV_RANKS * 32'(i_grp_group) + k);
        end
      end
      if ((i_grp_corr | i_grp_uncorr) != '0) begin
        cfg_rep_nxt.last.tbl = TBL_METER_CFG;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_rep_r <= '0;
    end else begin
      cfg_rep_r <= cfg_rep_nxt;
    end
  end

  // Every row of one op is reported in the same cycle, stage S_MUL + 1
  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(st_evt_r)),
      .i_evt_b(cfg_rep_r),
      .o_evt  (o_ecc)
  );

  // LOST ROWS
  logic reinit_r[S_MUL:S_WB];
  logic hold_r  [S_MUL:S_WB];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_MUL; s <= S_WB; s++) begin
        reinit_r[s] <= 1'b0;
        hold_r[s]   <= 1'b0;
      end
    end else begin
      reinit_r[S_MUL] <= reinit;
      hold_r[S_MUL]   <= cfg_bad_r || i_scrub;
      for (int s = S_MUL + 1; s <= S_WB; s++) begin
        reinit_r[s] <= reinit_r[s-1];
        hold_r[s]   <= hold_r[s-1];
      end
    end
  end

  always_comb begin
    o_reinit[S_TIME] = reinit;
    for (int s = S_MUL; s <= S_WB; s++) begin
      o_reinit[s] = reinit_r[s];
    end
    for (int s = S_PRE; s <= S_WB; s++) begin
      o_hold[s] = hold_r[s];
    end
  end

  // SCRUB
  // A scrub writes a corrected configuration row in its time stage, where
  // it already holds the row as its older commits left it.
  assign o_fix_cfg = i_scrub && cfg_evt_r.corr;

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

  a_one_kind :
  assert property (@(posedge i_clk) i_st_op |-> !(src_corr && src_uncorr));
  a_reinit_reported :
  assert property (@(posedge i_clk) reinit |=> st_evt_r.uncorr);
  a_inj_host_write :
  assert property (@(posedge i_clk) inj_r[S_RD+1] |-> (inject_r != 2'b00));
  a_st_evt_with_op :
  assert property (@(posedge i_clk)
    !i_st_op |=> !(st_evt_r.corr || st_evt_r.uncorr));
  a_cfg_bad_reported :
  assert property (@(posedge i_clk) cfg_bad_r |-> cfg_evt_r.uncorr);
  a_fix_only_corrected :
  assert property (@(posedge i_clk) o_fix_cfg |-> !cfg_bad_r);
  a_group_rows_counted :
  assert property (@(posedge i_clk)
    i_grp_count |=> ((32'(cfg_rep_r.corr) == $countones($past(i_grp_corr)))
        && (32'(cfg_rep_r.uncorr) == $countones($past(i_grp_uncorr)))));
  a_group_logs_worse_kind :
  assert property (@(posedge i_clk)
    (i_grp_count && (i_grp_uncorr != '0)) |=> (cfg_rep_r.last.uncorr && !cfg_rep_r.last.corr));
`endif

endmodule
