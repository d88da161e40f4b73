// Tree pseudo-LRU state

`include "bhr_assert.svh"

module bhr_plru
  import bhr_pkg::*;
#(
    localparam int unsigned PlruW = (Ways > 1) ? Ways - 1 : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Read for victim choice, the update of this cycle included
    input  set_t             rd_set_i,
    output logic [PlruW-1:0] rd_bits_o,

    // Touch of one way
    input logic upd_valid_i,
    input set_t upd_set_i,
    input way_t upd_way_i
);

  logic [PlruW-1:0] bits_q[Sets];
  logic [PlruW-1:0] upd_bits;

  // Point every node on the way's path away from it
  function automatic logic [PlruW-1:0] touch(logic [PlruW-1:0] bits, way_t way);
    int unsigned node;
    logic right;
    node = 0;
    for (int unsigned level = 0; level < WayW; level++) begin
      right = way[WayW-1-level];
      bits[node] = !right;
      node = 2 * node + 1 + int'(right);
    end
    return bits;
  endfunction

  assign upd_bits = touch(bits_q[upd_set_i], upd_way_i);

  // Forward the update of this cycle to the reader
  always_comb begin
    rd_bits_o = bits_q[rd_set_i];
    if (upd_valid_i && (upd_set_i == rd_set_i)) begin
      rd_bits_o = upd_bits;
    end
  end

  // Update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < Sets; set++) begin
        bits_q[set] <= '0;
      end
    end else if (upd_valid_i) begin
      bits_q[upd_set_i] <= upd_bits;
    end
  end

  `BHR_ASSERT(plru_set_range, !upd_valid_i || (int'(upd_set_i) < int'(Sets)), clk_i, rst_ni)

endmodule
