// Home agent token account

module bhr_formal_home_top
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          mem_ready_i,
  input logic                          req_valid_i,
  input ring_req_msg_t                 req_i,
  input logic                          rsp_valid_i,
  input rsp_pkt_t                      rsp_i,
  input logic                          rsv_ready_i,
  input ptable_entry_t [NumSlices-1:0] pt_entries_i,
  input logic                          pt_act_valid_i,
  input slice_id_t                     pt_act_slice_i,
  input logic                          pt_deact_valid_i,
  input slice_id_t                     pt_deact_slice_i,
  input logic                          axi_awready_i,
  input logic                          axi_wready_i,
  input logic                          axi_bvalid_i,
  input logic      [AxiIdW-1:0]        axi_bid_i,
  input axi_resp_e                     axi_bresp_i,
  input logic                          axi_arready_i,
  input logic                          axi_rvalid_i,
  input logic      [AxiIdW-1:0]        axi_rid_i,
  input axi_resp_e                     axi_rresp_i,
  input logic                          axi_rlast_i,
  input axi_user_t                     axi_ruser_i
);

  localparam int unsigned GhostW = 12;
  localparam int unsigned Ids = 1 << AxiIdW;

  typedef logic [GhostW-1:0] ghost_t;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_cycle: assume property (@(posedge clk_i) rst_ni == started_q);

  // Slice id and tracked line, free but constant
  slice_id_t slice_q;
  line_t     line_q;

  always_ff @(posedge clk_i) begin
    slice_q <= slice_q;
    line_q  <= line_q;
  end

  slice_in_range: assume property (@(posedge clk_i) int'(slice_q) < NumSlices);

  logic        req_ready_o;
  logic        rsp_ready_o;
  logic        rsv_valid_o;
  slice_id_t   rsv_dest_o;
  logic        rsv_cancel_o;
  slice_id_t   rsv_cancel_dest_o;
  logic        push_valid_o;
  rsp_pkt_t    push_o;
  logic        axi_awvalid_o;
  logic        axi_wvalid_o;
  logic        axi_wlast_o;
  logic [AxiIdW-1:0] axi_awid_o;
  addr_t       axi_awaddr_o;
  axi_user_t   axi_awuser_o;
  logic        axi_arvalid_o;
  logic [AxiIdW-1:0] axi_arid_o;
  addr_t       axi_araddr_o;
  logic        axi_rready_o;
  logic        axi_bready_o;

  bhr_home_agent u_home (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .slice_id_i       (slice_q),
    .mem_ready_i      (mem_ready_i),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (req_ready_o),
    .req_i            (req_i),
    .rsp_valid_i      (rsp_valid_i),
    .rsp_ready_o      (rsp_ready_o),
    .rsp_i            (rsp_i),
    .rsv_valid_o      (rsv_valid_o),
    .rsv_dest_o       (rsv_dest_o),
    .rsv_ready_i      (rsv_ready_i),
    .rsv_cancel_o     (rsv_cancel_o),
    .rsv_cancel_dest_o(rsv_cancel_dest_o),
    .push_valid_o     (push_valid_o),
    .push_o           (push_o),
    .pt_entries_i     (pt_entries_i),
    .pt_act_valid_i   (pt_act_valid_i),
    .pt_act_slice_i   (pt_act_slice_i),
    .pt_deact_valid_i (pt_deact_valid_i),
    .pt_deact_slice_i (pt_deact_slice_i),
    .axi_awvalid_o    (axi_awvalid_o),
    .axi_awready_i    (axi_awready_i),
    .axi_awid_o       (axi_awid_o),
    .axi_awaddr_o     (axi_awaddr_o),
    .axi_awlen_o      (),
    .axi_awsize_o     (),
    .axi_awburst_o    (),
    .axi_awuser_o     (axi_awuser_o),
    .axi_wvalid_o     (axi_wvalid_o),
    .axi_wready_i     (axi_wready_i),
    .axi_wdata_o      (),
    .axi_wstrb_o      (),
    .axi_wlast_o      (axi_wlast_o),
    .axi_bvalid_i     (axi_bvalid_i),
    .axi_bready_o     (axi_bready_o),
    .axi_bid_i        (axi_bid_i),
    .axi_bresp_i      (axi_bresp_i),
    .axi_arvalid_o    (axi_arvalid_o),
    .axi_arready_i    (axi_arready_i),
    .axi_arid_o       (axi_arid_o),
    .axi_araddr_o     (axi_araddr_o),
    .axi_arlen_o      (),
    .axi_arsize_o     (),
    .axi_arburst_o    (),
    .axi_rvalid_i     (axi_rvalid_i),
    .axi_rready_o     (axi_rready_o),
    .axi_rid_i        (axi_rid_i),
    .axi_rdata_i      ('0),
    .axi_rresp_i      (axi_rresp_i),
    .axi_rlast_i      (axi_rlast_i),
    .axi_ruser_i      (axi_ruser_i),
    .rd_err_o         (),
    .wr_err_o         (),
    .events_o         ()
  );

  function automatic sum_t tokens_of(rsp_hdr_t hdr);
    return ((hdr.kind == RSP_TOK) && (hdr.line == line_q)) ? sum_t'(hdr.count) : '0;
  endfunction

  function automatic sum_t owner_of(rsp_hdr_t hdr);
    return ((hdr.kind == RSP_TOK) && (hdr.line == line_q)) ? sum_t'(hdr.owner) : '0;
  endfunction

  // Ring side: token returns and write-backs for this home agent
  rsp_from_ring: assume property (@(posedge clk_i)
      !rsp_valid_i || ((rsp_i.hdr.kind == RSP_TOK) && (rsp_i.hdr.agent == AGENT_HOME)
                       && (rsp_i.hdr.count <= token_cnt_t'(Tokens))));

  req_from_ring: assume property (@(posedge clk_i)
      !req_valid_i || ((req_i.kind inside {REQ_GETS, REQ_GETX})
                       && (int'(req_i.requester) < NumSlices)));
  table_in_range: assume property (@(posedge clk_i)
      (int'(pt_act_slice_i) < NumSlices) && (int'(pt_deact_slice_i) < NumSlices));

  // Memory side: a read's beats follow its address, with one response, and a write response
  // follows its address and its last data beat
  logic  [Ids-1:0] rd_open_q;
  logic  [Ids-1:0] rd_beat_q;
  logic  [Ids-1:0] rd_error_q;
  line_t [Ids-1:0] rd_line_q;
  logic  [Ids-1:0] wr_open_q;
  logic            ar_fire;
  logic            r_fire;
  logic            aw_fire;
  logic            b_fire;
  logic            w_last_fire;

  // Data beats follow the address order, so a write's data is complete once as many last beats
  // have gone as there were addresses up to and including its own
  typedef logic [4:0] write_seq_t;

  write_seq_t            aw_count_q;
  write_seq_t            w_last_count_q;
  write_seq_t [Ids-1:0]  aw_seq_q;
  write_seq_t            b_written;

  // No exclusive access is issued, so a read returns OKAY, SLVERR or DECERR
  logic read_error;

  assign read_error = (axi_rresp_i inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});
  assign ar_fire = axi_arvalid_o && axi_arready_i;
  assign r_fire  = axi_rvalid_i && axi_rready_o;
  assign aw_fire = axi_awvalid_o && axi_awready_i;
  assign b_fire  = axi_bvalid_i && axi_bready_o;
  assign w_last_fire = axi_wvalid_o && axi_wready_i && axi_wlast_o;
  assign b_written = w_last_count_q - aw_seq_q[axi_bid_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q  <= '0;
      rd_beat_q  <= '0;
      rd_error_q <= '0;
      rd_line_q  <= '0;
      wr_open_q  <= '0;
      aw_count_q <= '0;
      w_last_count_q <= '0;
      aw_seq_q   <= '0;
    end else begin
      if (w_last_fire) begin
        w_last_count_q <= w_last_count_q + 1'b1;
      end
      if (r_fire) begin
        rd_beat_q[axi_rid_i]  <= !axi_rlast_i;
        rd_error_q[axi_rid_i] <= read_error;
        if (axi_rlast_i) begin
          rd_open_q[axi_rid_i] <= 1'b0;
        end
      end
      if (ar_fire) begin
        rd_open_q[axi_arid_o] <= 1'b1;
        rd_line_q[axi_arid_o] <= addr_line(axi_araddr_o);
      end
      if (b_fire) begin
        wr_open_q[axi_bid_i] <= 1'b0;
      end
      if (aw_fire) begin
        wr_open_q[axi_awid_o] <= 1'b1;
        aw_seq_q[axi_awid_o]  <= aw_count_q;
        aw_count_q            <= aw_count_q + 1'b1;
      end
    end
  end

  mem_read_order: assume property (@(posedge clk_i)
      !axi_rvalid_i || (rd_open_q[axi_rid_i] && (axi_rlast_i == rd_beat_q[axi_rid_i])
                        && (axi_rresp_i != AXI_RESP_EXOKAY)
                        && (!rd_beat_q[axi_rid_i] || (read_error == rd_error_q[axi_rid_i]))));
  mem_read_user: assume property (@(posedge clk_i)
      !axi_rvalid_i || ((axi_ruser_i.count <= token_cnt_t'(Tokens))
                        && (!axi_ruser_i.owner || (axi_ruser_i.count != '0))
                        && (!read_error || (axi_ruser_i == '0))));
  mem_write_order: assume property (@(posedge clk_i)
      !axi_bvalid_i || (wr_open_q[axi_bid_i] && (b_written != '0) && !b_written[4]));

  // Home agent promises: one read per id at a time, one write per id at a time
  home_read_id_free: assert property (@(posedge clk_i)
      !rst_ni || !ar_fire || !rd_open_q[axi_arid_o]);
  home_write_id_free: assert property (@(posedge clk_i)
      !rst_ni || !aw_fire || !wr_open_q[axi_awid_o]);

  // Home agent promises to the ring stop: pushes toward caches, into slots it reserved
  typedef logic [4:0] rsv_cnt_t;

  rsv_cnt_t rsv_q[NumSlices];
  int       rsv_next[NumSlices];
  logic     rsv_ok;

  always_comb begin
    rsv_ok = 1'b1;
    for (int unsigned dest = 0; dest < NumSlices; dest++) begin
      rsv_next[dest] = int'(rsv_q[dest]);
      if (rsv_valid_o && rsv_ready_i && (int'(rsv_dest_o) == dest)) begin
        rsv_next[dest]++;
      end
      if (push_valid_o && (int'(push_o.hdr.dest) == dest)) begin
        rsv_next[dest]--;
      end
      if (rsv_cancel_o && (int'(rsv_cancel_dest_o) == dest)) begin
        rsv_next[dest]--;
      end
      rsv_ok &= (rsv_next[dest] >= 0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned dest = 0; dest < NumSlices; dest++) begin
        rsv_q[dest] <= '0;
      end
    end else begin
      for (int unsigned dest = 0; dest < NumSlices; dest++) begin
        rsv_q[dest] <= rsv_cnt_t'(rsv_next[dest]);
      end
    end
  end

`ifdef BHR_CHECK_PROMISES
  home_push_reserved: assert property (@(posedge clk_i) !rst_ni || rsv_ok);
  home_push_to_cache: assert property (@(posedge clk_i)
      !rst_ni || !push_valid_o || ((push_o.hdr.agent == AGENT_CACHE) && (push_o.hdr.src == slice_q)
                                   && (int'(push_o.hdr.dest) < NumSlices)
                                   && (push_o.hdr.count <= token_cnt_t'(Tokens))));
  home_reserve_known: assert property (@(posedge clk_i)
      !rst_ni || ((!rsv_valid_o || (int'(rsv_dest_o) < NumSlices))
                  && (!rsv_cancel_o || (int'(rsv_cancel_dest_o) < NumSlices))));

`endif

  // Tokens held: the return register, takes holding memory's reply, writes before their address
  localparam int unsigned TakeDemand = NumSlices * (NumMshrs + 1);
  localparam int unsigned ReadEntries = (TakeDemand < Ids) ? TakeDemand : Ids;
  localparam int unsigned WriteEntries = 8;

  ghost_t held_tokens;
  ghost_t held_owners;

  always_comb begin
    held_tokens = '0;
    held_owners = '0;
    if (u_home.ra_valid_q) begin
      held_tokens += ghost_t'(tokens_of(u_home.ra_q.hdr));
      held_owners += ghost_t'(owner_of(u_home.ra_q.hdr));
    end
    for (int unsigned entry = 0; entry < ReadEntries; entry++) begin
      if ((u_home.u_take.rd_state_q[entry] inside {3'd3, 3'd4, 3'd5})
          && !u_home.u_take.rd_rerr_q[entry] && (u_home.u_take.rd_line_q[entry] == line_q)) begin
        held_tokens += ghost_t'(u_home.u_take.rd_user_q[entry].count);
        held_owners += ghost_t'(u_home.u_take.rd_user_q[entry].owner);
      end
    end
    for (int unsigned entry = 0; entry < WriteEntries; entry++) begin
      if ((u_home.u_write.state_q[entry] == 2'd1) && (u_home.u_write.line_q[entry] == line_q)) begin
        held_tokens += ghost_t'(u_home.u_write.user_q[entry].count);
        held_owners += ghost_t'(u_home.u_write.user_q[entry].owner);
      end
    end
  end

  // Induction aids: the memory bookkeeping above matches the take and write entries
  logic [Ids-1:0] read_entry_ok;
  logic [Ids-1:0] write_entry_ok;
  logic           reply_ok;

  always_comb begin
    for (int unsigned id = 0; id < Ids; id++) begin
      if (id < ReadEntries) begin
        read_entry_ok[id] = (!rd_open_q[id]
                             || ((u_home.u_take.rd_state_q[id] == 3'd2)
                                 && (u_home.u_take.rd_line_q[id] == rd_line_q[id])))
                            && (!rd_beat_q[id]
                                || (rd_open_q[id] && (u_home.u_take.rd_rerr_q[id] == rd_error_q[id])));
      end else begin
        read_entry_ok[id] = !rd_open_q[id] && !rd_beat_q[id];
      end
      if (id < WriteEntries) begin
        write_entry_ok[id] = !wr_open_q[id] || (u_home.u_write.state_q[id] inside {2'd2, 2'd3});
      end else begin
        write_entry_ok[id] = !wr_open_q[id];
      end
    end
    reply_ok = (!u_home.u_take.rep_valid_q
                || (u_home.u_take.rd_state_q[u_home.u_take.rep_idx_q] == 3'd5))
               && (!u_home.ra_valid_q || ((u_home.ra_q.hdr.kind == RSP_TOK)
                                          && (u_home.ra_q.hdr.agent == AGENT_HOME)));
    for (int unsigned entry = 0; entry < ReadEntries; entry++) begin
      if ((u_home.u_take.rd_state_q[entry] == 3'd5)
          && !(u_home.u_take.rep_valid_q && (int'(u_home.u_take.rep_idx_q) == entry))) begin
        reply_ok = 1'b0;
      end
    end
  end

`ifdef BHR_INDUCTION_AIDS
  home_read_entries: assert property (@(posedge clk_i) !rst_ni || (read_entry_ok == '1));
  home_write_entries: assert property (@(posedge clk_i) !rst_ni || (write_entry_ok == '1));
  home_reply_entry: assert property (@(posedge clk_i) !rst_ni || reply_ok);
`endif

  // What arrived minus what left
  ghost_t net_tokens_q;
  ghost_t net_owners_q;
  ghost_t arrived_tokens;
  ghost_t arrived_owners;
  ghost_t left_tokens;
  ghost_t left_owners;
  logic   read_tracked;
  logic   write_tracked;

  assign read_tracked = r_fire && axi_rlast_i && (axi_rresp_i == AXI_RESP_OKAY)
                        && (rd_line_q[axi_rid_i] == line_q);
  assign write_tracked = aw_fire && (addr_line(axi_awaddr_o) == line_q);

  always_comb begin
    arrived_tokens = '0;
    arrived_owners = '0;
    left_tokens = '0;
    left_owners = '0;
    if (rsp_valid_i && rsp_ready_o) begin
      arrived_tokens += ghost_t'(tokens_of(rsp_i.hdr));
      arrived_owners += ghost_t'(owner_of(rsp_i.hdr));
    end
    if (read_tracked) begin
      arrived_tokens += ghost_t'(axi_ruser_i.count);
      arrived_owners += ghost_t'(axi_ruser_i.owner);
    end
    if (push_valid_o) begin
      left_tokens += ghost_t'(tokens_of(push_o.hdr));
      left_owners += ghost_t'(owner_of(push_o.hdr));
    end
    if (write_tracked) begin
      left_tokens += ghost_t'(axi_awuser_o.count);
      left_owners += ghost_t'(axi_awuser_o.owner);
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
  home_tokens_account: assert property (@(posedge clk_i) !rst_ni || (held_tokens == net_tokens_q));
  home_owners_account: assert property (@(posedge clk_i) !rst_ni || (held_owners == net_owners_q));
`endif

endmodule
