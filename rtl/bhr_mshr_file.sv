// MSHR file

`include "bhr_assert.svh"

module bhr_mshr_file
  import bhr_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  slice_id_t     slice_id_i,
  input  logic          mem_ready_i,
  input  cfg_t          cfg_i,

  // Lookup, line and set at P0, result at P2
  input  logic          lkp_valid_i,
  input  line_t         lkp_line_i,
  input  set_t          lkp_set_i,
  output mshr_view_t    lkp_view_o,
  output way_mask_t     lkp_busy_ways_o,
  output logic          lkp_first_valid_o,
  output mshr_target_t  lkp_first_o,

  // Allocation at P2
  output logic          free_avail_o,
  output mshr_idx_t     free_idx_o,
  input  logic          alloc_valid_i,
  input  line_t         alloc_line_i,
  input  set_t          alloc_set_i,
  input  way_t          alloc_way_i,
  input  need_e         alloc_need_i,
  input  logic          alloc_escalate_i,
  input  logic          alloc_target_valid_i,
  input  mshr_target_t  alloc_target_i,

  // Target merge and need raise at P2
  input  logic          tgt_valid_i,
  input  mshr_idx_t     tgt_idx_i,
  input  mshr_target_t  tgt_i,
  input  logic          need_write_valid_i,
  input  mshr_idx_t     need_write_idx_i,

  // Line state after each tag write of an MSHR's way, at P3
  input  logic          state_valid_i,
  input  mshr_idx_t     state_idx_i,
  input  tag_entry_t    state_i,

  // Memory events from response passes
  input  logic          memwait_valid_i,
  input  mshr_idx_t     memwait_idx_i,
  input  logic          memdone_valid_i,
  input  mshr_idx_t     memdone_idx_i,
  input  logic          memerr_valid_i,
  input  mshr_idx_t     memerr_idx_i,

  // Hold replays toward the pipeline
  output logic          hold_valid_o,
  input  logic          hold_ready_i,
  output hold_op_t      hold_o,
  input  logic          hold_done_valid_i,
  input  mshr_idx_t     hold_done_idx_i,
  input  logic [TargetIdxW-1:0] hold_done_slot_i,
  input  logic          hold_done_served_i,

  // Parked requests replayed in a hold
  output logic          hpark_start_o,
  output mshr_idx_t     hpark_idx_o,
  input  logic          hpark_done_i,

  // Retirement
  output logic          retire_valid_o,
  output mshr_idx_t     retire_idx_o,
  output line_t         retire_line_o,

  // Transient requests toward the ring
  output logic          treq_valid_o,
  input  logic          treq_ready_i,
  output ring_req_msg_t treq_o,

  // Persistent slot
  output logic          pers_req_valid_o,
  output line_t         pers_req_line_o,
  input  logic          pers_req_ready_i,
  output logic          pers_done_o,

  // Destination-set predictor
  output logic          pred_lkp_valid_o,
  output line_t         pred_lkp_line_o,
  input  logic          pred_hit_i,
  input  slice_mask_t   pred_dest_i,

  // Status
  output logic [MshrIdxW:0] busy_count_o
);

endmodule
