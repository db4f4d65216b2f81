// SWEEP, SCRUB AND HOST COMMANDS
// Included after tb_unit_driver.svh. The including testbench declares
// inject_bits and cmd_busy, which its monitor clears at the response.
task automatic sweep(int unsigned index);
  issue(other_slot(OP_SWEEP, index));
endtask

task automatic scrub(int unsigned index);
  issue(other_slot(OP_SCRUB, index));
endtask

task automatic wait_cmd();
  while (cmd_busy) next();
endtask

// The command bus is set one cycle ahead of the command's op and held
// until the cycle after the response.
task automatic start_cmd(cmd_op_e op, table_e tbl, int unsigned index,
                         logic [DATA_W-1:0] wdata = '0);
  slot_t s;
  wait_cmd();
  s = empty_slot();
  s.set_cmd = 1'b1;
  s.cmd.op = op;
  s.cmd.tbl = tbl;
  s.cmd.index = index;
  s.cmd.wdata = wdata;
  s.cmd.inject = inject_bits;
  cmd_busy = 1'b1;
  issue(s);

  s.set_cmd = 1'b0;
  s.valid = 1'b1;
  s.op.valid = 1'b1;
  s.op.kind = OP_HOST;
  op_fields(s, index);
  issue(s);
endtask

task automatic host_cmd(cmd_op_e op, table_e tbl, int unsigned index,
                        logic [DATA_W-1:0] wdata = '0);
  start_cmd(op, tbl, index, wdata);
  wait_cmd();
endtask
