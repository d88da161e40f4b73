// Replay queue for parked requests

`include "bhr_assert.svh"

module bhr_fe_park
  import bhr_pkg::*;
#(
    localparam int unsigned SlotCntW = $clog2(ParkEntries + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // New parked request at P2
    input logic        park_valid_i,
    input fe_req_t     park_i,
    input park_cause_e park_cause_i,
    input mshr_idx_t   park_mshr_i,
    input logic        park_error_i,

    // Replays toward the pipeline
    output logic                       preplay_valid_o,
    input  logic                       preplay_ready_i,
    output fe_req_t                    preplay_o,
    output logic        [ParkIdxW-1:0] preplay_slot_o,
    output logic                       preplay_hold_o,
    output park_cause_e                preplay_cause_o,
    output logic                       preplay_error_o,

    // Outcome of a replay at P2
    input logic                       presult_valid_i,
    input logic        [ParkIdxW-1:0] presult_slot_i,
    input logic                       presult_served_i,
    input park_cause_e                presult_cause_i,
    input mshr_idx_t                  presult_mshr_i,

    // Wake events
    input  logic      retire_valid_i,
    input  mshr_idx_t retire_idx_i,
    input  logic      hpark_start_i,
    input  mshr_idx_t hpark_idx_i,
    output logic      hpark_done_o,
    input  logic      wcb_event_i,

    // Memory read error reaching an MSHR
    input logic      memerr_valid_i,
    input mshr_idx_t memerr_idx_i,

    // Parked-line lookup, line at P0, result at P2. A replay finds only the older requests of its
    // line, a new request every one.
    input  logic  pklkp_valid_i,
    input  line_t pklkp_line_i,
    output logic  pklkp_hit_o,

    // Occupancy for the admission check
    input  line_t                qry_line_i,
    output logic  [SlotCntW-1:0] qry_count_o,
    output logic  [SlotCntW-1:0] free_count_o
);

  typedef logic [ParkEntries-1:0] slot_mask_t;
  typedef logic [ParkIdxW-1:0] slot_t;

  typedef enum logic [1:0] {
    SLOT_WAIT,
    SLOT_READY,
    SLOT_ISSUED
  } slot_state_e;

  // Slot state; the request itself sits in the RAM
  slot_mask_t valid_q;
  slot_mask_t hold_q;
  slot_mask_t error_q;
  slot_state_e state_q[ParkEntries];
  park_cause_e cause_q[ParkEntries];
  mshr_idx_t mshr_q[ParkEntries];
  line_t line_q[ParkEntries];
  // older_q[i][j]: slot i was parked before slot j; same_q[i][j]: both hold the same line
  slot_mask_t older_q[ParkEntries];
  slot_mask_t same_q[ParkEntries];
  slot_mask_t older_than[ParkEntries];

  logic hold_active_q;
  logic hpark_done_q;
  logic out_valid_q;
  slot_t out_slot_q;
  logic out_hold_q;
  park_cause_e out_cause_q;
  logic out_error_q;

  // Push
  slot_mask_t free_mask;
  slot_t push_slot;
  line_t push_line;
  slot_mask_t push_same;
  logic push_wake;
  logic push_error;

  // Replay outcome
  slot_mask_t result_hit;
  slot_mask_t served_mask;
  logic result_wake;
  logic result_repoint;
  logic result_cancel;
  logic result_error;

  // Hold round
  slot_mask_t hold_cand;
  slot_mask_t hold_group;

  // Issue
  slot_mask_t blocked;
  slot_mask_t ready_hold;
  slot_mask_t ready_plain;
  slot_mask_t pick_from;
  slot_mask_t pick;
  slot_t pick_slot;
  logic issue;

  // Lookups
  logic pk_valid_q;
  line_t pk_line_q;
  logic pk_hit_q;
  logic pk_hit_d;
  logic pk_replay_q;
  slot_t pk_slot_q;
  slot_mask_t pk_older;
  line_t pk_line_p2_q;
  line_t pk_line_p3_q;

  // Read error on a line
  slot_mask_t line_error;
  logic push_line_error;

  function automatic logic wakes(park_cause_e cause, mshr_idx_t mshr, logic retire_valid,
                                 mshr_idx_t retire_idx, logic wcb_event);
    case (cause)
      PARK_ON_MSHR: return retire_valid && (retire_idx == mshr);
      PARK_ANY_MSHR: return retire_valid;
      PARK_ON_WCB: return wcb_event;
      default: return 1'b1;
    endcase
  endfunction

  // Compare every slot's line against the three lookups
  slot_mask_t push_match;
  slot_mask_t pk_match;
  slot_mask_t qry_match;

  always_comb begin
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      push_match[i] = valid_q[i] && (line_q[i] == push_line);
      pk_match[i]   = valid_q[i] && (line_q[i] == pk_line_q);
      qry_match[i]  = valid_q[i] && (line_q[i] == qry_line_i);
    end
  end

  function automatic logic [SlotCntW-1:0] count_ones(slot_mask_t mask);
    logic [SlotCntW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      count = count + SlotCntW'(mask[i]);
    end
    return count;
  endfunction

  // Pick a free slot and find the slots of the same line
  always_comb begin
    free_mask = ~valid_q;
    push_slot = '0;
    for (int i = int'(ParkEntries) - 1; i >= 0; i--) begin
      if (free_mask[i]) begin
        push_slot = slot_t'(i);
      end
    end
  end

  assign push_line = addr_line(park_i.req.addr);
  assign push_same = push_match & ~served_mask;
  assign push_wake = wakes(park_cause_i, park_mshr_i, retire_valid_i, retire_idx_i, wcb_event_i);

  // Mark requests that wait on an MSHR whose memory read failed
  function automatic logic error_hits(park_cause_e cause, mshr_idx_t mshr, logic memerr_valid,
                                      mshr_idx_t memerr_idx);
    return memerr_valid && (cause == PARK_ON_MSHR) && (mshr == memerr_idx);
  endfunction

  // Mark every request parked on the line of a failed read, whatever it waits for, because a
  // request parked on the buffer or on a free MSHR names no MSHR and may replay after the
  // failing one has retired
  always_comb begin
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      line_error[i] = memerr_valid_i && valid_q[i] && (line_q[i] == pk_line_p3_q);
    end
  end

  assign push_line_error = memerr_valid_i && (push_line == pk_line_p3_q);

  assign push_error = park_error_i || push_line_error || error_hits(
      park_cause_i, park_mshr_i, memerr_valid_i, memerr_idx_i
  );

  // Replay outcome: a request served into an MSHR, or left waiting on one, takes the other
  // waiting requests of its line to that MSHR. A request served without one wakes them, because
  // the requests that parked behind it may have no other event to wait for.
  always_comb begin
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      result_hit[i] = presult_valid_i && (presult_slot_i == slot_t'(i));
    end
  end

  assign served_mask = (presult_valid_i && presult_served_i) ? result_hit : '0;
  assign result_wake = wakes(
      presult_cause_i, presult_mshr_i, retire_valid_i, retire_idx_i, wcb_event_i
  );
  assign result_repoint = presult_valid_i && (presult_cause_i == PARK_ON_MSHR);
  assign result_cancel = presult_valid_i && !presult_served_i && hold_q[presult_slot_i];
  assign result_error = park_error_i || error_hits(
      presult_cause_i, presult_mshr_i, memerr_valid_i, memerr_idx_i
  );

  // Age order seen from each slot
  always_comb begin
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      for (int unsigned j = 0; j < ParkEntries; j++) begin
        older_than[i][j] = older_q[j][i];
      end
    end
  end

  // Hold round: up to HoldParkedMax of the oldest requests of the line waiting on this MSHR,
  // and none that a request of the line outside the round would have to overtake
  always_comb begin
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      hold_cand[i] = valid_q[i] && (state_q[i] == SLOT_WAIT) && (cause_q[i] == PARK_ON_MSHR) &&
          (mshr_q[i] == hpark_idx_i);
    end
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      slot_mask_t ahead;
      ahead = same_q[i] & older_than[i] & valid_q;
      hold_group[i] = hpark_start_i && hold_cand[i] &&
          (count_ones(ahead) < SlotCntW'(HoldParkedMax)) && ((ahead & ~hold_cand) == '0);
    end
  end

  // Slot updates
  for (genvar i = 0; i < ParkEntries; i++) begin : g_slot
    logic push_here;
    logic issue_here;
    logic repoint_here;
    logic line_wake_here;
    assign push_here = park_valid_i && (push_slot == slot_t'(i));
    assign issue_here = issue && pick[i];
    assign repoint_here = result_repoint && !result_hit[i] && valid_q[i] && !hold_q[i] &&
        same_q[presult_slot_i][i] && (state_q[i] != SLOT_ISSUED);
    assign line_wake_here = presult_valid_i && presult_served_i && !result_repoint &&
        !result_hit[i] && valid_q[i] && !hold_q[i] && same_q[presult_slot_i][i] &&
        (state_q[i] == SLOT_WAIT);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
        hold_q[i]  <= 1'b0;
        state_q[i] <= SLOT_WAIT;
        cause_q[i] <= PARK_ON_MSHR;
        mshr_q[i]  <= '0;
        line_q[i]  <= '0;
        older_q[i] <= '0;
        same_q[i]  <= '0;
      end else begin
        if (push_here) begin
          valid_q[i] <= 1'b1;
          hold_q[i]  <= 1'b0;
          state_q[i] <= push_wake ? SLOT_READY : SLOT_WAIT;
          cause_q[i] <= park_cause_i;
          mshr_q[i]  <= park_mshr_i;
          line_q[i]  <= push_line;
          older_q[i] <= '0;
          same_q[i]  <= push_same;
        end else if (result_hit[i]) begin
          hold_q[i] <= 1'b0;
          if (presult_served_i) begin
            valid_q[i] <= 1'b0;
          end else begin
            state_q[i] <= result_wake ? SLOT_READY : SLOT_WAIT;
            cause_q[i] <= presult_cause_i;
            mshr_q[i]  <= presult_mshr_i;
          end
        end else if (issue_here) begin
          state_q[i] <= SLOT_ISSUED;
        end else if (repoint_here) begin
          // The MSHR may retire in this very cycle
          state_q[i] <= wakes(
              PARK_ON_MSHR, presult_mshr_i, retire_valid_i, retire_idx_i, wcb_event_i
          ) ? SLOT_READY : SLOT_WAIT;
          cause_q[i] <= PARK_ON_MSHR;
          mshr_q[i] <= presult_mshr_i;
        end else if (line_wake_here) begin
          state_q[i] <= SLOT_READY;
        end else if (hold_group[i]) begin
          hold_q[i]  <= 1'b1;
          state_q[i] <= SLOT_READY;
        end else if (result_cancel && hold_q[i] && (state_q[i] == SLOT_READY) &&
                     same_q[presult_slot_i][i]) begin
          // A request of the round stayed parked, so the younger ones of its line wait again
          hold_q[i]  <= 1'b0;
          state_q[i] <= SLOT_WAIT;
        end else if ((state_q[i] == SLOT_WAIT) && valid_q[i] && wakes(
                cause_q[i], mshr_q[i], retire_valid_i, retire_idx_i, wcb_event_i
            )) begin
          state_q[i] <= SLOT_READY;
        end

        // Age and line relations with a new slot
        if (park_valid_i && !push_here) begin
          older_q[i][push_slot] <= 1'b1;
          same_q[i][push_slot]  <= push_same[i];
        end
      end
    end

    // Keep the read error with the request until it is answered. Only a waiting slot can still
    // name a live MSHR, because a ready or issued slot may name one that has retired and been
    // reused for another line.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        error_q[i] <= 1'b0;
      end else if (push_here) begin
        error_q[i] <= push_error;
      end else if (result_hit[i]) begin
        error_q[i] <= !presult_served_i && (error_q[i] || result_error || line_error[i]);
      end else if (valid_q[i] && (state_q[i] == SLOT_WAIT) && error_hits(
              cause_q[i], mshr_q[i], memerr_valid_i, memerr_idx_i
          )) begin
        error_q[i] <= 1'b1;
      end else if (line_error[i]) begin
        error_q[i] <= 1'b1;
      end
    end
  end

  // Issue the oldest ready request that no older request of its line holds back; the hold
  // round goes first and in age order
  always_comb begin
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      blocked[i] = ((same_q[i] & older_than[i] & valid_q) != '0);
      ready_hold[i] = valid_q[i] && hold_q[i] && (state_q[i] == SLOT_READY);
      ready_plain[i] = valid_q[i] && !hold_q[i] && (state_q[i] == SLOT_READY) && !blocked[i];
    end
    pick_from = (ready_hold != '0) ? ready_hold : ready_plain;
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      pick[i] = pick_from[i] && ((pick_from & older_than[i]) == '0);
    end
    pick_slot = '0;
    for (int unsigned i = 0; i < ParkEntries; i++) begin
      if (pick[i]) begin
        pick_slot = slot_t'(i);
      end
    end
  end

  assign issue = (pick_from != '0) && (!out_valid_q || preplay_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_slot_q  <= '0;
      out_hold_q  <= 1'b0;
      out_cause_q <= PARK_ON_MSHR;
      out_error_q <= 1'b0;
    end else if (issue) begin
      out_valid_q <= 1'b1;
      out_slot_q  <= pick_slot;
      out_hold_q  <= ready_hold[pick_slot];
      out_cause_q <= cause_q[pick_slot];
      out_error_q <= error_q[pick_slot];
    end else if (preplay_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  bhr_ram_1r1w #(
      .Depth(ParkEntries),
      .Width($bits(fe_req_t))
  ) u_requests (
      .clk_i  (clk_i),
      .re_i   (issue),
      .raddr_i(pick_slot),
      .rdata_o(preplay_o),
      .we_i   (park_valid_i),
      .waddr_i(push_slot),
      .wdata_i(park_i)
  );

  assign preplay_valid_o = out_valid_q;
  assign preplay_slot_o  = out_slot_q;
  assign preplay_hold_o  = out_hold_q;
  assign preplay_cause_o = out_cause_q;
  assign preplay_error_o = out_error_q;

  // Hold round completes when every request of the round has come back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_active_q <= 1'b0;
      hpark_done_q  <= 1'b0;
    end else begin
      hpark_done_q <= 1'b0;
      if (hpark_start_i) begin
        hold_active_q <= (hold_group != '0);
        hpark_done_q  <= (hold_group == '0);
      end else if (hold_active_q && (hold_q == '0)) begin
        hold_active_q <= 1'b0;
        hpark_done_q  <= 1'b1;
      end
    end
  end

  assign hpark_done_o = hpark_done_q;

  // Parked-line lookup: compare at P1 against the slots left after this cycle's P2 updates. A
  // replay must stay while an older request of its line is still parked, including one that
  // stayed after this replay was issued, so it looks at its own slot's elders instead of the line.
  assign pk_older = same_q[pk_slot_q] & older_than[pk_slot_q] & valid_q & ~served_mask;
  assign pk_hit_d = pk_replay_q ? (pk_older != '0) :
      (((pk_match & ~served_mask) != '0) || (park_valid_i && (push_line == pk_line_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_valid_q  <= 1'b0;
      pk_line_q   <= '0;
      pk_replay_q <= 1'b0;
      pk_slot_q   <= '0;
      pk_hit_q    <= 1'b0;
    end else begin
      pk_valid_q  <= pklkp_valid_i;
      pk_replay_q <= preplay_valid_o && preplay_ready_i;
      if (pklkp_valid_i) begin
        pk_line_q <= pklkp_line_i;
      end
      if (preplay_valid_o && preplay_ready_i) begin
        pk_slot_q <= out_slot_q;
      end
      pk_hit_q <= pk_valid_q && pk_hit_d;
    end
  end

  // Carry the looked-up line on to P3, where a read error reports its MSHR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_line_p2_q <= '0;
      pk_line_p3_q <= '0;
    end else begin
      pk_line_p2_q <= pk_line_q;
      pk_line_p3_q <= pk_line_p2_q;
    end
  end

  assign pklkp_hit_o  = pk_hit_q;

  // Occupancy
  assign qry_count_o  = count_ones(qry_match);
  assign free_count_o = count_ones(free_mask);

  `BHR_ASSERT(park_no_overflow, !park_valid_i || (free_mask != '0), clk_i, rst_ni)
  `BHR_ASSERT(
      park_result_issued,
      !presult_valid_i || (valid_q[presult_slot_i] && (state_q[presult_slot_i] == SLOT_ISSUED)),
      clk_i, rst_ni)
  `BHR_ASSERT(park_error_only_valid, (error_q & ~valid_q) == '0, clk_i, rst_ni)
  `BHR_ASSERT(park_one_hold_round, !(hpark_start_i && hold_active_q), clk_i, rst_ni)
  `BHR_ASSERT(
      park_replay_looked_up,
      !(preplay_valid_o && preplay_ready_i) || (pklkp_valid_i && (pklkp_line_i == line_q[out_slot_q])),
      clk_i, rst_ni)
  `BHR_ASSERT(park_replay_slot_issued,
              !pk_replay_q || (valid_q[pk_slot_q] && (state_q[pk_slot_q] == SLOT_ISSUED)), clk_i,
              rst_ni)
  `BHR_ASSERT_ONEHOT0(park_pick_onehot, pick, clk_i, rst_ni)
  `BHR_ASSERT_HANDSHAKE(park_replay_handshake, preplay_valid_o, preplay_ready_i, {
                        preplay_o, preplay_slot_o, preplay_hold_o, preplay_cause_o, preplay_error_o
                        }, clk_i, rst_ni)
  `BHR_ASSERT_KNOWN(park_ctrl_known, {park_valid_i, presult_valid_i, retire_valid_i, hpark_start_i,
                                      pklkp_valid_i, preplay_ready_i}, clk_i, rst_ni)

endmodule
