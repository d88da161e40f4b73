// Same-line stress with atomics, stores and errors

  //--------------------------------------------------------------------------
  // Port records

  // A request counts as still waiting at a cycle when its response is offered at least this many
  // cycles later, not counting cycles in which its port held a response back. A response that
  // was ready earlier leaves within the slice's few response slots once the port takes responses
  // again, so only a request not yet performed can wait this long.
  localparam longint StressWaitMargin = 64;

  // A request reaches P2 within this many cycles of acceptance (admission term of the request
  // bound)
  localparam longint StressAdmit = 32;

  // A side-path request is answered within this many cycles of acceptance
  localparam longint StressSideLimit = 4;

  // The port may stay closed while any line of its slice is at the parking limit, while a
  // second device release is open, or while the replay queue may be full. Otherwise, with no
  // response held back for StressQuietWindow cycles, a presented request is taken within
  // StressAcceptLimit cycles, because six requests at most are ahead of it and the pipeline
  // takes one in every 4 cycles.
  localparam longint StressAcceptLimit = 32;
  localparam longint StressQuietWindow = 128;

  typedef struct {
    int        slice;
    int        id;
    line_t     line;
    xbar_op_e  op;
    scope_e    scope;
    amo_op_e   amo_op;
    amo_size_e amo_size;
    longint    accepted;
    longint    offered;
    longint    answered;
    longint    stall_at_accept;
    longint    stall_at_offer;
    bit        quiet_before;
    bit        error;
  } stress_rec_t;

  typedef struct {
    int     slice;
    line_t  line;
    longint cycle;
    longint stall;
  } stress_event_t;

  stress_rec_t   stress_recs[$];
  int            stress_open[NumSlices][MaxIds];
  int            stress_by_line[NumSlices][line_t][$];
  int            stress_line_open[NumSlices][line_t];
  longint        stress_stall[NumSlices];
  longint        stress_last_stall[NumSlices];
  int            stress_held_id[NumSlices];
  bit            stress_held_failed[NumSlices];
  longint        stress_free_since[NumSlices];
  int            stress_crowded[NumSlices];
  stress_event_t stress_held[$];
  stress_event_t stress_errors_seen[$];
  bit            stress_monitor_on;
  int unsigned   stress_side_checked;
  int unsigned   stress_side_skipped;
  longint        stress_side_worst;
  int unsigned   stress_fail_count[string];

  initial begin
    for (int s = 0; s < NumSlices; s++) begin
      for (int id = 0; id < int'(MaxIds); id++) stress_open[s][id] = -1;
      stress_stall[s] = 0;
      stress_last_stall[s] = -1000000;
      stress_held_id[s] = -1;
      stress_held_failed[s] = 1'b0;
      stress_crowded[s] = 0;
    end
  end

  // Report the first few failures of each kind and count the rest
  function automatic void stress_fail(string kind, string message);
    if (!stress_fail_count.exists(kind)) stress_fail_count[kind] = 0;
    stress_fail_count[kind]++;
    if (stress_fail_count[kind] <= 3) tb_fail($sformatf("%s: %s", kind, message));
  endfunction

  function automatic bit line_op(xbar_op_e op);
    return op == OP_LOAD || op == OP_STORE || op == OP_ATOMIC;
  endfunction

  function automatic bit side_op(xbar_op_e op, scope_e scope);
    return op == OP_ACQUIRE || (op == OP_RELEASE && scope != SCOPE_DEVICE);
  endfunction

  function automatic string op_name(xbar_op_e op, scope_e scope);
    string scopes[3] = '{"workgroup", "chiplet", "device"};
    string name;
    case (op)
      OP_LOAD: name = "load";
      OP_STORE: name = "store";
      OP_ATOMIC: name = "atomic";
      OP_RELEASE: name = "release";
      OP_ACQUIRE: name = "acquire";
      default: name = "op?";
    endcase
    return (int'(scope) < 3) ? {scopes[int'(scope)], " ", name} : name;
  endfunction

  function automatic int open_device_releases(int s);
    int count;
    count = 0;
    for (int id = 0; id < int'(MaxIds); id++) begin
      if (stress_open[s][id] >= 0 && stress_recs[stress_open[s][id]].op == OP_RELEASE &&
          stress_recs[stress_open[s][id]].scope == SCOPE_DEVICE) begin
        count++;
      end
    end
    return count;
  endfunction

  // Open requests that may wait in the replay queue
  function automatic int open_line_requests(int s);
    int count;
    line_t line;
    count = 0;
    if (stress_line_open[s].first(line)) begin
      do count += stress_line_open[s][line]; while (stress_line_open[s].next(line));
    end
    return count;
  endfunction

  function automatic string rec_text(stress_rec_t r);
    return $sformatf("%s of line %h at slice %0d (id %0d, accepted %0d, offered %0d)",
                     op_name(r.op, r.scope), r.line, r.slice, r.id, r.accepted, r.offered);
  endfunction

  // Port monitor
  always @(posedge clk) begin
    if (mem_ready && stress_monitor_on) begin
      for (int s = 0; s < NumSlices; s++) begin
        // Record an accepted request
        if (req_valid[s] && req_ready[s] === 1'b1) begin
          stress_rec_t r;
          r.slice = s;
          r.id = int'(req[s].id);
          r.line = addr_line(req[s].addr);
          r.op = req[s].op;
          r.scope = req[s].scope;
          r.amo_op = req[s].amo_op;
          r.amo_size = req[s].amo_size;
          r.accepted = longint'(tb_cycle);
          r.offered = -1;
          r.answered = -1;
          r.stall_at_accept = stress_stall[s];
          r.stall_at_offer = -1;
          r.quiet_before = longint'(tb_cycle) - stress_last_stall[s] > StressQuietWindow;
          r.error = 1'b0;
          if (stress_open[s][r.id] >= 0) begin
            stress_fail("exactly once", $sformatf("slice %0d accepted id %0d while it was open",
                                                  s, r.id));
          end
          stress_recs.push_back(r);
          stress_open[s][r.id] = stress_recs.size() - 1;
          if (line_op(r.op)) begin
            stress_by_line[s][r.line].push_back(stress_recs.size() - 1);
            if (!stress_line_open[s].exists(r.line)) stress_line_open[s][r.line] = 0;
            stress_line_open[s][r.line]++;
            if (stress_line_open[s][r.line] == int'(HoldParkedMax)) stress_crowded[s]++;
          end
        end

        // Note where the port refuses a request, and check that it takes one no rule refuses
        if (req_valid[s] && req_ready[s] === 1'b0) begin
          xbar_op_e op;
          line_t line;
          op = req[s].op;
          line = addr_line(req[s].addr);
          if (stress_held_id[s] != int'(req[s].id)) begin
            stress_held_id[s] = int'(req[s].id);
            stress_held_failed[s] = 1'b0;
            stress_free_since[s] = longint'(tb_cycle);
            if (line_op(op)) begin
              stress_held.push_back('{slice: s, line: line, cycle: longint'(tb_cycle),
                                      stall: stress_stall[s]});
            end
          end
          // The interface also lets the port close while a device release waits for the
          // stores of the one before it, and while the replay queue may be full
          if (stress_crowded[s] != 0 || open_device_releases(s) >= 2 ||
              open_line_requests(s) >= int'(ParkEntries)) begin
            stress_free_since[s] = longint'(tb_cycle) + 1;
          end
          if (!stress_held_failed[s] &&
              longint'(tb_cycle) - stress_free_since[s] >= StressAcceptLimit &&
              stress_free_since[s] - stress_last_stall[s] > StressQuietWindow) begin
            stress_held_failed[s] = 1'b1;
            stress_fail("port refuses a free request",
                        $sformatf("slice %0d held ready low for %0d cycles against a %s of line %h with fewer than %0d requests open on every line, %0d device releases open and no response held back",
                                  s, longint'(tb_cycle) - stress_free_since[s], op_name(op, req[s].scope),
                                  line, HoldParkedMax, open_device_releases(s)));
          end
        end else begin
          if (stress_held_id[s] >= 0 && stress_held_failed[s]) begin
            $display("[%0d] stress: slice %0d took id %0d after the port was closed %0d cycles with no line at its limit",
                     tb_cycle, s, stress_held_id[s], longint'(tb_cycle) - stress_free_since[s]);
          end
          stress_held_id[s] = -1;
        end

        // Note the first cycle a response is offered, and check the side path
        if (rsp_valid[s] === 1'b1) begin
          int idx;
          idx = stress_open[s][int'(rsp[s].id)];
          if (idx >= 0 && stress_recs[idx].offered < 0) begin
            stress_recs[idx].offered = longint'(tb_cycle);
            stress_recs[idx].stall_at_offer = stress_stall[s];
            if (side_op(stress_recs[idx].op, stress_recs[idx].scope)) begin
              longint latency;
              latency = longint'(tb_cycle) - stress_recs[idx].accepted;
              if (stress_recs[idx].quiet_before &&
                  stress_recs[idx].stall_at_offer == stress_recs[idx].stall_at_accept) begin
                stress_side_checked++;
                cover_hit("stress_side_checked");
                if (latency > stress_side_worst) stress_side_worst = latency;
                if (latency > StressSideLimit) begin
                  stress_fail("side path latency",
                              $sformatf("%s answered %0d cycles after acceptance, limit %0d",
                                        rec_text(stress_recs[idx]), latency, StressSideLimit));
                end
              end else begin
                stress_side_skipped++;
              end
            end
          end
        end

        // Close a request at its response
        if (rsp_valid[s] === 1'b1 && rsp_ready[s]) begin
          int idx;
          idx = stress_open[s][int'(rsp[s].id)];
          if (idx < 0) begin
            stress_fail("exactly once", $sformatf("slice %0d answered id %0d, which is not open",
                                                  s, rsp[s].id));
          end else begin
            stress_recs[idx].answered = longint'(tb_cycle);
            stress_recs[idx].error = rsp[s].error;
            if (rsp[s].error && line_op(stress_recs[idx].op)) cover_hit("stress_error_response");
            stress_open[s][int'(rsp[s].id)] = -1;
            if (line_op(stress_recs[idx].op)) begin
              if (stress_line_open[s][stress_recs[idx].line] == int'(HoldParkedMax)) stress_crowded[s]--;
              stress_line_open[s][stress_recs[idx].line]--;
            end
          end
        end

        // Count the cycles in which the port held a response back
        if (rsp_valid[s] === 1'b1 && !rsp_ready[s]) begin
          stress_stall[s]++;
          stress_last_stall[s] = longint'(tb_cycle);
        end
      end

      // Note memory's error replies where they reach the requesting cache
      for (int s = 0; s < NumSlices; s++) begin
        stress_note_error(cw_rsp_in[s], s);
        stress_note_error(ccw_rsp_in[s], s);
      end
    end
  end

  function automatic void stress_note_error(ring_rsp_t f, int s);
    if (f.valid !== 1'b1 || f.pair_head !== 1'b1 || f.hdr.kind != RSP_TOK) return;
    if (f.hdr.error !== 1'b1 || int'(f.hdr.dest) != s || f.hdr.agent != AGENT_CACHE) return;
    stress_errors_seen.push_back('{slice: s, line: f.hdr.line, cycle: longint'(tb_cycle),
                                   stall: stress_stall[s]});
    cover_hit("stress_error_reply");
  endfunction

  //--------------------------------------------------------------------------
  // Checks over the records

  // Cycles a request still waits after cycle t, without its port's held-back cycles
  function automatic longint wait_after(stress_rec_t r, longint t, longint stall_at_t);
    if (r.offered < 0) return 64'sh7fff_ffff_ffff;
    return (r.offered - t) - (r.stall_at_offer - stall_at_t);
  endfunction

  // Requests of a line that may still park at cycle t: of the requests accepted up to t that
  // still wait, the first is taken as the one that allocated the miss and the loads behind it as
  // targets up to the target limit. Every later request parks or is on its way to park.
  // Device stores are left out because the buffer can hold them without parking. Every
  // uncertain request is counted as a target, so the result never exceeds the real count.
  function automatic int may_park(int s, line_t line, longint t, longint stall_at_t, bit include_t,
                                  output string list);
    int count;
    int targets;
    bit parking;
    stress_rec_t r;
    count = 0;
    targets = 0;
    parking = 1'b0;
    list = "";
    if (!stress_by_line[s].exists(line)) return 0;
    for (int k = 0; k < stress_by_line[s][line].size(); k++) begin
      r = stress_recs[stress_by_line[s][line][k]];
      if (r.accepted > t || (r.accepted == t && !include_t)) break;
      if (r.op == OP_STORE && r.scope == SCOPE_DEVICE) continue;
      if (wait_after(r, t, stall_at_t) < StressWaitMargin) continue;
      if (targets == 0) begin
        targets = 1;
      end else if (!parking && r.op == OP_LOAD && targets < int'(TargetsPerMshr)) begin
        targets++;
      end else begin
        parking = 1'b1;
        count++;
        list = {list, $sformatf(" %s@%0d", op_name(r.op, r.scope), r.accepted)};
      end
    end
    return count;
  endfunction

  // The port never takes a request that exceeds a line's parking slots
  function automatic void check_parking();
    int most;
    int count;
    string list;
    stress_rec_t r;
    most = 0;
    // Walk slice by slice, because Verilator cannot iterate an array of associative arrays
    // in one foreach
    for (int s = 0; s < NumSlices; s++) begin
      line_t line;
      if (!stress_by_line[s].first(line)) continue;
      do begin
        for (int k = 0; k < stress_by_line[s][line].size(); k++) begin
          r = stress_recs[stress_by_line[s][line][k]];
          count = may_park(s, line, r.accepted, r.stall_at_accept, 1'b1, list);
          if (count > most) most = count;
          if (count >= 1) cover_hit("stress_parked");
          if (count == int'(HoldParkedMax)) cover_hit("stress_park_limit");
          if (count > int'(HoldParkedMax)) begin
            stress_fail("parking limit",
                        $sformatf("%s took the line to %0d requests that may park, limit %0d:%s",
                                  rec_text(r), count, HoldParkedMax, list));
          end
        end
      end while (stress_by_line[s].next(line));
    end
    $display("[%0d] stress: most requests that may park on one line at one slice %0d", tb_cycle,
             most);

    // Ready held low while a line was at its limit
    foreach (stress_held[i]) begin
      count = may_park(stress_held[i].slice, stress_held[i].line, stress_held[i].cycle,
                       stress_held[i].stall, 1'b0, list);
      if (count >= int'(HoldParkedMax)) cover_hit("stress_port_held_at_limit");
    end
  endfunction

  // Every request waiting for a line when memory's error reply reached its slice gets the error
  function automatic void check_error_replies();
    stress_rec_t r;
    stress_event_t e;
    bit checked[int];
    foreach (stress_errors_seen[i]) begin
      e = stress_errors_seen[i];
      if (!stress_by_line[e.slice].exists(e.line)) continue;
      for (int k = 0; k < stress_by_line[e.slice][e.line].size(); k++) begin
        int idx;
        idx = stress_by_line[e.slice][e.line][k];
        r = stress_recs[idx];
        if (r.accepted > e.cycle - StressAdmit) break;
        if (wait_after(r, e.cycle, e.stall) < StressWaitMargin || checked.exists(idx)) continue;
        checked[idx] = 1'b1;
        if (r.answered >= 0 && !r.error) begin
          stress_fail("read error missed",
                      $sformatf("%s was waiting when memory's error reply reached the slice at %0d, and was answered without error",
                                rec_text(r), e.cycle));
        end
      end
    end
  endfunction

  // Every accepted load is counted once, and so is every store merged and atomic performed
  task automatic check_stress_counters(bit read_errors);
    longint loads[NumSlices];
    longint stores[NumSlices];
    longint atomics[NumSlices];
    wait_quiet();
    read_counters();
    counter_phase = "stress";
    for (int s = 0; s < NumSlices; s++) begin
      loads[s] = 0;
      stores[s] = 0;
      atomics[s] = 0;
    end
    foreach (stress_recs[i]) begin
      if (stress_recs[i].op == OP_LOAD) loads[stress_recs[i].slice]++;
      if (stress_recs[i].op == OP_STORE && !stress_recs[i].error) stores[stress_recs[i].slice]++;
      if (stress_recs[i].op == OP_ATOMIC && !stress_recs[i].error) atomics[stress_recs[i].slice]++;
    end
    for (int s = 0; s < NumSlices; s++) begin
      longint sum;
      sum = counter[s][CntReadHit] + counter[s][CntReadMiss] + counter[s][CntLoadJoin];
      $display("[%0d] stress: slice %0d counted %0d loads of %0d accepted, %0d merges, %0d atomics",
               tb_cycle, s, sum, loads[s], counter[s][CntStoreMerge], counter[s][CntAtomic]);
      if (sum != loads[s]) begin
        stress_fail("load counters", $sformatf("slice %0d: READ_HIT + READ_MISS + LOAD_JOIN is %0d, %0d loads were accepted",
                                               s, sum, loads[s]));
      end
      if (!read_errors) counter_equal(s, CntStoreMerge, stores[s]);
      if (AtomicsBuilt) counter_equal(s, CntAtomic, atomics[s]);
    end
  endtask

  // Every atomic operation and size was performed at least once
  function automatic void check_atomic_kinds();
    int unsigned performed[int][2];
    for (int op = int'(AMO_ADD); op <= int'(AMO_CAS); op++) performed[op] = '{0, 0};
    foreach (stress_recs[i]) begin
      if (stress_recs[i].op == OP_ATOMIC && stress_recs[i].answered >= 0 && !stress_recs[i].error &&
          performed.exists(int'(stress_recs[i].amo_op))) begin
        performed[int'(stress_recs[i].amo_op)][int'(stress_recs[i].amo_size)]++;
      end
    end
    foreach (performed[op]) begin
      for (int size = 0; size < 2; size++) begin
        if (performed[op][size] == 0) begin
          stress_fail("atomic kinds", $sformatf("no atomic %0d of size %0d was performed", op, size));
        end
      end
    end
  endfunction

  // Every accepted request was answered
  function automatic void check_answered();
    foreach (stress_recs[i]) begin
      if (stress_recs[i].answered < 0) begin
        stress_fail("exactly once", $sformatf("%s was never answered", rec_text(stress_recs[i])));
      end
    end
  endfunction

  //--------------------------------------------------------------------------
  // Traffic

  int unsigned stress_outstanding = 40;
  int unsigned stress_burst_max = 12;
  int unsigned stress_bp_on_min = 100;
  int unsigned stress_bp_on_max = 300;
  int unsigned stress_bp_off_min = 500;
  int unsigned stress_bp_off_max = 1500;
  int unsigned stress_error_cycles = 0;
  bit          stress_sweeps;
  bit          stress_running;
  bhr_tb_txn   stress_txns[$];

  // Requests of one chiplet, in bursts to one line, with at most a number unanswered
  task automatic stress_chiplet(int chiplet, int unsigned ops, line_t pool[$]);
    bhr_tb_txn open[$];
    bhr_tb_txn t;
    line_t line;
    int unsigned burst;
    int unsigned pick;
    addr_t addr;
    burst = 0;
    for (int unsigned i = 0; i < ops; i++) begin
      // Wait for room
      forever begin
        for (int k = open.size() - 1; k >= 0; k--) if (open[k].done) open.delete(k);
        if (open.size() < int'(stress_outstanding)) break;
        @(posedge clk);
      end

      // Pick the line, keeping it for the rest of a burst
      if (burst == 0) begin
        line = pool[$urandom_range(pool.size() - 1)];
        burst = $urandom_range(stress_burst_max, 1);
      end
      burst--;
      addr = line_addr(line, $urandom_range(SectorsPerLine - 1));

      // Pick the operation
      pick = $urandom_range(99);
      if (pick < atomic_percent) begin
        t = issue_atomic(chiplet, 0, addr);
      end else if (pick < atomic_percent + (92 - atomic_percent) * 11 / 20) begin
        t = issue(chiplet, 0, OP_LOAD, scope_e'($urandom_range(2)), addr, '0, '0);
      end else if (pick < 92) begin
        t = issue(chiplet, 0, OP_STORE, scope_e'($urandom_range(2)), addr, random_mask(),
                  random_data());
      end else if (pick < 96) begin
        t = issue(chiplet, 0, OP_RELEASE, scope_e'($urandom_range(2)), '0, '0, '0);
      end else begin
        t = issue(chiplet, 0, OP_ACQUIRE, scope_e'($urandom_range(2)), '0, '0, '0);
      end
      open.push_back(t);
      stress_txns.push_back(t);

      // Leave a gap now and then, long after a burst
      if (burst == 0 && $urandom_range(3) == 0) idle($urandom_range(80, 1));
      else if ($urandom_range(7) == 0) idle($urandom_range(3, 1));
    end
  endtask

  // Evict a line now and then, so that its tokens go back to memory and later misses read it.
  // Each chiplet loads more lines of the line's set than it has ways, at the line's own slice.
  task automatic stress_sweep(line_t pool[$]);
    line_t line;
    line_t next;
    line_t sweep[$];
    int set;
    int parity;
    next = line_t'(64'h500000 + 64'h1000 * $urandom_range(255));
    while (stress_running) begin
      repeat ($urandom_range(4000, 1500)) begin
        if (!stress_running) break;
        @(posedge clk);
      end
      if (!stress_running) break;
      line = pool[$urandom_range(pool.size() - 1)];
      set = int'(set_index(line));
      parity = int'(home_slice(line)) % 2;
      sweep.delete();
      while (sweep.size() < int'(Ways) + 2) begin
        next = find_line_in_set(parity, set, next + 1);
        if (!(next inside {pool})) sweep.push_back(next);
      end
      $display("[%0d] stress: evicting line %h with %0d loads of set %0d from every chiplet",
               tb_cycle, line, sweep.size(), set);
      cover_hit("stress_sweep");
      for (int c = 0; c < NumChiplets; c++) begin
        foreach (sweep[k]) begin
          stress_txns.push_back(issue(c, 1, OP_LOAD, SCOPE_CHIPLET, line_addr(sweep[k], k % 2),
                                      '0, '0));
        end
      end
    end
  endtask

  // Wait until every request of a list is answered, or give up after a number of cycles
  task automatic stress_wait(ref bhr_tb_txn list[$], input longint limit, output bit all_done);
    longint start;
    start = longint'(tb_cycle);
    all_done = 1'b0;
    while (!all_done && longint'(tb_cycle) - start < limit) begin
      all_done = 1'b1;
      foreach (list[i]) begin
        if (!list[i].done && !list[i].dropped) begin
          all_done = 1'b0;
          break;
        end
      end
      if (!all_done) idle(16);
    end
  endtask

  // Device releases, then loads of every sector of the pool from every chiplet
  task automatic stress_final_sweep(line_t pool[$], input longint limit, output bit all_done);
    bhr_tb_txn list[$];
    for (int c = 0; c < NumChiplets; c++) list.push_back(issue(c, 0, OP_RELEASE, SCOPE_DEVICE, '0, '0, '0));
    stress_wait(list, limit, all_done);
    if (!all_done) return;
    list.delete();
    for (int c = 0; c < NumChiplets; c++) begin
      foreach (pool[i]) begin
        list.push_back(issue(c, 0, OP_LOAD, SCOPE_DEVICE, line_addr(pool[i], 0), '0, '0));
        list.push_back(issue(c, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(pool[i], 1), '0, '0));
      end
    end
    stress_wait(list, limit, all_done);
  endtask

  // Response backpressure in long bursts, at every port or at a few
  task automatic stress_backpressure();
    while (stress_running) begin
      rsp_stall = 0;
      for (int s = 0; s < NumSlices; s++) rsp_hold[s] = 1'b0;
      repeat ($urandom_range(stress_bp_off_max, stress_bp_off_min)) begin
        if (!stress_running) break;
        @(posedge clk);
      end
      if (!stress_running) break;
      if ($urandom_range(1) == 0) begin
        rsp_stall = 100;
      end else begin
        for (int s = 0; s < NumSlices; s++) rsp_hold[s] = ($urandom_range(2) == 0);
      end
      cover_hit("stress_backpressure_burst");
      repeat ($urandom_range(stress_bp_on_max, stress_bp_on_min)) @(posedge clk);
    end
    rsp_stall = 0;
    for (int s = 0; s < NumSlices; s++) rsp_hold[s] = 1'b0;
  endtask

  // Memory latency: a new read latency now and then, and read addresses held back for a while
  task automatic stress_memory();
    while (stress_running) begin
      hbm_ar_stall = 0;
      hbm_read_latency = $urandom_range(1) ? $urandom_range(400, 100) : HbmLatency;
      repeat ($urandom_range(1500, 300)) begin
        if (!stress_running) break;
        @(posedge clk);
      end
      if (!stress_running) break;
      case ($urandom_range(2))
        0: hbm_ar_stall = 100;
        1: hbm_ar_stall = 95;
        default: hbm_ar_stall = 60;
      endcase
      cover_hit("stress_memory_slow");
      repeat ($urandom_range(400, 50)) @(posedge clk);
    end
    hbm_ar_stall = 0;
    hbm_read_latency = 0;
  endtask

  // Progress while the traffic runs
  task automatic stress_progress();
    while (stress_running) begin
      @(posedge clk);
      if (tb_cycle % 2500 == 0) begin
        $display("[%0d] stress: %0d requests issued, %0d port responses, %0d loads and %0d atomics checked, %0d persistent",
                 tb_cycle, stress_txns.size(), stress_recs.size() - stress_open_count(),
                 model_checks, atomic_checks, cover_count("ring_pact"));
      end
    end
  endtask

  function automatic int stress_open_count();
    int count;
    count = 0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int id = 0; id < int'(MaxIds); id++) if (stress_open[s][id] >= 0) count++;
    end
    return count;
  endfunction

  // Lines of different homes, so that most requesters reach them across a crossing
  function automatic void make_stress_pool(output line_t pool[$], input int unsigned count);
    int first_home;
    pool.delete();
    first_home = $urandom_range(NumSlices - 1);
    for (int unsigned k = 0; k < count; k++) begin
      pool.push_back(find_line((first_home + 3 * k) % NumSlices, -1,
                               64'h300000 + 64'h10000 * k + 64'h100 * $urandom_range(255)));
    end
  endfunction

  task automatic test_stress_line();
    line_t pool[$];
    bhr_tb_txn answered[$];
    int unsigned lines;
    string required;
    line_t error_line;
    bit all_done;
    longint drain_limit;
    lines = 2;
    required = "";
    void'($value$plusargs("lines=%d", lines));
    void'($value$plusargs("timeout=%d", hard_timeout));
    void'($value$plusargs("backoff=%d", hard_backoff));
    void'($value$plusargs("atomics=%d", atomic_percent));
    void'($value$plusargs("outstanding=%d", stress_outstanding));
    void'($value$plusargs("burst=%d", stress_burst_max));
    void'($value$plusargs("bp_on_min=%d", stress_bp_on_min));
    void'($value$plusargs("bp_on_max=%d", stress_bp_on_max));
    void'($value$plusargs("bp_off_min=%d", stress_bp_off_min));
    void'($value$plusargs("bp_off_max=%d", stress_bp_off_max));
    void'($value$plusargs("error_cycles=%d", stress_error_cycles));
    stress_sweeps = $test$plusargs("sweep");
    void'($value$plusargs("require=%s", required));

    check_build();
    program_timeouts();
    make_stress_pool(pool, lines);
    foreach (pool[i]) begin
      $display("[%0d] stress: line %h, home slice %0d", tb_cycle, pool[i], home_slice(pool[i]));
    end
    $display("[%0d] stress: %0d ops per chiplet, %0d unanswered at most, bursts up to %0d, timeout %0d, backoff mask %0d, %0d%% atomics",
             tb_cycle, ops_per_stream, stress_outstanding, stress_burst_max, hard_timeout,
             hard_backoff, atomic_percent);

    // Make every read of one line fail for a while
    if (stress_error_cycles != 0) begin
      error_line = pool[0];
      rd_err_left[error_line] = 32'hffff_ffff;
      $display("[%0d] stress: every read of line %h fails for %0d cycles", tb_cycle, error_line,
               stress_error_cycles);
    end

    stress_monitor_on = 1'b1;
    stress_running = 1'b1;
    fork
      begin
        for (int c = 0; c < NumChiplets; c++) begin
          automatic int cc = c;
          fork
            stress_chiplet(cc, ops_per_stream, pool);
          join_none
        end
        wait fork;
        stress_running = 1'b0;
      end
      stress_backpressure();
      stress_memory();
      stress_progress();
      if (stress_sweeps) stress_sweep(pool);
      if (stress_error_cycles != 0) begin
        idle(stress_error_cycles);
        rd_err_left[error_line] = 0;
        $display("[%0d] stress: reads of line %h succeed again", tb_cycle, error_line);
      end
    join
    if (stress_error_cycles != 0) rd_err_left[error_line] = 0;

    // Drain, then read every line back. A request still open after the request bound has
    // broken it, and the checks below still run and name it.
    drain_limit = request_bound();
    $display("[%0d] stress: traffic done, waiting for %0d requests", tb_cycle, stress_txns.size());
    stress_wait(stress_txns, drain_limit, all_done);
    if (all_done) begin
      $display("[%0d] stress: final sweep", tb_cycle);
      stress_final_sweep(pool, drain_limit, all_done);
    end
    if (!all_done) begin
      tb_fail($sformatf("requests still open %0d cycles after the traffic ended, above the request bound",
                        drain_limit));
    end
    idle(20);
    if (all_done && deferred.num() != 0) begin
      tb_fail($sformatf("%0d lines still hold unchecked values", deferred.num()));
    end

    // Checks over the whole run
    $display("[%0d] stress: checking %0d port records", tb_cycle, stress_recs.size());
    check_answered();
    check_parking();
    check_error_replies();
    if (AtomicsBuilt) check_atomic_kinds();
    $display("SUMMARY stress side path: %0d answers checked, worst %0d cycles, %0d skipped after backpressure",
             stress_side_checked, stress_side_worst, stress_side_skipped);

    // Check that the error line's home logged the read error
    if (stress_error_cycles != 0 && stat_read_errors != 0) begin
      logic [31:0] value;
      apb_read(int'(home_slice(error_line)), RegIrqStatus, value);
      $display("[%0d] stress: IRQ_STATUS of home slice %0d is %h", tb_cycle, home_slice(error_line),
               value);
      if (!value[0]) begin
        stress_fail("error log", $sformatf("home slice %0d of line %h saw read errors and IRQ_STATUS is %h",
                                           home_slice(error_line), error_line, value));
      end
    end
    if (all_done) begin
      $display("[%0d] stress: reading the counters once every slice is quiet", tb_cycle);
      check_stress_counters(stress_error_cycles != 0);
    end
    foreach (stress_fail_count[kind]) begin
      $display("SUMMARY stress check failed: %s, %0d times", kind, stress_fail_count[kind]);
    end
    foreach (stress_txns[i]) if (!stress_txns[i].dropped) answered.push_back(stress_txns[i]);
    report_latencies("stress requests", answered);
    $display("CHECKED loads=%0d atomics=%0d deferred=%0d", model_checks, atomic_checks,
             deferred_checks);
    require_covers(required);
    expect_checks(stress_txns.size() / 8);
  endtask

  task automatic run_stress_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "stress_line": test_stress_line();
      default: found = 1'b0;
    endcase
  endtask
