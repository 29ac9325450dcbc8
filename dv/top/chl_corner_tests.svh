// Corner cases of the stream

// Run a corner case by name, or report that the name is not one
task automatic run_corner_test(string name, output bit known);
  known = 1'b0;
endtask
