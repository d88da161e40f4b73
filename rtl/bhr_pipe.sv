// Slice pipeline

`include "bhr_assert.svh"

module bhr_pipe
  import bhr_pkg::*;
#(
  parameter bit ATOMICS_EN = 1'b1
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  slice_id_t     slice_id_i,
  input  cfg_t          cfg_i,

  // Responses for the cache
  input  logic          rsp_valid_i,
  output logic          rsp_ready_o,
  input  rsp_pkt_t      rsp_i,

  // Hold replays from the MSHR file
  input  logic          hold_valid_i,
  output logic          hold_ready_o,
  input  hold_op_t      hold_i,

  // Parked requests replayed by the front end
  input  logic          preplay_valid_i,
  output logic          preplay_ready_o,
  input  fe_req_t       preplay_i,
  input  logic [ParkIdxW-1:0] preplay_slot_i,
  input  logic          preplay_hold_i,

  // Persistent forwards
  input  logic          pfwd_valid_i,
  output logic          pfwd_ready_o,
  input  pfwd_t         pfwd_i,

  // Snoops
  input  logic          snp_valid_i,
  output logic          snp_ready_o,
  input  ring_req_msg_t snp_i,

  // Write-combining drains
  input  logic          drain_valid_i,
  output logic          drain_ready_o,
  input  wcb_idx_t      drain_idx_i,
  input  line_t         drain_line_i,

  // New crossbar requests
  input  logic          xreq_valid_i,
  output logic          xreq_ready_o,
  input  fe_req_t       xreq_i,

  // Front end: response slots, responses, parking, store completion
  input  logic          rslot_avail_i,
  output logic          rslot_rsv_o,
  output logic          rslot_cancel_o,
  output logic          prsp_valid_o,
  output xbar_rsp_t     prsp_o,
  output logic          park_valid_o,
  output fe_req_t       park_o,
  output park_cause_e   park_cause_o,
  output mshr_idx_t     park_mshr_o,
  output logic          presult_valid_o,
  output logic [ParkIdxW-1:0] presult_slot_o,
  output logic          presult_served_o,
  output park_cause_e   presult_cause_o,
  output mshr_idx_t     presult_mshr_o,
  output logic          pklkp_valid_o,
  output line_t         pklkp_line_o,
  input  logic          pklkp_hit_i,
  output logic          store_done_valid_o,
  output logic          store_done_epoch_o,
  output logic          store_done_error_o,

  // Ring stop: cache replies and evictions
  output logic          crsv_valid_o,
  output slice_id_t     crsv_dest_o,
  output agent_e        crsv_agent_o,
  input  logic          crsv_ready_i,
  output logic          crsv_cancel_o,
  output slice_id_t     crsv_cancel_dest_o,
  output agent_e        crsv_cancel_agent_o,
  output logic          cpush_valid_o,
  output rsp_pkt_t      cpush_o,
  output logic          evq_rsv_valid_o,
  input  logic          evq_rsv_ready_i,
  output logic          evq_cancel_o,
  output logic          evq_push_valid_o,
  output rsp_pkt_t      evq_push_o,

  // MSHR file
  output logic          mlkp_valid_o,
  output line_t         mlkp_line_o,
  output set_t          mlkp_set_o,
  input  mshr_view_t    mlkp_view_i,
  input  way_mask_t     mlkp_busy_ways_i,
  input  logic          mlkp_first_valid_i,
  input  mshr_target_t  mlkp_first_i,
  input  logic          mfree_avail_i,
  input  mshr_idx_t     mfree_idx_i,
  output logic          malloc_valid_o,
  output line_t         malloc_line_o,
  output set_t          malloc_set_o,
  output way_t          malloc_way_o,
  output need_e         malloc_need_o,
  output logic          malloc_escalate_o,
  output logic          malloc_target_valid_o,
  output mshr_target_t  malloc_target_o,
  output logic          mtgt_valid_o,
  output mshr_idx_t     mtgt_idx_o,
  output mshr_target_t  mtgt_o,
  output logic          mneed_write_valid_o,
  output mshr_idx_t     mneed_write_idx_o,
  output logic          mstate_valid_o,
  output mshr_idx_t     mstate_idx_o,
  output tag_entry_t    mstate_o,
  output logic          mmemwait_valid_o,
  output mshr_idx_t     mmemwait_idx_o,
  output logic          mmemdone_valid_o,
  output mshr_idx_t     mmemdone_idx_o,
  output logic          mmemerr_valid_o,
  output mshr_idx_t     mmemerr_idx_o,
  output logic          mhold_done_valid_o,
  output mshr_idx_t     mhold_done_idx_o,
  output logic [TargetIdxW-1:0] mhold_done_slot_o,
  output logic          mhold_done_served_o,

  // Persistent table
  output logic          plkp_valid_o,
  output line_t         plkp_line_o,
  input  logic          plkp_hit_i,
  input  slice_id_t     plkp_winner_i,
  input  ptable_entry_t [NumSlices-1:0] pt_entries_i,
  output logic          pkick_valid_o,
  output line_t         pkick_line_o,

  // Write-combining buffer
  output logic          wlkp_valid_o,
  output line_t         wlkp_line_o,
  input  logic          wlkp_hit_i,
  input  wcb_idx_t      wlkp_idx_i,
  input  line_mask_t    wlkp_mask_i,
  input  logic          wlkp_ack_full_i,
  input  logic          wlkp_free_i,
  input  wcb_idx_t      wlkp_free_idx_i,
  output logic          wrd_valid_o,
  output wcb_idx_t      wrd_idx_o,
  input  line_data_t    wrd_data_i,
  output logic          wmerge_valid_o,
  output wcb_idx_t      wmerge_idx_o,
  output logic          wmerge_alloc_o,
  output line_t         wmerge_line_o,
  output logic          wmerge_sector_o,
  output sector_mask_t  wmerge_mask_o,
  output logic          wmerge_device_o,
  output xbar_id_t      wmerge_id_o,
  output sector_data_t  wmerge_data_o,
  output logic          wfree_valid_o,
  output wcb_idx_t      wfree_idx_o,
  output logic          wwait_valid_o,
  output wcb_idx_t      wwait_idx_o,
  output logic          wdiscard_valid_o,
  output wcb_idx_t      wdiscard_idx_o,

  // Duplicate tags in the snoop responder
  output logic          dtag_wr_valid_o,
  output set_t          dtag_wr_set_o,
  output way_t          dtag_wr_way_o,
  output dup_tag_t      dtag_wr_o,

  // Protocol error
  output err_event_t    proto_err_o
);

endmodule
