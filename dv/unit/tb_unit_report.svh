// TEST STATE AND VERDICT
// The including testbench declares fail() and MAX_CYCLES.
string test_name;
int unsigned checks;
int unsigned errors;
longint unsigned cyc;

function automatic void check(bit ok, string what);
  checks++;
  if (!ok) fail(what);
endfunction

// Cycle count and watchdog
function automatic void count_cycle();
  cyc++;
  if (cyc > MAX_CYCLES) begin
    fail("watchdog: test did not finish");
    finish();
  end
endfunction

function automatic void finish();
  if (checks > 0 && errors == 0) begin
    $display("TEST PASSED %s checks=%0d", test_name, checks);
    $finish;
  end else begin
    $display("TEST FAILED %s errors=%0d", test_name, errors == 0 ? 1 : errors);
    $fatal(1, "test %s failed", test_name);
  end
endfunction
