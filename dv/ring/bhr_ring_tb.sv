// Ring stop testbench

`timescale 1ns / 1ps

module bhr_ring_tb;
  import bhr_pkg::*;

  localparam int unsigned N = NumSlices;
  localparam int unsigned CrossingStages = 7;
  localparam int unsigned UidW = 24;
  localparam int unsigned QueueReply = 0;
  localparam int unsigned QueueHome = 1;
  localparam int unsigned QueueEvict = 2;
  // Snoop ejection queue of each stop
  localparam int unsigned SnoopQueueEntries = 4;

  // A crossing follows every odd slice on the clockwise ring
  function automatic int unsigned cw_stages(int unsigned slice);
    return (slice % 2 == 1) ? CrossingStages : 0;
  endfunction

  function automatic int unsigned ring_latency();
    int unsigned total;
    total = 0;
    for (int unsigned slice = 0; slice < N; slice++) begin
      total += 1 + cw_stages(slice);
    end
    return total;
  endfunction

  // Injection bound stated by the ring stop: wait bound + (N - 1) + ring latency
  localparam int unsigned WaitBound = 8;
  // Cycles from a push into an empty reply queue to its head flit on the output register
  localparam int unsigned ReplyQueueLatency = 1;

  // ---------------------------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------------------------

  string               test_name;
  int unsigned         traffic_cycles;
  int unsigned         watchdog_cycles;
  int unsigned         treq_pct;
  int unsigned         preq_pct;
  int unsigned         crsv_pct;
  int unsigned         hrsv_pct;
  int unsigned         evq_pct;
  int unsigned         ready_pct;
  int unsigned         stall_per_mille;
  logic        [N-1:0] treq_on;
  logic        [N-1:0] preq_on;
  logic        [N-1:0] rsp_on;
  slice_mask_t         rsp_dests;
  logic                broadcast_only;
  logic                starve_mode;
  logic                traffic;
  logic                final_check;

  logic                clk;
  logic                rst_n;
  logic        [N-1:0] mem_ready;
  int unsigned         now;
  int unsigned         errors;

  // Scoreboard counters
  int unsigned         req_sent;
  int unsigned         req_delivered;
  int unsigned         pers_sent;
  int unsigned         pers_delivered;
  int unsigned         rsp_sent;
  int unsigned         rsp_delivered;
  int unsigned         late_deliveries;
  int unsigned         late_snoops;
  int unsigned         snoop_pairs_taken;
  int unsigned         snoop_full_refusals;
  int unsigned         pairs_exhausted;
  int unsigned         next_uid;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    ring_req_msg_t msg;
    slice_mask_t   snoop_left;
    slice_mask_t   home_left;
    int unsigned   born;
  } req_rec_t;

  typedef struct {
    rsp_pkt_t    pkt;
    int unsigned queue;
  } rsp_rec_t;

  req_rec_t      req_sb     [int unsigned];
  ring_req_msg_t pers_sb    [int unsigned];
  int unsigned   pers_order [    N*N]      [$];
  rsp_rec_t      rsp_sb     [int unsigned];
  int unsigned   rsp_order  [N*3*N*2]      [$];
  int            outstanding[  N*N*2];

  function automatic int unsigned uid_of(line_t line);
    return int'(line[UidW-1:0]);
  endfunction

  function automatic line_t new_line();
    line_t line;
    line = {$urandom, $urandom};
    line[UidW-1:0] = UidW'(next_uid);
    next_uid++;
    return line;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", now, text);
  endfunction

  function automatic int unsigned order_index(int unsigned src, int unsigned queue,
                                              int unsigned dest, int unsigned agent);
    return ((src * 3 + queue) * N + dest) * 2 + agent;
  endfunction

  // Record a request accepted at a stop
  function automatic void sent_request(int unsigned src, ring_req_msg_t msg);
    int unsigned uid;
    uid = uid_of(msg.line);
    if ((msg.kind == REQ_PACT) || (msg.kind == REQ_PDEACT)) begin
      pers_sb[uid] = msg;
      for (int unsigned dest = 0; dest < N; dest++) begin
        if (msg.dest[dest]) begin
          pers_order[src*N+dest].push_back(uid);
        end
      end
      pers_sent++;
    end else begin
      req_rec_t rec;
      rec.msg = msg;
      rec.snoop_left = '0;
      rec.home_left = '0;
      rec.born = now;
      for (int unsigned dest = 0; dest < N; dest++) begin
        if (msg.dest[dest]) begin
          rec.snoop_left[dest] = (dest != src);
          rec.home_left[dest]  = (home_slice(msg.line) == slice_id_t'(dest));
        end
      end
      if ((rec.snoop_left != '0) || (rec.home_left != '0)) begin
        req_sb[uid] = rec;
      end
      req_sent++;
    end
  endfunction

  function automatic logic same_request(ring_req_msg_t got, ring_req_msg_t want);
    return (got.kind == want.kind) && (got.line == want.line) && (got.requester == want.requester)
           && (got.attempt == want.attempt) && (got.sector == want.sector);
  endfunction

  // Check a transient request delivered to a snoop or home queue
  function automatic void got_request(int unsigned dest, logic home, ring_req_msg_t msg);
    int unsigned uid;
    uid = uid_of(msg.line);
    if (!req_sb.exists(uid)) begin
      fail($sformatf("slice %0d: unexpected %s request uid %0d", dest, home ? "home" : "snoop", uid
           ));
      return;
    end
    if (!same_request(msg, req_sb[uid].msg)) begin
      fail($sformatf("slice %0d: request uid %0d delivered with wrong fields", dest, uid));
    end
    if (home) begin
      if (!req_sb[uid].home_left[dest]) begin
        fail($sformatf("slice %0d: home copy of uid %0d not expected or repeated", dest, uid));
      end
      req_sb[uid].home_left[dest] = 1'b0;
    end else begin
      if (!req_sb[uid].snoop_left[dest]) begin
        fail($sformatf("slice %0d: snoop copy of uid %0d not expected or repeated", dest, uid));
      end
      req_sb[uid].snoop_left[dest] = 1'b0;
    end
    if (now - req_sb[uid].born > ring_latency() + 4) begin
      late_deliveries++;
      if (!home && (home_slice(msg.line) != slice_id_t'(dest))) begin
        late_snoops++;
      end
    end
    if ((req_sb[uid].snoop_left == '0) && (req_sb[uid].home_left == '0)) begin
      req_sb.delete(uid);
      req_delivered++;
    end
  endfunction

  // Check a persistent message against its source's issue order
  function automatic void got_persistent(int unsigned dest, ring_req_msg_t msg);
    int unsigned uid;
    int unsigned src;
    uid = uid_of(msg.line);
    src = int'(msg.requester);
    if (pers_order[src*N+dest].size() == 0) begin
      fail($sformatf("slice %0d: unexpected persistent message uid %0d from %0d", dest, uid, src));
      return;
    end
    if (pers_order[src*N+dest][0] != uid) begin
      fail($sformatf(
           "slice %0d: persistent uid %0d from %0d out of order, expected %0d",
           dest,
           uid,
           src,
           pers_order[src*N+dest][0]
           ));
      return;
    end
    void'(pers_order[src*N+dest].pop_front());
    if (!same_request(msg, pers_sb[uid])) begin
      fail($sformatf("slice %0d: persistent uid %0d delivered with wrong fields", dest, uid));
    end
    pers_delivered++;
  endfunction

  // Build a response packet with random fields
  function automatic rsp_pkt_t new_packet(int unsigned src, slice_id_t dest, agent_e agent);
    rsp_pkt_t pkt;
    pkt.hdr.kind = ring_rsp_kind_e'($urandom_range(0, 2));
    pkt.hdr.dest = dest;
    pkt.hdr.agent = agent;
    pkt.hdr.src = slice_id_t'(src);
    pkt.hdr.line = new_line();
    pkt.hdr.count = token_cnt_t'($urandom);
    pkt.hdr.owner = 1'($urandom);
    pkt.hdr.dirty = 1'($urandom);
    pkt.hdr.has_data = 1'($urandom);
    pkt.hdr.memory = 1'($urandom);
    pkt.hdr.error = 1'($urandom);
    pkt.hdr.first_sector = 1'($urandom);
    for (int unsigned word = 0; word < LineBits / 32; word++) begin
      pkt.data[word*32+:32] = $urandom;
    end
    return pkt;
  endfunction

  function automatic void sent_packet(int unsigned src, int unsigned queue, rsp_pkt_t pkt);
    rsp_rec_t rec;
    int unsigned uid;
    uid = uid_of(pkt.hdr.line);
    rec.pkt = pkt;
    if (!pkt.hdr.has_data) begin
      rec.pkt.data = '0;
    end
    rec.queue   = queue;
    rsp_sb[uid] = rec;
    rsp_order[order_index(src, queue, pkt.hdr.dest, pkt.hdr.agent)].push_back(uid);
    rsp_sent++;
  endfunction

  // Check a packet popped by an agent: exact content, right place, once, in order
  function automatic void got_packet(int unsigned dest, agent_e agent, rsp_pkt_t pkt);
    int unsigned uid;
    int unsigned index;
    uid = uid_of(pkt.hdr.line);
    if (!rsp_sb.exists(uid)) begin
      fail($sformatf("slice %0d: unexpected response uid %0d", dest, uid));
      return;
    end
    if (pkt != rsp_sb[uid].pkt) begin
      fail($sformatf(
           "slice %0d: response uid %0d corrupted (header %0d, low half %0d, high half %0d)",
           dest,
           uid,
           pkt.hdr == rsp_sb[uid].pkt.hdr,
           pkt.data[SectorBits-1:0] == rsp_sb[uid].pkt.data[SectorBits-1:0],
           pkt.data[LineBits-1:SectorBits] == rsp_sb[uid].pkt.data[LineBits-1:SectorBits]
           ));
    end
    if ((int'(rsp_sb[uid].pkt.hdr.dest) != dest) || (rsp_sb[uid].pkt.hdr.agent != agent)) begin
      fail($sformatf("slice %0d: response uid %0d reached the wrong agent", dest, uid));
    end
    index = order_index(
        rsp_sb[uid].pkt.hdr.src,
        rsp_sb[uid].queue,
        rsp_sb[uid].pkt.hdr.dest,
        rsp_sb[uid].pkt.hdr.agent
    );
    if ((rsp_order[index].size() == 0) || (rsp_order[index][0] != uid)) begin
      fail($sformatf("slice %0d: response uid %0d out of order", dest, uid));
    end else begin
      void'(rsp_order[index].pop_front());
    end
    if (rsp_sb[uid].queue != QueueEvict) begin
      outstanding[(rsp_sb[uid].pkt.hdr.src*N+dest)*2+agent]--;
    end
    rsp_sb.delete(uid);
    rsp_delivered++;
  endfunction

  // Independent count of reserved credits per source, destination and agent
  function automatic void credit_taken(int unsigned src, int unsigned dest, agent_e agent);
    outstanding[(src*N+dest)*2+agent]++;
    if (outstanding[(src*N+dest)*2+agent] == int'(CreditsPerSource)) pairs_exhausted++;
    if (outstanding[(src*N+dest)*2+agent] > int'(CreditsPerSource)) begin
      fail($sformatf(
           "slice %0d: more than %0d credits in use toward slice %0d agent %0d",
           src,
           CreditsPerSource,
           dest,
           agent
           ));
    end
  endfunction

  function automatic void credit_cancelled(int unsigned src, int unsigned dest, agent_e agent);
    outstanding[(src*N+dest)*2+agent]--;
  endfunction

  function automatic int unsigned pers_pending();
    int unsigned total;
    total = 0;
    for (int unsigned index = 0; index < N * N; index++) begin
      total += pers_order[index].size();
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Ring of stops
  // ---------------------------------------------------------------------------------------------

  ring_req_t cw_req_out [N];
  ring_req_t cw_req_in  [N];
  ring_rsp_t cw_rsp_out [N];
  ring_rsp_t cw_rsp_in  [N];
  ring_crd_t cw_crd_out [N];
  ring_crd_t cw_crd_in  [N];
  ring_req_t ccw_req_out[N];
  ring_req_t ccw_req_in [N];
  ring_rsp_t ccw_rsp_out[N];
  ring_rsp_t ccw_rsp_in [N];
  ring_crd_t ccw_crd_out[N];
  ring_crd_t ccw_crd_in [N];

  for (genvar s = 0; s < N; s++) begin : g_link
    localparam int unsigned Next = (s + 1) % N;
    localparam int unsigned Prev = (s + N - 1) % N;
    localparam int unsigned CwStages = (s % 2 == 1) ? CrossingStages : 0;
    localparam int unsigned CcwStages = (s % 2 == 0) ? CrossingStages : 0;

    // Clockwise from s to s + 1, counter-clockwise from s to s - 1
    bhr_ring_tb_delay #(
      .T(ring_req_t),
      .Stages(CwStages)
    ) u_cw_req (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(cw_req_out[s]),
      .data_o(cw_req_in[Next])
    );
    bhr_ring_tb_delay #(
      .T(ring_rsp_t),
      .Stages(CwStages)
    ) u_cw_rsp (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(cw_rsp_out[s]),
      .data_o(cw_rsp_in[Next])
    );
    bhr_ring_tb_delay #(
      .T(ring_crd_t),
      .Stages(CwStages)
    ) u_cw_crd (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(cw_crd_out[s]),
      .data_o(cw_crd_in[Next])
    );
    bhr_ring_tb_delay #(
      .T(ring_req_t),
      .Stages(CcwStages)
    ) u_ccw_req (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(ccw_req_out[s]),
      .data_o(ccw_req_in[Prev])
    );
    bhr_ring_tb_delay #(
      .T(ring_rsp_t),
      .Stages(CcwStages)
    ) u_ccw_rsp (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(ccw_rsp_out[s]),
      .data_o(ccw_rsp_in[Prev])
    );
    bhr_ring_tb_delay #(
      .T(ring_crd_t),
      .Stages(CcwStages)
    ) u_ccw_crd (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(ccw_crd_out[s]),
      .data_o(ccw_crd_in[Prev])
    );
  end

  // Local agents of each slice
  for (genvar s = 0; s < N; s++) begin : g_slice
    typedef struct {
      slice_id_t   dest;
      agent_e      agent;
      int unsigned due;
      logic        cancel;
    } pending_t;

    logic          treq_valid;
    logic          treq_ready;
    ring_req_msg_t treq;
    logic          preq_valid;
    logic          preq_ready;
    ring_req_msg_t preq;
    logic          snp_valid;
    logic          snp_ready;
    ring_req_msg_t snp;
    logic          hreq_valid;
    logic          hreq_ready;
    ring_req_msg_t hreq;
    logic          pmsg_valid;
    ring_req_msg_t pmsg;
    logic          crsv_valid;
    slice_id_t     crsv_dest;
    agent_e        crsv_agent;
    logic          crsv_ready;
    logic          crsv_cancel;
    slice_id_t     crsv_cancel_dest;
    agent_e        crsv_cancel_agent;
    logic          cpush_valid;
    rsp_pkt_t      cpush;
    logic          evq_rsv_valid;
    logic          evq_rsv_ready;
    logic          evq_cancel;
    logic          evq_push_valid;
    rsp_pkt_t      evq_push;
    logic          hrsv_valid;
    slice_id_t     hrsv_dest;
    logic          hrsv_ready;
    logic          hrsv_cancel;
    slice_id_t     hrsv_cancel_dest;
    logic          hpush_valid;
    rsp_pkt_t      hpush;
    logic          crsp_valid;
    logic          crsp_ready;
    rsp_pkt_t      crsp;
    logic          hrsp_valid;
    logic          hrsp_ready;
    rsp_pkt_t      hrsp;

    pending_t      reply_pending     [$];
    pending_t      home_pending      [$];
    pending_t      evict_pending     [$];
    int unsigned   snoop_stall;
    int unsigned   deliver_stall;

    bhr_ring_stop u_stop (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .slice_id_i         (slice_id_t'(s)),
      .mem_ready_i        (mem_ready[s]),
      .ring_cw_req_i      (cw_req_in[s]),
      .ring_cw_req_o      (cw_req_out[s]),
      .ring_cw_rsp_i      (cw_rsp_in[s]),
      .ring_cw_rsp_o      (cw_rsp_out[s]),
      .ring_cw_crd_i      (cw_crd_in[s]),
      .ring_cw_crd_o      (cw_crd_out[s]),
      .ring_ccw_req_i     (ccw_req_in[s]),
      .ring_ccw_req_o     (ccw_req_out[s]),
      .ring_ccw_rsp_i     (ccw_rsp_in[s]),
      .ring_ccw_rsp_o     (ccw_rsp_out[s]),
      .ring_ccw_crd_i     (ccw_crd_in[s]),
      .ring_ccw_crd_o     (ccw_crd_out[s]),
      .treq_valid_i       (treq_valid),
      .treq_ready_o       (treq_ready),
      .treq_i             (treq),
      .preq_valid_i       (preq_valid),
      .preq_ready_o       (preq_ready),
      .preq_i             (preq),
      .snp_valid_o        (snp_valid),
      .snp_ready_i        (snp_ready),
      .snp_o              (snp),
      .hreq_valid_o       (hreq_valid),
      .hreq_ready_i       (hreq_ready),
      .hreq_o             (hreq),
      .pmsg_valid_o       (pmsg_valid),
      .pmsg_o             (pmsg),
      .crsv_valid_i       (crsv_valid),
      .crsv_dest_i        (crsv_dest),
      .crsv_agent_i       (crsv_agent),
      .crsv_ready_o       (crsv_ready),
      .crsv_cancel_i      (crsv_cancel),
      .crsv_cancel_dest_i (crsv_cancel_dest),
      .crsv_cancel_agent_i(crsv_cancel_agent),
      .cpush_valid_i      (cpush_valid),
      .cpush_i            (cpush),
      .evq_rsv_valid_i    (evq_rsv_valid),
      .evq_rsv_ready_o    (evq_rsv_ready),
      .evq_cancel_i       (evq_cancel),
      .evq_push_valid_i   (evq_push_valid),
      .evq_push_i         (evq_push),
      .hrsv_valid_i       (hrsv_valid),
      .hrsv_dest_i        (hrsv_dest),
      .hrsv_ready_o       (hrsv_ready),
      .hrsv_cancel_i      (hrsv_cancel),
      .hrsv_cancel_dest_i (hrsv_cancel_dest),
      .hpush_valid_i      (hpush_valid),
      .hpush_i            (hpush),
      .crsp_valid_o       (crsp_valid),
      .crsp_ready_i       (crsp_ready),
      .crsp_o             (crsp),
      .hrsp_valid_o       (hrsp_valid),
      .hrsp_ready_i       (hrsp_ready),
      .hrsp_o             (hrsp)
    );

    // Pick a destination mask: broadcast, multicast or unicast
    function automatic slice_mask_t random_dest();
      int unsigned pick;
      pick = $urandom_range(0, 3);
      if (broadcast_only || (pick < 2)) begin
        return '1;
      end else if (pick == 2) begin
        return slice_mask_t'($urandom) | (slice_mask_t'(1) << $urandom_range(0, N - 1));
      end
      return slice_mask_t'(1) << $urandom_range(0, N - 1);
    endfunction

    function automatic ring_req_msg_t random_request(logic persistent);
      ring_req_msg_t msg;
      if (persistent) begin
        msg.kind = $urandom_range(0, 1) ? REQ_PACT : REQ_PDEACT;
        msg.dest = ($urandom_range(0, 3) == 0) ? random_dest() : '1;
      end else begin
        msg.kind = $urandom_range(0, 1) ? REQ_GETX : REQ_GETS;
        msg.dest = random_dest();
      end
      msg.line = new_line();
      msg.requester = slice_id_t'(s);
      msg.attempt = attempt_t'($urandom);
      msg.sector = 1'($urandom);
      return msg;
    endfunction

    function automatic slice_id_t random_rsp_dest();
      slice_id_t dest;
      do begin
        dest = slice_id_t'($urandom_range(0, N - 1));
      end while (!rsp_dests[dest]);
      return dest;
    endfunction

    // Take the first due entry of the wanted kind
    function automatic logic take_due(ref pending_t queue[$], input logic cancel,
                                      output pending_t entry);
      for (int index = 0; index < queue.size(); index++) begin
        if ((queue[index].due <= now) && (queue[index].cancel == cancel)) begin
          entry = queue[index];
          queue.delete(index);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic logic next_ready(ref int unsigned stall);
      if (stall > 0) begin
        stall--;
        return 1'b0;
      end
      if ($urandom_range(0, 999) < stall_per_mille) begin
        stall = $urandom_range(50, 300);
        return 1'b0;
      end
      return $urandom_range(0, 99) < ready_pct;
    endfunction

    // Model the snoop queue from the ring ports. A transient flit for this stop that leaves it
    // with its bit still set was refused, which is allowed only when the snoops taken in that
    // cycle used up the queue's room. A refused copy for this stop's home may have met a busy
    // home queue instead, so only other stops' copies are checked.
    int unsigned       snoop_count;
    logic        [1:0] arrived_snoop;
    logic        [1:0] arrived_home;
    line_t             arrived_line  [2];
    logic              arrived_ready;
    logic              arrived_pop;

    function automatic logic is_snoop_for_me(ring_req_t slot);
      return slot.valid && slot.msg.dest[s] && (slot.msg.requester != slice_id_t'(s))
             && (slot.msg.kind != REQ_PACT) && (slot.msg.kind != REQ_PDEACT);
    endfunction

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snoop_count   = 0;
        arrived_snoop = '0;
        arrived_ready = 1'b0;
        arrived_pop   = 1'b0;
      end else begin
        ring_req_t out_slot[2];
        logic [1:0] refused;
        int unsigned taken;
        int unsigned room;

        // Judge the flits that arrived in the previous cycle
        out_slot[0] = cw_req_out[s];
        out_slot[1] = ccw_req_out[s];
        refused = '0;
        taken = 0;
        for (int ring = 0; ring < 2; ring++) begin
          if (arrived_snoop[ring]) begin
            refused[ring] = out_slot[ring].valid && out_slot[ring].msg.dest[s]
                            && (out_slot[ring].msg.line == arrived_line[ring]);
            if (!refused[ring]) taken++;
          end
        end
        room = SnoopQueueEntries - snoop_count + (arrived_ready ? 1 : 0);
        for (int ring = 0; ring < 2; ring++) begin
          if (refused[ring] && !arrived_home[ring]) begin
            if (taken < room) begin
              fail($sformatf("slice %0d: snoop uid %0d refused with %0d of %0d queue places free",
                             s, uid_of(arrived_line[ring]), room - taken, room));
            end else begin
              snoop_full_refusals++;
            end
          end
        end
        if (taken == 2) snoop_pairs_taken++;
        snoop_count = snoop_count + taken - (arrived_pop ? 1 : 0);
        if (snoop_count > SnoopQueueEntries) begin
          fail($sformatf("slice %0d: snoop queue holds %0d", s, snoop_count));
        end

        // Note this cycle's arrivals
        arrived_snoop = {is_snoop_for_me(ccw_req_in[s]), is_snoop_for_me(cw_req_in[s])};
        arrived_home[0] = home_slice(cw_req_in[s].msg.line) == slice_id_t'(s);
        arrived_home[1] = home_slice(ccw_req_in[s].msg.line) == slice_id_t'(s);
        arrived_line[0] = cw_req_in[s].msg.line;
        arrived_line[1] = ccw_req_in[s].msg.line;
        arrived_ready = snp_ready;
        arrived_pop = snp_valid && snp_ready;
      end
    end

    // Check the local ports in reset, where memory ready may still be high
    always @(posedge clk) begin
      if (!rst_n && (treq_ready || preq_ready || crsv_ready || hrsv_ready || evq_rsv_ready)) begin
        fail($sformatf("slice %0d: a local port is ready in reset", s));
      end
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        treq_valid <= 1'b0;
        treq <= '0;
        preq_valid <= 1'b0;
        preq <= '0;
        snp_ready <= 1'b0;
        hreq_ready <= 1'b0;
        crsv_valid <= 1'b0;
        crsv_dest <= '0;
        crsv_agent <= AGENT_CACHE;
        crsv_cancel <= 1'b0;
        crsv_cancel_dest <= '0;
        crsv_cancel_agent <= AGENT_CACHE;
        cpush_valid <= 1'b0;
        cpush <= '0;
        evq_rsv_valid <= 1'b0;
        evq_cancel <= 1'b0;
        evq_push_valid <= 1'b0;
        evq_push <= '0;
        hrsv_valid <= 1'b0;
        hrsv_dest <= '0;
        hrsv_cancel <= 1'b0;
        hrsv_cancel_dest <= '0;
        hpush_valid <= 1'b0;
        hpush <= '0;
        crsp_ready <= 1'b0;
        hrsp_ready <= 1'b0;
        snoop_stall   = 0;
        deliver_stall = 0;
        reply_pending.delete();
        home_pending.delete();
        evict_pending.delete();
      end else begin
        pending_t entry;
        logic reply_free;

        // Deliveries seen at this edge
        if (snp_valid) got_request(s, 1'b0, snp);
        if (hreq_valid) got_request(s, 1'b1, hreq);
        if (pmsg_valid) got_persistent(s, pmsg);
        if (crsp_valid && crsp_ready) got_packet(s, AGENT_CACHE, crsp);
        if (hrsp_valid && hrsp_ready) got_packet(s, AGENT_HOME, hrsp);

        // Transfers the stop took at this edge
        if (treq_valid && treq_ready) sent_request(s, treq);
        if (preq_valid && preq_ready) begin
          sent_request(s, preq);
          if (starve_mode && (s == 0)) begin
            starve_issue = now;
            starve_line  = preq.line;
            starve_seen  = 2'b00;
            starve_count++;
          end
        end
        if (crsv_valid && crsv_ready) begin
          credit_taken(s, crsv_dest, crsv_agent);
          entry.dest = crsv_dest;
          entry.agent = crsv_agent;
          entry.due = now + $urandom_range(1, 5);
          entry.cancel = !starve_mode && ($urandom_range(0, 9) == 0);
          reply_pending.push_back(entry);
        end
        if (crsv_cancel) credit_cancelled(s, crsv_cancel_dest, crsv_cancel_agent);
        if (cpush_valid) begin
          sent_packet(s, QueueReply, cpush);
          if (starve_mode && (s == 0)) begin
            rsp_issue = now;
            rsp_line = cpush.hdr.line;
            rsp_waiting = 1'b1;
          end
        end
        if (hrsv_valid && hrsv_ready) begin
          credit_taken(s, hrsv_dest, AGENT_CACHE);
          entry.dest = hrsv_dest;
          entry.agent = AGENT_CACHE;
          entry.due = now + $urandom_range(1, 5);
          entry.cancel = ($urandom_range(0, 9) == 0);
          home_pending.push_back(entry);
        end
        if (hrsv_cancel) credit_cancelled(s, hrsv_cancel_dest, AGENT_CACHE);
        if (hpush_valid) sent_packet(s, QueueHome, hpush);
        if (evq_rsv_valid && evq_rsv_ready) begin
          entry.dest = '0;
          entry.agent = AGENT_HOME;
          entry.due = now + $urandom_range(1, 5);
          entry.cancel = ($urandom_range(0, 9) == 0);
          evict_pending.push_back(entry);
        end
        if (evq_push_valid) sent_packet(s, QueueEvict, evq_push);

        // Local ready must stay low without memory ready
        if (!mem_ready[s] && (treq_ready || preq_ready || crsv_ready || hrsv_ready
                              || evq_rsv_ready)) begin
          fail($sformatf("slice %0d: a local port is ready without memory ready", s));
        end
        if (!mem_ready[s] && ((cw_req_out[s].valid && (cw_req_out[s].msg.requester == s))
            || (ccw_req_out[s].valid && (ccw_req_out[s].msg.requester == s))
            || (cw_rsp_out[s].valid && (cw_rsp_out[s].hdr.src == s))
            || (ccw_rsp_out[s].valid && (ccw_rsp_out[s].hdr.src == s))
            || (cw_crd_out[s].valid && (cw_crd_out[s].src == s))
            || (ccw_crd_out[s].valid && (ccw_crd_out[s].src == s)))) begin
          fail($sformatf("slice %0d: injected a flit without memory ready", s));
        end

        // New requests
        if (!treq_valid || treq_ready) begin
          treq_valid <= traffic && treq_on[s] && ($urandom_range(0, 99) < treq_pct);
          treq <= random_request(1'b0);
        end
        if (!preq_valid || preq_ready) begin
          if (starve_mode && (s == 0)) begin
            preq_valid <= traffic && (starve_seen == 2'b11) && !(preq_valid && preq_ready);
            preq <= random_request(1'b1);
            preq.kind <= REQ_PACT;
            preq.dest <= '1;
          end else begin
            preq_valid <= traffic && preq_on[s] && ($urandom_range(0, 99) < preq_pct);
            preq <= random_request(1'b1);
          end
        end

        // Reservations, pushes and cancels
        reply_free = !rsp_waiting && (reply_pending.size() == 0) && !cpush_valid
                     && !(crsv_valid && crsv_ready);
        if (starve_mode && (s == 0)) begin
          crsv_valid <= traffic && reply_free;
          crsv_dest  <= slice_id_t'(1);
          crsv_agent <= AGENT_CACHE;
        end else begin
          crsv_valid <= traffic && rsp_on[s] && ($urandom_range(0, 99) < crsv_pct);
          crsv_dest  <= random_rsp_dest();
          crsv_agent <= starve_mode ? AGENT_CACHE : agent_e'($urandom_range(0, 1));
        end
        hrsv_valid <= traffic && rsp_on[s] && ($urandom_range(0, 99) < hrsv_pct);
        hrsv_dest <= random_rsp_dest();
        evq_rsv_valid <= traffic && rsp_on[s] && ($urandom_range(0, 99) < evq_pct);

        cpush_valid <= 1'b0;
        crsv_cancel <= 1'b0;
        hpush_valid <= 1'b0;
        hrsv_cancel <= 1'b0;
        evq_push_valid <= 1'b0;
        evq_cancel <= 1'b0;
        if (take_due(reply_pending, 1'b0, entry)) begin
          cpush_valid <= 1'b1;
          cpush <= new_packet(s, entry.dest, entry.agent);
        end
        if (take_due(reply_pending, 1'b1, entry)) begin
          crsv_cancel <= 1'b1;
          crsv_cancel_dest <= entry.dest;
          crsv_cancel_agent <= entry.agent;
        end
        if (take_due(home_pending, 1'b0, entry)) begin
          hpush_valid <= 1'b1;
          hpush <= new_packet(s, entry.dest, AGENT_CACHE);
        end
        if (take_due(home_pending, 1'b1, entry)) begin
          hrsv_cancel <= 1'b1;
          hrsv_cancel_dest <= entry.dest;
        end
        if (take_due(evict_pending, 1'b0, entry)) begin
          rsp_pkt_t pkt;
          pkt = new_packet(s, '0, AGENT_HOME);
          pkt.hdr.dest = home_slice(pkt.hdr.line);
          evq_push_valid <= 1'b1;
          evq_push <= pkt;
        end
        if (take_due(evict_pending, 1'b1, entry)) begin
          evq_cancel <= 1'b1;
        end

        // Consumers
        snp_ready  <= next_ready(snoop_stall);
        hreq_ready <= (snoop_stall > 0) ? 1'b0 : ($urandom_range(0, 99) < ready_pct);
        crsp_ready <= next_ready(deliver_stall);
        hrsp_ready <= (deliver_stall > 0) ? 1'b0 : ($urandom_range(0, 99) < ready_pct);
      end
    end

    // No local port accepts while the stop is in reset
    always @(posedge clk) begin
      if (!rst_n && (treq_ready || preq_ready || crsv_ready || hrsv_ready || evq_rsv_ready)) begin
        fail($sformatf("slice %0d: a local port is ready in reset", s));
      end
    end

    // Every credit is home and nothing is owed once the ring is idle
    always @(posedge clk) begin
      if (final_check) begin
        for (int unsigned index = 0; index < 2 * N; index++) begin
          if (u_stop.u_credits.credit_q[index] != CreditCntW'(CreditsPerSource)) begin
            fail($sformatf(
                 "slice %0d: credit counter %0d holds %0d at the end",
                 s,
                 index,
                 u_stop.u_credits.credit_q[index]
                 ));
          end
          if (u_stop.u_credits.owed_q[index] != '0) begin
            fail($sformatf(
                 "slice %0d: %0d credits still owed on counter %0d",
                 s,
                 u_stop.u_credits.owed_q[index],
                 index
                 ));
          end
        end
        if (reply_pending.size() + home_pending.size() + evict_pending.size() != 0) begin
          fail($sformatf("slice %0d: reservations left over", s));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Starvation measurement at slice 0
  // ---------------------------------------------------------------------------------------------

  int unsigned       starve_issue;
  line_t             starve_line;
  logic        [1:0] starve_seen;
  int unsigned       starve_max_wait;
  int unsigned       starve_count;
  int unsigned       rsp_issue;
  line_t             rsp_line;
  logic              rsp_waiting;
  int unsigned       rsp_max_wait;
  int unsigned       rsp_count;
  int unsigned       reservations;
  int unsigned       rsp_reservations;

  // Measured from acceptance to the flit on the output register, less the fixed queue latency
  always @(posedge clk) begin
    if (rst_n && starve_mode) begin
      if (g_slice[0].u_stop.u_req_class.u_req_cw.u_rsv.reserve
          || g_slice[0].u_stop.u_req_class.u_req_ccw.u_rsv.reserve) begin
        reservations++;
      end
      if (g_slice[0].u_stop.u_rsp_cw.u_rsv.reserve) begin
        rsp_reservations++;
      end
      if (cw_req_out[0].valid && (cw_req_out[0].msg.kind == REQ_PACT)
          && (cw_req_out[0].msg.line == starve_line) && !starve_seen[0]) begin
        starve_seen[0] = 1'b1;
        starve_max_wait = (now - starve_issue - 2 > starve_max_wait) ? now - starve_issue - 2
                                                                      : starve_max_wait;
      end
      if (ccw_req_out[0].valid && (ccw_req_out[0].msg.kind == REQ_PACT)
          && (ccw_req_out[0].msg.line == starve_line) && !starve_seen[1]) begin
        starve_seen[1] = 1'b1;
        starve_max_wait = (now - starve_issue - 2 > starve_max_wait) ? now - starve_issue - 2
                                                                      : starve_max_wait;
      end
      if (rsp_waiting && cw_rsp_out[0].valid && !cw_rsp_out[0].last
          && (cw_rsp_out[0].hdr.line == rsp_line)) begin
        rsp_waiting = 1'b0;
        rsp_count++;
        if (now - rsp_issue < ReplyQueueLatency) begin
          fail($sformatf("reply left %0d cycles after its push", now - rsp_issue));
        end else if (now - rsp_issue - ReplyQueueLatency > rsp_max_wait) begin
          rsp_max_wait = now - rsp_issue - ReplyQueueLatency;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    now <= now + 1;
    if (now > watchdog_cycles) begin
      fail($sformatf(
           "watchdog expired with %0d requests, %0d responses, %0d persistent copies pending",
           req_sb.size(),
           rsp_sb.size(),
           pers_pending()
           ));
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic logic drained();
    int unsigned reserved;
    reserved = 0;
    foreach (outstanding[index]) begin
      reserved += (outstanding[index] != 0);
    end
    return (req_sb.size() == 0) && (rsp_sb.size() == 0) && (pers_pending() == 0) && (reserved == 0);
  endfunction

  initial begin
    errors = 0;
    now = 0;
    next_uid = 1;
    req_sent = 0;
    req_delivered = 0;
    pers_sent = 0;
    pers_delivered = 0;
    rsp_sent = 0;
    rsp_delivered = 0;
    late_deliveries = 0;
    late_snoops = 0;
    snoop_pairs_taken = 0;
    snoop_full_refusals = 0;
    pairs_exhausted = 0;
    starve_max_wait = 0;
    starve_count = 0;
    rsp_max_wait = 0;
    rsp_count = 0;
    reservations = 0;
    rsp_reservations = 0;
    starve_seen = '1;
    rsp_waiting = 1'b0;
    traffic = 1'b0;
    final_check = 1'b0;
    foreach (outstanding[index]) outstanding[index] = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 3000;
    watchdog_cycles = traffic_cycles + 20000;
    treq_pct = 30;
    preq_pct = 2;
    crsv_pct = 25;
    hrsv_pct = 15;
    evq_pct = 10;
    ready_pct = 85;
    stall_per_mille = 0;
    treq_on = '1;
    preq_on = '1;
    rsp_on = '1;
    rsp_dests = '1;
    broadcast_only = 1'b0;
    starve_mode = 1'b0;
    mem_ready = '0;

    case (test_name)
      "random": begin
      end
      "full": begin
        ready_pct = 70;
        stall_per_mille = 15;
      end
      "starve": begin
        // Slices 5 to 7 stream broadcasts that fill the clockwise slot from slice 0 to slice 1
        starve_mode = 1'b1;
        treq_pct = 100;
        preq_pct = 0;
        crsv_pct = 100;
        hrsv_pct = 0;
        evq_pct = 0;
        ready_pct = 100;
        treq_on = 8'b1110_0000;
        preq_on = '0;
        rsp_on = 8'b1110_0000;
        rsp_dests = 8'b0000_1110;
        broadcast_only = 1'b1;
      end
      "snoops": begin
        // Broadcasts only, every queue ready, so that both rings often bring a snoop to one stop
        // in the same cycle
        treq_pct = 8;
        preq_pct = 0;
        ready_pct = 100;
        broadcast_only = 1'b1;
      end
      "memready": begin
      end
      "reset": begin
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
    $display("test %s: %0d slices, ring latency %0d, injection bound %0d", test_name, N,
             ring_latency(), WaitBound + (N - 1) + ring_latency());

    // Reset, then memory ready (only half the ring at first in the memready test)
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (test_name == "memready") begin
      mem_ready <= 8'b0000_1111;
      traffic   <= 1'b1;
      $display("cycle %0d: slices 4 to 7 held without memory ready", now);
      repeat (traffic_cycles / 2) @(posedge clk);
      mem_ready <= '1;
      $display("cycle %0d: memory ready everywhere", now);
      repeat (traffic_cycles / 2) @(posedge clk);
    end else if (test_name == "reset") begin
      mem_ready <= '1;
      traffic   <= 1'b1;
      $display("cycle %0d: traffic on", now);
      repeat (traffic_cycles / 2) @(posedge clk);

      // Reset every stop in mid-traffic and forget what was in flight
      rst_n <= 1'b0;
      @(posedge clk);
      $display("cycle %0d: reset in traffic, dropping %0d requests and %0d responses in flight",
               now, req_sb.size(), rsp_sb.size());
      req_sb.delete();
      rsp_sb.delete();
      foreach (pers_order[index]) pers_order[index].delete();
      foreach (rsp_order[index]) rsp_order[index].delete();
      foreach (outstanding[index]) outstanding[index] = 0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      $display("cycle %0d: reset released, traffic continues", now);
      repeat (traffic_cycles / 2) @(posedge clk);
    end else begin
      mem_ready <= '1;
      traffic   <= 1'b1;
      $display("cycle %0d: traffic on", now);
      repeat (traffic_cycles) @(posedge clk);
    end
    traffic <= 1'b0;
    $display("cycle %0d: traffic off, %0d requests, %0d persistent, %0d responses sent", now,
             req_sent, pers_sent, rsp_sent);

    // Drain and let every credit come home
    while (!drained()) @(posedge clk);
    repeat (300) @(posedge clk);
    final_check <= 1'b1;
    @(posedge clk);
    final_check <= 1'b0;
    @(posedge clk);
    $display("cycle %0d: drained, %0d requests, %0d persistent, %0d responses delivered", now,
             req_delivered, pers_delivered, rsp_delivered);
    $display("late deliveries (went round): %0d", late_deliveries);
    $display("times a source had all %0d credits toward one agent in use: %0d", CreditsPerSource,
             pairs_exhausted);

    // Per-test checks
    if ((req_sent == 0) || (rsp_sent == 0)) fail("no traffic was generated");
    if ((test_name != "starve") && (test_name != "snoops") && (pers_sent == 0)) begin
      fail("no persistent traffic was generated");
    end
    if ((test_name == "full") && (late_deliveries == 0)) fail("no flit went round");
    if ((test_name == "full") && (pairs_exhausted == 0)) fail("no source ran out of credits");
    if (test_name == "snoops") begin
      $display("snoop copies that went round at a stop other than the home: %0d", late_snoops);
      $display("snoops refused at a full queue: %0d, cycles with two snoops taken at one stop: %0d",
               snoop_full_refusals, snoop_pairs_taken);
      if (req_delivered < 1000) fail("too few requests delivered");
      if (snoop_pairs_taken == 0) fail("no stop took two snoops in one cycle");
    end
    if (test_name == "starve") begin
      $display("slice 0: %0d persistent messages, worst injection wait %0d cycles (bound %0d)",
               starve_count, starve_max_wait, WaitBound + (N - 1) + ring_latency());
      $display("slice 0: %0d request reservations, %0d response reservations", reservations,
               rsp_reservations);
      $display("slice 0: %0d responses, worst injection wait %0d cycles", rsp_count, rsp_max_wait);
      if (starve_count < 10) fail("too few persistent messages measured");
      if (rsp_count < 10) fail("too few responses measured");
      if (reservations == 0) fail("slice 0 never had to reserve a slot");
      if (starve_max_wait > WaitBound + (N - 1) + ring_latency()) fail("request wait over bound");
      if (rsp_max_wait > WaitBound + (N - 1) + ring_latency()) fail("response wait over bound");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end


endmodule
