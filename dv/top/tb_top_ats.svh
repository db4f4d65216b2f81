// ASYNCHRONOUS TRAFFIC SHAPING: TIME, HOST HELPERS AND CHECKS

localparam logic [15:0] REG_ATS_INC = 16'h0080;
localparam logic [15:0] REG_ATS_TIME_LO = 16'h0084;
localparam logic [15:0] REG_ATS_TIME_MID = 16'h0088;
localparam logic [15:0] REG_ATS_TIME_HI = 16'h008C;

localparam longint unsigned ATS_OCTET_UNITS = 64'd8_000_000_000 << ATS_FRAC;  // 8e9 x 2^20

// TIME MODEL
// The model holds A of the sampled cycle while the monitor applies its ops.
// o_ats_time is checked one cycle late, because the response of a load of
// ATS_TIME_HI shows only in the cycle after the one in which the load holds.
localparam int unsigned ATS_RING = 16;

logic [ATS_TIME_W-1:0] ats_ring[ATS_RING];
longint unsigned ats_samples;
realtime ats_sample_time;
logic [ATS_NS_W-1:0] ats_seen;
bit ats_seen_valid;
longint unsigned ats_time_checks;
longint unsigned ats_time_errors;
longint unsigned ats_loads;
longint unsigned ats_redone;

function automatic void ats_record(logic [ATS_TIME_W-1:0] value);
  ats_ring[ats_samples%ATS_RING] = value;
  ats_samples++;
  ats_sample_time = $realtime;
endfunction

// In a reset cycle: the first cycle after it starts from zero
function automatic void ats_time_reset();
  model.ats.time_reset();
  ats_record('0);
  ats_seen_valid = 0;
endfunction

// After bus_step, before the ops of the sampled cycle
function automatic void ats_time_begin();
  logic [ATS_NS_W-1:0] exp;
  if (ats_seen_valid) begin
    exp = model.ats.now_last[ATS_TIME_W-1:ATS_FRAC];
    ats_time_checks++;
    checks++;
    if (ats_seen != exp) begin
      ats_time_errors++;
      fail($sformatf("o_ats_time %0d in cycle %0d, expected %0d", ats_seen, cycle - 1, exp));
    end
  end
  ats_seen = ats_time;
  ats_seen_valid = 1;
  ats_record(model.ats.now);
endfunction

function automatic void ats_time_end();
  model.ats.advance();
  if (early_model != null) early_model.ats.advance();
  if (late_model != null) late_model.ats.advance();
endfunction

// A PTP step opens the arrival window in the cycle the block sees it
function automatic void ats_ptp_step();
  model.ats.step();
  if (early_model != null) early_model.ats.step();
  if (late_model != null) late_model.ats.step();
endfunction

// BVALID of a register write in the sampled cycle
function automatic void ats_reg_written(logic [15:0] addr, logic [31:0] data);
  bit ok;
  case (addr)
    REG_ATS_INC: model.ats.inc_written(data);
    REG_ATS_TIME_LO: model.ats.held_lo = data;
    REG_ATS_TIME_MID: model.ats.held_mid = data;
    REG_ATS_TIME_HI: begin
      ats_loads++;
      ats_redone += model.ats.undo_last.valid;
      ok = model.ats.load(data[7:0]);
      if (model.ats.step_valid && ats_samples > 0) ats_ring[(ats_samples-1)%ATS_RING] = model.ats.now_last;
      check(ok, "a frame or command used the ATS time in the cycle in which a load took hold");
    end
    default: ;
  endcase
endfunction

// A read samples its register two cycles before RVALID. In the time step of
// the RVALID edge the monitor may or may not have sampled that cycle yet.
function automatic logic [ATS_TIME_W-1:0] ats_read_sample();
  longint unsigned back;
  back = ats_sample_time == $realtime ? 3 : 2;
  return ats_ring[(ats_samples-back)%ATS_RING];
endfunction

function automatic void ats_reg_read(logic [15:0] addr, logic [31:0] data);
  logic [31:0] exp;
  case (addr)
    REG_ATS_INC: exp = model.ats.inc;
    REG_ATS_TIME_LO: exp = model.ats.read_lo(ats_read_sample());
    REG_ATS_TIME_MID: exp = model.ats.read_mid();
    REG_ATS_TIME_HI: exp = model.ats.read_hi();
    default: return;
  endcase
  check(data == exp, $sformatf("read of 0x%04h: 0x%08h, expected 0x%08h", addr, data, exp));
endfunction

// The ATS time of the sampled cycle, for tests that aim at it
function automatic logic [ATS_TIME_W-1:0] ats_now();
  return model.ats.now;
endfunction

function automatic logic [ATS_NS_W-1:0] ats_now_ns();
  return model.ats.now[ATS_TIME_W-1:ATS_FRAC];
endfunction

initial begin
  ats_samples = 0;
  ats_sample_time = 0;
  ats_seen_valid = 0;
  ats_time_checks = 0;
  ats_time_errors = 0;
  ats_loads = 0;
  ats_redone = 0;
end

// CHECKS AND REPORT
// The model's own checks on its exact times, and what it decided. A reset
// of the block starts a new model, so its figures are taken before.
longint unsigned ats_checked[hm_ref_ats::CHECK_KINDS];
longint unsigned ats_violations[hm_ref_ats::CHECK_KINDS];
longint unsigned ats_outcomes[hm_ref_ats::OUT_KINDS];

function automatic void ats_harvest();
  foreach (model.ats.notes[i]) fail({"ATS model: ", model.ats.notes[i]});
  if (model.ats.violation_count() > model.ats.notes.size()) begin
    fail($sformatf("ATS model: %0d violations in all", model.ats.violation_count()));
  end
  foreach (ats_checked[i]) begin
    ats_checked[i] += model.ats.checked[i];
    ats_violations[i] += model.ats.violations[i];
  end
  foreach (ats_outcomes[i]) ats_outcomes[i] += model.ats.outcomes[i];
endfunction

function automatic void ats_finish();
  hm_ref_ats::outcome_e k;
  hm_ref_ats::check_e c;
  string line;
  ats_harvest();
  line = "";
  for (int i = 0; i < hm_ref_ats::OUT_KINDS; i++) begin
    k = hm_ref_ats::outcome_e'(i);
    line = {line, $sformatf(" %s=%0d", k.name(), ats_outcomes[i])};
  end
  $display("MEASURE %s ats%s", test_name, line);
  line = "";
  for (int i = 0; i < hm_ref_ats::CHECK_KINDS; i++) begin
    c = hm_ref_ats::check_e'(i);
    line = {line, $sformatf(" %s=%0d/%0d", c.name(), ats_checked[i], ats_violations[i])};
  end
  $display("MEASURE %s ats_checks%s time_checks=%0d loads=%0d loads_redone=%0d", test_name, line,
           ats_time_checks, ats_loads, ats_redone);
endfunction

initial begin
  foreach (ats_checked[i]) begin
    ats_checked[i] = 0;
    ats_violations[i] = 0;
  end
  foreach (ats_outcomes[i]) ats_outcomes[i] = 0;
end
