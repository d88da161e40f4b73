  // Sustained load and counter accounting

  task automatic run_load_test(input string name, output bit found);
    found = 1'b0;
  endtask
