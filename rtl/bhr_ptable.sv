// Persistent request table

`include "bhr_assert.svh"

module bhr_ptable
  import bhr_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  slice_id_t     slice_id_i,

  // PACT and PDEACT from every slice, this one included
  input  logic          pmsg_valid_i,
  input  ring_req_msg_t pmsg_i,

  // Own PACT and PDEACT toward the ring
  output logic          preq_valid_o,
  input  logic          preq_ready_i,
  output ring_req_msg_t preq_o,

  // Persistent slot requested by the MSHR file
  input  logic          pers_req_valid_i,
  input  line_t         pers_req_line_i,
  output logic          pers_req_ready_o,
  input  logic          pers_done_i,

  // Pipeline lookup, line at P0 and result at P2
  input  logic          lkp_valid_i,
  input  line_t         lkp_line_i,
  output logic          lkp_hit_o,
  output slice_id_t     lkp_winner_o,

  // Forward passes for the pipeline
  output logic          pfwd_valid_o,
  input  logic          pfwd_ready_i,
  output pfwd_t         pfwd_o,
  input  logic          kick_valid_i,
  input  line_t         kick_line_i,

  // Table state for victim choice and the home agent
  output ptable_entry_t [NumSlices-1:0] entries_o,
  output logic          act_valid_o,
  output slice_id_t     act_slice_o,
  output logic          deact_valid_o,
  output slice_id_t     deact_slice_o
);

endmodule
