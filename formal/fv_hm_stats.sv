// Formal wrapper of the statistics with a shadow of one chosen counter.
`include "fv_common.svh"

module fv_hm_stats
  import hm_pkg::*;
#(
    parameter int unsigned ROWS = 2,
    localparam int unsigned ROW_IN_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned TRACK_W = 2 + ROW_IN_W + 3
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_upd_req,
    input logic                      i_upd_filter_valid,
    input logic [      ROW_IN_W-1:0] i_upd_filter_row,
    input logic [NUM_FILTER_CNT-1:0] i_upd_filter_inc,
    input logic                      i_upd_meter_valid,
    input logic [      ROW_IN_W-1:0] i_upd_meter_row,
    input logic [               1:0] i_upd_color,
    input logic                      i_upd_sweep,
    input logic                      i_upd_seq_valid,
    input logic [      ROW_IN_W-1:0] i_upd_seq_row,
    input logic [   NUM_SEQ_CNT-1:0] i_upd_seq_inc,
    input logic [    SEQ_LOST_W-1:0] i_upd_seq_lost,
    input logic                      i_upd_ats_valid,
    input logic [      ROW_IN_W-1:0] i_upd_ats_row,
    input logic [   NUM_ATS_CNT-1:0] i_upd_ats_inc,
    input logic                      i_cmd_req,
    input logic                      i_cmd_meter,
    input logic                      i_cmd_seq,
    input logic                      i_cmd_ats,
    input logic [               1:0] i_cmd_kind,
    input logic [        ROW_IN_W:0] i_cmd_row,
    input logic [               2:0] i_cmd_sel,
    input logic [       TRACK_W-1:0] i_track
);

  localparam int unsigned F_STRIDE_LOG2 = 3;
  localparam int unsigned M_STRIDE_LOG2 = 2;
  localparam int unsigned S_STRIDE_LOG2 = 3;
  localparam int unsigned A_STRIDE_LOG2 = 1;
  // Tables of the tracked counter
  localparam logic [1:0] TRACK_FILTER = 2'd0;
  localparam logic [1:0] TRACK_METER = 2'd1;
  localparam logic [1:0] TRACK_SEQ = 2'd2;
  localparam logic [1:0] TRACK_ATS = 2'd3;
  // A command is answered within this many cycles
  localparam int unsigned RSP_LIMIT = 8;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_LIMIT + 1);
  // Flop arrays only: the RAM wrapper maps larger ones to macros
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned S_WORD_W = NUM_SEQ_CNT * CNT_W + ecc_code_w(NUM_SEQ_CNT * CNT_W);

  // DUT SIGNALS
  logic                        init_busy;
  logic                        init_done;
  logic       [   INDEX_W-1:0] init_idx;
  stats_upd_t                  upd;
  op_t                         op;
  cmd_t                        cmd;
  cmd_rsp_t                    rsp;
  ecc_rep_t                    ecc;

  // STIMULUS
  logic                        issue_cmd;
  logic                        issue_upd;
  logic                        cmd_busy_r;
  logic       [ RSP_CNT_W-1:0] cmd_age_r;

  // TRACKED COUNTER
  logic       [           1:0] track_table;
  logic       [           1:0] cmd_table;
  logic       [  ROW_IN_W-1:0] track_row;
  logic       [           2:0] track_sel;
  logic                        track_legal;
  logic       [     CNT_W-1:0] shadow_r;
  logic       [SEQ_LOST_W-1:0] track_add;
  logic                        cmd_is_read;
  logic                        cmd_is_clear;
  logic                        cmd_row_ok;
  logic                        cmd_sel_ok;
  cmd_err_e                    cmd_err_exp;
  logic                        cmd_on_track;
  logic       [           2:0] cmd_sel_used;
  logic                        cleared_r;
  logic                        exp_after_clear_r;
  logic                        exp_track_r;
  logic       [     CNT_W-1:0] exp_value_r;
  cmd_err_e                    exp_err_r;

  if (ROWS * S_WORD_W > FLOP_MAX_BITS) begin : g_size_check
    $error("fv_hm_stats: ROWS too large for a flop array");
  end

  hm_init #(
      .ROWS(ROWS)
  ) u_init (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_busy (init_busy),
      .o_idx  (init_idx),
      .o_done (init_done)
  );

  // OPS
  // One command at a time, as the host interface holds it, and no op in init
  assign issue_cmd = !init_busy && i_cmd_req && !cmd_busy_r;
  assign issue_upd = !init_busy && i_upd_req && !issue_cmd;

  // An update op is a descriptor, or a sweep that brings recovery counts only
  always_comb begin
    op = '0;
    op.valid = issue_cmd || issue_upd;
    if (issue_cmd) begin
      op.kind = OP_HOST;
    end else begin
      op.kind = i_upd_sweep ? OP_SWEEP : OP_DESC;
    end

    upd = '0;
    upd.valid = issue_upd && !i_upd_sweep;
    upd.filter_valid = i_upd_filter_valid;
    upd.filter_id = FILTER_W'(i_upd_filter_row);
    upd.filter_inc = i_upd_filter_inc;
    upd.meter_valid = i_upd_meter_valid;
    upd.meter_id = METER_W'(i_upd_meter_row);
    upd.color = (i_upd_color == 2'd3) ? COLOR_RED : color_e'(i_upd_color);
    upd.seq.valid = issue_upd && i_upd_seq_valid;
    upd.seq.func = SEQ_FN_W'(i_upd_seq_row);
    upd.seq.inc = i_upd_seq_inc;
    upd.seq.lost = i_upd_seq_lost;
    upd.ats.valid = upd.valid && i_upd_ats_valid;
    upd.ats.sched = ATS_W'(i_upd_ats_row);
    upd.ats.inc = i_upd_ats_inc;

    cmd = '0;
    if (i_cmd_ats) begin
      cmd.tbl = TBL_ATS_CNT;
    end else if (i_cmd_seq) begin
      cmd.tbl = TBL_SEQ_CNT;
    end else begin
      cmd.tbl = i_cmd_meter ? TBL_METER_CNT : TBL_FILTER_CNT;
    end
    case (i_cmd_kind)
      2'd0: cmd.op = CMD_READ;
      2'd1: cmd.op = CMD_READ_CLEAR;
      2'd2: cmd.op = CMD_READ_CLEAR;
      default: cmd.op = CMD_WRITE;
    endcase
    if (i_cmd_ats) begin
      cmd.index = (INDEX_W'(i_cmd_row) << A_STRIDE_LOG2) | INDEX_W'(i_cmd_sel[0]);
    end else if (i_cmd_seq) begin
      cmd.index = (INDEX_W'(i_cmd_row) << S_STRIDE_LOG2) | INDEX_W'(i_cmd_sel);
    end else if (i_cmd_meter) begin
      cmd.index = (INDEX_W'(i_cmd_row) << M_STRIDE_LOG2) | INDEX_W'(i_cmd_sel[1:0]);
    end else begin
      cmd.index = (INDEX_W'(i_cmd_row) << F_STRIDE_LOG2) | INDEX_W'(i_cmd_sel);
    end
  end

  hm_stats #(
      .FILTERS  (ROWS),
      .METERS   (ROWS),
      .SEQ_FUNCS(ROWS),
      .ATS_SCHEDS(ROWS)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_busy(init_busy),
      .i_init_idx (init_idx),
      .i_upd      (upd),
      .i_op       (op),
      .i_cmd      (cmd),
      .o_rsp      (rsp),
      .o_ecc      (ecc)
  );

  // COMMAND IN FLIGHT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r <= 1'b0;
      cmd_age_r  <= '0;
    end else if (issue_cmd) begin
      cmd_busy_r <= 1'b1;
      cmd_age_r  <= '0;
    end else if (rsp.valid) begin
      cmd_busy_r <= 1'b0;
    end else if (cmd_busy_r && 32'(cmd_age_r) < RSP_LIMIT) begin
      cmd_age_r <= cmd_age_r + 1'b1;
    end
  end

  // SHADOW COUNTER
  assign track_table = i_track[TRACK_W-1-:2];
  assign track_row   = i_track[3+:ROW_IN_W];
  assign track_sel   = i_track[2:0];

  always_comb begin
    track_legal = (32'(track_row) < ROWS);
    unique case (track_table)
      TRACK_FILTER: track_legal &= (32'(track_sel) < NUM_FILTER_CNT);
      TRACK_METER: track_legal &= (32'(track_sel) < NUM_METER_CNT);
      TRACK_SEQ: track_legal &= (32'(track_sel) < NUM_SEQ_CNT);
      TRACK_ATS: track_legal &= (32'(track_sel) < NUM_ATS_CNT);
      default: track_legal = 1'b0;
    endcase
  end

  // The lost counter grows by the lost count, every other counter by one
  always_comb begin
    track_add = '0;
    unique case (track_table)
      TRACK_METER: begin
        track_add[0] = upd.valid && upd.meter_valid && (upd.meter_id == METER_W'(track_row))
                    && (32'(upd.color) == 32'(track_sel));
      end
      TRACK_SEQ: begin
        if (upd.seq.valid && (upd.seq.func == SEQ_FN_W'(track_row))) begin
          if (32'(track_sel) == SCNT_LOST) begin
            track_add = upd.seq.lost;
          end else begin
            track_add[0] = upd.seq.inc[track_sel];
          end
        end
      end
      TRACK_ATS: begin
        track_add[0] = upd.ats.valid && (upd.ats.sched == ATS_W'(track_row))
                    && upd.ats.inc[track_sel[0]];
      end
      default: begin
        track_add[0] = upd.valid && upd.filter_valid && (upd.filter_id == FILTER_W'(track_row))
                    && upd.filter_inc[track_sel];
      end
    endcase
  end

  // Expected answer of a command, from the interface rules
  assign cmd_is_read = (cmd.op == CMD_READ) || (cmd.op == CMD_READ_CLEAR);
  assign cmd_is_clear = (cmd.op == CMD_READ_CLEAR);
  assign cmd_row_ok = 32'(i_cmd_row) < ROWS;
  assign cmd_table = i_cmd_ats ? TRACK_ATS
      : (i_cmd_seq ? TRACK_SEQ : (i_cmd_meter ? TRACK_METER : TRACK_FILTER));

  always_comb begin
    unique case (cmd_table)
      TRACK_SEQ: cmd_sel_ok = (32'(i_cmd_sel) < NUM_SEQ_CNT);
      TRACK_ATS: cmd_sel_ok = 1'b1;
      TRACK_METER: cmd_sel_ok = (32'(i_cmd_sel[1:0]) < NUM_METER_CNT);
      default: cmd_sel_ok = (32'(i_cmd_sel) < NUM_FILTER_CNT);
    endcase
  end

  // Counter that the command index names
  always_comb begin
    unique case (cmd_table)
      TRACK_ATS: cmd_sel_used = {2'b00, i_cmd_sel[0]};
      TRACK_METER: cmd_sel_used = {1'b0, i_cmd_sel[1:0]};
      default: cmd_sel_used = i_cmd_sel;
    endcase
  end

  always_comb begin
    cmd_err_exp = CERR_NONE;
    if (!cmd_is_read) begin
      cmd_err_exp = CERR_OP;
    end else if (!cmd_row_ok || !cmd_sel_ok) begin
      cmd_err_exp = CERR_INDEX;
    end
  end

  assign cmd_on_track = (cmd_err_exp == CERR_NONE) && (cmd_table == track_table)
                     && (32'(i_cmd_row) == 32'(track_row))
                     && (cmd_sel_used == track_sel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      exp_track_r <= 1'b0;
      exp_value_r <= '0;
      exp_err_r <= CERR_NONE;
      cleared_r <= 1'b0;
      exp_after_clear_r <= 1'b0;
    end else begin
      shadow_r <= shadow_r + CNT_W'(track_add);
      if (issue_cmd) begin
        exp_track_r <= cmd_on_track;
        exp_value_r <= shadow_r;
        exp_err_r <= cmd_err_exp;
        exp_after_clear_r <= cleared_r;
        if (cmd_on_track && cmd_is_clear) begin
          shadow_r  <= '0;
          cleared_r <= 1'b1;
        end
      end
    end
  end

  // PROOF INVARIANTS
  // Induction needs the RAM rows and every op in flight tied to the shadow.
  // An op issued in cycle c writes in c + 4, so the RAM holds the shadow of
  // four cycles ago.
  localparam int unsigned HIST = 6;
  localparam int unsigned RSP_STAGE = 4;
  localparam int unsigned F_SEL_W = $clog2(NUM_FILTER_CNT);
  localparam int unsigned M_SEL_W = $clog2(NUM_METER_CNT);
  localparam int unsigned S_SEL_W = $clog2(NUM_SEQ_CNT);
  localparam int unsigned A_SEL_W = $clog2(NUM_ATS_CNT);

  logic [CNT_W-1:0] shadow_hist_r[1:HIST];
  logic [CNT_W-1:0] shadow_at    [0:HIST];
  logic [ ROWS-1:0] row_written;
  logic [      2:0] cmd_stage;
  logic             cmd_state_ok;
  logic             init_ok;
  logic             join_ok;
  logic             f_fwd_ok;
  logic             f_write_ok;
  logic             f_coded_ok;
  logic             f_clean_ok;
  logic             f_read_ok;
  logic             f_shadow_ok;
  logic             f_cmd_ok;
  logic             m_fwd_ok;
  logic             m_write_ok;
  logic             m_coded_ok;
  logic             m_clean_ok;
  logic             m_read_ok;
  logic             m_shadow_ok;
  logic             m_cmd_ok;
  logic             s_fwd_ok;
  logic             a_fwd_ok;
  logic             s_write_ok;
  logic             a_write_ok;
  logic             s_coded_ok;
  logic             a_coded_ok;
  logic             s_clean_ok;
  logic             a_clean_ok;
  logic             s_read_ok;
  logic             a_read_ok;
  logic             s_shadow_ok;
  logic             a_shadow_ok;
  logic             s_cmd_ok;
  logic             a_cmd_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 1; j <= HIST; j++) begin
        shadow_hist_r[j] <= '0;
      end
    end else begin
      shadow_hist_r[1] <= shadow_r;
      for (int j = 2; j <= HIST; j++) begin
        shadow_hist_r[j] <= shadow_hist_r[j-1];
      end
    end
  end

  always_comb begin
    shadow_at[0] = shadow_r;
    for (int j = 1; j <= HIST; j++) begin
      shadow_at[j] = shadow_hist_r[j];
    end
  end

  for (genvar i = 0; i < ROWS; i++) begin : g_rows
    assign row_written[i] = init_done || (init_busy && (32'(init_idx) > i));
  end

  // A tracked command issued in cycle c is in pipeline stage a + 1 in c + a + 1
  assign cmd_stage = (cmd_busy_r && exp_track_r && 32'(cmd_age_r) < RSP_STAGE)
      ? 3'(cmd_age_r + 1'b1) : '0;

  // Pipeline registers of one counter table, packed for the checker
  `define FV_STATS_PIPE(INST, SEL_BITS, CNT_NUM, SLOT, SLOT_W, TRACKED, PREFIX) \
    fv_hm_stats_pipe #( \
        .ROWS    (ROWS), \
        .COUNTERS(CNT_NUM), \
        .ADD_SLOT(SLOT), \
        .ADD_W   (SLOT_W) \
    ) u_``PREFIX``_pipe ( \
        .i_track      (TRACKED), \
        .i_track_row  (track_row), \
        .i_track_sel  (SEL_BITS'(track_sel)), \
        .i_shadow     (shadow_at), \
        .i_init_done  (init_done), \
        .i_row_written(row_written), \
        .i_cmd_stage  (cmd_stage), \
        .i_cmd_value  (exp_value_r), \
        .i_valid      ({INST.valid_r[6], INST.valid_r[5], INST.valid_r[4], \
                        INST.valid_r[3], INST.valid_r[2], INST.valid_r[1]}), \
        .i_row        (INST.row_r), \
        .i_inc        (INST.inc_r), \
        .i_add        (INST.add_r), \
        .i_clear      (INST.clear_r), \
        .i_sel        (INST.sel_r), \
        .i_inject     (INST.inject_r), \
        .i_data       (INST.data_r), \
        .i_fwd        (INST.fwd_r), \
        .i_ram_row    (INST.ram_row_r), \
        .i_ram_corr   (INST.ram_corr_r), \
        .i_ram_uncorr (INST.ram_uncorr_r), \
        .i_corr       (INST.corr_r), \
        .i_uncorr     (INST.uncorr_r), \
        .i_count      (INST.count_r), \
        .i_mem        (INST.u_ram.g_array.mem), \
        .i_q          (INST.u_ram.g_array.q_r), \
        .i_fwd_d1     (INST.u_ram.fwd_d1_r), \
        .i_fwd_data_d1(INST.u_ram.fwd_data_d1_r), \
        .i_fwd_mask_d1(INST.u_ram.fwd_mask_d1_r), \
        .i_fwd_mask_d2(INST.u_ram.fwd_mask_d2_r), \
        .i_ram_out    (INST.ram_rdata), \
        .i_we         (INST.ram_we), \
        .i_wdata      (INST.ram_wdata), \
        .o_fwd_ok     (PREFIX``_fwd_ok), \
        .o_write_ok   (PREFIX``_write_ok), \
        .o_coded_ok   (PREFIX``_coded_ok), \
        .o_clean_ok   (PREFIX``_clean_ok), \
        .o_read_ok    (PREFIX``_read_ok), \
        .o_shadow_ok  (PREFIX``_shadow_ok), \
        .o_cmd_ok     (PREFIX``_cmd_ok) \
    );

  `FV_STATS_PIPE(u_dut.u_filter_cnt, F_SEL_W, NUM_FILTER_CNT, NUM_FILTER_CNT, 1,
                 track_table == TRACK_FILTER, f)
  `FV_STATS_PIPE(u_dut.u_meter_cnt, M_SEL_W, NUM_METER_CNT, NUM_METER_CNT, 1,
                 track_table == TRACK_METER, m)
  `FV_STATS_PIPE(u_dut.u_seq_cnt, S_SEL_W, NUM_SEQ_CNT, 32'(SCNT_LOST), SEQ_LOST_W,
                 track_table == TRACK_SEQ, s)
  `FV_STATS_PIPE(u_dut.u_ats_cnt, A_SEL_W, NUM_ATS_CNT, NUM_ATS_CNT, 1,
                 track_table == TRACK_ATS, a)
  `undef FV_STATS_PIPE

  always_comb begin
    // A command issued in cycle c is in response stage a + 1 in c + a + 1
    cmd_state_ok = (rsp.valid == (cmd_busy_r && 32'(cmd_age_r) == RSP_STAGE))
                && (32'(cmd_age_r) <= RSP_STAGE)
                && (!exp_track_r || exp_err_r == CERR_NONE)
                && (!(cmd_busy_r && exp_track_r)
                    || exp_value_r == shadow_at[32'(cmd_age_r) + 1]);
    for (int a = 0; a < RSP_STAGE; a++) begin
      cmd_state_ok &= (u_dut.rsp_valid_r[a+1] == (cmd_busy_r && 32'(cmd_age_r) == a));
      if (u_dut.rsp_valid_r[a+1]) begin
        cmd_state_ok &= (u_dut.rsp_err_r[a+1] == exp_err_r);
        cmd_state_ok &= !exp_track_r
            || ((u_dut.rsp_meter_r[a+1] == (track_table == TRACK_METER))
                && (u_dut.rsp_seq_r[a+1] == (track_table == TRACK_SEQ))
                && (u_dut.rsp_ats_r[a+1] == (track_table == TRACK_ATS)));
      end
    end
    init_ok = (init_busy != init_done) && (!init_busy || 32'(init_idx) < ROWS);
    for (int j = 0; j <= HIST; j++) begin
      init_ok &= !init_busy || (shadow_at[j] == '0);
    end
    join_ok = (u_dut.u_ecc_join.out_r.corr == '0) && (u_dut.u_ecc_join.out_r.uncorr == '0)
           && (u_dut.u_ecc_join_fm.out_r.corr == '0) && (u_dut.u_ecc_join_fm.out_r.uncorr == '0)
           && (u_dut.u_ecc_join_sa.out_r.corr == '0) && (u_dut.u_ecc_join_sa.out_r.uncorr == '0);
  end

`ifdef FORMAL
  // DECODER CUT
  // The unbounded tasks cut the SECDED decoders of all four pipelines free and
  // let them pass the word of an op unchanged and without error flags. The
  // solvers cannot follow a code word through the RAM mux, see README.
`ifdef FV_CUT_DECODER
  localparam int unsigned F_DATA_W = NUM_FILTER_CNT * CNT_W;
  localparam int unsigned M_DATA_W = NUM_METER_CNT * CNT_W;
  localparam int unsigned S_DATA_W = NUM_SEQ_CNT * CNT_W;
  localparam int unsigned A_DATA_W = NUM_ATS_CNT * CNT_W;

  always_comb begin
    if (u_dut.u_filter_cnt.valid_r[2]) begin
      assume (u_dut.u_filter_cnt.dec_data == u_dut.u_filter_cnt.ram_rdata[F_DATA_W-1:0]);
      assume (!u_dut.u_filter_cnt.dec_corr && !u_dut.u_filter_cnt.dec_uncorr);
    end
    if (u_dut.u_meter_cnt.valid_r[2]) begin
      assume (u_dut.u_meter_cnt.dec_data == u_dut.u_meter_cnt.ram_rdata[M_DATA_W-1:0]);
      assume (!u_dut.u_meter_cnt.dec_corr && !u_dut.u_meter_cnt.dec_uncorr);
    end
    if (u_dut.u_seq_cnt.valid_r[2]) begin
      assume (u_dut.u_seq_cnt.dec_data == u_dut.u_seq_cnt.ram_rdata[S_DATA_W-1:0]);
      assume (!u_dut.u_seq_cnt.dec_corr && !u_dut.u_seq_cnt.dec_uncorr);
    end
    if (u_dut.u_ats_cnt.valid_r[2]) begin
      assume (u_dut.u_ats_cnt.dec_data == u_dut.u_ats_cnt.ram_rdata[A_DATA_W-1:0]);
      assume (!u_dut.u_ats_cnt.dec_corr && !u_dut.u_ats_cnt.dec_uncorr);
    end
  end
`endif

  // RESET AT START, ONE COUNTER CHOSEN
  `FV_RESET_AT_START(i_rst_n)

  logic [TRACK_W-1:0] track_first_r;
  always_ff @(posedge i_clk) begin
    track_first_r <= i_track;
  end

  always_comb begin
    if (!first_r) begin
      assume (i_track == track_first_r);
    end
    assume (track_legal);
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n && !first_r) begin
      f_read_value : assert (!(rsp.valid && exp_track_r) || rsp.rdata[CNT_W-1:0] == exp_value_r);
      f_read_error : assert (!rsp.valid || rsp.err == exp_err_r);
      f_error_no_data : assert (!rsp.valid || rsp.err == CERR_NONE || rsp.rdata == '0);
      f_rsp_for_cmd : assert (!rsp.valid || cmd_busy_r);
      f_rsp_in_time : assert (32'(cmd_age_r) < RSP_LIMIT);
      f_no_ecc_event : assert (ecc.corr == '0 && ecc.uncorr == '0);
`ifndef FV_NO_LEMMAS
      f_init_state : assert (init_ok);
      f_cmd_state : assert (cmd_state_ok);
      f_join_idle : assert (join_ok);
      f_fwd_state : assert (f_fwd_ok && m_fwd_ok && s_fwd_ok && a_fwd_ok);
      f_write_coded : assert (f_write_ok && m_write_ok && s_write_ok && a_write_ok);
      f_clean_state : assert (f_clean_ok && m_clean_ok && s_clean_ok && a_clean_ok);
`ifndef FV_CUT_DECODER
      f_rows_coded : assert (f_coded_ok && m_coded_ok && s_coded_ok && a_coded_ok);
`endif
      f_read_state : assert (f_read_ok && m_read_ok && s_read_ok && a_read_ok);
      f_shadow_state : assert (f_shadow_ok && m_shadow_ok && s_shadow_ok && a_shadow_ok);
      f_cmd_track : assert (f_cmd_ok && m_cmd_ok && s_cmd_ok && a_cmd_ok);
`endif
    end
  end

  // COVERS
  logic [2:0] track_inc_hist_r;
  always_ff @(posedge i_clk) begin
    track_inc_hist_r <= {track_inc_hist_r[1:0], (track_add != '0) && i_rst_n};
  end

  always_comb begin
    if (i_rst_n && !first_r) begin
      c_clear_after_burst :
      cover (rsp.valid && exp_track_r && exp_value_r == CNT_W'(3) && track_inc_hist_r == '0);
      c_clear_amid_updates :
      cover (issue_cmd && cmd_on_track && cmd_is_clear && track_inc_hist_r[0] && i_upd_req);
      c_back_to_back : cover ((track_add != '0) && track_inc_hist_r == 3'b111);
      c_read_after_clear :
      cover (rsp.valid && exp_track_r && exp_after_clear_r && exp_value_r == CNT_W'(1));
      c_lost_sum :
      cover (rsp.valid && exp_track_r && (track_table == TRACK_SEQ)
          && (32'(track_sel) == SCNT_LOST) && (exp_value_r > CNT_W'(SEQ_HIST_W)));
    end
  end
`else
  // CONCURRENT FORM
  a_read_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rsp.valid && exp_track_r) |-> rsp.rdata[CNT_W-1:0] == exp_value_r);
  a_read_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp.valid |-> rsp.err == exp_err_r);
  a_error_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rsp.valid && rsp.err != CERR_NONE) |-> rsp.rdata == '0);
  a_rsp_for_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp.valid |-> cmd_busy_r);
  a_rsp_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_cmd |-> ##[1:RSP_LIMIT] rsp.valid);
  a_no_ecc_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ecc.corr == '0 && ecc.uncorr == '0);
  a_init_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_ok);
  a_cmd_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_state_ok);
  a_join_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_ok);
  a_fwd_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_fwd_ok && m_fwd_ok && s_fwd_ok && a_fwd_ok);
  a_write_coded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_write_ok && m_write_ok && s_write_ok && a_write_ok);
  a_clean_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_clean_ok && m_clean_ok && s_clean_ok && a_clean_ok);
  a_rows_coded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_coded_ok && m_coded_ok && s_coded_ok && a_coded_ok);
  a_read_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_read_ok && m_read_ok && s_read_ok && a_read_ok);
  a_shadow_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_shadow_ok && m_shadow_ok && s_shadow_ok && a_shadow_ok);
  a_cmd_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_cmd_ok && m_cmd_ok && s_cmd_ok && a_cmd_ok);
`endif

endmodule
