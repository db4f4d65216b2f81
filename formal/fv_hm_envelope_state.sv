// Formal wrapper of the envelope state table: every op steps from the rows the previous ops on its envelope left.
module fv_hm_envelope_state
  import hm_pkg::*;
  import hm_envelope_pkg::*;
#(
    parameter  int unsigned ENVELOPES    = 2,
    parameter  int unsigned ISSUE_CYCLES = 20,  // ops enter in cycles 1 to ISSUE_CYCLES
    parameter  logic [8:0]  CHECK        = '1,  // buckets 0 to 7, and the time in bit 8
    parameter  int unsigned VALUE_W      = 8,   // width of the free results and time steps
    localparam int unsigned ADDR_W       = (ENVELOPES > 1) ? $clog2(ENVELOPES) : 1
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_init_busy,
    input logic [    INDEX_W-1:0]               i_init_idx,
    input logic                                 i_valid,   // an op enters the read stage
    input logic                                 i_st,      // and uses the state row
    input logic [     ADDR_W-1:0]               i_env,
    input logic [    VALUE_W-1:0]               i_t_step,  // time step of the op after the time stage
    input logic [ENV_BUCKETS-1:0][ VALUE_W-1:0] i_result   // bucket j of the op one stage past it
);

  // The table moves values without computing on them, so narrow ones tell
  // apart every row in flight
  logic [TIME_W-1:0] t_step;
  logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] result;

  always_comb begin
    t_step = TIME_W'(i_t_step);
    for (int j = 0; j < ENV_BUCKETS; j++) result[j] = BUCKET_W'(i_result[j]);
  end

  // line[a] holds the op in stage S_RD + 1 + a
  localparam int unsigned DEPTH = S_WB - S_RD;

  typedef struct packed {
    logic                                 st;
    logic [ADDR_W-1:0]                    env;
    logic                                 first;  // no older op used its row
    logic [TIME_W-1:0]                    t_step;
    logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] result;
  } op_rec_t;

  // OPS BY STAGE
  op_rec_t                 line   [DEPTH];
  op_rec_t                 entry;
  logic    [ENVELOPES-1:0] seen_r;
  logic    [       7:0]    cycle_r;

  always_comb begin
    entry = '0;
    entry.st = i_valid && i_st;
    entry.env = i_env;
    entry.first = entry.st && !seen_r[i_env];
  end

  // DUT
  logic [S_WB:S_RD+1][ADDR_W-1:0] env_by_stage;
  logic [S_WB:S_MUL] st_by_stage;
  logic [TIME_W-1:0] t_base;
  logic hit;
  logic corr;
  logic uncorr;
  logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] bucket;
  logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] wb_bucket;
  logic [TIME_W-1:0] wb_t;

  always_comb begin
    for (int s = S_RD + 1; s <= S_WB; s++) env_by_stage[s] = line[s-S_RD-1].env;
    for (int s = S_MUL; s <= S_WB; s++) st_by_stage[s] = line[s-S_RD-1].st;
    // The last bucket's result arrives in the write-back stage itself
    wb_bucket = line[S_WB-S_RD-1].result;
    wb_bucket[ENV_BUCKETS-1] = result[ENV_BUCKETS-1];
  end

  hm_envelope_state #(
      .ENVELOPES(ENVELOPES)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_busy(i_init_busy),
      .i_init_idx (i_init_idx),
      .i_read     (entry.st),
      .i_read_env (entry.env),
      .i_env      (env_by_stage),
      .i_st       (st_by_stage),
      .i_inj      ('0),
      .i_fresh    ('0),
      .i_st_now   (line[S_TIME-S_RD-1].st),
      .o_t_base   (t_base),
      .o_hit      (hit),
      .o_corr     (corr),
      .o_uncorr   (uncorr),
      .i_t_step   (t_step),
      .i_result   (result),
      .o_bucket   (bucket),
      .i_wb_bucket(wb_bucket),
      .o_wb_t     (wb_t)
  );

  // SHADOW ROWS
  // What the ops that passed each stage left, per envelope. The first op
  // on an envelope reads whatever the RAM holds and defines the shadow.
  logic [ENVELOPES-1:0][ENV_BUCKETS-1:0][BUCKET_W-1:0] shadow_b;
  logic [ENVELOPES-1:0][TIME_W-1:0] shadow_t;
  logic [ENVELOPES-1:0][ENV_BUCKETS-1:0][BUCKET_W-1:0] shadow_b_nxt;
  logic [ENVELOPES-1:0][TIME_W-1:0] shadow_t_nxt;

  // Expected values of this cycle
  op_rec_t at_time;
  op_rec_t at_mul;
  op_rec_t at_wb;
  logic want_hit;
  logic [TIME_W-1:0] want_t;
  logic time_ok;
  logic [ENV_BUCKETS-1:0] bucket_ok;
  logic wb_ok;

  always_comb begin
    shadow_b_nxt = shadow_b;
    shadow_t_nxt = shadow_t;
    at_time = line[S_TIME-S_RD-1];
    at_mul = line[S_MUL-S_RD-1];
    at_wb = line[S_WB-S_RD-1];

    // Time stage: the op one stage ahead is fed back, older ops come from
    // the table
    want_hit = at_mul.st && at_mul.env == at_time.env;
    want_t = want_hit ? t_step : shadow_t[at_time.env];
    time_ok = !at_time.st || (hit == want_hit && (hit || at_time.first || t_base == want_t));
    if (at_time.st && at_time.first) shadow_t_nxt[at_time.env] = t_base;
    if (at_mul.st) shadow_t_nxt[at_mul.env] = t_step;

    // Bucket j in its stage: the result of the op one stage ahead, or what
    // the older ops left
    for (int j = 0; j < ENV_BUCKETS; j++) begin
      op_rec_t here;
      op_rec_t ahead;
      logic [BUCKET_W-1:0] want;
      here = line[S_WAVE+j-S_RD-1];
      ahead = line[S_WAVE+j-S_RD];
      want = (ahead.st && ahead.env == here.env) ? result[j] : shadow_b[here.env][j];
      bucket_ok[j] = !here.st || here.first || bucket[j] == want;
      if (here.st && here.first) shadow_b_nxt[here.env][j] = bucket[j];
      if (ahead.st) shadow_b_nxt[ahead.env][j] = result[j];
    end

    // Write-back: the time after the op's step
    wb_ok = !at_wb.st || wb_t == at_wb.t_step;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int a = 0; a < DEPTH; a++) line[a] <= '0;
      seen_r <= '0;
      cycle_r <= '0;
      shadow_b <= '0;
      shadow_t <= '0;
    end else begin
      line[0] <= entry;
      for (int a = 1; a < DEPTH; a++) line[a] <= line[a-1];
      // Record the time step and each result as the op presents them
      line[S_MUL-S_RD].t_step <= t_step;
      for (int j = 0; j < ENV_BUCKETS - 1; j++) begin
        line[S_WAVE+j+1-S_RD].result[j] <= result[j];
      end
      if (entry.st) seen_r[entry.env] <= 1'b1;
      cycle_r <= cycle_r + 8'd1;
      shadow_b <= shadow_b_nxt;
      shadow_t <= shadow_t_nxt;
    end
  end

`ifdef FORMAL
  // ENVIRONMENT
  // Reset in the first cycle only; ops enter in the issue window
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    assume (i_rst_n == !init_r);
    assume (!i_init_busy);
    if (cycle_r >= 8'(ISSUE_CYCLES)) assume (!i_valid);
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n && !init_r) begin
      if (CHECK[8]) begin
        f_time_from_last : assert (time_ok);
        f_write_back_time : assert (wb_ok);
      end
      f_bucket_from_last : assert (&(bucket_ok | ~CHECK[7:0]));
    end
  end
`else
  // CONCURRENT FORM
  a_time_from_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) time_ok);
  a_bucket_from_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &bucket_ok);
  a_write_back_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_ok);
`endif

endmodule
