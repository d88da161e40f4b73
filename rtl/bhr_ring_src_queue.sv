// Reserved response source queue

`include "bhr_assert.svh"

module bhr_ring_src_queue
  import bhr_pkg::*;
#(
  parameter  int unsigned Depth  = 4,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  // Reservation of a slot, granted with room and the caller's condition
  input  logic     rsv_valid_i,
  input  logic     rsv_allow_i,
  output logic     rsv_ready_o,
  input  logic     cancel_i,
  // Push into a reserved slot, always accepted
  input  logic     push_valid_i,
  input  rsp_pkt_t push_i,
  // Head packet
  input  logic     pop_i,
  output logic     valid_o,
  output rsp_pkt_t pkt_o
);

  logic         [CountW-1:0] reserved_q;
  logic         [CountW-1:0] reserved_d;
  logic         [CountW-1:0] count;
  logic                      take;
  sector_data_t              push_half  [2];

  assign rsv_ready_o = rsv_allow_i && (int'(reserved_q) + int'(count) < Depth);
  assign take = rsv_valid_i && rsv_ready_o;
  assign reserved_d = reserved_q + CountW'(take) - CountW'(push_valid_i) - CountW'(cancel_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_d;
    end
  end

  assign push_half[0] = push_i.data[SectorBits-1:0];
  assign push_half[1] = push_i.data[LineBits-1:SectorBits];

  bhr_ring_pkt_fifo #(
    .Depth(Depth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .hdr_we_i   (push_valid_i),
    .hdr_i      (push_i.hdr),
    .half_we_i  ({2{push_valid_i}}),
    .half_data_i(push_half),
    .commit_i   (push_valid_i),
    .pop_i      (pop_i),
    .valid_o    (valid_o),
    .pkt_o      (pkt_o),
    .count_o    (count)
  );

  `BHR_ASSERT(src_push_reserved,
              int'(reserved_q) + int'(take) >= int'(push_valid_i) + int'(cancel_i), clk_i, rst_ni)
  `BHR_ASSERT(src_room_bound, int'(reserved_q) + int'(count) <= Depth, clk_i, rst_ni)

endmodule
