// Filter configuration stage: the filter table, SDU check, stream blocked latch and result.
module hm_filter_cfg
  import hm_pkg::*;
#(
    parameter  int unsigned FILTERS    = NUM_FILTERS,
    parameter  int unsigned S_IDX      = ST_SID_OUT + 3,      // index entry in, table read issued
    parameter  int unsigned S_CFG      = S_IDX + 3,           // configuration decoded
    parameter  int unsigned S_SDU      = S_CFG + 1,           // SDU result, latch stage
    localparam int unsigned CFG_DATA_W = $bits(filter_cfg_t)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_init_busy,
    input  logic        [ INDEX_W-1:0] i_init_idx,
    // index stage
    input  logic                       i_look,
    input  filter_idx_t                i_entry,
    input  logic                       i_entry_uncorr,
    input  logic                       i_host,          // command on the filter table
    input  logic                       i_host_read,     // checked command
    input  logic                       i_host_write,    // checked command
    input  logic                       i_scrub,
    input  logic        [ INDEX_W-1:0] i_scrub_index,
    input  logic        [FILTER_W-1:0] i_cmd_filter,
    input  filter_cfg_t                i_cmd_cfg,
    input  logic        [         1:0] i_inject,
    // configuration stage
    input  logic                       i_scrub_cfg,
    input  logic        [   LEN_W-1:0] i_length,
    // latch stage
    input  logic                       i_desc,
    input  logic                       i_sid_ecc_err,
    input  logic                       i_clear,         // checked latch clear
    output filter_cfg_t                o_cfg,
    output logic                       o_blocked,
    output flt_res_t                   o_flt,
    output logic                       o_evt_blocked,
    output ecc_evt_t                   o_evt
);

  localparam int unsigned CFG_CODE_W = ecc_code_w(CFG_DATA_W);
  localparam int unsigned CFG_ROW_W = CFG_DATA_W + CFG_CODE_W;
  localparam int unsigned CFG_ADDR_W = (FILTERS > 1) ? $clog2(FILTERS) : 1;

  // PIPELINE REGISTERS
  logic cfg_read_r[S_IDX+1:S_CFG-1];
  logic fvalid_r[S_IDX+1:S_SDU];  // filter known
  logic [FILTER_W-1:0] fid_r[S_IDX+1:S_SDU];  // filter, or the command's row
  logic idx_err_r[S_IDX+1:S_SDU];

  // TABLE
  logic idx_hit;
  logic cfg_re;
  logic cfg_we;
  logic [CFG_ADDR_W-1:0] cfg_addr;
  logic [CFG_ROW_W-1:0] cfg_wdata;
  logic [CFG_ROW_W-1:0] cfg_rdata;
  logic [CFG_DATA_W-1:0] cfg_enc_data;
  logic [CFG_CODE_W-1:0] cfg_enc_code;
  logic [FILTER_W-1:0] cfg_row;
  logic [CFG_DATA_W-1:0] cfg_dec_data;
  logic cfg_dec_corr;
  logic cfg_dec_uncorr;
  filter_cfg_t cfg_r[S_CFG:S_SDU];
  logic cfg_uncorr_r;
  ecc_evt_t cfg_evt_nxt;
  ecc_evt_t cfg_evt_r;

  // SCRUB
  logic cfg_scrub;
  logic cfg_free;
  logic cfg_drain;
  logic [CFG_ADDR_W-1:0] cfg_fix_addr;
  logic [CFG_DATA_W-1:0] cfg_fix_data;

  // SDU AND BLOCK
  logic sdu_fail_r;
  logic cfg_err_r;
  logic [FILTERS-1:0] blocked_r;
  logic blocked_now;
  logic flt_good;
  logic block_set;
  flt_res_t flt_nxt;
  flt_res_t flt_r;
  logic evt_blocked_r;

  // FILTER PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_IDX + 1; s < S_CFG; s++) begin
        cfg_read_r[s] <= 1'b0;
      end
      for (int s = S_IDX + 1; s <= S_SDU; s++) begin
        fvalid_r[s]  <= 1'b0;
        idx_err_r[s] <= 1'b0;
      end
    end else begin
      cfg_read_r[S_IDX+1] <= cfg_re;
      for (int s = S_IDX + 2; s < S_CFG; s++) begin
        cfg_read_r[s] <= cfg_read_r[s-1];
      end
      fvalid_r[S_IDX+1]  <= idx_hit;
      idx_err_r[S_IDX+1] <= i_look && i_entry_uncorr;
      for (int s = S_IDX + 2; s <= S_SDU; s++) begin
        fvalid_r[s]  <= fvalid_r[s-1];
        idx_err_r[s] <= idx_err_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fid_r[S_IDX+1] <= cfg_row;
    for (int s = S_IDX + 2; s <= S_SDU; s++) begin
      fid_r[s] <= fid_r[s-1];
    end
  end

  // TABLE ACCESS
  assign idx_hit = i_look && !i_entry_uncorr && i_entry.valid && (32'(i_entry.filter_id) < FILTERS);
  // A scrub op always reads its row here. The row that an earlier scrub
  // corrected is written back in a cycle in which no op uses the table.
  assign cfg_scrub = i_scrub && (32'(i_scrub_index) < FILTERS);
  assign cfg_free = !i_init_busy && !idx_hit && !cfg_scrub && !i_host_read && !i_host_write;
  assign cfg_row = i_host ? i_cmd_filter : i_scrub ? FILTER_W'(i_scrub_index) : i_entry.filter_id;
  assign cfg_re = !i_init_busy && (idx_hit || cfg_scrub || i_host_read);
  assign cfg_we = i_init_busy ? (32'(i_init_idx) < FILTERS) : (i_host_write || cfg_drain);
  assign cfg_addr = i_init_busy ? CFG_ADDR_W'(i_init_idx)
      : cfg_drain ? cfg_fix_addr : CFG_ADDR_W'(cfg_row);
  assign cfg_enc_data = i_init_busy ? '0 : cfg_drain ? cfg_fix_data : CFG_DATA_W'(i_cmd_cfg);

  hm_ecc_enc #(
      .DATA_W(CFG_DATA_W)
  ) u_cfg_enc (
      .i_data(cfg_enc_data),
      .o_code(cfg_enc_code)
  );

  always_comb begin
    cfg_wdata = {cfg_enc_code, cfg_enc_data};
    if (!i_init_busy && !cfg_drain) begin
      cfg_wdata[CFG_DATA_W+:2] = cfg_enc_code[1:0] ^ i_inject;
    end
  end

  hm_ram_1p #(
      .DEPTH(FILTERS),
      .WIDTH(CFG_ROW_W)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (cfg_re),
      .i_we   (cfg_we),
      .i_addr (cfg_addr),
      .i_wdata(cfg_wdata),
      .i_wmask({CFG_ROW_W{1'b1}}),
      .o_rdata(cfg_rdata)
  );

  // ROW ECC
  hm_ecc_dec #(
      .DATA_W(CFG_DATA_W)
  ) u_cfg_dec (
      .i_data  (cfg_rdata[CFG_DATA_W-1:0]),
      .i_code  (cfg_rdata[CFG_ROW_W-1:CFG_DATA_W]),
      .o_data  (cfg_dec_data),
      .o_corr  (cfg_dec_corr),
      .o_uncorr(cfg_dec_uncorr)
  );

  always_comb begin
    cfg_evt_nxt = '0;
    if (cfg_read_r[S_CFG-1]) begin
      cfg_evt_nxt.corr = cfg_dec_corr;
      cfg_evt_nxt.uncorr = cfg_dec_uncorr;
      cfg_evt_nxt.tbl = TBL_FILTER;
      cfg_evt_nxt.index = INDEX_W'(fid_r[S_CFG-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_evt_r <= '0;
    end else begin
      cfg_evt_r <= cfg_evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_r[S_CFG] <= filter_cfg_t'(cfg_dec_data);
    cfg_uncorr_r <= cfg_dec_uncorr;
    cfg_r[S_SDU] <= cfg_r[S_CFG];
  end

  hm_scrub_hold #(
      .ADDR_W(CFG_ADDR_W),
      .DATA_W(CFG_DATA_W),
      .LAG   (S_CFG - S_IDX)
  ) u_cfg_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture     (i_scrub_cfg && cfg_evt_r.corr),
      .i_capture_addr(CFG_ADDR_W'(fid_r[S_CFG])),
      .i_capture_data(CFG_DATA_W'(cfg_r[S_CFG])),
      .i_write       (i_host_write),
      .i_write_addr  (cfg_addr),
      .i_port_free   (cfg_free),
      .o_drain       (cfg_drain),
      .o_addr        (cfg_fix_addr),
      .o_data        (cfg_fix_data)
  );

  // SDU CHECK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sdu_fail_r <= 1'b0;
      cfg_err_r  <= 1'b0;
    end else begin
      sdu_fail_r <= fvalid_r[S_CFG] && !cfg_uncorr_r && (cfg_r[S_CFG].max_sdu != '0)
          && (i_length > cfg_r[S_CFG].max_sdu);
      cfg_err_r <= fvalid_r[S_CFG] && cfg_uncorr_r;
    end
  end

  // STREAM BLOCKED LATCH
  // Read and written in the same stage, so the next op on the filter sees
  // the new value and a clear is ordered with descriptors.
  assign blocked_now = blocked_r[CFG_ADDR_W'(fid_r[S_SDU])];
  assign flt_good = fvalid_r[S_SDU] && !cfg_err_r;
  assign block_set = flt_good && !i_sid_ecc_err && sdu_fail_r
      && cfg_r[S_SDU].block_en && !blocked_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
    end else if (block_set) begin
      blocked_r[CFG_ADDR_W'(fid_r[S_SDU])] <= 1'b1;
    end else if (i_clear) begin
      blocked_r[CFG_ADDR_W'(fid_r[S_SDU])] <= 1'b0;
    end
  end

  // RESULT
  always_comb begin
    flt_nxt = '0;
    if (i_desc) begin
      flt_nxt.filter_valid = fvalid_r[S_SDU];
      flt_nxt.filter_id = fvalid_r[S_SDU] ? fid_r[S_SDU] : '0;
      if (flt_good) begin
        flt_nxt.gate_valid = cfg_r[S_SDU].gate_valid;
        flt_nxt.gate_id = cfg_r[S_SDU].gate_valid ? cfg_r[S_SDU].gate_id : '0;
        flt_nxt.meter_valid = cfg_r[S_SDU].meter_valid;
        flt_nxt.meter_id = cfg_r[S_SDU].meter_valid ? cfg_r[S_SDU].meter_id : '0;
        flt_nxt.ats_valid = cfg_r[S_SDU].ats_valid;
        flt_nxt.ats_id = cfg_r[S_SDU].ats_valid ? cfg_r[S_SDU].ats_id : '0;
        flt_nxt.sdu_fail = sdu_fail_r;
        flt_nxt.blocked = blocked_now;
      end
      flt_nxt.ecc_err = idx_err_r[S_SDU] || cfg_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flt_r <= '0;
      evt_blocked_r <= 1'b0;
    end else begin
      flt_r <= flt_nxt;
      evt_blocked_r <= block_set;
    end
  end

  assign o_cfg = cfg_r[S_SDU];
  assign o_blocked = blocked_now;
  assign o_flt = flt_r;
  assign o_evt_blocked = evt_blocked_r;
  assign o_evt = cfg_evt_r;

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
    assert (S_CFG == S_IDX + 3 && S_SDU == S_CFG + 1)
    else $error("hm_filter_cfg: stage plan does not fit the RAM latency");
  end

  a_ram_single_user :
  assert property (@(posedge i_clk) !(cfg_re && cfg_we));
  a_one_write_source :
  assert property (@(posedge i_clk) !i_init_busy |-> $onehot0(
      {i_host_write, cfg_drain}
  ));
  a_one_read_source :
  assert property (@(posedge i_clk) $onehot0(
      {idx_hit, cfg_scrub, i_host_read}
  ));
  a_set_or_clear :
  assert property (@(posedge i_clk) !(block_set && i_clear));
  a_latch_one_change :
  assert property (@(posedge i_clk) $countones(blocked_r ^ $past(blocked_r)) <= 1);
  a_latch_rises_on_set :
  assert property (@(posedge i_clk)
    ((blocked_r & ~$past(blocked_r)) != '0) |-> $past(block_set));
  a_latch_falls_on_clear :
  assert property (@(posedge i_clk)
    (($past(blocked_r) & ~blocked_r) != '0) |-> $past(i_clear));
  a_sdu_needs_filter :
  assert property (@(posedge i_clk) sdu_fail_r |-> fvalid_r[S_SDU]);
`endif

endmodule
