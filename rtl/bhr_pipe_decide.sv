// Pipeline decision stage

`include "bhr_assert.svh"

module bhr_pipe_decide
  import bhr_pkg::*;
#(
    parameter bit ATOMICS_EN = 1'b1,
    localparam int unsigned PlruW = (Ways > 1) ? Ways - 1 : 1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,
    input logic      atomics_en_i,

    // Operation
    input logic           valid_i,
    input pipe_src_e      src_i,
    input logic           replay_i,
    input logic           replay_hold_i,
    input park_cause_e    replay_cause_i,
    input logic           replay_error_i,
    input line_t          line_i,
    input set_t           set_i,
    input mshr_target_t   tgt_i,
    input hold_kind_e     hold_kind_i,
    input logic           hold_error_i,
    input mshr_idx_t      hold_idx_i,
    input way_t           hold_way_i,
    input rsp_hdr_t       rsp_hdr_i,
    input ring_req_kind_e snp_kind_i,
    input slice_id_t      snp_requester_i,
    input logic           snp_sector_i,
    input slice_id_t      pfwd_winner_i,
    input wcb_idx_t       drain_idx_i,

    // Resources reserved at P0
    input logic rslot_i,
    input logic crsv_i,
    input logic evq_i,
    input logic rmw_i,

    // Tags of the set
    input tag_entry_t [ Ways-1:0] entries_i,
    input way_mask_t              hit_i,
    input way_mask_t              match_i,
    input way_mask_t              pers_i,
    input way_mask_t              exclude_i,
    input logic       [PlruW-1:0] plru_i,

    // Unit lookups
    input mshr_view_t view_i,
    input way_mask_t  busy_i,
    input logic       mfree_avail_i,
    input mshr_idx_t  mfree_idx_i,
    input logic       wlkp_hit_i,
    input wcb_idx_t   wlkp_idx_i,
    input logic       wlkp_ack_full_i,
    input logic       wlkp_free_i,
    input wcb_idx_t   wlkp_free_idx_i,
    input logic       plkp_hit_i,
    input slice_id_t  plkp_winner_i,
    input logic       pklkp_hit_i,

    // Tag and data work
    output way_t                            way_o,
    output logic                            tag_we_o,
    output tag_entry_t                      tag_o,
    output logic                            state_o,
    output mshr_idx_t                       state_idx_o,
    output logic                            plru_o,
    output logic       [SectorsPerLine-1:0] data_rd_o,
    output logic                            data_wr_o,
    output logic                            rmw_write_o,
    output logic                            amo_o,

    // Crossbar response at P4
    output logic respond_o,
    output logic respond_error_o,
    output logic bypass_o,
    output logic store_done_o,

    // Write-combining buffer
    output logic     wrd_o,
    output logic     wmerge_o,
    output logic     wmerge_alloc_o,
    output wcb_idx_t wmerge_idx_o,
    output logic     wfree_o,
    output logic     wwait_o,
    output logic     wdiscard_o,
    output wcb_idx_t wcb_idx_o,

    // MSHR file
    output logic  malloc_o,
    output need_e malloc_need_o,
    output logic  malloc_target_o,
    output logic  malloc_escalate_o,
    output logic  malloc_clean_o,
    output logic  mtgt_o,
    output logic  mneed_o,
    output logic  mmemwait_o,
    output logic  mmemdone_o,
    output logic  mmemerr_o,
    output logic  hold_done_o,
    output logic  hold_served_o,

    // Parking
    output logic        park_o,
    output logic        presult_o,
    output logic        served_o,
    output park_cause_e cause_o,
    output mshr_idx_t   cause_mshr_o,
    output logic        stay_o,

    // Token messages at P4
    output logic     cpush_o,
    output logic     evict_o,
    output rsp_hdr_t push_hdr_o,
    output logic     push_payload_o,

    // Persistent table and errors
    output logic      pkick_o,
    output err_kind_e err_o
);

  localparam token_cnt_t AllTokens = token_cnt_t'(Tokens);

  // Line state
  logic hit_any;
  way_t hit_way;
  tag_entry_t hit_entry;
  logic read_perm;
  logic write_perm;
  way_mask_t stale;
  logic stale_any;
  way_t stale_way;
  logic mshr;
  logic wcb_entry;

  // Allocation
  logic victim_valid;
  way_t victim_way;
  logic free_valid;
  way_t free_way;
  tag_entry_t victim_entry;
  logic own_valid;
  way_t own_way;
  logic victim_tokens;
  logic victim_empty;
  logic can_alloc;
  way_t alloc_way;
  tag_entry_t alloc_state;
  rsp_hdr_t victim_hdr;
  slice_id_t way_home[Ways];

  // Absorption
  logic absorb;
  way_t absorb_way;
  tag_entry_t absorb_old;
  tag_entry_t absorb_new;
  logic [TokenCntW:0] token_sum;
  logic [TokenCntW:0] way_sum[Ways];
  logic tok_payload;

  // Requests
  logic is_load;
  logic is_store;
  logic is_atomic;
  logic hold_mode;
  logic needs_ack;
  park_cause_e wait_cause;

  // Target fields read only at P4
  logic unused_fields;
  assign unused_fields = ^{tgt_i, victim_entry, absorb_old};

  always_comb begin
    hit_any   = (hit_i != '0);
    hit_way   = '0;
    stale_way = '0;
    for (int way = int'(Ways) - 1; way >= 0; way--) begin
      if (hit_i[way]) begin
        hit_way = way_t'(way);
      end
      if (stale[way]) begin
        stale_way = way_t'(way);
      end
    end
  end

  assign hit_entry = entries_i[hit_way];
  assign read_perm = hit_any && hit_entry.data_valid;
  assign write_perm = hit_any && hit_entry.data_valid && (hit_entry.tokens == AllTokens);
  assign stale = match_i & ~hit_i & ~busy_i & ~exclude_i;
  assign stale_any = (stale != '0);
  assign mshr = view_i.hit;
  assign wcb_entry = wlkp_hit_i;

  // Victim choice
  bhr_victim u_victim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .entries_i   (entries_i),
      .busy_i      (busy_i),
      .pers_i      (pers_i),
      .exclude_i   (exclude_i),
      .plru_i      (plru_i),
      .valid_o     (victim_valid),
      .way_o       (victim_way),
      .empty_o     (victim_empty),
      .free_valid_o(free_valid),
      .free_way_o  (free_way)
  );

  // Way for a new MSHR: the line's own way when it has one, else a victim
  assign victim_entry = entries_i[victim_way];
  assign own_valid = hit_any || stale_any;
  assign own_way = hit_any ? hit_way : stale_way;
  assign victim_tokens = !victim_empty;
  assign can_alloc = mfree_avail_i && (own_valid || (victim_valid && (!victim_tokens || evq_i)));
  assign alloc_way = own_valid ? own_way : victim_way;

  always_comb begin
    alloc_state = '0;
    alloc_state.tag = line_tag(line_i);
    if (hit_any) begin
      alloc_state = hit_entry;
    end
  end

  // Hash every way's home ahead of the victim choice
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      way_home[way] = home_slice(line_from(entries_i[way].tag, set_i));
    end
  end

  // The owner token always travels with the data, dirty or clean
  always_comb begin
    victim_hdr = '0;
    victim_hdr.kind = RSP_TOK;
    victim_hdr.line = line_from(victim_entry.tag, set_i);
    victim_hdr.dest = way_home[victim_way];
    victim_hdr.agent = AGENT_HOME;
    victim_hdr.src = slice_id_i;
    victim_hdr.count = victim_entry.tokens;
    victim_hdr.owner = victim_entry.owner;
    victim_hdr.dirty = victim_entry.owner && victim_entry.dirty;
    victim_hdr.has_data = victim_entry.owner;
  end

  // Sum the arriving tokens with every way's count ahead of the way choice
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      way_sum[way] = {1'b0, entries_i[way].tokens} + {1'b0, rsp_hdr_i.count};
    end
  end

  // Token absorption into the MSHR's way, the line's way or a free way
  always_comb begin
    absorb = 1'b1;
    absorb_way = hit_way;
    absorb_old = hit_entry;
    if (mshr) begin
      absorb_way = view_i.way;
      absorb_old = entries_i[view_i.way];
    end else if (!hit_any) begin
      absorb = free_valid;
      absorb_way = free_way;
      absorb_old = '0;
    end
    tok_payload = rsp_hdr_i.has_data && !rsp_hdr_i.error;
    token_sum   = way_sum[hit_way];
    if (mshr) begin
      token_sum = way_sum[view_i.way];
    end else if (!hit_any) begin
      token_sum = {1'b0, rsp_hdr_i.count};
    end
    absorb_new.tag = line_tag(line_i);
    absorb_new.tokens = (token_sum > (TokenCntW + 1)'(Tokens)) ? AllTokens : token_sum[TokenCntW-1:0];
    absorb_new.owner = absorb_old.owner || rsp_hdr_i.owner;
    absorb_new.dirty = absorb_old.dirty || (rsp_hdr_i.owner && rsp_hdr_i.dirty);
    absorb_new.data_valid = absorb_old.data_valid || tok_payload;
  end

  // A new crossbar load with no tag, MSHR or parked match and a victim way always allocates, so
  // the MSHR file can send its request without waiting for the decision
  assign malloc_clean_o = valid_i && (src_i == SRC_XBAR) && !replay_i && (tgt_i.op == OP_LOAD) &&
                          evq_i && !pklkp_hit_i && !view_i.hit && (match_i == '0) && mfree_avail_i &&
                          ((~busy_i & ~exclude_i) != '0);

  // Request classes
  assign is_load = (tgt_i.op == OP_LOAD);
  assign is_store = (tgt_i.op == OP_STORE);
  assign is_atomic = (tgt_i.op == OP_ATOMIC);
  assign hold_mode = replay_i && replay_hold_i && mshr;
  assign needs_ack = is_store && (tgt_i.scope != SCOPE_DEVICE);
  assign wait_cause = mshr ? PARK_ON_MSHR : PARK_ANY_MSHR;

  always_comb begin
    way_o = hit_way;
    tag_we_o = 1'b0;
    tag_o = hit_entry;
    state_o = 1'b0;
    state_idx_o = view_i.idx;
    plru_o = 1'b0;
    data_rd_o = '0;
    data_wr_o = 1'b0;
    rmw_write_o = 1'b0;
    amo_o = 1'b0;
    respond_o = 1'b0;
    respond_error_o = 1'b0;
    bypass_o = 1'b0;
    store_done_o = 1'b0;
    wrd_o = 1'b0;
    wmerge_o = 1'b0;
    wmerge_alloc_o = 1'b0;
    wmerge_idx_o = wlkp_idx_i;
    wfree_o = 1'b0;
    wwait_o = 1'b0;
    wdiscard_o = 1'b0;
    wcb_idx_o = wlkp_idx_i;
    malloc_o = 1'b0;
    malloc_need_o = NEED_READ;
    malloc_target_o = 1'b0;
    malloc_escalate_o = 1'b0;
    mtgt_o = 1'b0;
    mneed_o = 1'b0;
    mmemwait_o = 1'b0;
    mmemdone_o = 1'b0;
    mmemerr_o = 1'b0;
    hold_done_o = 1'b0;
    hold_served_o = 1'b0;
    park_o = 1'b0;
    presult_o = 1'b0;
    served_o = 1'b0;
    cause_o = wait_cause;
    cause_mshr_o = view_i.idx;
    stay_o = 1'b0;
    cpush_o = 1'b0;
    evict_o = 1'b0;
    push_hdr_o = '0;
    push_payload_o = 1'b0;
    pkick_o = 1'b0;
    err_o = ERR_NONE;

    if (valid_i) begin
      case (replay_i ? SRC_XBAR : src_i)
        // Ring responses
        SRC_RSP: begin
          if (mshr) begin
            mmemwait_o = (rsp_hdr_i.kind == RSP_MEMWAIT);
            mmemdone_o = (rsp_hdr_i.kind == RSP_MEMDONE);
            mmemerr_o  = (rsp_hdr_i.kind == RSP_TOK) && rsp_hdr_i.error;
          end
          if (rsp_hdr_i.kind == RSP_TOK) begin
            if (rsp_hdr_i.error && wcb_entry) begin
              wdiscard_o = 1'b1;
            end
            if ((rsp_hdr_i.count != '0) || tok_payload) begin
              if (absorb) begin
                way_o = absorb_way;
                tag_we_o = 1'b1;
                tag_o = absorb_new;
                state_o = mshr;
                plru_o = !mshr;
                data_wr_o = tok_payload && (!absorb_old.data_valid || rsp_hdr_i.owner);
                if (token_sum > (TokenCntW + 1)'(Tokens)) begin
                  err_o = ERR_TOKEN_OVER;
                end else if (absorb_old.owner && rsp_hdr_i.owner) begin
                  err_o = ERR_TWO_OWNERS;
                end
                // Answer the first load target from the arriving data, only when this fill
                // gives read permission and no buffered store could be missed
                bypass_o = mshr && (view_i.need == NEED_READ) && !view_i.in_hold && rslot_i &&
                           tok_payload && !wcb_entry && (absorb_new.tokens != '0) &&
                           !(absorb_old.tokens != '0 && absorb_old.data_valid);
                pkick_o = plkp_hit_i && (plkp_winner_i != slice_id_i) && (rsp_hdr_i.count != '0);
              end else begin
                evict_o = 1'b1;
                push_payload_o = 1'b1;
                push_hdr_o = rsp_hdr_i;
                push_hdr_o.dest = home_slice(line_i);
                push_hdr_o.agent = AGENT_HOME;
                push_hdr_o.src = slice_id_i;
                push_hdr_o.memory = 1'b0;
                push_hdr_o.error = 1'b0;
                push_hdr_o.has_data = tok_payload;
              end
            end
          end
        end

        // Hold replays and parked requests replayed in a hold
        SRC_HOLD: begin
          hold_done_o = (hold_kind_i == HOLD_TARGET);
          state_idx_o = hold_idx_i;
          case (hold_kind_i)
            HOLD_TARGET: begin
              if (!rslot_i) begin
                hold_served_o = 1'b0;
              end else if (hold_error_i) begin
                hold_served_o = 1'b1;
                respond_o = 1'b1;
                respond_error_o = 1'b1;
              end else if (is_load && read_perm) begin
                hold_served_o = 1'b1;
                respond_o = 1'b1;
                data_rd_o[tgt_i.sector] = 1'b1;
                wrd_o = wcb_entry;
                plru_o = 1'b1;
              end else if (is_atomic && ATOMICS_EN && write_perm && rmw_i) begin
                hold_served_o = 1'b1;
                respond_o = 1'b1;
                amo_o = 1'b1;
                data_rd_o = '1;
                rmw_write_o = 1'b1;
                wrd_o = wcb_entry;
                wfree_o = wcb_entry;
                tag_we_o = 1'b1;
                tag_o.dirty = 1'b1;
                plru_o = 1'b1;
              end
            end
            HOLD_DRAIN: begin
              if (!wcb_entry) begin
                hold_served_o = 1'b1;
              end else if (write_perm && rmw_i) begin
                hold_served_o = 1'b1;
                data_rd_o = '1;
                rmw_write_o = 1'b1;
                wrd_o = 1'b1;
                wfree_o = 1'b1;
                tag_we_o = 1'b1;
                tag_o.dirty = 1'b1;
              end
            end
            default: begin
              // Report the line state so that the MSHR can see whether permission is gone
              hold_served_o = 1'b1;
              way_o = hold_way_i;
              tag_o = entries_i[hold_way_i];
              state_o = 1'b1;
            end
          endcase
        end

        // Persistent forwards: every token held goes to the winner, with data if owner
        SRC_PFWD: begin
          if (crsv_i && plkp_hit_i && (plkp_winner_i == pfwd_winner_i) &&
              (pfwd_winner_i != slice_id_i)) begin
            if (mshr && view_i.in_hold) begin
              pkick_o = 1'b1;
            end else if (hit_any) begin
              cpush_o = 1'b1;
              push_hdr_o.kind = RSP_TOK;
              push_hdr_o.dest = pfwd_winner_i;
              push_hdr_o.agent = AGENT_CACHE;
              push_hdr_o.src = slice_id_i;
              push_hdr_o.line = line_i;
              push_hdr_o.count = hit_entry.tokens;
              push_hdr_o.owner = hit_entry.owner;
              push_hdr_o.dirty = hit_entry.owner && hit_entry.dirty;
              push_hdr_o.has_data = hit_entry.owner;
              data_rd_o = hit_entry.owner ? '1 : '0;
              tag_we_o = 1'b1;
              tag_o.tokens = '0;
              tag_o.owner = 1'b0;
              tag_o.dirty = 1'b0;
              tag_o.data_valid = 1'b0;
              state_o = mshr;
            end
          end
        end

        // Snoops under the transient policy
        SRC_SNOOP: begin
          push_hdr_o.kind = RSP_TOK;
          push_hdr_o.dest = snp_requester_i;
          push_hdr_o.agent = AGENT_CACHE;
          push_hdr_o.src = slice_id_i;
          push_hdr_o.line = line_i;
          push_hdr_o.first_sector = snp_sector_i;
          if (crsv_i && !mshr && !plkp_hit_i && hit_any) begin
            if ((snp_kind_i == REQ_GETX) ||
                (hit_entry.owner && hit_entry.dirty && (hit_entry.tokens == AllTokens)) ||
                (hit_entry.owner && (hit_entry.tokens == token_cnt_t'(1)))) begin
              cpush_o = 1'b1;
              push_hdr_o.count = hit_entry.tokens;
              push_hdr_o.owner = hit_entry.owner;
              push_hdr_o.dirty = hit_entry.owner && hit_entry.dirty;
              push_hdr_o.has_data = hit_entry.owner;
              data_rd_o = hit_entry.owner ? '1 : '0;
              tag_we_o = 1'b1;
              tag_o.tokens = '0;
              tag_o.owner = 1'b0;
              tag_o.dirty = 1'b0;
              tag_o.data_valid = 1'b0;
            end else if (hit_entry.owner) begin
              cpush_o = 1'b1;
              push_hdr_o.count = token_cnt_t'(1);
              push_hdr_o.has_data = 1'b1;
              data_rd_o = '1;
              tag_we_o = 1'b1;
              tag_o.tokens = hit_entry.tokens - token_cnt_t'(1);
            end
          end
        end

        // Write-combining drains
        SRC_DRAIN: begin
          wcb_idx_o = drain_idx_i;
          if (wcb_entry && (wlkp_idx_i == drain_idx_i)) begin
            if (mshr) begin
              mneed_o = (view_i.need == NEED_READ);
              wwait_o = 1'b1;
            end else if (write_perm && rmw_i) begin
              data_rd_o = '1;
              rmw_write_o = 1'b1;
              wrd_o = 1'b1;
              wfree_o = 1'b1;
              tag_we_o = 1'b1;
              tag_o.dirty = 1'b1;
              plru_o = 1'b1;
            end else if (can_alloc) begin
              malloc_o = 1'b1;
              malloc_need_o = NEED_WRITE;
              wwait_o = 1'b1;
            end
          end
        end

        // Crossbar requests, new or replayed
        default: begin
          if (!replay_i && pklkp_hit_i) begin
            park_o  = 1'b1;
            mneed_o = mshr && !is_load && (view_i.need == NEED_READ);
          end else if (replay_i && pklkp_hit_i) begin
            // Keep behind an older parked request of the line
            stay_o = 1'b1;
          end else if ((hold_mode && view_i.error) || (replay_i && replay_error_i)) begin
            // Answer a request parked behind a failed memory read with the error, in the hold or
            // on any later replay. A store is dropped with the line's buffered stores.
            if (rslot_i) begin
              respond_o = 1'b1;
              respond_error_o = 1'b1;
              store_done_o = is_store;
            end else begin
              stay_o = 1'b1;
            end
          end else if (mshr && !hold_mode) begin
            if (is_load && !view_i.targets_full && !view_i.in_hold) begin
              mtgt_o = 1'b1;
            end else begin
              park_o  = !replay_i;
              stay_o  = replay_i;
              mneed_o = !is_load && (view_i.need == NEED_READ);
            end
          end else if (is_store) begin
            if (needs_ack && !rslot_i) begin
              stay_o = 1'b1;
            end else if (wcb_entry && !(wlkp_ack_full_i && (tgt_i.scope == SCOPE_DEVICE))) begin
              wmerge_o = 1'b1;
            end else if (!wcb_entry && wlkp_free_i) begin
              wmerge_o = 1'b1;
              wmerge_alloc_o = 1'b1;
              wmerge_idx_o = wlkp_free_idx_i;
            end else begin
              park_o  = !replay_i;
              stay_o  = replay_i;
              cause_o = PARK_ON_WCB;
            end
            respond_o = wmerge_o && needs_ack;
            store_done_o = wmerge_o;
          end else if (!is_load && !(is_atomic && ATOMICS_EN && atomics_en_i)) begin
            if (rslot_i) begin
              respond_o = 1'b1;
              respond_error_o = 1'b1;
            end else begin
              stay_o = replay_i;
            end
          end else if ((is_load ? read_perm : (write_perm && rmw_i)) && rslot_i) begin
            respond_o = 1'b1;
            plru_o = 1'b1;
            wrd_o = wcb_entry;
            if (is_load) begin
              data_rd_o[tgt_i.sector] = 1'b1;
            end else begin
              amo_o = 1'b1;
              data_rd_o = '1;
              rmw_write_o = 1'b1;
              wfree_o = wcb_entry;
              tag_we_o = 1'b1;
              tag_o.dirty = 1'b1;
            end
          end else if (hold_mode) begin
            stay_o = 1'b1;
          end else if (can_alloc) begin
            malloc_o = 1'b1;
            malloc_need_o = is_load ? NEED_READ : NEED_WRITE;
            malloc_target_o = 1'b1;
            // A request that parked on an MSHR which has since retired goes persistent at once
            malloc_escalate_o = replay_i && (replay_cause_i == PARK_ON_MSHR);
          end else begin
            park_o  = !replay_i;
            stay_o  = replay_i;
            cause_o = PARK_ANY_MSHR;
          end
          presult_o = replay_i;
          served_o  = !stay_o;
          // A served replay names an MSHR only when it joined or allocated one, so the front end
          // moves the line's other parked requests onto it, or else wakes them
          if (replay_i && served_o) begin
            cause_o = (mtgt_o || malloc_o) ? PARK_ON_MSHR : PARK_ANY_MSHR;
          end
        end
      endcase

      // A new MSHR takes its way in the same pass, and the victim's tokens leave with it
      if (malloc_o) begin
        way_o = alloc_way;
        state_o = 1'b1;
        state_idx_o = mfree_idx_i;
        cause_mshr_o = mfree_idx_i;
        plru_o = 1'b1;
        tag_o = alloc_state;
        tag_we_o = !own_valid;
        if (!own_valid && victim_tokens) begin
          evict_o = 1'b1;
          push_hdr_o = victim_hdr;
          data_rd_o = victim_hdr.has_data ? '1 : '0;
        end
      end
    end
  end

  `BHR_ASSERT_ONEHOT0(decide_one_way_per_line, hit_i, clk_i, rst_ni)
  `BHR_ASSERT(
      decide_token_sum,
      !(valid_i && (src_i == SRC_RSP) && !replay_i) || (token_sum == ({1'b0, absorb_old.tokens} + {1'b0, rsp_hdr_i.count})),
      clk_i, rst_ni)
  `BHR_ASSERT(decide_victim_empty,
              !(valid_i && malloc_o && !own_valid) || (victim_empty == (victim_entry.tokens == '0)),
              clk_i, rst_ni)
  `BHR_ASSERT(decide_clean_allocates, !malloc_clean_o || (malloc_o && !malloc_escalate_o), clk_i,
              rst_ni)
  `BHR_ASSERT(decide_victim_not_busy, !(valid_i && malloc_o && !own_valid) || !busy_i[alloc_way],
              clk_i, rst_ni)
  `BHR_ASSERT(
      decide_mshr_way_line,
      !(valid_i && (src_i == SRC_RSP) && mshr && (entries_i[view_i.way].tokens != '0)) || (entries_i[view_i.way].tag == line_tag(
      line_i)), clk_i, rst_ni)
  `BHR_ASSERT(decide_owner_has_data,
              !(valid_i && hit_any && hit_entry.owner) || hit_entry.data_valid, clk_i, rst_ni)
  `BHR_ASSERT(decide_rmw_reserved, !(valid_i && rmw_write_o) || rmw_i, clk_i, rst_ni)
  `BHR_ASSERT(decide_push_reserved, !(valid_i && cpush_o) || crsv_i, clk_i, rst_ni)
  `BHR_ASSERT(decide_evict_reserved, !(valid_i && evict_o) || evq_i, clk_i, rst_ni)
  `BHR_ASSERT(
      decide_served_into_mshr,
      !(valid_i && presult_o && served_o && (cause_o == PARK_ON_MSHR)) || mtgt_o || malloc_o,
      clk_i, rst_ni)
  `BHR_ASSERT(decide_error_replay_inert,
              !(valid_i && replay_i && replay_error_i) || !(wmerge_o || malloc_o || mtgt_o), clk_i,
              rst_ni)
  `BHR_ASSERT(decide_respond_reserved, !(valid_i && (respond_o || bypass_o)) || rslot_i, clk_i,
              rst_ni)

endmodule
