// RESET AND INITIALIZATION
localparam int unsigned INIT_LIMIT = 20_000;
localparam int unsigned DRAIN_LIMIT = 50_000;

int unsigned pair_tag_next;
longint unsigned window_cycle;
longint unsigned window_dispatched;
real measured_mpps;

// The monitor resets the model in the first cycle of internal reset. This
// returns right before the first cycle after it.
task automatic reset_dut(int unsigned length);
  rst_n <= 0;
  repeat (length) @(posedge clk);
  rst_n <= 1;
  to_first_cycle();
endtask

task automatic wait_init();
  logic [31:0] status;
  int unsigned polls;
  polls = 0;
  do begin
    reg_read(REG_STATUS, status);
    polls++;
  end while (!status[0] && polls < INIT_LIMIT);
  check(status[0], "initialization did not end");
endtask

// Default port setup: null identification for plain frames and IP
// identification on every field for IPv4 and IPv6
function automatic port_cfg_t default_port_cfg();
  /*verilator no_inline_task*/
  port_cfg_t cfg;
  cfg = '0;
  cfg.fn_other = SID_FN_NULL;
  cfg.fn_ipv4 = SID_FN_IP;
  cfg.fn_ipv6 = SID_FN_IP;
  cfg.ip_mask = 8'hFF;
  return cfg;
endfunction

task automatic start_block();
  reset_dut(4);
  wait_init();
  for (int p = 0; p < NUM_PORTS; p++) set_port_cfg(p, default_port_cfg());
endtask

// STREAMS
// Field values are scrambled from the identifier, so that keys differ in
// many bits as real addresses do; the hashes are linear and would fold
// keys that differ only in a counter onto few rows.
function automatic logic [31:0] scramble(int unsigned id, int unsigned salt);
  /*verilator no_inline_task*/
  logic [31:0] x;
  x = 32'(id) * 32'h9E37_79B1 + 32'(salt) * 32'h85EB_CA6B;
  x = x ^ (x >> 15);
  x = x * 32'hC2B2_AE35;
  return x ^ (x >> 13);
endfunction

