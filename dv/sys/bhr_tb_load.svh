  // Sustained load and counter accounting

  //--------------------------------------------------------------------------
  // Hammer with every MSHR busy

  localparam int unsigned BusyOpen = 72;
  localparam longint BusyOfferCycles = 5000;
  localparam longint HammerLimit = 2000;

  // A slice must show every MSHR busy within this many cycles of the first offer, and from then
  // to the end of the offered traffic no STATUS sample may fall below the floor, nor the mean
  // below the mean floor
  localparam longint BusyRampCycles = 1000;
  localparam int unsigned BusyFloor = NumMshrs - TargetsPerMshr;
  localparam int unsigned BusyMeanFloor = NumMshrs - 4;

  // The crossbar offers a hot line to a slice only while fewer than 4 of its requests are open
  // there. Once a store parks, every later request of the line parks too, and a line whose 4
  // parking slots are taken holds the port, which would stall the misses queued behind it and
  // let the MSHRs drain.
  localparam int unsigned HotLineCap = HoldParkedMax;

  line_t       busy_hot[$];
  int          busy_hot_of[NumSlices][$];
  line_t       busy_cold_cursor[NumSlices];
  bhr_tb_txn   busy_live_hot[NumSlices][$];
  bhr_tb_txn   busy_cold[$];
  bhr_tb_txn   busy_hot_txns[$];
  longint      busy_offer_end;
  int unsigned busy_capped;

  // STATUS samples of the busy-MSHR count, per slice
  longint      busy_window_from[NumSlices];
  int unsigned busy_samples[NumSlices];
  int unsigned busy_min[NumSlices];
  longint      busy_sum[NumSlices];
  int unsigned busy_full[NumSlices];

  // Next line never used before whose cache slice is s
  function automatic line_t next_cold_line(int s);
    line_t line;
    line = busy_cold_cursor[s];
    do begin
      line = line + 1'b1;
    end while (int'(home_slice(line) % 2) != s % 2);
    busy_cold_cursor[s] = line;
    return line;
  endfunction

  // Open hot requests of one hot line at slice s
  function automatic int unsigned hot_open(int s, int hot);
    int unsigned open;
    open = 0;
    foreach (busy_live_hot[s][i]) begin
      if (!busy_live_hot[s][i].done && busy_live_hot[s][i].stream == hot + 1) open++;
    end
    return open;
  endfunction

  // Queue one request for slice s: a third go to its hot lines, the rest are cold loads
  function automatic void offer_one(int s);
    bhr_tb_txn t;
    int chiplet;
    int hot;
    int pick;
    addr_t addr;
    chiplet = s / 2;
    hot = -1;
    if (busy_hot_of[s].size() != 0 && $urandom_range(2) == 0) begin
      pick = $urandom_range(busy_hot_of[s].size() - 1);
      for (int k = 0; k < busy_hot_of[s].size() && hot < 0; k++) begin
        int candidate;
        candidate = busy_hot_of[s][(pick + k) % busy_hot_of[s].size()];
        if (hot_open(s, candidate) < HotLineCap) hot = candidate;
      end
      if (hot < 0) busy_capped++;
    end
    if (hot >= 0) begin
      addr = line_addr(busy_hot[hot], $urandom_range(1));
      case ($urandom_range(2))
        0: t = issue(chiplet, hot + 1, OP_LOAD, $urandom_range(1) ? SCOPE_DEVICE : SCOPE_CHIPLET,
                     addr, '0, '0);
        1: t = issue(chiplet, hot + 1, OP_STORE, SCOPE_CHIPLET, addr, random_mask(), random_data());
        default: t = issue(chiplet, hot + 1, OP_STORE, SCOPE_DEVICE, addr, random_mask(),
                           random_data());
      endcase
      busy_live_hot[s].push_back(t);
      busy_hot_txns.push_back(t);
    end else begin
      addr = line_addr(next_cold_line(s), $urandom_range(1));
      t = issue(chiplet, 0, OP_LOAD, SCOPE_CHIPLET, addr, '0, '0);
      busy_cold.push_back(t);
    end
  endfunction

  // Keep two requests queued at every port until the offered traffic ends
  task automatic offer_busy_traffic();
    while (longint'(tb_cycle) < busy_offer_end) begin
      @(negedge clk);
      for (int s = 0; s < NumSlices; s++) begin
        while (busy_live_hot[s].size() != 0 && busy_live_hot[s][0].done) begin
          void'(busy_live_hot[s].pop_front());
        end
        while (port_q[s].size() < 2) offer_one(s);
      end
    end
  endtask

  // Sample STATUS on every slice until the offered traffic ends
  task automatic sample_busy_mshrs(longint start);
    for (int s = 0; s < NumSlices; s++) begin
      busy_window_from[s] = -1;
      busy_samples[s] = 0;
      busy_min[s] = NumMshrs;
      busy_sum[s] = 0;
      busy_full[s] = 0;
    end
    for (int s = 0; s < NumSlices; s++) begin
      automatic int ss = s;
      fork
        begin
          logic [31:0] value;
          int unsigned busy;
          while (longint'(tb_cycle) < busy_offer_end) begin
            apb_read(ss, RegStatus, value);
            busy = int'(value[15:8]);
            if (busy_window_from[ss] < 0 && busy == NumMshrs &&
                longint'(tb_cycle) - start <= BusyRampCycles) begin
              busy_window_from[ss] = longint'(tb_cycle);
            end
            if (busy_window_from[ss] >= 0) begin
              busy_samples[ss]++;
              busy_sum[ss] += longint'(busy);
              if (busy < busy_min[ss]) busy_min[ss] = busy;
              if (busy == NumMshrs) busy_full[ss]++;
            end
          end
        end
      join_none
    end
    wait fork;
  endtask

  // Print progress while the traffic is offered and drained
  task automatic busy_progress(longint start);
    while (longint'(tb_cycle) < busy_offer_end) begin
      idle(500);
      $display("[%0d] %0d cycles offered: %0d cold and %0d hot requests queued, open per slice %0d %0d %0d %0d %0d %0d %0d %0d",
               tb_cycle, longint'(tb_cycle) - start, busy_cold.size(), busy_hot_txns.size(),
               outstanding[0], outstanding[1], outstanding[2], outstanding[3], outstanding[4],
               outstanding[5], outstanding[6], outstanding[7]);
    end
  endtask

  // Fail unless every slice kept its MSHRs busy over its window
  function automatic void expect_busy_window();
    $display("NOTE busy rule: STATUS must show all %0d MSHRs busy within %0d cycles of the first offer, and from then to the end of the offered traffic no sample may read below %0d and the mean may not fall below %0d",
             NumMshrs, BusyRampCycles, BusyFloor, BusyMeanFloor);
    for (int s = 0; s < NumSlices; s++) begin
      if (busy_window_from[s] < 0 || busy_samples[s] == 0) begin
        tb_fail($sformatf("slice %0d never showed all %0d MSHRs busy within %0d cycles", s, NumMshrs,
                          BusyRampCycles));
        continue;
      end
      $display("NOTE slice %0d: busy MSHRs from cycle %0d to %0d, %0d samples, lowest %0d, mean %0.1f, %0d samples at %0d",
               s, busy_window_from[s], busy_offer_end, busy_samples[s], busy_min[s],
               real'(busy_sum[s]) / real'(busy_samples[s]), busy_full[s], NumMshrs);
      if (busy_min[s] < BusyFloor) begin
        tb_fail($sformatf("slice %0d: STATUS showed only %0d busy MSHRs during the measurement", s,
                          busy_min[s]));
      end
      if (busy_sum[s] < longint'(BusyMeanFloor) * longint'(busy_samples[s])) begin
        tb_fail($sformatf("slice %0d: a mean of %0.1f busy MSHRs during the measurement", s,
                          real'(busy_sum[s]) / real'(busy_samples[s])));
      end
    end
  endfunction

  // Worst latency of a list and the number of requests above the limit
  function automatic longint worst_latency_of(ref bhr_tb_txn list[$], ref int unsigned over);
    longint worst;
    worst = 0;
    foreach (list[i]) begin
      if (!list[i].done) begin
        tb_fail($sformatf("request %0d of a hammer list never completed", i));
        continue;
      end
      if (list[i].latency() > HammerLimit) over++;
      if (list[i].latency() > worst) worst = list[i].latency();
    end
    return worst;
  endfunction

  task automatic hammer_busy(int unsigned hot_count, string name);
    longint start;
    longint worst_cold;
    longint worst_hot;
    int unsigned over;

    // Hot lines of alternating home parity, spread over the chiplets
    busy_hot.delete();
    for (int s = 0; s < NumSlices; s++) busy_hot_of[s].delete();
    for (int i = 0; i < hot_count; i++) begin
      int home;
      home = (hot_count == 1) ? 5 : 2 * i + (i % 2);
      busy_hot.push_back(find_line(home, -1, 64'h3f0000 + 64'h100 * i));
      for (int s = 0; s < NumSlices; s++) begin
        if (int'(home % 2) == s % 2) busy_hot_of[s].push_back(i);
      end
    end
    for (int s = 0; s < NumSlices; s++) busy_cold_cursor[s] = line_t'(64'h400000 + 64'h20000 * s);
    foreach (busy_hot[i]) begin
      $display("[%0d] hot line %0d: %h, home slice %0d", tb_cycle, i, busy_hot[i],
               home_slice(busy_hot[i]));
    end
    $display("[%0d] every port offered a request each cycle while below %0d open requests, for %0d cycles",
             tb_cycle, BusyOpen, BusyOfferCycles);

    // Offer, sample and report, then drain
    start = longint'(tb_cycle);
    busy_offer_end = start + BusyOfferCycles;
    busy_capped = 0;
    offer_limit = BusyOpen;
    fork
      offer_busy_traffic();
      sample_busy_mshrs(start);
      busy_progress(start);
    join
    $display("[%0d] offers end: %0d cold loads and %0d hot-line requests queued, %0d hot picks went cold at the line cap",
             tb_cycle, busy_cold.size(), busy_hot_txns.size(), busy_capped);
    wait_all(busy_cold);
    wait_all(busy_hot_txns);
    offer_limit = 0;
    $display("[%0d] drained", tb_cycle);

    // Latency of every request, acceptance to response
    report_latencies("cold loads", busy_cold);
    report_latencies("hot-line requests", busy_hot_txns);
    over = 0;
    worst_cold = worst_latency_of(busy_cold, over);
    worst_hot = worst_latency_of(busy_hot_txns, over);
    measure({name, "_worst_cold"}, worst_cold, HammerLimit);
    measure({name, "_worst_hot"}, worst_hot, HammerLimit);
    measure({name, "_over_2000"}, longint'(over), 0);
    expect_busy_window();
    expect_checks(busy_cold.size());
  endtask

  //--------------------------------------------------------------------------
  // Load counters with a read error

  localparam int ErrorSlice = 2;
  localparam int unsigned ErrorStores = WcbEntries;
  localparam int unsigned ErrorLoads = 54;
  localparam int unsigned LineRequests = 12;

  task automatic test_counters_read_error();
    bhr_tb_txn fill[$];
    bhr_tb_txn line_txns[$];
    bhr_tb_txn t;
    line_t line;
    line_t cold;
    logic [31:0] status;
    int unsigned busy;
    int unsigned buffered;
    bit full;
    int unsigned loads;
    int unsigned line_loads;
    int unsigned errors_before;
    longint settled;

    // Fail every read of one line of the slice, with DECERR
    line = find_line(6, -1, 64'h3e0000);
    rd_err_left[line] = 1000;
    rd_err_decode = 1'b1;
    counter_window("read error");
    errors_before = stat_read_errors;
    $display("[%0d] slice %0d: line %h (home slice %0d) will fail every read with DECERR", tb_cycle,
             ErrorSlice, line, home_slice(line));

    // Fill the write-combining buffer and every MSHR with misses to other lines
    cold = line_t'(64'h3e8000);
    for (int unsigned i = 0; i < ErrorStores + ErrorLoads; i++) begin
      do begin
        cold = cold + 1'b1;
      end while (route(ErrorSlice / 2, line_addr(cold, 0)) != ErrorSlice);
      if (i < ErrorStores) begin
        fill.push_back(issue(ErrorSlice / 2, 0, OP_STORE, SCOPE_CHIPLET, line_addr(cold, i % 2),
                             random_mask(), random_data()));
      end else begin
        fill.push_back(issue(ErrorSlice / 2, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(cold, i % 2), '0,
                             '0));
      end
    end
    while (port_q[ErrorSlice].size() != 0) @(posedge clk);

    // Check that the slice shows every MSHR busy and the buffer full
    full = 1'b0;
    busy = 0;
    buffered = 0;
    for (int poll = 0; poll < 20 && !full; poll++) begin
      apb_read(ErrorSlice, RegStatus, status);
      busy = int'(status[15:8]);
      buffered = int'(status[23:16]);
      full = (busy == NumMshrs && buffered == WcbEntries);
    end
    $display("[%0d] %0d misses accepted, STATUS shows %0d busy MSHRs and %0d buffer entries",
             tb_cycle, fill.size(), busy, buffered);
    if (!full) begin
      tb_fail($sformatf("slice %0d never showed %0d busy MSHRs and %0d buffer entries after %0d misses",
                        ErrorSlice, NumMshrs, WcbEntries, fill.size()));
    end

    // Loads of the failing line with chiplet stores among them
    for (int unsigned i = 0; i < LineRequests; i++) begin
      if (i % 3 == 2) begin
        t = issue(ErrorSlice / 2, 1, OP_STORE, SCOPE_CHIPLET, line_addr(line, i % 2), random_mask(),
                  random_data());
      end else begin
        t = issue(ErrorSlice / 2, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(line, i % 2), '0, '0);
      end
      line_txns.push_back(t);
    end
    wait_all(fill);
    wait_all(line_txns);
    $display("[%0d] every request answered, %0d read errors returned", tb_cycle,
             stat_read_errors - errors_before);
    if (stat_read_errors == errors_before) tb_fail("no read of the line returned an error");

    // Every load of the line gets the error
    loads = 0;
    line_loads = 0;
    foreach (fill[i]) if (fill[i].req.op == OP_LOAD) loads++;
    foreach (line_txns[i]) begin
      $display("[%0d] line request %0d: op %0d accepted at %0d, answered at %0d, error %0d", tb_cycle,
               i, line_txns[i].req.op, line_txns[i].t_accept[ErrorSlice % 2],
               line_txns[i].t_response[ErrorSlice % 2], line_txns[i].error);
      if (line_txns[i].req.op != OP_LOAD) continue;
      loads++;
      line_loads++;
      if (!line_txns[i].error) begin
        tb_fail($sformatf("load %0d of line %h was answered without the read error", i, line));
      end
    end

    // Every accepted load counted once, on every slice
    for (int c = 0; c < NumChiplets; c++) do_release(c, SCOPE_DEVICE, t);
    wait_quiet();
    read_counters();
    for (int s = 0; s < NumSlices; s++) begin
      settled = counter[s][CntReadHit] + counter[s][CntReadMiss] + counter[s][CntLoadJoin];
      $display("[%0d] slice %0d: READ_HIT %0d + READ_MISS %0d + LOAD_JOIN %0d = %0d, %0d loads accepted",
               tb_cycle, s, counter[s][CntReadHit], counter[s][CntReadMiss],
               counter[s][CntLoadJoin], settled, seen_loads[s]);
      if (settled != longint'(seen_loads[s])) begin
        tb_fail($sformatf("slice %0d: READ_HIT + READ_MISS + LOAD_JOIN is %0d, %0d loads were accepted",
                          s, settled, seen_loads[s]));
      end
    end
    if (seen_loads[ErrorSlice] != loads) begin
      tb_fail($sformatf("slice %0d: the port monitor saw %0d loads, %0d were issued", ErrorSlice,
                        seen_loads[ErrorSlice], loads));
    end
    $display("[%0d] %0d loads issued to slice %0d, %0d of them to the failing line", tb_cycle, loads,
             ErrorSlice, line_loads);
    rd_err_left[line] = 0;
    rd_err_decode = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Dispatch

  task automatic run_load_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "hammer_busy": hammer_busy(4, "hammer_busy");
      "hammer_busy_one_line": hammer_busy(1, "hammer_busy_one_line");
      "hammer_busy_backpressure": begin
        rsp_stall = 50;
        hbm_ar_stall = 20;
        hbm_aw_stall = 20;
        hbm_w_stall = 20;
        hbm_b_stall = 20;
        hammer_busy(4, "hammer_busy_backpressure");
      end
      "counters_read_error": test_counters_read_error();
      default: found = 1'b0;
    endcase
  endtask
