  // Same-line ordering, port limits and side-path latency

  task automatic run_order_test(input string name, output bit found);
    found = 1'b0;
  endtask
