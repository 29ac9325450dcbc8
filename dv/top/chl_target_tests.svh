// Target measurements

// Run a target measurement by name, or report that the name is not one
task automatic run_target_test(string name, output bit known);
  known = 1'b0;
endtask
