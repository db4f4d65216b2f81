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
  localparam int unsigned CAM_BITS = $bits(sid_cam_row_t);
  localparam int unsigned DESC_W = $bits(desc_t);
  localparam int unsigned DESC_DATA_W = (DESC_W < DATA_W) ? DESC_W : DATA_W;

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
  logic [SID_WAYS-1:0][ROW_W-1:0] hash_r;
  logic host_row_r;
  logic [ROW_W-1:0] host_index_r;
  logic [SID_WAYS-1:0][ROW_W-1:0] way_addr;
  logic [SID_WAYS-1:0][ROW_W-1:0] addr_r[S_READ+1:S_MATCH];

  // OP DECODE
  logic op_desc;
  logic op_host;
  logic op_scrub;
  logic scrub_read;
  logic way_read;
  logic way_write;
  logic host_lookup;
  logic cam_write;
  logic lookup;
  logic [WAY_W-1:0] cmd_way_sel;
  logic [CAM_W-1:0] cmd_entry;
  logic [SID_WAYS-1:0][ROW_W-1:0] read_addr;

  logic op_valid_r[S_READ+1:S_OUT];
  op_t op_r[S_READ+1:S_OUT];
  logic desc_r[S_READ+1:S_SEL];
  logic look_r[S_READ+1:S_ECC];
  logic [SID_WAYS-1:0] read_r[S_READ+1:S_ECC];
  logic scrub_r[S_READ+1:S_ECC];

  // WAYS
  logic [SID_WAYS-1:0] ram_re;
  sid_way_row_t row_r[SID_WAYS];
  logic [SID_WAYS-1:0] corr_r;
  logic [SID_WAYS-1:0] uncorr_r;

  // SCRUB WRITE-BACK
  logic drain;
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

  // MATCH AND SELECT
  logic [SID_WAYS-1:0] narrow;
  logic [SID_WAYS/2-1:0] pair;
  logic ecc_err_r[S_MATCH:S_SEL];
  logic hit_r;
  logic multi_r;
  logic in_cam_r;
  logic [WAY_W+ROW_W-1:0] loc_r;
  logic [HANDLE_W-1:0] handle_r;

  // OUTPUT
  sid_res_t sid_nxt;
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

  // The hash and the command row are registered apart and chosen in the read
  // stage. A mux ahead of one register would put the hold buffers of the
  // command input on the end of the hash path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_row_r <= 1'b0;
    end else begin
      host_row_r <= host_row_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    hash_r <= hash_row;
    host_index_r <= i_cmd.index[ROW_W-1:0];
  end

  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      way_addr[w] = host_row_r ? host_index_r : hash_r[w];
    end
  end

  // STAGE 2: OP DECODE
  assign op_desc = i_op.valid && (i_op.kind == OP_DESC) && !i_op.malformed;
  assign op_scrub = i_op.valid && (i_op.kind == OP_SCRUB);
  assign scrub_read = op_scrub && (32'(i_op.index) < ROWS);
  assign lookup = (op_desc || host_lookup) && fn_on_r[S_READ];

  hm_sid_host #(
      .ROWS  (ROWS),
      .S_READ(S_READ),
      .S_ECC (S_ECC),
      .S_SEL (S_SEL)
  ) u_host (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_host_op  (i_op.valid && (i_op.kind == OP_HOST)),
      .i_cmd      (i_cmd),
      .o_op_host  (op_host),
      .o_way_read (way_read),
      .o_way_write(way_write),
      .o_lookup   (host_lookup),
      .o_cam_write(cam_write),
      .o_way      (cmd_way_sel),
      .o_cam_entry(cmd_entry),
      .i_row      (row_r),
      .i_hit      (hit_r),
      .i_multi    (multi_r),
      .i_in_cam   (in_cam_r),
      .i_loc      (loc_r),
      .i_handle   (handle_r),
      .i_cam_row  (cam_rdata),
      .o_rsp      (o_rsp)
  );

  // WAY ACCESS
  // Every op owns the RAMs in its read stage, so a host write never meets a
  // lookup.
  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      read_addr[w] = op_scrub ? i_op.index[ROW_W-1:0] : way_addr[w];
    end
  end

  hm_sid_ways #(
      .ROWS(ROWS)
  ) u_ways (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_busy (i_init_busy),
      .i_init_idx  (i_init_idx),
      .i_lookup    (lookup),
      .i_host_read (way_read),
      .i_host_write(way_write),
      .i_host_way  (cmd_way_sel),
      .i_host_row  (sid_way_row_t'(i_cmd.wdata[ROW_BITS-1:0])),
      .i_inject    (i_cmd.inject),
      .i_scrub_read(scrub_read),
      .i_drain     (drain),
      .i_drain_addr(fix_addr),
      .i_drain_row (fix_row),
      .i_read_addr (read_addr),
      .i_data_read (read_r[S_DATA]),
      .o_read      (ram_re),
      .o_row       (row_r),
      .o_corr      (corr_r),
      .o_uncorr    (uncorr_r)
  );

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
      .i_raddr (cmd_entry),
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
      for (int s = S_READ + 2; s <= S_SEL; s++) begin
        desc_r[s] <= desc_r[s-1];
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

    key_r[S_KEY] <= key;
    port_r[S_KEY] <= key_desc.port;
    dflt_valid_r[S_KEY] <= key_dflt_valid;
    dflt_handle_r[S_KEY] <= key_dflt_handle;
    for (int s = S_KEY + 1; s <= S_ECC; s++) begin
      key_r[s]  <= key_r[s-1];
      port_r[s] <= port_r[s-1];
    end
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
    ecc_err_r[S_MATCH] <= |uncorr_r;
    for (int s = S_MATCH + 1; s <= S_SEL; s++) begin
      ecc_err_r[s] <= ecc_err_r[s-1];
    end
  end

  // ERROR REPORT AND SCRUB WRITE-BACK
  // A host write of any way takes the write data that the ways share.
  logic [SID_WAYS-1:0] way_busy;

  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      way_busy[w] = i_init_busy || lookup || scrub_read || way_write
          || (way_read && (cmd_way_sel == WAY_W'(w)));
    end
  end

  hm_sid_ecc #(
      .ROWS     (ROWS),
      .SCRUB_LAG(S_ECC - S_READ)
  ) u_ecc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_corr      (corr_r),
      .i_uncorr    (uncorr_r),
      .i_row       (row_r),
      .i_addr      (addr_r[S_ECC]),
      .i_scrub     (scrub_r[S_ECC]),
      .i_way_busy  (way_busy),
      .i_host_write(way_write),
      .i_host_addr ({cmd_way_sel, i_cmd.index[ROW_W-1:0]}),
      .o_drain     (drain),
      .o_drain_addr(fix_addr),
      .o_drain_row (fix_row),
      .o_ecc       (o_ecc)
  );

  // STAGE 6: SELECT
  hm_sid_select #(
      .ROWS(ROWS)
  ) u_select (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_narrow    (narrow),
      .i_pair      (pair),
      .i_row       (row_r),
      .i_addr      (addr_r[S_MATCH]),
      .i_cam_hit   (cam_hit_r[S_MATCH]),
      .i_cam_index (cam_index_r[S_MATCH]),
      .i_cam_handle(cam_handle_r[S_MATCH]),
      .i_cam_ones  (cam_ones_r[S_MATCH]),
      .i_cam_zeros (cam_zeros_r[S_MATCH]),
      .o_hit       (hit_r),
      .o_multi     (multi_r),
      .o_in_cam    (in_cam_r),
      .o_loc       (loc_r),
      .o_handle    (handle_r)
  );

  // STAGE 7: RESULT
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sid <= '0;
      o_evt_multi_hit <= 1'b0;
    end else begin
      o_sid <= sid_nxt;
      o_evt_multi_hit <= evt_multi_nxt;
    end
  end

  always_comb begin
    o_op = op_r[S_OUT];
    o_op.valid = op_valid_r[S_OUT];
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
    assert (ROWS >= 2 && ROWS == (1 << ROW_W))
    else $error("hm_sid: ROWS must be a power of two");
    assert (HANDLES <= (1 << HANDLE_W))
    else $error("hm_sid: HANDLES beyond the handle width");
    assert (S_KEY + 1 == S_READ && S_SEL + 1 == S_OUT)
    else $error("hm_sid: stage plan does not fit ST_OP and ST_SID_OUT");
  end

  a_one_op_kind :
  assert property (@(posedge i_clk) $onehot0({op_desc, op_host, op_scrub}));
  a_no_op_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !i_op.valid);
  a_sid_only_desc :
  assert property (@(posedge i_clk)
    (o_sid != '0) |-> (o_op.valid && o_op.kind == OP_DESC && !o_op.malformed));
  a_multi_event :
  assert property (@(posedge i_clk) o_evt_multi_hit == o_sid.multi_hit);
  a_no_handle_on_error :
  assert property (@(posedge i_clk) o_sid.ecc_err |-> !o_sid.handle_valid);
  a_lookup_on_every_way :
  assert property (@(posedge i_clk) look_r[S_ECC] |-> (read_r[S_ECC] == '1));
`endif

endmodule
