  // Same-line ordering, port limits and side-path latency

  localparam longint SideLimit = 4;

  // Watched line: its first memory read
  bit                order_watch;
  line_t             order_line;
  longint            order_ar_at;
  longint            order_r_at;
  axi_resp_e         order_r_resp;
  bit                order_ar_open[NumChiplets][2];
  logic [AxiIdW-1:0] order_ar_id  [NumChiplets][2];

  // Watched slice: refused cycles in a row and held responses
  int     order_slice = -1;
  longint order_refused_run;
  longint order_refused_at_r;
  longint order_held_responses;

  function automatic void order_watch_line(line_t line, int slice);
    order_watch = 1'b1;
    order_line = line;
    order_slice = slice;
    order_ar_at = -1;
    order_r_at = -1;
    order_r_resp = AXI_RESP_OKAY;
    order_refused_run = 0;
    order_refused_at_r = -1;
    order_held_responses = 0;
    for (int c = 0; c < NumChiplets; c++) begin
      for (int p = 0; p < 2; p++) order_ar_open[c][p] = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    if (mem_ready && order_watch) begin
      // Record the line's first read
      for (int c = 0; c < NumChiplets; c++) begin
        for (int p = 0; p < 2; p++) begin
          if (arvalid[c][p] === 1'b1 && arready[c][p] && addr_line(araddr[c][p]) == order_line &&
              order_ar_at < 0) begin
            order_ar_at = longint'(tb_cycle);
            order_ar_id[c][p] = arid[c][p];
            order_ar_open[c][p] = 1'b1;
          end
          if (rvalid[c][p] && rready[c][p] === 1'b1 && rlast[c][p] && order_ar_open[c][p] &&
              rid[c][p] == order_ar_id[c][p]) begin
            order_r_at = longint'(tb_cycle);
            order_r_resp = rresp[c][p];
            order_ar_open[c][p] = 1'b0;
          end
        end
      end

      // Count refused requests and held responses
      if (order_slice >= 0) begin
        if (req_valid[order_slice] && req_ready[order_slice] === 1'b0) order_refused_run++;
        else order_refused_run = 0;
        if (order_r_at == longint'(tb_cycle)) order_refused_at_r = order_refused_run;
        if (rsp_valid[order_slice] === 1'b1 && !rsp_ready[order_slice]) order_held_responses++;
      end
    end
  end

  // Wait for a cycle, then act between clock edges
  task automatic wait_cycle(longint cycle);
    while (longint'(tb_cycle) < cycle) @(negedge clk);
  endtask

  // A 64-bit atomic add at an offset of sector 0, checked by the model
  function automatic bhr_tb_txn issue_add(int chiplet, line_t line, int unsigned offset,
                                          logic [63:0] operand);
    xbar_req_t raw;
    bhr_tb_txn t;
    raw = '0;
    raw.op = OP_ATOMIC;
    raw.scope = SCOPE_DEVICE;
    raw.addr = line_addr(line, 0) + addr_t'(offset);
    raw.amo_op = AMO_ADD;
    raw.amo_size = AMO_SIZE_64;
    raw.data[offset*8+:64] = operand;
    t = issue_raw(chiplet, raw, 1'b0);
    t.model_atomic = 1'b1;
    return t;
  endfunction

  //--------------------------------------------------------------------------
  // Ordering at one line

  // A device store accepted while an atomic waits behind a miss, with responses held back
  task automatic test_order_atomic_store();
    line_t line;
    int chiplet;
    int slice;
    int port;
    int home;
    longint t0;
    line_data_t memory;
    logic [63:0] memory_value;
    logic [63:0] store_value;
    sector_data_t store_data;
    sector_data_t got;
    bhr_tb_txn loads[$];
    bhr_tb_txn atomic;
    bhr_tb_txn store;
    bhr_tb_txn late_load;

    chiplet = 0;
    home = 4;
    void'($value$plusargs("home=%d", home));
    line = find_line(home, -1, 64'h310000);
    slice = route(chiplet, line_addr(line, 0));
    port = slice % 2;
    memory = mem_read(line);
    memory_value = memory[16*8+:64];
    store_value = 64'h0101_0101_0101_0101;
    store_data = '0;
    store_data[16*8+:64] = store_value;
    hbm_read_latency = 200;
    order_watch_line(line, slice);
    $display("[%0d] line %h (home slice %0d) from chiplet %0d at slice %0d, memory latency %0d, memory bytes 16-23 %h",
             tb_cycle, line, home, chiplet, slice, hbm_read_latency, memory_value);

    // Issue nine loads, sectors alternating, then the atomic
    @(negedge clk);
    for (int i = 0; i < 9; i++) begin
      loads.push_back(issue(chiplet, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, i % 2), '0, '0));
    end
    atomic = issue_add(chiplet, line, 16, 64'd1);
    while (!loads[0].accepted[port]) @(negedge clk);
    t0 = loads[0].t_accept[port] - 1;
    wait_cycle(t0 + 11);
    $display("[%0d] loads accepted at cycles %0d to %0d, atomic at cycle %0d", tb_cycle,
             loads[0].t_accept[port] - t0, loads[8].t_accept[port] - t0, atomic.t_accept[port] - t0);

    // Stop taking responses, then issue a device store and a load of the line
    wait_cycle(t0 + 99);
    rsp_hold[slice] = 1'b1;
    wait_cycle(t0 + 200);
    store = issue(chiplet, 0, OP_STORE, SCOPE_DEVICE, line_addr(line, 0), sector_mask_t'(64'hff) << 16,
                  store_data);
    wait_cycle(t0 + 201);
    late_load = issue(chiplet, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0);
    wait_cycle(t0 + 599);
    $display("[%0d] store accepted at cycle %0d, load at %0d, memory read returned at %0d, taking responses again",
             tb_cycle, store.t_accept[port] - t0, late_load.t_accept[port] - t0,
             (order_r_at < 0) ? -1 : order_r_at - t0);
    rsp_hold[slice] = 1'b0;

    // Collect every answer
    wait_all(loads);
    wait_txn(atomic);
    wait_txn(store);
    wait_txn(late_load);
    $display("[%0d] store acknowledged at cycle %0d, atomic answered at %0d with old value %h (memory %h, store %h)",
             tb_cycle, store.t_response[port] - t0, atomic.t_response[port] - t0,
             atomic.rdata[16*8+:64], memory_value, store_value);

    // Check that the stall held the atomic and the store
    if (order_r_at < 0 || order_r_at - t0 < 100 || order_r_at - t0 >= 600) begin
      tb_fail($sformatf("the line's memory read returned at cycle %0d, not while responses were held",
                        (order_r_at < 0) ? -1 : order_r_at - t0));
    end
    if (order_held_responses == 0) tb_fail("no response was held back");
    if (atomic.t_response[port] - t0 < 600 || store.t_response[port] - t0 < 600) begin
      tb_fail("the atomic or the store was answered before responses were taken again");
    end
    if (store.t_accept[port] <= atomic.t_accept[port]) tb_fail("the store was not accepted after the atomic");

    // Check the old value and that the store was performed after the atomic
    if (atomic.error || store.error) tb_fail("the atomic or the store got error=1");
    if (atomic.rdata[16*8+:64] != memory_value) begin
      tb_fail($sformatf("atomic returned old value %h, memory held %h", atomic.rdata[16*8+:64],
                        memory_value));
    end
    do_load(chiplet, line_addr(line, 0), SCOPE_CHIPLET, got);
    $display("[%0d] bytes 16-23 of the line now %h", tb_cycle, got[16*8+:64]);
    if (got[16*8+:64] != store_value) begin
      tb_fail($sformatf("bytes 16-23 hold %h after the atomic and the later store, expected the store's %h",
                        got[16*8+:64], store_value));
    end
    order_watch = 1'b0;
    if (atomic_checks == 0) tb_fail("the model checked no atomic");
    expect_checks(11);
  endtask

  // Every chiplet fights over a few lines with loads, atomics and stores, with a short timeout
  task automatic test_order_atomic_contended();
    line_t lines[$];
    int unsigned rounds;
    int unsigned timeout;
    int unsigned line_count;
    bhr_tb_txn list[$];

    rounds = 25;
    timeout = 8;
    line_count = 4;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("lines=%d", line_count));
    for (int s = 0; s < NumSlices; s++) begin
      apb_write(s, RegTimeout, 32'(timeout));
      apb_write(s, RegBackoff, 32'd1);
    end
    lines.push_back(find_line($urandom_range(NumSlices - 1), -1, 64'h320000 + 64'h100 * $urandom_range(255)));
    while (lines.size() < line_count) begin
      lines.push_back(find_line($urandom_range(NumSlices - 1), -1, lines[$] + 1));
    end
    foreach (lines[k]) begin
      $display("[%0d] line %h (home slice %0d): %0d rounds of loads, an atomic, a store and a load from every chiplet, timeout %0d",
               tb_cycle, lines[k], home_slice(lines[k]), rounds, timeout);
    end

    // Issue stores over the bytes of the chiplet's own atomics
    for (int c = 0; c < NumChiplets; c++) begin
      foreach (lines[k]) begin
        automatic int cc = c;
        automatic line_t line = lines[k];
        fork
          for (int unsigned round = 0; round < rounds; round++) begin
            sector_mask_t mask;
            mask = sector_mask_t'(64'hff) << 16;
            if ($urandom_range(1) == 0) mask = mask | (random_mask() & (sector_mask_t'(64'hff) << 24));
            repeat ($urandom_range(4)) begin
              list.push_back(issue(cc, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, $urandom_range(1)), '0, '0));
            end
            list.push_back(issue_add(cc, line, 16, 64'($urandom_range(1, 255))));
            list.push_back(issue(cc, 0, OP_STORE, ($urandom_range(1) == 0) ? SCOPE_DEVICE : SCOPE_CHIPLET,
                                 line_addr(line, 0), mask, random_data()));
            list.push_back(issue(cc, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, $urandom_range(1)), '0, '0));
            idle($urandom_range(8));
          end
        join_none
      end
    end
    wait fork;
    foreach (list[i]) wait_txn(list[i]);
    $display("[%0d] %0d requests answered, %0d atomics and %0d loads checked by the model", tb_cycle,
             list.size(), atomic_checks, model_checks);
    foreach (list[i]) if (list[i].error) tb_fail($sformatf("request %0d got error=1", i));
    if (deferred.num() != 0) tb_fail($sformatf("%0d lines still hold unchecked values", deferred.num()));
    if (atomic_checks < rounds * NumChiplets * line_count) begin
      tb_fail($sformatf("the model checked %0d atomics of %0d", atomic_checks,
                        rounds * NumChiplets * line_count));
    end
    require_covers("ring_pact");
    expect_checks(rounds * NumChiplets * line_count);
  endtask

  //--------------------------------------------------------------------------
  // Requests the port takes behind a missing line

  // Loads that join the miss, then requests that park: the store and what follows it
  task automatic port_line_limit(bit read_error);
    line_t line;
    int chiplet;
    int slice;
    int port;
    int expected;
    int taken;
    int stores_taken;
    longint last_taken;
    bhr_tb_txn list[$];

    chiplet = 1;
    line = find_line(6, -1, read_error ? 64'h334000 : 64'h330000);
    slice = route(chiplet, line_addr(line, 0));
    port = slice % 2;
    hbm_read_latency = 300;
    if (read_error) rd_err_left[line] = 1;
    order_watch_line(line, slice);

    // Expect two loads to join the miss and the store and three more to park
    expected = 2 + int'(HoldParkedMax);
    $display("[%0d] line %h (home slice %0d) from chiplet %0d at slice %0d, memory latency %0d%0s",
             tb_cycle, line, home_slice(line), chiplet, slice, hbm_read_latency,
             read_error ? ", the read fails" : "");

    // Offer one request a cycle for as long as the port takes them
    @(negedge clk);
    list.push_back(issue(chiplet, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 0), '0, '0));
    list.push_back(issue(chiplet, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, 1), '0, '0));
    list.push_back(issue(chiplet, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line, 0), random_mask(),
                         random_data()));
    for (int i = 3; i < 18; i++) begin
      if (read_error && i % 3 == 2) begin
        list.push_back(issue(chiplet, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line, i % 2), random_mask(),
                             random_data()));
      end else begin
        list.push_back(issue(chiplet, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, i % 2), '0, '0));
      end
    end

    // Count what the port took before the line's memory read returned
    for (int cycle = 0; cycle < 5000 && order_r_at < 0; cycle++) @(negedge clk);
    if (order_r_at < 0) begin
      tb_fail("the line's memory read never returned");
      return;
    end
    taken = 0;
    stores_taken = 0;
    last_taken = -1;
    foreach (list[i]) begin
      if (list[i].accepted[port] && list[i].t_accept[port] < order_r_at) begin
        taken++;
        if (list[i].req.op == OP_STORE) stores_taken++;
        if (list[i].t_accept[port] > last_taken) last_taken = list[i].t_accept[port];
      end
    end
    $display("[%0d] memory read issued at %0d and returned at %0d with response %0d", tb_cycle,
             order_ar_at, order_r_at, order_r_resp);
    $display("[%0d] port took %0d requests of the line before that (%0d stores), the last at %0d, then refused for %0d cycles",
             tb_cycle, taken, stores_taken, last_taken, order_refused_at_r);
    if (taken != expected) begin
      tb_fail($sformatf("port took %0d requests of the missing line, expected 2 joined loads and %0d parked",
                        taken, HoldParkedMax));
    end

    // Check that ready stayed low from the last request taken until the line came back
    if (order_refused_at_r < 100 || order_refused_at_r < order_r_at - last_taken - 2) begin
      tb_fail($sformatf("ready was low for only %0d cycles before the memory read returned, %0d cycles after the last request taken",
                        order_refused_at_r, order_r_at - last_taken));
    end

    // Check the answers, with the error for every request that waited for a failed read
    wait_all(list);
    $display("[%0d] every request answered", tb_cycle);
    if (read_error) begin
      if (order_r_resp == AXI_RESP_OKAY) tb_fail("the memory read did not fail");
      if (stores_taken == 0) tb_fail("no store was taken before the read failed");
      foreach (list[i]) begin
        if (!list[i].accepted[port] || list[i].t_accept[port] >= order_r_at) continue;
        if (!list[i].error) begin
          tb_fail($sformatf("op %0d accepted at %0d, before the read failed at %0d, answered at %0d without error",
                            list[i].req.op, list[i].t_accept[port], order_r_at, list[i].t_response[port]));
        end
      end
    end else begin
      foreach (list[i]) if (list[i].error) tb_fail($sformatf("request %0d got error=1", i));
      expect_checks(list.size() - 1);
    end
    order_watch = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Acquire and release latency

  // Eleven requests to one missing line, then a side-path request of the same chiplet
  task automatic side_behind_line(xbar_op_e op, scope_e scope, line_t line, output longint worst);
    int chiplet;
    int slice;
    int port;
    bit behind;
    bhr_tb_txn list[$];
    bhr_tb_txn side;

    chiplet = 2;
    slice = route(chiplet, line_addr(line, 0));
    port = slice % 2;
    $display("[%0d] line %h at slice %0d: 11 requests, then op %0d scope %0d", tb_cycle, line, slice,
             op, scope);
    @(negedge clk);
    for (int i = 0; i < 11; i++) begin
      if (i % 3 == 2) begin
        list.push_back(issue(chiplet, 0, OP_STORE, SCOPE_CHIPLET, line_addr(line, i % 2), random_mask(),
                             random_data()));
      end else begin
        list.push_back(issue(chiplet, 0, OP_LOAD, SCOPE_CHIPLET, line_addr(line, i % 2), '0, '0));
      end
    end
    side = issue(chiplet, 0, op, scope, '0, '0, '0);
    wait_txn(side);
    wait_all(list);

    // Check that the side-path request was taken behind open requests of the line
    behind = 1'b0;
    foreach (list[i]) begin
      if (list[i].t_accept[port] < side.t_accept[port] && list[i].t_response[port] > side.t_accept[port]) begin
        behind = 1'b1;
      end
    end
    if (!behind) tb_fail("no request of the line was open when the side-path request was taken");
    worst = 0;
    for (int p = 0; p < 2; p++) begin
      longint latency;
      latency = side.t_response[p] - side.t_accept[p];
      $display("[%0d] slice %0d took it at %0d and answered at %0d: %0d cycles, first request of the line taken at %0d",
               tb_cycle, 2 * chiplet + p, side.t_accept[p], side.t_response[p], latency,
               list[0].t_accept[port]);
      if (latency > worst) worst = latency;
      if (latency > SideLimit) begin
        tb_fail($sformatf("op %0d scope %0d answered %0d cycles after acceptance at slice %0d", op,
                          scope, latency, 2 * chiplet + p));
      end
    end
    if (side.error) tb_fail("side-path request got error=1");
  endtask

  task automatic test_side_acquire();
    longint worst;
    side_behind_line(OP_ACQUIRE, SCOPE_DEVICE, find_line(3, -1, 64'h340000), worst);
    measure("acquire_behind_miss_latency", worst, SideLimit);
    expect_checks(7);
  endtask

  task automatic test_side_release();
    longint worst;
    longint latency;
    side_behind_line(OP_RELEASE, SCOPE_CHIPLET, find_line(3, -1, 64'h341000), latency);
    worst = latency;
    side_behind_line(OP_RELEASE, SCOPE_WORKGROUP, find_line(3, -1, 64'h342000), latency);
    if (latency > worst) worst = latency;
    measure("release_behind_miss_latency", worst, SideLimit);
    expect_checks(14);
  endtask

  // Random traffic without backpressure, every acquire and chiplet release measured
  task automatic test_side_random();
    line_t pool[$];
    int unsigned streams;
    int unsigned per_set;
    int unsigned measured;
    int unsigned over;
    longint worst;

    streams = 12;
    per_set = 2;
    atomic_percent = 10;
    void'($value$plusargs("streams=%d", streams));
    void'($value$plusargs("per_set=%d", per_set));
    void'($value$plusargs("atomics=%d", atomic_percent));
    make_crowded_pool(pool, per_set, 1, 64'h400000 + 64'h1000 * $urandom_range(255));
    $display("[%0d] %0d streams per chiplet, %0d ops each, %0d lines, no backpressure", tb_cycle,
             streams, ops_per_stream, pool.size());
    run_hard_streams(streams, ops_per_stream, pool);

    // Measure acquires and workgroup or chiplet releases at every slice that took them
    measured = 0;
    over = 0;
    worst = 0;
    foreach (hard_txns[i]) begin
      bhr_tb_txn t;
      t = hard_txns[i];
      if (!(t.req.op == OP_ACQUIRE || t.req.op == OP_RELEASE && t.req.scope != SCOPE_DEVICE)) continue;
      for (int p = 0; p < 2; p++) begin
        longint latency;
        latency = t.t_response[p] - t.t_accept[p];
        measured++;
        if (latency > worst) worst = latency;
        if (latency > SideLimit) begin
          over++;
          if (over <= 5) begin
            $display("NOTE op %0d scope %0d from chiplet %0d taken at %0d by slice %0d, answered %0d cycles later",
                     t.req.op, t.req.scope, t.chiplet, t.t_accept[p], 2 * t.chiplet + p, latency);
          end
        end
      end
    end
    $display("[%0d] %0d answers measured, %0d over %0d cycles", tb_cycle, measured, over, SideLimit);
    if (measured < 50) tb_fail($sformatf("only %0d acquire and release answers measured", measured));
    measure("side_path_random_latency", worst, SideLimit);
    if (deferred.num() != 0) tb_fail($sformatf("%0d lines still hold unchecked values", deferred.num()));
    expect_checks(NumChiplets * streams * ops_per_stream / 4);
  endtask

  task automatic run_order_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "order_atomic_store": test_order_atomic_store();
      "order_atomic_contended": test_order_atomic_contended();
      "port_line_limit": port_line_limit(1'b0);
      "port_line_limit_error": port_line_limit(1'b1);
      "side_acquire": test_side_acquire();
      "side_release": test_side_release();
      "side_random": test_side_random();
      default: found = 1'b0;
    endcase
  endtask
