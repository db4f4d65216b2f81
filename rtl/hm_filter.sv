// Stream filter: filter-index lookup, filter configuration, SDU check and stream block.
module hm_filter
  import hm_pkg::*;
#(
    parameter int unsigned HANDLES = NUM_HANDLES,
    parameter int unsigned FILTERS = NUM_FILTERS,
    parameter int unsigned GATES   = NUM_GATES,
    parameter int unsigned METERS  = NUM_METERS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_init_busy,
    input  logic     [INDEX_W-1:0] i_init_idx,
    input  op_t                    i_op,
    input  sid_res_t               i_sid,
    input  cmd_t                   i_cmd,
    output op_t                    o_op,
    output sid_res_t               o_sid,
    output flt_res_t               o_flt,
    output cmd_rsp_t               o_rsp,
    output ecc_rep_t               o_ecc,
    output logic                   o_evt_blocked
);

  // STAGES
  localparam int unsigned S_IN = ST_SID_OUT;  // index read issued
  localparam int unsigned S_IDX = S_IN + 3;  // index entry decoded, config read issued
  localparam int unsigned S_CFG = S_IDX + 3;  // configuration decoded
  localparam int unsigned S_SDU = S_CFG + 1;  // SDU result, latch stage
  localparam int unsigned S_OUT = S_SDU + 1;
  localparam int unsigned DEPTH = S_OUT - S_IN;

  // ROW LAYOUT
  localparam int unsigned IDX_DATA_W = $bits(filter_idx_t);
  localparam int unsigned IDX_CODE_W = ecc_code_w(IDX_DATA_W);
  localparam int unsigned IDX_ENTRY_W = IDX_DATA_W + IDX_CODE_W;
  localparam int unsigned IDX_ROW_W = NUM_PRIOS * IDX_ENTRY_W;
  localparam int unsigned IDX_ADDR_W = (HANDLES > 1) ? $clog2(HANDLES) : 1;
  localparam int unsigned IDX_ENTRIES = HANDLES * NUM_PRIOS;

  localparam int unsigned CFG_DATA_W = $bits(filter_cfg_t);
  localparam int unsigned CFG_CODE_W = ecc_code_w(CFG_DATA_W);
  localparam int unsigned CFG_ROW_W = CFG_DATA_W + CFG_CODE_W;
  localparam int unsigned CFG_ADDR_W = (FILTERS > 1) ? $clog2(FILTERS) : 1;

  // PIPELINE REGISTERS
  logic valid_r[S_IN+1:S_OUT];
  op_t op_r[S_IN+1:S_OUT];  // valid bit unused
  sid_res_t sid_r[S_IN+1:S_OUT];
  logic look_r[S_IN+1:S_IDX];  // descriptor looks up the index
  logic host_r[S_IN+1:S_OUT];  // command on one of our tables
  logic host_cfg_r[S_IN+1:S_OUT];  // ... on the filter table
  cmd_err_e host_err_r[S_IN+1:S_OUT];
  logic idx_read_r[S_IN+1:S_IDX-1];
  logic [2:0] idx_sel_r[S_IN+1:S_IDX-1];  // entry of the row: pcp or command
  logic cfg_read_r[S_IDX+1:S_CFG-1];
  logic fvalid_r[S_IDX+1:S_SDU];  // filter known
  logic [FILTER_W-1:0] fid_r[S_IDX+1:S_SDU];  // filter, or the command's row
  logic idx_err_r[S_IDX+1:S_SDU];
  logic scrub_r[S_IN+1:S_CFG];  // scrub op

  // COMMAND DECODE
  logic op_desc;
  logic op_host;
  logic op_scrub;
  logic cmd_idx;
  logic cmd_cfg;
  cmd_err_e cmd_err;
  filter_idx_t cmd_idx_row;
  filter_cfg_t cmd_cfg_row;
  logic cmd_read;
  logic cmd_write;
  logic cmd_clear;

  // INDEX TABLE
  logic lookup_in;
  logic idx_re;
  logic idx_we;
  logic [IDX_ADDR_W-1:0] idx_addr;
  logic [IDX_ROW_W-1:0] idx_wdata;
  logic [IDX_ROW_W-1:0] idx_wmask;
  logic [IDX_ROW_W-1:0] idx_rdata;
  logic [IDX_DATA_W-1:0] idx_enc_data;
  logic [IDX_CODE_W-1:0] idx_enc_code;
  logic [IDX_ENTRY_W-1:0] idx_entry_word;
  logic [2:0] idx_wsel;
  logic [2:0] idx_rsel;
  logic [IDX_ENTRY_W-1:0] idx_rd_entry;
  logic [IDX_DATA_W-1:0] idx_dec_data;
  logic idx_dec_corr;
  logic idx_dec_uncorr;
  filter_idx_t idx_entry_r;
  logic idx_uncorr_r;
  ecc_evt_t idx_evt_nxt;
  ecc_evt_t idx_evt_r;
  logic idx_hit;

  // FILTER TABLE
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
  logic idx_scrub;
  logic idx_drain;
  logic [IDX_ADDR_W-1:0] idx_fix_addr;
  logic [IDX_ROW_W-1:0] idx_fix_wdata;
  logic [IDX_ROW_W-1:0] idx_fix_wmask;
  ecc_evt_t scrub_evt;
  logic cfg_scrub;
  logic cfg_drain;
  logic cfg_fix_valid;
  logic [CFG_ADDR_W-1:0] cfg_fix_addr;
  logic [CFG_DATA_W-1:0] cfg_fix_data;

  // SDU AND BLOCK
  logic sdu_fail_r;
  logic cfg_err_r;
  logic [FILTERS-1:0] blocked_r;
  logic blocked_now;
  logic flt_good;
  logic block_set;
  logic block_clear;
  flt_res_t flt_nxt;
  flt_res_t flt_r;
  logic evt_blocked_r;

  // RESPONSE
  filter_idx_t rsp_hold_r;
  cmd_rsp_t rsp_nxt;
  cmd_rsp_t rsp_r;

  // COMMAND DECODE
  // The command bus is held from issue to response, so later stages read it
  // directly and only the decode travels with the op.
  assign op_desc = i_op.valid && (i_op.kind == OP_DESC);
  assign op_host = i_op.valid && (i_op.kind == OP_HOST);
  assign op_scrub = i_op.valid && (i_op.kind == OP_SCRUB);
  assign cmd_idx = op_host && (i_cmd.tbl == TBL_FILTER_IDX);
  assign cmd_cfg = op_host && (i_cmd.tbl == TBL_FILTER);
  assign cmd_idx_row = filter_idx_t'(i_cmd.wdata[IDX_DATA_W-1:0]);
  assign cmd_cfg_row = filter_cfg_t'(i_cmd.wdata[CFG_DATA_W-1:0]);
  assign cmd_read = (i_cmd.op == CMD_READ);
  assign cmd_write = (i_cmd.op == CMD_WRITE);
  assign cmd_clear = (i_cmd.op == CMD_CLEAR);

  always_comb begin
    cmd_err = CERR_NONE;
    if (cmd_idx) begin
      if (!cmd_read && !cmd_write) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= IDX_ENTRIES) begin
        cmd_err = CERR_INDEX;
      end else if (cmd_write && cmd_idx_row.valid && (32'(cmd_idx_row.filter_id) >= FILTERS)) begin
        cmd_err = CERR_RANGE;
      end
    end else if (cmd_cfg) begin
      if (!cmd_read && !cmd_write && !cmd_clear) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= FILTERS) begin
        cmd_err = CERR_INDEX;
      end else if (cmd_write && ((cmd_cfg_row.gate_valid && (32'(cmd_cfg_row.gate_id) >= GATES))
          || (cmd_cfg_row.meter_valid && (32'(cmd_cfg_row.meter_id) >= METERS)))) begin
        cmd_err = CERR_RANGE;
      end
    end
  end

  // OP AND CONTROL PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_IN + 1; s <= S_OUT; s++) begin
        valid_r[s] <= 1'b0;
        host_r[s]  <= 1'b0;
      end
      for (int s = S_IN + 1; s <= S_IDX; s++) begin
        look_r[s] <= 1'b0;
      end
      for (int s = S_IN + 1; s <= S_CFG; s++) begin
        scrub_r[s] <= 1'b0;
      end
      for (int s = S_IN + 1; s < S_IDX; s++) begin
        idx_read_r[s] <= 1'b0;
      end
      for (int s = S_IDX + 1; s < S_CFG; s++) begin
        cfg_read_r[s] <= 1'b0;
      end
      for (int s = S_IDX + 1; s <= S_SDU; s++) begin
        fvalid_r[s]  <= 1'b0;
        idx_err_r[s] <= 1'b0;
      end
    end else begin
      valid_r[S_IN+1] <= i_op.valid;
      host_r[S_IN+1]  <= cmd_idx || cmd_cfg;
      look_r[S_IN+1]  <= lookup_in;
      scrub_r[S_IN+1] <= op_scrub;
      for (int s = S_IN + 2; s <= S_CFG; s++) begin
        scrub_r[s] <= scrub_r[s-1];
      end
      idx_read_r[S_IN+1] <= idx_re && !i_init_busy;
      for (int s = S_IN + 2; s <= S_OUT; s++) begin
        valid_r[s] <= valid_r[s-1];
        host_r[s]  <= host_r[s-1];
      end
      for (int s = S_IN + 2; s <= S_IDX; s++) begin
        look_r[s] <= look_r[s-1];
      end
      for (int s = S_IN + 2; s < S_IDX; s++) begin
        idx_read_r[s] <= idx_read_r[s-1];
      end
      cfg_read_r[S_IDX+1] <= cfg_re;
      for (int s = S_IDX + 2; s < S_CFG; s++) begin
        cfg_read_r[s] <= cfg_read_r[s-1];
      end
      fvalid_r[S_IDX+1]  <= idx_hit;
      idx_err_r[S_IDX+1] <= look_r[S_IDX] && idx_uncorr_r;
      for (int s = S_IDX + 2; s <= S_SDU; s++) begin
        fvalid_r[s]  <= fvalid_r[s-1];
        idx_err_r[s] <= idx_err_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[S_IN+1] <= i_op;
    sid_r[S_IN+1] <= i_sid;
    host_cfg_r[S_IN+1] <= cmd_cfg;
    host_err_r[S_IN+1] <= cmd_err;
    idx_sel_r[S_IN+1] <= op_host ? i_cmd.index[2:0] : i_op.pcp;
    for (int s = S_IN + 2; s < S_IDX; s++) begin
      idx_sel_r[s] <= idx_sel_r[s-1];
    end
    for (int s = S_IN + 2; s <= S_OUT; s++) begin
      op_r[s] <= op_r[s-1];
      sid_r[s] <= sid_r[s-1];
      host_cfg_r[s] <= host_cfg_r[s-1];
      host_err_r[s] <= host_err_r[s-1];
    end
    fid_r[S_IDX+1] <= cfg_row;
    for (int s = S_IDX + 2; s <= S_SDU; s++) begin
      fid_r[s] <= fid_r[s-1];
    end
  end

  // INDEX TABLE ACCESS
  // Each of the eight entries of a row has its own code, so a host write is
  // a masked write of one entry and never reads the row.
  assign lookup_in = op_desc && !i_op.malformed && i_sid.handle_valid
      && (32'(i_sid.handle) < HANDLES);
  assign idx_re = !i_init_busy && (lookup_in || idx_scrub
      || (cmd_idx && (cmd_err == CERR_NONE) && cmd_read));
  assign idx_we = i_init_busy ? (32'(i_init_idx) < HANDLES)
      : ((cmd_idx && (cmd_err == CERR_NONE) && cmd_write) || idx_drain);
  assign idx_wsel = i_cmd.index[2:0];

  always_comb begin
    if (i_init_busy) begin
      idx_addr = IDX_ADDR_W'(i_init_idx);
    end else if (op_scrub) begin
      idx_addr = idx_fix_addr;
    end else if (op_host) begin
      idx_addr = IDX_ADDR_W'(i_cmd.index >> 3);
    end else begin
      idx_addr = IDX_ADDR_W'(i_sid.handle);
    end
  end

  assign idx_enc_data = i_init_busy ? '0 : IDX_DATA_W'(cmd_idx_row);

  hm_ecc_enc #(
      .DATA_W(IDX_DATA_W)
  ) u_idx_enc (
      .i_data(idx_enc_data),
      .o_code(idx_enc_code)
  );

  always_comb begin
    idx_entry_word = {idx_enc_code, idx_enc_data};
    if (!i_init_busy) begin
      idx_entry_word[IDX_DATA_W+:2] = idx_enc_code[1:0] ^ i_cmd.inject;
    end
    idx_wdata = {NUM_PRIOS{idx_entry_word}};
    idx_wmask = '0;
    if (i_init_busy) begin
      idx_wmask = '1;
    end else if (idx_drain) begin
      idx_wdata = idx_fix_wdata;
      idx_wmask = idx_fix_wmask;
    end else begin
      idx_wmask[idx_wsel*IDX_ENTRY_W+:IDX_ENTRY_W] = '1;
    end
  end

  hm_ram_1p #(
      .DEPTH(HANDLES),
      .WIDTH(IDX_ROW_W)
  ) u_idx_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (idx_re),
      .i_we   (idx_we),
      .i_addr (idx_addr),
      .i_wdata(idx_wdata),
      .i_wmask(idx_wmask),
      .o_rdata(idx_rdata)
  );

  // INDEX ENTRY SELECT AND ECC
  assign idx_rsel = idx_sel_r[S_IDX-1];
  assign idx_rd_entry = idx_rdata[idx_rsel*IDX_ENTRY_W+:IDX_ENTRY_W];

  hm_ecc_dec #(
      .DATA_W(IDX_DATA_W)
  ) u_idx_dec (
      .i_data  (idx_rd_entry[IDX_DATA_W-1:0]),
      .i_code  (idx_rd_entry[IDX_ENTRY_W-1:IDX_DATA_W]),
      .o_data  (idx_dec_data),
      .o_corr  (idx_dec_corr),
      .o_uncorr(idx_dec_uncorr)
  );

  // SCRUB OF THE INDEX ROW
  hm_filter_scrub #(
      .HANDLES(HANDLES)
  ) u_idx_scrub (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_scrub     (op_scrub && !i_init_busy),
      .i_index     (i_op.index),
      .i_host_write(idx_we && !i_init_busy && !op_scrub),
      .i_host_addr (idx_addr),
      .o_read      (idx_scrub),
      .o_write     (idx_drain),
      .o_addr      (idx_fix_addr),
      .o_wdata     (idx_fix_wdata),
      .o_wmask     (idx_fix_wmask),
      .i_rdata     (idx_rdata),
      .o_evt       (scrub_evt)
  );

  always_comb begin
    idx_evt_nxt = '0;
    if (scrub_r[S_IDX-1]) begin
      idx_evt_nxt = scrub_evt;
    end else if (idx_read_r[S_IDX-1]) begin
      idx_evt_nxt.corr = idx_dec_corr;
      idx_evt_nxt.uncorr = idx_dec_uncorr;
      idx_evt_nxt.tbl = TBL_FILTER_IDX;
      if (host_r[S_IDX-1]) begin
        idx_evt_nxt.index = i_cmd.index;
      end else begin
        idx_evt_nxt.index = INDEX_W'({sid_r[S_IDX-1].handle, op_r[S_IDX-1].pcp});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idx_evt_r <= '0;
    end else begin
      idx_evt_r <= idx_evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    idx_entry_r  <= filter_idx_t'(idx_dec_data);
    idx_uncorr_r <= idx_dec_uncorr;
  end

  // FILTER TABLE ACCESS
  assign idx_hit = look_r[S_IDX] && !idx_uncorr_r && idx_entry_r.valid
      && (32'(idx_entry_r.filter_id) < FILTERS);
  // A scrub op reads its row here, or writes back the row that an earlier
  // scrub corrected.
  assign cfg_drain = scrub_r[S_IDX] && cfg_fix_valid;
  assign cfg_scrub = scrub_r[S_IDX] && !cfg_fix_valid && (32'(op_r[S_IDX].index) < FILTERS);
  assign cfg_row = host_r[S_IDX] ? FILTER_W'(i_cmd.index)
      : scrub_r[S_IDX] ? FILTER_W'(op_r[S_IDX].index) : idx_entry_r.filter_id;
  assign cfg_re = !i_init_busy && (idx_hit || cfg_scrub
      || (host_cfg_r[S_IDX] && (host_err_r[S_IDX] == CERR_NONE) && cmd_read));
  assign cfg_we = i_init_busy ? (32'(i_init_idx) < FILTERS)
      : ((host_cfg_r[S_IDX] && (host_err_r[S_IDX] == CERR_NONE) && cmd_write) || cfg_drain);
  assign cfg_addr = i_init_busy ? CFG_ADDR_W'(i_init_idx)
      : cfg_drain ? cfg_fix_addr : CFG_ADDR_W'(cfg_row);
  assign cfg_enc_data = i_init_busy ? '0 : cfg_drain ? cfg_fix_data : CFG_DATA_W'(cmd_cfg_row);

  hm_ecc_enc #(
      .DATA_W(CFG_DATA_W)
  ) u_cfg_enc (
      .i_data(cfg_enc_data),
      .o_code(cfg_enc_code)
  );

  always_comb begin
    cfg_wdata = {cfg_enc_code, cfg_enc_data};
    if (!i_init_busy && !cfg_drain) begin
      cfg_wdata[CFG_DATA_W+:2] = cfg_enc_code[1:0] ^ i_cmd.inject;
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

  // FILTER ROW ECC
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
      .i_capture     (scrub_r[S_CFG] && cfg_evt_r.corr),
      .i_capture_addr(CFG_ADDR_W'(fid_r[S_CFG])),
      .i_capture_data(CFG_DATA_W'(cfg_r[S_CFG])),
      .i_write       (cfg_we && !i_init_busy && !cfg_drain),
      .i_write_addr  (cfg_addr),
      .i_drain       (cfg_drain),
      .o_valid       (cfg_fix_valid),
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
          && (op_r[S_CFG].length > cfg_r[S_CFG].max_sdu);
      cfg_err_r <= fvalid_r[S_CFG] && cfg_uncorr_r;
    end
  end

  // STREAM BLOCKED LATCH
  // Read and written in the same stage, so the next op on the filter sees
  // the new value and a clear is ordered with descriptors.
  assign blocked_now = blocked_r[CFG_ADDR_W'(fid_r[S_SDU])];
  assign flt_good = fvalid_r[S_SDU] && !cfg_err_r;
  assign block_set = flt_good && !sid_r[S_SDU].ecc_err && sdu_fail_r
      && cfg_r[S_SDU].block_en && !blocked_now;
  assign block_clear = host_r[S_SDU] && host_cfg_r[S_SDU] && (host_err_r[S_SDU] == CERR_NONE)
      && cmd_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
    end else if (block_set) begin
      blocked_r[CFG_ADDR_W'(fid_r[S_SDU])] <= 1'b1;
    end else if (block_clear) begin
      blocked_r[CFG_ADDR_W'(fid_r[S_SDU])] <= 1'b0;
    end
  end

  // RESULT
  always_comb begin
    flt_nxt = '0;
    if (valid_r[S_SDU] && (op_r[S_SDU].kind == OP_DESC)) begin
      flt_nxt.filter_valid = fvalid_r[S_SDU];
      flt_nxt.filter_id = fvalid_r[S_SDU] ? fid_r[S_SDU] : '0;
      if (flt_good) begin
        flt_nxt.gate_valid = cfg_r[S_SDU].gate_valid;
        flt_nxt.gate_id = cfg_r[S_SDU].gate_valid ? cfg_r[S_SDU].gate_id : '0;
        flt_nxt.meter_valid = cfg_r[S_SDU].meter_valid;
        flt_nxt.meter_id = cfg_r[S_SDU].meter_valid ? cfg_r[S_SDU].meter_id : '0;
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

  // RESPONSE
  // One command is in flight, so one register holds an index entry read
  // from its decode to the response.
  always_ff @(posedge i_clk) begin
    if (host_r[S_IDX] && !host_cfg_r[S_IDX]) begin
      rsp_hold_r <= idx_entry_r;
    end
  end

  always_comb begin
    rsp_nxt = '0;
    if (host_r[S_SDU]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = host_err_r[S_SDU];
      if ((host_err_r[S_SDU] == CERR_NONE) && cmd_read) begin
        if (host_cfg_r[S_SDU]) begin
          rsp_nxt.rdata = DATA_W'({blocked_now, cfg_r[S_SDU]});
        end else begin
          rsp_nxt.rdata = DATA_W'(rsp_hold_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  // ECC EVENTS
  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(idx_evt_r)),
      .i_evt_b(ecc_rep_of(cfg_evt_r)),
      .o_evt  (o_ecc)
  );

  // OUTPUTS
  always_comb begin
    o_op = op_r[S_OUT];
    o_op.valid = valid_r[S_OUT];
  end

  assign o_sid = sid_r[S_OUT];
  assign o_flt = flt_r;
  assign o_rsp = rsp_r;
  assign o_evt_blocked = evt_blocked_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic host_in_flight;

  always_comb begin
    host_in_flight = 1'b0;
    for (int s = S_IN + 1; s <= S_OUT; s++) begin
      host_in_flight |= host_r[s];
    end
  end

  initial begin
    assert (S_OUT == ST_FLT_OUT)
    else $error("hm_filter: stage plan does not end at ST_FLT_OUT");
  end

  a_no_op_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_busy |-> !i_op.valid);
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmd_idx || cmd_cfg) |-> !host_in_flight);
  a_rsp_per_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && (cmd_idx || cmd_cfg)) |-> ##DEPTH o_rsp.valid);
  a_rsp_only_for_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.valid |-> $past(
      cmd_idx || cmd_cfg, DEPTH
  ));
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rsp.valid |-> (o_rsp == '0));
  a_op_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && i_op.valid) |-> ##DEPTH o_op.valid);
  a_blocked_needs_filter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_flt.blocked || o_flt.sdu_fail || o_flt.gate_valid || o_flt.meter_valid)
        |-> o_flt.filter_valid);
  a_block_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_blocked |-> (o_flt.sdu_fail && !o_flt.blocked && !o_flt.ecc_err));
  a_latch_one_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ($countones(
      blocked_r ^ $past(blocked_r)
  ) <= 1));
  a_latch_rises_on_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && ((blocked_r & ~$past(
      blocked_r
  )) != '0)) |-> $past(
      block_set
  ));
  a_latch_falls_on_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && (($past(
      blocked_r
  ) & ~blocked_r) != '0)) |-> $past(
      block_clear
  ));
  a_ram_single_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(idx_re && idx_we) && !(cfg_re && cfg_we));
`endif

endmodule
