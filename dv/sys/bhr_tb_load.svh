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

  // The crossbar keeps at most 3 requests of one hot line open at a slice. Once a store parks,
  // every later request of the line parks too, and the port closes to every request while a
  // line has its 4 parking slots taken, which would stall the misses queued behind it and let
  // the MSHRs drain.
  localparam int unsigned HotLineCap = HoldParkedMax - 1;

  // Without the cap the port closes while a hot line fills its parking slots, so the busy rule
  // is not checked and only latency is measured
  bit          hot_capped = 1'b1;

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
    for (int i = 0; i < busy_live_hot[s].size(); i++) begin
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
        if (!hot_capped || hot_open(s, candidate) < HotLineCap) hot = candidate;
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

  // Print each slice's busy figures without judging them
  function automatic void report_busy_window();
    for (int s = 0; s < NumSlices; s++) begin
      if (busy_samples[s] == 0) begin
        $display("NOTE slice %0d: all %0d MSHRs were never busy at once", s, NumMshrs);
      end else begin
        $display("NOTE slice %0d: busy MSHRs from cycle %0d, %0d samples, lowest %0d, mean %0.1f",
                 s, busy_window_from[s], busy_samples[s], busy_min[s],
                 real'(busy_sum[s]) / real'(busy_samples[s]));
      end
    end
  endfunction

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
    if (hot_capped) expect_busy_window();
    else report_busy_window();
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
  // Request counters against the rings

  // A GETS sent this long after the last load of its line at the slice was answered, with no
  // load of the line open there, belongs to no live MSHR
  localparam longint StaleMargin = 16;

  // Transient request flits where they leave their requester, by slice and ring. A broadcast
  // leaves as one flit on each ring, each naming every stop on its side. A predicted first
  // attempt names the home and the predicted holder, so exactly one of its flits names the home,
  // or, when the requester is the home, it leaves as one flit.
  bit          counting_flits;
  int unsigned flit_laps     [NumSlices][2];
  int unsigned broadcast_first[NumSlices][2];
  int unsigned broadcast_retry[NumSlices][2];
  int unsigned predicted_first[NumSlices];
  int unsigned predicted_flits[NumSlices];
  int unsigned stale_requests[NumSlices];

  // Open loads of each line at each port, and the last load answered
  line_t  load_line    [NumSlices][MaxIds];
  int     open_loads   [NumSlices][line_t];
  longint load_answered[NumSlices][line_t];

  function automatic void flits_reset();
    for (int s = 0; s < NumSlices; s++) begin
      flit_laps[s] = '{0, 0};
      broadcast_first[s] = '{0, 0};
      broadcast_retry[s] = '{0, 0};
      predicted_first[s] = 0;
      predicted_flits[s] = 0;
      stale_requests[s] = 0;
    end
  endfunction

  // Stops that a request from s reaches on one ring
  function automatic slice_mask_t ring_side(int s, int ring);
    slice_mask_t side;
    side = '0;
    for (int d = 0; d < NumSlices; d++) begin
      if (d != s && route_clockwise(slice_id_t'(s), slice_id_t'(d)) == (ring == 0)) side[d] = 1'b1;
    end
    return side;
  endfunction

  // Classify one flit leaving slice s, skipping flits that come round again
  function automatic void note_flit(int s, ring_req_t f, int ring);
    slice_mask_t side;
    int home;
    if (f.valid !== 1'b1 || int'(f.msg.requester) != s) return;
    if (!(f.msg.kind inside {REQ_GETS, REQ_GETX})) return;
    if (flit_laps[s][ring] > 0) begin
      flit_laps[s][ring]--;
      return;
    end
    side = ring_side(s, ring);
    home = int'(home_slice(f.msg.line));

    // Count a GETS that no open load of its line explains, once per message
    if (f.msg.kind == REQ_GETS && (f.msg.dest == side ? ring == 0 : home == s || f.msg.dest[home]) &&
        !(open_loads[s].exists(f.msg.line) && open_loads[s][f.msg.line] > 0) &&
        load_answered[s].exists(f.msg.line) &&
        longint'(tb_cycle) - load_answered[s][f.msg.line] > StaleMargin) begin
      stale_requests[s]++;
      if (stale_requests[s] <= 2) begin
        $display("[%0d] slice %0d sends a GETS for line %h (attempt %0d), %0d cycles after its last load there was answered",
                 tb_cycle, s, f.msg.line, f.msg.attempt,
                 longint'(tb_cycle) - load_answered[s][f.msg.line]);
      end
    end

    // Sort into broadcasts, predicted first attempts and flits that fit neither
    if ((f.msg.dest & ~side) != '0 || f.msg.dest == '0) begin
      tb_fail($sformatf("slice %0d: request flit for line %h names stops %b, outside its ring's side %b",
                        s, f.msg.line, f.msg.dest, side));
    end else if (f.msg.dest == side) begin
      if (f.msg.attempt == '0) broadcast_first[s][ring]++;
      else broadcast_retry[s][ring]++;
    end else if (f.msg.attempt != '0) begin
      tb_fail($sformatf("slice %0d: retry for line %h (attempt %0d) sent to %b, not broadcast", s,
                        f.msg.line, f.msg.attempt, f.msg.dest));
    end else begin
      predicted_flits[s]++;
      if (home == s || f.msg.dest[home]) predicted_first[s]++;
    end
  endfunction

  always @(posedge clk) begin
    if (mem_ready && counting_flits) begin
      for (int s = 0; s < NumSlices; s++) begin
        note_flit(s, cw_req_out[s], 0);
        note_flit(s, ccw_req_out[s], 1);
      end

      // A flit back at its requester leaves again in the next cycle
      for (int s = 0; s < NumSlices; s++) begin
        if (cw_req_in[s].valid === 1'b1 && int'(cw_req_in[s].msg.requester) == s &&
            cw_req_in[s].msg.kind inside {REQ_GETS, REQ_GETX}) begin
          flit_laps[s][0]++;
        end
        if (ccw_req_in[s].valid === 1'b1 && int'(ccw_req_in[s].msg.requester) == s &&
            ccw_req_in[s].msg.kind inside {REQ_GETS, REQ_GETX}) begin
          flit_laps[s][1]++;
        end
      end
    end

    // Track open loads per line at every port
    if (mem_ready) begin
      for (int s = 0; s < NumSlices; s++) begin
        if (req_valid[s] && req_ready[s] === 1'b1 && req[s].op == OP_LOAD) begin
          line_t line;
          line = addr_line(req[s].addr);
          load_line[s][req[s].id] = line;
          if (!open_loads[s].exists(line)) open_loads[s][line] = 0;
          open_loads[s][line]++;
        end
        if (rsp_valid[s] === 1'b1 && rsp_ready[s] && rsp[s].op == OP_LOAD) begin
          line_t line;
          line = load_line[s][rsp[s].id];
          if (open_loads[s].exists(line) && open_loads[s][line] > 0) open_loads[s][line]--;
          load_answered[s][line] = longint'(tb_cycle);
        end
      end
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        open_loads[s].delete();
        load_answered[s].delete();
      end
    end
  end

  task automatic test_counters_first_attempt();
    line_t pool[$];
    int unsigned streams;
    int unsigned per_set;
    bhr_tb_txn t;
    longint total_predicted;
    longint total_retry;
    longint total_stale;

    streams = 6;
    per_set = 24;
    hard_timeout = 8;
    hard_backoff = 3;
    atomic_percent = 10;
    void'($value$plusargs("streams=%d", streams));
    void'($value$plusargs("per_set=%d", per_set));
    void'($value$plusargs("timeout=%d", hard_timeout));
    void'($value$plusargs("backoff=%d", hard_backoff));
    void'($value$plusargs("atomics=%d", atomic_percent));

    // Crowded sets, short timeouts and the predictor on
    check_build();
    if (!PredictorBuilt) tb_fail("the predictor is not built in this run");
    make_crowded_pool(pool, per_set, 3, 64'h500000 + 64'h1000 * $urandom_range(255));
    counter_window("first attempts");
    program_timeouts();
    flits_reset();
    counting_flits = 1'b1;
    $display("[%0d] %0d streams per chiplet, %0d ops each, %0d lines (%0d per crowded set), timeout %0d, backoff mask %0d",
             tb_cycle, streams, ops_per_stream, pool.size(), per_set, hard_timeout, hard_backoff);
    run_hard_streams(streams, ops_per_stream, pool);
    $display("[%0d] streams done, draining the buffers", tb_cycle);
    for (int c = 0; c < NumChiplets; c++) do_release(c, SCOPE_DEVICE, t);
    wait_quiet();
    counting_flits = 1'b0;
    read_counters();

    // Compare first attempts, predicted first attempts and retries with the rings
    total_predicted = 0;
    total_retry = 0;
    total_stale = 0;
    for (int s = 0; s < NumSlices; s++) begin
      longint first;
      first = longint'(broadcast_first[s][0]) + longint'(predicted_first[s]);
      $display("[%0d] slice %0d: rings %0d first attempts (%0d predicted, %0d flits) and %0d retries, counters REQ_FIRST %0d PRED_UNICAST %0d REQ_RETRY %0d, %0d stale GETS",
               tb_cycle, s, first, predicted_first[s], predicted_flits[s], broadcast_retry[s][0],
               counter[s][CntReqFirst], counter[s][CntPredUnicast], counter[s][CntReqRetry],
               stale_requests[s]);
      if (broadcast_first[s][0] != broadcast_first[s][1] || broadcast_retry[s][0] != broadcast_retry[s][1]) begin
        tb_fail($sformatf("slice %0d: broadcast flits differ between the rings (first %0d and %0d, retries %0d and %0d)",
                          s, broadcast_first[s][0], broadcast_first[s][1], broadcast_retry[s][0],
                          broadcast_retry[s][1]));
      end
      // A new transient phase after a hold also starts at attempt 0 but counts as a retry, so the
      // rings bound REQ_FIRST from above and fix the sum
      if (counter[s][CntReqFirst] > first) begin
        tb_fail($sformatf("slice %0d: REQ_FIRST is %0d, only %0d attempt-0 requests left on the rings", s,
                          counter[s][CntReqFirst], first));
      end
      if (counter[s][CntReqFirst] + counter[s][CntReqRetry] != first + longint'(broadcast_retry[s][0])) begin
        tb_fail($sformatf("slice %0d: REQ_FIRST + REQ_RETRY is %0d, %0d transient requests left on the rings",
                          s, counter[s][CntReqFirst] + counter[s][CntReqRetry],
                          first + longint'(broadcast_retry[s][0])));
      end
      if (counter[s][CntPredUnicast] != longint'(predicted_first[s])) begin
        tb_fail($sformatf("slice %0d: PRED_UNICAST is %0d, %0d first attempts went to a predicted set",
                          s, counter[s][CntPredUnicast], predicted_first[s]));
      end
      total_predicted += longint'(predicted_first[s]);
      total_retry += longint'(broadcast_retry[s][0]);
      total_stale += longint'(stale_requests[s]);
    end

    // Require predictions and retries in the run
    $display("[%0d] %0d predicted first attempts, %0d retries and %0d stale GETS over all slices",
             tb_cycle, total_predicted, total_retry, total_stale);
    if (total_predicted == 0) tb_fail("no first attempt went to a predicted set");
    if (total_retry == 0) tb_fail("no request was retried");
    expect_checks(NumChiplets * streams * ops_per_stream / 4);
  endtask

  //--------------------------------------------------------------------------
  // Dispatch

  task automatic run_load_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "hammer_busy": hammer_busy(4, "hammer_busy");
      "hammer_busy_one_line": hammer_busy(1, "hammer_busy_one_line");
      "hammer_uncapped": begin
        hot_capped = 1'b0;
        hammer_busy(4, "hammer_uncapped");
      end
      "hammer_busy_backpressure": begin
        rsp_stall = 50;
        hbm_ar_stall = 20;
        hbm_aw_stall = 20;
        hbm_w_stall = 20;
        hbm_b_stall = 20;
        hammer_busy(4, "hammer_busy_backpressure");
      end
      "counters_read_error": test_counters_read_error();
      "counters_first_attempt": test_counters_first_attempt();
      default: found = 1'b0;
    endcase
  endtask
