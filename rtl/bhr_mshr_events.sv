// MSHR performance events

module bhr_mshr_events
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation, and a clean miss's request taken in its allocation cycle
    input mshr_mask_t alloc_i,
    input logic       alloc_sent_i,
    input logic       alloc_escalate_i,

    // Requests taken from the request register
    input logic      sent_i,
    input mshr_idx_t sent_idx_i,

    // Request on the ring stop port, and entries whose need is met
    input ring_req_msg_t treq_i,
    input mshr_mask_t    met_i,

    output mshr_events_t events_o
);

  mshr_mask_t sent_q;
  mshr_mask_t predicted_q;
  logic treq_first;
  logic treq_unicast;
  mshr_idx_t met_idx;

  // Fields other than the destination are not counted
  logic unused_fields;
  assign unused_fields = ^{treq_i.kind, treq_i.line, treq_i.requester, treq_i.attempt, treq_i.sector};

  // Count each transient request once, when the ring stop takes it. Only an MSHR's first
  // request is a first attempt, because a new attempt after a hold also starts at attempt 0.
  assign treq_first = alloc_sent_i || !sent_q[sent_idx_i];
  // A prediction names at most the holder and the home, a broadcast every other slice. The
  // count avoids reading slice_id_i, whose reach across the die sets the slice's worst input
  // path.
  assign treq_unicast = ($countones(treq_i.dest) < (NumSlices - 1));

  always_comb begin
    met_idx = '0;
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      if (met_i[e]) begin
        met_idx = met_idx | mshr_idx_t'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      predicted_q <= '0;
      events_o <= '0;
    end else begin
      for (int unsigned e = 0; e < NumMshrs; e++) begin
        if (alloc_i[e]) begin
          // A persistent request in place of the first attempt makes every later one a retry
          sent_q[e] <= alloc_sent_i || alloc_escalate_i;
          predicted_q[e] <= alloc_sent_i && treq_unicast;
        end else if (sent_i && (sent_idx_i == mshr_idx_t'(e))) begin
          sent_q[e] <= 1'b1;
          predicted_q[e] <= treq_first && treq_unicast;
        end
      end
      events_o.req_first <= (sent_i || alloc_sent_i) && treq_first;
      events_o.req_retry <= sent_i && !treq_first;
      events_o.pred_unicast <= (sent_i || alloc_sent_i) && treq_first && treq_unicast;
      events_o.pred_fallback <= sent_i && !treq_first && predicted_q[sent_idx_i];
      events_o.met <= (met_i != '0);
      events_o.met_idx <= met_idx;
    end
  end

endmodule
