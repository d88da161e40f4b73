  // Same-line stress with atomics, stores and errors

  task automatic run_stress_test(input string name, output bit found);
    found = 1'b0;
  endtask
