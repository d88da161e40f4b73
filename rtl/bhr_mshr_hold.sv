// MSHR hold sequencer

`include "bhr_assert.svh"

module bhr_mshr_hold
  import bhr_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input slice_id_t slice_id_i,

    // Persistent table, for the winner of the held line
    // The marks play no part in choosing the winner
    // verilator lint_off UNUSEDSIGNAL
    input ptable_entry_t [NumSlices-1:0] pt_entries_i,
    // verilator lint_on UNUSEDSIGNAL

    // Entries waiting for a hold, entries yielding to a winner, and their state
    input mshr_mask_t req_i,
    input mshr_mask_t yield_i,
    input line_t line_i[NumMshrs],
    input way_t way_i[NumMshrs],
    input logic [TargetsPerMshr-1:0] unserved_i[NumMshrs],
    input logic [TargetsPerMshr-1:0] issued_i[NumMshrs],
    input mshr_mask_t error_i,
    input mshr_mask_t persistent_i,
    input mshr_mask_t retried_i,
    input mshr_mask_t need_write_i,
    input mshr_mask_t has_read_i,
    input mshr_mask_t has_all_i,

    // Same-cycle pipeline updates that can stop a retirement
    input logic tgt_valid_i,
    input mshr_idx_t tgt_idx_i,
    input logic need_write_valid_i,
    input mshr_idx_t need_write_idx_i,

    // Entry taken into the hold
    output logic pick_valid_o,
    output mshr_idx_t idx_o,

    // Target storage read
    output logic ram_re_o,
    output logic [TargetIdxW-1:0] ram_slot_o,
    input mshr_target_t ram_rdata_i,

    // Replays toward the pipeline
    output logic hold_valid_o,
    input logic hold_ready_i,
    output hold_op_t hold_o,
    output logic issue_valid_o,
    output logic [TargetIdxW-1:0] issue_slot_o,

    // Parked requests of the line
    output logic hpark_start_o,
    output mshr_idx_t hpark_idx_o,
    input logic hpark_done_i,

    // End of the hold and the decision that follows
    output logic end_valid_o,
    output logic pers_done_o,
    output logic decide_valid_o,
    output mshr_idx_t decide_idx_o,
    output logic [1:0] decision_o,
    output logic resume_valid_o
);

  localparam logic [1:0] DecideRetire = 2'd0;
  localparam logic [1:0] DecideRehold = 2'd1;
  localparam logic [1:0] DecideRestart = 2'd2;
  localparam logic [1:0] DecideYield = 2'd3;
  localparam int unsigned PassW = $clog2(HoldPasses + 1);

  // Cycles from taking an entry until the winner of its line is known
  localparam int unsigned WinnerLatency = 2;
  localparam int unsigned SettleW = $clog2(WinnerLatency + 1);

  typedef enum logic [2:0] {
    ENG_IDLE        = 3'd0,
    ENG_TARGETS     = 3'd1,
    ENG_TARGET_WAIT = 3'd2,
    ENG_PARK        = 3'd3,
    ENG_PARK_WAIT   = 3'd4,
    ENG_DRAIN       = 3'd5,
    ENG_WAIT        = 3'd6,
    ENG_CHECK       = 3'd7
  } eng_state_e;

  eng_state_e state_q;
  eng_state_e state_d;
  mshr_idx_t idx_q;
  line_t line_q;
  way_t way_q;
  logic error_q;
  logic persistent_q;
  logic [TargetsPerMshr-1:0] remaining_q;
  logic [TargetsPerMshr-1:0] remaining_d;
  logic [TargetsPerMshr-1:0] remaining;
  logic [TargetsPerMshr-1:0] sent_q;
  logic stayed;
  logic targets_left;
  logic out_valid_q;
  logic out_valid_d;
  logic [TargetIdxW-1:0] out_slot_q;
  logic [TargetIdxW-1:0] next_slot;
  logic advance;
  logic pers_done_q;
  logic [PassW-1:0] passes_q;
  logic take;
  logic deciding;
  eng_state_e take_state;
  logic in_flight;

  // Winner of the held line
  slice_mask_t self_mask;
  slice_mask_t pt_match_q;
  logic other_winner_q;
  logic [SettleW-1:0] settle_q;
  logic winner_known;

  // Round-robin pick among waiting entries, with lines that other slices wait for first: the
  // persistent request, then an entry that needed a retry or holds every token for a write. Such
  // an entry goes first only when the last pick was not one, and it leaves the rotation alone,
  // so that one holding again cannot starve the others.
  mshr_idx_t rr_q;
  logic prio_last_q;
  logic prio_first;
  mshr_idx_t pick;
  logic pick_found;
  mshr_idx_t prio_pick;
  logic prio_found;

  mshr_mask_t waiting;
  mshr_mask_t contended;

  assign waiting   = req_i | yield_i;
  assign contended = req_i & (retried_i | need_write_i);

  always_comb begin
    prio_pick  = '0;
    prio_found = 1'b0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (contended[i]) begin
        prio_pick  = mshr_idx_t'(i);
        prio_found = 1'b1;
      end
    end
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      if (req_i[i] && persistent_i[i]) begin
        prio_pick  = mshr_idx_t'(i);
        prio_found = 1'b1;
      end
    end
  end

  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      if (!pick_found && waiting[i] && (mshr_idx_t'(i) >= rr_q)) begin
        pick = mshr_idx_t'(i);
        pick_found = 1'b1;
      end
    end
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      if (!pick_found && waiting[i]) begin
        pick = mshr_idx_t'(i);
        pick_found = 1'b1;
      end
    end
    if (prio_first) begin
      pick = prio_pick;
    end
  end

  assign prio_first = prio_found && !prio_last_q;

  // A yielding entry is taken only to look at its winner again. The next entry is taken in the
  // cycle the last one is decided, so that back-to-back holds lose no cycle.
  assign deciding = (state_q == ENG_WAIT) && !in_flight && winner_known;
  assign take = ((state_q == ENG_IDLE) || deciding) && pick_found;
  assign pick_valid_o = take && req_i[pick];
  assign idx_o = take ? pick : idx_q;

  // Compare the held line against the table, then find the winner, in separate stages
  assign self_mask = slice_mask_t'(1) << slice_id_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pt_match_q <= '0;
      other_winner_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        pt_match_q[s] <= pt_entries_i[s].valid && (pt_entries_i[s].line == line_q);
      end
      other_winner_q <= ((pt_match_q & (self_mask - 1'b1)) != '0)
          || (((pt_match_q & self_mask) == '0) && (pt_match_q != '0));
    end
  end

  assign winner_known = (settle_q == '0);

  // Skip targets answered since the hold began, such as a first target served by the fill
  assign remaining = remaining_q & unserved_i[idx_q];
  assign advance = !out_valid_q || issue_valid_o;

  always_comb begin
    next_slot = '0;
    for (int i = TargetsPerMshr - 1; i >= 0; i--) begin
      if (remaining[i]) begin
        next_slot = TargetIdxW'(i);
      end
    end
  end

  // Stop replaying once a target stays, so the targets behind it stay too
  assign stayed = (sent_q & ~issued_i[idx_q] & unserved_i[idx_q]) != '0;

  // Offer a target only once the one ahead has its outcome. Otherwise the targets behind one
  // that stays are served first, and if the line then goes to a persistent winner, an older load
  // returns newer data than a younger one.
  assign in_flight = issued_i[idx_q] != '0;
  assign targets_left = (unserved_i[idx_q] != '0) || (tgt_valid_i && (tgt_idx_i == idx_q));

  // Start with the targets, or go straight to the parked requests when no target is left to
  // replay or outstanding
  always_comb begin
    take_state = req_i[pick] ? ENG_TARGETS : ENG_CHECK;
    if (req_i[pick] && (unserved_i[pick] == '0) && (issued_i[pick] == '0)
        && !(tgt_valid_i && (tgt_idx_i == pick))) begin
      take_state = ENG_PARK;
    end
  end

  // Step through targets, parked requests, the drain and the wait for outcomes
  always_comb begin
    state_d = state_q;
    remaining_d = remaining_q;
    out_valid_d = out_valid_q;
    ram_re_o = 1'b0;
    ram_slot_o = next_slot;
    hpark_start_o = 1'b0;
    end_valid_o = 1'b0;
    decide_valid_o = 1'b0;
    decision_o = DecideRetire;
    resume_valid_o = 1'b0;
    case (state_q)
      ENG_IDLE: begin
        if (pick_found) begin
          state_d = take_state;
          remaining_d = unserved_i[pick];
          out_valid_d = 1'b0;
        end
      end
      ENG_CHECK: begin
        if (winner_known) begin
          resume_valid_o = yield_i[idx_q] && !other_winner_q;
          state_d = ENG_IDLE;
        end
      end
      ENG_TARGETS: begin
        if (stayed) begin
          // Withdraw a target still waiting for its pass, so it stays with the older one
          out_valid_d = 1'b0;
          state_d = ENG_TARGET_WAIT;
        end else if (advance) begin
          if (remaining != '0) begin
            ram_re_o = 1'b1;
            out_valid_d = 1'b1;
            remaining_d = remaining & ~(TargetsPerMshr'(1) << next_slot);
          end else begin
            out_valid_d = 1'b0;
            state_d = ENG_TARGET_WAIT;
          end
        end
      end
      ENG_TARGET_WAIT: begin
        // Parked requests are younger than every target, so they wait while one is left
        if (issued_i[idx_q] == '0) begin
          state_d = targets_left ? ENG_DRAIN : ENG_PARK;
        end
      end
      ENG_PARK: begin
        hpark_start_o = 1'b1;
        state_d = hpark_done_i ? ENG_DRAIN : ENG_PARK_WAIT;
      end
      ENG_PARK_WAIT: begin
        if (hpark_done_i) begin
          state_d = ENG_DRAIN;
        end
      end
      ENG_DRAIN: begin
        if (hold_ready_i) begin
          end_valid_o = 1'b1;
          state_d = ENG_WAIT;
        end
      end
      ENG_WAIT: begin
        if (deciding) begin
          decide_valid_o = 1'b1;
          state_d = ENG_IDLE;
          decision_o = decide(idx_q);
          if (pick_found) begin
            state_d = take_state;
            remaining_d = unserved_i[pick];
            out_valid_d = 1'b0;
          end
        end
      end
      default: state_d = ENG_IDLE;
    endcase
  end

  // Retire once every target is served and the need is met, hold again while permission lasts
  // and no other slice is the persistent winner, else yield the line to the winner
  function automatic logic [1:0] decide(mshr_idx_t idx);
    logic all_served;
    logic need_write;
    logic permission;
    all_served = (unserved_i[idx] == '0) && !(tgt_valid_i && (tgt_idx_i == idx));
    need_write = need_write_i[idx] || (need_write_valid_i && (need_write_idx_i == idx));
    permission = need_write ? has_all_i[idx] : has_read_i[idx];
    if (error_i[idx]) begin
      return all_served ? DecideRetire : ((permission && other_winner_q) ? DecideYield :
          DecideRehold);
    end
    if (all_served && permission) begin
      return DecideRetire;
    end
    if (permission) begin
      return other_winner_q ? DecideYield : DecideRehold;
    end
    return DecideRestart;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ENG_IDLE;
      remaining_q <= '0;
      out_valid_q <= 1'b0;
      idx_q <= '0;
      rr_q <= '0;
      prio_last_q <= 1'b0;
      pers_done_q <= 1'b0;
      passes_q <= '0;
      sent_q <= '0;
      settle_q <= '0;
    end else begin
      state_q <= state_d;
      remaining_q <= remaining_d;
      out_valid_q <= out_valid_d;
      pers_done_q <= end_valid_o && persistent_q;
      if (take) begin
        settle_q <= SettleW'(WinnerLatency);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (take) begin
        sent_q <= '0;
      end else if (issue_valid_o) begin
        sent_q[issue_slot_o] <= 1'b1;
      end
      if (take) begin
        idx_q <= pick;
        prio_last_q <= prio_first;
        if (!prio_first) begin
          rr_q <= pick + 1'b1;
        end
        passes_q <= '0;
      end else if (hold_valid_o && hold_ready_i) begin
        passes_q <= passes_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      line_q <= line_i[pick];
      way_q <= way_i[pick];
      error_q <= error_i[pick];
      persistent_q <= persistent_i[pick];
    end
    if (ram_re_o) begin
      out_slot_q <= next_slot;
    end
  end

  // The target comes straight from the RAM, whose output holds while no read is made
  assign hold_valid_o = ((state_q == ENG_TARGETS) && out_valid_q && !stayed && !in_flight)
      || (state_q == ENG_DRAIN);
  always_comb begin
    hold_o = '0;
    hold_o.kind = (state_q == ENG_DRAIN) ? HOLD_DRAIN : HOLD_TARGET;
    hold_o.error = error_q;
    hold_o.idx = idx_q;
    hold_o.line = line_q;
    hold_o.way = way_q;
    if (state_q != ENG_DRAIN) begin
      hold_o.slot   = out_slot_q;
      hold_o.target = ram_rdata_i;
    end
  end

  assign issue_valid_o = (state_q == ENG_TARGETS) && out_valid_q && !stayed && !in_flight
      && hold_ready_i;
  assign issue_slot_o = out_slot_q;
  assign hpark_idx_o = idx_q;
  assign decide_idx_o = idx_q;
  assign pers_done_o = pers_done_q;

  // A replay holds until taken, unless an older target of the hold stayed
  `BHR_ASSERT(hold_stable, !$past(hold_valid_o && !hold_ready_i)
              || stayed || (hold_valid_o && $stable(hold_o)), clk_i, rst_ni)
  `BHR_ASSERT(hold_pass_bound, passes_q <= PassW'(HoldPasses - HoldParkedMax), clk_i, rst_ni)
  `BHR_ASSERT(park_done_expected,
              !hpark_done_i || (state_q == ENG_PARK) || (state_q == ENG_PARK_WAIT), clk_i, rst_ni)
  `BHR_ASSERT_ONEHOT0(one_target_in_flight, issued_i[idx_q], clk_i, rst_ni)
  `BHR_ASSERT_ONEHOT0(one_persistent_waiting, req_i & persistent_i, clk_i, rst_ni)
  `BHR_COVER(hold_restart, decide_valid_o && (decision_o == DecideRestart), clk_i, rst_ni)
  `BHR_COVER(hold_again, decide_valid_o && (decision_o == DecideRehold), clk_i, rst_ni)
  `BHR_COVER(hold_yield, decide_valid_o && (decision_o == DecideYield), clk_i, rst_ni)
  `BHR_COVER(yield_resume, resume_valid_o, clk_i, rst_ni)

endmodule
