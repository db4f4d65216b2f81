// ENVELOPES: TIMELINE, HOST HELPERS AND CHECKS

localparam int unsigned ENV_PATHS = 3;  // envelope, across a disable, standalone
localparam int unsigned ENV_REACH_MAX = 8;

longint unsigned env_prev_local;  // T_local of the cycle before
longint unsigned env_outcome_base[hm_ref_env::OUT_KINDS][ENV_RANKS];
longint unsigned env_behind_base[ENV_PATHS][ENV_REACH_MAX+1][2];
longint unsigned env_violation_base;
longint unsigned env_bound_base;
longint unsigned env_flow_base;
longint unsigned env_state_reads;

initial begin
  env_prev_local = 0;
  foreach (env_outcome_base[i, k]) env_outcome_base[i][k] = 0;
  foreach (env_behind_base[i, j, l]) env_behind_base[i][j][l] = 0;
  env_violation_base = 0;
  env_bound_base = 0;
  env_flow_base = 0;
  env_state_reads = 0;
end

// TIMELINE
// The model takes the dispatch cycle and local time of the ops of each
// sampled cycle, and the jump of the local time in a strobe cycle.
function automatic void env_cycle_begin();
  model.env.trace = trace;
  model.op_cycle  = cycle;
  model.op_local  = ptp_now();
  if (early_model != null) begin
    early_model.op_cycle = cycle;
    early_model.op_local = ptp_now();
  end
  if (late_model != null) begin
    late_model.op_cycle = cycle;
    late_model.op_local = ptp_now();
  end
endfunction

function automatic void env_strobe();
  model.env.strobe(ptp_now(), env_prev_local);
  if (early_model != null) early_model.env.strobe(ptp_now(), env_prev_local);
  if (late_model != null) late_model.env.strobe(ptp_now(), env_prev_local);
endfunction

function automatic void env_cycle_end();
  env_prev_local = ptp_now();
endfunction

// MODEL CHECKS AND OUTCOMES
// A reset of the block starts a new model, so its figures are taken before.
function automatic void env_harvest();
  foreach (model.env.notes[i]) fail({"envelope model: ", model.env.notes[i]});
  if (model.env.violations > model.env.notes.size()) begin
    fail($sformatf("envelope model: %0d violations in all", model.env.violations));
  end
  foreach (env_outcome_base[i, k]) env_outcome_base[i][k] += model.env.outcomes[i][k];
  foreach (env_behind_base[i, j, l]) env_behind_base[i][j][l] += model.env.behind[i][j][l];
  env_violation_base += model.env.violations;
  env_bound_base += model.env.bound_checks;
  env_flow_base += model.env.flow_checks;
  model.env.notes.delete();
  model.env.violations   = 0;
  model.env.bound_checks = 0;
  model.env.flow_checks  = 0;
  foreach (model.env.outcomes[i, k]) model.env.outcomes[i][k] = 0;
  foreach (model.env.behind[i, j, l]) model.env.behind[i][j][l] = 0;
endfunction

// Outcome count of one member, or of all with k below zero
function automatic longint unsigned env_outcome(hm_ref_env::outcome_e kind, int k = -1);
  longint unsigned sum;
  sum = 0;
  for (int r = 0; r < ENV_RANKS; r++) begin
    if (k < 0 || k == r) sum += env_outcome_base[kind][r] + model.env.outcomes[kind][r];
  end
  return sum;
endfunction

function automatic longint unsigned env_behind(int unsigned path, int unsigned distance,
                                               bit latched);
  return env_behind_base[path][distance][latched] + model.env.behind[path][distance][latched];
endfunction

task automatic env_require(hm_ref_env::outcome_e kind, int k, string what);
  check(env_outcome(kind, k) > 0, k < 0 ? $sformatf("no %s", what) : $sformatf(
        "no %s on member %0d", what, k));
endtask

task automatic env_require_ranks(hm_ref_env::outcome_e kind, string what);
  for (int k = 0; k < ENV_RANKS; k++) env_require(kind, k, what);
endtask

function automatic void env_finish();
  hm_ref_env::outcome_e kind;
  string line;
  env_harvest();
  line = "";
  for (int i = 0; i < hm_ref_env::OUT_KINDS; i++) begin
    kind = hm_ref_env::outcome_e'(i);
    if (env_outcome(kind) > 0) line = {line, $sformatf(" %s=%0d", kind.name(), env_outcome(kind))};
  end
  if (line != "") $display("MEASURE %s envelope%s", test_name, line);
  if (env_flow_base > 0 || env_state_reads > 0) begin
    $display("MEASURE %s envelope_checks flows=%0d bounds=%0d violations=%0d state_reads=%0d",
             test_name, env_flow_base, env_bound_base, env_violation_base, env_state_reads);
  end
endfunction

// HOST HELPERS
function automatic meter_cfg_t mef_row(longint unsigned cir, int unsigned cbs, longint unsigned eir,
                                       int unsigned ebs, bit coupling = 0);
  /*verilator no_inline_task*/
  meter_cfg_t cfg;
  cfg = meter_cfg(MODE_MEF, cir, cbs, eir, ebs);
  cfg.coupling = coupling;
  return cfg;
