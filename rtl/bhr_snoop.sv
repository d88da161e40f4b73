// Snoop responder queue and duplicate tags

`include "bhr_assert.svh"

module bhr_snoop
  import bhr_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Transient requests from the ring stop
    input  logic          rx_valid_i,
    output logic          rx_ready_o,
    input  ring_req_msg_t rx_i,

    // Snoops for the pipeline
    output logic          snp_valid_o,
    input  logic          snp_ready_i,
    output ring_req_msg_t snp_o,

    // Duplicate tag write, with every tag write
    input logic     dtag_wr_valid_i,
    input set_t     dtag_wr_set_i,
    input way_t     dtag_wr_way_i,
    input dup_tag_t dtag_wr_i,

    // Performance events
    output snoop_events_t events_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned DupTagBits = $bits(dup_tag_t);

  // Snoop queue
  ring_req_msg_t queue_q[QueueDepth];
  logic [QueueIdxW-1:0] head_q;
  logic [QueueIdxW-1:0] tail_q;
  logic [QueueIdxW:0] count_q;
  logic queue_empty;
  logic queue_full;
  logic push;
  logic pop;

  // Filter stage and output register
  logic filter_valid_q;
  ring_req_msg_t filter_msg_q;
  set_t filter_set_q;
  logic filter_first_q;
  logic filter_drop;
  logic filter_leaves;
  logic out_valid_q;
  ring_req_msg_t out_msg_q;
  logic out_free;
  logic all_empty;
  logic bypass;

  // Duplicate tag arrays, one per way
  logic [Sets-1:0] set_known_q;
  logic write_first;
  set_t read_set;
  logic [Ways-1:0] dtag_we;
  dup_tag_t rdata[Ways];
  dup_tag_t way_tag[Ways];
  logic read_known_q;
  logic [Ways-1:0] early_hit_q;
  way_t early_way_q;
  dup_tag_t early_data_q;
  logic [Ways-1:0] keep_way;

  assign queue_empty = (count_q == '0);
  assign queue_full = (count_q == (QueueIdxW + 1)'(QueueDepth));
  assign all_empty = queue_empty && !filter_valid_q && !out_valid_q;

  // Pass a request straight through when nothing waits ahead of it
  assign bypass = all_empty && rx_valid_i;
  assign snp_valid_o = out_valid_q || bypass;
  assign snp_o = out_valid_q ? out_msg_q : rx_i;

  // Ready depends on the queue alone, so the ring stop sees no path from the pipeline
  assign rx_ready_o = !queue_full;
  assign push = rx_valid_i && rx_ready_o && !all_empty;

  // Advance the filter stage and the output register
  assign out_free = !out_valid_q || snp_ready_i;
  assign filter_leaves = filter_valid_q && (filter_drop || out_free);
  assign pop = !queue_empty && (!filter_valid_q || filter_leaves);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (QueueIdxW + 1)'(push) - (QueueIdxW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= rx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= 1'b0;
      filter_first_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      filter_first_q <= pop;
      if (pop) begin
        filter_valid_q <= 1'b1;
      end else if (filter_leaves) begin
        filter_valid_q <= 1'b0;
      end
      if (filter_valid_q && !filter_drop && out_free) begin
        out_valid_q <= 1'b1;
      end else if (bypass && !snp_ready_i) begin
        out_valid_q <= 1'b1;
      end else if (snp_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      filter_msg_q <= queue_q[head_q];
      filter_set_q <= read_set;
    end
    if (filter_valid_q && !filter_drop && out_free) begin
      out_msg_q <= filter_msg_q;
    end else if (bypass && !snp_ready_i) begin
      out_msg_q <= rx_i;
    end
  end

  // A set reads as empty until its first write, which clears every other way of the set. This
  // follows the tag array, so the filter knows every way from reset without a clearing pass.
  assign write_first = dtag_wr_valid_i && !set_known_q[dtag_wr_set_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_known_q <= '0;
    end else if (dtag_wr_valid_i) begin
      set_known_q[dtag_wr_set_i] <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      dtag_we[way] = dtag_wr_valid_i && ((dtag_wr_way_i == way_t'(way)) || write_first);
    end
  end

  assign read_set = set_index(queue_q[head_q].line);

  for (genvar way = 0; way < Ways; way++) begin : g_way
    logic [DupTagBits-1:0] way_rdata;

    bhr_ram_1r1w #(
        .Depth(Sets),
        .Width(DupTagBits)
    ) u_dtag (
        .clk_i  (clk_i),
        .re_i   (pop && !(dtag_we[way] && (dtag_wr_set_i == read_set))),
        .raddr_i(read_set),
        .rdata_o(way_rdata),
        .we_i   (dtag_we[way]),
        .waddr_i(dtag_wr_set_i),
        .wdata_i((dtag_wr_way_i == way_t'(way)) ? dtag_wr_i : '0)
    );

    assign rdata[way] = dup_tag_t'(way_rdata);
  end

  // A write in the read cycle replaces the read data of the ways it writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_hit_q  <= '0;
      read_known_q <= 1'b0;
    end else if (pop) begin
      read_known_q <= set_known_q[read_set];
      for (int unsigned way = 0; way < Ways; way++) begin
        early_hit_q[way] <= dtag_we[way] && (dtag_wr_set_i == read_set);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      early_way_q  <= dtag_wr_way_i;
      early_data_q <= dtag_wr_i;
    end
  end

  // Keep a queued snoop when some way with its partial tag could answer it
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      way_tag[way] = read_known_q ? rdata[way] : '0;
      if (early_hit_q[way]) begin
        way_tag[way] = (early_way_q == way_t'(way)) ? early_data_q : '0;
      end
      if (dtag_we[way] && (dtag_wr_set_i == filter_set_q)) begin
        way_tag[way] = (dtag_wr_way_i == way_t'(way)) ? dtag_wr_i : '0;
      end
      keep_way[way] = (way_tag[way].partial_tag == dup_partial(line_tag(filter_msg_q.line))) &&
          (way_tag[way].tokens != '0) && ((filter_msg_q.kind == REQ_GETX) || way_tag[way].owner);
    end
  end

  // Decide in the first cycle only, because later writes to the set are not tracked
  assign filter_drop = filter_valid_q && filter_first_q && (keep_way == '0);

  // Register the drop for the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o.filtered <= filter_drop;
    end
  end

  // Queue and handshake checks
  `BHR_ASSERT_FIFO(snoop_queue, push, pop, queue_full, queue_empty, clk_i, rst_ni)
  `BHR_ASSERT_HANDSHAKE(snp_stable, snp_valid_o, snp_ready_i, snp_o, clk_i, rst_ni)
  `BHR_ASSERT(rx_transient_only, !rx_valid_i || (rx_i.kind == REQ_GETS) || (rx_i.kind == REQ_GETX),
              clk_i, rst_ni)
  `BHR_ASSERT(dtag_count_in_range, !dtag_wr_valid_i || (int'(dtag_wr_i.tokens) <= int'(Tokens)),
              clk_i, rst_ni)
  `BHR_ASSERT(dtag_way_in_range, !dtag_wr_valid_i || (int'(dtag_wr_way_i) < int'(Ways)), clk_i,
              rst_ni)
  `BHR_ASSERT_KNOWN(snp_valid_known, snp_valid_o, clk_i, rst_ni)
  `BHR_ASSERT_KNOWN(filter_drop_known, filter_drop, clk_i, rst_ni)
  `BHR_COVER(snoop_dropped, filter_drop, clk_i, rst_ni)
  `BHR_COVER(snoop_bypassed, bypass && snp_ready_i, clk_i, rst_ni)
  `BHR_COVER(snoop_queue_full, queue_full, clk_i, rst_ni)

endmodule
