// Slice pipeline testbench

`timescale 1ns / 1ps

module bhr_pipe_tb;
  import bhr_pkg::*;

  localparam slice_id_t SelfId = slice_id_t'(1);
  localparam int NumLines = 12;
  localparam int RespSlots = 4;
  localparam int AckMax = 4;
  localparam int MaxAge = 30000;
  localparam int ReplyStage = 3;
  localparam int PhaseWait = 0;
  localparam int PhaseTargets = 1;
  localparam int PhasePark = 2;
  localparam int PhaseDrain = 3;

  // Knobs
  string test_name;
  int seed;
  int num_reqs;
  int max_cycles;
  int mshr_limit;
  int req_rate;
  int snoop_rate;
  int stray_rate;
  int pers_rate;
  int deliver_min;
  int deliver_max;
  int xbar_ready_rate;
  int crsv_rate;
  int evq_rate;
  int store_share;
  int atomic_share;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint now;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Pipeline ports
  cfg_t cfg;
  logic rsp_valid;
  logic rsp_ready;
  rsp_pkt_t rsp;
  logic hold_valid;
  logic hold_ready;
  hold_op_t hold;
  logic preplay_valid;
  logic preplay_ready;
  fe_req_t preplay;
  logic [ParkIdxW-1:0] preplay_slot;
  logic preplay_hold;
  park_cause_e preplay_cause;
  logic pfwd_valid;
  logic pfwd_ready;
  pfwd_t pfwd;
  logic snp_valid;
  logic snp_ready;
  ring_req_msg_t snp;
  logic drain_valid;
  logic drain_ready;
  wcb_idx_t drain_idx;
  line_t drain_line;
  logic xreq_valid;
  logic xreq_ready;
  fe_req_t xreq;
  logic rslot_avail;
  logic rslot_rsv;
  logic rslot_cancel;
  logic prsp_valid;
  xbar_rsp_t prsp;
  logic park_valid;
  fe_req_t park;
  park_cause_e park_cause;
  mshr_idx_t park_mshr;
  logic presult_valid;
  logic [ParkIdxW-1:0] presult_slot;
  logic presult_served;
  park_cause_e presult_cause;
  mshr_idx_t presult_mshr;
  logic pklkp_valid;
  line_t pklkp_line;
  logic pklkp_hit;
  logic store_done_valid;
  logic store_done_epoch;
  logic store_done_error;
  logic crsv_valid;
  slice_id_t crsv_dest;
  agent_e crsv_agent;
  logic crsv_ready;
  logic crsv_cancel;
  slice_id_t crsv_cancel_dest;
  agent_e crsv_cancel_agent;
  logic cpush_valid;
  rsp_pkt_t cpush;
  logic evq_rsv_valid;
  logic evq_rsv_ready;
  logic evq_cancel;
  logic evq_push_valid;
  rsp_pkt_t evq_push;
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
  logic mhold_done_valid;
  mshr_idx_t mhold_done_idx;
  logic [TargetIdxW-1:0] mhold_done_slot;
  logic mhold_done_served;
  logic plkp_valid;
  line_t plkp_line;
  logic plkp_hit;
  slice_id_t plkp_winner;
  ptable_entry_t [NumSlices-1:0] pt_entries;
  logic pkick_valid;
  line_t pkick_line;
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
  logic wfree_valid;
  wcb_idx_t wfree_idx;
  logic wwait_valid;
  wcb_idx_t wwait_idx;
  logic wdiscard_valid;
  wcb_idx_t wdiscard_idx;
  logic dtag_wr_valid;
  set_t dtag_wr_set;
  way_t dtag_wr_way;
  dup_tag_t dtag_wr;
  err_event_t proto_err;
  logic read_miss;
  pipe_events_t events;

  bhr_pipe #(
      .ATOMICS_EN(1'b1)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .slice_id_i           (SelfId),
      .cfg_i                (cfg),
      .rsp_valid_i          (rsp_valid),
      .rsp_ready_o          (rsp_ready),
      .rsp_i                (rsp),
      .hold_valid_i         (hold_valid),
      .hold_ready_o         (hold_ready),
      .hold_i               (hold),
      .preplay_valid_i      (preplay_valid),
      .preplay_ready_o      (preplay_ready),
      .preplay_i            (preplay),
      .preplay_slot_i       (preplay_slot),
      .preplay_hold_i       (preplay_hold),
      .preplay_cause_i      (preplay_cause),
      .preplay_error_i      (1'b0),
      .pfwd_valid_i         (pfwd_valid),
      .pfwd_ready_o         (pfwd_ready),
      .pfwd_i               (pfwd),
      .snp_valid_i          (snp_valid),
      .snp_ready_o          (snp_ready),
      .snp_i                (snp),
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
      .presult_valid_o      (presult_valid),
      .presult_slot_o       (presult_slot),
      .presult_served_o     (presult_served),
      .presult_cause_o      (presult_cause),
      .presult_mshr_o       (presult_mshr),
      .park_error_o         (),
      .pklkp_valid_o        (pklkp_valid),
      .pklkp_line_o         (pklkp_line),
      .pklkp_hit_i          (pklkp_hit),
      .store_done_valid_o   (store_done_valid),
      .store_done_epoch_o   (store_done_epoch),
      .store_done_error_o   (store_done_error),
      .crsv_valid_o         (crsv_valid),
      .crsv_dest_o          (crsv_dest),
      .crsv_agent_o         (crsv_agent),
      .crsv_ready_i         (crsv_ready),
      .crsv_cancel_o        (crsv_cancel),
      .crsv_cancel_dest_o   (crsv_cancel_dest),
      .crsv_cancel_agent_o  (crsv_cancel_agent),
      .cpush_valid_o        (cpush_valid),
      .cpush_o              (cpush),
      .evq_rsv_valid_o      (evq_rsv_valid),
      .evq_rsv_ready_i      (evq_rsv_ready),
      .evq_cancel_o         (evq_cancel),
      .evq_push_valid_o     (evq_push_valid),
      .evq_push_o           (evq_push),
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
      .plkp_valid_o         (plkp_valid),
      .plkp_line_o          (plkp_line),
      .plkp_hit_i           (plkp_hit),
      .plkp_winner_i        (plkp_winner),
      .pt_entries_i         (pt_entries),
      .pkick_valid_o        (pkick_valid),
      .pkick_line_o         (pkick_line),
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
      .dtag_wr_valid_o      (dtag_wr_valid),
      .dtag_wr_set_o        (dtag_wr_set),
      .dtag_wr_way_o        (dtag_wr_way),
      .dtag_wr_o            (dtag_wr),
      .proto_err_o          (proto_err),
      .read_miss_o          (read_miss),
      .events_o             (events)
  );

  `include "bhr_pipe_tb_models.svh"

endmodule
