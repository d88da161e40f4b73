// Ring stop

`include "bhr_assert.svh"

module bhr_ring_stop
  import bhr_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  slice_id_t slice_id_i,
  input  logic      mem_ready_i,

  // Clockwise ring
  input  ring_req_t ring_cw_req_i,
  output ring_req_t ring_cw_req_o,
  input  ring_rsp_t ring_cw_rsp_i,
  output ring_rsp_t ring_cw_rsp_o,
  input  ring_crd_t ring_cw_crd_i,
  output ring_crd_t ring_cw_crd_o,

  // Counter-clockwise ring
  input  ring_req_t ring_ccw_req_i,
  output ring_req_t ring_ccw_req_o,
  input  ring_rsp_t ring_ccw_rsp_i,
  output ring_rsp_t ring_ccw_rsp_o,
  input  ring_crd_t ring_ccw_crd_i,
  output ring_crd_t ring_ccw_crd_o,

  // Transient request injection from the MSHR file
  input  logic          treq_valid_i,
  output logic          treq_ready_o,
  input  ring_req_msg_t treq_i,

  // Persistent message injection from the persistent table
  input  logic          preq_valid_i,
  output logic          preq_ready_o,
  input  ring_req_msg_t preq_i,

  // Transient requests for the snoop responder
  output logic          snp_valid_o,
  input  logic          snp_ready_i,
  output ring_req_msg_t snp_o,

  // Transient requests for the home agent
  output logic          hreq_valid_o,
  input  logic          hreq_ready_i,
  output ring_req_msg_t hreq_o,

  // Persistent messages, always accepted
  output logic          pmsg_valid_o,
  output ring_req_msg_t pmsg_o,

  // Cache reply reservation: credit toward the destination plus a queue slot
  input  logic      crsv_valid_i,
  input  slice_id_t crsv_dest_i,
  input  agent_e    crsv_agent_i,
  output logic      crsv_ready_o,
  input  logic      crsv_cancel_i,
  input  slice_id_t crsv_cancel_dest_i,
  input  agent_e    crsv_cancel_agent_i,
  input  logic      cpush_valid_i,
  input  rsp_pkt_t  cpush_i,

  // Eviction queue: home-bound tokens, credit taken at injection
  input  logic     evq_rsv_valid_i,
  output logic     evq_rsv_ready_o,
  input  logic     evq_cancel_i,
  input  logic     evq_push_valid_i,
  input  rsp_pkt_t evq_push_i,

  // Home agent reservation and push
  input  logic      hrsv_valid_i,
  input  slice_id_t hrsv_dest_i,
  output logic      hrsv_ready_o,
  input  logic      hrsv_cancel_i,
  input  slice_id_t hrsv_cancel_dest_i,
  input  logic      hpush_valid_i,
  input  rsp_pkt_t  hpush_i,

  // Responses for the cache
  output logic     crsp_valid_o,
  input  logic     crsp_ready_i,
  output rsp_pkt_t crsp_o,

  // Responses for the home agent
  output logic     hrsp_valid_o,
  input  logic     hrsp_ready_i,
  output rsp_pkt_t hrsp_o
);

endmodule
