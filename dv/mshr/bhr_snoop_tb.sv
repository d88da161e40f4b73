// Snoop responder testbench

module bhr_snoop_tb;
  import bhr_pkg::*;

  localparam int unsigned Cycles = 30000;
  localparam int unsigned PoolLines = 12;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned cycle;

  logic rx_valid;
  logic rx_ready;
  ring_req_msg_t rx;
  logic snp_valid;
  logic snp_ready;
  ring_req_msg_t snp;
  logic dtag_wr_valid;
  set_t dtag_wr_set;
  way_t dtag_wr_way;
  dup_tag_t dtag_wr;

  bhr_snoop dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rx_valid_i     (rx_valid),
      .rx_ready_o     (rx_ready),
      .rx_i           (rx),
      .snp_valid_o    (snp_valid),
      .snp_ready_i    (snp_ready),
      .snp_o          (snp),
      .dtag_wr_valid_i(dtag_wr_valid),
      .dtag_wr_set_i  (dtag_wr_set),
      .dtag_wr_way_i  (dtag_wr_way),
      .dtag_wr_i      (dtag_wr)
  );

  // Reference duplicate tags. A set reads as empty until its first write, which clears every
  // other way of the set, as in the tag array.
  dup_tag_t ref_tag[Sets][Ways];
  bit ref_written[Sets];

  // Accepted snoops not yet resolved
  typedef struct {
    ring_req_msg_t msg;
    bit queued;
    bit ever_empty;
    bit always_empty;
    bit quiet;
  } pending_t;
  pending_t pending[$];

  line_t pool[PoolLines];
  int unsigned drops;
  int unsigned bypasses;
  int unsigned forced_drops;
  int unsigned delivered;
  bit writes_on;
  int unsigned phase;
  int unsigned serial;
  int unsigned decisions;
  int unsigned head_writes;

  task automatic fail(string what);
    errors++;
    if (errors < 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Reply of the duplicate tags, optionally with this cycle's write already in them
  function automatic bit reply_empty_now(ring_req_msg_t msg, bit with_write);
    set_t set;
    dup_tag_t value;
    bit written;
    set = set_index(msg.line);
    for (int unsigned way = 0; way < Ways; way++) begin
      value = ref_tag[set][way];
      written = ref_written[set];
      if (with_write && dtag_wr_valid && dtag_wr_set == set) begin
        if (dtag_wr_way == way_t'(way)) begin
          value = dtag_wr;
        end else if (!written) begin
          value = '0;
        end
        written = 1'b1;
      end
      if (!written) begin
        value = '0;
      end
      if (value.partial_tag == dup_partial(
              line_tag(msg.line)
          ) && value.tokens != 0 && (msg.kind == REQ_GETX || value.owner)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit reply_empty(ring_req_msg_t msg);
    return reply_empty_now(msg, 1'b0);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #((Cycles + Sets * Ways + 2000) * 10);
    $error("watchdog: test did not finish");
    $finish;
  end

  // Pool lines: several share a set, two share a partial tag
  initial begin
    for (int unsigned i = 0; i < PoolLines; i++) begin
      pool[i] = line_t'(41'h3_0000 + i * 41'h1_0003);
    end
    if (Sets > 1) begin
      pool[1] = line_from(line_tag(pool[0]) + tag_t'(1), set_index(pool[0]));
      pool[2] = line_from(line_tag(pool[0]) + tag_t'(2), set_index(pool[0]));
    end
    pool[3] = line_from(line_tag(pool[0]) ^ (tag_t'(1) << (TagW - 1)), set_index(pool[0]));
  end

  task automatic write_tag(set_t set, way_t way, dup_tag_t value);
    dtag_wr_valid = 1'b1;
    dtag_wr_set = set;
    dtag_wr_way = way;
    dtag_wr = value;
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    rx_valid = 1'b0;
    rx = '0;
    snp_ready = 1'b0;
    dtag_wr_valid = 1'b0;
    dtag_wr_set = '0;
    dtag_wr_way = '0;
    dtag_wr = '0;
    writes_on = 1'b0;
    serial = 0;
    for (int unsigned s = 0; s < Sets; s++) begin
      ref_written[s] = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    cycle = 0;
    $display("snoop: reset released, %0d sets, %0d ways", Sets, Ways);

    // Snoops before any tag write find every set empty
    phase = 0;
    repeat (Sets + 4) begin
      @(negedge clk);
      drive();
      #1;
      check_and_update();
      @(posedge clk);
      cycle++;
    end
    drain();

    // Write every way of the pool sets
    $display("snoop: cycle %0d, writing the pool sets", cycle);
    for (int unsigned i = 0; i < PoolLines; i++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        @(negedge clk);
        write_tag(set_index(pool[i]), way_t'(w), '0);
        #1;
        check_and_update();
        @(posedge clk);
        cycle++;
      end
    end
    @(negedge clk);
    dtag_wr_valid = 1'b0;

    // Random traffic, with and without tag writes
    for (int unsigned round = 0; round < 6; round++) begin
      phase = 1 + (round % 2);
      writes_on = (phase == 1);
      $display("snoop: round %0d, tag writes %0b, cycle %0d", round, writes_on, cycle);
      repeat (Cycles / 6) begin
        @(negedge clk);
        drive();
        #1;
        check_and_update();
        @(posedge clk);
        cycle++;
      end
      drain();
    end

    if (drops < 100 || bypasses < 100 || forced_drops < 50 || delivered < 1000 || decisions < 500)
    begin
      fail($sformatf(
           "weak stimulus: drops %0d bypasses %0d checked drops %0d delivered %0d",
           drops,
           bypasses,
           forced_drops,
           delivered
           ));
    end
    $display("snoop: %0d delivered, %0d bypassed, %0d dropped, %0d drops required", delivered,
             bypasses, drops, forced_drops);
    $display("snoop: %0d filter decisions checked, %0d writes aimed at the queue head", decisions,
             head_writes);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Let the queue empty with the pipeline ready
  task automatic drain();
    repeat (40) begin
      @(negedge clk);
      rx_valid = 1'b0;
      dtag_wr_valid = 1'b0;
      snp_ready = 1'b1;
      #1;
      check_and_update();
      @(posedge clk);
      cycle++;
    end
    if (pending.size() != 0) begin
      fail($sformatf("%0d snoops neither delivered nor dropped", pending.size()));
      pending.delete();
    end
  endtask

  task automatic drive();
    dup_tag_t value;
    int unsigned pick;
    rx_valid = ($urandom_range(0, 2) == 0);
    rx = '0;
    rx.kind = ($urandom_range(0, 1) == 0) ? REQ_GETS : REQ_GETX;
    rx.line = pool[$urandom_range(0, PoolLines-1)];
    // A running number in the spare fields tells equal requests apart
    {rx.requester, rx.attempt, rx.sector} = (SliceIdW + AttemptW + 1)'(serial);
    if (rx_valid) begin
      serial++;
    end
    rx.dest = '1;
    // Stall the pipeline in bursts so the queue fills
    snp_ready = ((cycle / 64) % 3 == 0) ? 1'b0 : ($urandom_range(0, 3) != 0);
    dtag_wr_valid = 1'b0;
    if (writes_on && $urandom_range(0, 3) == 0) begin
      pick = $urandom_range(0, PoolLines - 1);
      // Often aim at the line about to leave the queue, so writes meet the filter's read
      if (dut.count_q != 0 && $urandom_range(0, 1) == 0) begin
        for (int i = 0; i < PoolLines; i++) begin
          if (pool[i] == dut.queue_q[dut.head_q].line) begin
            pick = i;
          end
        end
        head_writes++;
      end
      value.partial_tag = dup_partial(line_tag(pool[pick]));
      value.tokens = token_cnt_t'($urandom_range(0, 1) == 0 ? 0 : $urandom_range(1, Tokens));
      value.owner = (value.tokens != 0) && ($urandom_range(0, 1) == 0);
      write_tag(set_index(pool[pick]), way_t'($urandom_range(0, Ways - 1)), value);
    end
  endtask

  task automatic check_and_update();
    bit empty_now;
    int found;
    // Track what each pending snoop could have seen
    foreach (pending[i]) begin
      empty_now = pending[i].queued && reply_empty(pending[i].msg);
      pending[i].ever_empty |= empty_now;
      pending[i].always_empty &= empty_now;
      if (dtag_wr_valid) begin
        pending[i].quiet = 1'b0;
      end
    end

    // The filter decides on the tags as written up to its own cycle
    if (dut.filter_valid_q && dut.filter_first_q) begin
      decisions++;
      if (dut.filter_drop !== reply_empty_now(dut.filter_msg_q, 1'b1)) begin
        fail($sformatf(
             "filter drop %0b for line %h disagrees with the tags",
             dut.filter_drop,
             dut.filter_msg_q.line
             ));
      end
    end

    // With nothing left inside, every pending snoop was dropped
    if (!dut_busy()) begin
      while (pending.size() != 0) begin
        resolve_drop();
      end
    end

    // Accepted snoop; one that finds everything idle is delivered unfiltered
    if (rx_valid && rx_ready) begin
      pending_t entry;
      entry.msg = rx;
      entry.queued = dut_busy();
      entry.ever_empty = entry.queued && reply_empty(rx);
      entry.always_empty = entry.ever_empty;
      entry.quiet = !dtag_wr_valid;
      pending.push_back(entry);
    end

    // Delivered snoops come in order, and the ones skipped must have been droppable
    if (snp_valid && snp_ready) begin
      delivered++;
      found = -1;
      foreach (pending[i]) begin
        if (found < 0 && pending[i].msg == snp) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail("snoop delivered that was never accepted");
      end else begin
        for (int i = 0; i < found; i++) begin
          resolve_drop();
        end
        if (!pending[0].queued) begin
          bypasses++;
        end
        if (pending[0].queued && pending[0].quiet && pending[0].always_empty) begin
          fail($sformatf("kept a queued snoop with an empty reply (line %h)", pending[0].msg.line));
        end
        void'(pending.pop_front());
      end
    end

    // Tag writes land at the clock edge, and the filter also sees the write of its cycle
    if (dtag_wr_valid) begin
      if (!ref_written[dtag_wr_set]) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          ref_tag[dtag_wr_set][w] = '0;
        end
        ref_written[dtag_wr_set] = 1'b1;
      end
      ref_tag[dtag_wr_set][dtag_wr_way] = dtag_wr;
      foreach (pending[i]) begin
        empty_now = pending[i].queued && reply_empty(pending[i].msg);
        pending[i].ever_empty |= empty_now;
        pending[i].always_empty &= empty_now;
      end
    end
  endtask

  task automatic resolve_drop();
    drops++;
    if (!pending[0].ever_empty) begin
      fail($sformatf("dropped a snoop whose reply was never empty (line %h)", pending[0].msg.line));
    end
    if (pending[0].queued && pending[0].quiet && pending[0].always_empty) begin
      forced_drops++;
    end
    void'(pending.pop_front());
  endtask

  function automatic bit dut_busy();
    return dut.count_q != 0 || dut.filter_valid_q || dut.out_valid_q;
  endfunction

endmodule
