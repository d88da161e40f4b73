// Device release tracking

`include "bhr_assert.svh"

module bhr_fe_release
  import bhr_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned StoreCntW = 7
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Stores and device releases at acceptance
    input  logic     store_valid_i,
    output logic     epoch_o,
    input  logic     rel_valid_i,
    input  xbar_id_t rel_id_i,
    input  logic     rel_loss_i,
    output logic     rel_fast_o,
    output logic     rel_ready_o,

    // Stores merged or ended with an error
    input logic store_done_valid_i,
    input logic store_done_epoch_i,
    input logic store_done_error_i,

    // Write-combining buffer state
    input wcb_mask_t wcb_valid_i,
    input wcb_mask_t wcb_drained_i,
    input wcb_mask_t wcb_discarded_i,

    // Completed releases, in order
    output logic     ans_valid_o,
    input  logic     ans_ready_i,
    output xbar_id_t ans_id_o,
    output logic     ans_error_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CntW = $clog2(Depth + 1);

  typedef logic [StoreCntW-1:0] store_cnt_t;
  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    xbar_id_t  id;
    logic      epoch;
    logic      stores_done;
    wcb_mask_t pending;
    logic      error;
  } release_t;

  logic epoch_q;
  store_cnt_t store_cnt_q[2];
  store_cnt_t store_cnt_d[2];
  release_t queue_q[Depth];
  logic [Depth-1:0] used_q;
  ptr_t head_q;
  ptr_t tail_q;
  logic [CntW-1:0] count_q;
  logic push;
  logic pop;

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (int'(ptr) == int'(Depth) - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Count stores of each epoch from acceptance to completion
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      store_cnt_d[e] = store_cnt_q[e] + store_cnt_t'(store_valid_i && (epoch_q == 1'(e))) -
          store_cnt_t'(store_done_valid_i && (store_done_epoch_i == 1'(e)));
    end
  end

  // A release with no store and no buffered entry to wait for is answered at once, even ahead of
  // queued releases, because every store before those is then visible too. A queued release may
  // reuse an epoch only once every store of that epoch has completed.
  assign rel_fast_o = (store_cnt_q[0] == '0) && (store_cnt_q[1] == '0) && (wcb_valid_i == '0) &&
      (wcb_discarded_i == '0);
  assign rel_ready_o = (int'(count_q) < int'(Depth)) && (store_cnt_q[!epoch_q] == '0);
  assign push = rel_valid_i && rel_ready_o;
  assign pop = ans_valid_o && ans_ready_i;
  assign epoch_o = epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      store_cnt_q[0] <= '0;
      store_cnt_q[1] <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      store_cnt_q[0] <= store_cnt_d[0];
      store_cnt_q[1] <= store_cnt_d[1];
      if (push) begin
        epoch_q <= !epoch_q;
        tail_q  <= ptr_next(tail_q);
      end
      if (pop) begin
        head_q <= ptr_next(head_q);
      end
      count_q <= count_q + CntW'(push) - CntW'(pop);
    end
  end

  // A release waits for the entries buffered at its arrival and for its epoch's stores, then
  // for the entries buffered when those stores have completed. A discard while its stores are
  // still on their way may have taken one of them, so it counts as an error too.
  for (genvar i = 0; i < Depth; i++) begin : g_release
    logic store_error;
    wcb_mask_t left;
    assign store_error = store_done_valid_i && store_done_error_i &&
        (store_done_epoch_i == queue_q[i].epoch);
    assign left = queue_q[i].pending & ~(wcb_drained_i | wcb_discarded_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        used_q[i]  <= 1'b0;
        queue_q[i] <= '0;
      end else if (push && (tail_q == ptr_t'(i))) begin
        used_q[i] <= 1'b1;
        queue_q[i].id <= rel_id_i;
        queue_q[i].epoch <= epoch_q;
        queue_q[i].stores_done <= 1'b0;
        queue_q[i].pending <= wcb_valid_i;
        queue_q[i].error <= rel_loss_i || (wcb_discarded_i != '0) ||
            (store_done_valid_i && store_done_error_i);
      end else if (pop && (head_q == ptr_t'(i))) begin
        used_q[i] <= 1'b0;
      end else if (used_q[i]) begin
        if (!queue_q[i].stores_done) begin
          if (store_error || (wcb_discarded_i != '0)) begin
            queue_q[i].error <= 1'b1;
          end
          if (store_cnt_q[queue_q[i].epoch] == '0) begin
            queue_q[i].stores_done <= 1'b1;
            queue_q[i].pending <= left | wcb_valid_i;
          end else begin
            queue_q[i].pending <= left;
          end
        end else begin
          queue_q[i].pending <= left;
          if ((queue_q[i].pending & wcb_discarded_i) != '0) begin
            queue_q[i].error <= 1'b1;
          end
        end
      end
    end
  end

  // Answer the oldest release once it has nothing left to wait for
  assign ans_valid_o = (count_q != '0) && queue_q[head_q].stores_done &&
      (queue_q[head_q].pending == '0);
  assign ans_id_o = queue_q[head_q].id;
  assign ans_error_o = queue_q[head_q].error;

  `BHR_ASSERT(rel_store_cnt_overflow, !(store_valid_i && (store_cnt_q[epoch_q] == '1)), clk_i,
              rst_ni)
  `BHR_ASSERT(
      rel_store_cnt_underflow,
      !(store_done_valid_i && !(store_valid_i && (epoch_q == store_done_epoch_i)) && (store_cnt_q[store_done_epoch_i] == '0)),
      clk_i, rst_ni)
  `BHR_ASSERT(rel_push_when_ready, !rel_valid_i || rel_ready_o, clk_i, rst_ni)
  `BHR_ASSERT(rel_no_store_with_release, !(rel_valid_i && store_valid_i), clk_i, rst_ni)
  `BHR_ASSERT_HANDSHAKE(rel_ans_handshake, ans_valid_o, ans_ready_i, {ans_id_o, ans_error_o},
                        clk_i, rst_ni)

endmodule
