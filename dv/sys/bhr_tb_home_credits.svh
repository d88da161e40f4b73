  // Home response order and reply waits

  // Replies that wait longer than this after their data are reported, not failed. Their order
  // is what the test judges.
  localparam longint ReplyWaitBound = 200;

  // Directed test: loads offered per round and rounds
  localparam int unsigned CreditLoads = 96;
  localparam int unsigned CreditRounds = 3;

  typedef logic [2*SliceIdW+LineAddrW-1:0] home_key_t;

  bit home_watch_on;

  // Per home h and cache d: responses on the ring, memory waits whose reply h has not sent
  int          home_flight   [NumSlices][NumSlices];
  int          stop_flight   [NumSlices][NumSlices];
  int          waits_open    [NumSlices][NumSlices];
  int          home_owed_peak[NumSlices][NumSlices];
  int          stop_owed_peak[NumSlices][NumSlices];
  longint      owed_over_at  [NumSlices][NumSlices];
  int unsigned waits_seen    [NumSlices][NumSlices];
  int unsigned replies_timed [NumSlices][NumSlices];
  int unsigned owed_over_count;

  // Memory waits by home, cache and line: send cycles of those not yet answered, and counts
  longint      wait_sent    [home_key_t][$];
  int unsigned wait_arrived [home_key_t];
  int unsigned bound_arrived[home_key_t];
  bit          reply_bound  [home_key_t][$];

  // Reads of each home: line by AXI id, last data beat, reads returned and replies sent
  line_t       home_read_line[NumSlices][1 << AxiIdW][$];
  longint      data_back     [NumSlices][line_t];
  int unsigned reads_back    [NumSlices][line_t];
  int unsigned replies_sent  [NumSlices][line_t];
  longint      reply_wait_worst;
  int unsigned reply_wait_over;

  // Replies toward each cache whose RSP_MEMWAIT left before their data returned, in data order
  line_t       ordered_lines [NumSlices][NumSlices][$];
  int unsigned ordered_checked;
  int unsigned order_faults;

  initial begin
    if ($test$plusargs("home_watch")) home_watch_on = 1'b1;
  end

  function automatic home_key_t home_key(int h, int d, line_t line);
    return {slice_id_t'(h), slice_id_t'(d), line};
  endfunction

  // A response of the line's home agent about a memory read
  function automatic bit home_memory_rsp(rsp_hdr_t hdr);
    return hdr.agent == AGENT_CACHE && (hdr.memory || hdr.kind != RSP_TOK) &&
        hdr.src == home_slice(hdr.line);
  endfunction

  function automatic void home_watch_reset();
    for (int h = 0; h < NumSlices; h++) begin
      for (int d = 0; d < NumSlices; d++) begin
        home_flight[h][d] = 0;
        stop_flight[h][d] = 0;
        waits_open[h][d] = 0;
        home_owed_peak[h][d] = 0;
        stop_owed_peak[h][d] = 0;
        owed_over_at[h][d] = -1;
        waits_seen[h][d] = 0;
        replies_timed[h][d] = 0;
      end
      for (int id = 0; id < (1 << AxiIdW); id++) home_read_line[h][id].delete();
      data_back[h].delete();
      reads_back[h].delete();
      replies_sent[h].delete();
      for (int d = 0; d < NumSlices; d++) ordered_lines[h][d].delete();
    end
    ordered_checked = 0;
    order_faults = 0;
    wait_sent.delete();
    wait_arrived.delete();
    bound_arrived.delete();
    reply_bound.delete();
    owed_over_count = 0;
    reply_wait_worst = 0;
    reply_wait_over = 0;
  endfunction

  initial home_watch_reset();

  // Reads of home h: note the line of each address and the last data beat of each read
  function automatic void watch_home_reads(int h);
    int c;
    int p;
    line_t line;
    c = h / 2;
    p = h % 2;
    if (arvalid[c][p] === 1'b1 && arready[c][p]) begin
      home_read_line[h][arid[c][p]].push_back(addr_line(araddr[c][p]));
    end
    if (rvalid[c][p] && rready[c][p] === 1'b1 && rlast[c][p] &&
        home_read_line[h][rid[c][p]].size() != 0) begin
      line = home_read_line[h][rid[c][p]].pop_front();
      if (!reads_back[h].exists(line)) reads_back[h][line] = 0;
      reads_back[h][line]++;
      data_back[h][line] = longint'(tb_cycle);

      // Queue the reply in data order when its memory wait has already left
      for (int d = 0; d < NumSlices; d++) begin
        home_key_t key;
        key = home_key(h, d, line);
        if (d != h && wait_sent.exists(key) && wait_sent[key].size() != 0) begin
          ordered_lines[h][d].push_back(line);
        end
      end
    end
  endfunction

  // A response reaching cache d from another slice
  function automatic void watch_credit_arrival(ring_rsp_t f, int d);
    int h;
    home_key_t key;
    bit bound;
    if (f.valid !== 1'b1 || f.pair_head !== 1'b1 || f.hdr.agent != AGENT_CACHE) return;
    if (int'(f.hdr.dest) != d || int'(f.hdr.src) == d) return;
    h = int'(f.hdr.src);
    if (stop_flight[h][d] > 0) stop_flight[h][d]--;
    if (!home_memory_rsp(f.hdr)) return;
    if (home_flight[h][d] > 0) home_flight[h][d]--;
    key = home_key(h, d, f.hdr.line);

    // Count a memory wait, or check that a reply comes after its wait
    if (f.hdr.kind == RSP_MEMWAIT) begin
      if (!wait_arrived.exists(key)) wait_arrived[key] = 0;
      wait_arrived[key]++;
      return;
    end
    if (!reply_bound.exists(key) || reply_bound[key].size() == 0) return;
    bound = reply_bound[key].pop_front();
    if (!bound) return;
    if (!bound_arrived.exists(key)) bound_arrived[key] = 0;
    bound_arrived[key]++;
    if (!wait_arrived.exists(key) || wait_arrived[key] < bound_arrived[key]) begin
      tb_fail($sformatf("home %0d: reply for line %h reaches slice %0d before its RSP_MEMWAIT", h,
                        f.hdr.line, d));
    end
  endfunction

  // A response leaving slice h for another slice's cache
  function automatic void watch_credit_send(ring_rsp_t f, int h);
    int d;
    home_key_t key;
    line_t line;
    bit bound;
    longint held;
    if (f.valid !== 1'b1 || f.pair_head !== 1'b1 || f.hdr.agent != AGENT_CACHE) return;
    if (int'(f.hdr.src) != h || int'(f.hdr.dest) == h) return;
    d = int'(f.hdr.dest);
    line = f.hdr.line;
    stop_flight[h][d]++;
    if (!home_memory_rsp(f.hdr)) return;
    home_flight[h][d]++;
    key = home_key(h, d, line);

    // Open a memory wait
    if (f.hdr.kind == RSP_MEMWAIT) begin
      wait_sent[key].push_back(longint'(tb_cycle));
      waits_open[h][d]++;
      waits_seen[h][d]++;
      return;
    end

    // A reply in the data-ordered set leaves only after those whose data returned before it
    foreach (ordered_lines[h][d][i]) begin
      if (ordered_lines[h][d][i] == line) begin
        ordered_checked++;
        if (i != 0) begin
          order_faults++;
          tb_fail($sformatf("home %0d: reply for line %h to slice %0d passes %0d older replies, the first for line %h",
                            h, line, d, i, ordered_lines[h][d][0]));
        end
        ordered_lines[h][d].delete(i);
        break;
      end
    end

    // Close the oldest open wait of the line, if any (a persistent take sends none)
    bound = wait_sent.exists(key) && wait_sent[key].size() != 0;
    if (bound) begin
      void'(wait_sent[key].pop_front());
      waits_open[h][d]--;
    end
    reply_bound[key].push_back(bound);

    // Time the reply from its read's last data beat
    if (!replies_sent[h].exists(line)) replies_sent[h][line] = 0;
    replies_sent[h][line]++;
    if (!reads_back[h].exists(line) || reads_back[h][line] < replies_sent[h][line]) begin
      tb_fail($sformatf("home %0d: reply %0d for line %h to slice %0d, but only %0d reads of the line returned",
                        h, replies_sent[h][line], line, d,
                        reads_back[h].exists(line) ? reads_back[h][line] : 0));
      return;
    end
    held = longint'(tb_cycle) - data_back[h][line];
    replies_timed[h][d]++;
    if (held > reply_wait_worst) reply_wait_worst = held;
    if (held > ReplyWaitBound) begin
      reply_wait_over++;
      if (reply_wait_over <= 3) begin
        $display("[%0d] home %0d: reply for line %h to slice %0d leaves %0d cycles after its read data (cycle %0d)",
                 tb_cycle, h, line, d, held, data_back[h][line]);
      end
    end
  endfunction

  // Owed credits of every pair after this cycle's arrivals and sends
  function automatic void check_owed_credits();
    int home_owed;
    int stop_owed;
    for (int h = 0; h < NumSlices; h++) begin
      for (int d = 0; d < NumSlices; d++) begin
        if (h == d) continue;
        home_owed = home_flight[h][d] + waits_open[h][d];
        stop_owed = stop_flight[h][d] + waits_open[h][d];
        if (home_owed > home_owed_peak[h][d]) home_owed_peak[h][d] = home_owed;
        if (stop_owed > stop_owed_peak[h][d]) stop_owed_peak[h][d] = stop_owed;
        if ((home_owed > int'(CreditsPerSource) || stop_owed > int'(CreditsPerSource)) &&
            owed_over_at[h][d] < 0) begin
          owed_over_at[h][d] = longint'(tb_cycle);
          owed_over_count++;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!mem_ready) begin
      home_watch_reset();
    end else if (home_watch_on) begin
      // Reads first, then arrivals before sends, so the count never runs ahead of the ring
      for (int h = 0; h < NumSlices; h++) watch_home_reads(h);
      for (int d = 0; d < NumSlices; d++) begin
        watch_credit_arrival(cw_rsp_in[d], d);
        watch_credit_arrival(ccw_rsp_in[d], d);
      end
      for (int h = 0; h < NumSlices; h++) begin
        watch_credit_send(cw_rsp_out[h], h);
        watch_credit_send(ccw_rsp_out[h], h);
      end
      check_owed_credits();
    end
  end

  function automatic int unsigned home_replies_timed();
    int unsigned timed;
    timed = 0;
    for (int h = 0; h < NumSlices; h++) begin
      for (int d = 0; d < NumSlices; d++) timed += replies_timed[h][d];
    end
    return timed;
  endfunction

  // Print every pair that carried memory responses and judge the peaks and waits
  function automatic void report_home_watch();
    int home_worst;
    int stop_worst;
    int unsigned timed;
    int unsigned stale;
    int          flight;
    longint stale_after;
    if (!home_watch_on) return;
    home_worst = 0;
    stop_worst = 0;
    timed = home_replies_timed();
    flight = 0;
    for (int h = 0; h < NumSlices; h++) begin
      for (int d = 0; d < NumSlices; d++) begin
        if (h == d) continue;
        flight += stop_flight[h][d];
        if (home_owed_peak[h][d] > home_worst) home_worst = home_owed_peak[h][d];
        if (stop_owed_peak[h][d] > stop_worst) stop_worst = stop_owed_peak[h][d];
        if (waits_seen[h][d] == 0 && replies_timed[h][d] == 0) continue;
        $display("NOTE home %0d to slice %0d: %0d RSP_MEMWAIT, %0d replies timed, at most %0d memory responses owed, %0d with the stop's other responses%s",
                 h, d, waits_seen[h][d], replies_timed[h][d], home_owed_peak[h][d],
                 stop_owed_peak[h][d],
                 owed_over_at[h][d] < 0 ? "" : $sformatf(", above %0d from cycle %0d",
                                                          CreditsPerSource, owed_over_at[h][d]));
      end
    end

    // Count waits that no reply followed within a read and the reply bound
    stale = 0;
    stale_after = memory_latency_max + ReplyWaitBound + 2 * RingLap;
    foreach (wait_sent[key]) begin
      for (int i = 0; i < wait_sent[key].size(); i++) begin
        if (longint'(tb_cycle) - wait_sent[key][i] > stale_after) stale++;
      end
    end
    $display("NOTE home replies: %0d timed, %0d more than %0d cycles after their data, %0d waits open longer than %0d cycles, %0d cache-bound responses still on the ring",
             timed, reply_wait_over, ReplyWaitBound, stale, stale_after, flight);
    $display("NOTE home responses owed to one cache at most %0d, %0d with the stop's other responses",
             home_worst, stop_worst);
    $display("NOTE home reply waits: worst %0d cycles after the data, %0d data-ordered replies checked",
             reply_wait_worst, ordered_checked);
    $display("MEASURE home_reply_wait_worst %0d none", reply_wait_worst);
    measure("home_reply_order_faults", longint'(order_faults), 0);
    if (ordered_checked == 0) tb_fail("the home order monitor checked no reply");
  endfunction

  //--------------------------------------------------------------------------
  // Cold loads of one home from one chiplet

  task automatic test_home_credits();
    int chiplet;
    int home;
    int slice;
    line_t cursor;
    bhr_tb_txn all[$];

    // Pick the chiplet, its slice and a home of the same parity on another slice
    chiplet = 0;
    home = 2;
    void'($value$plusargs("chiplet=%d", chiplet));
    void'($value$plusargs("home=%d", home));
    slice = 2 * chiplet + home % 2;
    if (slice == home) tb_fail($sformatf("home %0d is the cache slice of chiplet %0d", home, chiplet));
    home_watch_on = 1'b1;
    cursor = line_t'(64'h600000);
    $display("[%0d] chiplet %0d offers %0d loads of lines of home %0d to slice %0d, %0d rounds",
             tb_cycle, chiplet, CreditLoads, home, slice, CreditRounds);

    // Offer each round at once and wait for every answer
    for (int unsigned round = 0; round < CreditRounds; round++) begin
      bhr_tb_txn list[$];
      longint worst;
      for (int unsigned i = 0; i < CreditLoads; i++) begin
        cursor = find_line(home, -1, cursor + 1'b1);
        list.push_back(issue(chiplet, int'(round), OP_LOAD, SCOPE_CHIPLET,
                             line_addr(cursor, i % 2), '0, '0));
      end
      wait_all(list);
      worst = 0;
      foreach (list[i]) if (list[i].latency() > worst) worst = list[i].latency();
      $display("[%0d] round %0d: accepted from cycle %0d to %0d, worst latency %0d cycles", tb_cycle,
               round, list[0].t_accept[slice % 2], list[$].t_accept[slice % 2], worst);
      foreach (list[i]) all.push_back(list[i]);
    end

    // Every load needs a reply of the home, after RSP_MEMWAIT unless a persistent take sent it
    report_latencies("cold loads", all);
    $display("[%0d] home %0d to slice %0d: %0d RSP_MEMWAIT and %0d replies seen, %0d persistent requests from slice %0d",
             tb_cycle, home, slice, waits_seen[home][slice], replies_timed[home][slice],
             seen_pacts[slice], slice);
    if (replies_timed[home][slice] < CreditLoads * CreditRounds) begin
      tb_fail($sformatf("only %0d replies from home %0d to slice %0d were timed for %0d cold loads",
                        replies_timed[home][slice], home, slice, CreditLoads * CreditRounds));
    end
    expect_checks(CreditLoads * CreditRounds);
  endtask

  //--------------------------------------------------------------------------
  // Dispatch

  task automatic run_home_credits_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "home_credits": test_home_credits();
      "home_credits_hammer": begin
        home_watch_on = 1'b1;
        hammer_busy(4, "home_credits_hammer");
        if (home_replies_timed() == 0) tb_fail("the home order monitor timed no reply");
      end
      default: found = 1'b0;
    endcase
  endtask
