// Write-combining buffer testbench

module bhr_wcb_tb;
  import bhr_pkg::*;

  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned NumLines = 3 * WcbEntries / 2;
  localparam int unsigned AckSlots = 4;
  localparam int unsigned WaitCycles = 256;
  localparam int unsigned DrainCycles = 8;

  typedef enum int {
    OP_NONE,
    OP_ST,
    OP_LD,
    OP_DRAIN,
    OP_ERROR,
    OP_PAIR
  } op_kind_e;

  typedef enum int {
    DRAIN_FREE,
    DRAIN_WAIT,
    DRAIN_DISCARD
  } drain_outcome_e;

  typedef struct {
    op_kind_e kind;
    line_t line;
    logic sector;
    sector_mask_t mask;
    sector_data_t data;
    logic device;
    xbar_id_t id;
    wcb_idx_t drain_idx;
    drain_outcome_e outcome;
    // Filled at P2
    logic merged;
    logic read;
    logic [7:0] expect_data[LineBytes];
    logic expect_mask[LineBytes];
  } op_t;

  typedef struct {
    xbar_id_t id;
    logic error;
  } ack_t;

  // Reference model of the buffer, byte by byte
  typedef struct {
    logic valid;
    logic releasing;
    line_t line;
    logic [7:0] data[LineBytes];
    logic mask[LineBytes];
    xbar_id_t acks[$];
    longint unsigned age;
    longint unsigned eligible_from;
  } entry_t;

  entry_t model[WcbEntries];
  ack_t expected_acks[$];
  int unsigned release_order[$];
  longint unsigned alloc_count;
  wcb_mask_t expect_drained;
  wcb_mask_t expect_discarded;
  logic expect_err;
  line_t expect_err_line;

  logic clk;
  logic rst_ni;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  op_t stage[4];
  op_t script[$];
  bit random_on;
  bit drain_all;
  line_t lines[NumLines];

  // Coverage counters
  int unsigned n_merge;
  int unsigned n_alloc;
  int unsigned n_back_to_back;
  int unsigned n_forward;
  int unsigned n_forward_bypass;
  int unsigned n_free;
  int unsigned n_wait;
  int unsigned n_discard;
  int unsigned n_pair;
  int unsigned n_ack;
  int unsigned n_ack_full;
  int unsigned n_buffer_full;

  // Design ports
  logic lkp_valid;
  line_t lkp_line;
  logic lkp_hit;
  wcb_idx_t lkp_idx;
  line_mask_t lkp_mask;
  logic lkp_ack_full;
  logic lkp_free;
  wcb_idx_t lkp_free_idx;
  logic rd_valid;
  wcb_idx_t rd_idx;
  line_data_t rd_data;
  logic merge_valid;
  wcb_idx_t merge_idx;
  logic merge_alloc;
  line_t merge_line;
  logic merge_sector;
  sector_mask_t merge_mask;
  logic merge_device;
  xbar_id_t merge_id;
  sector_data_t merge_data;
  logic drain_valid;
  logic drain_ready;
  wcb_idx_t drain_idx;
  line_t drain_line;
  logic free_valid;
  wcb_idx_t free_idx;
  logic wait_valid;
  wcb_idx_t wait_idx;
  logic discard_valid;
  wcb_idx_t discard_idx;
  logic ack_valid;
  logic ack_ready;
  xbar_rsp_t ack;
  wcb_mask_t valid;
  wcb_mask_t drained;
  wcb_mask_t discarded;
  err_event_t err;

  bhr_wcb dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .lkp_valid_i    (lkp_valid),
      .lkp_line_i     (lkp_line),
      .lkp_hit_o      (lkp_hit),
      .lkp_idx_o      (lkp_idx),
      .lkp_mask_o     (lkp_mask),
      .lkp_ack_full_o (lkp_ack_full),
      .lkp_free_o     (lkp_free),
      .lkp_free_idx_o (lkp_free_idx),
      .rd_valid_i     (rd_valid),
      .rd_idx_i       (rd_idx),
      .rd_data_o      (rd_data),
      .merge_valid_i  (merge_valid),
      .merge_idx_i    (merge_idx),
      .merge_alloc_i  (merge_alloc),
      .merge_line_i   (merge_line),
      .merge_sector_i (merge_sector),
      .merge_mask_i   (merge_mask),
      .merge_device_i (merge_device),
      .merge_id_i     (merge_id),
      .merge_data_i   (merge_data),
      .drain_valid_o  (drain_valid),
      .drain_ready_i  (drain_ready),
      .drain_idx_o    (drain_idx),
      .drain_line_o   (drain_line),
      .free_valid_i   (free_valid),
      .free_idx_i     (free_idx),
      .wait_valid_i   (wait_valid),
      .wait_idx_i     (wait_idx),
      .discard_valid_i(discard_valid),
      .discard_idx_i  (discard_idx),
      .ack_valid_o    (ack_valid),
      .ack_ready_i    (ack_ready),
      .ack_o          (ack),
      .valid_o        (valid),
      .drained_o      (drained),
      .discarded_o    (discarded),
      .err_o          (err)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: the test did not finish in %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $finish;
  end

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_eq(string what, longint unsigned got, longint unsigned expected);
    checks++;
    if (got != expected) begin
      fail($sformatf("%s: got %0d, expected %0d", what, got, expected));
    end
  endfunction

  // Model queries
  function automatic int model_find(line_t line);
    for (int i = 0; i < int'(WcbEntries); i++) begin
      if (model[i].valid && model[i].line == line) return i;
    end
    return -1;
  endfunction

  function automatic int model_free();
    for (int i = 0; i < int'(WcbEntries); i++) begin
      if (!model[i].valid && !model[i].releasing) return i;
    end
    return -1;
  endfunction

  function automatic int model_drain_pick();
    int pick;
    pick = -1;
    for (int i = 0; i < int'(WcbEntries); i++) begin
      if (model[i].valid && cycle >= model[i].eligible_from) begin
        if (pick < 0 || model[i].age < model[pick].age) pick = i;
      end
    end
    return pick;
  endfunction

  function automatic void model_release(int index, logic error);
    model[index].valid = 1'b0;
    if (model[index].acks.size() != 0) begin
      model[index].releasing = 1'b1;
      release_order.push_back(index);
      foreach (model[index].acks[k]) begin
        expected_acks.push_back('{id: model[index].acks[k], error: error});
      end
    end
  endfunction

  // Operation with every field cleared
  function automatic op_t blank_op();
    op_t op;
    op.kind = OP_NONE;
    op.line = '0;
    op.sector = 1'b0;
    op.mask = '0;
    op.data = '0;
    op.device = 1'b0;
    op.id = '0;
    op.drain_idx = '0;
    op.outcome = DRAIN_FREE;
    op.merged = 1'b0;
    op.read = 1'b0;
    foreach (op.expect_data[b]) begin
      op.expect_data[b] = '0;
      op.expect_mask[b] = 1'b0;
    end
    return op;
  endfunction

  // New operation for P0
  function automatic op_t random_op();
    op_t op;
    int unsigned roll;
    op = blank_op();
    op.kind = OP_NONE;
    op.line = lines[$urandom_range(NumLines-1)];
    op.sector = 1'($urandom);
    for (int w = 0; w < int'(SectorBits / 32); w++) begin
      op.data[w*32+:32] = $urandom;
    end
    case ($urandom_range(
        3
    ))
      0: op.mask = '1;
      1: op.mask = {$urandom, $urandom};
      default: op.mask = sector_mask_t'(64'hFF) << (8 * $urandom_range(7));
    endcase
    op.device = ($urandom_range(99) < 35);
    op.id = xbar_id_t'($urandom);
    roll = $urandom_range(99);
    if (roll < 45) begin
      op.kind = OP_ST;
    end else if (roll < 75) begin
      op.kind = OP_LD;
    end else if (roll < 77) begin
      op.kind = OP_ERROR;
    end else if (roll < 78) begin
      op.kind = OP_PAIR;
    end
    return op;
  endfunction

  // Directed sequences: back-to-back merges, full ack list, discard with acks
  task automatic queue_directed(line_t line);
    op_t op;
    op = random_op();
    op.line = line;
    for (int k = 0; k < 6; k++) begin
      op.kind = OP_ST;
      op.sector = 1'(k);
      op.mask = sector_mask_t'(64'hF0F0) << (k * 4);
      op.device = 1'b1;
      op.id = xbar_id_t'(8'h80 + k);
      for (int w = 0; w < int'(SectorBits / 32); w++) begin
        op.data[w*32+:32] = $urandom;
      end
      script.push_back(op);
    end
    op.kind = OP_LD;
    script.push_back(op);
    op.kind   = OP_ST;
    op.mask   = '1;
    op.device = 1'b0;
    script.push_back(op);
    op.kind = OP_LD;
    script.push_back(op);
    op.kind   = OP_LD;
    op.sector = 1'b0;
    script.push_back(op);
    op.kind = OP_ERROR;
    script.push_back(op);
  endtask

  // Check lookup results at P2 against the model
  function automatic int check_lookup(op_t op);
    int index;
    int free_index;
    index = model_find(op.line);
    expect_eq("lkp_hit", lkp_hit, index >= 0);
    if (index >= 0) begin
      expect_eq("lkp_idx", lkp_idx, index);
      for (int b = 0; b < int'(LineBytes); b++) begin
        if (lkp_mask[b] !== model[index].mask[b]) begin
          fail($sformatf("lkp_mask byte %0d: got %b", b, lkp_mask[b]));
          break;
        end
      end
      expect_eq("lkp_ack_full", lkp_ack_full, model[index].acks.size() == AckSlots);
    end
    free_index = model_free();
    expect_eq("lkp_free", lkp_free, free_index >= 0);
    if (free_index >= 0) begin
      expect_eq("lkp_free_idx", lkp_free_idx, free_index);
    end
    return index;
  endfunction

  function automatic void snapshot(ref op_t op, input int index);
    op.read = 1'b1;
    for (int b = 0; b < int'(LineBytes); b++) begin
      op.expect_data[b] = model[index].data[b];
      op.expect_mask[b] = model[index].mask[b];
    end
  endfunction

  task automatic drive_idle();
    lkp_valid = 1'b0;
    rd_valid = 1'b0;
    merge_valid = 1'b0;
    merge_alloc = 1'b0;
    merge_device = 1'b0;
    free_valid = 1'b0;
    wait_valid = 1'b0;
    discard_valid = 1'b0;
    drain_ready = 1'b0;
  endtask

  // One cycle of the pipeline model, run at the falling edge
  task automatic step();
    op_t op;
    int  index;
    int  other;
    int  pick;

    drive_idle();
    merge_data = 'x;

    // Drain request names the oldest entry that is not waiting, before this cycle's updates
    pick = model_drain_pick();
    expect_eq("drain_valid", drain_valid, pick >= 0);
    if (pick >= 0) begin
      expect_eq("drain_idx", drain_idx, pick);
      expect_eq("drain_line", drain_line, model[pick].line);
    end

    expect_eq("valid_o", valid, model_valid());
    expect_eq("drained_o", drained, expect_drained);
    expect_eq("discarded_o", discarded, expect_discarded);
    expect_eq("err_o.valid", err.valid, expect_err);
    if (expect_err) begin
      expect_eq("err_o.kind", err.kind, ERR_WCB_LOST);
      expect_eq("err_o.line", err.line, expect_err_line);
    end
    expect_drained = '0;
    expect_discarded = '0;
    expect_err = 1'b0;

    // Advance the stages
    stage[3] = stage[2];
    stage[2] = stage[1];
    stage[1] = stage[0];
    stage[0] = blank_op();
    stage[0].kind = OP_NONE;

    // P3: merge data and forwarded row
    op = stage[3];
    if (op.merged) begin
      merge_data = op.data;
    end
    if (op.read) begin
      for (int b = 0; b < int'(LineBytes); b++) begin
        if (op.expect_mask[b] && (rd_data[b*8+:8] !== op.expect_data[b])) begin
          fail($sformatf(
               "rd_data byte %0d: got %02h, expected %02h", b, rd_data[b*8+:8], op.expect_data[b]));
          break;
        end
      end
      checks++;
    end

    // P2: decide from the lookup and update the model
    op = stage[2];
    case (op.kind)
      OP_ST: begin
        index = check_lookup(op);
        if (index >= 0 && op.device && model[index].acks.size() == AckSlots) begin
          n_ack_full++;
        end else if (index < 0 && model_free() < 0) begin
          n_buffer_full++;
        end else begin
          merge_valid = 1'b1;
          merge_alloc = (index < 0);
          merge_idx = (index < 0) ? wcb_idx_t'(lkp_free_idx) : wcb_idx_t'(index);
          merge_line = op.line;
          merge_sector = op.sector;
          merge_mask = op.mask;
          merge_device = op.device;
          merge_id = op.id;
          if (index < 0) begin
            index = model_free();
            model[index].valid = 1'b1;
            model[index].line = op.line;
            model[index].acks.delete();
            model[index].age = alloc_count++;
            model[index].eligible_from = cycle + 1;
            for (int b = 0; b < int'(LineBytes); b++) begin
              model[index].mask[b] = 1'b0;
            end
            n_alloc++;
          end
          for (int b = 0; b < int'(SectorBytes); b++) begin
            if (op.mask[b]) begin
              model[index].data[int'(op.sector)*SectorBytes+b] = op.data[b*8+:8];
              model[index].mask[int'(op.sector)*SectorBytes+b] = 1'b1;
            end
          end
          if (op.device) begin
            model[index].acks.push_back(op.id);
          end
          if (stage[3].merged && stage[3].line == op.line) begin
            n_back_to_back++;
          end
          n_merge++;
          op.merged = 1'b1;
        end
      end
      OP_LD: begin
        index = check_lookup(op);
        if (index >= 0) begin
          rd_valid = 1'b1;
          rd_idx   = wcb_idx_t'(index);
          snapshot(op, index);
          n_forward++;
          if (stage[3].merged && stage[3].line == op.line) begin
            n_forward_bypass++;
          end
        end
      end
      OP_DRAIN: begin
        index = check_lookup(op);
        if (index == int'(op.drain_idx)) begin
          case (op.outcome)
            DRAIN_FREE: begin
              rd_valid = 1'b1;
              rd_idx   = op.drain_idx;
              snapshot(op, index);
              free_valid = 1'b1;
              free_idx   = op.drain_idx;
              model_release(index, 1'b0);
              expect_drained[index] = 1'b1;
              n_free++;
            end
            DRAIN_WAIT: begin
              wait_valid = 1'b1;
              wait_idx = op.drain_idx;
              model[index].eligible_from = cycle + WaitCycles + 1;
              n_wait++;
            end
            default: begin
              discard_valid = 1'b1;
              discard_idx = op.drain_idx;
              expect_err = 1'b1;
              expect_err_line = model[index].line;
              model_release(index, 1'b1);
              expect_discarded[index] = 1'b1;
              n_discard++;
            end
          endcase
        end
      end
      OP_ERROR: begin
        index = check_lookup(op);
        if (index >= 0) begin
          discard_valid = 1'b1;
          discard_idx = wcb_idx_t'(index);
          expect_err = 1'b1;
          expect_err_line = model[index].line;
          model_release(index, 1'b1);
          expect_discarded[index] = 1'b1;
          n_discard++;
        end
      end
      OP_PAIR: begin
        // Free one entry and discard another in the same cycle
        index = check_lookup(op);
        other = -1;
        for (int i = 0; i < int'(WcbEntries); i++) begin
          if (model[i].valid && i != index && other < 0) other = i;
        end
        if (index >= 0 && other >= 0) begin
          free_valid = 1'b1;
          free_idx   = wcb_idx_t'(index);
          model_release(index, 1'b0);
          expect_drained[index] = 1'b1;
          discard_valid = 1'b1;
          discard_idx = wcb_idx_t'(other);
          expect_err = 1'b1;
          expect_err_line = model[other].line;
          model_release(other, 1'b1);
          expect_discarded[other] = 1'b1;
          n_pair++;
        end
      end
      default: ;
    endcase
    stage[2] = op;

    // P0: new operation
    if (script.size() != 0) begin
      stage[0] = script.pop_front();
    end else if (random_on || drain_all) begin
      if (drain_valid && (drain_all || $urandom_range(99) < 30)) begin
        drain_ready = 1'b1;
        stage[0].kind = OP_DRAIN;
        stage[0].line = drain_line;
        stage[0].drain_idx = drain_idx;
        case ($urandom_range(
            19
        ))
          0: stage[0].outcome = DRAIN_DISCARD;
          1, 2, 3, 4, 5, 6, 7, 8: stage[0].outcome = DRAIN_WAIT;
          default: stage[0].outcome = DRAIN_FREE;
        endcase
        if (drain_all) begin
          stage[0].outcome = DRAIN_FREE;
        end
        if (pick >= 0) begin
          model[pick].eligible_from = cycle + DrainCycles + 1;
        end
      end else if (random_on) begin
        stage[0] = random_op();
      end
    end
    if (stage[0].kind != OP_NONE) begin
      lkp_valid = 1'b1;
      lkp_line  = stage[0].line;
    end

    // Acknowledgements with random backpressure
    ack_ready = ($urandom_range(99) < 60);
    if (ack_valid && ack_ready) begin
      if (expected_acks.size() == 0) begin
        fail($sformatf("unexpected ack for id %0d", ack.id));
      end else begin
        expect_eq("ack id", ack.id, expected_acks[0].id);
        expect_eq("ack error", ack.error, expected_acks[0].error);
        expect_eq("ack op", ack.op, OP_STORE);
        expect_eq("ack data", 64'(ack.data != '0), 0);
        expected_acks.pop_front();
        n_ack++;
        model[release_order[0]].acks.pop_front();
        if (model[release_order[0]].acks.size() == 0) begin
          model[release_order[0]].releasing = 1'b0;
          void'(release_order.pop_front());
        end
      end
    end
  endtask

  function automatic wcb_mask_t model_valid();
    wcb_mask_t mask;
    for (int i = 0; i < int'(WcbEntries); i++) begin
      mask[i] = model[i].valid;
    end
    return mask;
  endfunction

  // Clock the model once per cycle
  task automatic run(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      step();
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    alloc_count = 0;
    random_on = 1'b0;
    drain_all = 1'b0;
    expect_drained = '0;
    expect_discarded = '0;
    expect_err = 1'b0;
    foreach (model[i]) begin
      model[i].valid = 1'b0;
      model[i].releasing = 1'b0;
    end
    foreach (stage[i]) begin
      stage[i] = blank_op();
      stage[i].kind = OP_NONE;
    end
    foreach (lines[i]) begin
      lines[i] = line_t'({$urandom, $urandom});
      lines[i][7:0] = 8'(i);
    end
    drive_idle();
    ack_ready = 1'b0;
    merge_idx = '0;
    rd_idx = '0;
    free_idx = '0;
    wait_idx = '0;
    discard_idx = '0;
    lkp_line = '0;
    merge_line = '0;
    merge_sector = 1'b0;
    merge_mask = '0;
    merge_id = '0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Directed sequences first
    $display("directed: back-to-back merges, forwards, full ack list, discard");
    queue_directed(lines[0]);
    run(20);
    queue_directed(lines[1]);
    run(20);

    $display("random: %0d cycles", RandomCycles);
    random_on = 1'b1;
    for (int unsigned done = 0; done < RandomCycles; done += 5000) begin
      run(5000);
      $display("  %0d cycles, %0d merges, %0d forwards, %0d frees, %0d acks, %0d errors",
               done + 5000, n_merge, n_forward, n_free, n_ack, errors);
    end

    // Drain everything and collect every ack
    $display("draining");
    random_on = 1'b0;
    run(4);
    drain_all = 1'b1;
    for (int k = 0; k < 4000; k++) begin
      if (model_valid() == '0 && expected_acks.size() == 0 && stage[0].kind == OP_NONE &&
          stage[1].kind == OP_NONE && stage[2].kind == OP_NONE) begin
        break;
      end
      run(1);
    end
    run(8);
    expect_eq("buffer empty at the end", model_valid(), 0);
    expect_eq("acks outstanding at the end", expected_acks.size(), 0);

    $display("merges %0d (alloc %0d, back-to-back %0d), forwards %0d (bypass %0d)", n_merge,
             n_alloc, n_back_to_back, n_forward, n_forward_bypass);
    $display(
        "frees %0d, waits %0d, discards %0d, pairs %0d, acks %0d, ack full %0d, buffer full %0d",
        n_free, n_wait, n_discard, n_pair, n_ack, n_ack_full, n_buffer_full);
    if (n_back_to_back == 0 || n_forward_bypass == 0 || n_pair == 0 || n_ack_full == 0 ||
        n_buffer_full == 0 || n_discard == 0 || n_wait == 0) begin
      fail("a case was never reached");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
