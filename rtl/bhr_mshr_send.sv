// MSHR transient request sender

`include "bhr_assert.svh"

module bhr_mshr_send
  import bhr_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,
    input logic      mem_ready_i,

    // Allocation at P2, a clean miss marked
    input logic      alloc_valid_i,
    input logic      alloc_clean_i,
    input mshr_idx_t alloc_idx_i,
    input line_t     alloc_line_i,
    input need_e     alloc_need_i,
    input logic      alloc_escalate_i,
    input logic      alloc_sector_i,

    // Entries waiting to send
    input mshr_mask_t send_req_i,
    input mshr_mask_t sending_i,
    input mshr_mask_t need_write_i,
    input attempt_t   attempt_i   [NumMshrs],
    input line_t      line_i      [NumMshrs],
    input slice_id_t  home_i      [NumMshrs],
    input logic       sector_i    [NumMshrs],

    // Prediction for the operation at P2, and its drop when a hold may lead to a new attempt
    input logic        pred_hit_i,
    input slice_mask_t pred_dest_i,
    input logic        pred_drop_i,
    input mshr_idx_t   pred_drop_idx_i,

    // Sends toward the entries
    output logic      fast_send_o,
    output logic      arb_send_o,
    output mshr_idx_t arb_idx_o,
    output logic      alloc_done_o,
    output logic      sent_o,
    output mshr_idx_t sent_idx_o,

    // Transient requests toward the ring
    output logic          treq_valid_o,
    input  logic          treq_ready_i,
    output ring_req_msg_t treq_o
);

  slice_mask_t self_mask;
  mshr_mask_t pred_valid_q;
  slice_id_t pred_holder_q[NumMshrs];
  slice_id_t pred_holder;
  ring_req_msg_t alloc_msg;
  logic treq_valid_q;
  ring_req_msg_t treq_q;
  mshr_idx_t treq_idx_q;
  logic treq_held;
  logic treq_load_ok;
  logic direct;
  logic send_found;
  mshr_idx_t send_pick;
  slice_mask_t pick_dest;

  assign self_mask = slice_mask_t'(1) << slice_id_i;

  // Keep the prediction made at allocation for the first attempt
  always_comb begin
    pred_holder = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (pred_dest_i[s]) begin
        pred_holder = slice_id_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_valid_q <= '0;
    end else begin
      if (alloc_valid_i && !alloc_escalate_i) begin
        pred_valid_q[alloc_idx_i] <= pred_hit_i;
      end
      if (pred_drop_i) begin
        pred_valid_q[pred_drop_idx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i && !alloc_escalate_i) begin
      pred_holder_q[alloc_idx_i] <= pred_holder;
    end
  end

  // A first attempt goes to the predicted holder and the home, every other one to all slices
  always_comb begin
    alloc_msg.kind = (alloc_need_i == NEED_WRITE) ? REQ_GETX : REQ_GETS;
    alloc_msg.dest = ~self_mask | (slice_mask_t'(1) << home_slice(alloc_line_i));
    if (pred_hit_i) begin
      alloc_msg.dest = ((slice_mask_t'(1) << pred_holder) & ~self_mask)
          | (slice_mask_t'(1) << home_slice(alloc_line_i));
    end
    alloc_msg.line = alloc_line_i;
    alloc_msg.requester = slice_id_i;
    alloc_msg.attempt = '0;
    alloc_msg.sector = alloc_sector_i;
  end

  // Pick the first waiting entry above the last one loaded, else the lowest, so that every
  // waiting entry of a kind is loaded before another of that kind is loaded twice
  mshr_mask_t above_retry_q;
  mshr_mask_t above_first_q;
  mshr_mask_t above;
  mshr_mask_t sent_before_q;
  mshr_mask_t retry_req;
  mshr_mask_t first_req;
  logic first_turn_q;
  logic take_retry;
  mshr_mask_t send_set;
  mshr_pick_t pick_above;
  mshr_pick_t pick_any;

  // Retries, and new attempts after a hold lost the line, go ahead of first requests, but a
  // waiting first request takes every other load. Under a short timeout the retries alone can
  // fill the register, and strict priority would leave a first request with no bound.
  always_comb begin
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      retry_req[e] = send_req_i[e] && ((attempt_i[e] != '0) || sent_before_q[e]);
    end
    first_req = send_req_i & ~retry_req;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_turn_q <= 1'b0;
    end else if (arb_send_o) begin
      first_turn_q <= take_retry && (first_req != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_before_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        sent_before_q[alloc_idx_i] <= alloc_done_o || alloc_escalate_i;
      end
      if (sent_o) begin
        sent_before_q[sent_idx_o] <= 1'b1;
      end
    end
  end

  assign take_retry = (retry_req != '0) && !(first_turn_q && (first_req != '0));
  assign send_set   = take_retry ? retry_req : first_req;
  assign above      = take_retry ? above_retry_q : above_first_q;
  assign pick_above = lowest_mshr(send_set & above);
  assign pick_any   = lowest_mshr(send_set);
  assign send_found = pick_any.found;
  assign send_pick  = pick_above.found ? pick_above.idx : pick_any.idx;

  // Keep one rotation for each kind, so that loads of one kind never restart the other's
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_retry_q <= '0;
      above_first_q <= '0;
    end else if (arb_send_o) begin
      for (int unsigned e = 0; e < NumMshrs; e++) begin
        if (take_retry) begin
          above_retry_q[e] <= (mshr_idx_t'(e) > send_pick);
        end else begin
          above_first_q[e] <= (mshr_idx_t'(e) > send_pick);
        end
      end
    end
  end

  always_comb begin
    pick_dest = ~self_mask | (slice_mask_t'(1) << home_i[send_pick]);
    if ((attempt_i[send_pick] == '0) && pred_valid_q[send_pick]) begin
      pick_dest = ((slice_mask_t'(1) << pred_holder_q[send_pick]) & ~self_mask)
          | (slice_mask_t'(1) << home_i[send_pick]);
    end
  end

  // Withdraw the loaded request once its entry has left the send phase. The entry may have
  // retired and been allocated again, and the old line's request must not leave for it.
  assign treq_held = treq_valid_q && sending_i[treq_idx_q];

  // A clean miss goes to the ring stop in its allocation cycle when the request register is
  // empty, and is loaded only if not taken. It goes only when no other entry waits, so it never
  // overtakes one. Any other allocation waits for the arbiter, to keep
  // the pipeline's full decision off the request register.
  assign treq_load_ok = (!treq_held || treq_ready_i) && mem_ready_i;
  assign fast_send_o = alloc_clean_i && mem_ready_i && !send_found && (!treq_held || treq_ready_i);
  assign direct = alloc_clean_i && !treq_held && mem_ready_i && !send_found;
  assign arb_send_o = !fast_send_o && treq_load_ok && send_found;
  assign arb_idx_o = send_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      treq_valid_q <= 1'b0;
      treq_idx_q <= '0;
      treq_q <= '0;
    end else begin
      if (fast_send_o) begin
        treq_valid_q <= !(direct && treq_ready_i);
        treq_idx_q <= alloc_idx_i;
        treq_q <= alloc_msg;
      end else if (arb_send_o) begin
        treq_valid_q <= 1'b1;
        treq_idx_q <= send_pick;
        treq_q.kind <= need_write_i[send_pick] ? REQ_GETX : REQ_GETS;
        treq_q.dest <= pick_dest;
        treq_q.line <= line_i[send_pick];
        treq_q.requester <= slice_id_i;
        treq_q.attempt <= attempt_i[send_pick];
        treq_q.sector <= sector_i[send_pick];
      end else if (treq_ready_i || !treq_held) begin
        treq_valid_q <= 1'b0;
      end
    end
  end

  assign treq_valid_o = treq_held || direct;
  assign treq_o = treq_held ? treq_q : alloc_msg;

  assign alloc_done_o = direct && treq_ready_i;
  assign sent_o = treq_held && treq_ready_i;
  assign sent_idx_o = treq_idx_q;

  // Checks
  `BHR_ASSERT(treq_stable, (treq_held && !treq_ready_i) |=> (treq_valid_q && $stable(treq_q)
                           && $stable(treq_idx_q)), clk_i, rst_ni)
  `BHR_COVER(first_turn_over_retries, arb_send_o && !take_retry && (retry_req != '0), clk_i, rst_ni)
  `BHR_ASSERT(treq_dest_not_empty, !treq_valid_o || (treq_o.dest != '0), clk_i, rst_ni)
  `BHR_ASSERT(clean_is_allocation, !alloc_clean_i || (alloc_valid_i && !alloc_escalate_i), clk_i,
              rst_ni)

endmodule
