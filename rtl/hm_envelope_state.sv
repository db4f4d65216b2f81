// Envelope state table: one SECDED row per envelope, write-back and forwarding to the time step and every bucket stage.
module hm_envelope_state
  import hm_pkg::*;
  import hm_envelope_pkg::*;
#(
    parameter  int unsigned ENVELOPES = NUM_ENVELOPES,
    localparam int unsigned ADDR_W    = (ENVELOPES > 1) ? $clog2(ENVELOPES) : 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_busy,
    input logic [INDEX_W-1:0] i_init_idx,

    // Read stage
    input logic              i_read,
    input logic [ADDR_W-1:0] i_read_env,

    // Op flags of the later stages; an op writes the row back when i_st is set
    input logic [S_WB:S_RD+1][ADDR_W-1:0] i_env,
    input logic [S_WB:S_MUL] i_st,
    input logic [S_WB:S_MUL][1:0] i_inj,  // code bits the op flips in its row
    input logic [S_WB:S_MUL] i_fresh,  // the op restarts a lost row, for the assertions
    input logic i_st_now,  // time stage op writes the row, for the assertions

    // Time stage
    output logic [TIME_W-1:0] o_t_base,  // t_last of the youngest older op or the RAM
    output logic              o_hit,     // the op one stage ahead is on this envelope
    output logic              o_corr,    // errors of the row the op really reads
    output logic              o_uncorr,

    // Stage after the time stage
    input logic [TIME_W-1:0] i_t_step,

    // Wavefront: bucket j has its stage at S_WAVE + j and its result in the
    // register of the stage after
    input  logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] i_result,
    output logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] o_bucket,  // bucket j in its stage

    // Write-back stage
    input  logic [ENV_BUCKETS-1:0][BUCKET_W-1:0] i_wb_bucket,
    output logic [     TIME_W-1:0]               o_wb_t
);

  // WRITE-BACK BUS
  logic              wb_st;
  logic [ADDR_W-1:0] wb_env;
  logic [TIME_W-1:0] t_r    [S_MUL:S_WB];

  assign wb_st  = i_st[S_WB];
  assign wb_env = i_env[S_WB];
  assign o_wb_t = t_r[S_WB];

  always_comb begin
    t_r[S_MUL] = i_t_step;
  end

  logic [TIME_W-1:0] t_late_r[S_MUL+1:S_WB];

  always_ff @(posedge i_clk) begin
    t_late_r[S_MUL+1] <= i_t_step;
    for (int s = S_MUL + 2; s <= S_WB; s++) begin
      t_late_r[s] <= t_late_r[s-1];
    end
  end

  for (genvar s = S_MUL + 1; s <= S_WB; s++) begin : g_t
    assign t_r[s] = t_late_r[s];
  end

  // RAM
  logic                           init_wr;
  logic                           we;
  logic       [       ADDR_W-1:0] waddr;
  env_state_t                     wdata;
  logic       [ENV_ST_CODE_W-1:0] wcode;
  logic       [ENV_ST_CODE_W-1:0] wflip;
  logic       [ ENV_ST_ROW_W-1:0] wrow;
  logic       [ ENV_ST_ROW_W-1:0] rrow;

  assign init_wr = i_init_busy && (32'(i_init_idx) < ENVELOPES);
  assign we = init_wr || wb_st;
  assign waddr = init_wr ? ADDR_W'(i_init_idx) : wb_env;

  // The zero row of init has the zero code, so init bypasses the encoder
  always_comb begin
    wdata.t_last = t_r[S_WB];
    for (int k = 0; k < ENV_RANKS; k++) begin
      wdata.c_bucket[k] = i_wb_bucket[k];
      wdata.e_bucket[k] = i_wb_bucket[ENV_RANKS+k];
    end
    wflip = ENV_ST_CODE_W'(i_inj[S_WB]);
  end

  hm_ecc_enc #(
      .DATA_W(ENV_ST_W)
  ) u_enc (
      .i_data(wdata),
      .o_code(wcode)
  );

  assign wrow = init_wr ? '0 : {wcode ^ wflip, wdata};

  hm_ram_2p #(
      .DEPTH(ENVELOPES),
      .WIDTH(ENV_ST_ROW_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_read && !i_init_busy),
      .i_raddr(i_read_env),
      .o_rdata(rrow),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wrow),
      .i_wmask('1)
  );

  // DECODE
  env_state_t dec_st;
  logic       dec_corr;
  logic       dec_uncorr;

  hm_ecc_dec #(
      .DATA_W(ENV_ST_W)
  ) u_dec (
      .i_data  (rrow[ENV_ST_W-1:0]),
      .i_code  (rrow[ENV_ST_ROW_W-1:ENV_ST_W]),
      .o_data  (dec_st),
      .o_corr  (dec_corr),
      .o_uncorr(dec_uncorr)
  );

  // LAST UPDATE TIME
  // At the decode stage the op one stage ahead is still stepping, and the
  // time stage takes it from the feedback of the step. The ops from the
  // product stages to the write-back are searched youngest first, then the
  // write landing while the read was in flight, then the RAM.
  logic              ovr_r;
  logic [TIME_W-1:0] ovr_t_r;
  logic [       1:0] ovr_inj_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_r <= 1'b0;
    end else begin
      ovr_r <= wb_st && (wb_env == i_env[S_RD+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    ovr_t_r   <= t_r[S_WB];
    ovr_inj_r <= i_inj[S_WB];
  end

  logic              found;
  logic [TIME_W-1:0] found_t;
  logic [       1:0] found_inj;
  logic [TIME_W-1:0] base_t_r;
  logic              from_ram_r;
  logic [       1:0] base_inj_r;
  logic              ram_corr_r;
  logic              ram_uncorr_r;

  always_comb begin
    found = ovr_r;
    found_t = ovr_t_r;
    found_inj = ovr_inj_r;
    for (int s = S_WB; s >= S_MUL; s--) begin
      if (i_st[s] && (i_env[s] == i_env[S_DEC])) begin
        found = 1'b1;
        found_t = t_r[s];
        found_inj = i_inj[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    base_t_r <= found ? found_t : dec_st.t_last;
    base_inj_r <= found_inj;
    from_ram_r <= !found;
    ram_corr_r <= dec_corr;
    ram_uncorr_r <= dec_uncorr;
  end

  // The row an op reads is the one its youngest older op writes, so a row
  // written with flipped code bits is reported as the RAM would report it
  logic [1:0] src_inj;

  assign o_hit = i_st[S_MUL] && (i_env[S_MUL] == i_env[S_TIME]);
  assign o_t_base = base_t_r;
  assign src_inj = o_hit ? i_inj[S_MUL] : base_inj_r;
  assign o_corr = (o_hit || !from_ram_r) ? (^src_inj) : ram_corr_r;
  assign o_uncorr = (o_hit || !from_ram_r) ? (&src_inj) : ram_uncorr_r;

  // BUCKETS
  // Each op carries a copy of every bucket up to that bucket's stage. The
  // copy is replaced by the result bus of the bucket (the op leaving the
  // stage) or by the write-back bus when the envelopes match. Every op the
  // result bus can still show is younger than any op the write-back bus
  // brings later, so once the result bus has hit, the write-back bus is
  // ignored. The op one stage ahead is fed back directly in the stage.
  for (genvar j = 0; j < ENV_BUCKETS; j++) begin : g_bucket
    localparam int unsigned STAGE = S_WAVE + j;
    localparam int unsigned BUS = STAGE + 1;

    logic [BUCKET_W-1:0] ram_bucket;
    logic [BUCKET_W-1:0] copy_r     [  S_DEC:STAGE];
    logic                found_r;
    logic                bus_seen_r [S_DEC:STAGE-1];
    logic                hit_r;

    assign ram_bucket = (j < ENV_RANKS) ? dec_st.c_bucket[j%ENV_RANKS]
        : dec_st.e_bucket[j%ENV_RANKS];

    logic [BUCKET_W-1:0] cur    [S_RD+1:STAGE-1];
    logic [BUCKET_W-1:0] next   [S_RD+1:STAGE-1];
    logic                bus_hit[S_RD+1:STAGE-1];
    logic                wb_hit [S_RD+1:STAGE-1];

    always_comb begin
      for (int t = S_RD + 1; t < STAGE; t++) begin
        if (t == S_RD + 1) begin
          cur[t] = i_wb_bucket[j];
          bus_hit[t] = i_st[BUS] && (i_env[BUS] == i_env[t]);
          wb_hit[t] = wb_st && (wb_env == i_env[t]);
        end else begin
          cur[t] = ((t == S_DEC) && !found_r) ? ram_bucket : copy_r[t];
          bus_hit[t] = i_st[BUS] && (i_env[BUS] == i_env[t]);
          wb_hit[t] = wb_st && (wb_env == i_env[t]) && !bus_seen_r[t];
        end
        next[t] = bus_hit[t] ? i_result[j] : wb_hit[t] ? i_wb_bucket[j] : cur[t];
      end
    end

    always_ff @(posedge i_clk) begin
      found_r <= bus_hit[S_RD+1] || wb_hit[S_RD+1];
      bus_seen_r[S_DEC] <= bus_hit[S_RD+1];
      for (int t = S_DEC; t < STAGE - 1; t++) begin
        bus_seen_r[t+1] <= bus_seen_r[t] || bus_hit[t];
      end
      for (int t = S_RD + 1; t < STAGE; t++) begin
        copy_r[t+1] <= next[t];
      end
      hit_r <= i_st[STAGE] && (i_env[STAGE] == i_env[STAGE-1]);
    end

    assign o_bucket[j] = hit_r ? i_result[j] : copy_r[STAGE];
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

  // Reference copies of what the last op on each envelope wrote, kept
  // beside the pipeline: t_last from the time step, each bucket from its
  // stage, and the code bits the op flips in its row.
  logic [TIME_W-1:0] ref_t      [ENVELOPES];
  logic [       1:0] ref_inj    [ENVELOPES];
  logic [TIME_W-1:0] expect_t;
  logic [       1:0] expect_inj;

  always_ff @(posedge i_clk) begin
    if (init_wr) begin
      ref_t[ADDR_W'(i_init_idx)]   <= '0;
      ref_inj[ADDR_W'(i_init_idx)] <= '0;
    end else if (i_st[S_MUL]) begin
      ref_t[i_env[S_MUL]]   <= t_r[S_MUL];
      ref_inj[i_env[S_MUL]] <= i_inj[S_MUL];
    end
  end

  assign expect_t   = o_hit ? t_r[S_MUL] : ref_t[i_env[S_TIME]];
  assign expect_inj = o_hit ? i_inj[S_MUL] : ref_inj[i_env[S_TIME]];

  a_time_sees_older :
  assert property (@(posedge i_clk)
    (i_st_now && !o_uncorr) |-> ((o_hit ? t_r[S_MUL] : o_t_base) == expect_t));
  a_lost_is_injected :
  assert property (@(posedge i_clk)
    (i_st_now && (o_hit || !from_ram_r)) |-> (o_uncorr == (&expect_inj)));
  a_no_op_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !(i_read || wb_st));

  for (genvar j = 0; j < ENV_BUCKETS; j++) begin : g_ref
    localparam int unsigned STAGE = S_WAVE + j;
    localparam int unsigned BUS = STAGE + 1;

    logic [BUCKET_W-1:0] ref_b[ENVELOPES];
    logic [BUCKET_W-1:0] expect_b;

    always_ff @(posedge i_clk) begin
      if (init_wr) begin
        ref_b[ADDR_W'(i_init_idx)] <= '0;
      end else if (i_st[BUS]) begin
        ref_b[i_env[BUS]] <= i_result[j];
      end
    end

    assign expect_b = (i_st[BUS] && (i_env[BUS] == i_env[STAGE])) ? i_result[j]
        : ref_b[i_env[STAGE]];

    a_bucket_sees_older :
    assert property (@(posedge i_clk)
      (i_st[STAGE] && !i_fresh[STAGE]) |-> (o_bucket[j] == expect_b));
  end

  c_time_feedback :
  cover property (@(posedge i_clk) i_st_now && o_hit);
  c_time_search :
  cover property (@(posedge i_clk) i_st_now && !o_hit && !from_ram_r);
  c_override :
  cover property (@(posedge i_clk) ovr_r && i_st[S_MUL]);
  c_result_then_write_back :
  cover property (@(posedge i_clk)
    g_bucket[0].bus_hit[S_DEC] ##1 g_bucket[0].bus_seen_r[S_DEC+1] && wb_st
        && (wb_env == i_env[S_DEC+1]));
`endif

endmodule
