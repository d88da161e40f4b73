// MSHR entry control and timer

`include "bhr_assert.svh"

module bhr_mshr_entry
  import bhr_pkg::*;
#(
    parameter int unsigned TimeW = TimeoutW + 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [TimeW-1:0] now_i,

    // Allocation
    input logic  alloc_i,
    input need_e alloc_need_i,
    input logic  alloc_escalate_i,
    input logic  alloc_target_i,
    input logic  alloc_sent_i,
    input logic  alloc_done_i,

    // Pipeline updates for this entry
    input logic tgt_i,
    input logic need_write_i,
    input logic state_i,
    input logic state_read_i,
    input logic state_all_i,
    input logic memwait_i,
    input logic memdone_i,
    input logic memerr_i,

    // Transient requests and the timer
    input logic send_pick_i,
    input logic send_done_i,
    input logic [TimeW-1:0] send_deadline_i,
    input logic [TimeW-1:0] remaining_i,
    input logic [TimeW-1:0] resume_memdone_i,
    input logic [TimeW-1:0] resume_state_i,
    input logic [BackoffW-1:0] backoff_i,

    // Persistent slot
    input logic esc_push_i,
    input logic grant_i,

    // Hold
    input logic hold_pick_i,
    input logic hold_issue_i,
    input logic [TargetIdxW-1:0] hold_issue_slot_i,
    input logic hold_done_i,
    input logic [TargetIdxW-1:0] hold_done_slot_i,
    input logic hold_done_served_i,
    input logic hold_end_i,
    input logic decide_i,
    input logic [1:0] decision_i,
    input logic resume_i,

    // State for the file
    output logic free_o,
    output logic free_soon_o,
    output logic live_o,
    output logic retiring_o,
    output logic in_hold_o,
    output logic send_req_o,
    output logic sending_o,
    output logic esc_req_o,
    output logic esc_wait_o,
    output logic hold_req_o,
    output logic yield_o,
    output need_e need_o,
    output attempt_t attempt_o,
    output logic persistent_o,
    output logic error_o,
    output logic has_read_o,
    output logic has_all_o,
    output logic [TargetIdxW:0] count_o,
    output logic [TargetsPerMshr-1:0] unserved_o,
    output logic [TargetsPerMshr-1:0] issued_o,
    output logic [TimeW-1:0] deadline_o,
    output logic met_o
);

  // Decisions at the end of a hold, anything else starts a new attempt
  localparam logic [1:0] DecideRetire = 2'd0;
  localparam logic [1:0] DecideRehold = 2'd1;
  localparam logic [1:0] DecideYield = 2'd3;

  // Cycles a retired entry stays out of the free list, so late reports of passes that saw it
  // before it retired find it idle
  localparam int unsigned CoolCycles = 3;
  localparam int unsigned CoolW = $clog2(CoolCycles + 1);

  typedef enum logic [3:0] {
    PH_IDLE    = 4'd0,
    PH_SEND    = 4'd1,
    PH_WAIT    = 4'd2,
    PH_BACKOFF = 4'd3,
    PH_ESC     = 4'd4,
    PH_PERS    = 4'd5,
    PH_HOLDQ   = 4'd6,
    PH_HOLD    = 4'd7,
    PH_POST    = 4'd8,
    PH_RETIRE  = 4'd9,
    PH_COOL    = 4'd10,
    PH_YIELD   = 4'd11
  } phase_e;

  phase_e phase_q;
  phase_e phase_d;
  attempt_t attempt_q;
  attempt_t attempt_d;
  need_e need_q;
  need_e need_d;
  logic persistent_q;
  logic persistent_d;
  logic error_q;
  logic error_d;
  logic in_treq_q;
  logic in_treq_d;
  logic ticketed_q;
  logic ticketed_d;
  logic armed_q;
  logic armed_d;
  logic memwait_q;
  logic memwait_d;
  logic expire_q;
  logic hit_now;
  logic [TimeW-1:0] deadline_q;
  logic [TimeW-1:0] deadline_d;
  logic [BackoffW-1:0] backoff_q;
  logic [BackoffW-1:0] backoff_d;
  logic has_read_q;
  logic has_read_d;
  logic has_all_q;
  logic has_all_d;
  logic [TargetIdxW:0] count_q;
  logic [TargetIdxW:0] count_d;
  logic [TargetsPerMshr-1:0] served_q;
  logic [TargetsPerMshr-1:0] served_d;
  logic [TargetsPerMshr-1:0] issued_q;
  logic [TargetsPerMshr-1:0] issued_d;
  logic [CoolW-1:0] cool_q;
  logic [CoolW-1:0] cool_d;
  logic [TargetsPerMshr-1:0] slot_valid;
  logic active;
  logic need_all;
  logic satisfied;
  logic permission;

  // Compare the deadline against the time base and act on it a cycle later
  assign hit_now = armed_q && (deadline_q == now_i) && (phase_q == PH_WAIT);

  assign active = (phase_q == PH_SEND) || (phase_q == PH_WAIT) || (phase_q == PH_BACKOFF)
      || (phase_q == PH_ESC) || (phase_q == PH_PERS);
  assign need_all = (need_q == NEED_WRITE) || need_write_i || persistent_q || grant_i;
  // Check the update of this cycle and the state already held, since a new attempt or a raised
  // need can find the line's permission already there
  assign satisfied = (state_i && (need_all ? state_all_i : state_read_i))
      || (!state_i && (need_all ? has_all_q : has_read_q));

  assign permission = (need_q == NEED_WRITE) ? has_all_q : has_read_q;

  // Need met in this cycle, as the phase step below decides it
  assign met_o = !alloc_i && active && !memerr_i && satisfied;

  always_comb begin
    for (int unsigned slot = 0; slot < TargetsPerMshr; slot++) begin
      slot_valid[slot] = (slot < count_q);
    end
  end

  always_comb begin
    phase_d = phase_q;
    attempt_d = attempt_q;
    need_d = need_q;
    persistent_d = persistent_q;
    error_d = error_q;
    in_treq_d = in_treq_q;
    ticketed_d = ticketed_q;
    armed_d = armed_q;
    memwait_d = memwait_q;
    deadline_d = deadline_q;
    backoff_d = backoff_q;
    has_read_d = has_read_q;
    has_all_d = has_all_q;
    count_d = count_q;
    served_d = served_q;
    issued_d = issued_q;
    cool_d = cool_q;

    // A ticket holds the place in the escalation order while the entry waits for the slot
    if (esc_push_i) begin
      ticketed_d = 1'b1;
    end
    if (send_done_i) begin
      in_treq_d = 1'b0;
    end
    if (send_pick_i) begin
      in_treq_d = 1'b1;
    end

    if (alloc_i) begin
      // Start a new miss
      phase_d = alloc_escalate_i ? PH_ESC : PH_SEND;
      // A request taken by the ring stop in the allocation cycle starts the timer at once
      if (alloc_done_i) begin
        phase_d = PH_WAIT;
        deadline_d = send_deadline_i;
      end
      attempt_d = '0;
      need_d = alloc_need_i;
      persistent_d = 1'b0;
      error_d = 1'b0;
      in_treq_d = alloc_sent_i && !alloc_done_i;
      ticketed_d = 1'b0;
      armed_d = alloc_done_i;
      memwait_d = 1'b0;
      has_read_d = 1'b0;
      has_all_d = 1'b0;
      count_d = alloc_target_i ? (TargetIdxW + 1)'(1) : '0;
      served_d = '0;
      issued_d = '0;
    end else if (phase_q != PH_IDLE && phase_q != PH_COOL) begin
      // Record targets, need and line state
      if (tgt_i) begin
        count_d = count_q + 1'b1;
      end
      if (need_write_i) begin
        need_d = NEED_WRITE;
      end
      if (state_i) begin
        has_read_d = state_read_i;
        has_all_d  = state_all_i;
      end
      if (hold_issue_i) begin
        issued_d[hold_issue_slot_i] = 1'b1;
      end
      if (hold_done_i) begin
        issued_d[hold_done_slot_i] = 1'b0;
        if (hold_done_served_i) begin
          served_d[hold_done_slot_i] = 1'b1;
        end
      end
      if (grant_i) begin
        persistent_d = 1'b1;
      end

      // Step the phase
      if (active && memerr_i) begin
        phase_d   = PH_HOLDQ;
        error_d   = 1'b1;
        armed_d   = 1'b0;
        memwait_d = 1'b0;
      end else if (active && satisfied) begin
        phase_d   = PH_HOLDQ;
        armed_d   = 1'b0;
        memwait_d = 1'b0;
      end else begin
        case (phase_q)
          PH_SEND: begin
            if (send_done_i && in_treq_q) begin
              phase_d = PH_WAIT;
              armed_d = 1'b1;
              memwait_d = 1'b0;
              deadline_d = send_deadline_i;
            end
          end
          PH_WAIT: begin
            if (expire_q && armed_q) begin
              armed_d = 1'b0;
              if (attempt_q == attempt_t'(MaxRetries)) begin
                phase_d = PH_ESC;
              end else begin
                phase_d   = PH_BACKOFF;
                backoff_d = backoff_i;
              end
            end else if (memwait_i && armed_q && !hit_now && (attempt_q == '0)
                         && !persistent_q) begin
              // Hold the timer, keeping the time left
              armed_d = 1'b0;
              memwait_d = 1'b1;
              deadline_d = remaining_i;
            end else if (memwait_q && (memdone_i || state_i)) begin
              armed_d = 1'b1;
              memwait_d = 1'b0;
              deadline_d = memdone_i ? resume_memdone_i : resume_state_i;
            end
          end
          PH_BACKOFF: begin
            if (backoff_q == '0) begin
              phase_d   = PH_SEND;
              attempt_d = attempt_q + 1'b1;
            end else begin
              backoff_d = backoff_q - 1'b1;
            end
          end
          PH_ESC: begin
            if (grant_i) begin
              phase_d = PH_PERS;
            end
          end
          PH_HOLDQ: begin
            if (hold_pick_i) begin
              phase_d = PH_HOLD;
            end
          end
          PH_HOLD: begin
            if (hold_end_i) begin
              phase_d = PH_POST;
              persistent_d = 1'b0;
            end
          end
          PH_POST: begin
            if (decide_i) begin
              if (decision_i == DecideRetire) begin
                phase_d = PH_RETIRE;
              end else if (decision_i == DecideRehold) begin
                phase_d = PH_HOLDQ;
              end else if (decision_i == DecideYield) begin
                phase_d = PH_YIELD;
              end else begin
                phase_d   = PH_SEND;
                attempt_d = '0;
              end
            end
          end
          PH_YIELD: begin
            // Wait for the persistent forward to take the line, or for the winner to leave
            if (!permission && !error_q) begin
              phase_d   = PH_SEND;
              attempt_d = '0;
            end else if (!permission || resume_i) begin
              phase_d = PH_HOLDQ;
            end
          end
          PH_RETIRE: begin
            phase_d = PH_COOL;
            cool_d  = CoolW'(CoolCycles - 1);
          end
          default: ;
        endcase
      end
    end else if (phase_q == PH_COOL) begin
      if (cool_q == '0) begin
        phase_d = PH_IDLE;
      end else begin
        cool_d = cool_q - 1'b1;
      end
    end

    // Give up a loaded request when the send phase ends without it, so that it never leaves for
    // a later attempt or a later owner of this entry
    if (phase_d != PH_SEND) begin
      in_treq_d = 1'b0;
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      attempt_q <= '0;
      need_q <= NEED_READ;
      persistent_q <= 1'b0;
      error_q <= 1'b0;
      in_treq_q <= 1'b0;
      ticketed_q <= 1'b0;
      armed_q <= 1'b0;
      memwait_q <= 1'b0;
      expire_q <= 1'b0;
      deadline_q <= '0;
      backoff_q <= '0;
      has_read_q <= 1'b0;
      has_all_q <= 1'b0;
      count_q <= '0;
      served_q <= '0;
      issued_q <= '0;
      cool_q <= '0;
    end else begin
      phase_q <= phase_d;
      attempt_q <= attempt_d;
      need_q <= need_d;
      persistent_q <= persistent_d;
      error_q <= error_d;
      in_treq_q <= in_treq_d;
      ticketed_q <= ticketed_d && (phase_d == PH_ESC);
      armed_q <= armed_d;
      memwait_q <= memwait_d;
      expire_q <= hit_now;
      deadline_q <= deadline_d;
      backoff_q <= backoff_d;
      has_read_q <= has_read_d;
      has_all_q <= has_all_d;
      count_q <= count_d;
      served_q <= served_d;
      issued_q <= issued_d;
      cool_q <= cool_d;
    end
  end

  assign free_o = (phase_q == PH_IDLE);
  // Leave the allocation out of the next free state, so the file's free search never waits for it
  assign free_soon_o = (phase_q == PH_IDLE) || ((phase_q == PH_COOL) && (cool_q == '0));
  assign live_o = (phase_q != PH_IDLE) && (phase_q != PH_COOL);
  assign retiring_o = (phase_q == PH_RETIRE);
  assign in_hold_o = (phase_q == PH_HOLDQ) || (phase_q == PH_HOLD);
  assign send_req_o = (phase_q == PH_SEND) && !in_treq_q;
  assign sending_o = (phase_q == PH_SEND) && in_treq_q;
  assign esc_req_o = (phase_q == PH_ESC) && !ticketed_q;
  assign esc_wait_o = (phase_q == PH_ESC) && ticketed_q;
  assign hold_req_o = (phase_q == PH_HOLDQ);
  assign yield_o = (phase_q == PH_YIELD);
  assign need_o = need_q;
  assign attempt_o = attempt_q;
  assign persistent_o = persistent_q;
  assign error_o = error_q;
  assign has_read_o = has_read_q;
  assign has_all_o = has_all_q;
  assign count_o = count_q;
  assign unserved_o = slot_valid & ~served_q;
  assign issued_o = issued_q;
  assign deadline_o = deadline_q;

  `BHR_ASSERT(alloc_when_idle, !alloc_i || (phase_q == PH_IDLE), clk_i, rst_ni)
  `BHR_ASSERT(alloc_done_sent, !(alloc_i && alloc_done_i) || (alloc_sent_i && !alloc_escalate_i),
              clk_i, rst_ni)
  `BHR_ASSERT(targets_bounded, !(tgt_i && live_o) || (count_q < (TargetIdxW + 1)'(TargetsPerMshr)),
              clk_i, rst_ni)
  `BHR_ASSERT(count_in_range, count_q <= (TargetIdxW + 1)'(TargetsPerMshr), clk_i, rst_ni)
  `BHR_ASSERT(hold_pick_queued, !hold_pick_i || (phase_q == PH_HOLDQ), clk_i, rst_ni)
  `BHR_ASSERT(hold_end_in_hold, !hold_end_i || (phase_q == PH_HOLD), clk_i, rst_ni)
  `BHR_ASSERT(decide_after_hold, !decide_i || ((phase_q == PH_POST) && (issued_q == '0)), clk_i,
              rst_ni)
  `BHR_ASSERT(resume_when_yielding, !resume_i || (phase_q == PH_YIELD), clk_i, rst_ni)
  `BHR_ASSERT(grant_when_escalated, !grant_i || (phase_q == PH_ESC), clk_i, rst_ni)
  `BHR_ASSERT(retire_with_nothing_issued, !(phase_q == PH_RETIRE) || (issued_q == '0), clk_i,
              rst_ni)
  `BHR_ASSERT(loaded_only_while_sending, !in_treq_q || (phase_q == PH_SEND), clk_i, rst_ni)
  `BHR_ASSERT(timer_only_while_waiting, !armed_q || (phase_q == PH_WAIT), clk_i, rst_ni)
  `BHR_ASSERT(memwait_first_attempt_only, !memwait_q || ((attempt_q == '0) && !persistent_q),
              clk_i, rst_ni)

endmodule
