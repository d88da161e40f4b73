// Persistent request table

`include "bhr_assert.svh"

module bhr_ptable
  import bhr_pkg::*;
(
    input logic      clk_i,
    // The assertions' disable iff reads the asynchronous reset as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input slice_id_t slice_id_i,

    // PACT and PDEACT from every slice, this one included
    input logic          pmsg_valid_i,
    // A persistent message needs only its kind, line and requester
    // verilator lint_off UNUSEDSIGNAL
    input ring_req_msg_t pmsg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Own PACT and PDEACT toward the ring
    output logic          preq_valid_o,
    input  logic          preq_ready_i,
    output ring_req_msg_t preq_o,

    // Persistent slot requested by the MSHR file
    input  logic  pers_req_valid_i,
    input  line_t pers_req_line_i,
    output logic  pers_req_ready_o,
    input  logic  pers_done_i,

    // Pipeline lookup, line at P0 and result at P2
    input  logic      lkp_valid_i,
    input  line_t     lkp_line_i,
    output logic      lkp_hit_o,
    output slice_id_t lkp_winner_o,

    // Forward passes for the pipeline
    output logic  pfwd_valid_o,
    input  logic  pfwd_ready_i,
    output pfwd_t pfwd_o,
    input  logic  kick_valid_i,
    input  line_t kick_line_i,

    // Table state for victim choice and the home agent
    output ptable_entry_t [NumSlices-1:0] entries_o,
    output logic                          act_valid_o,
    output slice_id_t                     act_slice_o,
    output logic                          deact_valid_o,
    output slice_id_t                     deact_slice_o
);

  typedef enum logic [1:0] {
    OWN_IDLE   = 2'd0,
    OWN_PACT   = 2'd1,
    OWN_ACTIVE = 2'd2,
    OWN_PDEACT = 2'd3
  } own_state_e;

  ptable_entry_t [NumSlices-1:0] entry_q;
  slice_mask_t valid_q;
  slice_mask_t marked_q;
  line_t line_q[NumSlices];
  ptable_entry_t [NumSlices-1:0] entry_d;
  own_state_e own_state_q;
  own_state_e own_state_d;
  line_t own_line_q;
  logic own_done_q;
  logic own_done_d;
  logic mark;
  logic preq_fire;

  slice_mask_t win;
  slice_mask_t win_q;
  slice_mask_t self_mask;
  slice_mask_t fwd_pending_q;
  slice_mask_t fwd_pending_d;
  slice_mask_t kick_match;
  logic pfwd_valid_q;
  pfwd_t pfwd_q;
  logic pfwd_load;
  slice_id_t pfwd_pick;

  logic lkp_valid_q1;
  line_t lkp_line_q1;
  logic lkp_valid_q2;
  slice_mask_t lkp_match_q;

  assign self_mask = slice_mask_t'(1) << slice_id_i;
  assign preq_fire = preq_valid_o && preq_ready_i;

  // Mark the other entries for the own line when the own request completes
  assign mark = pers_done_i && ((own_state_q == OWN_ACTIVE) || (own_state_q == OWN_PACT));

  // Apply marking, then the incoming message
  always_comb begin
    entry_d = entry_q;
    for (int unsigned i = 0; i < NumSlices; i++) begin
      if (mark && (slice_id_t'(i) != slice_id_i) && entry_q[i].valid
          && (entry_q[i].line == own_line_q)) begin
        entry_d[i].marked = 1'b1;
      end
    end
    if (pmsg_valid_i) begin
      if (pmsg_i.kind == REQ_PACT) begin
        entry_d[pmsg_i.requester].valid  = 1'b1;
        entry_d[pmsg_i.requester].line   = pmsg_i.line;
        entry_d[pmsg_i.requester].marked = 1'b0;
      end else begin
        entry_d[pmsg_i.requester].valid  = 1'b0;
        entry_d[pmsg_i.requester].marked = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      marked_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumSlices; i++) begin
        valid_q[i]  <= entry_d[i].valid;
        marked_q[i] <= entry_d[i].marked;
      end
    end
  end

  // Line fields need no reset, because valid guards them
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumSlices; i++) begin
      line_q[i] <= entry_d[i].line;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumSlices; i++) begin
      entry_q[i].valid  = valid_q[i];
      entry_q[i].line   = line_q[i];
      entry_q[i].marked = marked_q[i];
    end
  end

  assign entries_o = entry_q;

  // Announce activations and deactivations with the table update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_o   <= 1'b0;
      deact_valid_o <= 1'b0;
      act_slice_o   <= '0;
      deact_slice_o <= '0;
    end else begin
      act_valid_o   <= pmsg_valid_i && (pmsg_i.kind == REQ_PACT);
      deact_valid_o <= pmsg_valid_i && (pmsg_i.kind == REQ_PDEACT);
      if (pmsg_valid_i) begin
        act_slice_o   <= pmsg_i.requester;
        deact_slice_o <= pmsg_i.requester;
      end
    end
  end

  // Grant the own slot when idle and no marked entry waits on the line
  always_comb begin
    pers_req_ready_o = (own_state_q == OWN_IDLE);
    for (int unsigned i = 0; i < NumSlices; i++) begin
      if (entry_q[i].valid && entry_q[i].marked && (entry_q[i].line == pers_req_line_i)) begin
        pers_req_ready_o = 1'b0;
      end
    end
  end

  // Step the own request: PACT out, wait for completion, PDEACT out
  always_comb begin
    own_state_d = own_state_q;
    own_done_d  = own_done_q;
    case (own_state_q)
      OWN_IDLE: begin
        if (pers_req_valid_i && pers_req_ready_o) begin
          own_state_d = OWN_PACT;
          own_done_d  = 1'b0;
        end
      end
      OWN_PACT: begin
        if (pers_done_i) begin
          own_done_d = 1'b1;
        end
        if (preq_fire) begin
          own_state_d = (own_done_q || pers_done_i) ? OWN_PDEACT : OWN_ACTIVE;
        end
      end
      OWN_ACTIVE: begin
        if (pers_done_i) begin
          own_state_d = OWN_PDEACT;
        end
      end
      default: begin
        if (preq_fire) begin
          own_state_d = OWN_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_state_q <= OWN_IDLE;
      own_done_q  <= 1'b0;
    end else begin
      own_state_q <= own_state_d;
      own_done_q  <= own_done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((own_state_q == OWN_IDLE) && pers_req_valid_i && pers_req_ready_o) begin
      own_line_q <= pers_req_line_i;
    end
  end

  // Own messages go to every slice, this one included
  assign preq_valid_o = (own_state_q == OWN_PACT) || (own_state_q == OWN_PDEACT);
  always_comb begin
    preq_o = '0;
    preq_o.kind = (own_state_q == OWN_PDEACT) ? REQ_PDEACT : REQ_PACT;
    preq_o.dest = '1;
    preq_o.line = own_line_q;
    preq_o.requester = slice_id_i;
  end

  // Register the lookup at P0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lkp_valid_q1 <= 1'b0;
      lkp_valid_q2 <= 1'b0;
      lkp_match_q  <= '0;
    end else begin
      lkp_valid_q1 <= lkp_valid_i;
      lkp_valid_q2 <= lkp_valid_q1;
      for (int unsigned i = 0; i < NumSlices; i++) begin
        lkp_match_q[i] <= lkp_valid_q1 && entry_d[i].valid && (entry_d[i].line == lkp_line_q1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lkp_line_q1 <= lkp_line_i;
  end

  // Select the winner at P2, lowest slice id first
  always_comb begin
    lkp_hit_o = lkp_valid_q2 && (lkp_match_q != '0);
    lkp_winner_o = '0;
    for (int i = NumSlices - 1; i >= 0; i--) begin
      if (lkp_match_q[i]) begin
        lkp_winner_o = slice_id_t'(i);
      end
    end
  end

  // Find the winner of every active line
  always_comb begin
    for (int unsigned i = 0; i < NumSlices; i++) begin
      win[i] = entry_q[i].valid;
      for (int unsigned j = 0; j < i; j++) begin
        if (entry_q[j].valid && (entry_q[j].line == entry_q[i].line)) begin
          win[i] = 1'b0;
        end
      end
    end
  end

  // Match a kick against the winners
  always_comb begin
    for (int unsigned i = 0; i < NumSlices; i++) begin
      kick_match[i] = kick_valid_i && win[i] && (entry_q[i].line == kick_line_i);
    end
  end

  // Pick the lowest pending forward for the output register
  always_comb begin
    pfwd_pick = '0;
    for (int i = NumSlices - 1; i >= 0; i--) begin
      if (fwd_pending_q[i]) begin
        pfwd_pick = slice_id_t'(i);
      end
    end
  end

  assign pfwd_load = (!pfwd_valid_q || pfwd_ready_i) && (fwd_pending_q != '0);

  // A new winner or a kick sets a pending forward, and a lost winner drops it
  always_comb begin
    fwd_pending_d = fwd_pending_q;
    if (pfwd_load) begin
      fwd_pending_d[pfwd_pick] = 1'b0;
    end
    fwd_pending_d = fwd_pending_d | (((win & ~win_q) | kick_match) & ~self_mask);
    fwd_pending_d = fwd_pending_d & win;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
      fwd_pending_q <= '0;
      pfwd_valid_q <= 1'b0;
    end else begin
      win_q <= win;
      fwd_pending_q <= fwd_pending_d;
      if (pfwd_load) begin
        pfwd_valid_q <= 1'b1;
      end else if (pfwd_ready_i) begin
        pfwd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pfwd_load) begin
      pfwd_q.line   <= entry_q[pfwd_pick].line;
      pfwd_q.winner <= pfwd_pick;
    end
  end

  // The pipeline checks the winner again at P2, so a forward that lost its winner in the
  // output register is harmless
  assign pfwd_valid_o = pfwd_valid_q;
  assign pfwd_o = pfwd_q;

  // Message and handshake checks
  `BHR_ASSERT_KNOWN(control_outputs_known, {preq_valid_o, pers_req_ready_o, lkp_hit_o,
                                            pfwd_valid_o, act_valid_o, deact_valid_o}, clk_i,
                    rst_ni)
  `BHR_ASSERT(pmsg_kind_persistent,
              !pmsg_valid_i || (pmsg_i.kind == REQ_PACT) || (pmsg_i.kind == REQ_PDEACT), clk_i,
              rst_ni)
  `BHR_ASSERT(pmsg_requester_range, !pmsg_valid_i || (int'(pmsg_i.requester) < int'(NumSlices)),
              clk_i, rst_ni)
  `BHR_ASSERT(pact_entry_idle,
              !(pmsg_valid_i && (pmsg_i.kind == REQ_PACT) && entry_q[pmsg_i.requester].valid),
              clk_i, rst_ni)
  `BHR_ASSERT(pdeact_entry_active,
              !(pmsg_valid_i && (pmsg_i.kind == REQ_PDEACT) && !entry_q[pmsg_i.requester].valid),
              clk_i, rst_ni)
  `BHR_ASSERT(pers_done_when_active,
              !pers_done_i || (own_state_q == OWN_PACT) || (own_state_q == OWN_ACTIVE), clk_i,
              rst_ni)
  `BHR_ASSERT(own_done_once, !(pers_done_i && own_done_q), clk_i, rst_ni)
  `BHR_ASSERT_HANDSHAKE(preq_stable, preq_valid_o, preq_ready_i, preq_o, clk_i, rst_ni)
  `BHR_ASSERT_HANDSHAKE(pfwd_stable, pfwd_valid_o, pfwd_ready_i, pfwd_o, clk_i, rst_ni)
  `BHR_ASSERT(pfwd_not_self, !pfwd_valid_o || (pfwd_o.winner != slice_id_i), clk_i, rst_ni)
  `BHR_ASSERT(own_entry_never_marked, !entry_q[slice_id_i].marked, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The winner is the valid entry for the line with the lowest slice id
  line_t lkp_line_q2;
  always_ff @(posedge clk_i) begin
    lkp_line_q2 <= lkp_line_q1;
  end

  logic winner_ok;
  always_comb begin
    winner_ok = entry_q[lkp_winner_o].valid && (entry_q[lkp_winner_o].line == lkp_line_q2);
    for (int unsigned j = 0; j < NumSlices; j++) begin
      if ((slice_id_t'(j) < lkp_winner_o) && entry_q[j].valid && (entry_q[j].line == lkp_line_q2))
      begin
        winner_ok = 1'b0;
      end
    end
  end

  `BHR_ASSERT(winner_lowest_valid, !lkp_hit_o || winner_ok, clk_i, rst_ni)
  `BHR_ASSERT_ONEHOT0(one_pending_winner_per_line, kick_match, clk_i, rst_ni)
`endif

endmodule
