// Crossbar front end

`include "bhr_assert.svh"

module bhr_frontend
  import bhr_pkg::*;
#(
  parameter bit ATOMICS_EN = 1'b1
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         mem_ready_i,
  input  cfg_t         cfg_i,

  // Crossbar request
  input  logic         xbar_req_valid_i,
  output logic         xbar_req_ready_o,
  input  xbar_req_t    xbar_req_i,

  // Crossbar response
  output logic         xbar_rsp_valid_o,
  input  logic         xbar_rsp_ready_i,
  output xbar_rsp_t    xbar_rsp_o,

  // New requests toward the pipeline
  output logic         xreq_valid_o,
  input  logic         xreq_ready_i,
  output fe_req_t      xreq_o,

  // Parked requests replayed toward the pipeline
  output logic         preplay_valid_o,
  input  logic         preplay_ready_i,
  output fe_req_t      preplay_o,
  output logic [ParkIdxW-1:0] preplay_slot_o,
  output logic         preplay_hold_o,

  // Outcome of a replayed parked request at P2
  input  logic         presult_valid_i,
  input  logic [ParkIdxW-1:0] presult_slot_i,
  input  logic         presult_served_i,
  input  park_cause_e  presult_cause_i,
  input  mshr_idx_t    presult_mshr_i,

  // New parked request at P2
  input  logic         park_valid_i,
  input  fe_req_t      park_i,
  input  park_cause_e  park_cause_i,
  input  mshr_idx_t    park_mshr_i,

  // Parked-line lookup, line at P0, result at P2
  input  logic         pklkp_valid_i,
  input  line_t        pklkp_line_i,
  output logic         pklkp_hit_o,

  // Response slots, reserved at P0 and filled at P4
  output logic         rslot_avail_o,
  input  logic         rslot_rsv_i,
  input  logic         rslot_cancel_i,
  input  logic         prsp_valid_i,
  input  xbar_rsp_t    prsp_i,

  // Store merged into the write-combining buffer, or ended with an error
  input  logic         store_done_valid_i,
  input  logic         store_done_epoch_i,
  input  logic         store_done_error_i,

  // MSHR events
  input  logic         retire_valid_i,
  input  mshr_idx_t    retire_idx_i,
  input  logic         hpark_start_i,
  input  mshr_idx_t    hpark_idx_i,
  output logic         hpark_done_o,

  // Write-combining buffer state and acknowledgements
  input  wcb_mask_t    wcb_valid_i,
  input  wcb_mask_t    wcb_drained_i,
  input  wcb_mask_t    wcb_discarded_i,
  input  logic         wack_valid_i,
  output logic         wack_ready_o,
  input  xbar_rsp_t    wack_i
);

endmodule
