// Cache agent token account and writer rule

module bhr_formal_cache_top
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          mem_ready_i,
  input logic                          xbar_open_i,
  input cfg_t                          cfg_i,
  input logic                          xbar_req_valid_i,
  input xbar_req_t                     xbar_req_i,
  input logic                          xbar_rsp_ready_i,
  input logic                          rsp_valid_i,
  input rsp_pkt_t                      rsp_i,
  input logic                          crsv_ready_i,
  input logic                          evq_rsv_ready_i,
  input logic                          treq_ready_i,
  input logic                          snp_valid_i,
  input ring_req_msg_t                 snp_i,
  input ptable_entry_t [NumSlices-1:0] pt_entries_i,
  input logic                          plkp_hit_i,
  input slice_id_t                     plkp_winner_i,
  input logic                          pfwd_valid_i,
  input pfwd_t                         pfwd_i,
  input logic                          pers_req_ready_i,
  input logic                          pred_hit_i,
  input slice_mask_t                   pred_dest_i
);

  localparam int unsigned GhostW = 8;

  typedef logic [GhostW-1:0] ghost_t;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_cycle: assume property (@(posedge clk_i) rst_ni == started_q);

  // Slice id, tracked line and configuration, free but constant
  slice_id_t slice_q;
  line_t     line_q;
  cfg_t      cfg_q;

  always_ff @(posedge clk_i) begin
    slice_q <= slice_q;
    line_q  <= line_q;
    cfg_q   <= cfg_q;
  end

  slice_in_range: assume property (@(posedge clk_i) int'(slice_q) < NumSlices);
  cfg_sane: assume property (@(posedge clk_i) (cfg_q.timeout != '0) && (cfg_i == cfg_q));

  logic      rsp_ready_o;
  logic      crsv_valid_o;
  slice_id_t crsv_dest_o;
  agent_e    crsv_agent_o;
  logic      crsv_cancel_o;
  slice_id_t crsv_cancel_dest_o;
  agent_e    crsv_cancel_agent_o;
  logic      cpush_valid_o;
  rsp_pkt_t  cpush_o;
  logic      evq_rsv_valid_o;
  logic      evq_cancel_o;
  logic      evq_push_valid_o;
  rsp_pkt_t  evq_push_o;

  bhr_l2_cache u_cache (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         (slice_q),
    .mem_ready_i        (mem_ready_i),
    .xbar_open_i        (xbar_open_i),
    .cfg_i              (cfg_i),
    .xbar_req_valid_i   (xbar_req_valid_i),
    .xbar_req_ready_o   (),
    .xbar_req_i         (xbar_req_i),
    .xbar_rsp_valid_o   (),
    .xbar_rsp_ready_i   (xbar_rsp_ready_i),
    .xbar_rsp_o         (),
    .rsp_valid_i        (rsp_valid_i),
    .rsp_ready_o        (rsp_ready_o),
    .rsp_i              (rsp_i),
    .crsv_valid_o       (crsv_valid_o),
    .crsv_dest_o        (crsv_dest_o),
    .crsv_agent_o       (crsv_agent_o),
    .crsv_ready_i       (crsv_ready_i),
    .crsv_cancel_o      (crsv_cancel_o),
    .crsv_cancel_dest_o (crsv_cancel_dest_o),
    .crsv_cancel_agent_o(crsv_cancel_agent_o),
    .cpush_valid_o      (cpush_valid_o),
    .cpush_o            (cpush_o),
    .evq_rsv_valid_o    (evq_rsv_valid_o),
    .evq_rsv_ready_i    (evq_rsv_ready_i),
    .evq_cancel_o       (evq_cancel_o),
    .evq_push_valid_o   (evq_push_valid_o),
    .evq_push_o         (evq_push_o),
    .treq_valid_o       (),
    .treq_ready_i       (treq_ready_i),
    .treq_o             (),
    .snp_valid_i        (snp_valid_i),
    .snp_ready_o        (),
    .snp_i              (snp_i),
    .dtag_wr_valid_o    (),
    .dtag_wr_set_o      (),
    .dtag_wr_way_o      (),
    .dtag_wr_o          (),
    .pt_entries_i       (pt_entries_i),
    .plkp_valid_o       (),
    .plkp_line_o        (),
    .plkp_hit_i         (plkp_hit_i),
    .plkp_winner_i      (plkp_winner_i),
    .pfwd_valid_i       (pfwd_valid_i),
    .pfwd_ready_o       (),
    .pfwd_i             (pfwd_i),
    .pkick_valid_o      (),
    .pkick_line_o       (),
    .pers_req_valid_o   (),
    .pers_req_line_o    (),
    .pers_req_ready_i   (pers_req_ready_i),
    .pers_done_o        (),
    .pred_lkp_valid_o   (),
    .pred_lkp_line_o    (),
    .pred_hit_i         (pred_hit_i),
    .pred_dest_i        (pred_dest_i),
    .mshr_busy_o        (),
    .wcb_valid_o        (),
    .proto_err_o        (),
    .wcb_err_o          (),
    .pipe_events_o      (),
    .mshr_events_o      (),
    .events_o           ()
  );

  function automatic sum_t tokens_of(rsp_hdr_t hdr);
    return ((hdr.kind == RSP_TOK) && (hdr.line == line_q)) ? sum_t'(hdr.count) : '0;
  endfunction

  function automatic sum_t owner_of(rsp_hdr_t hdr);
    return ((hdr.kind == RSP_TOK) && (hdr.line == line_q)) ? sum_t'(hdr.owner) : '0;
  endfunction

  // Copy of the tag array, written as the pipeline writes it
  tag_entry_t [Ways-1:0] tags;
  logic                  tag_read_ok;
  line_sums_t            unused_tokens;
  line_sums_t            unused_owners;

  bhr_formal_tag_acct u_tag_copy (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_valid_i  (u_cache.u_pipe.u_tags.rd_valid_i),
    .rd_entries_i(u_cache.u_pipe.u_tags.rd_entries_o),
    .wr_valid_i  (u_cache.u_pipe.u_tags.wr_valid_i),
    .wr_way_i    (u_cache.u_pipe.u_tags.wr_way_i),
    .wr_entry_i  (u_cache.u_pipe.u_tags.wr_entry_i),
    .entries_o   (tags),
    .read_ok_o   (tag_read_ok),
    .tokens_o    (unused_tokens),
    .owners_o    (unused_owners)
  );

  // Tokens held: the tag array, responses between acceptance and their tag write, and an
  // eviction pushed at P4
  ghost_t held_tokens;
  ghost_t held_owners;

  always_comb begin
    pipe_op_t stage[3];
    stage[0] = u_cache.u_pipe.p1_q;
    stage[1] = u_cache.u_pipe.p2_q;
    stage[2] = u_cache.u_pipe.p3_q;
    held_tokens = '0;
    held_owners = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if ((tags[way].tokens != '0) && (line_from(tags[way].tag, '0) == line_q)) begin
        held_tokens += ghost_t'(tags[way].tokens);
        held_owners += ghost_t'(tags[way].owner);
      end
    end
    for (int unsigned index = 0; index < 3; index++) begin
      if (stage[index].valid && (stage[index].src == SRC_RSP) && !stage[index].replay) begin
        held_tokens += ghost_t'(tokens_of(stage[index].rsp));
        held_owners += ghost_t'(owner_of(stage[index].rsp));
      end
    end
    if (evq_push_valid_o) begin
      held_tokens += ghost_t'(tokens_of(evq_push_o.hdr));
      held_owners += ghost_t'(owner_of(evq_push_o.hdr));
    end
  end

  // Ring side: responses for this cache, and never more than the line's tokens in the system,
  // so a packet's tokens and what the cache holds never exceed T and one owner
  rsp_for_cache: assume property (@(posedge clk_i)
      !rsp_valid_i || ((rsp_i.hdr.agent == AGENT_CACHE) && (rsp_i.hdr.dest == slice_q)
                       && (rsp_i.hdr.kind != 2'd3)
                       && (rsp_i.hdr.count <= token_cnt_t'(Tokens))
                       && (!rsp_i.hdr.owner || (rsp_i.hdr.count != '0))));
  // The owner token is one of the T, so tokens left outside cover an owner left outside
  rsp_within_line: assume property (@(posedge clk_i)
      !rsp_valid_i || ((int'(held_tokens) + int'(tokens_of(rsp_i.hdr)) <= Tokens)
                       && (int'(held_owners) + int'(owner_of(rsp_i.hdr)) <= 1)
                       && (Tokens - int'(held_tokens) - int'(tokens_of(rsp_i.hdr))
                           >= 1 - int'(held_owners) - int'(owner_of(rsp_i.hdr)))));

  // Other inputs name known slices: snoops come from the ring stop's request class, persistent
  // forwards and lookups from the persistent table
  inputs_known: assume property (@(posedge clk_i)
      (!snp_valid_i || ((snp_i.kind inside {REQ_GETS, REQ_GETX})
                        && (int'(snp_i.requester) < NumSlices) && (snp_i.requester != slice_q)))
      && (!pfwd_valid_i || ((int'(pfwd_i.winner) < NumSlices) && (pfwd_i.winner != slice_q)))
      && (int'(plkp_winner_i) < NumSlices));

  // What arrived minus what left
  ghost_t net_tokens_q;
  ghost_t net_owners_q;
  ghost_t arrived_tokens;
  ghost_t arrived_owners;
  ghost_t left_tokens;
  ghost_t left_owners;

  always_comb begin
    arrived_tokens = '0;
    arrived_owners = '0;
    left_tokens = '0;
    left_owners = '0;
    if (rsp_valid_i && rsp_ready_o) begin
      arrived_tokens += ghost_t'(tokens_of(rsp_i.hdr));
      arrived_owners += ghost_t'(owner_of(rsp_i.hdr));
    end
    if (cpush_valid_o) begin
      left_tokens += ghost_t'(tokens_of(cpush_o.hdr));
      left_owners += ghost_t'(owner_of(cpush_o.hdr));
    end
    if (evq_push_valid_o) begin
      left_tokens += ghost_t'(tokens_of(evq_push_o.hdr));
      left_owners += ghost_t'(owner_of(evq_push_o.hdr));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      net_tokens_q <= '0;
      net_owners_q <= '0;
    end else begin
      net_tokens_q <= net_tokens_q + arrived_tokens - left_tokens;
      net_owners_q <= net_owners_q + arrived_owners - left_owners;
    end
  end

`ifdef BHR_CHECK_TOKENS
  cache_tag_copy: assert property (@(posedge clk_i) !rst_ni || tag_read_ok);
  cache_tokens_account: assert property (@(posedge clk_i)
      !rst_ni || (held_tokens == net_tokens_q));
  cache_owners_account: assert property (@(posedge clk_i)
      !rst_ni || (held_owners == net_owners_q));
`endif

  // A store drain or atomic writes the data array only while its way holds every token, the
  // owner token and valid data of the line. Only the tracked line is checked, because only its
  // responses are bound by the line's tokens.
  logic       data_write;
  way_t       data_way;
  line_t      data_line;
  tag_entry_t written;

  assign data_write = u_cache.u_pipe.p4_q.valid && u_cache.u_pipe.p4_act_q.rmw_write;
  assign data_way   = u_cache.u_pipe.p4_act_q.way;
  assign data_line  = u_cache.u_pipe.p4_q.line;
  assign written    = tags[data_way];

`ifdef BHR_CHECK_WRITER
  cache_writer_holds_all: assert property (@(posedge clk_i)
      !rst_ni || !data_write || (data_line != line_q)
      || ((written.tokens == token_cnt_t'(Tokens)) && written.owner && written.data_valid
          && (line_from(written.tag, '0) == data_line)));
`endif

  // Promises to the ring stop: pushes into reserved slots, toward known agents
  typedef logic [4:0] rsv_cnt_t;

  rsv_cnt_t reply_rsv_q[NumSlices][2];
  rsv_cnt_t evict_rsv_q;
  int       reply_next[NumSlices][2];
  int       evict_next;
  logic     reserved_ok;

  always_comb begin
    reserved_ok = 1'b1;
    for (int unsigned dest = 0; dest < NumSlices; dest++) begin
      for (int unsigned agent = 0; agent < 2; agent++) begin
        reply_next[dest][agent] = int'(reply_rsv_q[dest][agent]);
        if (crsv_valid_o && crsv_ready_i && (int'(crsv_dest_o) == dest)
            && (int'(crsv_agent_o) == agent)) begin
          reply_next[dest][agent]++;
        end
        if (cpush_valid_o && (int'(cpush_o.hdr.dest) == dest)
            && (int'(cpush_o.hdr.agent) == agent)) begin
          reply_next[dest][agent]--;
        end
        if (crsv_cancel_o && (int'(crsv_cancel_dest_o) == dest)
            && (int'(crsv_cancel_agent_o) == agent)) begin
          reply_next[dest][agent]--;
        end
        reserved_ok &= (reply_next[dest][agent] >= 0);
      end
    end
    evict_next = int'(evict_rsv_q) + int'(evq_rsv_valid_o && evq_rsv_ready_i)
                 - int'(evq_push_valid_o) - int'(evq_cancel_o);
    reserved_ok &= (evict_next >= 0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned dest = 0; dest < NumSlices; dest++) begin
        for (int unsigned agent = 0; agent < 2; agent++) begin
          reply_rsv_q[dest][agent] <= '0;
        end
      end
      evict_rsv_q <= '0;
    end else begin
      for (int unsigned dest = 0; dest < NumSlices; dest++) begin
        for (int unsigned agent = 0; agent < 2; agent++) begin
          reply_rsv_q[dest][agent] <= rsv_cnt_t'(reply_next[dest][agent]);
        end
      end
      evict_rsv_q <= rsv_cnt_t'(evict_next);
    end
  end

`ifdef BHR_CHECK_TOKENS
  cache_push_reserved: assert property (@(posedge clk_i) !rst_ni || reserved_ok);
  cache_push_known: assert property (@(posedge clk_i)
      !rst_ni || ((!cpush_valid_o || ((int'(cpush_o.hdr.dest) < NumSlices)
                                       && (cpush_o.hdr.src == slice_q)))
                  && (!evq_push_valid_o || (evq_push_o.hdr.src == slice_q))
                  && (!crsv_valid_o || (int'(crsv_dest_o) < NumSlices))
                  && (!evq_push_valid_o || (evq_push_o.hdr.agent == AGENT_HOME))));
`endif

endmodule
