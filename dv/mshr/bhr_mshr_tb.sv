// MSHR file testbench

module bhr_mshr_tb;
  import bhr_pkg::*;

  localparam slice_id_t Self = slice_id_t'((NumSlices > 3) ? 3 : 1);
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RetryLatency = 4;
  localparam int unsigned EscalateLatency = 3;
  localparam int unsigned HoldOpLimit = HoldPasses - HoldParkedMax;
  // A hold decision sees the persistent table as it was this many cycles before the hold's
  // first pass, or earlier
  localparam int unsigned WinnerLag = 5;

  logic clk;
  logic rst_n;
  logic mem_ready;
  cfg_t cfg;
  int cycle;
  int unsigned errors;
  string test_name;

  // Pipeline side
  logic lkp_valid;
  line_t lkp_line;
  set_t lkp_set;
  mshr_view_t lkp_view;
  way_mask_t lkp_busy_ways;
  logic lkp_first_valid;
  mshr_target_t lkp_first;
  logic free_avail;
  mshr_idx_t free_idx;
  logic alloc_valid;
  logic alloc_clean;
  line_t alloc_line;
  set_t alloc_set;
  way_t alloc_way;
  need_e alloc_need;
  logic alloc_escalate;
  logic alloc_target_valid;
  mshr_target_t alloc_target;
  logic tgt_valid;
  mshr_idx_t tgt_idx;
  mshr_target_t tgt;
  logic need_write_valid;
  mshr_idx_t need_write_idx;
  logic state_valid;
  mshr_idx_t state_idx;
  tag_entry_t state;
  logic memwait_valid;
  mshr_idx_t memwait_idx;
  logic memdone_valid;
  mshr_idx_t memdone_idx;
  logic memerr_valid;
  mshr_idx_t memerr_idx;
  logic hold_valid;
  logic hold_ready;
  hold_op_t hold;
  logic hold_done_valid;
  mshr_idx_t hold_done_idx;
  logic [TargetIdxW-1:0] hold_done_slot;
  logic hold_done_served;
  logic hpark_start;
  mshr_idx_t hpark_idx;
  logic hpark_done;
  logic retire_valid;
  mshr_idx_t retire_idx;
  line_t retire_line;
  logic treq_valid;
  logic treq_ready;
  ring_req_msg_t treq;
  logic pers_req_valid;
  line_t pers_req_line;
  logic pers_req_ready;
  logic pers_done;
  logic pred_lkp_valid;
  line_t pred_lkp_line;
  logic pred_hit;
  slice_mask_t pred_dest;
  logic [MshrIdxW:0] busy_count;
  mshr_events_t events;
  ptable_entry_t [NumSlices-1:0] pt_entries;

  bhr_mshr_file dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .slice_id_i          (Self),
      .mem_ready_i         (mem_ready),
      .cfg_i               (cfg),
      .pt_entries_i        (pt_entries),
      .lkp_valid_i         (lkp_valid),
      .lkp_line_i          (lkp_line),
      .lkp_set_i           (lkp_set),
      .lkp_view_o          (lkp_view),
      .lkp_busy_ways_o     (lkp_busy_ways),
      .lkp_first_valid_o   (lkp_first_valid),
      .lkp_first_o         (lkp_first),
      .free_avail_o        (free_avail),
      .free_idx_o          (free_idx),
      .alloc_valid_i       (alloc_valid),
      .alloc_clean_i       (alloc_clean),
      .alloc_line_i        (alloc_line),
      .alloc_set_i         (alloc_set),
      .alloc_way_i         (alloc_way),
      .alloc_need_i        (alloc_need),
      .alloc_escalate_i    (alloc_escalate),
      .alloc_target_valid_i(alloc_target_valid),
      .alloc_target_i      (alloc_target),
      .tgt_valid_i         (tgt_valid),
      .tgt_idx_i           (tgt_idx),
      .tgt_i               (tgt),
      .need_write_valid_i  (need_write_valid),
      .need_write_idx_i    (need_write_idx),
      .state_valid_i       (state_valid),
      .state_idx_i         (state_idx),
      .state_i             (state),
      .memwait_valid_i     (memwait_valid),
      .memwait_idx_i       (memwait_idx),
      .memdone_valid_i     (memdone_valid),
      .memdone_idx_i       (memdone_idx),
      .memerr_valid_i      (memerr_valid),
      .memerr_idx_i        (memerr_idx),
      .hold_valid_o        (hold_valid),
      .hold_ready_i        (hold_ready),
      .hold_o              (hold),
      .hold_done_valid_i   (hold_done_valid),
      .hold_done_idx_i     (hold_done_idx),
      .hold_done_slot_i    (hold_done_slot),
      .hold_done_served_i  (hold_done_served),
      .hpark_start_o       (hpark_start),
      .hpark_idx_o         (hpark_idx),
      .hpark_done_i        (hpark_done),
      .retire_valid_o      (retire_valid),
      .retire_idx_o        (retire_idx),
      .retire_line_o       (retire_line),
      .treq_valid_o        (treq_valid),
      .treq_ready_i        (treq_ready),
      .treq_o              (treq),
      .pers_req_valid_o    (pers_req_valid),
      .pers_req_line_o     (pers_req_line),
      .pers_req_ready_i    (pers_req_ready),
      .pers_done_o         (pers_done),
      .pred_lkp_valid_o    (pred_lkp_valid),
      .pred_lkp_line_o     (pred_lkp_line),
      .pred_hit_i          (pred_hit),
      .pred_dest_i         (pred_dest),
      .busy_count_o        (busy_count),
      .events_o            (events)
  );

  // Reference model of the entries, written from the interface rules
  typedef enum int {
    HS_NONE,
    HS_TARGETS,
    HS_PARK,
    HS_DRAIN_WAIT
  } hold_step_e;

  typedef struct {
    bit live;
    line_t line;
    set_t set;
    way_t way;
    need_e need;
    int need_cycle;
    int alloc_cycle;
    mshr_target_t targets[$];
    int target_cycle[$];
    bit served[TargetsPerMshr];
    int served_cycle[TargetsPerMshr];
    bit outstanding[TargetsPerMshr];
    bit has_read;
    bit has_all;
    int state_cycle;
    bit satisfied;
    int satisfied_cycle;
    bit error;
    bit error_unseen;
    bit persistent;
    bit escalated;
    int escalate_cycle;
    bit was_escalated;
    bit post_pending;
    int stay_cycle;
    // Winner history of the line
    int free_last;
    int free_hist[$];
    int perm_gap_cycle;
    // Transient request timing
    int attempt;
    bit waiting;
    int accept_cycle;
    int expiry;
    bit paused;
    int pause_start;
    bit presented;
    bit pred_first;
    slice_mask_t pred_mask;
    // Hold sequence
    hold_step_e step;
    int last_slot;
    int ops;
    int holds;
    int drain_cycle;
    bit expect_pers_done;
  } model_t;

  model_t model[NumMshrs];

  // Lookups in flight
  typedef struct {
    bit valid;
    line_t line;
    set_t set;
    int cycle;
    bit merge;
    bit store;
    bit bypass;
    bit pfwd;
    bit view_ok;
    mshr_idx_t view_idx;
    bit first_ok;
  } lookup_t;
  lookup_t lookup_pipe[3];
  bit first_expected;
  mshr_target_t first_expected_data;

  // Retired entries, kept so lookups issued before the retirement still resolve
  typedef struct {
    mshr_idx_t idx;
    line_t line;
    set_t set;
    way_t way;
    int alloc_cycle;
    int retire_cycle;
  } history_t;
  history_t history[$];

  // Scheduled responses
  typedef struct {
    int due;
    mshr_idx_t idx;
    logic [TargetIdxW-1:0] slot;
    bit served;
    bit drain;
  } done_t;
  done_t done_queue[$];
  int park_due;

  // Transient request tracking
  bit treq_seen_prev;
  ring_req_msg_t treq_prev;
  bit blocked[int];
  int presentations;
  int retries_checked;
  int exact_checks;

  // Persistent table as the slice's table would hold it
  ptable_entry_t [NumSlices-1:0] pt_table;
  int force_stay_slot;
  int force_stays;
  int yields_seen;
  mshr_mask_t yielding_prev;
  int pfwd_takes;
  int winner_checks;

  // Persistent slot stand-in
  bit pers_active;
  mshr_idx_t pers_owner;
  int pers_grants;
  mshr_idx_t esc_order[$];
  int esc_order_cycle[$];

  int first_due[NumMshrs];
  bit alloc_was_clean[NumMshrs];
  bit backoff_seen[int];

  int busy_expected;

  int slot_idle;
  bit offer_now;
  bit offer_prev;
  mshr_idx_t offer_now_idx;
  mshr_idx_t offer_prev_idx;
  bit bypass_now;
  bit drain_report;
  int bypasses;
  bit keep_alloc;
  bit alloc_taken;
  mshr_idx_t alloc_taken_idx;
  bit merge_pending;

  // Knobs
  int hold_ready_pct;
  int treq_ready_pct;
  int pers_ready_pct;
  int serve_pct;
  int park_delay_max;

  // Counters
  int allocs;
  int retires;
  int hold_ops;
  int lookups_checked;
  int lookup_hits;
  int first_checked;
  int error_holds;
  int restarts;

  // Actions requested by a scenario for the next cycle
  bit act_alloc;
  bit act_alloc_clean;
  bit next_alloc_clean;
  line_t act_alloc_line;
  set_t act_alloc_set;
  way_t act_alloc_way;
  need_e act_alloc_need;
  bit act_alloc_escalate;
  bit act_alloc_target;
  mshr_target_t act_alloc_tgt;
  bit act_tgt;
  mshr_idx_t act_tgt_idx;
  mshr_target_t act_tgt_data;
  bit act_need_write;
  mshr_idx_t act_need_write_idx;
  bit act_state;
  mshr_idx_t act_state_idx;
  tag_entry_t act_state_data;
  bit act_memwait;
  mshr_idx_t act_memwait_idx;
  bit act_memdone;
  mshr_idx_t act_memdone_idx;
  bit act_memerr;
  mshr_idx_t act_memerr_idx;
  bit act_lkp;
  bit act_lkp_merge;
  bit act_lkp_store;
  bit act_lkp_bypass;
  bit act_lkp_pfwd;
  line_t act_lkp_line;
  set_t act_lkp_set;
  bit act_done;
  mshr_idx_t act_done_idx;
  logic [TargetIdxW-1:0] act_done_slot;
  bit act_pred;
  slice_id_t act_pred_holder;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic bit permission(mshr_idx_t idx);
    if (model[idx].need == NEED_WRITE || model[idx].persistent) begin
      return model[idx].has_all;
    end
    return model[idx].has_read;
  endfunction

  // Start an entry of the model afresh
  task automatic clear_model(mshr_idx_t idx);
    model[idx].need_cycle = -1;
    model[idx].served = '{default: 1'b0};
    model[idx].served_cycle = '{default: 0};
    model[idx].outstanding = '{default: 1'b0};
    model[idx].has_read = 0;
    model[idx].has_all = 0;
    model[idx].state_cycle = -10;
    model[idx].satisfied = 0;
    model[idx].satisfied_cycle = 0;
    model[idx].error = 0;
    model[idx].error_unseen = 0;
    model[idx].persistent = 0;
    model[idx].escalated = 0;
    model[idx].escalate_cycle = 0;
    model[idx].was_escalated = 0;
    model[idx].post_pending = 0;
    model[idx].waiting = 0;
    model[idx].accept_cycle = 0;
    model[idx].expiry = 0;
    model[idx].paused = 0;
    model[idx].pause_start = 0;
    model[idx].presented = 0;
    model[idx].pred_first = 0;
    model[idx].pred_mask = '0;
    model[idx].last_slot = -1;
    model[idx].ops = 0;
    model[idx].holds = 0;
    model[idx].expect_pers_done = 0;
    model[idx].free_last = -1;
    model[idx].free_hist.delete();
    model[idx].perm_gap_cycle = -1;
  endtask

  // The need is met by what the line holds, whether it just arrived or was there already
  task automatic mark_satisfied(mshr_idx_t idx);
    if (model[idx].live && permission(idx) && !model[idx].satisfied && !model[idx].error) begin
      model[idx].satisfied = 1;
      model[idx].satisfied_cycle = cycle;
      model[idx].waiting = 0;
      model[idx].paused = 0;
      model[idx].escalated = 0;
    end
  endtask

  function automatic bit targets_left(int idx);
    foreach (model[idx].targets[k]) begin
      if (!model[idx].served[k]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A hold ended with targets left and the permission gone, so a new attempt follows
  function automatic bit restart_due(mshr_idx_t idx);
    return model[idx].live && model[idx].step == HS_NONE && model[idx].satisfied
        && model[idx].holds > 0 && !model[idx].error && targets_left(idx) && !permission(idx);
  endfunction

  // Winner of a line: the lowest slice with a valid entry for it
  function automatic bit other_winner(line_t line);
    for (int s = 0; s < NumSlices; s++) begin
      if (pt_table[s].valid && pt_table[s].line == line) begin
        return slice_id_t'(s) != Self;
      end
    end
    return 1'b0;
  endfunction

  task automatic set_winner(int slice, bit valid, line_t line);
    pt_table[slice].valid  = valid;
    pt_table[slice].line   = line;
    pt_table[slice].marked = 1'b0;
  endtask

  function automatic bit outcome_owed(int idx);
    foreach (model[idx].outstanding[k]) begin
      if (model[idx].outstanding[k]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int find_line(line_t line);
    for (int i = 0; i < NumMshrs; i++) begin
      if (model[i].live && model[i].line == line) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic slice_mask_t broadcast(line_t line);
    return ~(slice_mask_t'(1) << Self) | (slice_mask_t'(1) << home_slice(line));
  endfunction

  function automatic mshr_target_t random_target();
    mshr_target_t value;
    value.id = xbar_id_t'($urandom);
    value.op = ($urandom_range(0, 3) == 0) ? OP_ATOMIC : OP_LOAD;
    value.scope = scope_e'($urandom_range(0, 2));
    value.sector = 1'($urandom_range(0, 1));
    value.offset = '0;
    value.amo_op = AMO_ADD;
    value.amo_size = AMO_SIZE_64;
    value.operand = {$urandom, $urandom};
    value.compare = {$urandom, $urandom};
    return value;
  endfunction

  function automatic line_t random_line();
    return line_t'({$urandom, $urandom});
  endfunction

  function automatic tag_entry_t tag_state(int tokens, bit data_valid);
    tag_entry_t value;
    value = '0;
    value.tokens = token_cnt_t'(tokens);
    value.owner = (tokens == Tokens);
    value.data_valid = data_valid;
    return value;
  endfunction

  // Clock, reset and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(WatchdogCycles * 10);
    $error("watchdog: test did not finish");
    $display("TEST FAILED: watchdog");
    $finish;
  end

  task automatic clear_actions();
    if (!keep_alloc || alloc_taken) begin
      act_alloc = 0;
    end
    act_tgt = 0;
    act_need_write = 0;
    act_state = 0;
    act_memwait = 0;
    act_memdone = 0;
    act_memerr = 0;
    act_lkp = 0;
    act_lkp_merge = 0;
    act_lkp_store = 0;
    act_lkp_bypass = 0;
    act_lkp_pfwd = 0;
    act_done = 0;
    if (!keep_alloc || alloc_taken) begin
      act_pred = 0;
    end
  endtask

  // Cycle handshake
  event cycle_start;
  bit cycle_busy;
  process scenario;

  // Drive at the falling edge, check and update the model just after. The checks run in the
  // always block at the end of the module, because Verilator inlines a task that waits on the
  // clock at every call and would copy every checker into each scenario.
  task automatic step();
    @(negedge clk);
    cycle_busy = 1'b1;
    ->cycle_start;
    wait (!cycle_busy);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drive();
    bit pfwd_go;
    lkp_valid = act_lkp;
    lkp_line = act_lkp_line;
    lkp_set = act_lkp_set;
    // The free entry is known only at the cycle itself
    alloc_valid = act_alloc && free_avail;
    alloc_taken = alloc_valid;
    alloc_taken_idx = free_idx;
    alloc_line = act_alloc_line;
    alloc_set = act_alloc_set;
    alloc_way = act_alloc_way;
    alloc_need = act_alloc_need;
    alloc_escalate = act_alloc_escalate;
    alloc_clean = alloc_valid && !act_alloc_escalate && act_alloc_clean;
    alloc_target_valid = act_alloc_target;
    alloc_target = act_alloc_tgt;
    tgt_valid = act_tgt;
    tgt_idx = act_tgt_idx;
    tgt = act_tgt_data;
    need_write_valid = act_need_write;
    need_write_idx = act_need_write_idx;
    // A load or store that looked up a line at P0 joins or parks behind its entry at P2
    if (lookup_pipe[1].valid && lookup_pipe[1].merge && lkp_view.hit && !alloc_valid) begin
      if (lookup_pipe[1].store) begin
        need_write_valid = 1'b1;
        need_write_idx   = lkp_view.idx;
      end else if (!lkp_view.targets_full) begin
        tgt_valid = 1'b1;
        tgt_idx = lkp_view.idx;
        tgt = random_target();
      end
    end
    state_valid = act_state;
    state_idx = act_state_idx;
    state = act_state_data;
    // A persistent forward takes every token of a line that is not held, at P3 in the pipeline
    pfwd_go = lookup_pipe[1].valid && lookup_pipe[1].pfwd && lkp_view.hit && !lkp_view.in_hold;
    if (pfwd_go && other_winner(lookup_pipe[1].line)) begin
      state_valid = 1'b1;
      state_idx = lkp_view.idx;
      state = tag_state(0, 0);
      pfwd_takes++;
    end
    pt_entries = pt_table;
    memwait_valid = act_memwait;
    memwait_idx = act_memwait_idx;
    memdone_valid = act_memdone;
    memdone_idx = act_memdone_idx;
    memerr_valid = act_memerr;
    memerr_idx = act_memerr_idx;

    // The predictor answers a cycle after its lookup
    pred_hit = act_pred;
    pred_dest = act_pred ? (slice_mask_t'(1) << act_pred_holder) : '0;

    // Outcomes of hold passes, two cycles after each was accepted
    hold_done_valid = 1'b0;
    hold_done_idx = '0;
    hold_done_slot = '0;
    hold_done_served = 1'b0;
    drain_report = 1'b0;
    bypass_now = 1'b0;
    if (lookup_pipe[2].valid && lookup_pipe[2].bypass && lookup_pipe[2].view_ok &&
        lookup_pipe[2].first_ok) begin
      // The fill answers the first target offered at P2 and reports it at P3
      bypass_now = 1'b1;
      hold_done_valid = 1'b1;
      hold_done_idx = lookup_pipe[2].view_idx;
      hold_done_slot = '0;
      hold_done_served = 1'b1;
    end else if (done_queue.size() > 0 && done_queue[0].due <= cycle) begin
      hold_done_valid = 1'b1;
      hold_done_idx = done_queue[0].idx;
      hold_done_slot = done_queue[0].slot;
      hold_done_served = done_queue[0].served;
      drain_report = done_queue[0].drain;
      void'(done_queue.pop_front());
    end

    hpark_done = (park_due >= 0) && (cycle >= park_due);
    // The pipeline takes no hold pass while a fill that may answer a first target is at P1,
    // because both would report in the same cycle
    hold_ready = ($urandom_range(0, 99) < hold_ready_pct) &&
        !(lookup_pipe[0].valid && lookup_pipe[0].bypass);
    treq_ready = ($urandom_range(0, 99) < treq_ready_pct);
    pers_req_ready = !pers_active && ($urandom_range(0, 99) < pers_ready_pct);
  endtask

  // Checks and model updates for one cycle
  task automatic observe();
    track_winners();
    check_status();
    check_retire();
    check_lookup();
    check_hold();
    apply_alloc();
    check_treq();
    check_persistent();
    apply_inputs();
  endtask

  // Record, for every entry, when its line last had no other winner and when it lacked permission
  task automatic track_winners();
    foreach (model[i]) begin
      if (model[i].live) begin
        if (!other_winner(model[i].line)) begin
          model[i].free_last = cycle;
        end
        model[i].free_hist.push_back(model[i].free_last);
        if (model[i].free_hist.size() > WinnerLag + 1) begin
          void'(model[i].free_hist.pop_front());
        end
        if (!permission(mshr_idx_t'(i))) begin
          model[i].perm_gap_cycle = cycle;
        end
      end
    end
  endtask

  // Lookup results and the first target at P2
  function automatic bit instance_visible(int alloc_cycle, int retire_cycle, int issue);
    return alloc_cycle <= issue + 1 && (retire_cycle < 0 || retire_cycle > issue + 2);
  endfunction

  task automatic check_lookup();
    lookup_t look;
    bit hit;
    mshr_idx_t idx;
    way_mask_t busy;
    int count;
    first_expected = 1'b0;
    offer_prev = offer_now;
    offer_prev_idx = offer_now_idx;
    offer_now = 0;
    look = lookup_pipe[1];
    if (look.valid) begin
      lookups_checked++;
      hit  = 1'b0;
      idx  = '0;
      busy = '0;
      for (int i = 0; i < NumMshrs; i++) begin
        if (model[i].live && instance_visible(model[i].alloc_cycle, -1, look.cycle)) begin
          if (model[i].line == look.line) begin
            hit = 1'b1;
            idx = mshr_idx_t'(i);
          end
          if (model[i].set == look.set) begin
            busy[model[i].way] = 1'b1;
          end
        end
      end
      foreach (history[h]) begin
        if (instance_visible(history[h].alloc_cycle, history[h].retire_cycle, look.cycle)) begin
          if (history[h].line == look.line) begin
            hit = 1'b1;
            idx = history[h].idx;
          end
          if (history[h].set == look.set) begin
            busy[history[h].way] = 1'b1;
          end
        end
      end
      if (lkp_view.hit !== hit || (hit && lkp_view.idx !== idx)) begin
        fail($sformatf(
             "lookup of %h: hit %0b idx %0d, expected %0b %0d",
             look.line,
             lkp_view.hit,
             lkp_view.idx,
             hit,
             idx
             ));
      end else if (hit) begin
        lookup_hits++;
        count = 0;
        foreach (model[idx].target_cycle[k]) begin
          if (model[idx].target_cycle[k] <= look.cycle + 1) begin
            count++;
          end
        end
        if (lkp_view.way !== model[idx].way) begin
          fail("view way differs");
        end
        if (lkp_view.need !== ((model[idx].need_cycle <= look.cycle + 1) ? model[idx].need : NEED_READ)
            && !(model[idx].need_cycle < 0 && lkp_view.need === model[idx].need)) begin
          fail($sformatf("view need %0d differs", lkp_view.need));
        end
        if (lkp_view.targets_full !== (count == TargetsPerMshr)) begin
          fail($sformatf("view targets_full %0b with %0d targets", lkp_view.targets_full, count));
        end
        if (lkp_view.in_hold && !model[idx].satisfied && !model[idx].error
            && !model[idx].error_unseen) begin
          fail("view in_hold before the need was met");
        end
        if (!lkp_view.in_hold && model[idx].satisfied && model[idx].satisfied_cycle <= look.cycle + 1
            && model[idx].holds == 0 && model[idx].step != HS_DRAIN_WAIT) begin
          fail("view not in_hold after the need was met");
        end
        // No offer in the cycle the entry's drain pass reports as slot 0
        if (count > 0 && !(model[idx].served[0] && model[idx].served_cycle[0] <= look.cycle + 1)
            && model[idx].drain_cycle != look.cycle + 1 && !(offer_prev && offer_prev_idx == idx)) begin
          first_expected = 1'b1;
          first_expected_data = model[idx].targets[0];
          offer_now = 1;
          offer_now_idx = idx;
        end
      end
      if (lkp_busy_ways !== busy) begin
        fail($sformatf("busy ways %h, expected %h", lkp_busy_ways, busy));
      end
    end
    // First target, offered with the view; only its id, op and sector are kept
    if (lkp_first_valid !== first_expected) begin
      fail($sformatf("first target valid %0b, expected %0b", lkp_first_valid, first_expected));
    end else if (first_expected && (lkp_first.id !== first_expected_data.id ||
                                    lkp_first.op !== first_expected_data.op ||
                                    lkp_first.sector !== first_expected_data.sector)) begin
      fail("first target data differs");
    end
    if (first_expected) begin
      first_checked++;
    end

    // The predictor is looked up with every operation at P1
    if (pred_lkp_valid !== lookup_pipe[0].valid ||
        (lookup_pipe[0].valid && pred_lkp_line !== lookup_pipe[0].line)) begin
      fail("predictor lookup is not the lookup at P1");
    end

    lookup_pipe[2] = lookup_pipe[1];
    lookup_pipe[2].first_ok = lkp_first_valid;
    lookup_pipe[2].view_ok = lookup_pipe[1].valid && lkp_view.hit && !lkp_view.in_hold
        && (lkp_view.need == NEED_READ);
    lookup_pipe[2].view_idx = lkp_view.idx;
    lookup_pipe[1] = lookup_pipe[0];
    lookup_pipe[0].valid = act_lkp;
    lookup_pipe[0].bypass = act_lkp_bypass;
    lookup_pipe[0].line = act_lkp_line;
    lookup_pipe[0].set = act_lkp_set;
    lookup_pipe[0].cycle = cycle;
    lookup_pipe[0].merge = act_lkp_merge;
    lookup_pipe[0].store = act_lkp_store;
    lookup_pipe[0].pfwd = act_lkp_pfwd;
  endtask

  // Retirement: every target served, the hold over, the need met or an error
  task automatic check_retire();
    history_t  entry;
    mshr_idx_t idx;
    if (!retire_valid) begin
      return;
    end
    idx = retire_idx;
    retires++;
    if (!model[idx].live) begin
      fail($sformatf("retired idle entry %0d", idx));
      return;
    end
    if (retire_line !== model[idx].line) begin
      fail("retire line differs");
    end
    foreach (model[idx].targets[k]) begin
      if (!model[idx].served[k]) begin
        fail($sformatf("entry %0d retired with target %0d unserved", idx, k));
      end
    end
    if (model[idx].holds == 0 || model[idx].step != HS_NONE) begin
      fail($sformatf("entry %0d retired outside the end of a hold", idx));
    end
    // The decision is made a cycle ahead, so a state change in that cycle is not seen
    if (!model[idx].error && !permission(idx) && model[idx].state_cycle != cycle - 1) begin
      fail($sformatf("entry %0d retired without its need met", idx));
    end
    entry.idx = idx;
    entry.line = model[idx].line;
    entry.set = model[idx].set;
    entry.way = model[idx].way;
    entry.alloc_cycle = model[idx].alloc_cycle;
    entry.retire_cycle = cycle;
    history.push_back(entry);
    while (history.size() > 0 && history[0].retire_cycle < cycle - 8) begin
      void'(history.pop_front());
    end
    model[idx].live = 0;
  endtask

  // Hold sequence: targets in slot order, parked requests, the drain, then PDEACT
  task automatic check_hold();
    mshr_idx_t idx;
    done_t done;
    if (hpark_start) begin
      idx = hpark_idx;
      if (model[idx].step == HS_NONE) begin
        begin_hold(idx);
      end
      if (model[idx].step != HS_TARGETS) begin
        fail($sformatf("parked phase of entry %0d out of order", idx));
      end
      foreach (model[idx].targets[k]) begin
        if (!model[idx].served[k]) begin
          fail($sformatf("parked phase of entry %0d with target %0d left", idx, k));
        end
      end
      model[idx].step = HS_PARK;
      park_due = cycle + $urandom_range(1, park_delay_max);
    end
    if (hpark_done) begin
      park_due = -1;
    end
    if (pers_done) begin
      if (!pers_active || !model[pers_owner].expect_pers_done
          || model[pers_owner].drain_cycle != cycle - 1) begin
        fail("PDEACT request out of place");
      end
      model[pers_owner].expect_pers_done = 0;
      model[pers_owner].persistent = 0;
      pers_active = 0;
      set_winner(Self, 0, '0);
    end
    foreach (model[i]) begin
      if (model[i].expect_pers_done && model[i].drain_cycle < cycle - 1) begin
        fail($sformatf("no PDEACT request after the hold of entry %0d", i));
        model[i].expect_pers_done = 0;
      end
    end
    if (!(hold_valid && hold_ready)) begin
      return;
    end
    idx = hold.idx;
    hold_ops++;
    if (!model[idx].live) begin
      fail($sformatf("hold op for idle entry %0d", idx));
      return;
    end
    if (hold.line !== model[idx].line || hold.way !== model[idx].way) begin
      fail("hold op line or way differs");
    end
    // Settle an error that came while a new attempt may have been decided
    if (model[idx].error_unseen) begin
      model[idx].error_unseen = 0;
      if (hold.error === 1'b1) begin
        model[idx].error = 1;
        model[idx].satisfied = 1;
        model[idx].waiting = 0;
        model[idx].escalated = 0;
      end
    end
    if (hold.error !== model[idx].error) begin
      fail($sformatf("hold op error flag %0b, expected %0b", hold.error, model[idx].error));
    end
    if (hold.kind == HOLD_TARGET) begin
      if (model[idx].step == HS_NONE) begin
        begin_hold(idx);
      end
      if (model[idx].step != HS_TARGETS) begin
        fail("target replay after the parked phase");
      end
      if (int'(hold.slot) <= model[idx].last_slot || int'(hold.slot) >= model[idx].targets.size()) begin
        fail($sformatf("target slot %0d out of order", hold.slot));
      end else if (model[idx].served[hold.slot] || model[idx].outstanding[hold.slot]) begin
        fail($sformatf("target slot %0d replayed after it was served", hold.slot));
      end else if (outcome_owed(idx)) begin
        fail($sformatf("target slot %0d replayed while an earlier target is in flight", hold.slot));
      end else if (hold.target !== model[idx].targets[hold.slot]) begin
        fail($sformatf("target slot %0d payload differs", hold.slot));
      end
      // Targets behind one that stayed stay too
      if (model[idx].stay_cycle >= 0) begin
        fail($sformatf("target slot %0d replayed after an earlier target stayed", hold.slot));
      end
      model[idx].last_slot = hold.slot;
      model[idx].outstanding[hold.slot] = 1;
      done.due = cycle + 2;
      done.idx = idx;
      done.slot = hold.slot;
      done.served = ($urandom_range(0, 99) < serve_pct);
      if (int'(hold.slot) == force_stay_slot && force_stays > 0) begin
        done.served = 0;
        force_stays--;
      end
      done.drain = 0;
      done_queue.push_back(done);
    end else if (hold.kind == HOLD_DRAIN) begin
      if (model[idx].step == HS_NONE) begin
        begin_hold(idx);
      end
      if (model[idx].step == HS_PARK ? (park_due >= 0) : !targets_left(idx)) begin
        fail("drain before the parked phase ended, or with the parked phase skipped for nothing");
      end
      model[idx].step = HS_NONE;
      model[idx].drain_cycle = cycle;
      model[idx].post_pending = 1;
      // The pipeline reports the drain's pass too, as slot 0, and the file must ignore it
      done.due = cycle + 2;
      done.idx = idx;
      done.slot = '0;
      done.served = 1;
      done.drain = 1;
      done_queue.push_back(done);
      if (model[idx].persistent) begin
        model[idx].expect_pers_done = 1;
      end
    end else begin
      fail("unexpected hold op kind");
    end
    model[idx].ops++;
    if (model[idx].ops > HoldOpLimit) begin
      fail($sformatf("hold of entry %0d took %0d passes", idx, model[idx].ops));
    end
  endtask

  task automatic begin_hold(mshr_idx_t idx);
    if (model[idx].holds == 0 && !model[idx].satisfied && !model[idx].error) begin
      fail($sformatf("hold of entry %0d before its need was met", idx));
    end
    if (model[idx].error) begin
      error_holds++;
    end
    // Another hold with the permission kept throughout needs a moment with no other winner
    // between the last drain and the decision
    if (model[idx].holds > 0 && model[idx].perm_gap_cycle < model[idx].drain_cycle - 2) begin
      winner_checks++;
      if (model[idx].free_hist.size() == WinnerLag + 1
          && model[idx].free_hist[0] < model[idx].drain_cycle - 1) begin
        fail($sformatf("entry %0d held its line again while another slice was the winner", idx));
      end
    end
    model[idx].holds++;
    model[idx].stay_cycle = -1;
    model[idx].step = HS_TARGETS;
    model[idx].last_slot = -1;
    model[idx].ops = 0;
    model[idx].waiting = 0;
    model[idx].paused = 0;
  endtask

  // Transient requests: fields, order and timing against the timer rules
  task automatic check_treq();
    int idx;
    int earliest;
    int slack;
    bit fresh;
    bit restart;
    // A cycle in which the output register could not take a new request
    blocked[cycle] = treq_valid && !treq_ready;
    fresh = treq_valid && (!treq_seen_prev || treq !== treq_prev);
    if (fresh) begin
      presentations++;
      blocked[cycle-1] = 1'b1;
      idx = find_line(treq.line);
      if (idx < 0) begin
        // A request loaded before its entry retired may still leave
        if (!(treq_seen_prev && treq.line == treq_prev.line)) begin
          fail($sformatf("request for line %h with no entry", treq.line));
        end
      end else begin
        restart = model[idx].satisfied;
        check_request(idx);
        if (treq.attempt == 0) begin
          // A clean miss leaves in its allocation cycle when the register is empty, or the cycle
          // after when the register frees; any other first request waits for the arbiter
          if (!restart && ((first_due[idx] >= 0 && cycle != first_due[idx]) ||
                           (cycle < model[idx].alloc_cycle + 2 && !alloc_was_clean[idx]))) begin
            fail($sformatf(
                 "first request of entry %0d at cycle %0d, allocated at %0d",
                 idx,
                 cycle,
                 model[idx].alloc_cycle
                 ));
          end
        end else begin
          earliest = model[idx].expiry + RetryLatency;
          slack = 0;
          for (int c = model[idx].expiry + 3; c <= cycle - 2; c++) begin
            if (blocked.exists(c) && blocked[c]) begin
              slack++;
            end
          end
          if (cycle < earliest || cycle - earliest - slack > int'(cfg.backoff_mask)) begin
            fail($sformatf(
                 "retry %0d of entry %0d at cycle %0d, timer ran out at %0d (slack %0d)",
                 treq.attempt,
                 idx,
                 cycle,
                 model[idx].expiry,
                 slack
                 ));
          end
          if (slack == 0 && cfg.backoff_mask == '0) begin
            exact_checks++;
          end
          retries_checked++;
          backoff_seen[cycle-earliest-slack] = 1'b1;
        end
        model[idx].presented = 1;
      end
    end
    if (treq_valid && treq_ready) begin
      idx = find_line(treq.line);
      if (idx >= 0 && model[idx].presented) begin
        model[idx].waiting = 1;
        model[idx].accept_cycle = cycle;
        model[idx].expiry = cycle + int'(cfg.timeout);
        model[idx].paused = 0;
        model[idx].attempt = treq.attempt;
        model[idx].presented = 0;
      end
    end
    treq_seen_prev = treq_valid && !treq_ready;
    treq_prev = treq;
  endtask


  task automatic check_request(int idx);
    slice_mask_t dest;
    // A request loaded the cycle the need was met still leaves, the first one included
    if (model[idx].satisfied && model[idx].satisfied_cycle >= cycle - 1
        && (treq.attempt != 0 || model[idx].holds == 0)) begin
      model[idx].waiting = 0;
      return;
    end
    if (model[idx].satisfied && model[idx].step != HS_NONE) begin
      fail($sformatf("request for entry %0d during its hold", idx));
    end
    if (treq.requester !== Self) begin
      fail("request from the wrong slice");
    end
    // The request was loaded a cycle ahead, so a need raised in that cycle is not in it yet
    if (treq.kind !== ((model[idx].need == NEED_WRITE) ? REQ_GETX : REQ_GETS)
        && !(model[idx].need_cycle == cycle - 1 && treq.kind == REQ_GETS)) begin
      fail($sformatf("request kind %0d for need %0d", treq.kind, model[idx].need));
    end
    if (model[idx].targets.size() > 0 && treq.sector !== model[idx].targets[0].sector
        && model[idx].target_cycle[0] < cycle - 1) begin
      fail("request sector is not the first target's");
    end
    if (model[idx].escalated) begin
      fail($sformatf("transient request from escalated entry %0d", idx));
    end
    if (treq.attempt == 0) begin
      if (model[idx].satisfied && permission(idx) && model[idx].state_cycle >= cycle - 3) begin
        // Permission came back in the cycle the hold decided on a new attempt, so the entry
        // holds again and the request that was already loaded still leaves
        return;
      end
      if (model[idx].satisfied) begin
        // A new attempt after a hold that found the permission gone
        if (permission(idx)) begin
          fail("new attempt while the line still has permission");
        end
        restarts++;
        model[idx].satisfied  = 0;
        model[idx].pred_first = 0;
      end
    end else if (int'(treq.attempt) != model[idx].attempt + 1 || !model[idx].waiting) begin
      fail($sformatf("request attempt %0d after attempt %0d", treq.attempt, model[idx].attempt));
    end
    dest = broadcast(treq.line);
    if (treq.attempt == 0 && model[idx].pred_first) begin
      dest = model[idx].pred_mask | (slice_mask_t'(1) << home_slice(treq.line));
    end
    if (treq.dest !== dest) begin
      fail($sformatf("request dest %b, expected %b", treq.dest, dest));
    end
    model[idx].waiting = 0;
  endtask

  // Persistent slot: the oldest escalated entry first
  task automatic check_persistent();
    int head;
    // Entries whose third attempt ran out escalate two cycles later, allocated ones at once,
    // and entries escalating together queue in index order
    for (int i = 0; i < NumMshrs; i++) begin
      if (model[i].live && model[i].waiting && model[i].attempt == MaxRetries && !model[i].paused
          && cycle == model[i].expiry + 2 && !model[i].satisfied) begin
        model[i].escalated = 1;
        model[i].was_escalated = 1;
        model[i].escalate_cycle = cycle;
        model[i].waiting = 0;
      end
      if (model[i].live && model[i].escalated && model[i].escalate_cycle == cycle) begin
        esc_order.push_back(mshr_idx_t'(i));
        esc_order_cycle.push_back(cycle);
      end
    end
    // An escalation is stale once its entry left the wait or escalated again
    while (esc_order.size() > 0
           && (!model[esc_order[0]].live || !model[esc_order[0]].escalated
               || model[esc_order[0]].escalate_cycle != esc_order_cycle[0]
               || model[esc_order[0]].persistent || model[esc_order[0]].satisfied
               || model[esc_order[0]].error)) begin
      void'(esc_order.pop_front());
      void'(esc_order_cycle.pop_front());
    end
    head = (esc_order.size() > 0) ? int'(esc_order[0]) : -1;
    if (pers_req_valid) begin
      if (head < 0) begin
        fail("persistent request with no escalated entry");
      end else if (pers_req_line !== model[head].line) begin
        fail($sformatf(
             "persistent request for %h, oldest escalated is %h", pers_req_line, model[head].line));
      end
      slot_idle = 0;
    end else if (head >= 0 && cycle > model[head].escalate_cycle + EscalateLatency + 1
                 && !pers_active) begin
      // Tickets of entries that left the wait are skipped one a cycle, mostly while the slot is
      // busy, so only a free slot counts
      slot_idle++;
      if (slot_idle > NumMshrs + 2) begin
        fail($sformatf("escalated entry %0d does not ask for the slot", head));
        slot_idle = 0;
      end
    end
    if (pers_req_valid && pers_req_ready && head >= 0) begin
      pers_active = 1;
      pers_owner  = mshr_idx_t'(head);
      pers_grants++;
      set_winner(Self, 1, model[head].line);
      model[head].persistent = 1;
      model[head].escalated  = 0;
      mark_satisfied(mshr_idx_t'(head));
      void'(esc_order.pop_front());
      void'(esc_order_cycle.pop_front());
    end
  endtask

  // Inputs of this cycle change the model at the clock edge
  // Allocation, before the request checks, since a clean miss sends in its allocation cycle
  task automatic apply_alloc();
    mshr_idx_t idx;
    if (alloc_valid) begin
      idx = free_idx;
      allocs++;
      if (!free_avail) begin
        fail("allocation with no free entry");
      end
      if (model[idx].live) begin
        fail($sformatf("free index %0d is live", idx));
      end
      clear_model(idx);
      model[idx].live = 1;
      model[idx].line = alloc_line;
      model[idx].set = alloc_set;
      model[idx].way = alloc_way;
      model[idx].need = alloc_need;
      model[idx].need_cycle = -1;
      model[idx].alloc_cycle = cycle;
      model[idx].targets.delete();
      model[idx].target_cycle.delete();
      if (alloc_target_valid) begin
        model[idx].targets.push_back(alloc_target);
        model[idx].target_cycle.push_back(cycle);
      end
      model[idx].attempt = 0;
      model[idx].drain_cycle = -10;
      model[idx].step = HS_NONE;
      // A clean miss shows its own request at once, unless the register holds another or
      // another entry waits to send. It then waits its turn behind them. The model does not
      // track which entries wait to send, so the send unit's own pick tells.
      if (alloc_clean && treq_valid && (treq.line == alloc_line) && (treq.attempt == 0)) begin
        first_due[idx] = cycle;
      end else if (alloc_clean && !treq_valid && !dut.u_send.send_found) begin
        fail("clean miss not sent in its allocation cycle");
        first_due[idx] = -1;
      end else begin
        first_due[idx] = -1;
      end
      alloc_was_clean[idx] = alloc_clean;
      if (alloc_escalate) begin
        model[idx].escalated = 1;
        model[idx].was_escalated = 1;
        model[idx].escalate_cycle = cycle + 1;
      end
      // The prediction read at P1 arrives with the allocation
      model[idx].pred_first = !alloc_escalate && pred_hit;
      model[idx].pred_mask  = pred_dest;
    end
  endtask

  task automatic apply_inputs();
    mshr_idx_t idx;
    bit resumed[NumMshrs];
    if (tgt_valid) begin
      model[tgt_idx].targets.push_back(tgt);
      model[tgt_idx].target_cycle.push_back(cycle);
    end
    if (need_write_valid) begin
      model[need_write_idx].need = NEED_WRITE;
      model[need_write_idx].need_cycle = cycle;
      mark_satisfied(need_write_idx);
    end
    if (hold_done_valid && bypass_now) begin
      bypasses++;
      if (model[hold_done_idx].served[0] || model[hold_done_idx].outstanding[0]) begin
        fail($sformatf("first target of entry %0d offered to the fill twice", hold_done_idx));
      end
      model[hold_done_idx].served[0] = 1;
      model[hold_done_idx].served_cycle[0] = cycle;
    end else if (hold_done_valid && !drain_report) begin
      model[hold_done_idx].outstanding[hold_done_slot] = 0;
      if (!hold_done_served && model[hold_done_idx].stay_cycle < 0) begin
        model[hold_done_idx].stay_cycle = cycle;
      end
      if (hold_done_served) begin
        // Targets are answered in the order they joined
        for (int k = 0; k < int'(hold_done_slot); k++) begin
          if (!model[hold_done_idx].served[k]) begin
            fail($sformatf(
                 "entry %0d served target %0d ahead of target %0d", hold_done_idx, hold_done_slot, k
                 ));
          end
        end
        model[hold_done_idx].served[hold_done_slot] = 1;
        model[hold_done_idx].served_cycle[hold_done_slot] = cycle;
      end
    end
    if (memerr_valid && model[memerr_idx].live && model[memerr_idx].step == HS_NONE
        && !model[memerr_idx].satisfied) begin
      model[memerr_idx].error = 1;
      model[memerr_idx].waiting = 0;
      model[memerr_idx].escalated = 0;
      model[memerr_idx].satisfied = 1;
      model[memerr_idx].satisfied_cycle = cycle;
    end else if (memerr_valid && restart_due(memerr_idx)) begin
      // The error ends a new attempt even before its request leaves, but the testbench cannot
      // see when the hold decided on that attempt, so the next hold op settles it
      model[memerr_idx].error_unseen = 1;
    end
    // End a hold that was already running before a new MEMWAIT can start one. A reply in the
    // cycle of its own MEMWAIT is impossible, so that MEMWAIT holds the timer past it.
    resumed = '{default: 0};
    foreach (model[i]) begin
      if (model[i].paused && ((memdone_valid && memdone_idx == i) || (state_valid && state_idx == i)))
      begin
        model[i].expiry += cycle - model[i].pause_start;
        model[i].paused = 0;
        resumed[i] = 1;
      end
    end
    if (memwait_valid && !resumed[memwait_idx]) begin
      idx = memwait_idx;
      if (model[idx].waiting && model[idx].attempt == 0 && !model[idx].paused
          && cycle > model[idx].accept_cycle && cycle < model[idx].expiry) begin
        model[idx].paused = 1;
        model[idx].pause_start = cycle;
      end
    end
    if (state_valid) begin
      idx = state_idx;
      model[idx].state_cycle = cycle;
      model[idx].has_read = (state.tokens != 0) && state.data_valid;
      model[idx].has_all = (state.tokens == Tokens) && state.data_valid;
      mark_satisfied(idx);
    end
  endtask


  task automatic check_status();
    busy_expected = 0;
    foreach (model[i]) begin
      busy_expected += model[i].live;
    end
    if (busy_count !== (MshrIdxW + 1)'(busy_expected)) begin
      fail($sformatf("busy count %0d, expected %0d", busy_count, busy_expected));
    end
    if (free_avail && model[free_idx].live) begin
      fail($sformatf("free index %0d is live", free_idx));
    end
  endtask

  // Scenario helpers
  task automatic do_alloc(line_t line, need_e need, bit escalate, bit with_target,
                          output mshr_idx_t idx);
    alloc_taken = 0;
    act_alloc = 1;
    act_alloc_line = line;
    act_alloc_set = set_index(line);
    act_alloc_way = way_t'($urandom_range(0, Ways - 1));
    act_alloc_need = need;
    act_alloc_escalate = escalate;
    act_alloc_target = with_target;
    act_alloc_tgt = random_target();
    act_alloc_clean = next_alloc_clean;
    next_alloc_clean = 0;
    keep_alloc = 1;
    while (!alloc_taken) begin
      step();
    end
    keep_alloc = 0;
    idx = alloc_taken_idx;
  endtask

  task automatic give_state(mshr_idx_t idx, int tokens, bit data_valid);
    act_state = 1;
    act_state_idx = idx;
    act_state_data = tag_state(tokens, data_valid);
  endtask

  task automatic wait_retired(mshr_idx_t idx, int limit);
    int start;
    start = cycle;
    while (model[idx].live && cycle - start < limit) begin
      step();
    end
    if (model[idx].live) begin
      fail($sformatf("entry %0d did not retire within %0d cycles", idx, limit));
    end
  endtask

  task automatic wait_request(line_t line, int attempt, int limit, output int when);
    int start;
    start = cycle;
    when  = -1;
    while (cycle - start < limit) begin
      step();
      if (treq_valid && treq_ready && treq.line == line && int'(treq.attempt) == attempt) begin
        when = cycle;
        return;
      end
    end
    fail($sformatf("no request attempt %0d for %h within %0d cycles", attempt, line, limit));
  endtask

  task automatic settle(int limit);
    int start;
    start = cycle;
    while ((busy_expected != 0 || done_queue.size() != 0) && cycle - start < limit) begin
      foreach (model[i]) begin
        if (model[i].live && !model[i].satisfied && !act_state && $urandom_range(0, 3) == 0) begin
          give_state(mshr_idx_t'(i), Tokens, 1);
        end
      end
      step();
    end
    if (busy_expected != 0) begin
      fail($sformatf("%0d entries still busy after %0d cycles", busy_expected, limit));
    end
  endtask

  // Scenarios

  // Send events and the same requests classed by the counter rules, from the ring stop's side
  int events_first;
  int events_retry;
  int events_unicast;
  int port_first;
  int port_retry;
  int port_unicast;
  line_t port_lines[$];

  always @(posedge clk) begin
    if (rst_n) begin
      events_first <= events_first + int'(events.req_first);
      events_retry <= events_retry + int'(events.req_retry);
      events_unicast <= events_unicast + int'(events.pred_unicast);
    end
  end

  task automatic count_sends();
    bit seen;
    if (treq_valid && treq_ready) begin
      seen = 0;
      foreach (port_lines[k]) begin
        seen |= (port_lines[k] == treq.line);
      end
      if (treq.attempt == 0 && !seen) begin
        port_first++;
        port_lines.push_back(treq.line);
        if ($countones(treq.dest) < NumSlices - 1) begin
          port_unicast++;
        end
      end else begin
        port_retry++;
      end
    end
  endtask

  // A request still in the register when its entry retires, and the entry's next owner
  task automatic test_stale();
    mshr_idx_t idx;
    mshr_idx_t again;
    line_t old_line;
    line_t new_line;
    int settled;
    cfg.timeout = 200;
    cfg.backoff_mask = '0;
    for (int round = 0; round < 4; round++) begin
      $display("mshr: stale, round %0d, request held in the register while its entry retires",
               round);
      treq_ready_pct = 0;
      old_line = random_line();
      do_alloc(old_line, NEED_READ, 0, 1, idx);
      run(3);
      if (!treq_valid || treq.line !== old_line) begin
        fail("first request is not waiting at the ring stop");
      end
      give_state(idx, 1, 1);
      wait_retired(idx, 100);

      // Allocate the same entry to a predicted line once it is free again
      $display("mshr: stale, entry %0d allocated again with a prediction", idx);
      run(5);
      do begin
        new_line = random_line();
      end while (home_slice(new_line) == Self);
      // Predict a holder that keeps the set smaller than a broadcast, which in a three-slice build
      // only the home itself does
      act_pred = 1;
      act_pred_holder = home_slice(new_line);
      for (int step_count = 1; step_count < NumSlices && NumSlices > 3; step_count++) begin
        act_pred_holder = slice_id_t'((int'(home_slice(new_line)) + step_count + round) % NumSlices);
        if (act_pred_holder != Self && act_pred_holder != home_slice(new_line)) begin
          break;
        end
      end
      do_alloc(new_line, NEED_READ, 0, 1, again);
      if (again != idx) begin
        fail($sformatf("allocation took entry %0d, expected %0d", again, idx));
      end
      events_first = 0;
      events_retry = 0;
      events_unicast = 0;
      port_first = 0;
      port_retry = 0;
      port_unicast = 0;
      port_lines.delete();
      treq_ready_pct = 100;
      settled = cycle;
      while (cycle - settled < 40) begin
        step();
        count_sends();
      end

      // Count every request the ring stop took by the rules of the performance counters
      $display("mshr: stale, %0d first, %0d retries, %0d predicted taken; events %0d, %0d, %0d",
               port_first, port_retry, port_unicast, events_first, events_retry, events_unicast);
      if (port_first != 1 || port_unicast != 1 || port_lines[0] !== new_line) begin
        fail("the new line's predicted first request did not leave alone");
      end
      if (events_first != port_first || events_retry != port_retry
          || events_unicast != port_unicast) begin
        fail("send events do not match the requests taken");
      end
      give_state(idx, 1, 1);
      wait_retired(idx, 100);
      run(5);
    end
  endtask

  // Every entry waits to send while a slow ring stop takes one request at a time, and each sent
  // entry retires and is allocated again to a new line. Each entry must be sent before any other
  // is sent twice, and a clean miss must not overtake entries already waiting.
  task automatic test_fair(int cycles);
    int sends;
    int waits_from[NumMshrs];
    int worst;
    int idx;
    mshr_idx_t ready_queue[$];
    int allocated;
    cfg.timeout = '1;
    cfg.backoff_mask = '0;
    treq_ready_pct = 25;
    sends = 0;
    worst = 0;
    allocated = 0;
    $display("mshr: fair, %0d cycles with the ring stop taking a request in every four cycles",
             cycles);
    for (int start = cycle; cycle - start < cycles;) begin
      // Offer a new line whenever the last one was taken, every third a clean miss
      if (!keep_alloc || alloc_taken) begin
        alloc_taken = 0;
        act_alloc = 1;
        act_alloc_line = random_line();
        act_alloc_set = set_index(act_alloc_line);
        act_alloc_way = way_t'($urandom_range(0, Ways - 1));
        act_alloc_need = NEED_READ;
        act_alloc_escalate = 0;
        act_alloc_target = 1;
        act_alloc_tgt = random_target();
        act_alloc_clean = (allocated % 3 == 2);
        keep_alloc = 1;
      end
      if (ready_queue.size() > 0 && !act_state) begin
        give_state(ready_queue.pop_front(), 1, 1);
      end
      step();
      if (alloc_taken) begin
        waits_from[alloc_taken_idx] = sends;
        allocated++;
      end

      // Count the requests sent for others while an entry waits for its first
      if (treq_valid && treq_ready) begin
        idx = find_line(treq.line);
        if (idx >= 0 && treq.attempt == 0 && !model[idx].satisfied) begin
          if (sends - waits_from[idx] > worst) begin
            worst = sends - waits_from[idx];
          end
          if (sends - waits_from[idx] > NumMshrs - 1) begin
            fail($sformatf("entry %0d sent after %0d requests of others", idx,
                           sends - waits_from[idx]));
          end
          ready_queue.push_back(mshr_idx_t'(idx));
        end
        sends++;
      end
    end
    keep_alloc = 0;
    act_alloc = 0;
    $display("mshr: fair, %0d allocations, %0d requests, at most %0d sent ahead of an entry",
             allocated, sends, worst);
    if (allocated < 4 * NumMshrs) begin
      fail($sformatf("only %0d allocations", allocated));
    end
    treq_ready_pct = 100;
    settle(4000);
  endtask

  // Exact timer, backoff, retry and escalation timing for one entry at a time
  task automatic test_timing();
    mshr_idx_t idx;
    line_t line;
    int accepted[3];
    int when;
    int memwait_at;
    int memdone_at;
    int values;
    cfg.timeout = 40;
    cfg.backoff_mask = '0;
    treq_ready_pct = 100;
    pers_ready_pct = 100;

    // Plain retries and escalation
    $display("mshr: timing, plain retries and escalation");
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    wait_request(line, 0, 10, accepted[0]);
    if (accepted[0] != model[idx].alloc_cycle + 2) begin
      fail("first request did not leave two cycles after allocation");
    end
    wait_request(line, 1, 200, accepted[1]);
    wait_request(line, 2, 200, accepted[2]);
    if (accepted[1] - accepted[0] != 40 + RetryLatency || accepted[2] - accepted[1] != 40 + RetryLatency) begin
      fail($sformatf("retries at %0d and %0d after %0d", accepted[1], accepted[2], accepted[0]));
    end
    while (!pers_req_valid && cycle < accepted[2] + 200) begin
      step();
    end
    if (cycle != accepted[2] + 40 + EscalateLatency) begin
      fail($sformatf("escalated at cycle %0d, last request at %0d", cycle, accepted[2]));
    end
    run(3);
    give_state(idx, Tokens - 1, 1);
    run(3);
    if (model[idx].step != HS_NONE || model[idx].holds != 0) begin
      fail("persistent request held with fewer than all tokens");
    end
    give_state(idx, Tokens, 1);
    wait_retired(idx, 200);

    // The timer stops from MEMWAIT until memory answers, in the first attempt only
    $display("mshr: timing, MEMWAIT in the first attempt");
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    wait_request(line, 0, 10, accepted[0]);
    run(10);
    act_memwait = 1;
    act_memwait_idx = idx;
    memwait_at = cycle + 1;
    run(57);
    act_memdone = 1;
    act_memdone_idx = idx;
    memdone_at = cycle + 1;
    wait_request(line, 1, 400, accepted[1]);
    if (accepted[1] - accepted[0] != 40 + (memdone_at - memwait_at) + RetryLatency) begin
      fail($sformatf(
           "held retry at %0d, first at %0d, held %0d cycles",
           accepted[1],
           accepted[0],
           memdone_at - memwait_at
           ));
    end
    run(5);
    act_memwait = 1;
    act_memwait_idx = idx;
    run(20);
    act_memdone = 1;
    act_memdone_idx = idx;
    wait_request(line, 2, 400, accepted[2]);
    if (accepted[2] - accepted[1] != 40 + RetryLatency) begin
      fail("MEMWAIT held the timer in a later attempt");
    end
    give_state(idx, 2, 1);
    wait_retired(idx, 200);

    // A line state update while held counts as memory's reply
    $display("mshr: timing, state update ends the MEMWAIT hold");
    line = random_line();
    do_alloc(line, NEED_WRITE, 0, 1, idx);
    wait_request(line, 0, 10, accepted[0]);
    run(3);
    act_memwait = 1;
    act_memwait_idx = idx;
    memwait_at = cycle + 1;
    run(30);
    give_state(idx, 2, 1);
    memdone_at = cycle + 1;
    wait_request(line, 1, 400, accepted[1]);
    if (accepted[1] - accepted[0] != 40 + (memdone_at - memwait_at) + RetryLatency) begin
      fail("state update did not resume the timer");
    end
    give_state(idx, Tokens, 1);
    wait_retired(idx, 200);

    // Backoff spreads retries over the mask
    $display("mshr: timing, random backoff");
    cfg.backoff_mask = 5'h1f;
    backoff_seen.delete();
    for (int round = 0; round < 24; round++) begin
      line = random_line();
      do_alloc(line, NEED_READ, 0, 1, idx);
      wait_request(line, 0, 10, accepted[0]);
      wait_request(line, 1, 200, accepted[1]);
      if (accepted[1] - accepted[0] < 40 + RetryLatency || accepted[1] - accepted[0] > 40 + RetryLatency + 31) begin
        fail($sformatf("backoff out of range: %0d", accepted[1] - accepted[0] - 40 - RetryLatency));
      end
      give_state(idx, 1, 1);
      wait_retired(idx, 200);
    end
    values = backoff_seen.num();
    if (values < 6) begin
      fail($sformatf("backoff took only %0d values", values));
    end
    cfg.backoff_mask = '0;

    // A clean miss leaves in its allocation cycle, and its timer runs from there
    $display("mshr: timing, clean miss sent at allocation");
    line = random_line();
    next_alloc_clean = 1;
    do_alloc(line, NEED_READ, 0, 1, idx);
    if (model[idx].accept_cycle != model[idx].alloc_cycle) begin
      fail("clean miss did not leave in its allocation cycle");
    end
    wait_request(line, 1, 200, accepted[1]);
    if (accepted[1] - model[idx].alloc_cycle != 40 + RetryLatency) begin
      fail($sformatf("clean miss retried at %0d, sent at %0d", accepted[1], model[idx].alloc_cycle));
    end
    give_state(idx, 1, 1);
    wait_retired(idx, 200);

    // A predicted holder gets the first attempt, later ones go to everyone
    $display("mshr: timing, predicted first attempt");
    line = random_line();
    act_pred = 1;
    act_pred_holder = slice_id_t'((Self + 2) % NumSlices);
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    wait_request(line, 1, 200, accepted[1]);
    give_state(idx, 1, 1);
    wait_retired(idx, 200);

    // A reissued parked request escalates at once
    $display("mshr: timing, escalation at allocation");
    line = random_line();
    do_alloc(line, NEED_WRITE, 1, 0, idx);
    step();
    when = cycle;
    while (!pers_req_valid && cycle < when + 20) begin
      step();
    end
    if (!pers_req_valid || cycle > when + EscalateLatency) begin
      fail("escalation at allocation is late");
    end
    run(4);
    give_state(idx, Tokens, 1);
    wait_retired(idx, 200);

    // Lines homed here carry this slice's bit
    $display("mshr: timing, requests for lines homed here");
    for (int tries = 0; tries < 1000; tries++) begin
      line = random_line();
      if (home_slice(line) == Self) begin
        break;
      end
    end
    do_alloc(line, NEED_READ, 0, 1, idx);
    wait_request(line, 0, 10, accepted[0]);
    give_state(idx, 1, 1);
    wait_retired(idx, 200);
  endtask

  // Hold sequencing, outcomes, the pass bound, new attempts and errors
  task automatic test_hold();
    mshr_idx_t idx;
    mshr_idx_t other;
    line_t line;
    int when;
    cfg.timeout = 200;
    cfg.backoff_mask = '0;
    treq_ready_pct = 100;
    pers_ready_pct = 100;

    // Eight targets under backpressure, some of them stay
    $display("mshr: hold, eight targets with backpressure");
    hold_ready_pct = 40;
    serve_pct = 60;
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    for (int k = 1; k < TargetsPerMshr; k++) begin
      act_tgt = 1;
      act_tgt_idx = idx;
      act_tgt_data = random_target();
      step();
    end
    give_state(idx, 1, 1);
    wait_retired(idx, 2000);
    if (model[idx].holds < 2) begin
      fail("no second hold after targets stayed");
    end

    // First target answered by the fill is not replayed
    $display("mshr: hold, first target served by the fill");
    hold_ready_pct = 100;
    serve_pct = 100;
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    act_tgt = 1;
    act_tgt_idx = idx;
    act_tgt_data = random_target();
    step();
    // The fill satisfies the entry and answers the first target in the same pass
    act_lkp = 1;
    act_lkp_line = line;
    act_lkp_set = set_index(line);
    act_lkp_bypass = 1;
    run(3);
    give_state(idx, 2, 1);
    step();
    if (!model[idx].served[0]) begin
      fail("first target not taken by the fill");
    end
    wait_retired(idx, 300);

    // Permission lost after a hold with a target left: a new attempt
    $display("mshr: hold, permission lost before the last target");
    serve_pct = 0;
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    give_state(idx, 1, 1);
    while (model[idx].holds == 0 || model[idx].step != HS_NONE) begin
      step();
    end
    give_state(idx, 0, 0);
    serve_pct = 100;
    wait_request(line, 0, 100, when);
    run(5);
    give_state(idx, 1, 1);
    wait_retired(idx, 300);
    if (restarts == 0) begin
      fail("no new attempt after the permission was lost");
    end

    // Permission lost after a persistent request: a new transient attempt
    $display("mshr: hold, permission lost after a persistent request");
    serve_pct = 0;
    line = random_line();
    do_alloc(line, NEED_READ, 1, 1, idx);
    while (!model[idx].persistent) begin
      step();
    end
    give_state(idx, Tokens, 1);
    while (model[idx].holds == 0 || model[idx].step != HS_NONE) begin
      step();
    end
    give_state(idx, 0, 0);
    serve_pct = 100;
    events_first = 0;
    events_retry = 0;
    wait_request(line, 0, 100, when);
    run(4);
    if (events_first != 0 || events_retry != 1) begin
      fail($sformatf("new attempt after a persistent start counted as %0d first attempts and %0d retries",
                     events_first, events_retry));
    end
    give_state(idx, 1, 1);
    wait_retired(idx, 300);

    // A target that joins after the target phase keeps the parked requests waiting
    $display("mshr: hold, target joins before the parked phase");
    line = random_line();
    do_alloc(line, NEED_WRITE, 0, 0, idx);
    give_state(idx, Tokens, 1);
    when = cycle;
    // An entry with no target goes from the pick straight to its parked requests
    while (dut.u_hold.state_q != 2 && dut.u_hold.state_q != 3 && cycle < when + 50) begin
      step();
    end
    act_tgt = 1;
    act_tgt_idx = idx;
    act_tgt_data = random_target();
    step();
    wait_retired(idx, 300);
    if (model[idx].holds < 2) begin
      fail("a target that joined late did not get a hold of its own");
    end

    // A store parks behind a read miss: the need becomes write
    $display("mshr: hold, need raised to write");
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    act_need_write = 1;
    act_need_write_idx = idx;
    run(3);
    give_state(idx, 1, 1);
    run(20);
    if (model[idx].holds != 0) begin
      fail("write need met by a read permission");
    end
    give_state(idx, Tokens, 1);
    wait_retired(idx, 300);

    // Need raised during the hold: the read is served, then a write attempt
    $display("mshr: hold, need raised during the hold");
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    give_state(idx, 1, 1);
    while (model[idx].holds == 0) begin
      step();
    end
    act_need_write = 1;
    act_need_write_idx = idx;
    wait_request(line, 0, 100, when);
    if (treq.kind != REQ_GETX) begin
      fail("new attempt after a raised need is not a GETX");
    end
    give_state(idx, Tokens, 1);
    wait_retired(idx, 300);

    // Memory read error ends the wait with error replays
    $display("mshr: hold, memory read error");
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    act_tgt = 1;
    act_tgt_idx = idx;
    act_tgt_data = random_target();
    step();
    act_memwait = 1;
    act_memwait_idx = idx;
    run(10);
    act_memerr = 1;
    act_memerr_idx = idx;
    wait_retired(idx, 300);
    if (error_holds == 0) begin
      fail("no error hold");
    end

    // Error during a persistent request ends it
    $display("mshr: hold, error ends a persistent request");
    line = random_line();
    do_alloc(line, NEED_WRITE, 1, 1, idx);
    while (!model[idx].persistent) begin
      step();
    end
    run(5);
    act_memerr = 1;
    act_memerr_idx = idx;
    wait_retired(idx, 300);

    // Two escalated entries take the slot in order
    $display("mshr: hold, oldest escalated entry first");
    line = random_line();
    do_alloc(line, NEED_WRITE, 1, 1, idx);
    step();
    do_alloc(random_line(), NEED_WRITE, 1, 1, other);
    run(5);
    if (!model[idx].persistent || model[other].persistent) begin
      fail("the slot did not go to the oldest escalated entry");
    end
    give_state(other, Tokens, 1);
    run(10);
    give_state(idx, Tokens, 1);
    wait_retired(idx, 300);
    wait_retired(other, 300);
  endtask

  // Start a read entry with some targets, give it the line and wait for the end of its hold
  task automatic yield_setup(line_t line, int stay_slot, output mshr_idx_t idx);
    int start;
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    for (int k = 1; k < ((TargetsPerMshr < 3) ? TargetsPerMshr : 3); k++) begin
      act_tgt = 1;
      act_tgt_idx = idx;
      act_tgt_data = random_target();
      step();
    end
    force_stay_slot = stay_slot;
    force_stays = 1;
    give_state(idx, 1, 1);
    start = cycle;
    while ((model[idx].holds == 0 || model[idx].step != HS_NONE) && cycle < start + 100) begin
      step();
    end
    if (model[idx].holds != 1) begin
      fail("no hold after the line arrived");
    end
    for (int k = stay_slot; k < model[idx].targets.size(); k++) begin
      if (model[idx].served[k]) begin
        fail($sformatf("target %0d served in a hold whose target %0d stayed", k, stay_slot));
      end
    end
  endtask

  // Watch an entry for a while: no hold and no request while it yields
  task automatic expect_yield(mshr_idx_t idx, int cycles);
    int start;
    start = cycle;
    while (cycle < start + cycles) begin
      step();
      if (model[idx].holds != 1) begin
        fail($sformatf("entry %0d held its line again while another slice is the winner", idx));
        return;
      end
      if (treq_valid && treq.line == model[idx].line) begin
        fail($sformatf("entry %0d started a new attempt while it kept its line", idx));
        return;
      end
    end
  endtask

  // Persistent winners elsewhere and the order of targets after one stays
  task automatic test_yield();
    mshr_idx_t idx;
    line_t line;
    int when;
    int takes;
    int restarts_before;
    int lower;
    int higher;
    cfg.timeout = 300;
    cfg.backoff_mask = '0;
    hold_ready_pct = 100;
    treq_ready_pct = 100;
    pers_ready_pct = 100;
    serve_pct = 100;
    lower = 0;
    higher = int'(Self) + 1;

    $display("mshr: yield, a target stays while a lower slice is the winner");
    line = random_line();
    set_winner(lower, 1, line);
    yield_setup(line, 0, idx);
    expect_yield(idx, 40);
    // The forward finds the line out of its hold and takes it, and a new attempt follows
    takes = pfwd_takes;
    act_lkp = 1;
    act_lkp_line = line;
    act_lkp_set = set_index(line);
    act_lkp_pfwd = 1;
    wait_request(line, 0, 40, when);
    if (pfwd_takes != takes + 1) begin
      fail("the persistent forward found the line held");
    end
    give_state(idx, 1, 1);
    wait_retired(idx, 300);
    set_winner(lower, 0, '0);

    $display("mshr: yield, the winner leaves before it takes the line");
    line = random_line();
    set_winner(lower, 1, line);
    restarts_before = restarts;
    yield_setup(line, 0, idx);
    expect_yield(idx, 40);
    set_winner(lower, 0, '0);
    wait_retired(idx, 100);
    if (model[idx].holds != 2 || restarts != restarts_before) begin
      fail($sformatf(
           "%0d holds and %0d new attempts after the winner left",
           model[idx].holds,
           restarts - restarts_before
           ));
    end

    $display("mshr: yield, a higher slice is the winner while this slice has no entry");
    line = random_line();
    set_winner(higher, 1, line);
    yield_setup(line, 0, idx);
    expect_yield(idx, 30);
    set_winner(higher, 0, '0);
    wait_retired(idx, 100);

    $display("mshr: yield, this slice is the winner ahead of a higher slice");
    line = random_line();
    set_winner(int'(Self), 1, line);
    set_winner(higher, 1, line);
    yield_setup(line, 0, idx);
    wait_retired(idx, 40);
    if (model[idx].holds != 2) begin
      fail("entry did not hold its line again while this slice is the winner");
    end
    set_winner(int'(Self), 0, '0);
    set_winner(higher, 0, '0);

    $display("mshr: yield, a lower slice is the winner of another line");
    line = random_line();
    set_winner(lower, 1, line ^ line_t'(1));
    yield_setup(line, 0, idx);
    wait_retired(idx, 40);
    if (model[idx].holds != 2) begin
      fail("entry yielded to the winner of another line");
    end
    set_winner(lower, 0, '0);

    $display("mshr: yield, the winner arrives during the hold");
    line = random_line();
    do_alloc(line, NEED_READ, 0, 1, idx);
    step();
    force_stay_slot = 0;
    force_stays = 1;
    give_state(idx, 1, 1);
    while (model[idx].holds == 0) begin
      step();
    end
    set_winner(lower, 1, line);
    while (model[idx].step != HS_NONE) begin
      step();
    end
    expect_yield(idx, 30);
    set_winner(lower, 0, '0);
    wait_retired(idx, 100);

    if (TargetsPerMshr > 3) begin
      $display("mshr: yield, targets after a stayed one wait for it");
      line = random_line();
      yield_setup(line, 2, idx);
      if (!model[idx].served[0] || !model[idx].served[1]) begin
        fail("targets ahead of the stayed one were not served");
      end
      wait_retired(idx, 100);
    end
    force_stays = 0;
  endtask

  // Random traffic on every port
  task automatic test_random(int cycles);
    int pick;
    int slice;
    int live_count;
    line_t pool[24];
    for (int i = 0; i < 24; i++) begin
      pool[i] = random_line();
    end
    cfg.timeout = TimeoutW'($urandom_range(30, 80));
    cfg.backoff_mask = 5'h1f;
    hold_ready_pct = 70;
    treq_ready_pct = 60;
    pers_ready_pct = 50;
    serve_pct = 80;
    $display("mshr: random, timeout %0d", cfg.timeout);
    for (int c = 0; c < cycles; c++) begin
      // Lookups every other cycle, often on lines being allocated
      if ($urandom_range(0, 1) == 0) begin
        act_lkp = 1;
        act_lkp_line = pool[$urandom_range(0, 23)];
        act_lkp_set = set_index(act_lkp_line);
      end
      pick = $urandom_range(0, 99);
      if (pick < 8) begin
        act_alloc_line = pool[$urandom_range(0, 23)];
        if (find_line(act_alloc_line) < 0) begin
          act_alloc = 1;
          act_alloc_set = set_index(act_alloc_line);
          act_alloc_way = way_t'($urandom_range(0, Ways - 1));
          act_alloc_need = ($urandom_range(0, 2) == 0) ? NEED_WRITE : NEED_READ;
          act_alloc_escalate = ($urandom_range(0, 15) == 0);
          act_alloc_target = ($urandom_range(0, 7) != 0);
          act_alloc_tgt = random_target();
          // Some allocations come marked as clean misses, whose request may leave at once
          act_alloc_clean = ($urandom_range(0, 1) == 1);
          if ($urandom_range(0, 1) == 0) begin
            act_lkp = 1;
            act_lkp_line = act_alloc_line;
            act_lkp_set = act_alloc_set;
          end
        end
      end
      if (act_alloc && !act_alloc_escalate && $urandom_range(0, 3) == 0) begin
        act_pred = 1;
        act_pred_holder = slice_id_t'($urandom_range(0, NumSlices - 1));
        if (act_pred_holder == Self) begin
          act_pred = 0;
        end
      end
      // Loads and stores to busy lines join or park through a lookup
      pick = $urandom_range(0, NumMshrs - 1);
      if (model[pick].live && !act_lkp && $urandom_range(0, 3) == 0) begin
        act_lkp = 1;
        act_lkp_line = model[pick].line;
        act_lkp_set = model[pick].set;
        act_lkp_merge = 1;
        act_lkp_store = ($urandom_range(0, 15) == 0);
        act_lkp_bypass = ($urandom_range(0, 3) == 0);
      end
      // Other slices activate and deactivate persistent requests, mostly on busy lines
      if ($urandom_range(0, 149) == 0) begin
        slice = $urandom_range(0, NumSlices - 1);
        pick  = $urandom_range(0, NumMshrs - 1);
        if (slice != int'(Self)) begin
          set_winner(slice, !pt_table[slice].valid,
                     model[pick].live ? model[pick].line : pool[$urandom_range(0, 23)]);
        end
      end
      // Persistent forwards look for lines whose winner is another slice
      pick = $urandom_range(0, NumMshrs - 1);
      if (model[pick].live && !act_lkp && $urandom_range(0, 2) == 0) begin
        if (other_winner(model[pick].line)) begin
          act_lkp = 1;
          act_lkp_line = model[pick].line;
          act_lkp_set = model[pick].set;
          act_lkp_pfwd = 1;
        end
      end
      pick = $urandom_range(0, NumMshrs - 1);
      if (model[pick].live && $urandom_range(0, 9) == 0) begin
        case ($urandom_range(
            0, 5
        ))
          0: begin
            // Tokens only arrive while the line is held
            if (!model[pick].satisfied) begin
              give_state(mshr_idx_t'(pick), $urandom_range(1, Tokens), 1);
            end
          end
          1: give_state(mshr_idx_t'(pick), Tokens, 1);
          2: begin
            act_memwait = 1;
            act_memwait_idx = mshr_idx_t'(pick);
          end
          3: begin
            act_memdone = 1;
            act_memdone_idx = mshr_idx_t'(pick);
          end
          4: begin
            if ($urandom_range(0, 7) == 0) begin
              act_memerr = 1;
              act_memerr_idx = mshr_idx_t'(pick);
            end
          end
          default: begin
            if (model[pick].step == HS_NONE && model[pick].holds > 0 && !model[pick].satisfied) begin
              give_state(mshr_idx_t'(pick), 0, 0);
            end
          end
        endcase
      end
      step();
      yields_seen += $countones(dut.yielding & ~yielding_prev);
      yielding_prev = dut.yielding;
      if (c % 5000 == 0) begin
        live_count = 0;
        foreach (model[i]) begin
          live_count += model[i].live;
        end
        $display("mshr: cycle %0d, %0d allocated, %0d retired, %0d live, %0d hold ops", cycle,
                 allocs, retires, live_count, hold_ops);
      end
    end
    serve_pct = 100;
    hold_ready_pct = 100;
    treq_ready_pct = 100;
    pers_ready_pct = 100;
    // Other slices' requests end, so every yielding entry can finish
    for (int i = 0; i < NumSlices; i++) begin
      if (i != int'(Self)) begin
        set_winner(i, 0, '0);
      end
    end
    settle(20000);
    $display("mshr: %0d yields to another winner, %0d lines taken by forwards", yields_seen,
             pfwd_takes);
    if (yields_seen == 0 || pfwd_takes == 0) begin
      fail("random traffic never yielded a line to another winner");
    end
  endtask

  // Allocation, lookup and retirement in the same cycles
  task automatic test_cam();
    mshr_idx_t idx;
    line_t line;
    cfg.timeout = 1000;
    cfg.backoff_mask = '0;
    hold_ready_pct = 100;
    treq_ready_pct = 100;
    pers_ready_pct = 100;
    serve_pct = 100;
    $display("mshr: cam, lookups around allocation and retirement");
    for (int round = 0; round < 200; round++) begin
      line = random_line();
      // Look up the line in each of the three cycles around its allocation
      act_lkp = 1;
      act_lkp_line = line;
      act_lkp_set = set_index(line);
      step();
      act_lkp = 1;
      act_lkp_line = line;
      act_lkp_set = set_index(line);
      do_alloc(line, NEED_READ, 0, 1, idx);
      step();
      act_lkp = 1;
      act_lkp_line = line;
      act_lkp_set = set_index(line);
      step();
      give_state(idx, 1, 1);
      // Look it up every cycle until it retires
      while (model[idx].live) begin
        act_lkp = 1;
        act_lkp_line = line;
        act_lkp_set = set_index(line);
        step();
      end
      run(2);
    end
    // Fill every entry, then drain
    $display("mshr: cam, all entries busy");
    for (int i = 0; i < NumMshrs; i++) begin
      do_alloc(random_line(), NEED_READ, 0, 1, idx);
    end
    step();
    if (free_avail) begin
      fail("free entry reported with every entry busy");
    end
    settle(5000);
  endtask

  initial begin
    scenario = process::self();
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    mem_ready = 1'b0;
    cfg = '0;
    cfg.timeout = TimeoutW'(DefaultTimeout);
    cfg.backoff_mask = '1;
    cfg.predictor_en = 1'b1;
    clear_actions();
    park_due = -1;
    first_expected = 0;
    lookup_pipe[0].valid = 0;
    lookup_pipe[1].valid = 0;
    pers_active = 0;
    busy_expected = 0;
    treq_seen_prev = 0;
    hold_ready_pct = 100;
    treq_ready_pct = 100;
    pers_ready_pct = 100;
    serve_pct = 100;
    park_delay_max = 6;
    pt_table = '0;
    force_stay_slot = -1;
    force_stays = 0;
    yields_seen = 0;
    yielding_prev = '0;
    pfwd_takes = 0;
    winner_checks = 0;
    foreach (model[i]) begin
      model[i].live = 0;
    end
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    mem_ready = 1'b1;
    $display("mshr: test %s, slice %0d, %0d entries of %0d targets", test_name, Self, NumMshrs,
             TargetsPerMshr);

    case (test_name)
      "timing": test_timing();
      "hold": test_hold();
      "cam": test_cam();
      "yield": test_yield();
      "stale": test_stale();
      "fair": test_fair(6000);
      default: test_random(60000);
    endcase
    run(20);

    $display(
        "mshr: %0d allocated, %0d retired, %0d hold ops, %0d lookups (%0d hits), %0d first targets",
        allocs, retires, hold_ops, lookups_checked, lookup_hits, first_checked);
    $display(
        "mshr: %0d requests, %0d retries timed (%0d exact), %0d grants, %0d error holds, %0d new attempts",
        presentations, retries_checked, exact_checks, pers_grants, error_holds, restarts);
    $display("mshr: %0d later holds checked against the winner", winner_checks);
    if (allocs == 0 || retires != allocs) begin
      fail($sformatf("%0d allocations against %0d retirements", allocs, retires));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Run one cycle for step
  // Keep this block after the scenario's initial block, because processes are seeded in source
  // order, and draw from the scenario's random state, so that a seed gives one stream whichever
  // process makes the draw.
  always @(cycle_start) begin
    process::self().set_randstate(scenario.get_randstate());
    cycle++;
    drive();
    #1;
    observe();
    clear_actions();
    scenario.set_randstate(process::self().get_randstate());
    cycle_busy = 1'b0;
  end

endmodule
