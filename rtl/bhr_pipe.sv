// Slice pipeline

`include "bhr_assert.svh"

module bhr_pipe
  import bhr_pkg::*;
#(
    parameter bit ATOMICS_EN = 1'b1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,
    input cfg_t      cfg_i,

    // Responses for the cache
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  rsp_pkt_t rsp_i,

    // Hold replays from the MSHR file
    input  logic     hold_valid_i,
    output logic     hold_ready_o,
    input  hold_op_t hold_i,

    // Parked requests replayed by the front end
    input  logic                       preplay_valid_i,
    output logic                       preplay_ready_o,
    input  fe_req_t                    preplay_i,
    input  logic        [ParkIdxW-1:0] preplay_slot_i,
    input  logic                       preplay_hold_i,
    input  park_cause_e                preplay_cause_i,
    input  logic                       preplay_error_i,

    // Persistent forwards
    input  logic  pfwd_valid_i,
    output logic  pfwd_ready_o,
    input  pfwd_t pfwd_i,

    // Snoops
    input  logic          snp_valid_i,
    output logic          snp_ready_o,
    input  ring_req_msg_t snp_i,

    // Write-combining drains
    input  logic     drain_valid_i,
    output logic     drain_ready_o,
    input  wcb_idx_t drain_idx_i,
    input  line_t    drain_line_i,

    // New crossbar requests
    input  logic    xreq_valid_i,
    output logic    xreq_ready_o,
    input  fe_req_t xreq_i,

    // Front end: response slots, responses, parking, store completion
    input  logic                       rslot_avail_i,
    output logic                       rslot_rsv_o,
    output logic                       rslot_cancel_o,
    output logic                       prsp_valid_o,
    output xbar_rsp_t                  prsp_o,
    output logic                       park_valid_o,
    output fe_req_t                    park_o,
    output park_cause_e                park_cause_o,
    output mshr_idx_t                  park_mshr_o,
    output logic                       presult_valid_o,
    output logic        [ParkIdxW-1:0] presult_slot_o,
    output logic                       presult_served_o,
    output park_cause_e                presult_cause_o,
    output mshr_idx_t                  presult_mshr_o,
    output logic                       park_error_o,
    output logic                       pklkp_valid_o,
    output line_t                      pklkp_line_o,
    input  logic                       pklkp_hit_i,
    output logic                       store_done_valid_o,
    output logic                       store_done_epoch_o,
    output logic                       store_done_error_o,

    // Ring stop: cache replies and evictions
    output logic      crsv_valid_o,
    output slice_id_t crsv_dest_o,
    output agent_e    crsv_agent_o,
    input  logic      crsv_ready_i,
    output logic      crsv_cancel_o,
    output slice_id_t crsv_cancel_dest_o,
    output agent_e    crsv_cancel_agent_o,
    output logic      cpush_valid_o,
    output rsp_pkt_t  cpush_o,
    output logic      evq_rsv_valid_o,
    input  logic      evq_rsv_ready_i,
    output logic      evq_cancel_o,
    output logic      evq_push_valid_o,
    output rsp_pkt_t  evq_push_o,

    // MSHR file
    output logic                          mlkp_valid_o,
    output line_t                         mlkp_line_o,
    output set_t                          mlkp_set_o,
    input  mshr_view_t                    mlkp_view_i,
    input  way_mask_t                     mlkp_busy_ways_i,
    input  logic                          mlkp_first_valid_i,
    input  mshr_target_t                  mlkp_first_i,
    input  logic                          mfree_avail_i,
    input  mshr_idx_t                     mfree_idx_i,
    output logic                          malloc_valid_o,
    output logic                          malloc_clean_o,
    output line_t                         malloc_line_o,
    output set_t                          malloc_set_o,
    output way_t                          malloc_way_o,
    output need_e                         malloc_need_o,
    output logic                          malloc_escalate_o,
    output logic                          malloc_target_valid_o,
    output mshr_target_t                  malloc_target_o,
    output logic                          mtgt_valid_o,
    output mshr_idx_t                     mtgt_idx_o,
    output mshr_target_t                  mtgt_o,
    output logic                          mneed_write_valid_o,
    output mshr_idx_t                     mneed_write_idx_o,
    output logic                          mstate_valid_o,
    output mshr_idx_t                     mstate_idx_o,
    output tag_entry_t                    mstate_o,
    output logic                          mmemwait_valid_o,
    output mshr_idx_t                     mmemwait_idx_o,
    output logic                          mmemdone_valid_o,
    output mshr_idx_t                     mmemdone_idx_o,
    output logic                          mmemerr_valid_o,
    output mshr_idx_t                     mmemerr_idx_o,
    output logic                          mhold_done_valid_o,
    output mshr_idx_t                     mhold_done_idx_o,
    output logic         [TargetIdxW-1:0] mhold_done_slot_o,
    output logic                          mhold_done_served_o,

    // Persistent table
    output logic                          plkp_valid_o,
    output line_t                         plkp_line_o,
    input  logic                          plkp_hit_i,
    input  slice_id_t                     plkp_winner_i,
    input  ptable_entry_t [NumSlices-1:0] pt_entries_i,
    output logic                          pkick_valid_o,
    output line_t                         pkick_line_o,

    // Write-combining buffer
    output logic         wlkp_valid_o,
    output line_t        wlkp_line_o,
    input  logic         wlkp_hit_i,
    input  wcb_idx_t     wlkp_idx_i,
    input  line_mask_t   wlkp_mask_i,
    input  logic         wlkp_ack_full_i,
    input  logic         wlkp_free_i,
    input  wcb_idx_t     wlkp_free_idx_i,
    output logic         wrd_valid_o,
    output wcb_idx_t     wrd_idx_o,
    input  line_data_t   wrd_data_i,
    output logic         wmerge_valid_o,
    output wcb_idx_t     wmerge_idx_o,
    output logic         wmerge_alloc_o,
    output line_t        wmerge_line_o,
    output logic         wmerge_sector_o,
    output sector_mask_t wmerge_mask_o,
    output logic         wmerge_device_o,
    output xbar_id_t     wmerge_id_o,
    output sector_data_t wmerge_data_o,
    output logic         wfree_valid_o,
    output wcb_idx_t     wfree_idx_o,
    output logic         wwait_valid_o,
    output wcb_idx_t     wwait_idx_o,
    output logic         wdiscard_valid_o,
    output wcb_idx_t     wdiscard_idx_o,

    // Duplicate tags in the snoop responder
    output logic     dtag_wr_valid_o,
    output set_t     dtag_wr_set_o,
    output way_t     dtag_wr_way_o,
    output dup_tag_t dtag_wr_o,

    // Protocol error
    output err_event_t proto_err_o,

    // Performance events
    output logic         read_miss_o,
    output pipe_events_t events_o
);

  localparam int unsigned PlruW = (Ways > 1) ? Ways - 1 : 1;

  // Stage registers
  pipe_op_t p0_op;
  pipe_op_t p1_q;
  pipe_op_t p2_q;
  pipe_op_t p3_q;
  pipe_op_t p4_q;
  line_data_t p0_payload;
  line_data_t p1_payload_q;
  line_data_t p2_payload_q;
  line_data_t p3_payload_q;
  line_data_t p4_payload_q;
  pipe_act_t p2_act;
  pipe_act_t p3_act_q;
  pipe_act_t p4_act_q;

  // P1
  tag_entry_t [Ways-1:0] p1_entries;
  way_mask_t p1_match;
  way_mask_t p1_hit;
  way_mask_t p1_pers;
  mshr_target_t p1_tgt;

  // P2
  tag_entry_t [Ways-1:0] p2_entries_q;
  way_mask_t p2_match_q;
  way_mask_t p2_hit_q;
  way_mask_t p2_pers_q;
  tag_entry_t [Ways-1:0] p2_entries;
  way_mask_t p2_match;
  way_mask_t p2_hit;
  way_mask_t p2_exclude;
  logic [PlruW-1:0] p2_plru;
  logic p2_data_wr;
  logic [SectorsPerLine-1:0] p2_data_rd;
  logic p2_wrd;
  logic p2_store_done;
  logic p2_wfree;
  logic p2_wmerge;
  logic p2_wmerge_alloc;
  wcb_idx_t p2_wmerge_idx;
  logic p2_wwait;
  logic p2_wdiscard;
  logic p2_malloc;
  need_e p2_malloc_need;
  logic p2_malloc_target;
  logic p2_malloc_escalate;
  logic p2_mtgt;
  logic p2_mneed;
  logic p2_hold_done;
  logic p2_hold_served;
  logic p2_park;
  logic p2_presult;
  logic p2_served;
  park_cause_e p2_cause;
  mshr_idx_t p2_cause_mshr;
  logic p2_pkick;

  // P3 and P4
  logic [SectorsPerLine-1:0] data_req;
  logic data_we;
  set_t data_set;
  way_t data_way;
  line_data_t data_wdata;
  line_data_t p3_array;
  line_data_t p4_line;

  // Fields the pipeline carries along without reading in every stage
  logic unused_fields;
  assign unused_fields = ^{cfg_i.timeout, cfg_i.backoff_mask, cfg_i.predictor_en, p4_q, p4_act_q};

  // ---------------------------------------------------------------------------------------------
  // P0: source choice, reservations, lookups

  bhr_pipe_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_ready_o    (rsp_ready_o),
      .rsp_i          (rsp_i),
      .hold_valid_i   (hold_valid_i),
      .hold_ready_o   (hold_ready_o),
      .hold_i         (hold_i),
      .preplay_valid_i(preplay_valid_i),
      .preplay_ready_o(preplay_ready_o),
      .preplay_i      (preplay_i),
      .preplay_slot_i (preplay_slot_i),
      .preplay_hold_i (preplay_hold_i),
      .preplay_cause_i(preplay_cause_i),
      .preplay_error_i(preplay_error_i),
      .pfwd_valid_i   (pfwd_valid_i),
      .pfwd_ready_o   (pfwd_ready_o),
      .pfwd_i         (pfwd_i),
      .snp_valid_i    (snp_valid_i),
      .snp_ready_o    (snp_ready_o),
      .snp_i          (snp_i),
      .drain_valid_i  (drain_valid_i),
      .drain_ready_o  (drain_ready_o),
      .drain_idx_i    (drain_idx_i),
      .drain_line_i   (drain_line_i),
      .xreq_valid_i   (xreq_valid_i),
      .xreq_ready_o   (xreq_ready_o),
      .xreq_i         (xreq_i),
      .rslot_avail_i  (rslot_avail_i),
      .rslot_rsv_o    (rslot_rsv_o),
      .crsv_ready_i   (crsv_ready_i),
      .crsv_valid_o   (crsv_valid_o),
      .crsv_dest_o    (crsv_dest_o),
      .crsv_agent_o   (crsv_agent_o),
      .evq_ready_i    (evq_rsv_ready_i),
      .evq_rsv_valid_o(evq_rsv_valid_o),
      .p1_i           (p1_q),
      .p2_i           (p2_q),
      .p3_i           (p3_q),
      .op_o           (p0_op),
      .payload_o      (p0_payload)
  );

  // Lookups in every unit, results at P2
  assign mlkp_valid_o = p0_op.valid;
  assign mlkp_line_o = p0_op.line;
  assign mlkp_set_o = p0_op.set;
  assign wlkp_valid_o = p0_op.valid;
  assign wlkp_line_o = p0_op.line;
  assign plkp_valid_o = p0_op.valid;
  assign plkp_line_o = p0_op.line;
  // Ring responses look up too, so that the park list holds the line of a read error at P3
  assign pklkp_valid_o = p0_op.valid && ((p0_op.src == SRC_XBAR) || (p0_op.src == SRC_RSP) ||
                                         p0_op.replay);
  assign pklkp_line_o = p0_op.line;

  bhr_tag_array u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (p0_op.valid),
      .rd_set_i    (p0_op.set),
      .rd_entries_o(p1_entries),
      .wr_valid_i  (p3_q.valid && p3_act_q.tag_we),
      .wr_set_i    (p3_q.set),
      .wr_way_i    (p3_act_q.way),
      .wr_entry_i  (p3_act_q.tag)
  );

  // ---------------------------------------------------------------------------------------------
  // P1: tag compare, persistent lines, request target

  bhr_pipe_lookup u_lookup (
      .op_i        (p1_q),
      .payload_i   (p1_payload_q),
      .entries_i   (p1_entries),
      .pt_entries_i(pt_entries_i),
      .match_o     (p1_match),
      .hit_o       (p1_hit),
      .pers_o      (p1_pers),
      .tgt_o       (p1_tgt)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q <= '0;
      p2_q <= '0;
      p3_q <= '0;
      p4_q <= '0;
      p3_act_q <= '0;
      p4_act_q <= '0;
      p2_entries_q <= '0;
      p2_match_q <= '0;
      p2_hit_q <= '0;
      p2_pers_q <= '0;
    end else begin
      p1_q <= p0_op;
      p2_q <= p1_q;
      p2_q.tgt <= p1_tgt;
      p3_q <= p2_q;
      p4_q <= p3_q;
      p3_act_q <= p2_act;
      p4_act_q <= p3_act_q;
      p2_entries_q <= p1_entries;
      p2_match_q <= p1_match;
      p2_hit_q <= p1_hit;
      p2_pers_q <= p1_pers;
    end
  end

  // Wide data needs no reset
  always_ff @(posedge clk_i) begin
    p1_payload_q <= p0_payload;
    p2_payload_q <= p1_payload_q;
    p3_payload_q <= p2_payload_q;
    p4_payload_q <= p3_payload_q;
  end

  // ---------------------------------------------------------------------------------------------
  // P2: forwarding, decision, unit updates, data address

  // Patch the way written by the operation in P3. The way of a read-merge-write in P3 also stays
  // out of victim choice until its data is written.
  always_comb begin
    p2_entries = p2_entries_q;
    p2_match = p2_match_q;
    p2_hit = p2_hit_q;
    p2_exclude = '0;
    if (p3_q.valid && p3_act_q.tag_we && (p3_q.set == p2_q.set)) begin
      p2_entries[p3_act_q.way] = p3_act_q.tag;
      p2_match[p3_act_q.way] = (p3_act_q.tag.tag == line_tag(p2_q.line));
      p2_hit[p3_act_q.way] = p2_match[p3_act_q.way] && (p3_act_q.tag.tokens != '0);
    end
    if (p3_q.valid && p3_act_q.rmw_write && (p3_q.set == p2_q.set)) begin
      p2_exclude[p3_act_q.way] = 1'b1;
    end
  end

  bhr_plru u_plru (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_set_i   (p2_q.set),
      .rd_bits_o  (p2_plru),
      .upd_valid_i(p3_q.valid && p3_act_q.plru),
      .upd_set_i  (p3_q.set),
      .upd_way_i  (p3_act_q.way)
  );

  bhr_pipe_decide #(
      .ATOMICS_EN(ATOMICS_EN)
  ) u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (slice_id_i),
      .atomics_en_i     (cfg_i.atomics_en),
      .valid_i          (p2_q.valid),
      .src_i            (p2_q.src),
      .replay_i         (p2_q.replay),
      .replay_hold_i    (p2_q.replay_hold),
      .replay_cause_i   (p2_q.replay_cause),
      .replay_error_i   (p2_q.replay_error),
      .line_i           (p2_q.line),
      .set_i            (p2_q.set),
      .tgt_i            (p2_q.tgt),
      .hold_kind_i      (p2_q.hold_kind),
      .hold_error_i     (p2_q.hold_error),
      .hold_idx_i       (p2_q.hold_idx),
      .hold_way_i       (p2_q.hold_way),
      .rsp_hdr_i        (p2_q.rsp),
      .snp_kind_i       (p2_q.snp_kind),
      .snp_requester_i  (p2_q.peer),
      .snp_sector_i     (p2_q.snp_sector),
      .pfwd_winner_i    (p2_q.peer),
      .drain_idx_i      (p2_q.drain_idx),
      .rslot_i          (p2_q.rslot),
      .crsv_i           (p2_q.crsv),
      .evq_i            (p2_q.evq),
      .rmw_i            (p2_q.rmw),
      .entries_i        (p2_entries),
      .hit_i            (p2_hit),
      .match_i          (p2_match),
      .pers_i           (p2_pers_q),
      .exclude_i        (p2_exclude),
      .plru_i           (p2_plru),
      .view_i           (mlkp_view_i),
      .busy_i           (mlkp_busy_ways_i),
      .mfree_avail_i    (mfree_avail_i),
      .mfree_idx_i      (mfree_idx_i),
      .wlkp_hit_i       (wlkp_hit_i),
      .wlkp_idx_i       (wlkp_idx_i),
      .wlkp_ack_full_i  (wlkp_ack_full_i),
      .wlkp_free_i      (wlkp_free_i),
      .wlkp_free_idx_i  (wlkp_free_idx_i),
      .plkp_hit_i       (plkp_hit_i),
      .plkp_winner_i    (plkp_winner_i),
      .pklkp_hit_i      (pklkp_hit_i),
      .way_o            (p2_act.way),
      .tag_we_o         (p2_act.tag_we),
      .tag_o            (p2_act.tag),
      .state_o          (p2_act.state),
      .state_idx_o      (p2_act.state_idx),
      .plru_o           (p2_act.plru),
      .data_rd_o        (p2_data_rd),
      .data_wr_o        (p2_data_wr),
      .rmw_write_o      (p2_act.rmw_write),
      .amo_o            (p2_act.amo),
      .respond_o        (p2_act.respond),
      .respond_error_o  (p2_act.respond_error),
      .bypass_o         (p2_act.bypass),
      .store_done_o     (p2_store_done),
      .wrd_o            (p2_wrd),
      .wmerge_o         (p2_wmerge),
      .wmerge_alloc_o   (p2_wmerge_alloc),
      .wmerge_idx_o     (p2_wmerge_idx),
      .wfree_o          (p2_wfree),
      .wwait_o          (p2_wwait),
      .wdiscard_o       (p2_wdiscard),
      .wcb_idx_o        (p2_act.wcb_idx),
      .malloc_o         (p2_malloc),
      .malloc_need_o    (p2_malloc_need),
      .malloc_target_o  (p2_malloc_target),
      .malloc_escalate_o(p2_malloc_escalate),
      .malloc_clean_o   (malloc_clean_o),
      .mtgt_o           (p2_mtgt),
      .mneed_o          (p2_mneed),
      .mmemwait_o       (p2_act.mmemwait),
      .mmemdone_o       (p2_act.mmemdone),
      .mmemerr_o        (p2_act.mmemerr),
      .hold_done_o      (p2_hold_done),
      .hold_served_o    (p2_hold_served),
      .park_o           (p2_park),
      .presult_o        (p2_presult),
      .served_o         (p2_served),
      .cause_o          (p2_cause),
      .cause_mshr_o     (p2_cause_mshr),
      .stay_o           (p2_act.stay),
      .cpush_o          (p2_act.cpush),
      .evict_o          (p2_act.evict),
      .push_hdr_o       (p2_act.hdr),
      .push_payload_o   (p2_act.push_payload),
      .pkick_o          (p2_pkick),
      .err_o            (p2_act.err)
  );

  assign p2_act.wrd = p2_wrd;
  assign p2_act.wmask = wlkp_mask_i;

  // MSHR file updates
  assign malloc_valid_o = p2_q.valid && p2_malloc;
  assign malloc_line_o = p2_q.line;
  assign malloc_set_o = p2_q.set;
  assign malloc_way_o = p2_act.way;
  assign malloc_need_o = p2_malloc_need;
  assign malloc_escalate_o = p2_malloc_escalate;
  assign malloc_target_valid_o = p2_malloc_target;
  assign malloc_target_o = p2_q.tgt;
  assign mtgt_valid_o = p2_q.valid && p2_mtgt;
  assign mtgt_idx_o = mlkp_view_i.idx;
  assign mtgt_o = p2_q.tgt;
  assign mneed_write_valid_o = p2_q.valid && p2_mneed;
  assign mneed_write_idx_o = mlkp_view_i.idx;

  // Loads that allocate an MSHR, and parked loads answered with a read error, which never join
  // or allocate one
  assign read_miss_o = (malloc_valid_o && malloc_target_valid_o && (malloc_target_o.op == OP_LOAD)) ||
      (p2_q.valid && p2_q.replay && (p2_q.tgt.op == OP_LOAD) && p2_act.respond_error);

  // Parking and replay results
  assign park_valid_o = p2_q.valid && p2_park;
  assign park_cause_o = p2_cause;
  assign park_mshr_o = p2_cause_mshr;
  assign presult_valid_o = p2_q.valid && p2_presult;
  assign presult_slot_o = p2_q.slot;
  assign presult_served_o = p2_served;
  assign presult_cause_o = p2_cause;
  assign presult_mshr_o = p2_cause_mshr;

  // Mark a request that stays parked behind a failed memory read
  assign park_error_o = mlkp_view_i.hit && mlkp_view_i.error;

  // Write-combining buffer updates; merge data follows at P3. An entry is freed here, where the
  // drain reads its row, so that the lookup of every later operation already misses it. The row
  // stays intact until a later allocation writes it at its own P3.
  assign wrd_valid_o = p2_q.valid && p2_wrd;
  assign wrd_idx_o = wlkp_idx_i;
  assign wmerge_valid_o = p2_q.valid && p2_wmerge;
  assign wmerge_idx_o = p2_wmerge_idx;
  assign wmerge_alloc_o = p2_wmerge_alloc;
  assign wmerge_line_o = p2_q.line;
  assign wmerge_sector_o = p2_q.tgt.sector;
  assign wmerge_mask_o = p2_q.mask;
  assign wmerge_device_o = (p2_q.scope == SCOPE_DEVICE);
  assign wmerge_id_o = p2_q.id;
  assign wmerge_data_o = p3_payload_q[SectorBits-1:0];
  assign wfree_valid_o = p2_q.valid && p2_wfree;
  assign wfree_idx_o = p2_act.wcb_idx;
  assign wwait_valid_o = p2_q.valid && p2_wwait;
  assign wwait_idx_o = p2_act.wcb_idx;
  assign wdiscard_valid_o = p2_q.valid && p2_wdiscard;
  assign wdiscard_idx_o = wlkp_idx_i;

  // Stores count as done for device releases in the cycle they merge, or are dropped with an error
  assign store_done_valid_o = p2_q.valid && p2_store_done;
  assign store_done_epoch_o = p2_q.epoch;
  assign store_done_error_o = p2_act.respond_error;

  // Persistent table kick
  assign pkick_valid_o = p2_q.valid && p2_pkick;
  assign pkick_line_o = p2_q.line;

  // Data array: the read-merge-write of P4 takes the slot that P0 kept free for it
  always_comb begin
    logic [SectorsPerLine-1:0] req;
    logic we;
    set_t set;
    way_t way;
    line_data_t wdata;
    req = '0;
    we = 1'b0;
    set = p2_q.set;
    way = p2_act.way;
    wdata = p2_payload_q;
    if (p4_q.valid && p4_act_q.rmw_write) begin
      req = '1;
      we = 1'b1;
      set = p4_q.set;
      way = p4_act_q.way;
      wdata = p4_line;
    end else if (p2_q.valid && p2_data_wr) begin
      req = '1;
      we  = 1'b1;
    end else if (p2_q.valid) begin
      req = p2_data_rd;
    end
    data_req = req;
    data_we = we;
    data_set = set;
    data_way = way;
    data_wdata = wdata;
  end

  bhr_data_array u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (data_req),
      .we_i   (data_we),
      .set_i  (data_set),
      .way_i  (data_way),
      .wdata_i(data_wdata),
      .rdata_o(p3_array)
  );


  // ---------------------------------------------------------------------------------------------
  // P3 and P4: fill bypass, merge, outputs

  bhr_pipe_tail #(
      .ATOMICS_EN(ATOMICS_EN)
  ) u_tail (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .p2_i               (p2_q),
      .p2_act_i           (p2_act),
      .p2_payload_i       (p2_payload_q),
      .park_o             (park_o),
      .p2_hold_done_i     (p2_hold_done),
      .p2_hold_served_i   (p2_hold_served),
      .p3_i               (p3_q),
      .p3_act_i           (p3_act_q),
      .p3_payload_i       (p3_payload_q),
      .p3_array_i         (p3_array),
      .p4_i               (p4_q),
      .p4_act_i           (p4_act_q),
      .p4_payload_i       (p4_payload_q),
      .p4_line_o          (p4_line),
      .first_valid_i      (mlkp_first_valid_i),
      .first_i            (mlkp_first_i),
      .mstate_valid_o     (mstate_valid_o),
      .mstate_idx_o       (mstate_idx_o),
      .mstate_o           (mstate_o),
      .mmemwait_valid_o   (mmemwait_valid_o),
      .mmemwait_idx_o     (mmemwait_idx_o),
      .mmemdone_valid_o   (mmemdone_valid_o),
      .mmemdone_idx_o     (mmemdone_idx_o),
      .mmemerr_valid_o    (mmemerr_valid_o),
      .mmemerr_idx_o      (mmemerr_idx_o),
      .mhold_done_valid_o (mhold_done_valid_o),
      .mhold_done_idx_o   (mhold_done_idx_o),
      .mhold_done_slot_o  (mhold_done_slot_o),
      .mhold_done_served_o(mhold_done_served_o),
      .wcb_data_i         (wrd_data_i),
      .dtag_wr_valid_o    (dtag_wr_valid_o),
      .dtag_wr_set_o      (dtag_wr_set_o),
      .dtag_wr_way_o      (dtag_wr_way_o),
      .dtag_wr_o          (dtag_wr_o),
      .prsp_valid_o       (prsp_valid_o),
      .prsp_o             (prsp_o),
      .rslot_cancel_o     (rslot_cancel_o),
      .cpush_valid_o      (cpush_valid_o),
      .cpush_o            (cpush_o),
      .evq_push_valid_o   (evq_push_valid_o),
      .evq_push_o         (evq_push_o),
      .proto_err_o        (proto_err_o),
      .events_o           (events_o)
  );

  // Return every reply credit and eviction slot that produced nothing. They go back at P2, where
  // the decision is final, because every read hit holds an eviction slot.
  assign crsv_cancel_o = p2_q.valid && p2_q.crsv && !p2_act.cpush;
  assign crsv_cancel_dest_o = p2_q.peer;
  assign crsv_cancel_agent_o = AGENT_CACHE;
  assign evq_cancel_o = p2_q.valid && p2_q.evq && !p2_act.evict;

  // ---------------------------------------------------------------------------------------------
  // Checks

  `BHR_ASSERT(crsv_settled, !(p2_q.valid && p2_q.crsv) || (p2_act.cpush ^ crsv_cancel_o), clk_i,
              rst_ni)
  `BHR_ASSERT(evq_settled, !(p2_q.valid && p2_q.evq) || (p2_act.evict ^ evq_cancel_o), clk_i,
              rst_ni)
  `BHR_ASSERT(
      data_slot_single,
      !(p4_q.valid && p4_act_q.rmw_write && p2_q.valid && ((p2_data_rd != '0) || p2_data_wr)),
      clk_i, rst_ni)
  `BHR_ASSERT(tag_tokens_bounded,
              !(p3_q.valid && p3_act_q.tag_we) || (int'(p3_act_q.tag.tokens) <= int'(Tokens)),
              clk_i, rst_ni)
  `BHR_ASSERT(victim_way_free_of_mshr,
              !(malloc_valid_o && p2_act.evict) || !mlkp_busy_ways_i[p2_act.way], clk_i, rst_ni)
  `BHR_ASSERT(park_one_result, !(park_valid_o && presult_valid_o), clk_i, rst_ni)
  `BHR_ASSERT(free_with_read, !wfree_valid_o || (wrd_valid_o && (wrd_idx_o == wfree_idx_o)), clk_i,
              rst_ni)
  `BHR_ASSERT(
      store_done_on_merge,
      store_done_valid_o == (wmerge_valid_o || (p2_q.valid && p2_act.respond_error && (p2_q.tgt.op == OP_STORE))),
      clk_i, rst_ni)
  `BHR_ASSERT(store_dropped_unmerged,
              !(store_done_valid_o && store_done_error_o && wmerge_valid_o), clk_i, rst_ni)
  `BHR_COVER(cover_rmw_drain, wfree_valid_o && (p2_q.src == SRC_DRAIN), clk_i, rst_ni)

endmodule
