// System tests, selected with +test=NAME

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegTimeout = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegBackoff = 12'h010;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegErrInfo = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;

  longint unsigned ready_cycle;
  int unsigned     ops_per_stream = 60;
  bit              stop_background;

  // Report a measured figure against its limit
  function automatic void measure(string name, longint value, longint limit);
    $display("MEASURE %s %0d %0d", name, value, limit);
    if (value > limit) tb_fail($sformatf("%s is %0d, above the limit of %0d", name, value, limit));
  endfunction

  // Print the spread of latencies and the slowest request of a list
  function automatic void report_latencies(string what, ref bhr_tb_txn list[$]);
    longint worst;
    longint total;
    int slowest;
    int over;
    worst = -1;
    total = 0;
    slowest = 0;
    over = 0;
    foreach (list[i]) begin
      total += list[i].latency();
      if (list[i].latency() > 2000) over++;
      if (list[i].latency() > worst) begin
        worst = list[i].latency();
        slowest = i;
      end
    end
    if (list.size() == 0) return;
    $display("NOTE %s: %0d requests, mean latency %0d, worst %0d, %0d over 2000 cycles", what,
             list.size(), total / list.size(), worst, over);
    $display("NOTE   slowest: op %0d scope %0d from chiplet %0d, address %h, accepted at %0d",
             list[slowest].req.op, list[slowest].req.scope, list[slowest].chiplet,
             list[slowest].req.addr, list[slowest].t_accept[0] >= 0 ? list[slowest].t_accept[0] :
             list[slowest].t_accept[1]);
  endfunction

  // A test that expected model checks and got none has checked nothing
  function automatic void expect_checks(int unsigned minimum);
    if (model_checks < minimum) begin
      tb_fail($sformatf("only %0d loads were checked by the model, expected at least %0d",
                        model_checks, minimum));
    end
  endfunction

  task automatic wait_mem_ready();
    while (!mem_ready) @(posedge clk);
  endtask

  // Reset every slice and controller together
  task automatic device_reset(int unsigned hold);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    flush_ports();
    foreach (mem_data[line]) begin
      bhr_model_set_initial(longint'(line), mem_data[line]);
    end
    bhr_model_device_reset(longint'(tb_cycle));
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    while (!mem_ready) @(posedge clk);
    ready_cycle = tb_cycle;
    $display("[%0d] memory-ready after reset", tb_cycle);
  endtask

  // One stream of random loads, stores, releases and acquires over a pool of lines
  task automatic random_stream(int chiplet, int stream, int unsigned ops, line_t pool[$]);
    bhr_tb_txn t;
    int unsigned pick;
    scope_e scope;
    addr_t addr;
    for (int unsigned i = 0; i < ops && !stop_background; i++) begin
      addr = line_addr(pool[$urandom_range(pool.size() - 1)], $urandom_range(1));
      scope = scope_e'($urandom_range(2));
      pick = $urandom_range(99);
      if (pick < 55) begin
        t = issue(chiplet, stream, OP_LOAD, scope, addr, '0, '0);
      end else if (pick < 90) begin
        t = issue(chiplet, stream, OP_STORE, scope, addr, random_mask(), random_data());
      end else if (pick < 96) begin
        t = issue(chiplet, stream, OP_RELEASE, scope, '0, '0, '0);
      end else begin
        t = issue(chiplet, stream, OP_ACQUIRE, scope, '0, '0, '0);
      end
      wait_txn(t);
      if (t.dropped) break;
      if ($urandom_range(3) == 0) idle($urandom_range(8));
    end
  endtask

  // Pools: a few shared lines of every home plus private lines per chiplet
  function automatic void make_pool(output line_t pool[$], input int unsigned shared_per_home,
                                    input int unsigned base);
    pool.delete();
    for (int h = 0; h < NumSlices; h++) begin
      for (int unsigned k = 0; k < shared_per_home; k++) begin
        pool.push_back(find_line(h, -1, base + 4096 * h + 64 * k));
      end
    end
  endfunction

  // Run streams on every chiplet and wait for all of them
  task automatic run_streams(int unsigned streams, int unsigned ops, line_t pool[$]);
    for (int c = 0; c < NumChiplets; c++) begin
      for (int unsigned k = 0; k < streams; k++) begin
        automatic int cc = c;
        automatic int kk = k;
        fork
          random_stream(cc, kk, ops, pool);
        join_none
      end
    end
    wait fork;
  endtask

  // Loads of every sector of the pool from every chiplet after device releases
  task automatic final_sweep(line_t pool[$]);
    bhr_tb_txn t;
    bhr_tb_txn list[$];
    for (int c = 0; c < NumChiplets; c++) begin
      do_release(c, SCOPE_DEVICE, t);
    end
    for (int c = 0; c < NumChiplets; c++) begin
      foreach (pool[i]) begin
        list.push_back(issue(c, 0, OP_LOAD, SCOPE_DEVICE, line_addr(pool[i], 0), '0, '0));
        list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(pool[i], 1), '0, '0));
      end
    end
    wait_all(list);
  endtask

  //--------------------------------------------------------------------------
  // Basic traffic

  task automatic test_smoke();
    line_t lines[NumSlices];
    sector_data_t d;
    bhr_tb_txn t;
    for (int h = 0; h < NumSlices; h++) lines[h] = find_line(h, -1, 64'h100 + 256 * h);
    for (int c = 0; c < NumChiplets; c++) begin
      for (int h = 0; h < NumSlices; h++) begin
        $display("[%0d] chiplet %0d stores and loads line %h (home %0d)", tb_cycle, c, lines[h], h);
        do_store(c, line_addr(lines[h], c % 2), SCOPE_CHIPLET, sector_mask_t'(64'hffff) << (16 * c),
                 random_data());
        do_load(c, line_addr(lines[h], c % 2), SCOPE_CHIPLET, d);
      end
    end
    for (int c = 0; c < NumChiplets; c++) do_release(c, SCOPE_DEVICE, t);
    for (int c = 0; c < NumChiplets; c++) begin
      for (int h = 0; h < NumSlices; h++) begin
        do_load(c, line_addr(lines[h], 0), SCOPE_DEVICE, d);
        do_load(c, line_addr(lines[h], 1), SCOPE_CHIPLET, d);
      end
    end
    expect_checks(NumChiplets * NumSlices * 3);
  endtask

  task automatic test_random();
    line_t pool[$];
    make_pool(pool, 3, 64'h4000);
    $display("[%0d] random traffic: 4 streams per chiplet, %0d ops each, %0d lines", tb_cycle,
             ops_per_stream, pool.size());
    run_streams(4, ops_per_stream, pool);
    final_sweep(pool);
    expect_checks(NumChiplets * pool.size() * 2);
  endtask

  // Same traffic with crossbar and AXI backpressure
  task automatic test_random_backpressure();
    rsp_stall = 30;
    hbm_ar_stall = 30;
    hbm_aw_stall = 30;
    hbm_w_stall = 30;
    hbm_b_stall = 30;
    test_random();
  endtask

  //--------------------------------------------------------------------------
  // Capacity

  // Lines of one slice's parity that share a set, so they evict each other
  task automatic test_evict();
    line_t lines[$];
    line_t first;
    sector_data_t d;
    bhr_tb_txn t;
    bhr_tb_txn list[$];
    int set;
    first = find_line(0, -1, 64'h9000);
    set = int'(set_index(first));
    lines.push_back(first);
    while (lines.size() < Ways + 12) begin
      lines.push_back(find_line_in_set(0, set, lines[$] + 1));
    end
    $display("[%0d] %0d lines in set %0d: dirty lines from chiplet 0", tb_cycle, lines.size(), set);
    foreach (lines[i]) begin
      list.push_back(issue(0, 0, OP_STORE, (i % 2) ? SCOPE_DEVICE : SCOPE_CHIPLET,
                           line_addr(lines[i], i % 2), random_mask(), random_data()));
    end
    wait_all(list);
    do_release(0, SCOPE_DEVICE, t);
    $display("[%0d] clean shared copies in chiplet 1 (token-only returns)", tb_cycle);
    list.delete();
    foreach (lines[i]) list.push_back(issue(1, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(lines[i], 0), '0, '0));
    wait_all(list);
    list.delete();
    foreach (lines[i]) list.push_back(issue(1, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(lines[i], 1), '0, '0));
    wait_all(list);
    $display("[%0d] read back from chiplets 0 and 3", tb_cycle);
    list.delete();
    foreach (lines[i]) begin
      list.push_back(issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(lines[i], i % 2), '0, '0));
      list.push_back(issue(3, 0, OP_LOAD, SCOPE_DEVICE, line_addr(lines[i], i % 2), '0, '0));
    end
    wait_all(list);
    if (stat_writes == 0) tb_fail("no write to memory seen while evicting");
    expect_checks(lines.size() * 4);
  endtask

  // More than 64 misses in flight from one slice
  task automatic test_mshr_full();
    bhr_tb_txn list[$];
    line_t line;
    line = 64'h20000;
    for (int i = 0; i < 2 * NumMshrs + 8; i++) begin
      line = find_line(0, -1, line + 1);
      list.push_back(issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, i % 2), '0, '0));
    end
    $display("[%0d] %0d loads to distinct lines queued at slice 0", tb_cycle, list.size());
    wait_all(list);
    report_latencies("independent misses", list);
    $display("[%0d] done, at most %0d outstanding at slice 0", tb_cycle, max_outstanding[0]);
    if (max_outstanding[0] <= NumMshrs) begin
      $display("NOTE slice 0 never held more than %0d requests", max_outstanding[0]);
    end
    expect_checks(list.size());
  endtask

  // Chiplet stores to more lines than the write-combining buffer holds
  task automatic test_wcb_full();
    bhr_tb_txn list[$];
    bhr_tb_txn t;
    line_t lines[$];
    line_t line;
    line = 64'h30000;
    for (int i = 0; i < WcbEntries + 12; i++) begin
      line = find_line(2 * (i % NumChiplets), -1, line + 1);
      lines.push_back(line);
    end
    // Owners elsewhere first, so the stores wait for tokens
    foreach (lines[i]) list.push_back(issue(2, 0, OP_STORE, SCOPE_DEVICE, line_addr(lines[i], 0), '1,
                                            random_data()));
    wait_all(list);
    list.delete();
    foreach (lines[i]) begin
      list.push_back(issue(0, 0, OP_STORE, SCOPE_CHIPLET, line_addr(lines[i], i % 2), random_mask(),
                           random_data()));
      list.push_back(issue(0, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(lines[i], i % 2), '0, '0));
    end
    wait_all(list);
    do_release(0, SCOPE_DEVICE, t);
    list.delete();
    foreach (lines[i]) list.push_back(issue(2, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(lines[i], i % 2), '0, '0));
    wait_all(list);
    expect_checks(lines.size() * 2);
  endtask

  // More loads and stores to one missing line than its targets and parking hold
  task automatic test_targets_full();
    bhr_tb_txn list[$];
    line_t line;
    line = find_line(1, -1, 64'h40000);
    for (int round = 0; round < 3; round++) begin
      line = find_line(1, -1, line + 1);
      for (int i = 0; i < 2 * TargetsPerMshr + 4; i++) begin
        if (i % 3 == 2) begin
          list.push_back(issue(round, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line, i % 2),
                               random_mask(), random_data()));
        end else begin
          list.push_back(issue(round, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, i % 2), '0, '0));
        end
      end
    end
    wait_all(list);
    expect_checks(30);
  endtask

  //--------------------------------------------------------------------------
  // Errors

  task automatic check_irq(int s, logic [3:0] bits, string what);
    logic [31:0] value;
    apb_read(s, RegIrqStatus, value);
    if ((value[3:0] & bits) != bits) begin
      tb_fail($sformatf("slice %0d: IRQ_STATUS %h lacks %b after %s", s, value, bits, what));
    end
    apb_write(s, RegIrqEnable, 32'(bits));
    @(posedge clk);
    if (irq[s] !== 1'b1) tb_fail($sformatf("slice %0d: irq_o low with IRQ_STATUS %h enabled", s, value));
    apb_write(s, RegIrqStatus, 32'hf);
    @(posedge clk);
    @(posedge clk);
    if (irq[s] !== 1'b0) tb_fail($sformatf("slice %0d: irq_o still high after clearing", s));
    apb_write(s, RegIrqEnable, 32'h0);
  endtask

  task automatic test_axi_errors();
    line_t line_a;
    line_t line_b;
    line_t line_c;
    bhr_tb_txn t;
    bhr_tb_txn list[$];
    logic [31:0] value;
    int home;

    // Read error on a take: the load gets error=1 and the line still works
    line_a = find_line(3, -1, 64'h50000);
    home = int'(home_slice(line_a));
    rd_err_left[line_a] = 1;
    $display("[%0d] read error on line %h (home slice %0d)", tb_cycle, line_a, home);
    t = issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line_a, 0), '0, '0);
    wait_txn(t);
    if (!t.error) tb_fail("load of a line whose memory read failed got error=0");
    apb_read(home, RegErrInfo, value);
    if (!value[31] || value[2:0] != ERR_AXI_READ) begin
      tb_fail($sformatf("ERR_INFO %h after a read error, expected valid and kind %0d", value,
                        ERR_AXI_READ));
    end
    apb_read(home, RegErrAddrLo, value);
    if (value != 32'(line_addr(line_a, 0))) begin
      tb_fail($sformatf("ERR_ADDR_LO %h, expected %h", value, 32'(line_addr(line_a, 0))));
    end
    check_irq(home, 4'b0001, "a read error");
    t = issue(1, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line_a, 1), '0, '0);
    wait_txn(t);
    if (t.error) tb_fail("second load after a single read error still got error=1");

    // Read error at slice 0, whose interrupt output the cover property watches
    line_b = find_line(0, -1, 64'h50800);
    rd_err_left[line_b] = 1;
    $display("[%0d] read error on line %h (home slice 0)", tb_cycle, line_b);
    t = issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line_b, 0), '0, '0);
    wait_txn(t);
    if (!t.error) tb_fail("load of a line homed at slice 0 whose memory read failed got error=0");
    check_irq(0, 4'b0001, "a read error");

    // Buffered chiplet store on a line whose read fails, then a device release
    line_c = find_line(5, -1, 64'h51000);
    rd_err_left[line_c] = 1;
    $display("[%0d] buffered store on line %h whose read fails, then a device release", tb_cycle,
             line_c);
    t = issue(1, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line_c, 0), '1, random_data());
    wait_txn(t);
    if ($test$plusargs("device_store")) begin
      bhr_tb_txn device_store;
      device_store = issue(1, 0, OP_STORE, SCOPE_DEVICE, line_addr(line_c, 1), '1, random_data());
      do_release(1, SCOPE_DEVICE, t);
      wait_txn(device_store);
      $display("[%0d] device store accepted at %0d, answered at %0d with error %0d; release answered at %0d with error %0d",
               tb_cycle, device_store.t_accept[1], device_store.t_response[1], device_store.error,
               t.t_done, t.error);
      if (!device_store.error) tb_fail("device store on a line whose read failed got error=0");
    end else begin
      do_release(1, SCOPE_DEVICE, t);
    end
    if (!t.error) tb_fail("device release after a lost buffered store got error=0");
    check_irq(3, 4'b1000, "a lost buffered store");

    // Write error on a write-back: tokens still count as returned
    $display("[%0d] write errors on every write while evicting", tb_cycle);
    wr_err_all = 1'b1;
    begin
      line_t lines[$];
      line_t first;
      first = find_line(2, -1, 64'h52000);
      lines.push_back(first);
      while (lines.size() < Ways + 8) lines.push_back(find_line_in_set(0, int'(set_index(first)), lines[$] + 1));
      foreach (lines[i]) list.push_back(issue(1, 0, OP_STORE, SCOPE_DEVICE, line_addr(lines[i], 0), '1,
                                              random_data()));
      wait_all(list);
      list.delete();
      foreach (lines[i]) list.push_back(issue(1, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(lines[i], 1), '0, '0));
      wait_all(list);
    end
    wr_err_all = 1'b0;
    if (stat_write_errors == 0) tb_fail("no write reached memory while evicting");
    else check_irq(2, 4'b0010, "a write error");
    if (stat_read_errors < 2) tb_fail("read errors were not injected");
  endtask

  task automatic test_malformed();
    xbar_req_t r;
    bhr_tb_txn t;
    bhr_tb_txn list[$];
    line_t line;
    line = find_line(4, -1, 64'h60000);

    // Known contents first
    t = issue(2, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, 0), '1, random_data());
    wait_txn(t);
    for (int op = 5; op < 8; op++) begin
      r = '0;
      r.op = xbar_op_e'(op);
      r.scope = SCOPE_CHIPLET;
      r.addr = line_addr(line, 0);
      r.mask = '1;
      r.data = random_data();
      list.push_back(issue_raw(2, r, 1'b1));
    end
    r = '0;
    r.op = OP_STORE;
    r.scope = scope_e'(2'd3);
    r.addr = line_addr(line, 0);
    r.mask = '1;
    r.data = random_data();
    list.push_back(issue_raw(2, r, 1'b1));
    r = '0;
    r.op = OP_ATOMIC;
    r.scope = SCOPE_DEVICE;
    r.addr = line_addr(line, 0) + 3;
    r.amo_op = AMO_ADD;
    r.amo_size = AMO_SIZE_32;
    r.data = random_data();
    list.push_back(issue_raw(2, r, 1'b1));
    r.addr = line_addr(line, 0) + 4;
    r.amo_size = AMO_SIZE_64;
    list.push_back(issue_raw(2, r, 1'b1));
    wait_all(list);

    // An atomic with the enable bit clear
    apb_write(4, RegCtrl, 32'h2);
    apb_write(5, RegCtrl, 32'h2);
    r.addr = line_addr(line, 0) + 8;
    r.amo_size = AMO_SIZE_64;
    t = issue_raw(2, r, 1'b1);
    wait_txn(t);
    apb_write(4, RegCtrl, 32'h3);
    apb_write(5, RegCtrl, 32'h3);

    // Nothing changed
    list.delete();
    for (int c = 0; c < NumChiplets; c++) begin
      list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0));
    end
    wait_all(list);
    expect_checks(NumChiplets);
  endtask

  //--------------------------------------------------------------------------
  // Reset and memory-ready

  task automatic test_reset();
    line_t pool[$];
    bhr_tb_txn list[$];
    make_pool(pool, 2, 64'h70000);
    $display("[%0d] traffic, then a device reset in the middle of it", tb_cycle);
    fork
      run_streams(3, 1000, pool);
      begin
        idle(1500);
        stop_background = 1'b1;
        hbm_ready_delay[0] = 40;
        hbm_ready_delay[1] = 13;
        hbm_ready_delay[2] = 71;
        hbm_ready_delay[3] = 27;
        device_reset(5);
      end
    join
    stop_background = 1'b0;

    // Requests wait at every port so they go in the first cycle the ports allow
    $display("[%0d] controllers ready at different cycles, accesses from the first cycle", tb_cycle);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    flush_ports();
    foreach (mem_data[line]) bhr_model_set_initial(longint'(line), mem_data[line]);
    bhr_model_device_reset(longint'(tb_cycle));
    for (int c = 0; c < NumChiplets; c++) begin
      foreach (pool[i]) begin
        list.push_back(issue(c, 0, (i % 2) ? OP_STORE : OP_LOAD, SCOPE_CHIPLET,
                             line_addr(pool[i], c % 2), random_mask(), random_data()));
      end
    end
    rst_n = 1'b1;
    while (!mem_ready) @(posedge clk);
    ready_cycle = tb_cycle;
    wait_all(list);
    foreach (list[i]) begin
      if (list[i].t_accept[0] >= 0 && list[i].t_accept[0] < longint'(ready_cycle) ||
          list[i].t_accept[1] >= 0 && list[i].t_accept[1] < longint'(ready_cycle)) begin
        tb_fail("a request was accepted before memory-ready");
      end
    end
    measure("first_accept_after_ready", first_accept(list) - longint'(ready_cycle), 0);
    final_sweep(pool);
    expect_checks(NumChiplets * pool.size() * 2);
  endtask

  function automatic longint first_accept(ref bhr_tb_txn list[$]);
    longint first;
    first = -1;
    foreach (list[i]) begin
      for (int p = 0; p < 2; p++) begin
        if (list[i].t_accept[p] >= 0 && (first < 0 || list[i].t_accept[p] < first)) begin
          first = list[i].t_accept[p];
        end
      end
    end
    return first;
  endfunction

  //--------------------------------------------------------------------------
  // Message passing across chiplets

  task automatic litmus_pair(int writer, int reader, line_t data_line, line_t flag_line,
                             int unsigned rounds);
    sector_data_t value;
    sector_data_t got;
    bhr_tb_txn t;
    int unsigned polls;
    for (int unsigned round = 1; round <= rounds; round++) begin
      value = random_data();
      fork
        begin
          do_store(writer, line_addr(data_line, 0), SCOPE_CHIPLET, '1, value);
          do_release(writer, SCOPE_DEVICE, t);
          do_store(writer, line_addr(flag_line, 1), (round % 2) ? SCOPE_DEVICE : SCOPE_CHIPLET,
                   sector_mask_t'(64'hf), sector_data_t'(round));
        end
        begin
          polls = 0;
          do begin
            do_load(reader, line_addr(flag_line, 1), SCOPE_DEVICE, got);
            polls++;
          end while (got[31:0] != round && polls < 2000);
          if (polls >= 2000) tb_fail($sformatf("reader never saw flag %0d", round));
          do_acquire(reader, SCOPE_DEVICE);
          do_load(reader, line_addr(data_line, 0), SCOPE_CHIPLET, got);
          if (got != value) begin
            tb_fail($sformatf("litmus round %0d: chiplet %0d read stale data after acquire (writer %0d, line %h)",
                              round, reader, writer, data_line));
          end
        end
      join
    end
  endtask

  task automatic test_litmus();
    line_t data_line;
    line_t flag_line;
    int pairs[4][2] = '{'{0, 1}, '{0, 2}, '{3, 1}, '{2, 3}};
    for (int parity = 0; parity < 4; parity++) begin
      for (int k = 0; k < 4; k++) begin
        data_line = find_line((parity % 2) + 2 * k, -1, 64'h80000 + 1024 * (4 * parity + k));
        flag_line = find_line((parity / 2) + 2 * ((k + 1) % 4), -1, 64'h90000 + 1024 * (4 * parity + k));
        $display("[%0d] message passing %0d -> %0d, data home %0d, flag home %0d", tb_cycle,
                 pairs[k][0], pairs[k][1], home_slice(data_line), home_slice(flag_line));
        litmus_pair(pairs[k][0], pairs[k][1], data_line, flag_line, 2);
      end
    end
    expect_checks(32);
  endtask

  //--------------------------------------------------------------------------
  // Measured targets

  task automatic test_measure_hit();
    line_t lines[16];
    bhr_tb_txn list[$];
    sector_data_t d;
    longint worst;
    longint first;
    longint last;
    lines[0] = find_line(0, -1, 64'ha0000);
    for (int i = 1; i < 16; i++) lines[i] = find_line(0, -1, lines[i-1] + 1);
    foreach (lines[i]) do_load(0, line_addr(lines[i], 0), SCOPE_CHIPLET, d);
    foreach (lines[i]) do_load(0, line_addr(lines[i], 1), SCOPE_CHIPLET, d);
    idle(50);
    for (int i = 0; i < 256; i++) begin
      list.push_back(issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(lines[i%16], (i / 16) % 2), '0, '0));
    end
    wait_all(list);
    worst = 0;
    foreach (list[i]) if (list[i].latency() > worst) worst = list[i].latency();
    report_latencies("read hit", list);
    first = list[0].t_accept[0];
    last = list[$].t_accept[0];
    measure("read_hit_latency", worst, 8);
    measure("read_hit_stall_cycles", (last - first) - (list.size() - 1), 0);
    expect_checks(256);
  endtask

  task automatic test_measure_release();
    bhr_tb_txn t;
    longint worst;
    line_t line;
    line = find_line(6, -1, 64'hc0000);
    do_store(3, line_addr(line, 0), SCOPE_CHIPLET, '1, random_data());
    do_release(3, SCOPE_DEVICE, t);
    idle(200);
    worst = 0;
    for (int c = 0; c < NumChiplets; c++) begin
      do_release(c, SCOPE_DEVICE, t);
      if (t.latency() > worst) worst = t.latency();
      do_release(c, SCOPE_CHIPLET, t);
      if (t.latency() > worst) worst = t.latency();
    end
    measure("release_empty_latency", worst, 4);
  endtask

  // All slices hammer four lines while other misses keep the MSHRs busy
  task automatic hammer(int unsigned hot_lines, int unsigned ops, int unsigned limit, string name);
    line_t hot[$];
    line_t cold;
    bhr_tb_txn all[$];
    longint worst;
    for (int i = 0; i < hot_lines; i++) hot.push_back(find_line(i % 2 + 2 * (i / 2), -1, 64'hd0000 + 512 * i));
    stop_background = 1'b0;
    fork
      begin
        for (int c = 0; c < NumChiplets; c++) begin
          for (int k = 0; k < 4; k++) begin
            automatic int cc = c;
            automatic int kk = k;
            fork
              for (int unsigned i = 0; i < ops; i++) begin
                bhr_tb_txn t;
                addr_t addr;
                addr = line_addr(hot[$urandom_range(hot.size() - 1)], $urandom_range(1));
                if ((i + kk) % 2 == 0) t = issue(cc, kk, OP_LOAD, scope_e'($urandom_range(2)), addr, '0, '0);
                else t = issue(cc, kk, OP_STORE, scope_e'($urandom_range(2)), addr, random_mask(), random_data());
                all.push_back(t);
                wait_txn(t);
              end
            join_none
          end
        end
        wait fork;
        stop_background = 1'b1;
      end
      poll_busy_mshrs();
      begin
        cold = 64'he0000;
        while (!stop_background) begin
          bhr_tb_txn batch[$];
          int unsigned queued[NumSlices];

          // Queue more misses at every slice than it has MSHRs, so all of them fill
          for (int s = 0; s < NumSlices; s++) queued[s] = 0;
          for (int c = 0; c < NumChiplets; c++) begin
            while (queued[2 * c] < NumMshrs + 16 || queued[2 * c + 1] < NumMshrs + 16) begin
              cold = cold + 1;
              if (queued[route(c, line_addr(cold, 0))] < NumMshrs + 16) begin
                queued[route(c, line_addr(cold, 0))]++;
                batch.push_back(issue(c, 9, OP_LOAD, SCOPE_CHIPLET, line_addr(cold, 0), '0, '0));
              end
            end
          end
          foreach (batch[i]) all.push_back(batch[i]);
          wait_all(batch);
        end
      end
    join
    begin
      bhr_tb_txn hot_txns[$];
      bhr_tb_txn cold_txns[$];
      foreach (all[i]) begin
        if (all[i].stream == 9) cold_txns.push_back(all[i]);
        else hot_txns.push_back(all[i]);
      end
      report_latencies("hot line requests", hot_txns);
      report_latencies("background misses", cold_txns);
    end
    worst = 0;
    foreach (all[i]) if (all[i].latency() > worst) worst = all[i].latency();
    measure(name, worst, limit);
    expect_every_mshr_busy();
    expect_mshr_peak_counter();
    expect_checks(ops);
  endtask

  task automatic test_hammer();
    hammer(4, 30, 2000, "hammer_worst_latency");
  endtask

  // One hot line, alternating loads and stores from every chiplet
  task automatic test_hot_line();
    hammer(1, 30, 2000, "hot_line_worst_latency");
  endtask

  // Hammer with crossbar response backpressure
  task automatic test_hammer_backpressure();
    rsp_stall = 50;
    hbm_ar_stall = 20;
    hbm_w_stall = 20;
    hammer(4, 20, 2000, "hammer_backpressure_worst_latency");
  endtask

  //--------------------------------------------------------------------------
  // Design review findings and corner cases

  // A chiplet store buffered, the line taken by a remote GETX, a later load misses
  task automatic test_dr1();
    line_t line;
    sector_data_t d;
    bhr_tb_txn s0;
    bhr_tb_txn remote;
    bhr_tb_txn load;
    line = 64'hf0000;
    for (int round = 0; round < 8; round++) begin
      line = find_line(round % NumSlices, -1, line + 1);
      do_load(0, line_addr(line, 0), SCOPE_CHIPLET, d);
      s0 = issue(0, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line, 0), sector_mask_t'(64'hff), random_data());
      remote = issue(2, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, 0), sector_mask_t'(64'hff00),
                     random_data());
      wait_txn(s0);
      idle(round * 3);
      load = issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0);
      wait_txn(load);
      wait_txn(remote);
      if (load.rdata[63:0] != s0.req.data[63:0]) begin
        tb_fail($sformatf("round %0d: load after a buffered store lost the store's bytes", round));
      end
    end
    expect_checks(16);
  endtask

  // A load misses, an atomic parks behind it, and both must complete
  task automatic test_dr2();
    line_t line;
    xbar_req_t r;
    bhr_tb_txn list[$];
    line = 64'hf1000;
    for (int round = 0; round < 8; round++) begin
      line = find_line(round % NumSlices, -1, line + 1);
      list.push_back(issue(1, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
      r = '0;
      r.op = OP_ATOMIC;
      r.scope = SCOPE_DEVICE;
      r.addr = line_addr(line, 1) + 8;
      r.amo_op = AMO_ADD;
      r.amo_size = AMO_SIZE_64;
      r.data[64+:64] = 64'd1;
      list.push_back(issue_raw(1, r, 1'b0));
      list.push_back(issue(1, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0));
    end
    wait_all(list);
    foreach (list[i]) if (list[i].error) tb_fail("request behind a parked atomic got error=1");
  endtask

  // Message passing on lines of odd home only (the release must reach both slices)
  task automatic test_dr3();
    line_t data_line;
    line_t flag_line;
    for (int k = 0; k < 4; k++) begin
      data_line = find_line(2 * k + 1, -1, 64'hf2000 + 256 * k);
      flag_line = find_line(2 * ((k + 2) % 4), -1, 64'hf3000 + 256 * k);
      litmus_pair(k, (k + 1) % NumChiplets, data_line, flag_line, 4);
    end
    expect_checks(16);
  endtask

  // A store parked behind a read miss on a line that other chiplets contend for
  task automatic test_dr5();
    line_t line;
    bhr_tb_txn list[$];
    longint worst;
    line = find_line(3, -1, 64'hf4000);
    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < NumChiplets; c++) begin
        list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, c % 2), '0, '0));
        list.push_back(issue(c, 0, OP_STORE, scope_e'(round % 3), line_addr(line, c % 2), random_mask(),
                             random_data()));
      end
    end
    wait_all(list);
    worst = 0;
    foreach (list[i]) if (list[i].latency() > worst) worst = list[i].latency();
    measure("parked_store_worst_latency", worst, 2000);
    expect_checks(24);
  endtask

  // Read errors on takes: each ends its wait with an error response and nothing hangs
  task automatic test_dr6();
    line_t line;
    bhr_tb_txn list[$];
    if ($test$plusargs("short_timeouts")) short_timeouts();
    line = find_line(7, -1, 64'hf5000);
    rd_err_left[line] = 3;
    for (int c = 0; c < NumChiplets; c++) begin
      list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0));
      list.push_back(issue(c, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, 1), random_mask(), random_data()));
    end
    wait_all(list);
    list.delete();
    for (int c = 0; c < NumChiplets; c++) list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
    wait_all(list);
    if (stat_read_errors == 0) tb_fail("no read error was injected");
    if (rd_err_left[line] != 0) $display("NOTE %0d injected read errors unused", rd_err_left[line]);
  endtask

  // (a) Release after a chiplet store parked behind a load miss to the same line
  task automatic test_release_parked();
    line_t line;
    bhr_tb_txn load;
    bhr_tb_txn store;
    bhr_tb_txn rel;
    sector_data_t got;
    line = 64'hf6000;
    for (int round = 0; round < 8; round++) begin
      line = find_line(round % NumSlices, -1, line + 1);
      load = issue(1, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0);
      store = issue(1, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line, 0), '1, random_data());
      rel = issue(1, 0, OP_RELEASE, SCOPE_DEVICE, '0, '0, '0);
      wait_txn(rel);
      do_acquire(3, SCOPE_DEVICE);
      do_load(3, line_addr(line, 0), SCOPE_CHIPLET, got);
      if (got != store.req.data) tb_fail($sformatf("round %0d: acquire after release read stale data", round));
    end
    expect_checks(16);
  endtask

  // (e) Tokens spread over every slice, then a writer and late responders
  task automatic test_late_tokens();
    line_t line;
    bhr_tb_txn list[$];
    bhr_tb_txn all[$];
    line = 64'hf7000;
    for (int round = 0; round < 6; round++) begin
      line = find_line(round % NumSlices, -1, line + 1);
      for (int c = 0; c < NumChiplets; c++) list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0));
      wait_all(list);
      foreach (list[i]) all.push_back(list[i]);
      list.delete();
      list.push_back(issue(round % NumChiplets, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, 0), '1,
                           random_data()));
      for (int c = 0; c < NumChiplets; c++) list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
      wait_all(list);
      foreach (list[i]) all.push_back(list[i]);
      list.delete();
    end

    // Memory keeps a sharer's returned token while the owner sits on another chiplet, so a
    // later reader is answered by the owner well before the home's take brings it that token
    for (int round = 0; round < 4; round++) begin
      int reader;
      int owner;
      int sharer;
      line_t fill[$];
      sector_data_t got;
      reader = round;
      owner = (round + 1) % NumChiplets;
      sharer = (round + 2) % NumChiplets;
      line = find_line(2 * ((round + 3) % NumChiplets) + round % 2, -1, line + 1);
      fill.push_back(find_line_in_set(round % 2, int'(set_index(line)), line + 1));
      while (fill.size() < Ways + 2) begin
        fill.push_back(find_line_in_set(round % 2, int'(set_index(line)), fill[$] + 1));
      end
      $display("[%0d] line %h: owner on chiplet %0d, token returned by chiplet %0d, reader chiplet %0d",
               tb_cycle, line, owner, sharer, reader);
      do_load(owner, line_addr(line, 0), SCOPE_CHIPLET, got);
      do_load(sharer, line_addr(line, 0), SCOPE_CHIPLET, got);
      foreach (fill[i]) list.push_back(issue(sharer, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(fill[i], 0), '0, '0));
      wait_all(list);
      foreach (list[i]) all.push_back(list[i]);
      list.delete();
      idle(400);
      list.push_back(issue(reader, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
      wait_all(list);
      foreach (list[i]) all.push_back(list[i]);
      list.delete();

      // Show through STATUS that the reader's slice has no MSHR left before the home's tokens come
      begin
        int slice;
        longint idle_at;
        logic [31:0] status;
        slice = route(reader, line_addr(line, 0));
        idle_at = -1;
        for (int poll = 0; poll < 100 && idle_at < 0; poll++) begin
          apb_read(slice, RegStatus, status);
          if (status[15:8] == '0) idle_at = longint'(tb_cycle);
        end
        idle(400);
        if (idle_at < 0 || !late_tokens_at[slice].exists(line) ||
            late_tokens_at[slice][line] <= idle_at) begin
          tb_fail($sformatf("line %h: no tokens reached slice %0d after STATUS showed no busy MSHR", line,
                            slice));
        end else begin
          $display("[%0d] slice %0d had no busy MSHR at %0d, tokens for line %h came at %0d", tb_cycle,
                   slice, idle_at, line, late_tokens_at[slice][line]);
        end
      end
    end
    expect_bound("late tokens", all, 2000);
    expect_seen("tokens_after_retire", tokens_after_retire);
    expect_checks(40 + 4 * (Ways + 5));
  endtask

  // Short timeouts so misses escalate to persistent requests
  task automatic short_timeouts();
    for (int s = 0; s < NumSlices; s++) begin
      apb_write(s, RegTimeout, 32'd8);
      apb_write(s, RegBackoff, 32'd1);
    end
  endtask

  // (f) Evictions of a shared line while other chiplets contend for it
  task automatic test_evict_race();
    line_t hot;
    line_t fill[$];
    bhr_tb_txn list[$];
    short_timeouts();

    // Home on the evicting slice first, then on another chiplet so the return crosses the ring
    for (int home = 0; home <= 4; home += 4) begin
      hot = find_line(home, -1, 64'hf8000);
      fill.delete();
      fill.push_back(find_line_in_set(0, int'(set_index(hot)), hot + 1));
      while (fill.size() < Ways + 8) fill.push_back(find_line_in_set(0, int'(set_index(hot)), fill[$] + 1));
      for (int round = 0; round < 4; round++) begin
        list.push_back(issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(hot, 0), '0, '0));
        wait_all(list);
        foreach (fill[i]) list.push_back(issue(0, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(fill[i], 0), '0, '0));
        for (int c = 1; c < NumChiplets; c++) begin
          for (int k = 0; k < 4; k++) begin
            list.push_back(issue(c, 0, OP_STORE, SCOPE_CHIPLET, line_addr(hot, 1), random_mask(), random_data()));
            list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(hot, 0), '0, '0));
          end
        end
        wait_all(list);
      end
    end
    expect_bound("evict race", list, 2000);
    expect_seen("evict_meets_pact", evict_meets_pact);
    expect_checks(80);
  endtask

  // (g) Every chiplet stores to one line with short timeouts
  task automatic test_two_persistent();
    line_t line;
    bhr_tb_txn list[$];
    short_timeouts();
    line = find_line(5, -1, 64'hf9000);
    for (int round = 0; round < 10; round++) begin
      for (int c = 0; c < NumChiplets; c++) begin
        list.push_back(issue(c, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, round % 2), random_mask(),
                             random_data()));
        list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0));
      end
    end
    wait_all(list);
    expect_bound("two persistent", list, 2000);
    expect_seen("persistent_overlap", persistent_overlaps());
    expect_checks(40);
  endtask

  // (h) Device release while a buffered store waits in persistent mode
  task automatic test_release_persistent();
    line_t line;
    bhr_tb_txn list[$];
    bhr_tb_txn store;
    bhr_tb_txn rel;
    sector_data_t got;
    bhr_tb_txn all[$];
    short_timeouts();
    line = find_line(2, -1, 64'hfa000);
    for (int round = 0; round < 6; round++) begin
      for (int c = 1; c < NumChiplets; c++) begin
        list.push_back(issue(c, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, 1), random_mask(), random_data()));
      end
      store = issue(0, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line, 0), '1, random_data());
      wait_txn(store);
      rel = issue(0, 0, OP_RELEASE, SCOPE_DEVICE, '0, '0, '0);
      wait_txn(rel);
      do_acquire(2, SCOPE_DEVICE);
      do_load(2, line_addr(line, 0), SCOPE_CHIPLET, got);
      if (got != store.req.data) tb_fail($sformatf("round %0d: stale data after a release", round));
      wait_all(list);
      all.push_back(store);
      all.push_back(rel);
      foreach (list[i]) all.push_back(list[i]);
      list.delete();
    end
    expect_bound("release persistent", all, 2000);
    expect_seen("release_during_persistent", release_during_persistent);
    expect_checks(6);
  endtask

  // (i) Far atomics on a line owned on other chiplets
  task automatic test_far_atomic();
    line_t line;
    xbar_req_t r;
    bhr_tb_txn list[$];
    bhr_tb_txn t;
    sector_data_t got;
    longint unsigned base;
    bit seen[longint unsigned];
    int unsigned per_chiplet;
    line_t data_line;
    bhr_tb_txn data_list[$];
    per_chiplet = 8;
    line = find_line(6, -1, 64'hfb000);
    data_line = find_line(3, -1, 64'hfb100);
    base = 64'h1000;
    do_store(1, line_addr(line, 0), SCOPE_DEVICE, '1, sector_data_t'(base));
    $display("[%0d] %0d atomic adds from every chiplet on a line owned by chiplet 1", tb_cycle,
             per_chiplet);
    for (int i = 0; i < per_chiplet; i++) begin
      for (int c = 0; c < NumChiplets; c++) begin
        r = '0;
        r.op = OP_ATOMIC;
        r.scope = SCOPE_DEVICE;
        r.addr = line_addr(line, 0);
        r.amo_op = AMO_ADD;
        r.amo_size = AMO_SIZE_64;
        r.data[63:0] = 64'd1;
        list.push_back(issue_raw(c, r, 1'b0));

        // Plain traffic beside the atomics, checked by the model
        if (c == i % NumChiplets) begin
          data_list.push_back(issue(c, 1, OP_STORE, SCOPE_DEVICE, line_addr(data_line, i % 2),
                                    random_mask(), random_data()));
        end
        data_list.push_back(issue(c, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(data_line, i % 2), '0, '0));
      end
    end
    wait_all(list);
    wait_all(data_list);
    foreach (data_list[i]) list.push_back(data_list[i]);
    expect_bound("far atomic", list, 2000);
    expect_seen("atomic_owner_remote", atomic_owner_remote);
    foreach (list[i]) begin
      if (list[i].req.op != OP_ATOMIC) continue;
      if (list[i].error) tb_fail("atomic add got error=1");
      if (seen.exists(list[i].rdata[63:0])) tb_fail($sformatf("two atomics returned %h", list[i].rdata[63:0]));
      seen[list[i].rdata[63:0]] = 1'b1;
      if (list[i].rdata[63:0] < base || list[i].rdata[63:0] >= base + per_chiplet * NumChiplets) begin
        tb_fail($sformatf("atomic returned %h, outside the sequence", list[i].rdata[63:0]));
      end
    end
    do_load(3, line_addr(line, 0), SCOPE_DEVICE, got);
    if (got[63:0] != base + per_chiplet * NumChiplets) begin
      tb_fail($sformatf("counter %h after %0d adds, expected %h", got[63:0], per_chiplet * NumChiplets,
                        base + per_chiplet * NumChiplets));
    end
    expect_checks(per_chiplet * NumChiplets);
  endtask


  //--------------------------------------------------------------------------
  // Counterexamples of the protocol models

  // CE-1: two chiplets miss on a cold line with short timeouts, then both evict it clean
  task automatic test_ce1();
    line_t line;
    line_t fill[$];
    bhr_tb_txn list[$];
    short_timeouts();
    line = 64'h110000;
    for (int round = 0; round < 6; round++) begin
      line = find_line(2 * (round % 4), -1, line + 1);
      fill.delete();
      fill.push_back(find_line_in_set(0, int'(set_index(line)), line + 1));
      while (fill.size() < Ways + 2) fill.push_back(find_line_in_set(0, int'(set_index(line)), fill[$] + 1));
      list.push_back(issue(round % 4, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0));
      list.push_back(issue((round + 1) % 4, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
      idle(round * 20);
      foreach (fill[i]) begin
        list.push_back(issue(round % 4, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(fill[i], 0), '0, '0));
        list.push_back(issue((round + 1) % 4, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(fill[i], 1), '0, '0));
      end
      list.push_back(issue((round + 2) % 4, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0));
      wait_all(list);
      list.delete();
    end
    expect_checks(6 * (2 * Ways + 7));
  endtask

  // CE-2: device store misses, a load joins, a chiplet store to the same byte parks behind it
  task automatic test_ce2();
    line_t line;
    bhr_tb_txn first;
    bhr_tb_txn load;
    bhr_tb_txn second;
    sector_data_t got;
    line = 64'h120000;
    for (int round = 0; round < 12; round++) begin
      line = find_line(round % NumSlices, -1, line + 1);
      first = issue(round % 4, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, 0), sector_mask_t'(1), random_data());
      idle(round * 15);
      load = issue(round % 4, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0);
      second = issue(round % 4, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line, 0), sector_mask_t'(1), random_data());
      wait_txn(first);
      wait_txn(load);
      wait_txn(second);
      if (load.rdata[7:0] != first.req.data[7:0]) begin
        tb_fail($sformatf("round %0d: load returned byte %h, the store before it wrote %h (the later store wrote %h)",
                          round, load.rdata[7:0], first.req.data[7:0], second.req.data[7:0]));
      end
      do_load(round % 4, line_addr(line, 0), SCOPE_CHIPLET, got);
      if (got[7:0] != second.req.data[7:0]) tb_fail($sformatf("round %0d: the parked store was lost", round));
    end
    expect_checks(24);
  endtask

  // CE-3: repeated read errors on lines one slice misses on, with its responses held back
  task automatic test_ce3();
    line_t line;
    bhr_tb_txn list[$];
    line = 64'h130000;
    rsp_stall = 90;
    for (int i = 0; i < 6; i++) begin
      line = find_line(2 * (i % 4), -1, line + 1);
      rd_err_left[line] = 6;
      for (int k = 0; k < 4; k++) begin
        list.push_back(issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, k % 2), '0, '0));
      end
    end
    wait_all(list);
    rsp_stall = 0;
    if (stat_read_errors == 0) tb_fail("no read error was injected");
  endtask

  // CE-4: a token return races a take, then a writer needs every token
  task automatic test_ce4();
    line_t line;
    line_t fill[$];
    bhr_tb_txn list[$];
    bhr_tb_txn writer;
    sector_data_t got;
    line = 64'h140000;
    for (int round = 0; round < 6; round++) begin
      line = find_line(0, -1, line + 1);
      fill.delete();
      fill.push_back(find_line_in_set(0, int'(set_index(line)), line + 1));
      while (fill.size() < Ways + 2) fill.push_back(find_line_in_set(0, int'(set_index(line)), fill[$] + 1));

      // Chiplet 0 takes every token, chiplet 2 gets one of them
      do_load(0, line_addr(line, 0), SCOPE_CHIPLET, got);
      do_load(2, line_addr(line, 0), SCOPE_CHIPLET, got);

      // Chiplet 0 evicts, returning the rest to memory
      foreach (fill[i]) list.push_back(issue(0, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(fill[i], 0), '0, '0));
      wait_all(list);
      list.delete();

      // Chiplet 1 misses while chiplet 2 evicts its token
      list.push_back(issue(1, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
      idle(round * 30);
      foreach (fill[i]) list.push_back(issue(2, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(fill[i], 1), '0, '0));
      wait_all(list);
      list.delete();

      // Chiplet 3 writes and must collect every token
      writer = issue(3, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, 0), '1, random_data());
      wait_txn(writer);
      do_load(1, line_addr(line, 0), SCOPE_CHIPLET, got);
      if (got != writer.req.data) tb_fail($sformatf("round %0d: load after the device store read stale data", round));
    end
    expect_checks(6 * (2 * Ways + 8));
  endtask

  // A store parks behind a read miss that is met with one token, and the MSHR retires
  task automatic test_park_retire();
    line_t line;
    bhr_tb_txn list[$];
    bhr_tb_txn store;
    sector_data_t got;
    line = 64'h150000;
    for (int round = 0; round < 8; round++) begin
      line = find_line(round % NumSlices, -1, line + 1);
      do_load(1, line_addr(line, 0), SCOPE_CHIPLET, got);
      do_load(2, line_addr(line, 0), SCOPE_CHIPLET, got);
      list.push_back(issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
      store = issue(0, 0, OP_STORE, (round % 2) ? SCOPE_DEVICE : SCOPE_CHIPLET, line_addr(line, 1), '1,
                    random_data());
      list.push_back(store);
      list.push_back(issue(0, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
      wait_all(list);
      list.delete();
      if (store.error) tb_fail("parked store got error=1");
    end
    expect_checks(32);
  endtask

  //--------------------------------------------------------------------------
  // Registers

  task automatic test_registers();
    logic [31:0] value;
    logic slverr;
    for (int s = 0; s < NumSlices; s++) begin
      apb_read(s, RegId, value);
      if (value[31:16] != 16'h4248 || value[15:8] != 8'h10 || value[1:0] != 2'b11) begin
        tb_fail($sformatf("slice %0d: ID %h", s, value));
      end
      apb_read(s, RegConfig, value);
      if (value != {8'($clog2(Sets)), 8'(Tokens), 8'(Ways), 8'(s)}) begin
        tb_fail($sformatf("slice %0d: CONFIG %h", s, value));
      end
      apb_read(s, RegCtrl, value);
      if (value != 32'h3) tb_fail($sformatf("slice %0d: CTRL reset %h", s, value));
      apb_read(s, RegTimeout, value);
      if (value != 32'd96) tb_fail($sformatf("slice %0d: TIMEOUT reset %h", s, value));
      apb_read(s, RegBackoff, value);
      if (value != 32'h1f) tb_fail($sformatf("slice %0d: BACKOFF reset %h", s, value));
      apb_read(s, RegStatus, value);
      if (value[0] != 1'b1 || value[1] != 1'b0) tb_fail($sformatf("slice %0d: STATUS %h", s, value));
      apb_read(s, RegIrqStatus, value);
      if (value != 32'h0) tb_fail($sformatf("slice %0d: IRQ_STATUS %h after reset", s, value));
      apb_read(s, RegErrInfo, value);
      if (value != 32'h0) tb_fail($sformatf("slice %0d: ERR_INFO %h after reset", s, value));
      apb_write(s, RegTimeout, 32'hffff_f123);
      apb_read(s, RegTimeout, value);
      if (value != 32'h123) tb_fail($sformatf("slice %0d: TIMEOUT reads %h", s, value));
      apb_write(s, RegTimeout, 32'd96);
      apb_write(s, RegBackoff, 32'hffff_ffea);
      apb_read(s, RegBackoff, value);
      if (value != 32'h0a) tb_fail($sformatf("slice %0d: BACKOFF reads %h", s, value));
      apb_write(s, RegBackoff, 32'h1f);
      apb_write(s, RegIrqEnable, 32'hf);
      apb_read(s, RegIrqEnable, value);
      if (value != 32'hf) tb_fail($sformatf("slice %0d: IRQ_ENABLE reads %h", s, value));
      if (irq[s] !== 1'b0) tb_fail($sformatf("slice %0d: irq_o high with no error", s));
      apb_write(s, RegIrqEnable, 32'h0);
      apb_access(s, 1'b0, 12'h03c, '0, value, slverr);
      if (slverr !== 1'b1) tb_fail($sformatf("slice %0d: unmapped read without PSLVERR", s));
      apb_access(s, 1'b1, 12'h7f0, 32'h1, value, slverr);
      if (slverr !== 1'b1) tb_fail($sformatf("slice %0d: unmapped write without PSLVERR", s));
    end
  endtask

  //--------------------------------------------------------------------------
  // Dispatch

  initial begin
    bit done;
    int unsigned stall;
    rst_n = 1'b1;
    tb_cycle = 0;
    #1 rst_n = 1'b0;
    for (int c = 0; c < NumChiplets; c++) hbm_ready_delay[c] = 20;
    bhr_model_init(0);
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("ops=%d", ops_per_stream));
    void'($value$plusargs("rsp_stall=%d", rsp_stall));
    if ($value$plusargs("axi_stall=%d", stall)) begin
      hbm_ar_stall = stall;
      hbm_aw_stall = stall;
      hbm_w_stall = stall;
      hbm_b_stall = stall;
    end
    $display("[0] test %s, watchdog %0d cycles", test_name, watchdog);
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    wait_mem_ready();
    ready_cycle = tb_cycle;
    $display("[%0d] memory-ready", tb_cycle);
    done = 1'b1;
    case (test_name)
      "smoke": test_smoke();
      "random": test_random();
      "random_backpressure": test_random_backpressure();
      "evict": test_evict();
      "mshr_full": test_mshr_full();
      "wcb_full": test_wcb_full();
      "targets_full": test_targets_full();
      "axi_errors": test_axi_errors();
      "axi_error_parked": test_axi_error_parked();
      "malformed": test_malformed();
      "reset": test_reset();
      "litmus": test_litmus();
      "measure_hit": test_measure_hit();
      "measure_remote": test_measure_remote();
      "measure_release": test_measure_release();
      "hammer": test_hammer();
      "hot_line": test_hot_line();
      "hammer_backpressure": test_hammer_backpressure();
      "dr1": test_dr1();
      "dr2": test_dr2();
      "dr3": test_dr3();
      "dr5": test_dr5();
      "dr6": test_dr6();
      "release_parked": test_release_parked();
      "late_tokens": test_late_tokens();
      "evict_race": test_evict_race();
      "two_persistent": test_two_persistent();
      "release_persistent": test_release_persistent();
      "far_atomic": test_far_atomic();
      "registers": test_registers();
      "ce1": test_ce1();
      "ce2": test_ce2();
      "ce3": test_ce3();
      "ce4": test_ce4();
      "park_retire": test_park_retire();
      "random_hard": test_random_hard();
      "build_smoke": test_build_smoke();
      "build_persistent": test_build_persistent();
      "measure_mispredict": test_measure_mispredict();
      "counters": test_counters();
`ifdef BHR_TB_LINKS
      "link": test_link();
`endif
      default: begin
        bit found;
        found = 1'b0;
        run_order_test(test_name, found);
        if (!found) run_load_test(test_name, found);
        if (!found) run_stress_test(test_name, found);
        if (!found) run_side_stream_test(test_name, found);
        if (!found) run_home_credits_test(test_name, found);
        if (!found) begin
          tb_fail($sformatf("unknown test %s", test_name));
          done = 1'b0;
        end
      end
    endcase
    idle(20);
    $display("[%0d] test %s finished", tb_cycle, test_name);
    finish_test(done);
  end
