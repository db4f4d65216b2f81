// ECC events of the rows an ATS op used, and the response of an ATS command.
module hm_ats_report
  import hm_pkg::*;
  import hm_ats_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Rows of the op in the step
    input  logic                       i_reach,        // the op reached ATS
    input  logic                       i_uses_s,
    input  logic                       i_uses_g,
    input  logic                       i_cfg_corr,
    input  logic                       i_cfg_uncorr,
    input  logic      [   INDEX_W-1:0] i_cfg_index,
    input  logic                       i_gcfg_corr,
    input  logic                       i_gcfg_uncorr,
    input  logic      [   INDEX_W-1:0] i_gcfg_index,
    input  logic                       i_st_s_corr,
    input  logic                       i_st_s_uncorr,
    input  logic      [   INDEX_W-1:0] i_st_s_index,
    input  logic                       i_st_g_corr,
    input  logic                       i_st_g_uncorr,
    input  logic      [   INDEX_W-1:0] i_st_g_index,
    // Command
    input  logic                       i_cfg_host,     // host op at S_CFG_OUT
    input  ats_cfg_t                   i_cfg_row,
    input  logic                       i_host,         // host op in the step
    input  cmd_err_e                   i_err,
    input  ats_kind_e                  i_kind,
    input  logic      [    GCFG_W-1:0] i_gcfg_row,
    input  logic      [ATS_TIME_W-1:0] i_next_bet,
    input  logic      [ATS_TIME_W-1:0] i_next_get,
    output ecc_rep_t                   o_ecc,
    output cmd_rsp_t                   o_rsp
);

  // ECC EVENTS
  // A frame counts the rows it used only when it reaches ATS. The flags of
  // a row are set only for the ops that read it.
  ecc_evt_t evt_nxt[4];
  ecc_evt_t evt_r[4];
  ecc_rep_t cfg_rep;
  ecc_rep_t st_rep;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      evt_nxt[k] = '0;
    end
    if (i_reach) begin
      evt_nxt[0].corr = i_cfg_corr;
      evt_nxt[0].uncorr = i_cfg_uncorr;
      evt_nxt[0].tbl = TBL_ATS_CFG;
      evt_nxt[0].index = i_cfg_index;
      evt_nxt[1].corr = i_gcfg_corr;
      evt_nxt[1].uncorr = i_gcfg_uncorr;
      evt_nxt[1].tbl = TBL_ATS_GRP_CFG;
      evt_nxt[1].index = i_gcfg_index;
    end
    if (i_uses_s) begin
      evt_nxt[2].corr = i_st_s_corr;
      evt_nxt[2].uncorr = i_st_s_uncorr;
      evt_nxt[2].tbl = TBL_ATS_ST;
      evt_nxt[2].index = i_st_s_index;
    end
    if (i_uses_g) begin
      evt_nxt[3].corr = i_st_g_corr;
      evt_nxt[3].uncorr = i_st_g_uncorr;
      evt_nxt[3].tbl = TBL_ATS_GRP_ST;
      evt_nxt[3].index = i_st_g_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < 4; k++) begin
        evt_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < 4; k++) begin
        evt_r[k] <= (evt_nxt[k].corr || evt_nxt[k].uncorr) ? evt_nxt[k] : '0;
      end
    end
  end

  hm_ecc_join u_cfg_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(evt_r[0])),
      .i_evt_b(ecc_rep_of(evt_r[1])),
      .o_evt  (cfg_rep)
  );

  hm_ecc_join u_st_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(evt_r[2])),
      .i_evt_b(ecc_rep_of(evt_r[3])),
      .o_evt  (st_rep)
  );

  hm_ecc_join u_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(st_rep),
      .i_evt_b(cfg_rep),
      .o_evt  (o_ecc)
  );

  // RESPONSE
  // The configuration row of a read is kept from its decode to the response.
  ats_cfg_t rsp_cfg_r;
  cmd_rsp_t rsp_nxt;
  cmd_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (i_cfg_host) begin
      rsp_cfg_r <= i_cfg_row;
    end
  end

  always_comb begin
    rsp_nxt = '0;
    if (i_host) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = i_err;
      case (i_kind)
        ATS_KIND_CFG_READ: rsp_nxt.rdata = DATA_W'(rsp_cfg_r);
        ATS_KIND_GCFG_READ: rsp_nxt.rdata = DATA_W'(i_gcfg_row);
        ATS_KIND_ST_READ: rsp_nxt.rdata = DATA_W'(i_next_bet);
        ATS_KIND_GST_READ: rsp_nxt.rdata = DATA_W'(i_next_get);
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_rsp = rsp_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Off in reset and in the cycle after it
  logic assert_off;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  // Corrected rows of each table
  c_corr_cfg :
  cover property (@(posedge i_clk) evt_nxt[0].corr);
  c_corr_group_cfg :
  cover property (@(posedge i_clk) evt_nxt[1].corr);
  c_corr_state :
  cover property (@(posedge i_clk) evt_nxt[2].corr);
  c_corr_group_state :
  cover property (@(posedge i_clk) evt_nxt[3].corr);
`endif

endmodule