// Distinct keys from an identifier; kind 0 plain, 1 IPv4, 2 IPv6
function automatic desc_t stream_desc(int unsigned id, int unsigned kind);
  /*verilator no_inline_task*/
  desc_t d;
  d = '0;
  d.length = MIN_FRAME;
  d.pcp = id % NUM_PRIOS;
  d.vlan_tagged = 1;
  d.vid = 12'(scramble(id, 1));
  d.da = {16'h0200 | 16'(scramble(id, 2) & 32'hFEFF), scramble(id, 3)};
  d.sa = {16'h0400, scramble(id, 4)};
  d.l3_type = kind == 1 ? L3_IPV4 : kind == 2 ? L3_IPV6 : L3_NONE;
  if (kind == 2) begin
    d.src_ip = {32'h20010db8, scramble(id, 5), scramble(id, 6), scramble(id, 7)};
    d.dst_ip = {32'h20010db8, scramble(id, 8), scramble(id, 9), scramble(id, 10)};
  end else begin
    d.src_ip = {96'd0, scramble(id, 5)};
    d.dst_ip = {96'd0, scramble(id, 8)};
  end
  d.dscp = 6'(scramble(id, 11));
  d.ip_proto = 8'd17;
  d.l4_valid = 1;
  d.src_port = 16'(scramble(id, 12));
  d.dst_port = 16'd319;
  return d;
endfunction

function automatic logic [KEY_W-1:0] key_of(desc_t d, int unsigned port);
  sid_fn_e fn;
  return hm_ref_sid::build_key(d, model.sid.port_cfg[port], fn);
endfunction

// Places a key in the first free way (or way pair for a wide key), else in
// the first free CAM entry. Returns 0 when there is no room.
int unsigned moves;

// Moves a narrow entry out of row r of way w into a free row of another
// way, avoiding row keep_r of way keep_w: copy first, then delete.
task automatic sid_free_row(int unsigned w, int unsigned r, int unsigned keep_w,
                            int unsigned keep_r);
  sid_way_row_t             occupant;
  logic         [KEY_W-1:0] occupant_key;
  int unsigned              target;
  occupant = model.sid.way_row[w][r];
  if (!occupant.valid || occupant.wide) return;
  occupant_key = KEY_W'(occupant.key_half);
  for (int other = 0; other < SID_WAYS; other++) begin
    target = model.sid.row_of(other, occupant_key);
    if (other != w && !(other == keep_w && target == keep_r) &&
        !model.sid.way_row[other][target].valid) begin
      table_write(TBL_SID_WAY, other * ROWS + target, DATA_W'(occupant), $bits(sid_way_row_t));
      table_write(TBL_SID_WAY, w * ROWS + r, '0, $bits(sid_way_row_t));
      moves++;
      return;
    end
  end
endtask

task automatic sid_place(logic [KEY_W-1:0] key, logic [HANDLE_W-1:0] handle,
                         logic [NUM_PORTS-1:0] port_mask, output bit placed,
                         input bit allow_move = 0);
  sid_way_row_t row;
  sid_way_row_t high;
  sid_cam_row_t cam;
  int unsigned  r0;
  int unsigned  r1;
  placed = 0;
  row = '0;
  row.valid = 1;
  row.port_mask = port_mask;
  row.handle = handle;
  if (key[KEY_W-1:HALF_KEY_W] == '0) begin
    for (int w = 0; w < SID_WAYS && !placed; w++) begin
      r0 = model.sid.row_of(w, key);
      if (!model.sid.way_row[w][r0].valid) begin
        row.key_half = key[HALF_KEY_W-1:0];
        table_write(TBL_SID_WAY, w * ROWS + r0, DATA_W'(row), $bits(sid_way_row_t));
        placed = 1;
      end
    end
  end else begin
    for (int even = 0; even < SID_WAYS && !placed; even += 2) begin
      r0 = model.sid.row_of(even, key);
      r1 = model.sid.row_of(even + 1, key);
      if (allow_move) begin
        sid_free_row(even, r0, even + 1, r1);
        sid_free_row(even + 1, r1, even, r0);
      end
      if (!model.sid.way_row[even][r0].valid && !model.sid.way_row[even+1][r1].valid) begin
        row.wide = 1;
        row.pair_tag = 12'(pair_tag_next);
        pair_tag_next++;
        high = row;
        row.key_half = key[HALF_KEY_W-1:0];
        high.upper = 1;
        high.key_half = key[KEY_W-1:HALF_KEY_W];
        table_write(TBL_SID_WAY, even * ROWS + r0, DATA_W'(row), $bits(sid_way_row_t));
        table_write(TBL_SID_WAY, (even + 1) * ROWS + r1, DATA_W'(high), $bits(sid_way_row_t));
        placed = 1;
      end
    end
  end
  // A narrow key with all four rows taken moves one narrow occupant to a
  // free row of its own, copy first, then takes the freed row.
  if (allow_move && !placed && key[KEY_W-1:HALF_KEY_W] == '0) begin
    for (int w = 0; w < SID_WAYS && !placed; w++) begin
      sid_way_row_t             occupant;
      logic         [KEY_W-1:0] occupant_key;
      r0 = model.sid.row_of(w, key);
      occupant = model.sid.way_row[w][r0];
      if (occupant.wide) continue;
      occupant_key = KEY_W'(occupant.key_half);
      for (int other = 0; other < SID_WAYS && !placed; other++) begin
        r1 = model.sid.row_of(other, occupant_key);
        if (other != w && !model.sid.way_row[other][r1].valid) begin
          table_write(TBL_SID_WAY, other * ROWS + r1, DATA_W'(occupant), $bits(sid_way_row_t));
          row.key_half = key[HALF_KEY_W-1:0];
          table_write(TBL_SID_WAY, w * ROWS + r0, DATA_W'(row), $bits(sid_way_row_t));
          moves++;
          placed = 1;
        end
      end
    end
  end
  for (int i = 0; i < SID_CAM_DEPTH && !placed; i++) begin
    if (!model.sid.cam[i].valid) begin
      cam = '0;
      cam.valid = 1;
      cam.port_mask = port_mask;
      cam.handle = handle;
      cam.key = key;
      table_write(TBL_SID_CAM, i, DATA_W'(cam), $bits(sid_cam_row_t));
      placed = 1;
    end
  end
endtask

task automatic filter_idx_write(int unsigned handle, int unsigned pcp, int unsigned f);
  filter_idx_t entry;
  entry.valid = 1;
  entry.filter_id = FILTER_W'(f);
  table_write(TBL_FILTER_IDX, handle * NUM_PRIOS + pcp, DATA_W'(entry), $bits(filter_idx_t));
endtask

// Every priority of a handle to one filter
task automatic filter_idx_all(int unsigned handle, int unsigned f);
  for (int pcp = 0; pcp < NUM_PRIOS; pcp++) filter_idx_write(handle, pcp, f);
endtask

task automatic filter_write(int unsigned f, filter_cfg_t cfg);
  table_write(TBL_FILTER, f, DATA_W'(cfg), $bits(filter_cfg_t));
endtask

function automatic filter_cfg_t filter_cfg(int unsigned max_sdu, bit block_en, int gate, int meter,
                                           int ats = -1);
  /*verilator no_inline_task*/
  filter_cfg_t cfg;
  cfg = '0;
  cfg.ats_valid = ats >= 0;
  cfg.ats_id = ats >= 0 ? ATS_W'(ats) : '0;
  cfg.max_sdu = LEN_W'(max_sdu);
  cfg.block_en = block_en;
  cfg.gate_valid = gate >= 0;
  cfg.gate_id = gate >= 0 ? GATE_W'(gate) : '0;
  cfg.meter_valid = meter >= 0;
  cfg.meter_id = meter >= 0 ? METER_W'(meter) : '0;
  return cfg;
endfunction

function automatic meter_cfg_t meter_cfg(meter_mode_e mode, longint unsigned cir, int unsigned cbs,
                                         longint unsigned eir, int unsigned ebs);
  /*verilator no_inline_task*/
  meter_cfg_t cfg;
  cfg = '0;
  cfg.mode = mode;
  cfg.cir = RATE_W'(cir);
  cfg.cbs = BURST_W'(cbs);
  cfg.eir = RATE_W'(eir);
  cfg.ebs = BURST_W'(ebs);
  return cfg;
endfunction

task automatic meter_commit(int unsigned m, meter_cfg_t cfg, bit refill,
                            cmd_err_e exp_err = CERR_NONE);
  logic [DATA_W-1:0] data;
  data = DATA_W'(cfg);
  data[COMMIT_REFILL_BIT] = refill;
  simple_cmd(CMD_COMMIT, TBL_METER_CFG, m, data, DATA_W, exp_err);
endtask

task automatic gate_entry_write(int unsigned g, int unsigned i, gate_entry_t e,
                                cmd_err_e exp_err = CERR_NONE);
  simple_cmd(CMD_WRITE, TBL_GATE_ADMIN, g * GATE_LIST + i, DATA_W'(e), $bits(gate_entry_t),
             exp_err);
endtask

// Direct gate writes are not ordered with descriptors. The gate engine
// takes the admin state of an unscheduled gate on its next visit, so frames
// are held back for two engine rounds after the write.
localparam int unsigned GATE_SETTLE = 2 * NUM_GATES + 32;

task automatic gate_cfg_write(int unsigned g, gate_cfg_t c, cmd_err_e exp_err = CERR_NONE);
  simple_cmd(CMD_WRITE, TBL_GATE_CFG, g, DATA_W'(c), $bits(gate_cfg_t), exp_err);
  run_cycles(GATE_SETTLE);
endtask

function automatic gate_entry_t gate_entry(bit open, int ipv, int unsigned interval,
                                           int unsigned octet_max);
  /*verilator no_inline_task*/
  gate_entry_t e;
  e.state = open;
  e.ipv_valid = ipv >= 0;
  e.ipv = ipv >= 0 ? 3'(ipv) : '0;
  e.interval = interval;
  e.octet_max = octet_max;
  return e;
endfunction

// TRAFFIC
task automatic run_cycles(longint unsigned count);
  repeat (count) @(posedge clk);
endtask

// Offers one descriptor at timestamp ts, lag ns after the PTP time reaches it
task automatic send(int unsigned p, desc_t d, longint unsigned ts, longint unsigned lag,
                    bit bound = 1);
  tb_frame_t       frame;
  longint unsigned ptp;
  ptp = ptp_now();
  frame.desc = d;
  frame.desc.port = p;
  split_time(ts, frame.desc.ts_sec, frame.desc.ts_ns);
  frame.ts = ts;
  frame.ready_ps = now_ps + (ts + lag > ptp ? ts + lag - ptp : 0) * PS_PER_NS;
  frame.check_bound = bound;
  ports[p].queue.push_back(frame);
endtask

task automatic stop_traffic();
  foreach (ports[p]) ports[p].enabled = 0;
endtask

function automatic bit idle();
  foreach (ports[p]) begin
    if (ports[p].queue.size() != 0 || desc_valid[p] || accepted[p].size() != 0) return 0;
  end
  return expected.size() == 0;
endfunction

task automatic drain();
  int unsigned count;
  count = 0;
  stop_traffic();
  while (!idle() && count < DRAIN_LIMIT) begin
    @(posedge clk);
    count++;
  end
  repeat (LATENCY + 4) @(posedge clk);
  check(idle(), "traffic did not drain");
endtask

task automatic window_start();
  window_cycle = cycle;
  window_dispatched = dispatched;
  measured_mpps = 0.0;
endtask

task automatic window_end();
  real seconds;
  seconds = real'(cycle - window_cycle) * real'(CYCLE_PS) * 1.0e-12;
  measured_mpps = real'(dispatched - window_dispatched) / seconds / 1.0e6;
endtask

// END OF TEST
task automatic finish_test();
  int unsigned lost;
  int unsigned offered;
  drain();
  offered = 0;
  foreach (ports[p]) offered += ports[p].offered;
  lost = offered > results ? offered - results : 0;
  bound_errors = model.meter.violations();
  if (bound_errors != 0) fail($sformatf("green-bytes bound exceeded %0d times", bound_errors));
  ats_finish();
  env_finish();

  $display("MEASURE %s dispatched=%0d results=%0d lost=%0d", test_name, dispatched, results, lost);
  if (results > 0)
    $display("MEASURE %s latency_min=%0d latency_max=%0d", test_name, latency_min, latency_max);
  $display("MEASURE %s mismatches=%0d bucket_mismatches=%0d green_checks=%0d green_violations=%0d",
           test_name, mismatches, bucket_mismatches, model.meter.green_checks(), bound_errors);
  if (gate_cmd_max > 0) $display("MEASURE %s gate_command_cycles_max=%0d", test_name, gate_cmd_max);
  order_report();
  if (measured_mpps > 0.0) begin
    $display("MEASURE %s rate_mpps=%0.2f host_commands=%0d", test_name, measured_mpps,
             host_commands);
  end

  if (errors == 0 && checks > 0) begin
    $display("TEST PASSED %s checks=%0d", test_name, checks);
    $finish;
  end else begin
    $display("TEST FAILED %s errors=%0d", test_name, errors == 0 ? 1 : errors);
    $fatal(1, "test %s failed", test_name);
  end
endtask
