// Meter configuration banked by position in the group, with commit forwarding per bank.
module hm_meter_cfg
  import hm_pkg::*;
  import hm_meter_pkg::*;
#(
    parameter int unsigned METERS = NUM_METERS,
    parameter int unsigned ADDR_W = 10,
    parameter int unsigned GROUPS = (METERS + ENV_RANKS - 1) / ENV_RANKS,
    parameter int unsigned GROUP_W = 8,
    parameter int unsigned OLDER = 7  // stages from the time step to the write-back
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read stage
    input logic               i_rd_re,    // op reads the group rows
    input logic [GROUP_W-1:0] i_rd_group,

    // Decode stage
    input logic [ADDR_W-1:0] i_meter,  // selects the own bank

    // Older stages, youngest first; the last one is the write-back
    input logic [ADDR_W-1:0] i_older_meter [OLDER],
    input logic              i_older_commit[OLDER],

    // Command in flight
    input meter_cfg_t       i_cmt_cfg,
    input logic       [1:0] i_inject,

    // Row writes by meter index; init writes row i_init_idx of every bank
    input logic                 i_init_wr,
    input logic [  INDEX_W-1:0] i_init_idx,
    input logic                 i_we,
    input logic [   ADDR_W-1:0] i_waddr,
    input logic [CFG_ROW_W-1:0] i_wrow,

    // Own row at the decode stage, before forwarding
    output meter_cfg_t o_dec_cfg,
    output logic       o_dec_corr,
    output logic       o_dec_uncorr,

    // Group rows at the time stage, forwarded
    output meter_cfg_t [ENV_RANKS-1:0] o_grp_cfg,
    output logic       [ENV_RANKS-1:0] o_grp_corr,
    output logic       [ENV_RANKS-1:0] o_grp_bad,
    output logic       [  GROUP_W-1:0] o_grp_group
);

  localparam int unsigned BANK_W = $clog2(ENV_RANKS);

  function automatic logic [GROUP_W-1:0] group_of(logic [ADDR_W-1:0] meter);
    return GROUP_W'(32'(meter) >> BANK_W);
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(logic [ADDR_W-1:0] meter);
    return BANK_W'(32'(meter));
  endfunction

  // READ STAGE FLAGS
  logic               re_r   [ S_RD+1:S_DEC];
  logic [GROUP_W-1:0] group_r[S_RD+1:S_TIME];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      re_r[S_RD+1] <= 1'b0;
      re_r[S_DEC]  <= 1'b0;
    end else begin
      re_r[S_RD+1] <= i_rd_re;
      re_r[S_DEC]  <= re_r[S_RD+1];
    end
  end

  always_ff @(posedge i_clk) begin
    group_r[S_RD+1] <= i_rd_group;
    group_r[S_DEC]  <= group_r[S_RD+1];
    group_r[S_TIME] <= group_r[S_DEC];
  end

  // BANKS
  logic       [ENV_RANKS-1:0]                bank_we;
  logic       [  GROUP_W-1:0]                bank_waddr;
  logic       [ENV_RANKS-1:0][CFG_ROW_W-1:0] bank_rdata;
  meter_cfg_t [ENV_RANKS-1:0]                dec_cfg;
  logic       [ENV_RANKS-1:0]                dec_corr;
  logic       [ENV_RANKS-1:0]                dec_uncorr;

  assign bank_waddr = i_init_wr ? GROUP_W'(i_init_idx) : group_of(i_waddr);

  for (genvar k = 0; k < ENV_RANKS; k++) begin : g_bank
    assign bank_we[k] = i_init_wr ? (32'(i_init_idx) < GROUPS) : (i_we && (bank_of(
        i_waddr
    ) == BANK_W'(k)));

    hm_ram_2p #(
        .DEPTH(GROUPS),
        .WIDTH(CFG_ROW_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (i_rd_re),
        .i_raddr(i_rd_group),
        .o_rdata(bank_rdata[k]),
        .i_we   (bank_we[k]),
        .i_waddr(bank_waddr),
        .i_wdata(i_wrow),
        .i_wmask('1)
    );

    hm_ecc_dec #(
        .DATA_W(CFG_W)
    ) u_dec (
        .i_data  (bank_rdata[k][CFG_W-1:0]),
        .i_code  (bank_rdata[k][CFG_W+:CFG_CODE_W]),
        .o_data  (dec_cfg[k]),
        .o_corr  (dec_corr[k]),
        .o_uncorr(dec_uncorr[k])
    );
  end

  // OWN ROW
  assign o_dec_cfg = dec_cfg[bank_of(i_meter)];
  assign o_dec_corr = dec_corr[bank_of(i_meter)];
  assign o_dec_uncorr = dec_uncorr[bank_of(i_meter)];

  // FORWARDING PER BANK
  // Bank k of the group holds meter 4g + k, and the commit in flight on
  // that meter replaces the bank row exactly as the own-row merge does.
  localparam int unsigned WB = OLDER - 1;

  logic [ENV_RANKS-1:0] ovr_r;
  logic [ENV_RANKS-1:0] cfg_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_r <= '0;
    end else begin
      for (int k = 0; k < ENV_RANKS; k++) begin
        ovr_r[k] <= i_older_commit[WB] && re_r[S_RD+1]
            && (32'(i_older_meter[WB]) == ENV_RANKS * 32'(group_r[S_RD+1]) + k);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      cfg_new[k] = ovr_r[k];
      for (int s = 0; s <= WB; s++) begin
        cfg_new[k] = cfg_new[k] || (i_older_commit[s]
            && (32'(i_older_meter[s]) == ENV_RANKS * 32'(group_r[S_DEC]) + k));
      end
      cfg_new[k] = cfg_new[k] && re_r[S_DEC];
    end
  end

  // TIME STAGE REGISTERS
  meter_cfg_t [ENV_RANKS-1:0] grp_cfg_r;
  logic       [ENV_RANKS-1:0] grp_corr_r;
  logic       [ENV_RANKS-1:0] grp_bad_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ENV_RANKS; k++) begin
      grp_cfg_r[k]  <= cfg_new[k] ? i_cmt_cfg : dec_cfg[k];
      grp_corr_r[k] <= cfg_new[k] ? (^i_inject) : dec_corr[k];
      grp_bad_r[k]  <= cfg_new[k] ? (&i_inject) : dec_uncorr[k];
    end
  end

  assign o_grp_cfg   = grp_cfg_r;
  assign o_grp_corr  = grp_corr_r;
  assign o_grp_bad   = grp_bad_r;
  assign o_grp_group = group_r[S_TIME];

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

  a_group_in_range :
  assert property (@(posedge i_clk) i_rd_re |-> (32'(i_rd_group) < GROUPS));
  a_one_bank_written :
  assert property (@(posedge i_clk) !i_init_wr |-> $onehot0(bank_we));
  a_write_in_range :
  assert property (@(posedge i_clk) (i_we && !i_init_wr) |-> (32'(i_waddr) < METERS));
  a_one_bank_forwarded :
  assert property (@(posedge i_clk) $onehot0(cfg_new));
  a_one_kind_per_row :
  assert property (@(posedge i_clk) (grp_corr_r & grp_bad_r) == '0);
`endif

endmodule
