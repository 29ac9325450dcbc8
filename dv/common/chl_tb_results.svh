// Unit testbench results
//
// Included in the testbench module after its cycle counter.

int passed = 0;
int failed = 0;

// Count a check and show the first failures
function automatic void check(input bit condition, input string what);
  if (condition) begin
    passed++;
  end else begin
    failed++;
    if (failed <= 30) $display("FAIL at cycle %0d: %s", cycle, what);
  end
endfunction

// Give the closing line and end the run, as a failure if any check failed
task automatic finish_test(input string name);
  $display("%0d passed, %0d failed", passed, failed);
  if (failed > 0) $fatal(1, "%s failed", name);
  $finish;
endtask

// Count the expired watchdog as a failure and end the run
task automatic stop_at_watchdog();
  failed++;
  $display("%0d passed, %0d failed", passed, failed);
  $fatal(1, "watchdog");
endtask
