// Home agent and AXI master

`include "bhr_assert.svh"

// Assertions are disabled by the asynchronous reset, sampled on the clock
// verilator lint_off SYNCASYNCNET
module bhr_home_agent
  import bhr_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input slice_id_t slice_id_i,
    input logic      mem_ready_i,

    // Transient requests for lines homed here
    input  logic          req_valid_i,
    output logic          req_ready_o,
    // Requests come here by line, so the kind, mask and attempt are not needed
    // verilator lint_off UNUSEDSIGNAL
    input  ring_req_msg_t req_i,
    // verilator lint_on UNUSEDSIGNAL

    // Write-backs and token returns
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  rsp_pkt_t rsp_i,

    // Replies toward caches
    output logic      rsv_valid_o,
    output slice_id_t rsv_dest_o,
    input  logic      rsv_ready_i,
    output logic      rsv_cancel_o,
    output slice_id_t rsv_cancel_dest_o,
    output logic      push_valid_o,
    output rsp_pkt_t  push_o,

    // Persistent table state
    input ptable_entry_t [NumSlices-1:0] pt_entries_i,
    input logic                          pt_act_valid_i,
    input slice_id_t                     pt_act_slice_i,
    input logic                          pt_deact_valid_i,
    input slice_id_t                     pt_deact_slice_i,

    // AXI write address
    output logic                   axi_awvalid_o,
    input  logic                   axi_awready_i,
    output logic      [AxiIdW-1:0] axi_awid_o,
    output addr_t                  axi_awaddr_o,
    output logic      [       7:0] axi_awlen_o,
    output logic      [       2:0] axi_awsize_o,
    output logic      [       1:0] axi_awburst_o,
    output axi_user_t              axi_awuser_o,

    // AXI write data
    output logic                axi_wvalid_o,
    input  logic                axi_wready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic                axi_wlast_o,

    // AXI write response
    input  logic                   axi_bvalid_i,
    output logic                   axi_bready_o,
    input  logic      [AxiIdW-1:0] axi_bid_i,
    input  axi_resp_e              axi_bresp_i,

    // AXI read address
    output logic               axi_arvalid_o,
    input  logic               axi_arready_i,
    output logic  [AxiIdW-1:0] axi_arid_o,
    output addr_t              axi_araddr_o,
    output logic  [       7:0] axi_arlen_o,
    output logic  [       2:0] axi_arsize_o,
    output logic  [       1:0] axi_arburst_o,

    // AXI read data
    input  logic                     axi_rvalid_i,
    output logic                     axi_rready_o,
    input  logic      [  AxiIdW-1:0] axi_rid_i,
    input  logic      [AxiDataW-1:0] axi_rdata_i,
    input  axi_resp_e                axi_rresp_i,
    input  logic                     axi_rlast_i,
    input  axi_user_t                axi_ruser_i,

    // Error log
    output err_event_t rd_err_o,
    output err_event_t wr_err_o,

    // Performance events
    output home_events_t events_o
);

  // One take per AXI read id. The table covers every MSHR of the system plus a persistent take
  // per slice, up to the id space, so a burst of misses is rarely turned away to circle the ring.
  localparam int unsigned TakeDemand = NumSlices * (NumMshrs + 1);
  localparam int unsigned ReadEntries = (TakeDemand < (1 << AxiIdW)) ? TakeDemand : (1 << AxiIdW);
  localparam int unsigned WriteEntries = 8;
  localparam int unsigned ReadIdxW = $clog2(ReadEntries);
  localparam int unsigned WriteIdxW = $clog2(WriteEntries);
  localparam int unsigned ReadCntW = $clog2(ReadEntries + 1);
  // Free entries needed to accept: the count is a cycle old and four lookups can be ahead
  localparam int unsigned AdmitMargin = 5;
  // Forward credits held at once
  localparam int unsigned ForwardCredits = 2;

  typedef logic [ReadIdxW-1:0] read_idx_t;
  typedef logic [WriteIdxW-1:0] write_idx_t;
  typedef logic [ReadEntries-1:0] read_mask_t;
  typedef logic [WriteEntries-1:0] write_mask_t;
  typedef logic [ReadCntW-1:0] read_cnt_t;

  // A take on its way through the lookup stages
  typedef struct packed {
    logic      persistent;
    line_t     line;
    slice_id_t dest;
    logic      sector;
  } take_t;

  // Take table
  read_mask_t take_free;
  logic take_match;
  logic take_offer_want;
  read_idx_t take_offer_pick;
  logic take_offer_memwait;
  slice_id_t take_offer_dest;
  line_t ar_line;

  // Persistent entries of lines homed here, one per slice
  slice_mask_t ph_active;
  slice_mask_t ph_credit;
  slice_mask_t ph_take;
  slice_mask_t ph_cancel;
  slice_mask_t ph_reserve;

  // Write path
  logic wr_alloc_valid;
  logic wr_alloc_ready;
  write_idx_t wr_alloc_idx;
  write_mask_t wr_busy;
  line_t [WriteEntries-1:0] wr_lines;
  write_mask_t wr_done;

  // Lookup stages A (filter read), B (compare), C (decide)

  logic a_valid_q;
  take_t a_q;
  logic b_valid_q;
  take_t b_q;
  logic c_valid_q;
  take_t c_q;
  logic c_take_match_q;
  slice_mask_t c_winners_q;

  read_cnt_t free_count;
  logic admit_q;
  logic admit;
  logic take_from_table;
  slice_id_t take_slice;
  logic a_load;
  take_t a_d;

  always_comb begin
    free_count = '0;
    for (int e = 0; e < ReadEntries; e++) begin
      free_count += read_cnt_t'(take_free[e]);
    end
  end

  // Admit from a registered count, which keeps the table out of the ring stop's grant path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q <= 1'b0;
    end else begin
      admit_q <= (free_count >= read_cnt_t'(AdmitMargin));
    end
  end

  assign admit = mem_ready_i && admit_q;
  assign take_from_table = admit && (ph_take != '0);
  assign take_slice = lowest_slice(ph_take);
  assign req_ready_o = admit && (ph_take == '0);
  assign a_load = take_from_table || (req_valid_i && req_ready_o);

  always_comb begin
    if (take_from_table) begin
      a_d = '{
          persistent: 1'b1,
          line: pt_entries_i[take_slice].line,
          dest: take_slice,
          sector: 1'b0
      };
    end else begin
      a_d = '{persistent: 1'b0, line: req_i.line, dest: req_i.requester, sector: req_i.sector};
    end
  end

  // Compare against takes in flight and persistent entries
  logic c_alloc;
  logic b_take_match;
  slice_mask_t b_winners;

  always_comb begin
    b_take_match = (c_alloc && (c_q.line == b_q.line)) || take_match;
    for (int s = 0; s < NumSlices; s++) begin
      b_winners[s] = pt_entries_i[s].valid && (pt_entries_i[s].line == b_q.line);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q      <= 1'b0;
      a_q            <= '0;
      b_valid_q      <= 1'b0;
      b_q            <= '0;
      c_valid_q      <= 1'b0;
      c_q            <= '0;
      c_take_match_q <= 1'b0;
      c_winners_q    <= '0;
    end else begin
      a_valid_q <= a_load;
      if (a_load) begin
        a_q <= a_d;
      end
      b_valid_q <= a_valid_q;
      if (a_valid_q) begin
        b_q <= a_q;
      end
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_q            <= b_q;
        c_take_match_q <= b_take_match;
        c_winners_q    <= b_winners;
      end
    end
  end

  // Memory-token filter
  logic  filter_zero;
  logic  filter_set;
  line_t filter_set_line;
  logic  filter_clear;
  line_t filter_clear_line;

  bhr_home_filter u_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lkp_valid_i  (a_valid_q),
      .lkp_line_i   (a_q.line),
      .lkp_zero_o   (filter_zero),
      .set_valid_i  (filter_set),
      .set_line_i   (filter_set_line),
      .clear_valid_i(filter_clear),
      .clear_line_i (filter_clear_line)
  );

  // Drop a request that memory cannot serve or that a take already covers
  logic c_drop;
  slice_id_t c_dest;

  assign c_drop = filter_zero
                  || (!c_q.persistent && c_take_match_q)
                  || (c_q.persistent && (c_winners_q == '0));
  assign c_alloc = c_valid_q && !c_drop;
  assign c_dest = c_q.persistent ? lowest_slice(c_winners_q) : c_q.dest;

  // Return stage: forward to a persistent winner or queue the write

  logic ra_valid_q;
  rsp_pkt_t ra_q;
  logic ra_load;
  line_t ra_match_line;
  slice_mask_t ra_winners_d;
  slice_mask_t ra_winners_q;
  slice_mask_t ra_winners;
  slice_id_t ra_winner;
  logic ra_has_winner;
  logic ra_forward;
  logic ra_advance;

  // Compare with the persistent entries one cycle ahead, and again every cycle the return
  // waits, so that the match is never more than a cycle old. A take for an entry activated
  // since then sees this return's filter clear.
  assign ra_load = rsp_valid_i && rsp_ready_o;
  assign ra_match_line = ra_load ? rsp_i.hdr.line : ra_q.hdr.line;

  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      ra_winners_d[s] = ph_active[s] && pt_entries_i[s].valid
                        && (pt_entries_i[s].line == ra_match_line);
    end
  end

  assign ra_winners = ra_winners_q & ph_active;
  assign ra_winner = lowest_slice(ra_winners);
  assign ra_has_winner = (ra_winners != '0);
  // A clean owner token returned without data must pick up memory's data, so it goes
  // through memory and is taken back for the winner
  assign ra_forward = ra_has_winner && ph_credit[ra_winner]
      && !(ra_q.hdr.owner && !ra_q.hdr.has_data);
  // A forward always wins the push port
  assign ra_advance = ra_valid_q && (ra_forward || wr_alloc_ready);
  assign rsp_ready_o = mem_ready_i && (!ra_valid_q || ra_advance);
  assign wr_alloc_valid = ra_valid_q && !ra_forward;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ra_valid_q   <= 1'b0;
      ra_q         <= '0;
      ra_winners_q <= '0;
    end else begin
      ra_winners_q <= ra_winners_d;
      if (ra_load) begin
        ra_valid_q <= 1'b1;
        ra_q       <= rsp_i;
      end else if (ra_advance) begin
        ra_valid_q <= 1'b0;
      end
    end
  end

  assign filter_clear = ra_advance;
  assign filter_clear_line = ra_q.hdr.line;

  // Response credit reservations: MEMWAIT, replies and persistent forwards.
  //
  // No credit is held across a take. Each take owns its entry of the line buffer from
  // allocation, so the R channel always drains, and the reply waits there for a credit toward
  // the requester. The home agent thus waits only on AXI and on credits toward caches. A cache
  // returns those credits as it pops responses, which waits at most on credits toward home
  // agents, and a home agent pops its own responses into the write path (AXI) or onto a forward
  // credit it already holds. The chain has no cycle, so it cannot deadlock.
  //
  // The take table offers only the oldest waiting response toward each cache, so a credit
  // freed toward a cache goes to its responses in the order they became ready. An offer stays
  // up two cycles, one on each turn of a shared last credit, and then gives way to the oldest
  // response toward another cache, so one requester without credits does not hold up the
  // others. The ring stop's ready depends on the destination alone, so a withdrawn offer takes
  // nothing.

  logic rs_valid_q;
  logic rs_forward_q;
  logic rs_memwait_q;
  logic rs_age_q;
  read_idx_t rs_read_q;
  slice_id_t rs_slice_q;
  slice_id_t rs_dest_q;
  logic rs_prefer_forward_q;
  logic rs_fire;
  logic rs_withdraw;
  logic rs_load;
  slice_mask_t rs_forward_want;
  slice_mask_t rs_forward_offered;
  logic rs_pick_forward;
  slice_id_t rs_pick_slice;

  assign rs_forward_offered = (rs_valid_q && rs_forward_q) ? (slice_mask_t'(1) << rs_slice_q) : '0;
  assign rs_forward_want = ph_reserve & ~rs_forward_offered;

  assign rs_fire = rs_valid_q && rsv_ready_i;
  assign rs_withdraw = rs_valid_q && !rsv_ready_i && rs_age_q;

  assign rs_pick_slice = lowest_slice(rs_forward_want);
  assign rs_pick_forward = (rs_forward_want != '0) && (rs_prefer_forward_q || !take_offer_want);
  assign rs_load = (!rs_valid_q || rs_fire || rs_withdraw) && mem_ready_i
                   && (take_offer_want || (rs_forward_want != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_valid_q          <= 1'b0;
      rs_forward_q        <= 1'b0;
      rs_memwait_q        <= 1'b0;
      rs_age_q            <= 1'b0;
      rs_read_q           <= '0;
      rs_slice_q          <= '0;
      rs_dest_q           <= '0;
      rs_prefer_forward_q <= 1'b0;
    end else begin
      if (rs_load) begin
        rs_valid_q          <= 1'b1;
        rs_forward_q        <= rs_pick_forward;
        rs_memwait_q        <= take_offer_memwait;
        rs_age_q            <= 1'b0;
        rs_read_q           <= take_offer_pick;
        rs_slice_q          <= rs_pick_slice;
        rs_dest_q           <= rs_pick_forward ? rs_pick_slice : take_offer_dest;
        rs_prefer_forward_q <= !rs_pick_forward;
      end else if (rs_fire || rs_withdraw) begin
        rs_valid_q <= 1'b0;
      end else if (rs_valid_q) begin
        rs_age_q <= 1'b1;
      end
    end
  end

  assign rsv_valid_o = rs_valid_q;
  assign rsv_dest_o  = rs_dest_q;

  // Forward to a persistent winner
  rsp_pkt_t forward_pkt;

  always_comb begin
    forward_pkt = ra_q;
    forward_pkt.hdr.dest = ra_winner;
    forward_pkt.hdr.agent = AGENT_CACHE;
    forward_pkt.hdr.src = slice_id_i;
    forward_pkt.hdr.memory = 1'b0;
    forward_pkt.hdr.error = 1'b0;
  end

  // Cancel port: unused forward credits
  logic cancel_forward;
  slice_id_t cancel_slice;

  assign cancel_forward = (ph_cancel != '0);
  assign cancel_slice = lowest_slice(ph_cancel);
  assign rsv_cancel_o = cancel_forward;
  assign rsv_cancel_dest_o = cancel_slice;

  // Takes, AXI reads and the push port

  bhr_home_take #(
      .ReadEntries (ReadEntries),
      .WriteEntries(WriteEntries)
  ) u_take (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .slice_id_i          (slice_id_i),
      .mem_ready_i         (mem_ready_i),
      .alloc_valid_i       (c_alloc),
      .alloc_line_i        (c_q.line),
      .alloc_dest_i        (c_dest),
      .alloc_persistent_i  (c_q.persistent),
      .alloc_sector_i      (c_q.sector),
      .free_o              (take_free),
      .lookup_line_i       (b_q.line),
      .lookup_match_o      (take_match),
      .ret_valid_i         (ra_valid_q),
      .ret_line_i          (ra_q.hdr.line),
      .ret_advance_i       (ra_advance),
      .wr_alloc_i          (wr_alloc_valid && wr_alloc_ready),
      .wr_alloc_idx_i      (wr_alloc_idx),
      .wr_busy_i           (wr_busy),
      .wr_lines_i          (wr_lines),
      .wr_done_i           (wr_done),
      .ar_line_o           (ar_line),
      .offer_want_o        (take_offer_want),
      .offer_pick_o        (take_offer_pick),
      .offer_pick_memwait_o(take_offer_memwait),
      .offer_pick_dest_o   (take_offer_dest),
      .offer_load_i        (rs_load && !rs_pick_forward),
      .offer_valid_i       (rs_valid_q && !rs_forward_q),
      .offer_idx_i         (rs_read_q),
      .offer_memwait_i     (rs_memwait_q),
      .offer_fire_i        (rs_fire && !rs_forward_q),
      .forward_valid_i     (ra_valid_q && ra_forward),
      .forward_pkt_i       (forward_pkt),
      .push_valid_o        (push_valid_o),
      .push_o              (push_o),
      .axi_arvalid_o       (axi_arvalid_o),
      .axi_arready_i       (axi_arready_i),
      .axi_arid_o          (axi_arid_o),
      .axi_araddr_o        (axi_araddr_o),
      .axi_arlen_o         (axi_arlen_o),
      .axi_arsize_o        (axi_arsize_o),
      .axi_arburst_o       (axi_arburst_o),
      .axi_rvalid_i        (axi_rvalid_i),
      .axi_rready_o        (axi_rready_o),
      .axi_rid_i           (axi_rid_i),
      .axi_rdata_i         (axi_rdata_i),
      .axi_rresp_i         (axi_rresp_i),
      .axi_rlast_i         (axi_rlast_i),
      .axi_ruser_i         (axi_ruser_i),
      .filter_set_o        (filter_set),
      .filter_set_line_o   (filter_set_line),
      .rd_err_o            (rd_err_o),
      .events_o            (events_o)
  );

  // Persistent entries of lines homed here

  bhr_home_persist #(
      .ForwardCredits(ForwardCredits)
  ) u_persist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .pt_entries_i    (pt_entries_i),
      .pt_act_valid_i  (pt_act_valid_i),
      .pt_act_slice_i  (pt_act_slice_i),
      .pt_deact_valid_i(pt_deact_valid_i),
      .pt_deact_slice_i(pt_deact_slice_i),
      .active_o        (ph_active),
      .credit_o        (ph_credit),
      .take_o          (ph_take),
      .take_pick_i     (take_from_table),
      .take_slice_i    (take_slice),
      .forward_i       (ra_advance && ra_forward),
      .takeback_i      (ra_advance && !ra_forward && ra_has_winner),
      .winner_i        (ra_winner),
      .reserve_o       (ph_reserve),
      .reserve_busy_i  (rs_valid_q && rs_forward_q),
      .reserve_fire_i  (rs_fire && rs_forward_q),
      .reserve_slice_i (rs_slice_q),
      .cancel_o        (ph_cancel),
      .cancel_fire_i   (cancel_forward),
      .cancel_slice_i  (cancel_slice)
  );

  // Write path

  bhr_home_write #(
      .Entries(WriteEntries)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mem_ready_i  (mem_ready_i),
      .alloc_valid_i(wr_alloc_valid),
      .alloc_ready_o(wr_alloc_ready),
      .alloc_idx_o  (wr_alloc_idx),
      .alloc_pkt_i  (ra_q),
      .busy_o       (wr_busy),
      .lines_o      (wr_lines),
      .done_o       (wr_done),
      .ar_valid_i   (axi_arvalid_o),
      .ar_line_i    (ar_line),
      .axi_awvalid_o(axi_awvalid_o),
      .axi_awready_i(axi_awready_i),
      .axi_awid_o   (axi_awid_o),
      .axi_awaddr_o (axi_awaddr_o),
      .axi_awlen_o  (axi_awlen_o),
      .axi_awsize_o (axi_awsize_o),
      .axi_awburst_o(axi_awburst_o),
      .axi_awuser_o (axi_awuser_o),
      .axi_wvalid_o (axi_wvalid_o),
      .axi_wready_i (axi_wready_i),
      .axi_wdata_o  (axi_wdata_o),
      .axi_wstrb_o  (axi_wstrb_o),
      .axi_wlast_o  (axi_wlast_o),
      .axi_bvalid_i (axi_bvalid_i),
      .axi_bready_o (axi_bready_o),
      .axi_bid_i    (axi_bid_i),
      .axi_bresp_i  (axi_bresp_i),
      .wr_err_o     (wr_err_o)
  );

  // Assertions

  `BHR_ASSERT_KNOWN(home_valids_known, {req_ready_o, rsp_ready_o, rsv_valid_o, rsv_cancel_o,
                                        push_valid_o, axi_arvalid_o, axi_rready_o}, clk_i, rst_ni)

  // Nothing moves before memory is ready
  `BHR_ASSERT(
      home_idle_before_ready,
      mem_ready_i || !(req_ready_o || rsp_ready_o || rsv_valid_o || push_valid_o || axi_arvalid_o || axi_rready_o),
      clk_i, rst_ni)

  // Inputs are what the ring stop promises
  `BHR_ASSERT(home_req_kind, !req_valid_i || (req_i.kind inside {REQ_GETS, REQ_GETX}), clk_i,
              rst_ni)
  `BHR_ASSERT(home_rsp_kind,
              !rsp_valid_i || ((rsp_i.hdr.kind == RSP_TOK) && (rsp_i.hdr.agent == AGENT_HOME)),
              clk_i, rst_ni)
  `BHR_ASSERT(home_rsp_tokens, !rsp_valid_i || (rsp_i.hdr.count <= token_cnt_t'(Tokens)), clk_i,
              rst_ni)

endmodule
