// Properties in the form the proof flow reads

module bhr_formal_props
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
#(
  parameter int unsigned PersBound = 450,
  parameter int unsigned SendBound = 16,
  parameter int unsigned AgeW = 10,
  parameter int unsigned TimeoutMin = 1,
  parameter int unsigned TimeoutMax = 4
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic [TimeoutW-1:0]            timeout_i,
  input logic [BackoffW-1:0]            backoff_i,
  input logic                           check_en_i,
  input line_sums_t                     tokens_total_i,
  input line_sums_t                     owners_total_i,
  input logic [NumSlices-1:0]           writer_ok_i,
  input logic [NumSlices-1:0]           tag_read_ok_i,
  input logic [NumSlices-1:0]           data_write_i,
  input logic [Lines-1:0]               mem_empty_i,
  input logic [NumSlices-1:0]           pers_active_i,
  input logic [NumSlices-1:0][AgeW-1:0] pers_age_i,
  input logic [NumSlices-1:0][AgeW-1:0] send_age_i,
  input logic                           mem_clash_i,
  input logic [NumSlices-1:0]           mem_untracked_i
);

  // Reset in the first cycle only, then a short timeout and a one-bit backoff
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_cycle: assume property (@(posedge clk_i) rst_ni == started_q);
  timeout_short: assume property (@(posedge clk_i)
      (int'(timeout_i) >= TimeoutMin) && (int'(timeout_i) <= TimeoutMax));
  backoff_small: assume property (@(posedge clk_i) backoff_i <= BackoffW'(1));

  // Harness sanity, always on
  harness_mem_no_clash: assert property (@(posedge clk_i) !check_en_i || !mem_clash_i);
  harness_mem_tracked: assert property (@(posedge clk_i) !check_en_i || (mem_untracked_i == '0));

`ifdef BHR_CHECK_TOKENS
  // The copies that the counts use match what the tag arrays and response queues return
  copies_match: assert property (@(posedge clk_i) !check_en_i || (tag_read_ok_i == '1));
  tokens_conserved_line0: assert property (@(posedge clk_i)
      !check_en_i || (tokens_total_i[0] == sum_t'(Tokens)));
  tokens_conserved_line1: assert property (@(posedge clk_i)
      !check_en_i || (tokens_total_i[1] == sum_t'(Tokens)));
`endif

`ifdef BHR_CHECK_OWNER
  owner_unique_line0: assert property (@(posedge clk_i)
      !check_en_i || (owners_total_i[0] == sum_t'(1)));
  owner_unique_line1: assert property (@(posedge clk_i)
      !check_en_i || (owners_total_i[1] == sum_t'(1)));
`endif

`ifdef BHR_CHECK_WRITER
  writer_holds_all_tokens: assert property (@(posedge clk_i)
      !check_en_i || (writer_ok_i == '1));
`endif

`ifdef BHR_CHECK_PROGRESS
  for (genvar s = 0; s < NumSlices; s++) begin : g_progress
    persistent_completes: assert property (@(posedge clk_i)
        !check_en_i || (int'(pers_age_i[s]) <= PersBound));
    persistent_message_sent: assert property (@(posedge clk_i)
        !check_en_i || (int'(send_age_i[s]) <= SendBound));
  end
`endif

`ifdef BHR_FORMAL_COVER
  // Reachability within the depth
  logic [NumSlices-1:0] pers_active_q;

  always_ff @(posedge clk_i) begin
    pers_active_q <= pers_active_i;
  end

  cover_memory_empty_line0: cover property (@(posedge clk_i) check_en_i && mem_empty_i[0]);
  cover_memory_empty_line1: cover property (@(posedge clk_i) check_en_i && mem_empty_i[1]);
  for (genvar s = 0; s < NumSlices; s++) begin : g_cover
    cover_data_write: cover property (@(posedge clk_i) check_en_i && data_write_i[s]);
    cover_persistent_start: cover property (@(posedge clk_i)
        check_en_i && pers_active_i[s] && !pers_active_q[s]);
    cover_persistent_end: cover property (@(posedge clk_i)
        check_en_i && !pers_active_i[s] && pers_active_q[s]);
  end
`endif

endmodule

bind bhr_formal_top bhr_formal_props #(
  .AgeW(AgeW)
) u_props (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .timeout_i      (timeout_i),
  .backoff_i      (backoff_i),
  .check_en_i     (check_en),
  .tokens_total_i (tokens_total),
  .owners_total_i (owners_total),
  .writer_ok_i    (writer_ok),
  .tag_read_ok_i  (tag_read_ok),
  .data_write_i   (data_write),
  .mem_empty_i    ({mem_meta[1].count == '0, mem_meta[0].count == '0}),
  .pers_active_i  (pers_active),
  .pers_age_i     (pers_age_q),
  .send_age_i     (send_age_q),
  .mem_clash_i    (mem_clash),
  .mem_untracked_i(mem_untracked)
);
