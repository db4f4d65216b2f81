// Stream identification: key build, four hashed ways with SECDED, overflow CAM and handle select.
module hm_sid
  import hm_pkg::*;
#(
    parameter int unsigned ROWS = SID_DEPTH,
    parameter int unsigned HANDLES = NUM_HANDLES
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_init_busy,
    input  logic      [INDEX_W-1:0] i_init_idx,
    input  op_kind_e                i_key_kind,
    input  desc_t                   i_key_desc,
    input  op_t                     i_op,
    input  port_cfg_t               i_port_cfg     [NUM_PORTS],
    input  cmd_t                    i_cmd,
    output op_t                     o_op,
    output sid_res_t                o_sid,
    output cmd_rsp_t                o_rsp,
    output ecc_rep_t                o_ecc,
    output logic                    o_evt_multi_hit
);

  // STAGES
  localparam int unsigned S_KEY = 1;  // key register
  localparam int unsigned S_READ = ST_OP;  // way read or write, CAM compare or write
  localparam int unsigned S_DATA = S_READ + 2;  // way rows out of the RAM, CAM summary
  localparam int unsigned S_ECC = S_DATA + 1;  // decoded rows
  localparam int unsigned S_MATCH = S_ECC + 1;  // match vector
  localparam int unsigned S_SEL = S_MATCH + 1;  // selected handle
  localparam int unsigned S_OUT = ST_SID_OUT;

  // ROW LAYOUT
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned WAY_W = $clog2(SID_WAYS);
  localparam int unsigned CAM_W = $clog2(SID_CAM_DEPTH);
  localparam int unsigned ROW_BITS = $bits(sid_way_row_t);
  localparam int unsigned CODE_W = ecc_code_w(ROW_BITS);
  localparam int unsigned WORD_W = ROW_BITS + CODE_W;
  localparam int unsigned CAM_BITS = $bits(sid_cam_row_t);
  localparam int unsigned LOOKUP_BITS = $bits(sid_lookup_t);
  localparam int unsigned DESC_W = $bits(desc_t);
  localparam int unsigned DESC_DATA_W = (DESC_W < DATA_W) ? DESC_W : DATA_W;
  localparam int unsigned NUM_CAND = 3 * SID_WAYS / 2;  // way candidates: pair, even way, odd way

  localparam logic [SID_WAYS-1:0][31:0] HASH_POLY = {
    32'h8141_41AB, 32'h741B_8CD7, 32'h1EDC_6F41, 32'h04C1_1DB7
  };

  // KEY STAGE
  logic host_lookup_key;
  logic [DESC_W-1:0] lookup_bits;
  desc_t lookup_desc;
  desc_t key_desc;
  sid_fn_e key_fn;
  logic [KEY_W-1:0] key;
  logic key_dflt_valid;
  logic [HANDLE_W-1:0] key_dflt_handle;

  op_kind_e kind_r;
  logic [KEY_W-1:0] key_r[S_KEY:S_ECC];
  logic fn_on_r[S_KEY:S_READ];
  logic [PORT_W-1:0] port_r[S_KEY:S_ECC];
  logic dflt_valid_r[S_KEY:S_SEL];
  logic [HANDLE_W-1:0] dflt_handle_r[S_KEY:S_SEL];

  // HASH AND ADDRESS
  logic [SID_WAYS-1:0][ROW_W-1:0] hash_row;
  logic host_row_addr;
  logic [SID_WAYS-1:0][ROW_W-1:0] addr_nxt;
  logic [SID_WAYS-1:0][ROW_W-1:0] addr_r[S_READ:S_MATCH];

  // OP DECODE
  logic op_desc;
  logic op_host;
  logic op_scrub;
  logic scrub_read;
  logic cmd_way;
  logic cmd_cam;
  logic way_read;
  logic way_write;
  logic host_lookup;
  logic cam_read;
  logic cam_write;
  logic lookup;
  logic [WAY_W-1:0] cmd_way_sel;
  cmd_err_e host_err;

  logic op_valid_r[S_READ+1:S_OUT];
  op_t op_r[S_READ+1:S_OUT];
  logic desc_r[S_READ+1:S_SEL];
  logic look_r[S_READ+1:S_ECC];
  logic [SID_WAYS-1:0] read_r[S_READ+1:S_ECC];
  logic host_r[S_READ+1:S_SEL];
  logic way_read_r[S_READ+1:S_SEL];
  logic host_look_r[S_READ+1:S_SEL];
  logic cam_read_r[S_READ+1:S_SEL];
  cmd_err_e host_err_r[S_READ+1:S_SEL];
  logic scrub_r[S_READ+1:S_ECC];
  logic [WAY_W-1:0] cmd_way_r;  // way of a host row read
  logic [CAM_W-1:0] cmd_entry_r;  // CAM entry of a host read

  // WAYS
  logic init_write;
  sid_way_row_t write_row;
  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] empty_code;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_wmask;
  logic [SID_WAYS-1:0] ram_re;
  logic [SID_WAYS-1:0] ram_we;
  logic [ROW_W-1:0] ram_addr[SID_WAYS];
  logic [WORD_W-1:0] ram_rdata[SID_WAYS];
  logic [ROW_BITS-1:0] dec_data[SID_WAYS];
  logic [SID_WAYS-1:0] dec_corr;
  logic [SID_WAYS-1:0] dec_uncorr;

  sid_way_row_t row_r[SID_WAYS];
  logic [SID_WAYS-1:0] corr_r;
  logic [SID_WAYS-1:0] uncorr_r;
  sid_way_row_t host_row_r;

  // SCRUB WRITE-BACK
  logic drain;
  logic [SID_WAYS-1:0] drain_way;
  logic [SID_WAYS-1:0][ROW_W-1:0] read_addr;
  logic fix_capture;
  logic [WAY_W-1:0] fix_way;
  logic fix_valid;
  logic [WAY_W+ROW_W-1:0] fix_addr;
  logic [ROW_BITS-1:0] fix_row;

  // CAM
  logic [CAM_W-1:0] cam_waddr;
  sid_cam_row_t cam_wdata;
  logic cam_hit;
  logic [CAM_W-1:0] cam_index;
  logic [HANDLE_W-1:0] cam_handle;
  logic [HANDLE_W-1:0] cam_ones;
  logic [HANDLE_W-1:0] cam_zeros;
  sid_cam_row_t cam_rdata;
  logic cam_hit_r[S_DATA+1:S_MATCH];
  logic [CAM_W-1:0] cam_index_r[S_DATA+1:S_MATCH];
  logic [HANDLE_W-1:0] cam_handle_r[S_DATA+1:S_MATCH];
  logic [HANDLE_W-1:0] cam_ones_r[S_DATA+1:S_MATCH];
  logic [HANDLE_W-1:0] cam_zeros_r[S_DATA+1:S_MATCH];

  // MATCH
  logic [SID_WAYS-1:0] narrow;
  logic [SID_WAYS/2-1:0] pair;
  logic [SID_WAYS-1:0] narrow_r;
  logic [SID_WAYS/2-1:0] pair_r;
  logic [HANDLE_W-1:0] way_handle_r[SID_WAYS];
  logic ecc_err_r[S_MATCH:S_SEL];
  ecc_evt_t ecc_nxt;
  logic [ECC_COUNT_W-1:0] ecc_count_corr;
  logic [ECC_COUNT_W-1:0] ecc_count_uncorr;

  // SELECT
  logic [NUM_CAND-1:0] cand_hit;
  logic [HANDLE_W-1:0] cand_handle[NUM_CAND];
  logic [WAY_W-1:0] cand_way[NUM_CAND];
  logic sel_hit;
  logic sel_multi;
  logic sel_in_cam;
  logic [WAY_W+ROW_W-1:0] sel_loc;
  logic [HANDLE_W-1:0] sel_handle;
  logic [HANDLE_W-1:0] any_one;
  logic [HANDLE_W-1:0] any_zero;
  logic hit_r;
  logic multi_r;
  logic in_cam_r;
  logic [WAY_W+ROW_W-1:0] loc_r;
  logic [HANDLE_W-1:0] handle_r;

  // OUTPUT
  sid_lookup_t lookup_res;
  sid_res_t sid_nxt;
  cmd_rsp_t rsp_nxt;
  logic evt_multi_nxt;

  // STAGE 0: KEY SOURCE
  // The command data holds only the low DATA_W bits of a desc_t, which
  // leaves out the port field at the top, so a lookup takes its port from the
  // command index.
  assign host_lookup_key = (i_key_kind == OP_HOST) && (i_cmd.tbl == TBL_SID_WAY)
    && (i_cmd.op == CMD_LOOKUP);

  always_comb begin
    lookup_bits = '0;
    lookup_bits[DESC_DATA_W-1:0] = i_cmd.wdata[DESC_DATA_W-1:0];
    lookup_desc = desc_t'(lookup_bits);
    if (DESC_W > DATA_W) begin
      lookup_desc.port = i_cmd.index[PORT_W-1:0];
    end
  end

  assign key_desc = host_lookup_key ? lookup_desc : i_key_desc;

  hm_sid_key u_key (
      .i_desc          (key_desc),
      .i_port_cfg      (i_port_cfg),
      .o_fn            (key_fn),
      .o_key           (key),
      .o_default_valid (key_dflt_valid),
      .o_default_handle(key_dflt_handle)
  );

  always_ff @(posedge i_clk) begin
    kind_r <= i_key_kind;
    fn_on_r[S_KEY] <= (key_fn != SID_FN_OFF);
    fn_on_r[S_READ] <= fn_on_r[S_KEY];
  end

  // STAGE 1: HASHES
  for (genvar w = 0; w < SID_WAYS; w++) begin : g_hash
    hm_sid_hash #(
        .POLY (HASH_POLY[w]),
        .ROW_W(ROW_W)
    ) u_hash (
        .i_key(key_r[S_KEY]),
        .o_row(hash_row[w])
    );
  end

  // A host row access uses the command's row in every way
  assign host_row_addr = (kind_r == OP_HOST) && (i_cmd.tbl == TBL_SID_WAY)
    && ((i_cmd.op == CMD_READ) || (i_cmd.op == CMD_WRITE));

  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      addr_nxt[w] = host_row_addr ? i_cmd.index[ROW_W-1:0] : hash_row[w];
    end
  end

  // STAGE 2: OP DECODE
  // The command bus is held from issue to response, so it is read here
  // directly and only the decode travels with the op.
  assign op_desc = i_op.valid && (i_op.kind == OP_DESC) && !i_op.malformed;
  assign op_host = i_op.valid && (i_op.kind == OP_HOST) && (cmd_way || cmd_cam);
  assign op_scrub = i_op.valid && (i_op.kind == OP_SCRUB);
  assign scrub_read = op_scrub && (32'(i_op.index) < ROWS);
  assign cmd_way = (i_cmd.tbl == TBL_SID_WAY);
  assign cmd_cam = (i_cmd.tbl == TBL_SID_CAM);
  assign way_read = op_host && cmd_way && (i_cmd.op == CMD_READ);
  assign way_write = op_host && cmd_way && (i_cmd.op == CMD_WRITE);
  assign host_lookup = op_host && cmd_way && (i_cmd.op == CMD_LOOKUP);
  assign cam_read = op_host && cmd_cam && (i_cmd.op == CMD_READ);
  assign cam_write = op_host && cmd_cam && (i_cmd.op == CMD_WRITE);
  assign lookup = (op_desc || host_lookup) && fn_on_r[S_READ];
  assign cmd_way_sel = i_cmd.index[ROW_W+:WAY_W];
  assign host_err = (way_read || way_write || host_lookup || cam_read || cam_write)
    ? CERR_NONE : CERR_OP;

  // WAY ACCESS
  // Every op owns the RAMs in its read stage, so a host write never meets a
  // lookup. Initialization runs before the first op.
  assign init_write = i_init_busy && (32'(i_init_idx) < ROWS);
  assign write_row = drain ? sid_way_row_t'(fix_row) : sid_way_row_t'(i_cmd.wdata[ROW_BITS-1:0]);

  hm_ecc_enc #(
      .DATA_W(ROW_BITS)
  ) u_enc (
      .i_data(write_row),
      .o_code(write_code)
  );

  hm_ecc_enc #(
      .DATA_W(ROW_BITS)
  ) u_enc_empty (
      .i_data(ROW_BITS'(0)),
      .o_code(empty_code)
  );

  // The init select comes last, after the encoder, to keep it off the XOR trees
  assign ram_wdata = init_write ? {empty_code, ROW_BITS'(0)}
    : {write_code ^ CODE_W'(drain ? 2'b00 : i_cmd.inject), write_row};
  assign ram_wmask = '1;

  // A scrub op reads its row in every way, except in the way where it writes
  // back the row corrected by an earlier scrub.
  assign drain = op_scrub && fix_valid;

  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      drain_way[w] = drain && (fix_addr[ROW_W+:WAY_W] == WAY_W'(w));
      read_addr[w] = op_scrub ? i_op.index[ROW_W-1:0] : addr_r[S_READ][w];
      ram_we[w] = init_write || (way_write && (cmd_way_sel == WAY_W'(w))) || drain_way[w];
      ram_re[w] = !init_write && (lookup || (way_read && (cmd_way_sel == WAY_W'(w)))
          || (scrub_read && !drain_way[w]));
      ram_addr[w] = init_write ? i_init_idx[ROW_W-1:0]
          : drain_way[w] ? fix_addr[ROW_W-1:0] : read_addr[w];
    end
  end

  for (genvar w = 0; w < SID_WAYS; w++) begin : g_way
    hm_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (ram_re[w]),
        .i_we   (ram_we[w]),
        .i_addr (ram_addr[w]),
        .i_wdata(ram_wdata),
        .i_wmask(ram_wmask),
        .o_rdata(ram_rdata[w])
    );

    hm_ecc_dec #(
        .DATA_W(ROW_BITS)
    ) u_dec (
        .i_data  (ram_rdata[w][ROW_BITS-1:0]),
        .i_code  (ram_rdata[w][WORD_W-1:ROW_BITS]),
        .o_data  (dec_data[w]),
        .o_corr  (dec_corr[w]),
        .o_uncorr(dec_uncorr[w])
    );
  end

  // CAM
  assign cam_waddr = i_cmd.index[CAM_W-1:0];
  assign cam_wdata = sid_cam_row_t'(i_cmd.wdata[CAM_BITS-1:0]);

  hm_sid_cam #(
      .DEPTH(SID_CAM_DEPTH)
  ) u_cam (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_init_busy),
      .i_we    (cam_write),
      .i_waddr (cam_waddr),
      .i_wdata (cam_wdata),
      .i_lookup(lookup),
      .i_key   (key_r[S_READ]),
      .i_port  (port_r[S_READ]),
      .o_hit   (cam_hit),
      .o_index (cam_index),
      .o_handle(cam_handle),
      .o_ones  (cam_ones),
      .o_zeros (cam_zeros),
      .i_raddr (cmd_entry_r),
      .o_rdata (cam_rdata)
  );

  // OP PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_READ + 1; s <= S_OUT; s++) begin
        op_valid_r[s] <= 1'b0;
      end
      for (int s = S_READ + 1; s <= S_SEL; s++) begin
        desc_r[s] <= 1'b0;
        host_r[s] <= 1'b0;
        way_read_r[s] <= 1'b0;
        host_look_r[s] <= 1'b0;
        cam_read_r[s] <= 1'b0;
      end
      for (int s = S_READ + 1; s <= S_ECC; s++) begin
        look_r[s]  <= 1'b0;
        read_r[s]  <= '0;
        scrub_r[s] <= 1'b0;
      end
    end else begin
      op_valid_r[S_READ+1] <= i_op.valid;
      for (int s = S_READ + 2; s <= S_OUT; s++) begin
        op_valid_r[s] <= op_valid_r[s-1];
      end
      desc_r[S_READ+1] <= op_desc;
      host_r[S_READ+1] <= op_host;
      way_read_r[S_READ+1] <= way_read;
      host_look_r[S_READ+1] <= host_lookup;
      cam_read_r[S_READ+1] <= cam_read;
      for (int s = S_READ + 2; s <= S_SEL; s++) begin
        desc_r[s] <= desc_r[s-1];
        host_r[s] <= host_r[s-1];
        way_read_r[s] <= way_read_r[s-1];
        host_look_r[s] <= host_look_r[s-1];
        cam_read_r[s] <= cam_read_r[s-1];
      end
      look_r[S_READ+1]  <= lookup;
      read_r[S_READ+1]  <= ram_re;
      scrub_r[S_READ+1] <= scrub_read;
      for (int s = S_READ + 2; s <= S_ECC; s++) begin
        look_r[s]  <= look_r[s-1];
        read_r[s]  <= read_r[s-1];
        scrub_r[s] <= scrub_r[s-1];
      end
    end
  end

  // Op fields and data that the control bits above qualify
  always_ff @(posedge i_clk) begin
    op_r[S_READ+1] <= i_op;
    for (int s = S_READ + 2; s <= S_OUT; s++) begin
      op_r[s] <= op_r[s-1];
    end

    host_err_r[S_READ+1] <= host_err;
    for (int s = S_READ + 2; s <= S_SEL; s++) begin
      host_err_r[s] <= host_err_r[s-1];
    end
    if (op_host) begin
      cmd_way_r   <= cmd_way_sel;
      cmd_entry_r <= i_cmd.index[CAM_W-1:0];
    end

    key_r[S_KEY] <= key;
    port_r[S_KEY] <= key_desc.port;
    dflt_valid_r[S_KEY] <= key_dflt_valid;
    dflt_handle_r[S_KEY] <= key_dflt_handle;
    for (int s = S_KEY + 1; s <= S_ECC; s++) begin
      key_r[s]  <= key_r[s-1];
      port_r[s] <= port_r[s-1];
    end
    addr_r[S_READ]   <= addr_nxt;
    addr_r[S_READ+1] <= read_addr;
    for (int s = S_READ + 2; s <= S_MATCH; s++) begin
      addr_r[s] <= addr_r[s-1];
    end
    for (int s = S_KEY + 1; s <= S_SEL; s++) begin
      dflt_valid_r[s]  <= dflt_valid_r[s-1];
      dflt_handle_r[s] <= dflt_handle_r[s-1];
    end

    cam_hit_r[S_DATA+1] <= cam_hit;
    cam_index_r[S_DATA+1] <= cam_index;
    cam_handle_r[S_DATA+1] <= cam_handle;
    cam_ones_r[S_DATA+1] <= cam_ones;
    cam_zeros_r[S_DATA+1] <= cam_zeros;
    for (int s = S_DATA + 2; s <= S_MATCH; s++) begin
      cam_hit_r[s] <= cam_hit_r[s-1];
      cam_index_r[s] <= cam_index_r[s-1];
      cam_handle_r[s] <= cam_handle_r[s-1];
      cam_ones_r[s] <= cam_ones_r[s-1];
      cam_zeros_r[s] <= cam_zeros_r[s-1];
    end
  end

  // STAGE 4: ECC DECODE
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < SID_WAYS; w++) begin
      row_r[w] <= sid_way_row_t'(dec_data[w]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r   <= '0;
      uncorr_r <= '0;
    end else begin
      corr_r   <= dec_corr & read_r[S_DATA];
      uncorr_r <= dec_uncorr & read_r[S_DATA];
    end
  end

  // STAGE 5: COMPARE
  // An uncorrectable row still takes part with its raw bits, so a host lookup
  // reports what the row holds. A descriptor that read it gets no handle.
  hm_sid_match u_match (
      .i_row   (row_r),
      .i_row_ok(read_r[S_ECC] & {SID_WAYS{look_r[S_ECC]}}),
      .i_key   (key_r[S_ECC]),
      .i_port  (port_r[S_ECC]),
      .o_narrow(narrow),
      .o_pair  (pair)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      narrow_r <= '0;
      pair_r   <= '0;
    end else begin
      narrow_r <= narrow;
      pair_r   <= pair;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < SID_WAYS; w++) begin
      way_handle_r[w] <= row_r[w].handle;
    end
    ecc_err_r[S_MATCH] <= |uncorr_r;
    for (int s = S_MATCH + 1; s <= S_SEL; s++) begin
      ecc_err_r[s] <= ecc_err_r[s-1];
    end
    if (way_read_r[S_ECC]) begin
      host_row_r <= row_r[cmd_way_r];
    end
  end

  // ECC EVENT
  // Every bad row is counted. The log keeps an uncorrectable row ahead of a
  // corrected one, then the lowest way.
  always_comb begin
    ecc_nxt = '0;
    ecc_count_corr = '0;
    ecc_count_uncorr = '0;
    for (int w = 0; w < SID_WAYS; w++) begin
      ecc_count_corr = ecc_count_corr + ECC_COUNT_W'(corr_r[w]);
      ecc_count_uncorr = ecc_count_uncorr + ECC_COUNT_W'(uncorr_r[w]);
    end
    for (int w = SID_WAYS - 1; w >= 0; w--) begin
      if (corr_r[w] && !(|uncorr_r)) begin
        ecc_nxt.corr   = 1'b1;
        ecc_nxt.uncorr = 1'b0;
        ecc_nxt.index  = INDEX_W'({WAY_W'(w), addr_r[S_ECC][w]});
      end
    end
    for (int w = SID_WAYS - 1; w >= 0; w--) begin
      if (uncorr_r[w]) begin
        ecc_nxt.corr   = 1'b0;
        ecc_nxt.uncorr = 1'b1;
        ecc_nxt.index  = INDEX_W'({WAY_W'(w), addr_r[S_ECC][w]});
      end
    end
    if (ecc_nxt.corr || ecc_nxt.uncorr) begin
      ecc_nxt.tbl = TBL_SID_WAY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc <= '0;
    end else begin
      o_ecc.corr <= ecc_count_corr;
      o_ecc.uncorr <= ecc_count_uncorr;
      o_ecc.last <= ecc_nxt;
    end
  end

  // SCRUB CORRECTION
  // The row of the reported event is kept for the next scrub op.
  assign fix_capture = scrub_r[S_ECC] && ecc_nxt.corr;

  always_comb begin
    fix_way = '0;
    for (int w = SID_WAYS - 1; w >= 0; w--) begin
      if (corr_r[w]) begin
        fix_way = WAY_W'(w);
      end
    end
  end

  hm_scrub_hold #(
      .ADDR_W(WAY_W + ROW_W),
      .DATA_W(ROW_BITS),
      .LAG   (S_ECC - S_READ)
  ) u_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture     (fix_capture),
      .i_capture_addr({fix_way, addr_r[S_ECC][fix_way]}),
      .i_capture_data(row_r[fix_way]),
      .i_write       (way_write),
      .i_write_addr  ({cmd_way_sel, i_cmd.index[ROW_W-1:0]}),
      .i_drain       (drain),
      .o_valid       (fix_valid),
      .o_addr        (fix_addr),
      .o_data        (fix_row)
  );

  // STAGE 6: SELECT
  // Candidate order: pair 0/1, way 0, way 1, pair 2/3, way 2, way 3, CAM.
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

  // Two matches differ when some handle bit is one in one and zero in the other
  always_comb begin
    any_one  = cam_ones_r[S_MATCH];
    any_zero = cam_zeros_r[S_MATCH];
    for (int c = 0; c < NUM_CAND; c++) begin
      any_one |= cand_hit[c] ? cand_handle[c] : '0;
      any_zero |= cand_hit[c] ? ~cand_handle[c] : '0;
    end
    sel_multi = |(any_one & any_zero);
  end

  always_comb begin
    sel_hit = cam_hit_r[S_MATCH];
    sel_in_cam = cam_hit_r[S_MATCH];
    sel_handle = cam_handle_r[S_MATCH];
    sel_loc = (WAY_W + ROW_W)'(cam_index_r[S_MATCH]);
    for (int c = NUM_CAND - 1; c >= 0; c--) begin
      if (cand_hit[c]) begin
        sel_hit = 1'b1;
        sel_in_cam = 1'b0;
        sel_handle = cand_handle[c];
        sel_loc = {cand_way[c], addr_r[S_MATCH][cand_way[c]]};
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

  // STAGE 7: RESULT AND RESPONSE
  always_comb begin
    lookup_res = '0;
    lookup_res.hit = hit_r;
    lookup_res.multi_hit = multi_r;
    lookup_res.in_cam = hit_r && in_cam_r;
    lookup_res.location = hit_r ? $bits(lookup_res.location)'(loc_r) : '0;
    lookup_res.handle = hit_r ? handle_r : '0;
  end

  always_comb begin
    sid_nxt = '0;
    if (desc_r[S_SEL]) begin
      sid_nxt.multi_hit = multi_r;
      sid_nxt.ecc_err   = ecc_err_r[S_SEL];
      if (ecc_err_r[S_SEL]) begin
        sid_nxt.handle_valid = 1'b0;
      end else if (hit_r) begin
        sid_nxt.handle_valid = 1'b1;
        sid_nxt.handle = handle_r;
      end else if (dflt_valid_r[S_SEL]) begin
        sid_nxt.handle_valid = 1'b1;
        sid_nxt.handle = dflt_handle_r[S_SEL];
      end
    end
  end

  assign evt_multi_nxt = desc_r[S_SEL] && multi_r;

  always_comb begin
    rsp_nxt = '0;
    if (host_r[S_SEL]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = host_err_r[S_SEL];
      if (host_look_r[S_SEL]) begin
        rsp_nxt.rdata[LOOKUP_BITS-1:0] = lookup_res;
      end else if (cam_read_r[S_SEL]) begin
        rsp_nxt.rdata[CAM_BITS-1:0] = cam_rdata;
      end else if (way_read_r[S_SEL]) begin
        rsp_nxt.rdata[ROW_BITS-1:0] = host_row_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sid <= '0;
      o_rsp <= '0;
      o_evt_multi_hit <= 1'b0;
    end else begin
      o_sid <= sid_nxt;
      o_rsp <= rsp_nxt;
      o_evt_multi_hit <= evt_multi_nxt;
    end
  end

  always_comb begin
    o_op = op_r[S_OUT];
    o_op.valid = op_valid_r[S_OUT];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ROWS >= 2 && ROWS == (1 << ROW_W))
    else $error("hm_sid: ROWS must be a power of two");
    assert (WAY_W + ROW_W <= $bits(lookup_res.location))
    else $error("hm_sid: ROWS too large for the lookup location");
    assert (HANDLES <= (1 << HANDLE_W))
    else $error("hm_sid: HANDLES beyond the handle width");
    assert (S_KEY + 1 == S_READ && S_SEL + 1 == S_OUT)
    else $error("hm_sid: stage plan does not fit ST_OP and ST_SID_OUT");
  end

  logic outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 1'b0;
    end else if (op_host) begin
      outstanding_r <= 1'b1;
    end else if (o_rsp.valid) begin
      outstanding_r <= 1'b0;
    end
  end

  a_one_cmd_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_host |-> !outstanding_r);
  a_rsp_follows_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.valid |-> outstanding_r);
  a_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_host |-> ##(S_OUT - S_READ) o_rsp.valid);
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rsp.valid |-> (o_rsp == '0));
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (outstanding_r && !o_rsp.valid) |-> $stable(
      i_cmd
  ));
  a_one_op_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({op_desc, op_host, op_scrub}));
  a_no_op_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_busy |-> !i_op.valid);
  a_way_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_re & ram_we) == '0);
  a_sid_only_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sid != '0) |-> (o_op.valid && o_op.kind == OP_DESC && !o_op.malformed));
  a_multi_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_multi_hit == o_sid.multi_hit);
`endif

endmodule
