// MSHR file

`include "bhr_assert.svh"

module bhr_mshr_file
  import bhr_pkg::*;
(
    input logic      clk_i,
    // The assertions' disable iff reads the asynchronous reset as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input slice_id_t slice_id_i,
    input logic      mem_ready_i,
    // The file reads the timeout, backoff mask and nothing else of the configuration
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t      cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Persistent table, for the winner of a line before another hold
    input ptable_entry_t [NumSlices-1:0] pt_entries_i,

    // Lookup, line and set at P0, result at P2
    input  logic         lkp_valid_i,
    input  line_t        lkp_line_i,
    input  set_t         lkp_set_i,
    output mshr_view_t   lkp_view_o,
    output way_mask_t    lkp_busy_ways_o,
    output logic         lkp_first_valid_o,
    output mshr_target_t lkp_first_o,

    // Allocation at P2
    output logic         free_avail_o,
    output mshr_idx_t    free_idx_o,
    input  logic         alloc_valid_i,
    input  logic         alloc_clean_i,
    input  line_t        alloc_line_i,
    input  set_t         alloc_set_i,
    input  way_t         alloc_way_i,
    input  need_e        alloc_need_i,
    input  logic         alloc_escalate_i,
    input  logic         alloc_target_valid_i,
    input  mshr_target_t alloc_target_i,

    // Target merge and need raise at P2
    input logic         tgt_valid_i,
    input mshr_idx_t    tgt_idx_i,
    input mshr_target_t tgt_i,
    input logic         need_write_valid_i,
    input mshr_idx_t    need_write_idx_i,

    // Line state after each tag write of an MSHR's way, at P3
    input logic       state_valid_i,
    input mshr_idx_t  state_idx_i,
    // Only the token count and the data-valid bit decide permission
    // verilator lint_off UNUSEDSIGNAL
    input tag_entry_t state_i,
    // verilator lint_on UNUSEDSIGNAL

    // Memory events from response passes
    input logic      memwait_valid_i,
    input mshr_idx_t memwait_idx_i,
    input logic      memdone_valid_i,
    input mshr_idx_t memdone_idx_i,
    input logic      memerr_valid_i,
    input mshr_idx_t memerr_idx_i,

    // Hold replays toward the pipeline
    output logic                       hold_valid_o,
    input  logic                       hold_ready_i,
    output hold_op_t                   hold_o,
    input  logic                       hold_done_valid_i,
    input  mshr_idx_t                  hold_done_idx_i,
    input  logic      [TargetIdxW-1:0] hold_done_slot_i,
    input  logic                       hold_done_served_i,

    // Parked requests replayed in a hold
    output logic      hpark_start_o,
    output mshr_idx_t hpark_idx_o,
    input  logic      hpark_done_i,

    // Retirement
    output logic      retire_valid_o,
    output mshr_idx_t retire_idx_o,
    output line_t     retire_line_o,

    // Transient requests toward the ring
    output logic          treq_valid_o,
    input  logic          treq_ready_i,
    output ring_req_msg_t treq_o,

    // Persistent slot
    output logic  pers_req_valid_o,
    output line_t pers_req_line_o,
    input  logic  pers_req_ready_i,
    output logic  pers_done_o,

    // Destination-set predictor
    output logic        pred_lkp_valid_o,
    output line_t       pred_lkp_line_o,
    input  logic        pred_hit_i,
    input  slice_mask_t pred_dest_i,

    // Status
    output logic [MshrIdxW:0] busy_count_o,

    // Performance events
    output mshr_events_t events_o
);

  // The time base wraps, and a deadline is never a whole wrap ahead
  localparam int unsigned TimeW = TimeoutW + 1;
  localparam int unsigned LfsrW = 32;
  localparam int unsigned TargetDepth = NumMshrs * TargetsPerMshr;
  localparam int unsigned TargetAddrW = $clog2(TargetDepth);
  localparam int unsigned TargetW = $bits(mshr_target_t);
  localparam logic [1:0] DecideRetire = 2'd0;
  localparam logic [1:0] DecideRestart = 2'd2;
  localparam logic [1:0] DecideYield = 2'd3;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [TargetAddrW-1:0] target_addr_t;

  // Time base and random source
  time_t now_q;
  logic [LfsrW-1:0] lfsr;

  // Entry state
  mshr_mask_t alloc_this;
  mshr_mask_t free;
  mshr_mask_t free_soon;
  mshr_mask_t live;
  mshr_mask_t retiring;
  mshr_mask_t in_hold;
  mshr_mask_t send_req;
  mshr_mask_t sending;
  mshr_mask_t esc_req;
  mshr_mask_t esc_wait;
  mshr_mask_t hold_req;
  mshr_mask_t yielding;
  mshr_mask_t need_write;
  mshr_mask_t persistent;
  mshr_mask_t error;
  mshr_mask_t has_read;
  mshr_mask_t has_all;
  mshr_mask_t retried;
  mshr_mask_t met;
  need_e need[NumMshrs];
  attempt_t attempt[NumMshrs];
  logic [TargetIdxW:0] count[NumMshrs];
  logic [TargetsPerMshr-1:0] unserved[NumMshrs];
  logic [TargetsPerMshr-1:0] issued[NumMshrs];
  time_t deadline[NumMshrs];

  // Entry fields written at allocation
  line_t line_q[NumMshrs];
  set_t set_q[NumMshrs];
  way_t way_q[NumMshrs];
  slice_id_t home_q[NumMshrs];
  logic sector_q[NumMshrs];

  // Free list
  mshr_mask_t free_taken;
  mshr_pick_t free_kept_pick;
  mshr_pick_t free_taken_pick;
  logic free_avail_q;
  mshr_idx_t free_idx_q;

  // Lookup stages
  logic lkp_valid_q1;
  line_t lkp_line_q1;
  set_t lkp_set_q1;
  mshr_mask_t match_q;
  mshr_mask_t set_match_q;
  mshr_mask_t retire_mask;
  logic view_hit;
  mshr_idx_t view_idx;
  logic first_unserved;
  logic first_re;
  logic drain_end_q;
  mshr_idx_t drain_end_idx_q;
  logic first_valid_q;
  mshr_idx_t first_idx_q;
  logic bypass_report;

  // Target storage
  logic target_we;
  target_addr_t target_waddr;
  mshr_target_t target_wdata;
  logic first_we;
  mshr_idx_t first_waddr;
  xbar_id_t first_id_q[NumMshrs];
  xbar_op_e first_op_q[NumMshrs];
  logic first_sector_q[NumMshrs];
  logic target_re;
  logic [TargetIdxW-1:0] target_rslot;
  logic [TargetW-1:0] target_rdata;

  // Transient requests
  logic fast_send;
  logic arb_send;
  mshr_idx_t send_pick;
  logic alloc_done;
  logic sent;
  mshr_idx_t sent_idx;
  logic pred_drop;
  time_t send_deadline;
  time_t remaining;
  time_t resume_memdone;
  time_t resume_state;
  logic [TimeoutW-1:0] timeout;

  // Escalation tickets
  mshr_mask_t esc_push_mask;
  mshr_mask_t esc_grant_mask;

  // Hold sequencer
  logic eng_pick;
  mshr_idx_t eng_idx;
  logic eng_issue;
  logic [TargetIdxW-1:0] eng_issue_slot;
  logic eng_end;
  logic eng_decide;
  mshr_idx_t eng_decide_idx;
  logic [1:0] eng_decision;
  logic eng_resume;

  logic [MshrIdxW:0] busy_q;

  // Run the time base and the random source every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  bhr_lfsr #(
      .Width(LfsrW)
  ) u_lfsr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .state_o(lfsr)
  );

  // Shared timer arithmetic, one event of each kind per cycle
  assign timeout = (cfg_i.timeout == '0) ? TimeoutW'(1) : cfg_i.timeout;
  assign send_deadline = now_q + time_t'(timeout);
  assign remaining = deadline[memwait_idx_i] - now_q;
  assign resume_memdone = now_q + deadline[memdone_idx_i];
  assign resume_state = now_q + deadline[state_idx_i];

  // Entries
  for (genvar e = 0; e < NumMshrs; e++) begin : g_entry
    logic [BackoffW-1:0] backoff;

    // Each entry draws its backoff from its own bits of the random source
    for (genvar bit_index = 0; bit_index < BackoffW; bit_index++) begin : g_backoff
      assign backoff[bit_index] = lfsr[(e * BackoffW + bit_index) % LfsrW]
          ^ ((bit_index < SliceIdW) ? slice_id_i[bit_index % SliceIdW] : 1'b0);
    end

    assign alloc_this[e] = alloc_valid_i && (free_idx_q == mshr_idx_t'(e));
    assign need_write[e] = (need[e] == NEED_WRITE);
    assign retried[e] = (attempt[e] != '0);

    bhr_mshr_entry #(
        .TimeW(TimeW)
    ) u_entry (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .now_i(now_q),
        .alloc_i(alloc_this[e]),
        .alloc_need_i(alloc_need_i),
        .alloc_escalate_i(alloc_escalate_i),
        .alloc_target_i(alloc_target_valid_i),
        .alloc_sent_i(fast_send),
        .alloc_done_i(alloc_done),
        .tgt_i(tgt_valid_i && (tgt_idx_i == mshr_idx_t'(e))),
        .need_write_i(need_write_valid_i && (need_write_idx_i == mshr_idx_t'(e))),
        .state_i(state_valid_i && (state_idx_i == mshr_idx_t'(e))),
        .state_read_i((state_i.tokens != '0) && state_i.data_valid),
        .state_all_i((state_i.tokens == token_cnt_t'(Tokens)) && state_i.data_valid),
        .memwait_i(memwait_valid_i && (memwait_idx_i == mshr_idx_t'(e))),
        .memdone_i(memdone_valid_i && (memdone_idx_i == mshr_idx_t'(e))),
        .memerr_i(memerr_valid_i && (memerr_idx_i == mshr_idx_t'(e))),
        .send_pick_i(arb_send && (send_pick == mshr_idx_t'(e))),
        .send_done_i(sent && (sent_idx == mshr_idx_t'(e))),
        .send_deadline_i(send_deadline),
        .remaining_i(remaining),
        .resume_memdone_i(resume_memdone),
        .resume_state_i(resume_state),
        .backoff_i(backoff & cfg_i.backoff_mask),
        .esc_push_i(esc_push_mask[e]),
        .grant_i(esc_grant_mask[e]),
        .hold_pick_i(eng_pick && (eng_idx == mshr_idx_t'(e))),
        .hold_issue_i(eng_issue && (eng_idx == mshr_idx_t'(e))),
        .hold_issue_slot_i(eng_issue_slot),
        .hold_done_i       (hold_done_valid_i && (hold_done_idx_i == mshr_idx_t'(e))
                          && (issued[e][hold_done_slot_i] || bypass_report)),
        .hold_done_slot_i(hold_done_slot_i),
        .hold_done_served_i(hold_done_served_i),
        .hold_end_i(eng_end && (eng_idx == mshr_idx_t'(e))),
        .decide_i(eng_decide && (eng_decide_idx == mshr_idx_t'(e))),
        .decision_i(eng_decision),
        .resume_i(eng_resume && (eng_idx == mshr_idx_t'(e))),
        .free_o(free[e]),
        .free_soon_o(free_soon[e]),
        .live_o(live[e]),
        .retiring_o(retiring[e]),
        .in_hold_o(in_hold[e]),
        .send_req_o(send_req[e]),
        .sending_o(sending[e]),
        .esc_req_o(esc_req[e]),
        .esc_wait_o(esc_wait[e]),
        .hold_req_o(hold_req[e]),
        .yield_o(yielding[e]),
        .need_o(need[e]),
        .attempt_o(attempt[e]),
        .persistent_o(persistent[e]),
        .error_o(error[e]),
        .has_read_o(has_read[e]),
        .has_all_o(has_all[e]),
        .count_o(count[e]),
        .unserved_o(unserved[e]),
        .issued_o(issued[e]),
        .deadline_o(deadline[e]),
        .met_o(met[e])
    );
  end

  // Capture the entry fields at allocation
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      if (alloc_this[e]) begin
        line_q[e] <= alloc_line_i;
        set_q[e] <= alloc_set_i;
        way_q[e] <= alloc_way_i;
        home_q[e] <= home_slice(alloc_line_i);
        sector_q[e] <= alloc_target_valid_i && alloc_target_i.sector;
      end else if (tgt_valid_i && (tgt_idx_i == mshr_idx_t'(e)) && (count[e] == '0)) begin
        sector_q[e] <= tgt_i.sector;
      end
    end
  end

  // Free list: the lowest free entry, chosen a cycle ahead. Only the offered entry can be
  // allocated, so both outcomes are searched before the allocation is known and it only selects.
  assign free_taken = free_soon & ~(mshr_mask_t'(1) << free_idx_q);
  assign free_kept_pick = lowest_mshr(free_soon);
  assign free_taken_pick = lowest_mshr(free_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_avail_q <= 1'b0;
      free_idx_q   <= '0;
    end else if (alloc_valid_i) begin
      free_avail_q <= free_taken_pick.found;
      free_idx_q   <= free_taken_pick.idx;
    end else begin
      free_avail_q <= free_kept_pick.found;
      free_idx_q   <= free_kept_pick.idx;
    end
  end

  assign free_avail_o = free_avail_q && mem_ready_i;
  assign free_idx_o   = free_idx_q;

  // Register the lookup at P0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lkp_valid_q1 <= 1'b0;
    end else begin
      lkp_valid_q1 <= lkp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lkp_line_q1 <= lkp_line_i;
    lkp_set_q1  <= lkp_set_i;
  end

  // Compare at P1 against the state after this cycle's allocation and retirement
  assign retire_mask = retiring
      | ((eng_decide && (eng_decision == DecideRetire)) ? (mshr_mask_t'(1) << eng_decide_idx) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      set_match_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumMshrs; e++) begin
        match_q[e] <= lkp_valid_q1
            && ((live[e] && !retire_mask[e] && (line_q[e] == lkp_line_q1))
                || (alloc_this[e] && (alloc_line_i == lkp_line_q1)));
        set_match_q[e] <= lkp_valid_q1
            && ((live[e] && !retire_mask[e] && (set_q[e] == lkp_set_q1))
                || (alloc_this[e] && (alloc_set_i == lkp_set_q1)));
      end
    end
  end

  // Select at P2
  always_comb begin
    view_hit = (match_q != '0);
    view_idx = '0;
    lkp_busy_ways_o = '0;
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      if (match_q[e]) begin
        view_idx = view_idx | mshr_idx_t'(e);
      end
      if (set_match_q[e]) begin
        lkp_busy_ways_o[way_q[e]] = 1'b1;
      end
    end
  end

  // Read the matching entry's fields as an AND-OR over the one-hot match, which is shallower
  // than a select by the encoded index
  always_comb begin
    lkp_view_o = '0;
    lkp_view_o.hit = view_hit;
    lkp_view_o.idx = view_idx;
    lkp_view_o.need = ((match_q & need_write) != '0) ? NEED_WRITE : NEED_READ;
    lkp_view_o.in_hold = ((match_q & in_hold) != '0);
    lkp_view_o.error = ((match_q & error) != '0);
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      if (match_q[e]) begin
        lkp_view_o.targets_full |= (count[e] == (TargetIdxW + 1)'(TargetsPerMshr));
        lkp_view_o.way |= way_q[e];
      end
    end
  end

  // Offer the first target at P2 for the fill bypass. No offer is made while the pass ahead may be
  // taking the same target, and none while a drain pass of the entry reports as slot 0.
  always_comb begin
    first_unserved = 1'b0;
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      first_unserved |= match_q[e] && unserved[e][0];
    end
  end

  assign first_re = first_unserved
      && !(first_valid_q && match_q[first_idx_q])
      && !(drain_end_q && match_q[drain_end_idx_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      first_idx_q <= '0;
      drain_end_q <= 1'b0;
      drain_end_idx_q <= '0;
    end else begin
      first_valid_q <= first_re;
      first_idx_q <= view_idx;
      drain_end_q <= eng_end;
      drain_end_idx_q <= eng_idx;
    end
  end

  // Take an outcome for a target replayed by the hold, or for the first target answered by the
  // fill in the cycle it was offered. Any other report, such as one for a drain, is ignored.
  assign bypass_report = first_valid_q && (first_idx_q == hold_done_idx_i)
      && (hold_done_slot_i == '0);

  // Offer the first target with the view, so that the fill can answer it at P2. Only its id, op
  // and sector are kept, because nothing else of it is read there.
  assign lkp_first_valid_o = first_re;

  always_comb begin
    logic [$bits(xbar_op_e)-1:0] op;
    op = '0;
    lkp_first_o = '0;
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      if (match_q[e]) begin
        lkp_first_o.id |= first_id_q[e];
        op |= first_op_q[e];
        lkp_first_o.sector |= first_sector_q[e];
      end
    end
    lkp_first_o.op = xbar_op_e'(op);
  end

  // Target writes: the allocating target in slot 0, merged targets after it
  assign target_we = (alloc_valid_i && alloc_target_valid_i) || tgt_valid_i;
  assign target_waddr = alloc_valid_i ?
      target_addr_t'(free_idx_q) * target_addr_t'(TargetsPerMshr) :
      target_addr_t'(tgt_idx_i) * target_addr_t'(TargetsPerMshr)
      + target_addr_t'(count[tgt_idx_i][TargetIdxW-1:0]);
  assign target_wdata = alloc_valid_i ? alloc_target_i : tgt_i;
  assign first_we = (alloc_valid_i && alloc_target_valid_i)
      || (tgt_valid_i && (count[tgt_idx_i] == '0));
  assign first_waddr = alloc_valid_i ? free_idx_q : tgt_idx_i;

  bhr_ram_1r1w #(
      .Depth(TargetDepth),
      .Width(TargetW)
  ) u_targets (
      .clk_i(clk_i),
      .re_i(target_re),
      .raddr_i(target_addr_t'(eng_idx) * target_addr_t'(TargetsPerMshr)
             + target_addr_t'(target_rslot)),
      .rdata_o(target_rdata),
      .we_i(target_we),
      .waddr_i(target_waddr),
      .wdata_i(target_wdata)
  );

  // The first targets again, so the fill bypass never waits for a hold read
  always_ff @(posedge clk_i) begin
    if (first_we) begin
      first_id_q[first_waddr] <= target_wdata.id;
      first_op_q[first_waddr] <= target_wdata.op;
      first_sector_q[first_waddr] <= target_wdata.sector;
    end
  end

  // Look up the predictor with every operation at P1, so that its answer meets the allocation
  assign pred_lkp_valid_o = lkp_valid_q1;
  assign pred_lkp_line_o = lkp_line_q1;

  // Transient requests and the first attempt's prediction. A hold that can lead to a new attempt
  // drops the prediction, because later attempts always broadcast.
  assign pred_drop = eng_decide && ((eng_decision == DecideRestart) || (eng_decision == DecideYield));

  bhr_mshr_send u_send (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .mem_ready_i     (mem_ready_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_clean_i   (alloc_clean_i),
      .alloc_idx_i     (free_idx_q),
      .alloc_line_i    (alloc_line_i),
      .alloc_need_i    (alloc_need_i),
      .alloc_escalate_i(alloc_escalate_i),
      .alloc_sector_i  (alloc_target_valid_i && alloc_target_i.sector),
      .send_req_i      (send_req),
      .sending_i       (sending),
      .need_write_i    (need_write),
      .attempt_i       (attempt),
      .line_i          (line_q),
      .home_i          (home_q),
      .sector_i        (sector_q),
      .pred_drop_i     (pred_drop),
      .pred_drop_idx_i (eng_decide_idx),
      .pred_hit_i      (pred_hit_i),
      .pred_dest_i     (pred_dest_i),
      .fast_send_o     (fast_send),
      .arb_send_o      (arb_send),
      .arb_idx_o       (send_pick),
      .alloc_done_o    (alloc_done),
      .sent_o          (sent),
      .sent_idx_o      (sent_idx),
      .treq_valid_o    (treq_valid_o),
      .treq_ready_i    (treq_ready_i),
      .treq_o          (treq_o)
  );

  // Escalation tickets and the persistent slot
  bhr_mshr_tickets u_tickets (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .esc_req_i       (esc_req),
      .esc_wait_i      (esc_wait),
      .line_i          (line_q),
      .push_o          (esc_push_mask),
      .grant_o         (esc_grant_mask),
      .pers_req_valid_o(pers_req_valid_o),
      .pers_req_line_o (pers_req_line_o),
      .pers_req_ready_i(pers_req_ready_i)
  );

  // Hold sequencer
  bhr_mshr_hold u_hold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slice_id_i        (slice_id_i),
      .pt_entries_i      (pt_entries_i),
      .req_i             (hold_req),
      .yield_i           (yielding),
      .line_i            (line_q),
      .way_i             (way_q),
      .unserved_i        (unserved),
      .issued_i          (issued),
      .error_i           (error),
      .persistent_i      (persistent),
      .retried_i         (retried),
      .need_write_i      (need_write),
      .has_read_i        (has_read),
      .has_all_i         (has_all),
      .tgt_valid_i       (tgt_valid_i),
      .tgt_idx_i         (tgt_idx_i),
      .need_write_valid_i(need_write_valid_i),
      .need_write_idx_i  (need_write_idx_i),
      .pick_valid_o      (eng_pick),
      .idx_o             (eng_idx),
      .ram_re_o          (target_re),
      .ram_slot_o        (target_rslot),
      .ram_rdata_i       (mshr_target_t'(target_rdata)),
      .hold_valid_o      (hold_valid_o),
      .hold_ready_i      (hold_ready_i),
      .hold_o            (hold_o),
      .issue_valid_o     (eng_issue),
      .issue_slot_o      (eng_issue_slot),
      .hpark_start_o     (hpark_start_o),
      .hpark_idx_o       (hpark_idx_o),
      .hpark_done_i      (hpark_done_i),
      .end_valid_o       (eng_end),
      .pers_done_o       (pers_done_o),
      .decide_valid_o    (eng_decide),
      .decide_idx_o      (eng_decide_idx),
      .decision_o        (eng_decision),
      .resume_valid_o    (eng_resume)
  );

  // Retirement, one entry a cycle because decisions come from the sequencer
  always_comb begin
    retire_valid_o = (retiring != '0);
    retire_idx_o   = '0;
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      if (retiring[e]) begin
        retire_idx_o = retire_idx_o | mshr_idx_t'(e);
      end
    end
  end

  assign retire_line_o = line_q[retire_idx_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_q + (MshrIdxW + 1)'(alloc_valid_i) - (MshrIdxW + 1)'(retire_valid_o);
    end
  end

  assign busy_count_o = busy_q;

  // Performance events
  bhr_mshr_events u_events (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (alloc_this),
      .alloc_sent_i    (alloc_done),
      .alloc_escalate_i(alloc_escalate_i),
      .sent_i          (sent),
      .sent_idx_i      (sent_idx),
      .treq_i          (treq_o),
      .met_i           (met),
      .events_o        (events_o)
  );

  // Interface checks
  `BHR_ASSERT_KNOWN(control_outputs_known, {free_avail_o, hold_valid_o, hpark_start_o,
                                            retire_valid_o, treq_valid_o, pers_req_valid_o,
                                            pers_done_o, lkp_first_valid_o}, clk_i, rst_ni)
  `BHR_ASSERT_KNOWN(view_known, {lkp_view_o.hit, lkp_busy_ways_o}, clk_i, rst_ni)
  `BHR_ASSERT(offer_is_free, !free_avail_q || free[free_idx_q], clk_i, rst_ni)
  `BHR_ASSERT(alloc_needs_free, !alloc_valid_i || (free_avail_o && free[free_idx_q]), clk_i, rst_ni)
  `BHR_ASSERT(one_target_write, !(alloc_valid_i && tgt_valid_i), clk_i, rst_ni)
  `BHR_ASSERT(target_into_live, !tgt_valid_i || live[tgt_idx_i], clk_i, rst_ni)
  `BHR_ASSERT(targets_never_over,
              !tgt_valid_i || (count[tgt_idx_i] < (TargetIdxW + 1)'(TargetsPerMshr)), clk_i, rst_ni)
  `BHR_ASSERT(need_write_into_live, !need_write_valid_i || live[need_write_idx_i], clk_i, rst_ni)
  `BHR_ASSERT_ONEHOT0(one_lookup_match, match_q, clk_i, rst_ni)
  `BHR_ASSERT_ONEHOT0(one_retirement, retiring, clk_i, rst_ni)
  `BHR_ASSERT_ONEHOT0(one_need_met, met, clk_i, rst_ni)
  `BHR_ASSERT(busy_matches_free, busy_q <= (MshrIdxW + 1)'(NumMshrs), clk_i, rst_ni)
  `BHR_ASSERT(
      hold_done_slot_range,
      !(hold_done_valid_i && (issued[hold_done_idx_i][hold_done_slot_i] || bypass_report)) || (int'(hold_done_slot_i) < int'(count[hold_done_idx_i])),
      clk_i, rst_ni)

`ifndef SYNTHESIS
  // No two live entries for one line
  logic alloc_line_clash;
  always_comb begin
    alloc_line_clash = 1'b0;
    for (int unsigned e = 0; e < NumMshrs; e++) begin
      if (live[e] && !retiring[e] && (line_q[e] == alloc_line_i)) begin
        alloc_line_clash = 1'b1;
      end
    end
  end

  `BHR_ASSERT(one_entry_per_line, !(alloc_valid_i && alloc_line_clash), clk_i, rst_ni)

  // One persistent request at a time
  `BHR_ASSERT(one_persistent_entry, $countones(persistent) <= 1, clk_i, rst_ni)
`endif

endmodule
