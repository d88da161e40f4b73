// Persistent table testbench

module bhr_ptable_tb;
  import bhr_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Lines = 3;
  localparam int unsigned ForwardLimit = 40;
  localparam slice_id_t Self = slice_id_t'(NumSlices > 2 ? 2 : 1);

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned cycle;

  logic pmsg_valid;
  ring_req_msg_t pmsg;
  logic preq_valid;
  logic preq_ready;
  ring_req_msg_t preq;
  logic pers_req_valid;
  line_t pers_req_line;
  logic pers_req_ready;
  logic pers_done;
  logic lkp_valid;
  line_t lkp_line;
  logic lkp_hit;
  slice_id_t lkp_winner;
  logic pfwd_valid;
  logic pfwd_ready;
  pfwd_t pfwd;
  logic kick_valid;
  line_t kick_line;
  ptable_entry_t [NumSlices-1:0] entries;
  logic act_valid;
  slice_id_t act_slice;
  logic deact_valid;
  slice_id_t deact_slice;

  bhr_ptable dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slice_id_i      (Self),
      .pmsg_valid_i    (pmsg_valid),
      .pmsg_i          (pmsg),
      .preq_valid_o    (preq_valid),
      .preq_ready_i    (preq_ready),
      .preq_o          (preq),
      .pers_req_valid_i(pers_req_valid),
      .pers_req_line_i (pers_req_line),
      .pers_req_ready_o(pers_req_ready),
      .pers_done_i     (pers_done),
      .lkp_valid_i     (lkp_valid),
      .lkp_line_i      (lkp_line),
      .lkp_hit_o       (lkp_hit),
      .lkp_winner_o    (lkp_winner),
      .pfwd_valid_o    (pfwd_valid),
      .pfwd_ready_i    (pfwd_ready),
      .pfwd_o          (pfwd),
      .kick_valid_i    (kick_valid),
      .kick_line_i     (kick_line),
      .entries_o       (entries),
      .act_valid_o     (act_valid),
      .act_slice_o     (act_slice),
      .deact_valid_o   (deact_valid),
      .deact_slice_o   (deact_slice)
  );

  // Reference table
  bit ref_valid[NumSlices];
  line_t ref_line[NumSlices];
  bit ref_marked[NumSlices];

  bit ref_act_q;
  bit ref_deact_q;
  slice_id_t ref_slice_q;

  // Own request as the MSHR file sees it
  bit own_busy;
  bit own_done_sent;
  line_t own_line;
  ring_req_msg_t local_queue[$];
  int unsigned local_due[$];

  // Lookups in flight and forwards owed
  bit lkp_pipe_valid[1];
  line_t lkp_pipe_line[1];
  bit exp_hit;
  slice_id_t exp_winner;
  bit exp_valid;
  int owed_since[NumSlices];

  // Coverage counts
  int unsigned marked_blocks;
  int unsigned forwards;
  int unsigned own_grants;
  int unsigned lookup_hits;

  function automatic line_t pool_line(int unsigned n);
    return line_t'(41'h100 + n * 41'h1_0001);
  endfunction

  function automatic int winner_of(line_t line);
    for (int unsigned i = 0; i < NumSlices; i++) begin
      if (ref_valid[i] && (ref_line[i] == line)) begin
        return int'(i);
      end
    end
    return -1;
  endfunction

  function automatic bit marked_on(line_t line);
    for (int unsigned i = 0; i < NumSlices; i++) begin
      if (ref_valid[i] && ref_marked[i] && (ref_line[i] == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors < 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    #((Cycles + 1000) * 10);
    $error("watchdog: test did not finish");
    $finish;
  end

  initial begin
    errors = 0;
    rst_n = 1'b0;
    pmsg_valid = 1'b0;
    pmsg = '0;
    preq_ready = 1'b0;
    pers_req_valid = 1'b0;
    pers_req_line = '0;
    pers_done = 1'b0;
    lkp_valid = 1'b0;
    lkp_line = '0;
    pfwd_ready = 1'b0;
    kick_valid = 1'b0;
    kick_line = '0;
    for (int unsigned i = 0; i < NumSlices; i++) begin
      ref_valid[i]  = 1'b0;
      ref_marked[i] = 1'b0;
      owed_since[i] = -1;
    end
    own_busy = 1'b0;
    own_done_sent = 1'b0;
    exp_valid = 1'b0;
    lkp_pipe_valid[0] = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("ptable: reset released, slice %0d, %0d slices", Self, NumSlices);

    for (cycle = 0; cycle < Cycles; cycle++) begin
      // Drive inputs away from the clock edge
      @(negedge clk);
      drive();
      #1;
      check_and_update();
      @(posedge clk);
      if ((cycle % 5000) == 0) begin
        $display("ptable: cycle %0d, %0d grants, %0d forwards, %0d marked blocks", cycle,
                 own_grants, forwards, marked_blocks);
      end
    end

    if (own_grants < 20 || forwards < 20 || marked_blocks == 0 || lookup_hits < 100) begin
      fail($sformatf(
           "weak stimulus: grants %0d forwards %0d marked blocks %0d hits %0d",
           own_grants,
           forwards,
           marked_blocks,
           lookup_hits
           ));
    end
    $display("ptable: %0d grants, %0d forwards, %0d marked blocks, %0d lookup hits", own_grants,
             forwards, marked_blocks, lookup_hits);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  task automatic drive();
    int unsigned pick;
    pmsg_valid = 1'b0;
    pmsg = '0;
    // Own messages come back over the local path, in order
    if (local_queue.size() > 0 && local_due[0] <= cycle) begin
      pmsg_valid = 1'b1;
      pmsg = local_queue.pop_front();
      void'(local_due.pop_front());
    end else if ($urandom_range(0, 3) == 0) begin
      pick = $urandom_range(0, NumSlices - 1);
      if (slice_id_t'(pick) != Self) begin
        pmsg_valid = 1'b1;
        pmsg.requester = slice_id_t'(pick);
        pmsg.dest = '1;
        if (ref_valid[pick]) begin
          pmsg.kind = REQ_PDEACT;
          pmsg.line = ref_line[pick];
        end else begin
          pmsg.kind = REQ_PACT;
          pmsg.line = pool_line($urandom_range(0, Lines - 1));
        end
      end
    end

    preq_ready = ($urandom_range(0, 2) != 0);
    pfwd_ready = ($urandom_range(0, 2) != 0);
    lkp_valid  = ($urandom_range(0, 1) != 0);
    lkp_line   = pool_line($urandom_range(0, Lines));
    kick_valid = ($urandom_range(0, 15) == 0);
    kick_line  = pool_line($urandom_range(0, Lines - 1));

    // The MSHR side asks for the slot and later ends the request
    pers_done  = 1'b0;
    if (!own_busy) begin
      if (!pers_req_valid || $urandom_range(0, 7) == 0) begin
        pers_req_valid = ($urandom_range(0, 3) == 0);
        pers_req_line  = pool_line($urandom_range(0, Lines - 1));
      end
    end else begin
      pers_req_valid = 1'b0;
      if (!own_done_sent && $urandom_range(0, 20) == 0) begin
        pers_done = 1'b1;
      end
    end
  endtask

  task automatic check_and_update();
    bit model_ready;
    int winner;
    // Check the slot grant rule before the table changes
    model_ready = !own_busy && !marked_on(pers_req_line);
    if (pers_req_valid && (pers_req_ready !== model_ready)) begin
      fail($sformatf("pers_req_ready %0b, model %0b", pers_req_ready, model_ready));
    end
    if (pers_req_valid && !own_busy && !model_ready) begin
      marked_blocks++;
    end

    // Lookup result at P2
    if (exp_valid) begin
      if (lkp_hit !== exp_hit || (exp_hit && lkp_winner !== exp_winner)) begin
        fail($sformatf(
             "lookup hit %0b winner %0d, model %0b %0d", lkp_hit, lkp_winner, exp_hit, exp_winner));
      end
      if (exp_hit) begin
        lookup_hits++;
      end
    end

    // Entries seen by the home agent
    for (int unsigned i = 0; i < NumSlices; i++) begin
      if (entries[i].valid !== ref_valid[i] || entries[i].marked !== ref_marked[i]
          || (ref_valid[i] && entries[i].line !== ref_line[i])) begin
        fail($sformatf("entry %0d differs from the model", i));
      end
    end

    // Forwards go to the current winner, never to this slice
    if (pfwd_valid && pfwd_ready) begin
      forwards++;
      if (pfwd.winner == Self) begin
        fail("forward toward this slice");
      end
      if (owed_since[pfwd.winner] >= 0 && ref_line[pfwd.winner] == pfwd.line) begin
        owed_since[pfwd.winner] = -1;
      end
    end
    for (int unsigned i = 0; i < NumSlices; i++) begin
      if (owed_since[i] >= 0 && int'(cycle) - owed_since[i] > int'(ForwardLimit)) begin
        fail($sformatf("no forward toward winner %0d", i));
        owed_since[i] = -1;
      end
    end

    // Own slot accepted
    if (pers_req_valid && pers_req_ready) begin
      own_busy = 1'b1;
      own_done_sent = 1'b0;
      own_line = pers_req_line;
      own_grants++;
    end

    // Own messages leave in order, PACT first
    if (preq_valid && preq_ready) begin
      if (preq.dest != '1 || preq.requester != Self || preq.line != own_line) begin
        fail("own message fields");
      end
      if (preq.kind == REQ_PDEACT) begin
        if (!own_done_sent) begin
          fail("PDEACT before the request completed");
        end
        own_busy = 1'b0;
      end
      local_queue.push_back(preq);
      local_due.push_back(cycle + $urandom_range(1, 6));
    end

    // Completion marks the other entries for the line
    if (pers_done) begin
      own_done_sent = 1'b1;
      for (int unsigned i = 0; i < NumSlices; i++) begin
        if (slice_id_t'(i) != Self && ref_valid[i] && ref_line[i] == own_line) begin
          ref_marked[i] = 1'b1;
        end
      end
    end

    // Activation pulses follow the message by one cycle
    if (act_valid !== (ref_act_q)) begin
      fail("act pulse");
    end
    if (deact_valid !== ref_deact_q) begin
      fail("deact pulse");
    end
    if ((act_valid && act_slice != ref_slice_q) || (deact_valid && deact_slice != ref_slice_q)) begin
      fail("act or deact slice");
    end
    ref_act_q   = pmsg_valid && pmsg.kind == REQ_PACT;
    ref_deact_q = pmsg_valid && pmsg.kind == REQ_PDEACT;
    ref_slice_q = pmsg.requester;

    // Apply the message and owe forwards to new winners
    if (kick_valid) begin
      winner = winner_of(kick_line);
      if (winner >= 0 && slice_id_t'(winner) != Self && owed_since[winner] < 0) begin
        owed_since[winner] = int'(cycle);
      end
    end
    if (pmsg_valid) begin
      line_t line;
      int prior;
      line  = (pmsg.kind == REQ_PACT) ? pmsg.line : ref_line[pmsg.requester];
      prior = winner_of(line);
      if (pmsg.kind == REQ_PACT) begin
        ref_valid[pmsg.requester]  = 1'b1;
        ref_line[pmsg.requester]   = pmsg.line;
        ref_marked[pmsg.requester] = 1'b0;
      end else begin
        ref_valid[pmsg.requester]  = 1'b0;
        ref_marked[pmsg.requester] = 1'b0;
        owed_since[pmsg.requester] = -1;
      end
      winner = winner_of(line);
      if (winner >= 0 && winner != prior && slice_id_t'(winner) != Self) begin
        owed_since[winner] = int'(cycle);
      end
      if (prior >= 0 && winner != prior) begin
        owed_since[prior] = -1;
      end
    end

    // The P1 compare sees updates of its own cycle
    if (lkp_pipe_valid[0]) begin
      winner = winner_of(lkp_pipe_line[0]);
      exp_hit = (winner >= 0);
      exp_winner = slice_id_t'(winner < 0 ? 0 : winner);
    end
    exp_valid = lkp_pipe_valid[0];
    lkp_pipe_valid[0] = lkp_valid;
    lkp_pipe_line[0] = lkp_line;
  endtask

endmodule
