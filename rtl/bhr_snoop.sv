// Snoop responder queue and duplicate tags

`include "bhr_assert.svh"

module bhr_snoop
  import bhr_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  // Transient requests from the ring stop
  input  logic          rx_valid_i,
  output logic          rx_ready_o,
  input  ring_req_msg_t rx_i,

  // Snoops for the pipeline
  output logic          snp_valid_o,
  input  logic          snp_ready_i,
  output ring_req_msg_t snp_o,

  // Duplicate tag write, with every tag write
  input  logic          dtag_wr_valid_i,
  input  set_t          dtag_wr_set_i,
  input  way_t          dtag_wr_way_i,
  input  dup_tag_t      dtag_wr_i
);

endmodule
