// Home agent take table

`include "bhr_assert.svh"

// Assertions are disabled by the asynchronous reset, sampled on the clock
// verilator lint_off SYNCASYNCNET
module bhr_home_take
  import bhr_pkg::*;
#(
    parameter  int unsigned ReadEntries  = 64,
    parameter  int unsigned WriteEntries = 8,
    localparam int unsigned ReadIdxW     = $clog2(ReadEntries),
    localparam int unsigned WriteIdxW    = $clog2(WriteEntries)
) (
    input logic      clk_i,
    input logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input slice_id_t slice_id_i,
    input logic      mem_ready_i,

    // Allocation from the lookup
    input  logic                        alloc_valid_i,
    input  line_t                       alloc_line_i,
    input  slice_id_t                   alloc_dest_i,
    input  logic                        alloc_persistent_i,
    input  logic                        alloc_sector_i,
    output logic      [ReadEntries-1:0] free_o,

    // Lookup compare against takes in flight
    input  line_t lookup_line_i,
    output logic  lookup_match_o,

    // Return stage
    input logic  ret_valid_i,
    input line_t ret_line_i,
    input logic  ret_advance_i,

    // Write path
    input  logic                     wr_alloc_i,
    input  logic  [   WriteIdxW-1:0] wr_alloc_idx_i,
    input  logic  [WriteEntries-1:0] wr_busy_i,
    input  line_t [WriteEntries-1:0] wr_lines_i,
    input  logic  [WriteEntries-1:0] wr_done_i,
    output line_t                    ar_line_o,

    // Reply credit offers
    output logic                     offer_want_o,
    output logic      [ReadIdxW-1:0] offer_pick_o,
    output logic                     offer_pick_memwait_o,
    output slice_id_t                offer_pick_dest_o,
    input  logic                     offer_load_i,
    input  logic                     offer_valid_i,
    input  logic      [ReadIdxW-1:0] offer_idx_i,
    input  logic                     offer_memwait_i,
    input  logic                     offer_fire_i,

    // Push port toward the ring, forwards first
    input  logic     forward_valid_i,
    input  rsp_pkt_t forward_pkt_i,
    output logic     push_valid_o,
    output rsp_pkt_t push_o,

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

    // Memory-token filter set
    output logic  filter_set_o,
    output line_t filter_set_line_o,

    // Error log
    output err_event_t rd_err_o,

    // Performance events
    output home_events_t events_o
);

  localparam logic [2:0] BurstSize64 = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [ReadIdxW-1:0] read_idx_t;
  typedef logic [WriteIdxW-1:0] write_idx_t;
  typedef logic [ReadEntries-1:0] read_mask_t;
  typedef logic [WriteEntries-1:0] write_mask_t;

  // MEMWAIT is tracked beside the state, so the take does not wait for it
  typedef enum logic [2:0] {
    RD_IDLE,
    RD_ISSUE,
    RD_READ,
    RD_DATA,
    RD_REPLY,
    RD_SEND
  } rd_state_e;

  function automatic read_idx_t lowest_read(read_mask_t mask);
    read_idx_t index;
    index = '0;
    for (int i = ReadEntries - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = read_idx_t'(i);
      end
    end
    return index;
  endfunction

  // Take tracker, one entry per AXI read id
  rd_state_e [ReadEntries-1:0] rd_state_q;
  rd_state_e [ReadEntries-1:0] rd_state_d;
  line_t [ReadEntries-1:0] rd_line_q;
  slice_id_t [ReadEntries-1:0] rd_dest_q;
  logic [ReadEntries-1:0] rd_persistent_q;
  logic [ReadEntries-1:0] rd_sector_q;
  axi_user_t [ReadEntries-1:0] rd_user_q;
  logic [ReadEntries-1:0] rd_spoiled_q;
  logic [ReadEntries-1:0] rd_spoiled_d;
  logic [ReadEntries-1:0] rd_rerr_q;
  logic [ReadEntries-1:0] rd_rerr_d;
  write_mask_t [ReadEntries-1:0] rd_wait_q;
  write_mask_t [ReadEntries-1:0] rd_wait_d;
  read_mask_t mw_want_q;
  read_mask_t mw_want_d;
  read_mask_t mw_held_q;
  read_mask_t mw_held_d;
  read_mask_t rd_busy;
  read_mask_t rd_free;

  for (genvar e = 0; e < ReadEntries; e++) begin : g_read_busy
    assign rd_busy[e] = (rd_state_q[e] != RD_IDLE);
  end
  assign rd_free = ~rd_busy;
  assign free_o  = rd_free;

  // Compare a lookup and the return stage against takes in flight
  read_mask_t ra_read_match;

  always_comb begin
    lookup_match_o = 1'b0;
    for (int e = 0; e < ReadEntries; e++) begin
      if (rd_busy[e] && (rd_line_q[e] == lookup_line_i)) begin
        lookup_match_o = 1'b1;
      end
      ra_read_match[e] = ret_valid_i && rd_busy[e] && (rd_line_q[e] == ret_line_i);
    end
  end

  // Offer the oldest waiting response of each cache for a reply credit
  read_mask_t rs_read_want;
  read_mask_t rs_read_offered;
  read_idx_t  rs_pick_read;

  assign rs_read_offered = offer_valid_i ? (read_mask_t'(1) << offer_idx_i) : '0;

  // Responses toward one cache take its credits in the order they became ready. A waiting
  // MEMWAIT or reply holds a ticket of its destination, and only the ticket being served there
  // is offered. A reply becomes ready when its data is back and its MEMWAIT has a credit.
  localparam int unsigned TicketW = ReadIdxW + 1;
  localparam int unsigned TicketSources = 3;

  typedef logic [TicketW-1:0] ticket_t;

  ticket_t [NumSlices-1:0] tk_next_q;
  ticket_t [NumSlices-1:0] tk_next_d;
  ticket_t [NumSlices-1:0] tk_serve_q;
  ticket_t [NumSlices-1:0] tk_serve_d;
  ticket_t [ReadEntries-1:0] tk_q;
  ticket_t [ReadEntries-1:0] tk_d;
  read_mask_t tk_valid_q;
  read_mask_t tk_valid_d;
  read_mask_t tk_head;
  slice_mask_t sent_pend_q;
  slice_mask_t sent_pend_d;

  for (genvar e = 0; e < ReadEntries; e++) begin : g_ticket_head
    assign tk_head[e] = tk_valid_q[e] && (tk_q[e] == tk_serve_q[rd_dest_q[e]]);
  end

  // A reply is offered only after its MEMWAIT has gone, so the two arrive in order
  for (genvar e = 0; e < ReadEntries; e++) begin : g_rsv_want
    assign rs_read_want[e] = !rs_read_offered[e] && tk_head[e] && !mw_held_q[e]
                             && !sent_pend_q[rd_dest_q[e]];
  end

  // Rotate among caches, starting after the one offered last, so that between two offers of
  // one cache's oldest response every other cache is offered at most once
  slice_id_t   rs_last_dest_q;
  slice_mask_t rs_dest_want;
  slice_mask_t rs_dest_after;
  slice_id_t   rs_dest_next;
  slice_id_t   rs_dest_first;
  slice_id_t   rs_pick_dest;
  read_mask_t  rs_dest_read;

  always_comb begin
    rs_dest_want = '0;
    for (int e = 0; e < ReadEntries; e++) begin
      if (rs_read_want[e]) begin
        rs_dest_want[rd_dest_q[e]] = 1'b1;
      end
    end
    for (int d = 0; d < NumSlices; d++) begin
      rs_dest_after[d] = rs_dest_want[d] && (slice_id_t'(d) > rs_last_dest_q);
    end
  end

  assign rs_dest_next  = lowest_slice(rs_dest_after);
  assign rs_dest_first = lowest_slice(rs_dest_want);
  assign rs_pick_dest  = (rs_dest_after != '0) ? rs_dest_next : rs_dest_first;

  for (genvar e = 0; e < ReadEntries; e++) begin : g_dest_read
    assign rs_dest_read[e] = rs_read_want[e] && (rd_dest_q[e] == rs_pick_dest);
  end

  assign rs_pick_read = lowest_read(rs_dest_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_last_dest_q <= '0;
    end else if (offer_load_i) begin
      rs_last_dest_q <= rs_pick_dest;
    end
  end

  assign offer_want_o = (rs_read_want != '0);
  assign offer_pick_o = rs_pick_read;
  assign offer_pick_memwait_o = mw_want_q[rs_pick_read];
  assign offer_pick_dest_o = rd_dest_q[rs_pick_read];

  // New take, and the fields that its copies keep
  localparam int unsigned FieldsW = LineAddrW + SliceIdW + 1;

  read_idx_t alloc_idx;
  logic [FieldsW-1:0] alloc_fields;

  assign alloc_idx = lowest_read(rd_free);
  assign alloc_fields = {alloc_line_i, alloc_dest_i, alloc_sector_i};

  // AR channel: a take waits for every earlier write to its line

  read_mask_t ar_ready_mask;
  logic ar_fire;
  logic ar_load;
  read_idx_t ar_pick;
  logic ar_valid_q;
  read_idx_t ar_idx_q;

  for (genvar e = 0; e < ReadEntries; e++) begin : g_ar_ready
    assign ar_ready_mask[e] = (rd_state_q[e] == RD_ISSUE) && (rd_wait_q[e] == '0)
                              && !ra_read_match[e];
  end

  assign ar_fire = ar_valid_q && axi_arready_i;
  assign ar_load = (!ar_valid_q || ar_fire) && mem_ready_i && (ar_ready_mask != '0);
  assign ar_pick = lowest_read(ar_ready_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_idx_q   <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_idx_q   <= ar_pick;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  // Read the take's line from a copy as the address register loads. A take is busy from its
  // allocation until its reply, so the copy never changes under a pending read.
  line_t ar_line;

  bhr_ram_1r1w #(
      .Depth(ReadEntries),
      .Width(LineAddrW)
  ) u_ar_lines (
      .clk_i  (clk_i),
      .re_i   (ar_load),
      .raddr_i(ar_pick),
      .rdata_o(ar_line),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_idx),
      .wdata_i(alloc_line_i)
  );

  assign axi_arvalid_o = ar_valid_q;
  assign axi_arid_o = AxiIdW'(ar_idx_q);
  assign axi_araddr_o = {ar_line, {LineOffsetW{1'b0}}};
  assign axi_arlen_o = 8'd1;
  assign axi_arsize_o = BurstSize64;
  assign axi_arburst_o = BurstIncr;
  assign ar_line_o = ar_line;

  // R channel: both beats land in the take's line buffer entry, so R is always ready

  logic r_fire;
  logic r_last;
  read_idx_t r_idx;
  logic r_error;
  logic r_failed;
  logic r_empty;
  logic r_drop;

  assign r_idx = read_idx_t'(axi_rid_i);
  assign r_error = axi_rresp_i inside {AXI_RESP_SLVERR, AXI_RESP_DECERR};
  assign axi_rready_o = mem_ready_i;
  assign r_fire = axi_rvalid_i && axi_rready_o;
  assign r_last = r_fire && axi_rlast_i;
  assign r_failed = rd_rerr_q[r_idx] || r_error;
  assign r_empty = !r_failed && (axi_ruser_i.count == '0);
  // A persistent take that found nothing has no reply
  assign r_drop = r_empty && rd_persistent_q[r_idx];

  assign filter_set_o = r_last && !r_failed && !rd_spoiled_q[r_idx];
  assign filter_set_line_o = rd_line_q[r_idx];

  // Reply register, loaded from the line buffer once the reply credit is held
  read_mask_t rep_want;
  logic rep_load;
  read_idx_t rep_pick;
  logic rep_valid_q;
  read_idx_t rep_idx_q;
  logic [AxiDataW-1:0] rep_beat0;
  logic [AxiDataW-1:0] rep_beat1;
  logic push_reply;

  for (genvar e = 0; e < ReadEntries; e++) begin : g_rep_want
    assign rep_want[e] = (rd_state_q[e] == RD_REPLY);
  end

  assign rep_load = (!rep_valid_q || push_reply) && (rep_want != '0);
  assign rep_pick = lowest_read(rep_want);

  bhr_ram_1r1w #(
      .Depth(ReadEntries),
      .Width(AxiDataW)
  ) u_line_beat0 (
      .clk_i  (clk_i),
      .re_i   (rep_load),
      .raddr_i(rep_pick),
      .rdata_o(rep_beat0),
      .we_i   (r_fire && !axi_rlast_i),
      .waddr_i(r_idx),
      .wdata_i(axi_rdata_i)
  );

  bhr_ram_1r1w #(
      .Depth(ReadEntries),
      .Width(AxiDataW)
  ) u_line_beat1 (
      .clk_i  (clk_i),
      .re_i   (rep_load),
      .raddr_i(rep_pick),
      .rdata_o(rep_beat1),
      .we_i   (r_last),
      .waddr_i(r_idx),
      .wdata_i(axi_rdata_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_valid_q <= 1'b0;
      rep_idx_q   <= '0;
    end else begin
      if (rep_load) begin
        rep_valid_q <= 1'b1;
        rep_idx_q   <= rep_pick;
      end else if (push_reply) begin
        rep_valid_q <= 1'b0;
      end
    end
  end

  // Read the reply's fields beside its line
  slice_id_t rep_dest;
  line_t rep_line;
  logic rep_sector;

  bhr_ram_1r1w #(
      .Depth(ReadEntries),
      .Width(FieldsW)
  ) u_rep_fields (
      .clk_i  (clk_i),
      .re_i   (rep_load),
      .raddr_i(rep_pick),
      .rdata_o({rep_line, rep_dest, rep_sector}),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_idx),
      .wdata_i(alloc_fields)
  );

  // Reply: memory's tokens, MEMDONE when it held none, or an error
  logic rep_error;
  logic rep_empty;
  axi_user_t rep_user;
  rsp_pkt_t rep_pkt;

  assign rep_error = rd_rerr_q[rep_idx_q];
  assign rep_user  = rd_user_q[rep_idx_q];
  assign rep_empty = !rep_error && (rep_user.count == '0);

  always_comb begin
    rep_pkt.hdr = '{
        kind: (rep_empty ? RSP_MEMDONE : RSP_TOK),
        dest: rep_dest,
        agent: AGENT_CACHE,
        src: slice_id_i,
        line: rep_line,
        count: (rep_error ? '0 : rep_user.count),
        owner: (!rep_error && rep_user.owner),
        dirty: 1'b0,
        has_data: (!rep_error && rep_user.owner),
        memory: 1'b1,
        error: rep_error,
        first_sector: rep_sector
    };
    rep_pkt.data = {rep_beat1, rep_beat0};
  end

  // Push port: forwards first, then MEMWAIT, whose requester's timer is running, then replies

  read_idx_t memwait_idx;
  read_idx_t memwait_next;
  logic memwait_q;
  read_idx_t memwait_idx_q;
  slice_id_t memwait_dest;
  line_t memwait_line;
  logic memwait_sector;
  logic push_forward;
  logic push_memwait;
  rsp_pkt_t memwait_pkt;

  // Pick the next MEMWAIT a cycle ahead from the next held set, and read its fields from a
  // copy, so that the push port and the ring stop's bypass behind it start at registers. A held
  // take is busy, so its fields do not change between the pick and the push.
  assign memwait_next = lowest_read(mw_held_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memwait_q     <= 1'b0;
      memwait_idx_q <= '0;
    end else begin
      memwait_q     <= (mw_held_d != '0);
      memwait_idx_q <= memwait_next;
    end
  end

  bhr_ram_1r1w #(
      .Depth(ReadEntries),
      .Width(FieldsW)
  ) u_memwait_fields (
      .clk_i  (clk_i),
      .re_i   (mw_held_d != '0),
      .raddr_i(memwait_next),
      .rdata_o({memwait_line, memwait_dest, memwait_sector}),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_idx),
      .wdata_i(alloc_fields)
  );

  assign memwait_idx  = memwait_idx_q;

  assign push_forward = forward_valid_i;
  assign push_memwait = !push_forward && memwait_q;
  assign push_reply   = !push_forward && !push_memwait && rep_valid_q;

  always_comb begin
    memwait_pkt.hdr = '{
        kind: RSP_MEMWAIT,
        dest: memwait_dest,
        agent: AGENT_CACHE,
        src: slice_id_i,
        line: memwait_line,
        count: '0,
        owner: 1'b0,
        dirty: 1'b0,
        has_data: 1'b0,
        memory: 1'b1,
        error: 1'b0,
        first_sector: memwait_sector
    };
    memwait_pkt.data = '0;
  end

  assign push_valid_o = push_forward || push_reply || push_memwait;
  assign push_o = push_forward ? forward_pkt_i : (push_memwait ? memwait_pkt : rep_pkt);

  // Register tokens sent to a persistent request: returns forwarded to the winner, and replies
  // of persistent takes (a take that finds nothing sends none)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o.persist_fwd <= push_forward ||
          (push_reply && rd_persistent_q[rep_idx_q] && (rep_pkt.hdr.kind == RSP_TOK));
      events_o.dest <= push_o.hdr.dest;
    end
  end

  // Tickets: replies whose data arrives after their MEMWAIT's credit, replies whose MEMWAIT
  // takes its credit after the data, and MEMWAIT of new transient takes, in that order
  logic      [TicketSources-1:0] tk_issue;
  read_idx_t                     tk_entry [TicketSources];
  slice_id_t                     tk_dest  [TicketSources];

  assign tk_issue[0] = r_last && !r_drop
      && (!mw_want_q[r_idx] || (offer_fire_i && offer_memwait_i && (offer_idx_i == r_idx)));
  assign tk_entry[0] = r_idx;
  assign tk_dest[0] = rd_dest_q[r_idx];
  assign tk_issue[1] = offer_fire_i && offer_memwait_i && (rd_state_q[offer_idx_i] == RD_DATA);
  assign tk_entry[1] = offer_idx_i;
  assign tk_dest[1] = rd_dest_q[offer_idx_i];
  assign tk_issue[2] = alloc_valid_i && !alloc_persistent_i;
  assign tk_entry[2] = alloc_idx;
  assign tk_dest[2] = alloc_dest_i;

  always_comb begin
    tk_next_d  = tk_next_q;
    tk_serve_d = tk_serve_q;
    tk_d       = tk_q;
    tk_valid_d = tk_valid_q;

    if (offer_fire_i) begin
      tk_valid_d[offer_idx_i] = 1'b0;
      tk_serve_d[rd_dest_q[offer_idx_i]] = tk_serve_q[rd_dest_q[offer_idx_i]] + 1'b1;
    end

    // Number the tickets of one cycle side by side, each after the earlier ones of its cache
    for (int k = 0; k < TicketSources; k++) begin
      ticket_t ahead;
      ahead = '0;
      for (int j = 0; j < k; j++) begin
        if (tk_issue[j] && (tk_dest[j] == tk_dest[k])) begin
          ahead = ahead + 1'b1;
        end
      end
      if (tk_issue[k]) begin
        tk_valid_d[tk_entry[k]] = 1'b1;
        tk_d[tk_entry[k]] = tk_next_q[tk_dest[k]] + ahead;
      end
    end

    for (int d = 0; d < NumSlices; d++) begin
      ticket_t issued;
      issued = '0;
      for (int k = 0; k < TicketSources; k++) begin
        if (tk_issue[k] && (tk_dest[k] == slice_id_t'(d))) begin
          issued = issued + 1'b1;
        end
      end
      tk_next_d[d] = tk_next_q[d] + issued;
    end
  end

  // A cache's next response is offered only after the one before it has been pushed, because
  // held MEMWAIT and replies leave the push port lowest entry first
  always_comb begin
    sent_pend_d = sent_pend_q;
    if (push_memwait) begin
      sent_pend_d[memwait_dest] = 1'b0;
    end
    if (push_reply) begin
      sent_pend_d[rep_dest] = 1'b0;
    end
    if (offer_fire_i) begin
      sent_pend_d[rd_dest_q[offer_idx_i]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_pend_q <= '0;
    end else begin
      sent_pend_q <= sent_pend_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tk_next_q  <= '0;
      tk_serve_q <= '0;
      tk_q       <= '0;
      tk_valid_q <= '0;
    end else begin
      tk_next_q  <= tk_next_d;
      tk_serve_q <= tk_serve_d;
      tk_q       <= tk_d;
      tk_valid_q <= tk_valid_d;
    end
  end

  // Take tracker updates

  write_mask_t alloc_wait;

  // Writes accepted before the take was allocated, including one allocated this cycle
  always_comb begin
    for (int w = 0; w < WriteEntries; w++) begin
      alloc_wait[w] = wr_busy_i[w] && !wr_done_i[w] && (wr_lines_i[w] == alloc_line_i);
    end
    if (wr_alloc_i && (ret_line_i == alloc_line_i)) begin
      alloc_wait[wr_alloc_idx_i] = 1'b1;
    end
  end

  always_comb begin
    rd_state_d   = rd_state_q;
    rd_spoiled_d = rd_spoiled_q;
    rd_rerr_d    = rd_rerr_q;
    rd_wait_d    = rd_wait_q;
    mw_want_d    = mw_want_q;
    mw_held_d    = mw_held_q;

    for (int e = 0; e < ReadEntries; e++) begin
      rd_wait_d[e] = rd_wait_q[e] & ~wr_done_i;
      // A write queued while the take waits is ordered ahead of it
      if (wr_alloc_i && ra_read_match[e]) begin
        rd_wait_d[e][wr_alloc_idx_i] = 1'b1;
      end
      // A return accepted while the take is in flight keeps the filter clear
      if (ret_advance_i && ra_read_match[e]) begin
        rd_spoiled_d[e] = 1'b1;
      end
    end

    if (offer_fire_i) begin
      if (offer_memwait_i) begin
        mw_want_d[offer_idx_i] = 1'b0;
        mw_held_d[offer_idx_i] = 1'b1;
      end else begin
        rd_state_d[offer_idx_i] = RD_REPLY;
      end
    end

    if (push_memwait) begin
      mw_held_d[memwait_idx] = 1'b0;
    end

    if (ar_load) begin
      rd_state_d[ar_pick] = RD_READ;
    end

    if (r_fire && !axi_rlast_i && r_error) begin
      rd_rerr_d[r_idx] = 1'b1;
    end

    if (r_last) begin
      rd_rerr_d[r_idx]  = r_failed;
      rd_state_d[r_idx] = r_drop ? RD_IDLE : RD_DATA;
    end

    if (rep_load) begin
      rd_state_d[rep_pick] = RD_SEND;
    end

    if (push_reply) begin
      rd_state_d[rep_idx_q] = RD_IDLE;
    end

    if (alloc_valid_i) begin
      rd_state_d[alloc_idx]   = RD_ISSUE;
      rd_spoiled_d[alloc_idx] = 1'b0;
      rd_rerr_d[alloc_idx]    = 1'b0;
      rd_wait_d[alloc_idx]    = alloc_wait;
      mw_want_d[alloc_idx]    = !alloc_persistent_i;
      mw_held_d[alloc_idx]    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q      <= {ReadEntries{RD_IDLE}};
      rd_line_q       <= '0;
      rd_dest_q       <= '0;
      rd_persistent_q <= '0;
      rd_sector_q     <= '0;
      rd_user_q       <= '0;
      rd_spoiled_q    <= '0;
      rd_rerr_q       <= '0;
      rd_wait_q       <= '0;
      mw_want_q       <= '0;
      mw_held_q       <= '0;
    end else begin
      rd_state_q   <= rd_state_d;
      rd_spoiled_q <= rd_spoiled_d;
      rd_rerr_q    <= rd_rerr_d;
      rd_wait_q    <= rd_wait_d;
      mw_want_q    <= mw_want_d;
      mw_held_q    <= mw_held_d;
      if (r_last) begin
        rd_user_q[r_idx] <= axi_ruser_i;
      end
      if (alloc_valid_i) begin
        rd_line_q[alloc_idx]       <= alloc_line_i;
        rd_dest_q[alloc_idx]       <= alloc_dest_i;
        rd_persistent_q[alloc_idx] <= alloc_persistent_i;
        rd_sector_q[alloc_idx]     <= alloc_sector_i;
      end
    end
  end

  // Read error log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_o <= '0;
    end else begin
      rd_err_o.valid <= r_last && r_failed;
      rd_err_o.kind  <= ERR_AXI_READ;
      rd_err_o.line  <= rd_line_q[r_idx];
    end
  end

  // Assertions

  `BHR_ASSERT_HANDSHAKE(home_ar_stable, axi_arvalid_o, axi_arready_i, {axi_arid_o, axi_araddr_o},
                        clk_i, rst_ni)

  // Queues and tables
  `BHR_ASSERT(home_alloc_has_entry, !alloc_valid_i || (rd_free != '0), clk_i, rst_ni)
  `BHR_ASSERT(home_r_expected,
              !r_fire || ((int'(axi_rid_i) < int'(ReadEntries)) && (rd_state_q[r_idx] == RD_READ)),
              clk_i, rst_ni)
  `BHR_ASSERT(home_rep_entry, !rep_valid_q || (rd_state_q[rep_idx_q] == RD_SEND), clk_i, rst_ni)
  `BHR_ASSERT(home_ar_entry, !ar_valid_q || (rd_state_q[ar_idx_q] == RD_READ), clk_i, rst_ni)
  `BHR_ASSERT(
      home_offer_wanted,
      !offer_valid_i || (offer_memwait_i ? mw_want_q[offer_idx_i] : (rd_state_q[offer_idx_i] == RD_DATA)),
      clk_i, rst_ni)

  // MEMWAIT goes to transient requesters only, and ahead of the reply
  for (genvar e = 0; e < ReadEntries; e++) begin : g_memwait_check
    `BHR_ASSERT(home_memwait_transient, !(mw_want_q[e] || mw_held_q[e]) || !rd_persistent_q[e],
                clk_i, rst_ni)
    `BHR_ASSERT(
        home_memwait_first,
        !(mw_want_q[e] || mw_held_q[e]) || (rd_state_q[e] inside {RD_ISSUE, RD_READ, RD_DATA}),
        clk_i, rst_ni)
    `BHR_ASSERT(home_memwait_single, !(mw_want_q[e] && mw_held_q[e]), clk_i, rst_ni)
  end

  // Every waiting response holds a ticket, and only the oldest toward a cache is offered
  for (genvar e = 0; e < ReadEntries; e++) begin : g_ticket_check
    `BHR_ASSERT(home_ticket_memwait, !mw_want_q[e] || tk_valid_q[e], clk_i, rst_ni)
    `BHR_ASSERT(home_ticket_reply, !((rd_state_q[e] == RD_DATA) && !mw_want_q[e]) || tk_valid_q[e],
                clk_i, rst_ni)
    `BHR_ASSERT(home_ticket_busy, !tk_valid_q[e] || rd_busy[e], clk_i, rst_ni)
  end
  for (genvar d = 0; d < NumSlices; d++) begin : g_ticket_dest_check
    logic [ReadEntries-1:0] heads;
    for (genvar e = 0; e < ReadEntries; e++) begin : g_heads
      assign heads[e] = tk_head[e] && (rd_dest_q[e] == slice_id_t'(d));
    end
    `BHR_ASSERT_ONEHOT0(home_ticket_one_head, heads, clk_i, rst_ni)
  end
  `BHR_ASSERT(home_offer_head, !offer_fire_i || tk_head[offer_idx_i], clk_i, rst_ni)
  `BHR_ASSERT(home_offer_sent, !offer_fire_i || !sent_pend_q[rd_dest_q[offer_idx_i]], clk_i, rst_ni)
  `BHR_ASSERT(home_sent_pending, !push_memwait || sent_pend_q[memwait_dest], clk_i, rst_ni)
  `BHR_ASSERT(home_sent_pending_reply, !push_reply || sent_pend_q[rep_dest], clk_i, rst_ni)
  `BHR_ASSERT(home_offer_one_per_cache, !offer_want_o || $onehot(rs_dest_read), clk_i, rst_ni)

  `BHR_ASSERT(home_memwait_pick, memwait_q == (mw_held_q != '0), clk_i, rst_ni)
  `BHR_ASSERT(home_memwait_pick_lowest,
              !memwait_q || (memwait_idx_q == lowest_read(mw_held_q)), clk_i, rst_ni)
  `BHR_ASSERT(home_memwait_pick_fields,
              !memwait_q || ((memwait_dest == rd_dest_q[memwait_idx_q])
                             && (memwait_line == rd_line_q[memwait_idx_q])
                             && (memwait_sector == rd_sector_q[memwait_idx_q])), clk_i, rst_ni)
  `BHR_ASSERT(home_rep_fields,
              !rep_valid_q || ((rep_dest == rd_dest_q[rep_idx_q]) && (rep_line == rd_line_q[rep_idx_q])
                               && (rep_sector == rd_sector_q[rep_idx_q])), clk_i, rst_ni)
  `BHR_ASSERT(home_ar_line, !ar_valid_q || (ar_line == rd_line_q[ar_idx_q]), clk_i, rst_ni)

  // Never more than T tokens in one message
  `BHR_ASSERT(home_push_tokens, !push_valid_o || (push_o.hdr.count <= token_cnt_t'(Tokens)), clk_i,
              rst_ni)
  `BHR_ASSERT(home_memory_owner_counted,
              !r_last || r_failed || !axi_ruser_i.owner || (axi_ruser_i.count != '0), clk_i, rst_ni)

  // No take while an earlier write to its line is outstanding
  for (genvar w = 0; w < WriteEntries; w++) begin : g_order_check
    `BHR_ASSERT(home_take_after_write,
                !(ar_load && wr_busy_i[w] && (wr_lines_i[w] == rd_line_q[ar_pick])), clk_i, rst_ni)
  end

endmodule
