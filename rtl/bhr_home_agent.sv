// Home agent and AXI master

`include "bhr_assert.svh"

module bhr_home_agent
  import bhr_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  slice_id_t     slice_id_i,
  input  logic          mem_ready_i,

  // Transient requests for lines homed here
  input  logic          req_valid_i,
  output logic          req_ready_o,
  input  ring_req_msg_t req_i,

  // Write-backs and token returns
  input  logic          rsp_valid_i,
  output logic          rsp_ready_o,
  input  rsp_pkt_t      rsp_i,

  // Replies toward caches
  output logic          rsv_valid_o,
  output slice_id_t     rsv_dest_o,
  input  logic          rsv_ready_i,
  output logic          rsv_cancel_o,
  output slice_id_t     rsv_cancel_dest_o,
  output logic          push_valid_o,
  output rsp_pkt_t      push_o,

  // Persistent table state
  input  ptable_entry_t [NumSlices-1:0] pt_entries_i,
  input  logic          pt_act_valid_i,
  input  slice_id_t     pt_act_slice_i,
  input  logic          pt_deact_valid_i,
  input  slice_id_t     pt_deact_slice_i,

  // AXI write address
  output logic                axi_awvalid_o,
  input  logic                axi_awready_i,
  output logic [AxiIdW-1:0]   axi_awid_o,
  output addr_t               axi_awaddr_o,
  output logic [7:0]          axi_awlen_o,
  output logic [2:0]          axi_awsize_o,
  output logic [1:0]          axi_awburst_o,
  output axi_user_t           axi_awuser_o,

  // AXI write data
  output logic                axi_wvalid_o,
  input  logic                axi_wready_i,
  output logic [AxiDataW-1:0] axi_wdata_o,
  output logic [AxiStrbW-1:0] axi_wstrb_o,
  output logic                axi_wlast_o,

  // AXI write response
  input  logic                axi_bvalid_i,
  output logic                axi_bready_o,
  input  logic [AxiIdW-1:0]   axi_bid_i,
  input  axi_resp_e           axi_bresp_i,

  // AXI read address
  output logic                axi_arvalid_o,
  input  logic                axi_arready_i,
  output logic [AxiIdW-1:0]   axi_arid_o,
  output addr_t               axi_araddr_o,
  output logic [7:0]          axi_arlen_o,
  output logic [2:0]          axi_arsize_o,
  output logic [1:0]          axi_arburst_o,

  // AXI read data
  input  logic                axi_rvalid_i,
  output logic                axi_rready_o,
  input  logic [AxiIdW-1:0]   axi_rid_i,
  input  logic [AxiDataW-1:0] axi_rdata_i,
  input  axi_resp_e           axi_rresp_i,
  input  logic                axi_rlast_i,
  input  axi_user_t           axi_ruser_i,

  // Error log
  output err_event_t          rd_err_o,
  output err_event_t          wr_err_o
);

endmodule
