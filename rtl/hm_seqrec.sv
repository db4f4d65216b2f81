// Sequence recovery: map, configuration and state tables, the recovery step and its outcome.
module hm_seqrec
  import hm_pkg::*;
  import hm_seqrec_pkg::*;
#(
    parameter int unsigned HANDLES = NUM_HANDLES,
    parameter int unsigned FUNCS   = NUM_SEQ_FUNCS
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_init_busy,
    input  logic     [   INDEX_W-1:0] i_init_idx,
    input  op_t                       i_op_sid,
    input  sid_res_t                  i_sid,
    input  op_t                       i_op_ats,
    input  logic                      i_ats_pass,
    input  cmd_t                      i_cmd,
    input  logic     [TICK_DIV_W-1:0] i_tick_div,
    output logic     [    TICK_W-1:0] o_tick,
    output seq_res_t                  o_seq,
    output cmd_rsp_t                  o_rsp,
    output ecc_rep_t                  o_ecc,
    output logic                      o_evt_latent
);

  localparam int unsigned ADDR_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  if (S_MAP != ST_SID_OUT || S_DEC != ST_ATS_OUT || S_WB != ST_SEQ_OUT) begin : g_stage_check
    $error("recovery stages do not line up with the pipeline stages of hm_pkg");
  end

  // Fields of the ops that the unit leaves to other units
  logic unused_inputs;
  assign unused_inputs = ^{i_op_ats.port, i_op_ats.time_ns, i_op_ats.local_ns, i_op_ats.in_range,
      i_op_ats.malformed, i_op_ats.length, i_op_ats.pcp, i_op_ats.dei, i_op_ats.index,
      i_op_sid.port, i_op_sid.time_ns, i_op_sid.local_ns, i_op_sid.in_range, i_op_sid.length,
      i_op_sid.pcp, i_op_sid.dei, i_op_sid.seq_valid, i_op_sid.seq_num, i_sid.multi_hit,
      i_sid.ecc_err};

  // COMMAND DECODE
  // The command bus is held from issue to response, so later stages read it
  // directly and only the decode travels with the op.
  seq_map_t                 cmd_map;
  seq_cfg_t                 cmd_cfg;
  logic                     op_desc;
  logic                     op_host;
  logic                     op_sweep;
  logic                     op_scrub;
  logic                     lookup;
  logic                     cmd_on_map;
  logic                     cmd_on_cfg;
  logic                     cmd_on_st;
  logic                     host_mine;
  logic                     cmd_read;
  logic                     cmd_write;
  logic                     cmd_clear;
  logic                     cmd_reset;
  logic                     cfg_in_range;
  cmd_err_e                 cmd_err;
  logic                     host_ok;
  seq_kind_e                kind_in;
  logic      [SEQ_FN_W-1:0] func_in;

  assign cmd_map = seq_map_t'(i_cmd.wdata[MAP_W-1:0]);
  assign cmd_cfg = seq_cfg_t'(i_cmd.wdata[CFG_W-1:0]);
  assign op_desc = i_op_sid.valid && (i_op_sid.kind == OP_DESC);
  assign op_host = i_op_sid.valid && (i_op_sid.kind == OP_HOST);
  assign op_sweep = i_op_sid.valid && (i_op_sid.kind == OP_SWEEP);
  assign op_scrub = i_op_sid.valid && (i_op_sid.kind == OP_SCRUB);
  assign lookup = op_desc && !i_op_sid.malformed && i_sid.handle_valid
      && (32'(i_sid.handle) < HANDLES);
  assign cmd_on_map = (i_cmd.tbl == TBL_SEQ_MAP);
  assign cmd_on_cfg = (i_cmd.tbl == TBL_SEQ_CFG);
  assign cmd_on_st = (i_cmd.tbl == TBL_SEQ_ST);
  assign host_mine = op_host && (cmd_on_map || cmd_on_cfg || cmd_on_st);
  assign cmd_read = (i_cmd.op == CMD_READ);
  assign cmd_write = (i_cmd.op == CMD_WRITE);
  assign cmd_clear = (i_cmd.op == CMD_CLEAR);
  assign cmd_reset = (i_cmd.op == CMD_RESET);

  always_comb begin
    cfg_in_range = (cmd_cfg.hist_len >= SEQ_HIST_LEN_W'(SEQ_HIST_MIN))
        && (cmd_cfg.hist_len <= SEQ_HIST_LEN_W'(SEQ_HIST_W))
        && (cmd_cfg.reset_ticks >= SEQ_PERIOD_W'(SEQ_PERIOD_MIN));
    if (cmd_cfg.lat_en) begin
      cfg_in_range = cfg_in_range && (cmd_cfg.lat_paths >= SEQ_PATHS_W'(2))
          && (cmd_cfg.lat_test_ticks >= SEQ_PERIOD_W'(SEQ_PERIOD_MIN))
          && (cmd_cfg.lat_reset_ticks >= SEQ_PERIOD_W'(SEQ_PERIOD_MIN));
    end
  end

  // The host interface checks these too; a refused command changes nothing
  always_comb begin
    cmd_err = CERR_NONE;
    if (cmd_on_map) begin
      if (!cmd_read && !cmd_write) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= HANDLES) begin
        cmd_err = CERR_INDEX;
      end else if (cmd_write && cmd_map.valid && (32'(cmd_map.func) >= FUNCS)) begin
        cmd_err = CERR_RANGE;
      end
    end else if (cmd_on_cfg) begin
      if (!cmd_read && !cmd_write) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= FUNCS) begin
        cmd_err = CERR_INDEX;
      end else if (cmd_write && !cfg_in_range) begin
        cmd_err = CERR_RANGE;
      end
    end else if (cmd_on_st) begin
      if (!cmd_read && !cmd_clear && !cmd_reset) begin
        cmd_err = CERR_OP;
      end else if (32'(i_cmd.index) >= FUNCS) begin
        cmd_err = CERR_INDEX;
      end
    end
  end

  assign host_ok = host_mine && (cmd_err == CERR_NONE);

  always_comb begin
    kind_in = SEQ_KIND_NONE;
    if (lookup) begin
      kind_in = SEQ_KIND_LOOKUP;
    end else if (op_sweep && (32'(i_op_sid.index) < FUNCS)) begin
      kind_in = SEQ_KIND_VISIT;
    end else if (op_scrub && (32'(i_op_sid.index) < FUNCS)) begin
      kind_in = SEQ_KIND_SCRUB;
    end else if (host_ok && cmd_on_cfg) begin
      kind_in = cmd_write ? SEQ_KIND_CFG_WRITE : SEQ_KIND_CFG_READ;
    end else if (host_ok && cmd_on_st) begin
      if (cmd_clear) begin
        kind_in = SEQ_KIND_ST_CLEAR;
      end else if (cmd_reset) begin
        kind_in = SEQ_KIND_ST_RESET;
      end else begin
        kind_in = SEQ_KIND_ST_READ;
      end
    end
  end

  assign func_in = op_host ? SEQ_FN_W'(i_cmd.index) : SEQ_FN_W'(i_op_sid.index);

  // MAP
  seq_map_t map_row;
  logic     map_uncorr;
  ecc_evt_t map_evt;

  hm_seqrec_map #(
      .HANDLES(HANDLES)
  ) u_map (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_busy  (i_init_busy),
      .i_init_idx   (i_init_idx),
      .i_lookup     (lookup),
      .i_handle     (i_sid.handle),
      .i_host_read  (host_ok && cmd_on_map && cmd_read),
      .i_host_write (host_ok && cmd_on_map && cmd_write),
      .i_cmd_index  (i_cmd.index),
      .i_cmd_row    (cmd_map),
      .i_inject     (i_cmd.inject),
      .i_scrub      (op_scrub),
      .i_scrub_index(i_op_sid.index),
      .o_row        (map_row),
      .o_uncorr     (map_uncorr),
      .o_evt        (map_evt)
  );

  // OP PIPELINE
  // The function of a descriptor is known once its map row is decoded.
  seq_kind_e                kind_r     [   S_MAP+1:S_STEP];
  logic      [SEQ_FN_W-1:0] func_r     [   S_MAP+1:S_STEP];
  logic                     map_bad_r  [S_MAP_OUT+1:S_DEC];
  logic                     host_r     [   S_MAP+1:S_STEP];
  cmd_err_e                 host_err_r;
  seq_kind_e                kind_found;
  logic      [SEQ_FN_W-1:0] func_found;
  logic                     map_bad;

  always_comb begin
    kind_found = kind_r[S_MAP_OUT];
    func_found = func_r[S_MAP_OUT];
    map_bad = 1'b0;
    if (kind_r[S_MAP_OUT] == SEQ_KIND_LOOKUP) begin
      kind_found = SEQ_KIND_NONE;
      func_found = map_row.func;
      map_bad = map_uncorr;
      if (!map_uncorr && map_row.valid && (32'(map_row.func) < FUNCS)) begin
        kind_found = SEQ_KIND_FRAME;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = S_MAP + 1; s <= S_STEP; s++) begin
        kind_r[s] <= SEQ_KIND_NONE;
        host_r[s] <= 1'b0;
      end
      for (int s = S_MAP_OUT + 1; s <= S_DEC; s++) begin
        map_bad_r[s] <= 1'b0;
      end
    end else begin
      kind_r[S_MAP+1] <= kind_in;
      host_r[S_MAP+1] <= host_mine;
      for (int s = S_MAP + 2; s <= S_STEP; s++) begin
        kind_r[s] <= kind_r[s-1];
        host_r[s] <= host_r[s-1];
      end
      kind_r[S_MAP_OUT+1] <= kind_found;
      map_bad_r[S_MAP_OUT+1] <= map_bad;
      for (int s = S_MAP_OUT + 2; s <= S_DEC; s++) begin
        map_bad_r[s] <= map_bad_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    func_r[S_MAP+1] <= func_in;
    for (int s = S_MAP + 2; s <= S_STEP; s++) begin
      func_r[s] <= func_r[s-1];
    end
    func_r[S_MAP_OUT+1] <= func_found;
  end

  // One command runs at a time, so its error waits here for the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_err_r <= CERR_NONE;
    end else if (host_mine) begin
      host_err_r <= cmd_err;
    end
  end

  // CONFIGURATION
  // Configuration reads and writes take the op's own slot two stages ahead of
  // the state read, so the row is registered when the state row comes out.
  function automatic logic reads_cfg(seq_kind_e kind);
    return (kind == SEQ_KIND_FRAME) || (kind == SEQ_KIND_VISIT) || (kind == SEQ_KIND_SCRUB)
        || (kind == SEQ_KIND_CFG_READ) || (kind == SEQ_KIND_ST_READ)
        || (kind == SEQ_KIND_ST_CLEAR) || (kind == SEQ_KIND_ST_RESET);
  endfunction

  seq_cfg_t cfg_row;
  logic     cfg_corr;
  logic     cfg_uncorr;

  hm_seqrec_cfg #(
      .FUNCS(FUNCS)
  ) u_cfg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx (i_init_idx),
      .i_read     (reads_cfg(kind_r[S_CFG])),
      .i_write    (kind_r[S_CFG] == SEQ_KIND_CFG_WRITE),
      .i_addr     (ADDR_W'(func_r[S_CFG])),
      .i_cmd_cfg  (cmd_cfg),
      .i_inject   (i_cmd.inject),
      .i_out_scrub(kind_r[S_CFG_OUT] == SEQ_KIND_SCRUB),
      .o_cfg      (cfg_row),
      .o_corr     (cfg_corr),
      .o_uncorr   (cfg_uncorr)
  );

  // STATE RAM
  logic                       init_wr;
  logic                       rd_st;
  logic       [   ADDR_W-1:0] rd_addr;
  logic                       st_we;
  logic       [   ADDR_W-1:0] st_waddr;
  seq_state_t                 st_wdata;
  logic       [ST_CODE_W-1:0] st_wcode;
  logic       [ ST_ROW_W-1:0] st_wrow;
  logic       [ ST_ROW_W-1:0] st_rdata;
  logic                       wb_we_r;
  logic       [ SEQ_FN_W-1:0] wb_func_r;
  seq_state_t                 wb_state_r;
  logic       [          1:0] wb_inject_r;

  assign init_wr = i_init_busy && (32'(i_init_idx) < FUNCS);
  assign rd_st = !i_init_busy && (kind_r[S_RD] != SEQ_KIND_NONE);
  assign rd_addr = ADDR_W'(func_r[S_RD]);
  assign st_we = init_wr || wb_we_r;
  assign st_waddr = init_wr ? ADDR_W'(i_init_idx) : ADDR_W'(wb_func_r);
  assign st_wdata = init_wr ? seq_reset_row() : wb_state_r;

  hm_ecc_enc #(
      .DATA_W(ST_W)
  ) u_st_enc (
      .i_data(st_wdata),
      .o_code(st_wcode)
  );

  assign st_wrow = {st_wcode ^ ST_CODE_W'(init_wr ? 2'b00 : wb_inject_r), st_wdata};

  hm_ram_2p #(
      .DEPTH(FUNCS),
      .WIDTH(ST_ROW_W)
  ) u_st_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rd_st),
      .i_raddr(rd_addr),
      .o_rdata(st_rdata),
      .i_we   (st_we),
      .i_waddr(st_waddr),
      .i_wdata(st_wrow),
      .i_wmask('1)
  );

  // DECODE STAGE
  seq_kind_e               dec_kind;
  logic       [  ST_W-1:0] st_dec_data;
  logic                    st_dec_corr;
  logic                    st_dec_uncorr;
  seq_cfg_t                dec_cfg;
  logic                    dec_steps;
  logic       [TICK_W-1:0] dec_tick;
  logic       [TICK_W-1:0] dec_arm_test;
  logic       [TICK_W-1:0] dec_arm_reset;
  seq_state_t              dec_lost_row;

  assign dec_kind = kind_r[S_DEC];

  hm_ecc_dec #(
      .DATA_W(ST_W)
  ) u_st_dec (
      .i_data  (st_rdata[ST_W-1:0]),
      .i_code  (st_rdata[ST_ROW_W-1:ST_W]),
      .o_data  (st_dec_data),
      .o_corr  (st_dec_corr),
      .o_uncorr(st_dec_uncorr)
  );

  // A configuration write goes on with the row it writes
  assign dec_cfg   = (dec_kind == SEQ_KIND_CFG_WRITE) ? cmd_cfg : cfg_row;
  assign dec_steps = (dec_kind == SEQ_KIND_FRAME) ? i_ats_pass : (dec_kind != SEQ_KIND_NONE);

  hm_seqrec_tick #(
      .LAG(S_DEC)
  ) u_tick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tick_div (i_tick_div),
      .o_tick     (o_tick),
      .o_tick_late(dec_tick)
  );

  assign dec_arm_test  = dec_tick + TICK_W'(dec_cfg.lat_test_ticks);
  assign dec_arm_reset = dec_tick + TICK_W'(dec_cfg.lat_reset_ticks);

  // A lost row restarts in the reset state, armed only when the
  // configuration can be trusted.
  always_comb begin
    dec_lost_row = seq_reset_row();
    if (dec_cfg.lat_en && !cfg_uncorr) begin
      dec_lost_row.lat_run = 1'b1;
      dec_lost_row.lat_test_tick = dec_arm_test;
      dec_lost_row.lat_reset_tick = dec_arm_reset;
    end
  end

  // STEP STAGE REGISTERS
  seq_kind_e                 step_kind;
  logic      [ SEQ_FN_W-1:0] step_func;
  logic                      step_steps_r;
  logic                      step_map_drop_r;  // passed with a lost map row
  seq_cfg_t                  step_cfg_r;
  logic                      step_cfg_corr_r;
  logic                      step_cfg_bad_r;
  logic      [   TICK_W-1:0] step_tick_r;
  logic      [   TICK_W-1:0] step_arm_test_r;
  logic      [   TICK_W-1:0] step_arm_reset_r;
  logic                      step_seq_valid_r;
  logic      [SEQ_NUM_W-1:0] step_seq_num_r;

  assign step_kind = kind_r[S_STEP];
  assign step_func = func_r[S_STEP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_steps_r <= 1'b0;
      step_map_drop_r <= 1'b0;
      step_cfg_corr_r <= 1'b0;
      step_cfg_bad_r <= 1'b0;
    end else begin
      step_steps_r <= dec_steps;
      step_map_drop_r <= map_bad_r[S_DEC] && i_ats_pass;
      step_cfg_corr_r <= cfg_corr;
      step_cfg_bad_r <= cfg_uncorr;
    end
  end

  always_ff @(posedge i_clk) begin
    step_cfg_r <= dec_cfg;
    step_tick_r <= dec_tick;
    step_arm_test_r <= dec_arm_test;
    step_arm_reset_r <= dec_arm_reset;
    step_seq_valid_r <= i_op_ats.seq_valid;
    step_seq_num_r <= i_op_ats.seq_num;
  end

  // STEP
  seq_state_t                   step_state;
  logic                         step_st_corr;
  logic                         step_st_uncorr;
  logic                         step_frame;
  logic                         step_visit;
  logic                         step_arm;
  logic                         step_reset;
  logic                         step_clear;
  logic       [            1:0] step_inject;
  seq_state_t                   next_state;
  logic                         next_drop;
  reason_e                      next_reason;
  logic                         next_recovered;
  logic       [NUM_SEQ_CNT-1:0] next_inc;
  logic       [ SEQ_LOST_W-1:0] next_lost;
  logic                         next_latent;

  assign step_frame = (step_kind == SEQ_KIND_FRAME) && step_steps_r && !step_cfg_bad_r;
  assign step_visit = (step_kind == SEQ_KIND_VISIT) && !step_cfg_bad_r;
  assign step_arm = (step_kind == SEQ_KIND_CFG_WRITE);
  assign step_reset = (step_kind == SEQ_KIND_ST_RESET);
  assign step_clear = (step_kind == SEQ_KIND_ST_CLEAR);
  assign step_inject = (step_reset || step_clear) ? i_cmd.inject : '0;

  hm_seqrec_step u_step (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_state    (step_state),
      .i_cfg      (step_cfg_r),
      .i_tick     (step_tick_r),
      .i_frame    (step_frame),
      .i_visit    (step_visit),
      .i_arm      (step_arm),
      .i_arm_test (step_arm_test_r),
      .i_arm_reset(step_arm_reset_r),
      .i_reset    (step_reset),
      .i_clear    (step_clear),
      .i_seq_valid(step_seq_valid_r),
      .i_seq_num  (step_seq_num_r),
      .o_state    (next_state),
      .o_drop     (next_drop),
      .o_reason   (next_reason),
      .o_recovered(next_recovered),
      .o_inc      (next_inc),
      .o_lost     (next_lost),
      .o_latent   (next_latent)
  );

  // FORWARDING
  hm_seqrec_fwd u_fwd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_use     (kind_r[S_RD+1] != SEQ_KIND_NONE),
      .i_rd_func    (func_r[S_RD+1]),
      .i_dec_use    (dec_kind != SEQ_KIND_NONE),
      .i_dec_func   (func_r[S_DEC]),
      .i_dec_state  (seq_state_t'(st_dec_data)),
      .i_dec_corr   (st_dec_corr),
      .i_dec_uncorr (st_dec_uncorr),
      .i_lost_row   (dec_lost_row),
      .i_step_writes(step_steps_r),
      .i_step_func  (step_func),
      .i_step_inject(step_inject),
      .i_next_state (next_state),
      .i_wb_we      (wb_we_r),
      .i_wb_func    (wb_func_r),
      .i_wb_state   (wb_state_r),
      .i_wb_inject  (wb_inject_r),
      .o_state      (step_state),
      .o_corr       (step_st_corr),
      .o_uncorr     (step_st_uncorr)
  );

  // WRITE-BACK
  // Every op that reaches the step writes its row back, unchanged for a
  // read or a scrub, so a lost row is rewritten by the op that finds it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_we_r <= 1'b0;
      wb_inject_r <= '0;
    end else begin
      wb_we_r <= step_steps_r;
      wb_inject_r <= step_inject;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_func_r  <= step_func;
    wb_state_r <= next_state;
  end

  // OUTCOME
  // The update is marked valid without the OR of the counter field, which
  // comes last out of the step. A frame always counts its verdict or a
  // missing number, and a visit can only count the two timeouts.
  seq_res_t seq_nxt;
  seq_res_t seq_r;
  logic     latent_r;
  logic     counts;

  always_comb begin
    seq_nxt = '0;
    counts  = 1'b0;
    if ((step_kind == SEQ_KIND_FRAME) && step_steps_r) begin
      if (step_cfg_bad_r) begin
        seq_nxt.drop   = 1'b1;
        seq_nxt.reason = REASON_ECC;
      end else begin
        seq_nxt.drop = next_drop;
        seq_nxt.reason = next_reason;
        seq_nxt.recovered = next_recovered;
        seq_nxt.upd.inc = next_inc;
        seq_nxt.upd.lost = next_lost;
        counts = 1'b1;
      end
    end else if (step_map_drop_r) begin
      seq_nxt.drop   = 1'b1;
      seq_nxt.reason = REASON_ECC;
    end else if (step_visit) begin
      seq_nxt.upd.inc = next_inc;
      counts = next_inc[SCNT_RESETS] || next_inc[SCNT_LATENT_RESETS];
    end
    seq_nxt.upd.valid = counts;
    if (counts) begin
      seq_nxt.upd.func = step_func;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
      latent_r <= 1'b0;
    end else begin
      seq_r <= seq_nxt;
      latent_r <= next_latent;
    end
  end

  assign o_seq = seq_r;
  assign o_evt_latent = latent_r;

  // ECC EVENTS
  ecc_evt_t cfg_evt_nxt;
  ecc_evt_t cfg_evt_r;
  ecc_evt_t st_evt_nxt;
  ecc_evt_t st_evt_r;
  ecc_rep_t rows_rep;

  always_comb begin
    cfg_evt_nxt = '0;
    st_evt_nxt  = '0;
    if (step_steps_r) begin
      cfg_evt_nxt.corr = step_cfg_corr_r;
      cfg_evt_nxt.uncorr = step_cfg_bad_r;
      cfg_evt_nxt.tbl = TBL_SEQ_CFG;
      cfg_evt_nxt.index = INDEX_W'(step_func);
      st_evt_nxt.corr = step_st_corr;
      st_evt_nxt.uncorr = step_st_uncorr;
      st_evt_nxt.tbl = TBL_SEQ_ST;
      st_evt_nxt.index = INDEX_W'(step_func);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_evt_r <= '0;
      st_evt_r  <= '0;
    end else begin
      cfg_evt_r <= cfg_evt_nxt;
      st_evt_r  <= st_evt_nxt;
    end
  end

  hm_ecc_join u_rows_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(ecc_rep_of(st_evt_r)),
      .i_evt_b(ecc_rep_of(cfg_evt_r)),
      .o_evt  (rows_rep)
  );

  hm_ecc_join u_map_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(rows_rep),
      .i_evt_b(ecc_rep_of(map_evt)),
      .o_evt  (o_ecc)
  );

  // RESPONSE
  // The map row of a read is kept from its decode to the response.
  seq_map_t rsp_map_r;
  cmd_rsp_t rsp_nxt;
  cmd_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (host_r[S_MAP_OUT]) begin
      rsp_map_r <= map_row;
    end
  end

  always_comb begin
    rsp_nxt = '0;
    if (host_r[S_STEP]) begin
      rsp_nxt.valid = 1'b1;
      rsp_nxt.err   = host_err_r;
      if ((host_err_r == CERR_NONE) && cmd_read) begin
        if (cmd_on_map) begin
          rsp_nxt.rdata = DATA_W'(rsp_map_r);
        end else if (cmd_on_cfg) begin
          rsp_nxt.rdata = DATA_W'(step_cfg_r);
        end else begin
          rsp_nxt.rdata = DATA_W'(step_state);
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

  assign o_rsp = rsp_r;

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

  // Host command in flight
  logic host_in_flight;
  logic rsp_due;

  hm_assert_track #(
      .DEPTH(S_WB - S_MAP)
  ) u_assert_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (host_mine),
      .o_delayed(rsp_due)
  );

  always_comb begin
    host_in_flight = 1'b0;
    for (int s = S_MAP + 1; s <= S_STEP; s++) begin
      host_in_flight |= host_r[s];
    end
    host_in_flight |= o_rsp.valid;
  end

  a_no_op_in_init :
  assert property (@(posedge i_clk)
    i_init_busy |-> !(i_op_sid.valid || i_op_ats.valid || wb_we_r));
  a_one_command :
  assert property (@(posedge i_clk) host_mine |-> !host_in_flight);
  a_rsp_per_command :
  assert property (@(posedge i_clk) o_rsp.valid == rsp_due);
  a_rsp_idle_zero :
  assert property (@(posedge i_clk) !o_rsp.valid |-> (o_rsp == '0));
  a_seq_idle_zero :
  assert property (@(posedge i_clk)
    !(o_seq.drop || o_seq.recovered || o_seq.upd.valid) |-> (o_seq == '0));
  a_seq_drop_reason :
  assert property (@(posedge i_clk)
    o_seq.drop == (o_seq.reason != REASON_NONE));
  a_seq_update_counts :
  assert property (@(posedge i_clk)
    o_seq.upd.valid == (o_seq.upd.inc != '0));
  a_seq_lost_counted :
  assert property (@(posedge i_clk)
    o_seq.upd.inc[SCNT_LOST] == (o_seq.upd.lost != '0));
  a_latent_with_step :
  assert property (@(posedge i_clk) o_evt_latent |-> $past(
      step_frame || step_visit
  ));

  // The late op is the same op, and a frame reaches recovery only with a pass
  a_late_op_matches :
  assert property (@(posedge i_clk)
    (dec_kind != SEQ_KIND_NONE) |-> (i_op_ats.valid && (i_op_ats.kind == (
        ((dec_kind == SEQ_KIND_FRAME) ? OP_DESC
        : (dec_kind == SEQ_KIND_VISIT) ? OP_SWEEP
        : (dec_kind == SEQ_KIND_SCRUB) ? OP_SCRUB : OP_HOST)))));
  a_pass_is_descriptor :
  assert property (@(posedge i_clk)
    i_ats_pass |-> (i_op_ats.valid && (i_op_ats.kind == OP_DESC)));
  a_late_index :
  assert property (@(posedge i_clk)
    ((dec_kind == SEQ_KIND_VISIT) || (dec_kind == SEQ_KIND_SCRUB))
        |-> (SEQ_FN_W'(i_op_ats.index) == func_r[S_DEC]));

  // Reference copy of what each function last had written, kept beside the
  // pipeline to check that the step sees exactly its older ops.
  seq_state_t ref_state   [FUNCS];
  seq_state_t expect_state;

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      ref_state[ADDR_W'(i_init_idx)] <= seq_reset_row();
    end else if (wb_we_r) begin
      ref_state[ADDR_W'(wb_func_r)] <= wb_state_r;
    end
  end

  assign expect_state = (wb_we_r && (wb_func_r == step_func)) ? wb_state_r
      : ref_state[ADDR_W'(step_func)];

  a_step_sees_older :
  assert property (@(posedge i_clk)
    ((step_kind != SEQ_KIND_NONE) && !step_st_uncorr) |-> (step_state == expect_state));
  a_lost_row_rewritten :
  assert property (@(posedge i_clk)
    (step_steps_r && step_st_uncorr) |=> (wb_we_r && (wb_inject_r == '0 || $past(
      step_reset || step_clear
  ))));

  c_frame_on_frame :
  cover property (@(posedge i_clk)
    step_frame && wb_we_r && (wb_func_r == step_func));
  c_lost_state :
  cover property (@(posedge i_clk) step_steps_r && step_st_uncorr);
`endif

endmodule