endfunction

function automatic env_cfg_t env_row(bit cf0, longint unsigned cir_max, longint unsigned eir_max);
  /*verilator no_inline_task*/
  env_cfg_t row;
  row.cf0 = cf0;
  for (int k = 0; k < ENV_RANKS; k++) begin
    row.member[k].cir_max = RATE_W'(cir_max);
    row.member[k].eir_max = RATE_W'(eir_max);
  end
  return row;
endfunction

task automatic env_commit(int unsigned e, env_cfg_t row, bit enable, bit refill,
                          cmd_err_e exp_err = CERR_NONE);
  logic [DATA_W-1:0] data;
  data = DATA_W'(row);
  data[$bits(env_cfg_t)] = enable;
  data[COMMIT_REFILL_BIT] = refill;
  simple_cmd(CMD_COMMIT, TBL_ENV_CFG, e, data, DATA_W, exp_err);
endtask

task automatic env_reset(int unsigned e);
  simple_cmd(CMD_RESET, TBL_ENV_ST, 2 * e + $urandom_range(1), '0, 0, CERR_NONE);
endtask

// Both parts of the state against the model at the reads' dispatch. A row
// that the read itself restarts has no known value.
task automatic env_state_check(int unsigned e, bit may_be_lost = 0);
  cmd_err_e              err;
  logic     [DATA_W-1:0] rdata;
  for (int part = 0; part < 2; part++) begin
    host_cmd(CMD_READ, TBL_ENV_ST, 2 * e + part, '0, part == 0 ? DATA_WORDS : 2, err, rdata);
    checks++;
    if (err != CERR_NONE) begin
      fail($sformatf("read of envelope %0d part %0d gave %s", e, part, err.name()));
    end else if (!cmd_exp_valid) begin
      if (!may_be_lost) fail($sformatf("envelope %0d part %0d: no known state", e, part));
    end else begin
      env_state_reads++;
      for (int lane = 0; lane < (part == 0 ? 2 * ENV_RANKS : 1); lane++) begin
        if (rdata[64*lane+:64] != cmd_exp_data[64*lane+:64]) begin
          bucket_mismatches++;
          fail($sformatf(
               "envelope %0d %s: %0d, expected %0d",
               e,
               part == 1 ? "t_last" : $sformatf(
                   "%s bucket of member %0d", lane < ENV_RANKS ? "C" : "E", lane % ENV_RANKS
               ),
               rdata[64*lane+:64],
               cmd_exp_data[64*lane+:64]
               ));
          if (errors <= ERROR_PRINT_LIMIT) env_describe(e);
        end
      end
    end
  end
endtask

// Context of a mismatch: the coupling flags and rates of the group
function automatic void env_describe(int unsigned e);
  meter_cfg_t row;
  $display("  envelope %0d enable %0d cf0 %0d", e, model.env.enable[e], model.env.cfg[e].cf0);
  for (int k = 0; k < ENV_RANKS; k++) begin
    row = model.meter.cfg(4 * e + k);
    $display("  member %0d cir %0d cbs %0d eir %0d ebs %0d coupling %0d cir_max %0d eir_max %0d",
             k, row.cir, row.cbs, row.eir, row.ebs, row.coupling,
             model.env.cfg[e].member[k].cir_max, model.env.cfg[e].member[k].eir_max);
  end
endfunction

task automatic env_cfg_check(int unsigned e);
  logic [DATA_W-1:0] rdata;
  table_read(TBL_ENV_CFG, e, $bits(env_cfg_t) + 1, rdata);
endtask

// Counters and own rows of every member, and the envelope's state
task automatic env_group_check(int unsigned e);
  for (int k = 0; k < ENV_RANKS; k++) begin
    for (int c = 0; c < NUM_METER_CNT; c++) counter_check(TBL_METER_CNT, (4 * e + k) * 4 + c);
    for (int c = 0; c < NUM_FILTER_CNT; c++) counter_check(TBL_FILTER_CNT, (4 * e + k) * 8 + c);
    meter_state_check(4 * e + k);
  end
  env_state_check(e);
  env_cfg_check(e);
endtask

// Member k of envelope e is stream, filter and meter 4e + k
task automatic env_member_setup(int unsigned e, int unsigned k, meter_cfg_t row,
                                int unsigned max_sdu = 0, int gate = -1);
  stream_setup(4 * e + k, 1, filter_cfg(max_sdu, 0, gate, 4 * e + k));
  meter_commit(4 * e + k, row, 1);
endtask

task automatic env_group_setup(int unsigned e, meter_cfg_t rows[ENV_RANKS], env_cfg_t row);
  for (int k = 0; k < ENV_RANKS; k++) env_member_setup(e, k, rows[k]);
  env_commit(e, row, 1, 0);
endtask

function automatic desc_t env_desc(int unsigned e, int unsigned k);
  return stream_desc(4 * e + k, 1);
endfunction
