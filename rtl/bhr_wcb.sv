// Write-combining buffer

`include "bhr_assert.svh"

module bhr_wcb
  import bhr_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  // Lookup, line at P0, result at P2
  input  logic         lkp_valid_i,
  input  line_t        lkp_line_i,
  output logic         lkp_hit_o,
  output wcb_idx_t     lkp_idx_o,
  output line_mask_t   lkp_mask_o,
  output logic         lkp_ack_full_o,
  output logic         lkp_free_o,
  output wcb_idx_t     lkp_free_idx_o,

  // Data read at P2, data during P3
  input  logic         rd_valid_i,
  input  wcb_idx_t     rd_idx_i,
  output line_data_t   rd_data_o,

  // Entry allocation and store merge at P2, data at P3
  input  logic         merge_valid_i,
  input  wcb_idx_t     merge_idx_i,
  input  logic         merge_alloc_i,
  input  line_t        merge_line_i,
  input  logic         merge_sector_i,
  input  sector_mask_t merge_mask_i,
  input  logic         merge_device_i,
  input  xbar_id_t     merge_id_i,
  input  sector_data_t merge_data_i,

  // Drain requests toward the pipeline
  output logic         drain_valid_o,
  input  logic         drain_ready_i,
  output wcb_idx_t     drain_idx_o,
  output line_t        drain_line_o,

  // Drain outcome from the pipeline
  input  logic         free_valid_i,
  input  wcb_idx_t     free_idx_i,
  input  logic         wait_valid_i,
  input  wcb_idx_t     wait_idx_i,
  input  logic         discard_valid_i,
  input  wcb_idx_t     discard_idx_i,

  // Device store acknowledgements
  output logic         ack_valid_o,
  input  logic         ack_ready_i,
  output xbar_rsp_t    ack_o,

  // State for the release path and registers
  output wcb_mask_t    valid_o,
  output wcb_mask_t    drained_o,
  output wcb_mask_t    discarded_o,
  output err_event_t   err_o
);

endmodule
