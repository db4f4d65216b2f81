// Random traffic for the ATS wrappers, so that their properties run as concurrent assertions.

module tb_fv_ats;
  import hm_pkg::*;
  import hm_ats_pkg::*;

  localparam int unsigned SCHEDS = 4;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned RESET_EVERY = 25_000;
  localparam int unsigned AT_STEP = S_STEP - S_CFG;
  localparam int unsigned W = ATS_TIME_W;

  logic                      clk;
  logic                      rst_n;
  logic                      valid;
  op_kind_e                  kind;
  logic     [   INDEX_W-1:0] index;
  logic     [     LEN_W-1:0] length;
  logic                      ats_valid;
  logic     [     ATS_W-1:0] ats_id;
  logic                      act_pass;
  logic                      cmd_load;
  cmd_t                      cmd;
  logic                      ptp_step;
  logic     [ ATS_INC_W-1:0] ats_inc;
  logic                      ats_load;
  logic     [ATS_TIME_W-1:0] ats_load_value;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  fv_hm_ats #(
      .SCHEDS(SCHEDS),
      .GROUPS(GROUPS)
  ) u_fv (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (valid),
      .i_kind          (kind),
      .i_index         (index),
      .i_length        (length),
      .i_ats_valid     (ats_valid),
      .i_ats_id        (ats_id),
      .i_act_pass      (act_pass),
      .i_cmd_load      (cmd_load),
      .i_cmd           (cmd),
      .i_ptp_step      (ptp_step),
      .i_ats_inc       (ats_inc),
      .i_ats_load      (ats_load),
      .i_ats_load_value(ats_load_value)
  );

  // The step alone, on rows around the op's time
  logic        [         W-1:0] step_bet;
  logic        [         W-1:0] step_get;
  logic        [         W-1:0] step_tau;
  logic signed [     AGE_W-1:0] step_age;
  logic        [ ATS_DUR_W-1:0] step_d;
  logic        [ATS_FULL_W-1:0] step_f;
  logic        [ ATS_RES_W-1:0] step_res;
  logic        [           2:0] step_which;

  fv_hm_ats_step u_fv_step (
      .i_clk      (clk),
      .i_bet      (step_bet),
      .i_get      (step_get),
      .i_tau      (step_tau),
      .i_age      (step_age),
      .i_d        (step_d),
      .i_f        (step_f),
      .i_residence(step_res),
      .i_which    (step_which)
  );

  function automatic logic [W-1:0] near(logic [W-1:0] base, int unsigned log2);
    logic [W-1:0] offset;
    offset = {$urandom, $urandom, $urandom} & ((W'(1) << log2) - 1'b1);
    return $urandom_range(1) ? base + offset : base - offset;
  endfunction

  task automatic drive_step();
    logic [ATS_BYTE_TIME_W-1:0] p;
    p = ATS_BYTE_TIME_MIN + ({$urandom, $urandom} % (ATS_BYTE_TIME_MAX - ATS_BYTE_TIME_MIN + 1));
    step_tau = {$urandom, $urandom, $urandom};
    step_age = AGE_W'($urandom_range(9216)) - AGE_W'(1024);
    step_d = ATS_DUR_W'($urandom_range(1518)) * ATS_DUR_W'(p);
    step_f = ATS_FULL_W'($urandom_range(20_000)) * ATS_FULL_W'(p);
    step_res = $urandom_range(3) == 0 ? {$urandom} : $urandom_range(200_000);
    step_bet = near(step_tau, $urandom_range(3) == 0 ? 68 : 40);
    step_get = near(step_tau, $urandom_range(3) == 0 ? 68 : 36);
    step_which = $urandom_range(7);
  endtask

  // STIMULUS
  int unsigned reset_left;
  int unsigned seed;

  function automatic cmd_t rand_cmd();
    cmd_t c;
    ats_cfg_t cfg;
    ats_group_cfg_t gcfg;
    c = '0;
    case ($urandom_range(
        11
    ))
      0, 1, 2: begin
        c.op = CMD_WRITE;
        c.tbl = TBL_ATS_CFG;
        c.index = $urandom_range(SCHEDS - 1);
        cfg.enable = $urandom_range(5) != 0;
        cfg.group_id = $urandom_range(15) == 0 ? GROUPS : $urandom_range(GROUPS - 1);
        cfg.byte_time = $urandom_range(1) ? ATS_BYTE_TIME_MIN + $urandom_range(100_000) :
            ATS_BYTE_TIME_MIN + {$urandom_range(2_000_000), 12'h0};
        cfg.cbs = $urandom_range(15) == 0 ? BURST_MAX + 1'b1 : $urandom_range(6_000);
        c.wdata[CFG_W-1:0] = cfg;
      end
      3, 4: begin
        c.op = CMD_WRITE;
        c.tbl = TBL_ATS_GRP_CFG;
        c.index = $urandom_range(GROUPS - 1);
        gcfg.max_residence = $urandom_range(3) == 0 ? $urandom_range(2_000) :
            $urandom_range(200_000);
        c.wdata[GCFG_W-1:0] = gcfg;
      end
      5, 6: begin
        c.op = $urandom_range(1) ? CMD_READ : CMD_RESET;
        c.tbl = TBL_ATS_ST;
        c.index = $urandom_range(SCHEDS);
        if (c.op == CMD_RESET && $urandom_range(1) == 0) c.inject = $urandom_range(3);
      end
      7, 8: begin
        c.op = $urandom_range(1) ? CMD_READ : CMD_RESET;
        c.tbl = TBL_ATS_GRP_ST;
        c.index = $urandom_range(GROUPS);
        if (c.op == CMD_RESET && $urandom_range(1) == 0) c.inject = $urandom_range(3);
      end
      9: begin
        c.op = CMD_READ;
        c.tbl = $urandom_range(1) ? TBL_ATS_CFG : TBL_ATS_GRP_CFG;
        c.index = $urandom_range(SCHEDS);
      end
      default: begin
        c.op = cmd_op_e'($urandom_range(15));
        c.tbl = table_e'($urandom_range(31));
        c.index = $urandom_range(7);
        c.wdata = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        if (c.tbl inside {TBL_ATS_CFG, TBL_ATS_GRP_CFG} || c.op == CMD_WRITE) c.inject = 2'b00;
        else c.inject = $urandom_range(3);
      end
    endcase
    return c;
  endfunction

  task automatic drive();
    int unsigned pick;
    pick  = $urandom_range(99);
    valid = $urandom_range(9) != 0;
    kind  = OP_DESC;
    if (pick < 8) kind = OP_SWEEP;
    else if (pick < 11) kind = OP_SCRUB;
    else if (pick < 20) kind = OP_HOST;
    index = $urandom_range(SCHEDS + 1);
    length = $urandom_range(3) == 0 ? $urandom_range(16_383) : 64 + $urandom_range(1_454);
    ats_valid = $urandom_range(7) != 0;
    ats_id = $urandom_range(1) ? $urandom_range(1) : $urandom_range(SCHEDS - 1);
    act_pass = $urandom_range(9) != 0;
    cmd_load = $urandom_range(2) == 0;
    cmd = rand_cmd();
    ptp_step = $urandom_range(2_999) == 0;
    ats_load = $urandom_range(4_999) == 0;
    ats_load_value = {$urandom, $urandom, $urandom};
    if ($urandom_range(1_999) == 0)
      ats_inc = ATS_INC_MIN + $urandom_range(ATS_INC_MAX - ATS_INC_MIN);
  endtask

  // COUNTS
  int unsigned frames;
  int unsigned back_to_back;
  int unsigned two_apart;
  int unsigned three_apart;
  int unsigned four_apart;
  int unsigned group_shared;
  int unsigned residence_drops;
  int unsigned lost_rows;
  int unsigned state_reads;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.exp_frame) begin
        frames++;
        if (u_fv.gap_s[u_fv.at_step.sched] == 3'd1) back_to_back++;
        if (u_fv.gap_s[u_fv.at_step.sched] == 3'd2) two_apart++;
        if (u_fv.gap_s[u_fv.at_step.sched] == 3'd3) three_apart++;
        if (u_fv.gap_s[u_fv.at_step.sched] == 3'd4) four_apart++;
        if (u_fv.prev_step_r.frame && u_fv.prev_step_r.group == u_fv.at_step.group &&
            u_fv.prev_step_r.sched != u_fv.at_step.sched) begin
          group_shared++;
        end
      end
      if (u_fv.ats.reason == REASON_RESIDENCE) residence_drops++;
      if (u_fv.at_step.frame && (u_fv.lost_s || u_fv.lost_g)) lost_rows++;
      if (u_fv.rsp.valid && (u_fv.at_wb.read_s || u_fv.at_wb.read_g)) state_reads++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    frames = 0;
    back_to_back = 0;
    two_apart = 0;
    three_apart = 0;
    four_apart = 0;
    group_shared = 0;
    residence_drops = 0;
    lost_rows = 0;
    state_reads = 0;
    rst_n = 1'b0;
    valid = 1'b0;
    kind = OP_DESC;
    index = '0;
    length = '0;
    ats_valid = 1'b0;
    ats_id = '0;
    act_pass = 1'b0;
    cmd_load = 1'b0;
    cmd = '0;
    ptp_step = 1'b0;
    ats_inc = ATS_INC_RESET;
    ats_load = 1'b0;
    ats_load_value = '0;
    reset_left = 4;
    drive_step();
    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (n % RESET_EVERY == RESET_EVERY - 1) reset_left = 1 + $urandom_range(3);
      rst_n = reset_left == 0;
      if (reset_left > 0) reset_left--;
      drive();
      drive_step();
    end
    $display(
        "frames stepped %0d: on the same scheduler 1, 2, 3 and 4 cycles apart %0d, %0d, %0d, %0d,",
        frames, back_to_back, two_apart, three_apart, four_apart);
    $display("back to back on a shared group %0d, residence drops %0d, frames on lost rows %0d,",
             group_shared, residence_drops, lost_rows);
    $display("state reads %0d", state_reads);
    if (back_to_back == 0 || two_apart == 0 || three_apart == 0 || four_apart == 0 ||
        group_shared == 0 || residence_drops == 0 || lost_rows == 0 || state_reads == 0) begin
      $error("the run missed a case it must reach");
    end
    $finish;
  end

endmodule
