// Destination-set predictor

`include "bhr_assert.svh"

module bhr_predictor
  import bhr_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  slice_id_t   slice_id_i,
  input  cfg_t        cfg_i,

  // Lookup at allocation, result next cycle
  input  logic        lkp_valid_i,
  input  line_t       lkp_line_i,
  output logic        lkp_hit_o,
  output slice_mask_t lkp_dest_o,

  // Training on response sources and observed GETX requesters
  input  logic        rsp_valid_i,
  input  line_t       rsp_line_i,
  input  slice_id_t   rsp_src_i,
  input  logic        getx_valid_i,
  input  line_t       getx_line_i,
  input  slice_id_t   getx_requester_i
);

endmodule
