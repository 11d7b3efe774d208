// Measured figures

  task automatic run_perf_test(input string name, output bit found);
    found = 0;
  endtask
