// Cache agent

`include "bhr_assert.svh"

module bhr_l2_cache
  import bhr_pkg::*;
#(
    parameter bit ATOMICS_EN = 1'b1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,
    input logic      mem_ready_i,
    input logic      xbar_open_i,
    input cfg_t      cfg_i,

    // Crossbar request
    input  logic      xbar_req_valid_i,
    output logic      xbar_req_ready_o,
    input  xbar_req_t xbar_req_i,

    // Crossbar response
    output logic      xbar_rsp_valid_o,
    input  logic      xbar_rsp_ready_i,
    output xbar_rsp_t xbar_rsp_o,

    // Ring responses for the cache
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  rsp_pkt_t rsp_i,

    // Replies to other caches
    output logic      crsv_valid_o,
    output slice_id_t crsv_dest_o,
    output agent_e    crsv_agent_o,
    input  logic      crsv_ready_i,
    output logic      crsv_cancel_o,
    output slice_id_t crsv_cancel_dest_o,
    output agent_e    crsv_cancel_agent_o,
    output logic      cpush_valid_o,
    output rsp_pkt_t  cpush_o,

    // Evictions to the home agents
    output logic     evq_rsv_valid_o,
    input  logic     evq_rsv_ready_i,
    output logic     evq_cancel_o,
    output logic     evq_push_valid_o,
    output rsp_pkt_t evq_push_o,

    // Transient requests
    output logic          treq_valid_o,
    input  logic          treq_ready_i,
    output ring_req_msg_t treq_o,

    // Snoops
    input  logic          snp_valid_i,
    output logic          snp_ready_o,
    input  ring_req_msg_t snp_i,

    // Duplicate tag writes
    output logic     dtag_wr_valid_o,
    output set_t     dtag_wr_set_o,
    output way_t     dtag_wr_way_o,
    output dup_tag_t dtag_wr_o,

    // Persistent table
    input  ptable_entry_t [NumSlices-1:0] pt_entries_i,
    output logic                          plkp_valid_o,
    output line_t                         plkp_line_o,
    input  logic                          plkp_hit_i,
    input  slice_id_t                     plkp_winner_i,
    input  logic                          pfwd_valid_i,
    output logic                          pfwd_ready_o,
    input  pfwd_t                         pfwd_i,
    output logic                          pkick_valid_o,
    output line_t                         pkick_line_o,
    output logic                          pers_req_valid_o,
    output line_t                         pers_req_line_o,
    input  logic                          pers_req_ready_i,
    output logic                          pers_done_o,

    // Predictor
    output logic        pred_lkp_valid_o,
    output line_t       pred_lkp_line_o,
    input  logic        pred_hit_i,
    input  slice_mask_t pred_dest_i,

    // Status and errors
    output logic       [MshrIdxW:0] mshr_busy_o,
    output wcb_mask_t               wcb_valid_o,
    output err_event_t              proto_err_o,
    output err_event_t              wcb_err_o,

    // Performance events
    output pipe_events_t  pipe_events_o,
    output mshr_events_t  mshr_events_o,
    output cache_events_t events_o
);

  // Front end to pipeline
  logic xreq_valid;
  logic xreq_ready;
  fe_req_t xreq;
  logic preplay_valid;
  logic preplay_ready;
  fe_req_t preplay;
  logic [ParkIdxW-1:0] preplay_slot;
  logic preplay_hold;
  park_cause_e preplay_cause;
  logic preplay_error;
  logic presult_valid;
  logic [ParkIdxW-1:0] presult_slot;
  logic presult_served;
  park_cause_e presult_cause;
  mshr_idx_t presult_mshr;
  logic park_valid;
  fe_req_t park;
  park_cause_e park_cause;
  mshr_idx_t park_mshr;
  logic park_error;
  logic pklkp_valid;
  line_t pklkp_line;
  logic pklkp_hit;
  logic rslot_avail;
  logic rslot_rsv;
  logic rslot_cancel;
  logic prsp_valid;
  xbar_rsp_t prsp;
  logic store_done_valid;
  logic store_done_epoch;
  logic store_done_error;

  // MSHR file
  logic mlkp_valid;
  line_t mlkp_line;
  set_t mlkp_set;
  mshr_view_t mlkp_view;
  way_mask_t mlkp_busy_ways;
  logic mlkp_first_valid;
  mshr_target_t mlkp_first;
  logic mfree_avail;
  mshr_idx_t mfree_idx;
  logic malloc_valid;
  logic malloc_clean;
  line_t malloc_line;
  set_t malloc_set;
  way_t malloc_way;
  need_e malloc_need;
  logic malloc_escalate;
  logic malloc_target_valid;
  logic read_miss;
  mshr_target_t malloc_target;
  logic mtgt_valid;
  mshr_idx_t mtgt_idx;
  mshr_target_t mtgt;
  logic mneed_write_valid;
  mshr_idx_t mneed_write_idx;
  logic mstate_valid;
  mshr_idx_t mstate_idx;
  tag_entry_t mstate;
  logic mmemwait_valid;
  mshr_idx_t mmemwait_idx;
  logic mmemdone_valid;
  mshr_idx_t mmemdone_idx;
  logic mmemerr_valid;
  mshr_idx_t mmemerr_idx;
  logic hold_valid;
  logic hold_ready;
  hold_op_t hold;
  logic mhold_done_valid;
  mshr_idx_t mhold_done_idx;
  logic [TargetIdxW-1:0] mhold_done_slot;
  logic mhold_done_served;
  logic hpark_start;
  mshr_idx_t hpark_idx;
  logic hpark_done;
  logic retire_valid;
  mshr_idx_t retire_idx;
  line_t retire_line;


  // Write-combining buffer
  logic wlkp_valid;
  line_t wlkp_line;
  logic wlkp_hit;
  wcb_idx_t wlkp_idx;
  line_mask_t wlkp_mask;
  logic wlkp_ack_full;
  logic wlkp_free;
  wcb_idx_t wlkp_free_idx;
  logic wrd_valid;
  wcb_idx_t wrd_idx;
  line_data_t wrd_data;
  logic wmerge_valid;
  wcb_idx_t wmerge_idx;
  logic wmerge_alloc;
  line_t wmerge_line;
  logic wmerge_sector;
  sector_mask_t wmerge_mask;
  logic wmerge_device;
  xbar_id_t wmerge_id;
  sector_data_t wmerge_data;
  logic drain_valid;
  logic drain_ready;
  wcb_idx_t drain_idx;
  line_t drain_line;
  logic wfree_valid;
  wcb_idx_t wfree_idx;
  logic wwait_valid;
  wcb_idx_t wwait_idx;
  logic wdiscard_valid;
  wcb_idx_t wdiscard_idx;
  logic wack_valid;
  logic wack_ready;
  xbar_rsp_t wack;
  wcb_mask_t wcb_drained;
  wcb_mask_t wcb_discarded;

  // Front end
  bhr_frontend #(
      .ATOMICS_EN(ATOMICS_EN)
  ) u_frontend (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mem_ready_i       (xbar_open_i),
      .cfg_i             (cfg_i),
      .xbar_req_valid_i  (xbar_req_valid_i),
      .xbar_req_ready_o  (xbar_req_ready_o),
      .xbar_req_i        (xbar_req_i),
      .xbar_rsp_valid_o  (xbar_rsp_valid_o),
      .xbar_rsp_ready_i  (xbar_rsp_ready_i),
      .xbar_rsp_o        (xbar_rsp_o),
      .xreq_valid_o      (xreq_valid),
      .xreq_ready_i      (xreq_ready),
      .xreq_o            (xreq),
      .preplay_valid_o   (preplay_valid),
      .preplay_ready_i   (preplay_ready),
      .preplay_o         (preplay),
      .preplay_slot_o    (preplay_slot),
      .preplay_hold_o    (preplay_hold),
      .preplay_cause_o   (preplay_cause),
      .preplay_error_o   (preplay_error),
      .presult_valid_i   (presult_valid),
      .presult_slot_i    (presult_slot),
      .presult_served_i  (presult_served),
      .presult_cause_i   (presult_cause),
      .presult_mshr_i    (presult_mshr),
      .park_valid_i      (park_valid),
      .park_i            (park),
      .park_cause_i      (park_cause),
      .park_mshr_i       (park_mshr),
      .park_error_i      (park_error),
      .pklkp_valid_i     (pklkp_valid),
      .pklkp_line_i      (pklkp_line),
      .pklkp_hit_o       (pklkp_hit),
      .rslot_avail_o     (rslot_avail),
      .rslot_rsv_i       (rslot_rsv),
      .rslot_cancel_i    (rslot_cancel),
      .prsp_valid_i      (prsp_valid),
      .prsp_i            (prsp),
      .store_done_valid_i(store_done_valid),
      .store_done_epoch_i(store_done_epoch),
      .store_done_error_i(store_done_error),
      .retire_valid_i    (retire_valid),
      .retire_idx_i      (retire_idx),
      .hpark_start_i     (hpark_start),
      .hpark_idx_i       (hpark_idx),
      .hpark_done_o      (hpark_done),
      .memerr_valid_i    (mmemerr_valid),
      .memerr_idx_i      (mmemerr_idx),
      .wcb_valid_i       (wcb_valid_o),
      .wcb_drained_i     (wcb_drained),
      .wcb_discarded_i   (wcb_discarded),
      .wack_valid_i      (wack_valid),
      .wack_ready_o      (wack_ready),
      .wack_i            (wack)
  );

  // Write-combining buffer
  bhr_wcb u_wcb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lkp_valid_i    (wlkp_valid),
      .lkp_line_i     (wlkp_line),
      .lkp_hit_o      (wlkp_hit),
      .lkp_idx_o      (wlkp_idx),
      .lkp_mask_o     (wlkp_mask),
      .lkp_ack_full_o (wlkp_ack_full),
      .lkp_free_o     (wlkp_free),
      .lkp_free_idx_o (wlkp_free_idx),
      .rd_valid_i     (wrd_valid),
      .rd_idx_i       (wrd_idx),
      .rd_data_o      (wrd_data),
      .merge_valid_i  (wmerge_valid),
      .merge_idx_i    (wmerge_idx),
      .merge_alloc_i  (wmerge_alloc),
      .merge_line_i   (wmerge_line),
      .merge_sector_i (wmerge_sector),
      .merge_mask_i   (wmerge_mask),
      .merge_device_i (wmerge_device),
      .merge_id_i     (wmerge_id),
      .merge_data_i   (wmerge_data),
      .drain_valid_o  (drain_valid),
      .drain_ready_i  (drain_ready),
      .drain_idx_o    (drain_idx),
      .drain_line_o   (drain_line),
      .free_valid_i   (wfree_valid),
      .free_idx_i     (wfree_idx),
      .wait_valid_i   (wwait_valid),
      .wait_idx_i     (wwait_idx),
      .discard_valid_i(wdiscard_valid),
      .discard_idx_i  (wdiscard_idx),
      .ack_valid_o    (wack_valid),
      .ack_ready_i    (wack_ready),
      .ack_o          (wack),
      .valid_o        (wcb_valid_o),
      .drained_o      (wcb_drained),
      .discarded_o    (wcb_discarded),
      .err_o          (wcb_err_o)
  );

  // Pipeline
  bhr_pipe #(
      .ATOMICS_EN(ATOMICS_EN)
  ) u_pipe (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slice_id_i           (slice_id_i),
      .cfg_i                (cfg_i),
      .rsp_valid_i          (rsp_valid_i),
      .rsp_ready_o          (rsp_ready_o),
      .rsp_i                (rsp_i),
      .hold_valid_i         (hold_valid),
      .hold_ready_o         (hold_ready),
      .hold_i               (hold),
      .preplay_valid_i      (preplay_valid),
      .preplay_ready_o      (preplay_ready),
      .preplay_i            (preplay),
      .preplay_slot_i       (preplay_slot),
      .preplay_hold_i       (preplay_hold),
      .preplay_cause_i      (preplay_cause),
      .preplay_error_i      (preplay_error),
      .pfwd_valid_i         (pfwd_valid_i),
      .pfwd_ready_o         (pfwd_ready_o),
      .pfwd_i               (pfwd_i),
      .snp_valid_i          (snp_valid_i),
      .snp_ready_o          (snp_ready_o),
      .snp_i                (snp_i),
      .drain_valid_i        (drain_valid),
      .drain_ready_o        (drain_ready),
      .drain_idx_i          (drain_idx),
      .drain_line_i         (drain_line),
      .xreq_valid_i         (xreq_valid),
      .xreq_ready_o         (xreq_ready),
      .xreq_i               (xreq),
      .rslot_avail_i        (rslot_avail),
      .rslot_rsv_o          (rslot_rsv),
      .rslot_cancel_o       (rslot_cancel),
      .prsp_valid_o         (prsp_valid),
      .prsp_o               (prsp),
      .park_valid_o         (park_valid),
      .park_o               (park),
      .park_cause_o         (park_cause),
      .park_mshr_o          (park_mshr),
      .park_error_o         (park_error),
      .presult_valid_o      (presult_valid),
      .presult_slot_o       (presult_slot),
      .presult_served_o     (presult_served),
      .presult_cause_o      (presult_cause),
      .presult_mshr_o       (presult_mshr),
      .pklkp_valid_o        (pklkp_valid),
      .pklkp_line_o         (pklkp_line),
      .pklkp_hit_i          (pklkp_hit),
      .store_done_valid_o   (store_done_valid),
      .store_done_epoch_o   (store_done_epoch),
      .store_done_error_o   (store_done_error),
      .crsv_valid_o         (crsv_valid_o),
      .crsv_dest_o          (crsv_dest_o),
      .crsv_agent_o         (crsv_agent_o),
      .crsv_ready_i         (crsv_ready_i),
      .crsv_cancel_o        (crsv_cancel_o),
      .crsv_cancel_dest_o   (crsv_cancel_dest_o),
      .crsv_cancel_agent_o  (crsv_cancel_agent_o),
      .cpush_valid_o        (cpush_valid_o),
      .cpush_o              (cpush_o),
      .evq_rsv_valid_o      (evq_rsv_valid_o),
      .evq_rsv_ready_i      (evq_rsv_ready_i),
      .evq_cancel_o         (evq_cancel_o),
      .evq_push_valid_o     (evq_push_valid_o),
      .evq_push_o           (evq_push_o),
      .mlkp_valid_o         (mlkp_valid),
      .mlkp_line_o          (mlkp_line),
      .mlkp_set_o           (mlkp_set),
      .mlkp_view_i          (mlkp_view),
      .mlkp_busy_ways_i     (mlkp_busy_ways),
      .mlkp_first_valid_i   (mlkp_first_valid),
      .mlkp_first_i         (mlkp_first),
      .mfree_avail_i        (mfree_avail),
      .mfree_idx_i          (mfree_idx),
      .malloc_valid_o       (malloc_valid),
      .malloc_clean_o       (malloc_clean),
      .malloc_line_o        (malloc_line),
      .malloc_set_o         (malloc_set),
      .malloc_way_o         (malloc_way),
      .malloc_need_o        (malloc_need),
      .malloc_escalate_o    (malloc_escalate),
      .malloc_target_valid_o(malloc_target_valid),
      .malloc_target_o      (malloc_target),
      .mtgt_valid_o         (mtgt_valid),
      .mtgt_idx_o           (mtgt_idx),
      .mtgt_o               (mtgt),
      .mneed_write_valid_o  (mneed_write_valid),
      .mneed_write_idx_o    (mneed_write_idx),
      .mstate_valid_o       (mstate_valid),
      .mstate_idx_o         (mstate_idx),
      .mstate_o             (mstate),
      .mmemwait_valid_o     (mmemwait_valid),
      .mmemwait_idx_o       (mmemwait_idx),
      .mmemdone_valid_o     (mmemdone_valid),
      .mmemdone_idx_o       (mmemdone_idx),
      .mmemerr_valid_o      (mmemerr_valid),
      .mmemerr_idx_o        (mmemerr_idx),
      .mhold_done_valid_o   (mhold_done_valid),
      .mhold_done_idx_o     (mhold_done_idx),
      .mhold_done_slot_o    (mhold_done_slot),
      .mhold_done_served_o  (mhold_done_served),
      .plkp_valid_o         (plkp_valid_o),
      .plkp_line_o          (plkp_line_o),
      .plkp_hit_i           (plkp_hit_i),
      .plkp_winner_i        (plkp_winner_i),
      .pt_entries_i         (pt_entries_i),
      .pkick_valid_o        (pkick_valid_o),
      .pkick_line_o         (pkick_line_o),
      .wlkp_valid_o         (wlkp_valid),
      .wlkp_line_o          (wlkp_line),
      .wlkp_hit_i           (wlkp_hit),
      .wlkp_idx_i           (wlkp_idx),
      .wlkp_mask_i          (wlkp_mask),
      .wlkp_ack_full_i      (wlkp_ack_full),
      .wlkp_free_i          (wlkp_free),
      .wlkp_free_idx_i      (wlkp_free_idx),
      .wrd_valid_o          (wrd_valid),
      .wrd_idx_o            (wrd_idx),
      .wrd_data_i           (wrd_data),
      .wmerge_valid_o       (wmerge_valid),
      .wmerge_idx_o         (wmerge_idx),
      .wmerge_alloc_o       (wmerge_alloc),
      .wmerge_line_o        (wmerge_line),
      .wmerge_sector_o      (wmerge_sector),
      .wmerge_mask_o        (wmerge_mask),
      .wmerge_device_o      (wmerge_device),
      .wmerge_id_o          (wmerge_id),
      .wmerge_data_o        (wmerge_data),
      .wfree_valid_o        (wfree_valid),
      .wfree_idx_o          (wfree_idx),
      .wwait_valid_o        (wwait_valid),
      .wwait_idx_o          (wwait_idx),
      .wdiscard_valid_o     (wdiscard_valid),
      .wdiscard_idx_o       (wdiscard_idx),
      .dtag_wr_valid_o      (dtag_wr_valid_o),
      .dtag_wr_set_o        (dtag_wr_set_o),
      .dtag_wr_way_o        (dtag_wr_way_o),
      .dtag_wr_o            (dtag_wr_o),
      .proto_err_o          (proto_err_o),
      .read_miss_o          (read_miss),
      .events_o             (pipe_events_o)
  );

  // MSHR file
  bhr_mshr_file u_mshr_file (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .slice_id_i          (slice_id_i),
      .mem_ready_i         (mem_ready_i),
      .cfg_i               (cfg_i),
      .pt_entries_i        (pt_entries_i),
      .lkp_valid_i         (mlkp_valid),
      .lkp_line_i          (mlkp_line),
      .lkp_set_i           (mlkp_set),
      .lkp_view_o          (mlkp_view),
      .lkp_busy_ways_o     (mlkp_busy_ways),
      .lkp_first_valid_o   (mlkp_first_valid),
      .lkp_first_o         (mlkp_first),
      .free_avail_o        (mfree_avail),
      .free_idx_o          (mfree_idx),
      .alloc_valid_i       (malloc_valid),
      .alloc_clean_i       (malloc_clean),
      .alloc_line_i        (malloc_line),
      .alloc_set_i         (malloc_set),
      .alloc_way_i         (malloc_way),
      .alloc_need_i        (malloc_need),
      .alloc_escalate_i    (malloc_escalate),
      .alloc_target_valid_i(malloc_target_valid),
      .alloc_target_i      (malloc_target),
      .tgt_valid_i         (mtgt_valid),
      .tgt_idx_i           (mtgt_idx),
      .tgt_i               (mtgt),
      .need_write_valid_i  (mneed_write_valid),
      .need_write_idx_i    (mneed_write_idx),
      .state_valid_i       (mstate_valid),
      .state_idx_i         (mstate_idx),
      .state_i             (mstate),
      .memwait_valid_i     (mmemwait_valid),
      .memwait_idx_i       (mmemwait_idx),
      .memdone_valid_i     (mmemdone_valid),
      .memdone_idx_i       (mmemdone_idx),
      .memerr_valid_i      (mmemerr_valid),
      .memerr_idx_i        (mmemerr_idx),
      .hold_valid_o        (hold_valid),
      .hold_ready_i        (hold_ready),
      .hold_o              (hold),
      .hold_done_valid_i   (mhold_done_valid),
      .hold_done_idx_i     (mhold_done_idx),
      .hold_done_slot_i    (mhold_done_slot),
      .hold_done_served_i  (mhold_done_served),
      .hpark_start_o       (hpark_start),
      .hpark_idx_o         (hpark_idx),
      .hpark_done_i        (hpark_done),
      .retire_valid_o      (retire_valid),
      .retire_idx_o        (retire_idx),
      .retire_line_o       (retire_line),
      .treq_valid_o        (treq_valid_o),
      .treq_ready_i        (treq_ready_i),
      .treq_o              (treq_o),
      .pers_req_valid_o    (pers_req_valid_o),
      .pers_req_line_o     (pers_req_line_o),
      .pers_req_ready_i    (pers_req_ready_i),
      .pers_done_o         (pers_done_o),
      .pred_lkp_valid_o    (pred_lkp_valid_o),
      .pred_lkp_line_o     (pred_lkp_line_o),
      .pred_hit_i          (pred_hit_i),
      .pred_dest_i         (pred_dest_i),
      .busy_count_o        (mshr_busy_o),
      .events_o            (mshr_events_o)
  );

  // The front end wakes parked requests by MSHR index, so the retiring line is not needed here
  logic unused_retire_line;
  assign unused_retire_line = ^retire_line;

  // Register the events seen between the units
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o.read_miss <= read_miss;
      events_o.load_join <= mtgt_valid && (mtgt.op == OP_LOAD);
      events_o.store_merge <= wmerge_valid;
      events_o.wcb_drain <= wfree_valid;
      events_o.alloc <= malloc_valid;
      events_o.alloc_idx <= mfree_idx;
    end
  end

endmodule
