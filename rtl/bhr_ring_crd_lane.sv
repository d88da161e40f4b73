// Credit class of one ring

`include "bhr_assert.svh"

module bhr_ring_crd_lane
  import bhr_pkg::*;
#(
  parameter int unsigned WaitBound = 8,
  localparam int unsigned Owed = NumSlices * 2,
  localparam int unsigned OwedW = $clog2(Owed)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  slice_id_t            slice_id_i,
  input  logic                 enable_i,
  input  ring_crd_t            slot_i,
  output ring_crd_t            slot_o,
  // Credit returned to this stop
  output logic                 arrive_o,
  // Credits owed, one request per destination slice and agent
  input  logic      [Owed-1:0] owed_i,
  output logic      [Owed-1:0] sent_o
);

  ring_crd_t             slot_q;
  ring_crd_t             slot_d;
  logic                  empty;
  logic                  need;
  logic                  inject;
  logic                  allow;
  slot_rsv_t             rsv_next;
  logic      [ Owed-1:0] grant;
  logic      [OwedW-1:0] grant_index;
  logic                  grant_valid;

  // Credit flits always sink
  assign arrive_o = slot_i.valid && (slot_i.dest == slice_id_i);
  assign empty = !slot_i.valid || arrive_o;

  assign need = enable_i && (owed_i != '0);

  bhr_ring_rsv #(
    .WaitBound(WaitBound)
  ) u_rsv (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .slice_id_i(slice_id_i),
    .rsv_i     (slot_i.rsv),
    .head_i    (1'b1),
    .open_i    (empty),
    .need_i    (need),
    .inject_i  (inject),
    .allow_o   (allow),
    .rsv_o     (rsv_next)
  );

  assign inject = allow && need;

  bhr_ring_arb #(
    .Width(Owed)
  ) u_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (need ? owed_i : '0),
    .update_i(inject),
    .grant_o (grant),
    .index_o (grant_index),
    .valid_o (grant_valid)
  );

  assign sent_o = inject ? grant : '0;

  // Build the outgoing slot
  always_comb begin
    slot_d = slot_i;
    slot_d.valid = !empty;
    slot_d.rsv = rsv_next;
    if (inject) begin
      slot_d.valid = 1'b1;
      slot_d.dest  = slice_id_t'(grant_index >> 1);
      slot_d.agent = agent_e'(grant_index[0]);
      slot_d.src   = slice_id_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  assign slot_o = slot_q;

  // A credit for another stop leaves unchanged
  logic kept;
  assign kept = slot_d.valid && (slot_d.dest == slot_i.dest) && (slot_d.src == slot_i.src)
                && (slot_d.agent == slot_i.agent);

  `BHR_ASSERT(crd_no_flit_lost, empty || kept, clk_i, rst_ni)
  `BHR_ASSERT(crd_inject_not_self, !inject || (slot_d.dest != slice_id_i), clk_i, rst_ni)
  `BHR_ASSERT(crd_inject_granted, !inject || grant_valid, clk_i, rst_ni)
  `BHR_ASSERT(crd_inject_enabled, !inject || enable_i, clk_i, rst_ni)

endmodule
