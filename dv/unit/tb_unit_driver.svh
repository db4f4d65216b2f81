// DRIVER STEPS
// The including testbench declares slot_t, pend, empty_slot() and
// op_fields(), which fills in the fields of an op other than a descriptor.

// One row of the init sweep per cycle
function automatic void init_step(int unsigned rows);
  if (init_idx + 1 < rows) begin
    init_idx = init_idx + 1;
  end else begin
    init_busy = 1'b0;
    init_idx  = '0;
  end
endfunction

task automatic next();
  @(posedge clk);
endtask

task automatic idle(int unsigned cycles);
  repeat (cycles) next();
endtask

task automatic issue(slot_t s);
  pend = s;
  next();
endtask

function automatic slot_t other_slot(op_kind_e kind, int unsigned index);
  slot_t s;
  s = empty_slot();
  s.valid = 1'b1;
  s.op.valid = 1'b1;
  s.op.kind = kind;
  op_fields(s, index);
  return s;
endfunction
