// Home agent testbench

module bhr_home_tb;
  import bhr_pkg::*;
  import bhr_home_tb_pkg::*;

  localparam slice_id_t HomeSlice = slice_id_t'(2 % NumSlices);
  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned PoolLines = 12;
  localparam int unsigned PushTimeout = 3000;

  typedef struct {
    int unsigned count;
    bit          owner;
    bit          dirty;
  } hold_t;

  logic clk;
  logic rst_ni;
  logic mem_ready;
  longint unsigned cycle;

  // Unit ports
  logic          req_valid;
  logic          req_ready;
  ring_req_msg_t req;
  logic          rsp_valid;
  logic          rsp_ready;
  rsp_pkt_t      rsp;
  logic          rsv_valid;
  slice_id_t     rsv_dest;
  logic          rsv_ready;
  logic          rsv_cancel;
  slice_id_t     rsv_cancel_dest;
  logic          push_valid;
  rsp_pkt_t      push;
  ptable_entry_t [NumSlices-1:0] pt_entries;
  logic          pt_act_valid;
  slice_id_t     pt_act_slice;
  logic          pt_deact_valid;
  slice_id_t     pt_deact_slice;
  err_event_t    rd_err;
  err_event_t    wr_err;

  logic                axi_awvalid;
  logic                axi_awready;
  logic [AxiIdW-1:0]   axi_awid;
  addr_t               axi_awaddr;
  logic [7:0]          axi_awlen;
  logic [2:0]          axi_awsize;
  logic [1:0]          axi_awburst;
  axi_user_t           axi_awuser;
  logic                axi_wvalid;
  logic                axi_wready;
  logic [AxiDataW-1:0] axi_wdata;
  logic [AxiStrbW-1:0] axi_wstrb;
  logic                axi_wlast;
  logic                axi_bvalid;
  logic                axi_bready;
  logic [AxiIdW-1:0]   axi_bid;
  axi_resp_e           axi_bresp;
  logic                axi_arvalid;
  logic                axi_arready;
  logic [AxiIdW-1:0]   axi_arid;
  addr_t               axi_araddr;
  logic [7:0]          axi_arlen;
  logic [2:0]          axi_arsize;
  logic [1:0]          axi_arburst;
  logic                axi_rvalid;
  logic                axi_rready;
  logic [AxiIdW-1:0]   axi_rid;
  logic [AxiDataW-1:0] axi_rdata;
  axi_resp_e           axi_rresp;
  logic                axi_rlast;
  axi_user_t           axi_ruser;

  bhr_home_agent u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_ni),
    .slice_id_i       (HomeSlice),
    .mem_ready_i      (mem_ready),
    .req_valid_i      (req_valid),
    .req_ready_o      (req_ready),
    .req_i            (req),
    .rsp_valid_i      (rsp_valid),
    .rsp_ready_o      (rsp_ready),
    .rsp_i            (rsp),
    .rsv_valid_o      (rsv_valid),
    .rsv_dest_o       (rsv_dest),
    .rsv_ready_i      (rsv_ready),
    .rsv_cancel_o     (rsv_cancel),
    .rsv_cancel_dest_o(rsv_cancel_dest),
    .push_valid_o     (push_valid),
    .push_o           (push),
    .pt_entries_i     (pt_entries),
    .pt_act_valid_i   (pt_act_valid),
    .pt_act_slice_i   (pt_act_slice),
    .pt_deact_valid_i (pt_deact_valid),
    .pt_deact_slice_i (pt_deact_slice),
    .axi_awvalid_o    (axi_awvalid),
    .axi_awready_i    (axi_awready),
    .axi_awid_o       (axi_awid),
    .axi_awaddr_o     (axi_awaddr),
    .axi_awlen_o      (axi_awlen),
    .axi_awsize_o     (axi_awsize),
    .axi_awburst_o    (axi_awburst),
    .axi_awuser_o     (axi_awuser),
    .axi_wvalid_o     (axi_wvalid),
    .axi_wready_i     (axi_wready),
    .axi_wdata_o      (axi_wdata),
    .axi_wstrb_o      (axi_wstrb),
    .axi_wlast_o      (axi_wlast),
    .axi_bvalid_i     (axi_bvalid),
    .axi_bready_o     (axi_bready),
    .axi_bid_i        (axi_bid),
    .axi_bresp_i      (axi_bresp),
    .axi_arvalid_o    (axi_arvalid),
    .axi_arready_i    (axi_arready),
    .axi_arid_o       (axi_arid),
    .axi_araddr_o     (axi_araddr),
    .axi_arlen_o      (axi_arlen),
    .axi_arsize_o     (axi_arsize),
    .axi_arburst_o    (axi_arburst),
    .axi_rvalid_i     (axi_rvalid),
    .axi_rready_o     (axi_rready),
    .axi_rid_i        (axi_rid),
    .axi_rdata_i      (axi_rdata),
    .axi_rresp_i      (axi_rresp),
    .axi_rlast_i      (axi_rlast),
    .axi_ruser_i      (axi_ruser),
    .rd_err_o         (rd_err),
    .wr_err_o         (wr_err)
  );

  bhr_home_tb_mem u_mem (
    .clk_i    (clk),
    .rst_ni   (rst_ni),
    .awvalid_i(axi_awvalid),
    .awready_o(axi_awready),
    .awid_i   (axi_awid),
    .awaddr_i (axi_awaddr),
    .awlen_i  (axi_awlen),
    .awsize_i (axi_awsize),
    .awburst_i(axi_awburst),
    .awuser_i (axi_awuser),
    .wvalid_i (axi_wvalid),
    .wready_o (axi_wready),
    .wdata_i  (axi_wdata),
    .wstrb_i  (axi_wstrb),
    .wlast_i  (axi_wlast),
    .bvalid_o (axi_bvalid),
    .bready_i (axi_bready),
    .bid_o    (axi_bid),
    .bresp_o  (axi_bresp),
    .arvalid_i(axi_arvalid),
    .arready_o(axi_arready),
    .arid_i   (axi_arid),
    .araddr_i (axi_araddr),
    .arlen_i  (axi_arlen),
    .arsize_i (axi_arsize),
    .arburst_i(axi_arburst),
    .rvalid_o (axi_rvalid),
    .rready_i (axi_rready),
    .rid_o    (axi_rid),
    .rdata_o  (axi_rdata),
    .rresp_o  (axi_rresp),
    .rlast_o  (axi_rlast),
    .ruser_o  (axi_ruser)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  //----------------------------------------------------------------------------------------------
  // Scoreboard state

  int unsigned errors = 0;
  bit trace = 1'b0;
  string test_name;
  line_t lines[$];

  hold_t held[longint unsigned];
  line_data_t golden[line_t];
  int unsigned memwaits[longint unsigned];
  bit persistent_dest[longint unsigned];
  rsp_pkt_t push_log[$];
  err_event_t rd_err_log[$];
  err_event_t wr_err_log[$];
  int unsigned error_toks = 0;
  int unsigned forwards = 0;
  int unsigned memory_toks = 0;
  int unsigned memdones = 0;
  int unsigned max_reads_open = 0;
  int unsigned max_writes_open = 0;

  // Response credits toward each cache
  int credits_free_q[NumSlices];
  int reserved[NumSlices];
  bit rsv_blocked_q[NumSlices];
  int unsigned rsv_open_percent = 100;
  logic rsv_open_q;
  longint unsigned credit_due[$];
  slice_id_t credit_dest[$];
  int unsigned credit_delay_min[NumSlices];
  int unsigned credit_delay_max[NumSlices];

  // Slots of the ring stop's home reply queue, held from reservation until injection
  int unsigned reply_slots = 4;
  int unsigned slots_used_q;
  longint unsigned slot_due[$];

  assign rsv_ready = rsv_open_q && (credits_free_q[rsv_dest] > 0) && !rsv_blocked_q[rsv_dest]
                     && (slots_used_q < reply_slots);

  // Driver queues
  ring_req_msg_t req_queue[$];
  rsp_pkt_t rsp_queue[$];
  int unsigned reqs_accepted = 0;
  int unsigned rsps_accepted = 0;

  function automatic longint unsigned key(slice_id_t slice, line_t line);
    return {slice, line};
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic hold_t get_held(slice_id_t slice, line_t line);
    hold_t none;
    none = '{count: 0, owner: 1'b0, dirty: 1'b0};
    if (held.exists(key(slice, line))) begin
      return held[key(slice, line)];
    end
    return none;
  endfunction

  function automatic line_data_t get_golden(line_t line);
    if (golden.exists(line)) begin
      return golden[line];
    end
    return initial_data(line);
  endfunction

  function automatic int unsigned memory_count(line_t line);
    axi_user_t meta;
    meta = u_mem.get_meta(line);
    return int'(meta.count);
  endfunction

  //----------------------------------------------------------------------------------------------
  // Drivers: every input of the unit changes just after a clock edge

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid  <= 1'b0;
      req        <= '0;
      rsp_valid  <= 1'b0;
      rsp        <= '0;
      rsv_open_q <= 1'b1;
    end else begin
      if (req_valid && req_ready) begin
        void'(req_queue.pop_front());
        reqs_accepted++;
      end
      if (rsp_valid && rsp_ready) begin
        void'(rsp_queue.pop_front());
        rsps_accepted++;
      end
      req_valid  <= (req_queue.size() > 0);
      req        <= (req_queue.size() > 0) ? req_queue[0] : '0;
      rsp_valid  <= (rsp_queue.size() > 0);
      rsp        <= (rsp_queue.size() > 0) ? rsp_queue[0] : '0;
      rsv_open_q <= ($urandom_range(99) < rsv_open_percent);
    end
  end

  //----------------------------------------------------------------------------------------------
  // Monitor: credits, pushes, errors and token conservation

  always @(posedge clk) begin
    int credits_next[NumSlices];
    int unsigned slots_next;
    cycle++;
    credits_next = credits_free_q;
    slots_next = slots_used_q;
    if (!rst_ni) begin
      for (int s = 0; s < NumSlices; s++) begin
        credits_next[s] = CreditsPerSource;
      end
      slots_next = 0;
      slot_due.delete();
      order_clear();
    end else begin
      // Nothing moves before memory is ready
      if (!mem_ready && (req_ready || rsp_ready || rsv_valid || push_valid || axi_arvalid
                         || axi_awvalid || axi_wvalid || axi_rready || axi_bready)) begin
        fail("unit active before memory ready");
      end

      // Reservations, pushes and cancels
      if (trace) begin
        if (rsv_valid && rsv_ready) $display("[%0d] reserve toward %0d", cycle, rsv_dest);
        if (rsv_cancel) $display("[%0d] cancel toward %0d", cycle, rsv_cancel_dest);
        if (push_valid) begin
          $display("[%0d] push %s to %0d line %h count %0d memory %0d", cycle,
                   push.hdr.kind.name(), push.hdr.dest, push.hdr.line, push.hdr.count,
                   push.hdr.memory);
        end
        if (req_valid && req_ready) begin
          $display("[%0d] accept %s from %0d line %h", cycle, req.kind.name(), req.requester,
                   req.line);
        end
        if (axi_arvalid && axi_arready) begin
          $display("[%0d] read %0d line %h", cycle, axi_arid, addr_line(axi_araddr));
        end
        if (axi_rvalid && axi_rready && axi_rlast) begin
          $display("[%0d] read %0d returns count %0d resp %0d", cycle, axi_rid, axi_ruser.count,
                   axi_rresp);
        end
        if (pt_act_valid) begin
          $display("[%0d] activate %0d line %h", cycle, pt_act_slice,
                   pt_entries[pt_act_slice].line);
        end
        if (pt_deact_valid) $display("[%0d] deactivate %0d", cycle, pt_deact_slice);
      end
      if (rsv_valid && rsv_ready) begin
        credits_next[rsv_dest]--;
        reserved[rsv_dest]++;
        slots_next++;
      end
      if (rsv_cancel) begin
        if (reserved[rsv_cancel_dest] == 0) begin
          fail($sformatf("cancel toward %0d without a reservation", rsv_cancel_dest));
        end else begin
          reserved[rsv_cancel_dest]--;
          credits_next[rsv_cancel_dest]++;
          slots_next--;
        end
      end
      if (push_valid) begin
        observe_push(push);
        slot_due.push_back(cycle + longint'($urandom_range(8, 1)));
      end
      order_step();
      while ((slot_due.size() > 0) && (slot_due[0] <= cycle)) begin
        slots_next--;
        void'(slot_due.pop_front());
      end
      for (int i = credit_due.size() - 1; i >= 0; i--) begin
        if (credit_due[i] <= cycle) begin
          credits_next[credit_dest[i]]++;
          credit_due.delete(i);
          credit_dest.delete(i);
        end
      end

      // Error log
      if (rd_err.valid) begin
        if (rd_err.kind != ERR_AXI_READ) begin
          fail($sformatf("read error logged with kind %0d", rd_err.kind));
        end
        rd_err_log.push_back(rd_err);
      end
      if (wr_err.valid) begin
        if (wr_err.kind != ERR_AXI_WRITE) begin
          fail($sformatf("write error logged with kind %0d", wr_err.kind));
        end
        wr_err_log.push_back(wr_err);
      end

      // Tokens are never created: caches plus memory hold at most T, with one owner
      foreach (lines[i]) begin
        int unsigned total;
        int unsigned owners;
        axi_user_t meta;
        meta = u_mem.get_meta(lines[i]);
        total = int'(meta.count);
        owners = int'(meta.owner);
        for (int s = 0; s < NumSlices; s++) begin
          hold_t hold;
          hold = get_held(slice_id_t'(s), lines[i]);
          total += hold.count;
          owners += int'(hold.owner);
        end
        if ((total > Tokens) || (owners > 1)) begin
          fail($sformatf("line %h has %0d tokens and %0d owners", lines[i], total, owners));
        end
      end

      if (u_mem.reads.size() > max_reads_open) begin
        max_reads_open = u_mem.reads.size();
      end
      if (u_mem.writes.size() + u_mem.responses.size() > max_writes_open) begin
        max_writes_open = u_mem.writes.size() + u_mem.responses.size();
      end
    end
    credits_free_q <= credits_next;
    slots_used_q <= slots_next;
  end

  // Check one pushed packet and hand its tokens to the cache model
  function automatic void observe_push(rsp_pkt_t packet);
    rsp_hdr_t header;
    longint unsigned dest_key;
    header = packet.hdr;
    dest_key = key(header.dest, header.line);
    push_log.push_back(packet);

    if (reserved[header.dest] == 0) begin
      fail($sformatf("push toward %0d without a reservation", header.dest));
    end else begin
      reserved[header.dest]--;
      credit_due.push_back(cycle + longint'($urandom_range(credit_delay_max[header.dest],
                                                             credit_delay_min[header.dest])));
      credit_dest.push_back(header.dest);
    end
    if ((header.agent != AGENT_CACHE) || (header.src != HomeSlice)) begin
      fail($sformatf("push to agent %0d from %0d", header.agent, header.src));
    end
    if (header.count > token_cnt_t'(Tokens)) begin
      fail($sformatf("push carries %0d tokens", header.count));
    end
    if (home_slice(header.line) != HomeSlice) begin
      fail($sformatf("push for line %h homed elsewhere", header.line));
    end

    // Memory replies follow a MEMWAIT, unless they serve a persistent request
    if ((header.kind == RSP_MEMWAIT) && !header.memory) begin
      fail("MEMWAIT not marked as memory's");
    end
    if (header.kind == RSP_MEMWAIT) begin
      // A MEMWAIT precedes its read, so it can carry neither tokens nor the read's error
      if ((header.count != 0) || header.owner || header.dirty || header.has_data
          || header.error) begin
        fail($sformatf("MEMWAIT to %0d carries count %0d owner %0d data %0d error %0d",
                       header.dest, header.count, header.owner, header.has_data, header.error));
      end
      memwaits[dest_key] = memwaits.exists(dest_key) ? memwaits[dest_key] + 1 : 1;
      return;
    end
    if (header.memory) begin
      if (memwaits.exists(dest_key) && (memwaits[dest_key] > 0)) begin
        memwaits[dest_key]--;
      end else if (!persistent_dest.exists(dest_key)) begin
        fail($sformatf("memory reply to %0d for line %h without MEMWAIT", header.dest,
                       header.line));
      end
    end else if (header.kind != RSP_TOK) begin
      fail("MEMDONE not marked as memory's");
    end

    if (header.kind == RSP_MEMDONE) begin
      memdones++;
      if ((header.count != 0) || header.owner || header.has_data) begin
        fail("MEMDONE carries tokens");
      end
      return;
    end

    // Token messages
    if (header.error) begin
      error_toks++;
      if (active[header.dest] && (active_line[header.dest] == header.line)) begin
        persistent_error[header.dest] = 1'b1;
      end
      if (!header.memory || (header.count != 0) || header.owner || header.has_data) begin
        fail("error TOK not memory's or not empty");
      end
      return;
    end
    if (header.memory) begin
      memory_toks++;
      if (header.count == 0) begin
        fail("memory TOK with no tokens");
      end
      if (header.dirty || (header.has_data != header.owner)) begin
        fail($sformatf("memory TOK dirty %0d data %0d owner %0d", header.dirty,
                       header.has_data, header.owner));
      end
    end else begin
      forwards++;
      if (!persistent_dest.exists(dest_key)) begin
        fail($sformatf("forward to %0d for line %h, not a persistent requester", header.dest,
                       header.line));
      end
    end
    if (header.owner && !header.has_data) begin
      fail("owner token without data");
    end
    if (header.owner && (packet.data != get_golden(header.line))) begin
      fail($sformatf("stale data for line %h to %0d", header.line, header.dest));
    end
    begin
      hold_t hold;
      hold = get_held(header.dest, header.line);
      if (header.owner && hold.owner) begin
        fail("second owner token delivered");
      end
      hold.count += int'(header.count);
      hold.owner |= header.owner;
      hold.dirty |= header.owner && header.dirty;
      held[dest_key] = hold;
    end
  endfunction

  //----------------------------------------------------------------------------------------------
  // Response order toward each cache

  // Responses toward one cache are reserved in the order they became ready. A MEMWAIT is ready
  // when its request is looked up, three cycles after it was accepted, and a reply at the later
  // of its last R beat and its MEMWAIT's reservation. The ready key is that cycle times four
  // plus a rank within the cycle: a reply whose data arrived (0), a reply whose MEMWAIT was
  // reserved (1), a new take's MEMWAIT (2). MEMWAITs are pushed in the order of their
  // reservations and so are replies, but a MEMWAIT can be pushed ahead of a reply reserved
  // before it.
  //
  // A push is matched to its reservation when that is the only one open toward the cache.
  // Otherwise, and while the cache may be a persistent winner, whose forward reservation the
  // ports do not mark, the reservation is only known to lie between the ready and push cycles
  // until nothing is reserved toward that cache.
  localparam int unsigned LookupCycles = 3;
  localparam int unsigned EntryHold = 32;
  localparam int unsigned OrderKept = 32;
  localparam int unsigned OrderMessages = 10;
  localparam int unsigned PassedKept = 1024;

  typedef struct {
    slice_id_t       requester;
    line_t           line;
    longint unsigned at;
    longint unsigned passed_at;
  } accepted_t;

  typedef struct {
    line_t             line;
    logic [AxiIdW-1:0] id;
    longint unsigned   issued;
    longint unsigned   data;
    bit                returned;
    bit                error;
    token_cnt_t        count;
    bit                ambiguous;
  } take_t;

  typedef struct {
    longint unsigned accepted;
    longint unsigned fire_lo;
    longint unsigned fire_hi;
  } memwait_t;

  typedef struct {
    longint unsigned at;
    bit              sure;
  } reservation_t;

  // A served response, its reservation cycle and ready key each known within bounds
  typedef struct {
    string           what;
    line_t           line;
    longint unsigned rsv_lo;
    longint unsigned rsv_hi;
    longint unsigned key_lo;
    longint unsigned key_hi;
  } served_t;

  accepted_t order_accepted[$];
  accepted_t order_passed[$];
  take_t order_takes[$];
  memwait_t order_memwaits[longint unsigned];
  reservation_t order_rsv[NumSlices][$];
  served_t order_served[NumSlices][$];
  int order_open[NumSlices];
  bit order_dirty[NumSlices];
  bit order_entry[NumSlices];
  longint unsigned order_entry_at[NumSlices];
  bit order_memwait_seen[NumSlices];
  bit order_reply_seen[NumSlices];
  longint unsigned order_memwait_last[NumSlices];
  longint unsigned order_reply_last[NumSlices];
  int unsigned order_exact[NumSlices];
  int unsigned order_window[NumSlices];
  int unsigned order_unchecked[NumSlices];
  longint unsigned order_data_at[line_t];
  int unsigned order_late_fires = 0;
  int unsigned order_overtakes = 0;
  int unsigned order_failures = 0;

  function automatic void order_fail(string text);
    order_failures++;
    if (order_failures <= OrderMessages) begin
      fail(text);
    end else begin
      errors++;
    end
  endfunction

  function automatic string key_text(longint unsigned key);
    return $sformatf("%0d.%0d", key >> 2, key & 3);
  endfunction

  function automatic bit forward_possible(slice_id_t dest);
    return order_entry[dest] && (cycle <= order_entry_at[dest] + EntryHold);
  endfunction

  function automatic void order_clear();
    order_accepted.delete();
    order_passed.delete();
    order_takes.delete();
    order_memwaits.delete();
    for (int s = 0; s < NumSlices; s++) begin
      order_rsv[s].delete();
      order_served[s].delete();
      order_open[s] = 0;
      order_dirty[s] = 1'b0;
      order_entry[s] = 1'b0;
      order_memwait_seen[s] = 1'b0;
      order_reply_seen[s] = 1'b0;
    end
  endfunction

  // A reply is ready at the later of its data and its MEMWAIT's reservation
  function automatic longint unsigned reply_key(longint unsigned data, longint unsigned fire,
                                                bit upper);
    if ((fire > data) || ((fire == data) && upper)) begin
      return fire * 4 + 1;
    end
    return data * 4;
  endfunction

  // Check a pushed response against the ready order of reservations and pushes
  function automatic void order_check(slice_id_t dest, served_t response, bit memwait);
    if (response.rsv_lo == response.rsv_hi) begin
      order_exact[dest]++;
    end else begin
      order_window[dest]++;
    end
    if (response.rsv_hi <= (response.key_lo >> 2)) begin
      order_fail($sformatf("%s to %0d for line %h reserved at %0d, before it was ready at %s",
                           response.what, dest, response.line, response.rsv_hi,
                           key_text(response.key_lo)));
    end

    // Pushes of one kind
    if (memwait) begin
      if (order_memwait_seen[dest] && (response.key_hi < order_memwait_last[dest])) begin
        order_fail($sformatf("MEMWAIT to %0d for line %h ready at %s pushed after a MEMWAIT ready at %s",
                             dest, response.line, key_text(response.key_hi),
                             key_text(order_memwait_last[dest])));
      end
      if (!order_memwait_seen[dest] || (response.key_lo > order_memwait_last[dest])) begin
        order_memwait_last[dest] = response.key_lo;
      end
      order_memwait_seen[dest] = 1'b1;
    end else begin
      if (order_reply_seen[dest] && (response.key_hi < order_reply_last[dest])) begin
        order_fail($sformatf("%s to %0d for line %h ready at %s pushed after a reply ready at %s",
                             response.what, dest, response.line, key_text(response.key_hi),
                             key_text(order_reply_last[dest])));
      end
      if (!order_reply_seen[dest] || (response.key_lo > order_reply_last[dest])) begin
        order_reply_last[dest] = response.key_lo;
      end
      order_reply_seen[dest] = 1'b1;
    end

    // Reservations of every kind
    foreach (order_served[dest][i]) begin
      served_t other;
      other = order_served[dest][i];
      if ((other.rsv_hi < response.rsv_lo) && (other.key_lo > response.key_hi)) begin
        order_fail($sformatf("%s to %0d for line %h ready at %s reserved at %0d, after %s for line %h ready at %s",
                             response.what, dest, response.line, key_text(response.key_hi),
                             response.rsv_lo, other.what, other.line, key_text(other.key_lo)));
      end
      if ((response.rsv_hi < other.rsv_lo) && (response.key_lo > other.key_hi)) begin
        order_fail($sformatf("%s to %0d for line %h ready at %s reserved at %0d, after %s for line %h ready at %s",
                             other.what, dest, other.line, key_text(other.key_hi), other.rsv_lo,
                             response.what, response.line, key_text(response.key_lo)));
      end
      if (!memwait && (other.what == "RSP_MEMWAIT") && (response.rsv_hi < other.rsv_lo)) begin
        order_overtakes++;
      end
    end
    order_served[dest].push_back(response);
    if (order_served[dest].size() > OrderKept) begin
      void'(order_served[dest].pop_front());
    end
  endfunction

  // Find the reservation and the ready key of a pushed response
  function automatic void order_push(rsp_hdr_t header);
    slice_id_t dest;
    served_t response;
    dest = header.dest;
    order_open[dest]--;

    // Forwards are served on their own credit
    if (!header.memory) begin
      order_dirty[dest] = 1'b1;
      order_rsv[dest].delete();
      return;
    end

    // The only reservation open is this response's
    response.what = header.kind.name();
    response.line = header.line;
    response.rsv_lo = 0;
    response.rsv_hi = cycle - 1;
    if (!order_dirty[dest] && (order_rsv[dest].size() == 1) && order_rsv[dest][0].sure) begin
      response.rsv_lo = order_rsv[dest][0].at;
      response.rsv_hi = order_rsv[dest][0].at;
      order_rsv[dest].delete();
    end else begin
      if (!order_dirty[dest] && (order_rsv[dest].size() > 0) && order_rsv[dest][0].sure) begin
        response.rsv_lo = order_rsv[dest][0].at;
      end
      order_dirty[dest] = 1'b1;
      order_rsv[dest].delete();
    end

    // A MEMWAIT is ready when its request is looked up
    if (header.kind == RSP_MEMWAIT) begin
      memwait_t memwait;
      int first;
      int last;
      first = -1;
      last = -1;
      foreach (order_accepted[i]) begin
        if ((order_accepted[i].requester == dest) && (order_accepted[i].line == header.line)) begin
          if (first < 0) begin
            first = i;
          end
          last = i;
        end
      end
      if (first < 0) begin
        foreach (order_passed[i]) begin
          if ((order_passed[i].requester == dest) && (order_passed[i].line == header.line)) begin
            order_fail($sformatf("MEMWAIT to %0d for line %h accepted at %0d pushed after the MEMWAIT of a request accepted at %0d",
                                 dest, header.line, order_passed[i].at, order_passed[i].passed_at));
            order_passed.delete(i);
            return;
          end
        end
        order_fail($sformatf("MEMWAIT to %0d for line %h follows no accepted request", dest,
                             header.line));
        return;
      end

      // A line has one take open, so the other requests of the line were dropped. The cache's
      // earlier requests without a MEMWAIT were dropped too, or their MEMWAIT was passed.
      response.key_lo = (order_accepted[first].at + LookupCycles) * 4 + 2;
      response.key_hi = (order_accepted[last].at + LookupCycles) * 4 + 2;
      if (response.rsv_lo <= (response.key_lo >> 2)) begin
        response.rsv_lo = (response.key_lo >> 2) + 1;
      end
      memwait.accepted = order_accepted[first].at;
      memwait.fire_lo = response.rsv_lo;
      memwait.fire_hi = response.rsv_hi;
      for (int i = last; i >= 0; i--) begin
        if ((order_accepted[i].requester == dest)
            && ((order_accepted[i].line == header.line) || (i < first))) begin
          if (order_accepted[i].line != header.line) begin
            order_accepted[i].passed_at = memwait.accepted;
            order_passed.push_back(order_accepted[i]);
          end
          order_accepted.delete(i);
        end
      end
      while (order_passed.size() > PassedKept) begin
        void'(order_passed.pop_front());
      end
      order_memwaits[key(dest, header.line)] = memwait;
      order_check(dest, response, 1'b1);
      return;
    end

    // A reply answers a returned read of its line with the same outcome
    begin
      memwait_t memwait;
      bit transient;
      int found;
      bit ambiguous;
      longint unsigned data;
      transient = order_memwaits.exists(key(dest, header.line));
      if (transient) begin
        memwait = order_memwaits[key(dest, header.line)];
        order_memwaits.delete(key(dest, header.line));
      end
      found = -1;
      ambiguous = 1'b0;
      foreach (order_takes[i]) begin
        if (order_takes[i].line == header.line) begin
          bit later;
          bit fits;
          later = !transient || (order_takes[i].issued > memwait.accepted);
          fits = later && order_takes[i].returned && (order_takes[i].error == header.error)
                 && (header.error || (order_takes[i].count == header.count));
          if (fits && (found < 0)) begin
            found = i;
          end else if (fits || (transient && later)) begin
            order_takes[i].ambiguous = 1'b1;
            ambiguous = 1'b1;
          end
        end
      end
      if (found < 0) begin
        order_fail($sformatf("%s to %0d for line %h count %0d error %0d matches no returned read",
                             header.kind.name(), dest, header.line, header.count, header.error));
        return;
      end
      ambiguous |= order_takes[found].ambiguous;
      data = order_takes[found].data;
      order_data_at[header.line] = data;
      order_takes.delete(found);

      // Two reads of one line that may both answer this cache cannot be told apart
      if (ambiguous) begin
        order_unchecked[dest]++;
        return;
      end
      if (transient) begin
        response.key_lo = reply_key(data, memwait.fire_lo, 1'b0);
        response.key_hi = reply_key(data, memwait.fire_hi, 1'b1);
        if (memwait.fire_lo > data) begin
          order_late_fires++;
        end
      end else begin
        response.key_lo = data * 4;
        response.key_hi = data * 4;
      end
      if (response.rsv_lo <= (response.key_lo >> 2)) begin
        response.rsv_lo = (response.key_lo >> 2) + 1;
      end
      order_check(dest, response, 1'b0);
    end
  endfunction

  // Follow the handshakes of one cycle
  function automatic void order_step();
    for (int s = 0; s < NumSlices; s++) begin
      if (pt_entries[s].valid) begin
        order_entry[s] = 1'b1;
        order_entry_at[s] = cycle;
      end
    end
    if (push_valid) begin
      order_push(push.hdr);
    end
    if (rsv_valid && rsv_ready) begin
      order_rsv[rsv_dest].push_back('{at: cycle, sure: !forward_possible(rsv_dest)});
      order_open[rsv_dest]++;
    end
    if (rsv_cancel) begin
      order_open[rsv_cancel_dest]--;
      order_dirty[rsv_cancel_dest] = 1'b1;
      order_rsv[rsv_cancel_dest].delete();
    end
    if (req_valid && req_ready) begin
      order_accepted.push_back('{requester: req.requester, line: req.line, at: cycle,
                                 passed_at: 0});
    end
    if (axi_arvalid && axi_arready) begin
      take_t take;
      take = '{line: addr_line(axi_araddr), id: axi_arid, issued: cycle, data: 0, returned: 1'b0,
               error: 1'b0, count: '0, ambiguous: 1'b0};
      order_takes.push_back(take);
    end
    if (axi_rvalid && axi_rready && axi_rlast) begin
      foreach (order_takes[i]) begin
        if ((order_takes[i].id == axi_rid) && !order_takes[i].returned) begin
          order_takes[i].returned = 1'b1;
          order_takes[i].data = cycle;
          order_takes[i].error = (axi_rresp != AXI_RESP_OKAY);
          order_takes[i].count = (axi_rresp == AXI_RESP_OKAY) ? axi_ruser.count : '0;
          break;
        end
      end
    end

    // Match reservations again once nothing is reserved and no forward can be
    for (int s = 0; s < NumSlices; s++) begin
      if (order_dirty[s] && (order_open[s] == 0) && !forward_possible(slice_id_t'(s))) begin
        order_dirty[s] = 1'b0;
        order_rsv[s].delete();
      end
    end
  endfunction

  // Every read that found tokens or failed must have been answered
  function automatic void order_final();
    int unsigned exact;
    int unsigned window;
    int unsigned unchecked;
    foreach (order_takes[i]) begin
      if (order_takes[i].returned && (order_takes[i].error || (order_takes[i].count != 0))) begin
        fail($sformatf("read of line %h returned %0d tokens, error %0d, and was never answered",
                       order_takes[i].line, order_takes[i].count, order_takes[i].error));
      end
    end
    exact = 0;
    window = 0;
    unchecked = 0;
    for (int s = 0; s < NumSlices; s++) begin
      exact += order_exact[s];
      window += order_window[s];
      unchecked += order_unchecked[s];
    end
    $display("response order: %0d responses matched to their reservation, %0d to a window of cycles, %0d unchecked, %0d replies ready at their MEMWAIT's reservation, %0d MEMWAITs pushed ahead of a reply reserved before them",
             exact, window, unchecked, order_late_fires, order_overtakes);
  endfunction

  //----------------------------------------------------------------------------------------------
  // Stimulus helpers

  task automatic tick(int unsigned count = 1);
    repeat (count) @(posedge clk);
  endtask

  task automatic send_req(ring_req_kind_e kind, line_t line, slice_id_t requester,
                          logic sector = 1'b0);
    ring_req_msg_t message;
    message = '0;
    message.kind = kind;
    message.dest = slice_mask_t'(1) << HomeSlice;
    message.line = line;
    message.requester = requester;
    message.sector = sector;
    req_queue.push_back(message);
  endtask

  // Return tokens from a cache; the owner brings data when dirty or when asked
  task automatic return_tokens(slice_id_t slice, line_t line, int unsigned count, bit owner,
                               bit with_data = 1'b0);
    hold_t hold;
    rsp_pkt_t packet;
    hold = get_held(slice, line);
    if ((count > hold.count) || (owner && !hold.owner) || (owner && (count == 0))) begin
      fail($sformatf("test returns %0d tokens of %0d at slice %0d", count, hold.count, slice));
      return;
    end
    packet = '0;
    packet.hdr.kind = RSP_TOK;
    packet.hdr.dest = HomeSlice;
    packet.hdr.agent = AGENT_HOME;
    packet.hdr.src = slice;
    packet.hdr.line = line;
    packet.hdr.count = token_cnt_t'(count);
    packet.hdr.owner = owner;
    packet.hdr.dirty = owner && hold.dirty;
    packet.hdr.has_data = owner && (hold.dirty || with_data);
    if (packet.hdr.has_data) begin
      packet.data = get_golden(line);
    end
    hold.count -= count;
    if (owner) begin
      hold.owner = 1'b0;
      hold.dirty = 1'b0;
    end
    held[key(slice, line)] = hold;
    rsp_queue.push_back(packet);
  endtask

  task automatic return_all(slice_id_t slice, line_t line, bit with_data = 1'b0);
    hold_t hold;
    hold = get_held(slice, line);
    if (hold.count > 0) begin
      return_tokens(slice, line, hold.count, hold.owner, with_data);
    end
  endtask

  // A cache holding every token writes the line
  task automatic write_line(slice_id_t slice, line_t line);
    hold_t hold;
    hold = get_held(slice, line);
    if ((hold.count != Tokens) || !hold.owner) begin
      fail($sformatf("test writes line %h at slice %0d without every token", line, slice));
      return;
    end
    golden[line] = random_data();
    hold.dirty = 1'b1;
    held[key(slice, line)] = hold;
  endtask

  task automatic pact(slice_id_t slice, line_t line);
    pt_entries[slice] <= '{valid: 1'b1, line: line, marked: 1'b0};
    pt_act_valid <= 1'b1;
    pt_act_slice <= slice;
    for (int s = 0; s < NumSlices; s++) begin
      persistent_dest[key(slice_id_t'(s), line)] = 1'b1;
    end
    tick();
    pt_act_valid <= 1'b0;
    tick();
  endtask

  task automatic pdeact(slice_id_t slice);
    pt_entries[slice] <= '0;
    pt_deact_valid <= 1'b1;
    pt_deact_slice <= slice;
    tick();
    pt_deact_valid <= 1'b0;
    tick();
  endtask

  // Wait for a push matching dest, line and kind, seen after log position start
  task automatic wait_push(slice_id_t dest, line_t line, ring_rsp_kind_e kind, output rsp_pkt_t packet,
                           input int unsigned start = 0);
    int unsigned waited;
    waited = 0;
    forever begin
      for (int i = int'(start); i < push_log.size(); i++) begin
        if ((push_log[i].hdr.dest == dest) && (push_log[i].hdr.line == line)
            && (push_log[i].hdr.kind == kind)) begin
          packet = push_log[i];
          return;
        end
      end
      if (waited == PushTimeout) begin
        fail($sformatf("no %s to %0d for line %h", kind.name(), dest, line));
        packet = '0;
        return;
      end
      tick();
      waited++;
    end
  endtask

  function automatic int unsigned count_pushes(slice_id_t dest, line_t line, ring_rsp_kind_e kind,
                                               int unsigned start = 0);
    int unsigned found;
    found = 0;
    for (int i = int'(start); i < push_log.size(); i++) begin
      if ((push_log[i].hdr.dest == dest) && (push_log[i].hdr.line == line)
          && (push_log[i].hdr.kind == kind)) begin
        found++;
      end
    end
    return found;
  endfunction

  // Wait until a cache holds a count of tokens for the line
  task automatic wait_held(slice_id_t slice, line_t line, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (get_held(slice, line).count != count) begin
      if (waited == PushTimeout) begin
        fail($sformatf("slice %0d holds %0d tokens of line %h, expected %0d", slice,
                       get_held(slice, line).count, line, count));
        return;
      end
      tick();
      waited++;
    end
  endtask

  // Wait until the memory model shows a count for the line
  task automatic wait_memory(line_t line, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (memory_count(line) != count) begin
      if (waited == PushTimeout) begin
        fail($sformatf("memory holds %0d tokens of line %h, expected %0d", memory_count(line),
                       line, count));
        return;
      end
      tick();
      waited++;
    end
  endtask

  // Wait until queues, memory and unit have been quiet for a while
  task automatic drain();
    int unsigned quiet;
    int unsigned waited;
    quiet = 0;
    waited = 0;
    while (quiet < 400) begin
      if ((req_queue.size() == 0) && (rsp_queue.size() == 0) && !req_valid && !rsp_valid
          && u_mem.idle() && !push_valid && !axi_arvalid && !axi_awvalid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (waited == 20 * PushTimeout) begin
        fail("unit did not drain");
        return;
      end
      tick();
      waited++;
    end
  endtask

  // Every cache hands its tokens back, then memory must hold all of them
  task automatic return_everything();
    drain();
    foreach (held[k]) begin
      if (held[k].count > 0) begin
        return_all(slice_id_t'(k >> LineAddrW), line_t'(k), 1'b0);
      end
    end
    drain();
    foreach (lines[i]) begin
      axi_user_t meta;
      meta = u_mem.get_meta(lines[i]);
      if ((meta.count != token_cnt_t'(Tokens)) || !meta.owner) begin
        fail($sformatf("line %h ends with %0d tokens at memory, owner %0d", lines[i],
                       meta.count, meta.owner));
      end
      if (u_mem.get_data(lines[i]) != get_golden(lines[i])) begin
        fail($sformatf("line %h ends with stale data in memory", lines[i]));
      end
    end
  endtask

  //----------------------------------------------------------------------------------------------
  // Line pool: lines homed here, plus two that share a filter entry

  function automatic logic [$clog2(FilterEntries)-1:0] filter_slot(line_t line);
    logic [$clog2(FilterEntries)-1:0] slot;
    slot = line[$clog2(FilterEntries)-1:0];
    for (int i = $clog2(FilterEntries); i < LineAddrW; i++) begin
      slot[i%$clog2(FilterEntries)] ^= line[i];
    end
    return slot;
  endfunction

  line_t alias_first;
  line_t alias_second;

  function automatic void build_lines();
    line_t candidate;
    candidate = line_t'(41'h1_2345_6000);
    while (lines.size() < PoolLines) begin
      candidate = candidate + line_t'(37);
      if (home_slice(candidate) == HomeSlice) begin
        lines.push_back(candidate);
      end
    end
    // Two more lines that map to one filter entry
    alias_first = lines[PoolLines-1];
    candidate = alias_first;
    do begin
      candidate = candidate + line_t'(FilterEntries);
    end while ((home_slice(candidate) != HomeSlice)
               || (filter_slot(candidate) != filter_slot(alias_first)));
    alias_second = candidate;
    lines.push_back(alias_second);
  endfunction

  //----------------------------------------------------------------------------------------------
  // Tests

  task automatic test_basic();
    rsp_pkt_t packet;
    int unsigned start;
    int unsigned reads_before;
    line_t line;
    line = lines[0];

    $display("basic: GETS takes every token from memory");
    start = push_log.size();
    send_req(REQ_GETS, line, 1, 1'b1);
    wait_push(1, line, RSP_MEMWAIT, packet, start);
    wait_push(1, line, RSP_TOK, packet, start);
    if ((packet.hdr.count != token_cnt_t'(Tokens)) || !packet.hdr.owner || !packet.hdr.memory
        || !packet.hdr.first_sector) begin
      fail($sformatf("first take gave count %0d owner %0d memory %0d sector %0d",
                     packet.hdr.count, packet.hdr.owner, packet.hdr.memory,
                     packet.hdr.first_sector));
    end

    $display("basic: GETX for a line known empty at memory is dropped");
    start = push_log.size();
    reads_before = u_mem.reads_done;
    send_req(REQ_GETX, line, 3);
    tick(400);
    if ((push_log.size() != start) || (u_mem.reads_done != reads_before)) begin
      fail("request for a line with an empty memory count was not dropped");
    end

    $display("basic: token-only return, then a take of those tokens");
    write_line(1, line);
    return_tokens(1, line, 3, 1'b0);
    wait_memory(line, 3);
    start = push_log.size();
    send_req(REQ_GETX, line, 3);
    wait_push(3, line, RSP_MEMWAIT, packet, start);
    wait_push(3, line, RSP_TOK, packet, start);
    if ((packet.hdr.count != 3) || packet.hdr.owner || packet.hdr.has_data) begin
      fail($sformatf("second take gave count %0d owner %0d", packet.hdr.count, packet.hdr.owner));
    end

    $display("basic: dirty write-back, then a GETS gets the written data");
    return_all(1, line);
    wait_memory(line, Tokens - 3);
    start = push_log.size();
    send_req(REQ_GETS, line, 5);
    wait_push(5, line, RSP_TOK, packet, start);
    if ((packet.hdr.count != token_cnt_t'(Tokens - 3)) || !packet.hdr.owner) begin
      fail($sformatf("write-back take gave count %0d owner %0d", packet.hdr.count,
                     packet.hdr.owner));
    end

    $display("basic: a second request while a take is outstanding is dropped");
    start = push_log.size();
    send_req(REQ_GETS, lines[1], 2);
    send_req(REQ_GETX, lines[1], 4);
    wait_push(2, lines[1], RSP_TOK, packet, start);
    tick(300);
    if (count_pushes(4, lines[1], RSP_MEMWAIT, start) != 0) begin
      fail("second take issued for a line with a take outstanding");
    end

    $display("basic: a line whose filter entry was evicted gets MEMDONE");
    start = push_log.size();
    send_req(REQ_GETX, alias_first, 6);
    wait_push(6, alias_first, RSP_TOK, packet, start);
    send_req(REQ_GETX, alias_second, 6);
    wait_push(6, alias_second, RSP_TOK, packet, start);
    send_req(REQ_GETS, alias_first, 7);
    wait_push(7, alias_first, RSP_MEMWAIT, packet, start);
    wait_push(7, alias_first, RSP_MEMDONE, packet, start);

    $display("basic: eight takes and eight writes outstanding at once");
    max_reads_open = 0;
    max_writes_open = 0;
    for (int s = 0; s < 8; s++) begin
      send_req(REQ_GETS, lines[2+s], slice_id_t'(s % NumSlices));
    end
    drain();
    for (int s = 0; s < 8; s++) begin
      return_all(slice_id_t'(s % NumSlices), lines[2+s], 1'b1);
    end
    drain();
    $display("basic: at most %0d reads and %0d writes were open", max_reads_open,
             max_writes_open);
    if ((max_reads_open < 8) || (max_writes_open < 8)) begin
      fail("fewer than eight reads or writes were outstanding");
    end
  endtask

  task automatic test_filter_race();
    rsp_pkt_t packet;
    int unsigned start;
    int unsigned reads_before;
    line_t line;
    line = lines[0];

    $display("race: slice 6 takes the line, then returns two tokens");
    start = push_log.size();
    send_req(REQ_GETX, line, 6);
    wait_push(6, line, RSP_TOK, packet, start);
    return_tokens(6, line, 2, 1'b0);
    wait_memory(line, 2);
    drain();

    $display("race: a take by slice 1, and three tokens returned while it is outstanding");
    start = push_log.size();
    reads_before = u_mem.reads.size() + u_mem.reads_done;
    send_req(REQ_GETX, line, 1);
    wait_push(1, line, RSP_MEMWAIT, packet, start);
    while (u_mem.reads.size() + u_mem.reads_done == reads_before) begin
      tick();
    end
    return_tokens(6, line, 3, 1'b0);
    wait_push(1, line, RSP_TOK, packet, start);
    if (packet.hdr.count != 2) begin
      fail($sformatf("take raced by a return gave %0d tokens, expected 2", packet.hdr.count));
    end
    wait_memory(line, 3);
    drain();

    $display("race: a later GETX must still take the returned tokens");
    start = push_log.size();
    send_req(REQ_GETX, line, 4);
    wait_push(4, line, RSP_MEMWAIT, packet, start);
    wait_push(4, line, RSP_TOK, packet, start);
    if (packet.hdr.count != 3) begin
      fail($sformatf("take after the race gave %0d tokens, expected 3", packet.hdr.count));
    end

    $display("race: a return queued ahead of a take is collected by it");
    return_tokens(4, line, 3, 1'b0);
    send_req(REQ_GETX, line, 5);
    start = push_log.size();
    wait_push(5, line, RSP_TOK, packet, 0);
    if (packet.hdr.count != 3) begin
      fail($sformatf("take behind a return gave %0d tokens, expected 3", packet.hdr.count));
    end
    drain();

    $display("race: a take whose reply waits for a credit leaves a later return at memory");
    return_tokens(1, line, 1, 1'b0);
    wait_memory(line, 1);
    drain();
    rsv_blocked_q[7] <= 1'b1;
    start = push_log.size();
    reads_before = u_mem.reads_done;
    send_req(REQ_GETX, line, 7);
    while (u_mem.reads_done == reads_before) begin
      tick();
    end
    return_tokens(5, line, 3, 1'b0);
    wait_memory(line, 3);
    if (count_pushes(7, line, RSP_TOK, start) != 0) begin
      fail("reply pushed toward a slice without a credit");
    end
    rsv_blocked_q[7] <= 1'b0;
    wait_push(7, line, RSP_TOK, packet, start);
    if (packet.hdr.count != 1) begin
      fail($sformatf("take waiting on a credit gave %0d tokens, expected 1", packet.hdr.count));
    end

    $display("race: the return left the filter clear, so the next GETX collects it");
    start = push_log.size();
    send_req(REQ_GETX, line, 2);
    wait_push(2, line, RSP_TOK, packet, start);
    if (packet.hdr.count != 3) begin
      fail($sformatf("take after a held reply gave %0d tokens, expected 3", packet.hdr.count));
    end
  endtask

  // Pick lines homed here for a burst, and check them at the end like the pool
  function automatic void add_burst(ref line_t burst[$], input line_t base,
                                    input int unsigned step, input int unsigned count);
    line_t candidate;
    candidate = base;
    while (burst.size() < count) begin
      candidate = candidate + line_t'(step);
      if (home_slice(candidate) == HomeSlice) begin
        burst.push_back(candidate);
        lines.push_back(candidate);
      end
    end
  endfunction

  // A burst of misses fills the take table while one requester has no credits: R never
  // waits, every other requester is answered, and the held responses leave in ready order
  int unsigned r_stall_cycles = 0;

  always @(posedge clk) begin
    if (rst_ni && axi_rvalid && !axi_rready) begin
      r_stall_cycles++;
    end
  end

  task automatic test_depth();
    localparam slice_id_t Blocked = 3;
    line_t burst[$];
    rsp_pkt_t packet;
    int unsigned start;
    int unsigned takes;
    takes = 2 ** AxiIdW - 8;
    add_burst(burst, line_t'(41'h0_7777_0000), 13, takes);

    $display("depth: %0d GETS at once, replies toward slice %0d held without credits", takes,
             Blocked);
    rsv_blocked_q[Blocked] <= 1'b1;
    max_reads_open = 0;
    r_stall_cycles = 0;
    start = push_log.size();
    foreach (burst[i]) begin
      send_req(REQ_GETS, burst[i], slice_id_t'(i % NumSlices), 1'(i / NumSlices));
    end
    foreach (burst[i]) begin
      if (slice_id_t'(i % NumSlices) != Blocked) begin
        wait_push(slice_id_t'(i % NumSlices), burst[i], RSP_TOK, packet, start);
      end
    end
    $display("depth: at most %0d reads were open, R waited %0d cycles", max_reads_open,
             r_stall_cycles);
    if (max_reads_open < takes - 8) begin
      fail($sformatf("only %0d reads open at once, expected at least %0d", max_reads_open,
                     takes - 8));
    end
    if (r_stall_cycles != 0) begin
      fail("the R channel waited while replies were held for credits");
    end
    if (push_count(Blocked, start) != 0) begin
      fail("response pushed toward a slice without a credit");
    end

    $display("depth: credits back, the held responses leave in the order they became ready");
    rsv_blocked_q[Blocked] <= 1'b0;
    foreach (burst[i]) begin
      if (slice_id_t'(i % NumSlices) == Blocked) begin
        wait_push(Blocked, burst[i], RSP_TOK, packet, start);
        if ((packet.hdr.count != token_cnt_t'(Tokens)) || !packet.hdr.owner
            || (packet.data != get_golden(burst[i]))) begin
          fail($sformatf("held reply for line %h gave count %0d owner %0d", burst[i],
                         packet.hdr.count, packet.hdr.owner));
        end
      end
    end
  endtask

  // One requester's responses wait for slow credits while memory answers out of order, and
  // other requesters and the forwards to a persistent winner share the reservation register
  task automatic test_order(bit blocked);
    localparam slice_id_t Requester = 1;
    localparam slice_id_t Winner = 5;
    localparam slice_id_t Holder = 6;
    localparam int unsigned Count = 48;
    localparam int unsigned OtherCount = 16;
    localparam int unsigned BlockCycles = 2000;
    localparam int unsigned OrderTimeout = 40000;
    localparam slice_id_t Others[4] = '{0, 3, 4, 7};
    line_t burst[$];
    line_t other_lines[$];
    slice_id_t other_slice[$];
    bit other_returned[$];
    line_t hot[$];
    rsp_pkt_t packet;
    int unsigned start;
    int unsigned sent;
    int unsigned other_sent;
    int unsigned round;
    int unsigned phase;
    int unsigned exact_before;
    int unsigned window_before;
    int unsigned unchecked_before;
    int unsigned late_before;
    int unsigned forwards_before;
    int unsigned passed;
    longint unsigned began;
    longint unsigned next_request;
    longint unsigned next_return;
    longint unsigned last_data;
    bit held;

    add_burst(burst, line_t'(41'h0_3131_0000), 7, Count);
    add_burst(other_lines, line_t'(41'h0_4646_0000), 11, OtherCount);
    add_burst(hot, line_t'(41'h0_5858_0000), 13, 4);
    for (int i = 0; i < OtherCount; i++) begin
      other_slice.push_back(Others[i % 4]);
      other_returned.push_back(1'b0);
    end

    $display("order: slice %0d takes every token of %0d lines for the persistent rounds", Holder,
             hot.size());
    start = push_log.size();
    foreach (hot[i]) begin
      send_req(REQ_GETX, hot[i], Holder);
    end
    foreach (hot[i]) begin
      wait_push(Holder, hot[i], RSP_TOK, packet, start);
    end
    drain();

    $display("order: %0d GETS from slice %0d, credits back after 100 to 300 cycles, reads return after 150 to 550%s",
             Count, Requester,
             blocked ? $sformatf(", credits blocked for %0d cycles", BlockCycles) : "");
    u_mem.latency_spread = 400;
    u_mem.stall_percent = 10;
    credit_delay_min[Requester] = 100;
    credit_delay_max[Requester] = 300;
    credit_delay_min[Winner] = 40;
    credit_delay_max[Winner] = 160;
    held = blocked;
    rsv_blocked_q[Requester] <= blocked;
    exact_before = order_exact[Requester];
    window_before = order_window[Requester];
    unchecked_before = order_unchecked[Requester];
    late_before = order_late_fires;
    forwards_before = forwards;
    start = push_log.size();
    began = cycle;
    next_request = cycle;
    next_return = cycle;
    sent = 0;
    other_sent = 0;
    round = 0;
    phase = 0;

    while ((sent < Count) || (round < hot.size())
           || (answered(Requester, burst, start) < Count)) begin
      // Requests of the ordered requester and of the others
      if ((sent < Count) && (cycle >= next_request)) begin
        send_req(REQ_GETS, burst[sent], Requester);
        sent++;
        next_request = cycle + $urandom_range(12, 2);
      end
      if ((other_sent < OtherCount) && ($urandom_range(24) == 0)) begin
        send_req(REQ_GETS, other_lines[other_sent], other_slice[other_sent]);
        other_sent++;
      end

      // Others write back a line they hold
      if ($urandom_range(39) == 0) begin
        for (int i = 0; i < other_sent; i++) begin
          if (!other_returned[i]
              && (get_held(other_slice[i], other_lines[i]).count == Tokens)) begin
            write_line(other_slice[i], other_lines[i]);
            return_all(other_slice[i], other_lines[i]);
            other_returned[i] = 1'b1;
            break;
          end
        end
      end

      // Persistent rounds: the holder gives its tokens back one at a time
      if (round < hot.size()) begin
        case (phase)
          0: begin
            pact(Winner, hot[round]);
            next_return = cycle + $urandom_range(60, 20);
            phase = 1;
          end
          1: begin
            if (cycle >= next_return) begin
              if (get_held(Holder, hot[round]).count > 1) begin
                return_tokens(Holder, hot[round], 1, 1'b0);
              end else begin
                return_all(Holder, hot[round], 1'b1);
                phase = 2;
              end
              next_return = cycle + (($urandom_range(3) == 0) ? 1 : $urandom_range(60, 20));
            end
          end
          default: begin
            if (get_held(Winner, hot[round]).count == Tokens) begin
              pdeact(Winner);
              write_line(Winner, hot[round]);
              return_all(Winner, hot[round]);
              round++;
              phase = 0;
            end
          end
        endcase
      end

      // Nothing toward the blocked requester until its credits come back
      if (held && (cycle >= began + BlockCycles)) begin
        if (push_count(Requester, start) != 0) begin
          fail($sformatf("%0d responses pushed toward slice %0d while its credits were blocked",
                         push_count(Requester, start), Requester));
        end
        for (int i = 0; i < other_sent; i++) begin
          if (count_pushes(other_slice[i], other_lines[i], RSP_TOK, start) == 0) begin
            fail($sformatf("GETS of slice %0d for line %h unanswered while slice %0d was blocked",
                           other_slice[i], other_lines[i], Requester));
          end
        end
        $display("order: after %0d blocked cycles, %0d GETS of other slices answered and %0d forwards sent, none toward slice %0d",
                 BlockCycles, other_sent, forwards - forwards_before, Requester);
        if ((other_sent == 0) || (forwards == forwards_before)) begin
          fail("no other requester or winner was served while the requester was blocked");
        end
        rsv_blocked_q[Requester] <= 1'b0;
        held = 1'b0;
      end

      if (cycle > began + OrderTimeout) begin
        fail($sformatf("%0d of %0d GETS of slice %0d answered after %0d cycles, %0d rounds done",
                       answered(Requester, burst, start), Count, Requester, OrderTimeout, round));
        break;
      end
      tick();
    end

    // Every GETS got one MEMWAIT and one reply with the line
    foreach (burst[i]) begin
      if ((count_pushes(Requester, burst[i], RSP_MEMWAIT, start) != 1)
          || (count_pushes(Requester, burst[i], RSP_TOK, start) != 1)) begin
        fail($sformatf("line %h got %0d MEMWAITs and %0d replies", burst[i],
                       count_pushes(Requester, burst[i], RSP_MEMWAIT, start),
                       count_pushes(Requester, burst[i], RSP_TOK, start)));
      end else begin
        wait_push(Requester, burst[i], RSP_TOK, packet, start);
        if ((packet.hdr.count != token_cnt_t'(Tokens)) || !packet.hdr.owner
            || (packet.data != get_golden(burst[i]))) begin
          fail($sformatf("reply for line %h gave count %0d owner %0d", burst[i],
                         packet.hdr.count, packet.hdr.owner));
        end
      end
    end

    // The replies must not simply follow their data
    passed = 0;
    last_data = 0;
    for (int i = int'(start); i < push_log.size(); i++) begin
      if ((push_log[i].hdr.dest == Requester) && (push_log[i].hdr.kind == RSP_TOK)) begin
        if (order_data_at[push_log[i].hdr.line] < last_data) begin
          passed++;
        end else begin
          last_data = order_data_at[push_log[i].hdr.line];
        end
      end
    end
    $display("order: %0d responses toward slice %0d matched to their reservation, %0d ready at their MEMWAIT's reservation, %0d pushed behind a reply whose data came later",
             order_exact[Requester] - exact_before, Requester, order_late_fires - late_before,
             passed);
    if ((order_exact[Requester] - exact_before != 2 * Count)
        || (order_window[Requester] != window_before)
        || (order_unchecked[Requester] != unchecked_before)) begin
      fail($sformatf("only %0d of %0d responses toward slice %0d were matched to their reservation",
                     order_exact[Requester] - exact_before, 2 * Count, Requester));
    end
    if ((order_late_fires == late_before) || (passed == 0)) begin
      fail("no reply became ready at its MEMWAIT's reservation after data that came later");
    end

    u_mem.latency_spread = 0;
    u_mem.stall_percent = 0;
    for (int s = 0; s < NumSlices; s++) begin
      credit_delay_min[s] = 1;
      credit_delay_max[s] = 20;
    end
  endtask

  function automatic int unsigned push_count(slice_id_t dest, int unsigned start);
    int unsigned found;
    found = 0;
    for (int i = int'(start); i < push_log.size(); i++) begin
      if (push_log[i].hdr.dest == dest) begin
        found++;
      end
    end
    return found;
  endfunction

  function automatic int unsigned answered(slice_id_t dest, line_t burst[$], int unsigned start);
    int unsigned found;
    found = 0;
    foreach (burst[i]) begin
      found += (count_pushes(dest, burst[i], RSP_TOK, start) > 0) ? 1 : 0;
    end
    return found;
  endfunction

  task automatic test_read_error();
    rsp_pkt_t packet;
    int unsigned start;
    line_t line;
    line = lines[0];

    $display("read error: GETS gets an error TOK and memory keeps its tokens");
    u_mem.forced_read_errors[line] = 1;
    start = push_log.size();
    send_req(REQ_GETS, line, 2);
    wait_push(2, line, RSP_MEMWAIT, packet, start);
    wait_push(2, line, RSP_TOK, packet, start);
    if (!packet.hdr.error || !packet.hdr.memory || (packet.hdr.count != 0)) begin
      fail("read error did not give an error TOK");
    end
    tick(4);
    if ((rd_err_log.size() != 1) || (rd_err_log[0].line != line)) begin
      fail("read error not logged with its line");
    end
    if (memory_count(line) != Tokens) begin
      fail("read error changed memory's tokens");
    end

    $display("read error: the next GETS takes the tokens");
    start = push_log.size();
    send_req(REQ_GETS, line, 2);
    wait_push(2, line, RSP_TOK, packet, start);
    if ((packet.hdr.count != token_cnt_t'(Tokens)) || packet.hdr.error) begin
      fail($sformatf("take after a read error gave %0d tokens", packet.hdr.count));
    end

    $display("read error: a persistent take gets an error TOK to the winner");
    u_mem.forced_read_errors[lines[1]] = 1;
    start = push_log.size();
    pact(5, lines[1]);
    wait_push(5, lines[1], RSP_TOK, packet, start);
    if (!packet.hdr.error || !packet.hdr.memory) begin
      fail("persistent take error did not give an error TOK");
    end
    tick(4);
    if (rd_err_log.size() != 2) begin
      fail("persistent read error not logged");
    end
    pdeact(5);
    tick(20);
    if (reserved[5] != 0) begin
      fail("forward credit not cancelled after deactivation");
    end
  endtask

  task automatic test_write_error();
    rsp_pkt_t packet;
    int unsigned start;
    line_t line;
    line = lines[0];

    $display("write error: a failed write-back still counts its tokens");
    start = push_log.size();
    send_req(REQ_GETX, line, 3);
    wait_push(3, line, RSP_TOK, packet, start);
    write_line(3, line);
    u_mem.forced_write_errors[line] = 1;
    return_all(3, line);
    wait_memory(line, Tokens);
    drain();
    if ((wr_err_log.size() != 1) || (wr_err_log[0].line != line)) begin
      fail("write error not logged with its line");
    end

    $display("write error: the filter was cleared, so a GETS takes the tokens");
    start = push_log.size();
    send_req(REQ_GETS, line, 4);
    wait_push(4, line, RSP_TOK, packet, start);
    if (packet.hdr.count != token_cnt_t'(Tokens)) begin
      fail($sformatf("take after a write error gave %0d tokens", packet.hdr.count));
    end
  endtask

  task automatic test_persistent();
    rsp_pkt_t packet;
    int unsigned start;
    int unsigned reads_before;
    line_t line;
    line = lines[0];

    $display("persistent: slice 5 holds the line, slice 3 activates");
    start = push_log.size();
    send_req(REQ_GETX, line, 5);
    wait_push(5, line, RSP_TOK, packet, start);
    write_line(5, line);
    drain();
    reads_before = u_mem.reads_done;
    pact(3, line);
    tick(300);
    if (u_mem.reads_done != reads_before) begin
      fail("persistent take issued for a line known empty at memory");
    end
    if (reserved[3] != 1) begin
      fail($sformatf("%0d credits reserved toward the winner, expected 1", reserved[3]));
    end

    $display("persistent: a write-back goes straight to the winner");
    start = push_log.size();
    return_all(5, line);
    wait_held(3, line, Tokens);
    if ((forwards == 0) || (count_pushes(3, line, RSP_TOK, start) != 1)) begin
      fail("returned tokens were not forwarded to the winner");
    end

    $display("persistent: a lower slice wins, tokens follow it");
    pact(1, line);
    tick(20);
    return_all(3, line);
    wait_held(1, line, Tokens);
    pdeact(1);
    tick(5);
    return_tokens(1, line, 2, 1'b0);
    return_all(1, line);
    wait_held(3, line, Tokens);
    pdeact(3);
    tick(20);
    for (int s = 0; s < NumSlices; s++) begin
      if (reserved[s] != 0) begin
        fail($sformatf("%0d credits still reserved toward %0d", reserved[s], s));
      end
    end

    $display("persistent: activation while a return waits behind stalled writes");
    drain();
    u_mem.stall_percent = 100;
    return_tokens(3, line, 3, 1'b0);
    tick(20);
    pact(2, line);
    tick(200);
    u_mem.stall_percent = 0;
    wait_held(2, line, 3);
    pdeact(2);
    drain();
    return_all(2, line);
    wait_memory(line, 3);
    drain();

    $display("persistent: memory's tokens are taken for the winner");
    start = push_log.size();
    pact(6, lines[1]);
    wait_push(6, lines[1], RSP_TOK, packet, start);
    if (!packet.hdr.memory || (packet.hdr.count != token_cnt_t'(Tokens))) begin
      fail("persistent take did not bring memory's tokens");
    end
    pdeact(6);

    $display("persistent: with the forward credit in use, tokens go through memory");
    start = push_log.size();
    send_req(REQ_GETX, lines[2], 0);
    wait_push(0, lines[2], RSP_TOK, packet, start);
    drain();
    pact(4, lines[2]);
    tick(50);
    rsv_blocked_q[4] <= 1'b1;
    return_tokens(0, lines[2], 3, 1'b0);
    wait_held(4, lines[2], 3);
    return_all(0, lines[2]);
    wait_memory(lines[2], Tokens - 3);
    tick(300);
    rsv_blocked_q[4] <= 1'b0;
    wait_held(4, lines[2], Tokens);
    pdeact(4);
  endtask

  // A winner leaves while its takeback waits for a take slot, and the home's own slice is next
  task automatic test_handoff();
    localparam slice_id_t Leaver = 1;
    line_t burst[$];
    line_t line;
    rsp_pkt_t packet;
    int unsigned start;
    int unsigned accepted;
    int unsigned refused;
    line = lines[3];

    $display("handoff: slice %0d takes every token, then slices %0d and %0d activate", Leaver,
             HomeSlice, Leaver);
    start = push_log.size();
    send_req(REQ_GETX, line, Leaver);
    wait_push(Leaver, line, RSP_TOK, packet, start);
    drain();
    rsv_blocked_q[Leaver] <= 1'b1;
    pact(HomeSlice, line);
    pact(Leaver, line);
    tick(50);
    if ((reserved[Leaver] != 0) || (reserved[HomeSlice] != 0)) begin
      fail("forward credit reserved toward a blocked or losing slice");
    end

    // Stall memory and fill the take table
    $display("handoff: memory stalls and a burst of GETS fills the take table");
    u_mem.stall_percent = 100;
    add_burst(burst, line_t'(41'h0_5151_0000), 11, 2 ** AxiIdW + 8);
    foreach (burst[i]) begin
      send_req(REQ_GETS, burst[i], slice_id_t'(4 + i % 4));
    end
    refused = 0;
    while ((refused < 100) && (req_queue.size() > 0)) begin
      refused = req_ready ? 0 : refused + 1;
      tick();
    end
    if (req_queue.size() == 0) begin
      fail("the take table took every request of the burst");
    end

    $display("handoff: slice %0d returns its tokens without a credit, then deactivates",
             Leaver);
    accepted = rsps_accepted;
    return_all(Leaver, line, 1'b1);
    while (rsps_accepted == accepted) begin
      tick();
    end
    tick(20);
    pdeact(Leaver);
    tick(20);

    $display("handoff: memory resumes, and the home slice must collect the tokens");
    rsv_blocked_q[Leaver] <= 1'b0;
    u_mem.stall_percent = 0;
    wait_held(HomeSlice, line, Tokens);
    pdeact(HomeSlice);
    foreach (burst[i]) begin
      wait_push(slice_id_t'(4 + i % 4), burst[i], RSP_TOK, packet, start);
    end
  endtask

  // Wait for the cycle in which a new offer toward a cache has been up for a number of cycles,
  // sampled at the falling edge so that the next rising edge is the one that follows
  task automatic wait_offer_cycle(slice_id_t dest, int unsigned up);
    int unsigned run;
    int unsigned waited;
    bit gap;
    run = 0;
    waited = 0;
    gap = 1'b0;
    forever begin
      @(negedge clk);
      run = (rsv_valid && (rsv_dest == dest)) ? run + 1 : 0;
      gap |= (run == 0);
      if (gap && (run == up)) begin
        return;
      end
      if (waited == PushTimeout) begin
        fail($sformatf("no offer toward %0d stayed up %0d cycles", dest, up));
        return;
      end
      waited++;
    end
  endtask

  // Cycle of the last read beat of each line's latest take
  line_t ar_line_of_id[int unsigned];
  longint unsigned r_last_cycle[line_t];

  always @(posedge clk) begin
    if (rst_ni && axi_arvalid && axi_arready) begin
      ar_line_of_id[int'(axi_arid)] = addr_line(axi_araddr);
    end
    if (rst_ni && axi_rvalid && axi_rready && axi_rlast) begin
      r_last_cycle[ar_line_of_id[int'(axi_rid)]] = cycle;
    end
  end

  function automatic int find_push(slice_id_t dest, line_t line, ring_rsp_kind_e kind,
                                   int unsigned start);
    for (int i = int'(start); i < push_log.size(); i++) begin
      if ((push_log[i].hdr.dest == dest) && (push_log[i].hdr.line == line)
          && (push_log[i].hdr.kind == kind)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Caches 0 and 1 take two lines, slices 4 and 5 win them, and the home holds a forward
  // credit toward each winner, so that two returns become two forwards in a row
  task automatic arm_forwards();
    rsp_pkt_t packet;
    int unsigned start;
    int unsigned waited;
    start = push_log.size();
    send_req(REQ_GETX, lines[0], 0);
    send_req(REQ_GETX, lines[1], 1);
    wait_push(0, lines[0], RSP_TOK, packet, start);
    wait_push(1, lines[1], RSP_TOK, packet, start);
    drain();
    pact(4, lines[0]);
    pact(5, lines[1]);
    waited = 0;
    while (((reserved[4] != 1) || (reserved[5] != 1)) && (waited < PushTimeout)) begin
      tick();
      waited++;
    end
    if ((reserved[4] != 1) || (reserved[5] != 1)) begin
      fail($sformatf("forward credits toward 4 and 5: %0d and %0d", reserved[4], reserved[5]));
    end
  endtask

  // Return both lines. Queued at a falling edge, they are forwarded in the second and third
  // cycles after it.
  task automatic fire_forwards();
    return_all(0, lines[0], 1'b1);
    return_all(1, lines[1], 1'b1);
  endtask

  task automatic disarm_forwards();
    wait_held(4, lines[0], Tokens);
    wait_held(5, lines[1], Tokens);
    pdeact(4);
    pdeact(5);
  endtask

  // Two MEMWAITs toward one cache leave in the order their requests were accepted, also when
  // two forwards hold the push port while both are waiting there
  task automatic test_memwait_order();
    localparam slice_id_t Dest = 6;
    localparam slice_id_t Filler = 3;
    rsp_pkt_t packet;
    int unsigned start;
    int first;
    int second;

    $display("memwait order: forward credits held toward slices 4 and 5");
    arm_forwards();

    $display("memwait order: first take toward %0d above a take that frees the lowest entry",
             Dest);
    rsv_blocked_q[Dest] <= 1'b1;
    start = push_log.size();
    send_req(REQ_GETS, lines[2], Filler);
    tick(20);
    send_req(REQ_GETS, lines[3], Dest);
    wait_push(Filler, lines[2], RSP_TOK, packet, start);
    tick(5);
    $display("memwait order: second take toward %0d in the freed entry", Dest);
    send_req(REQ_GETS, lines[4], Dest);
    tick(20);

    $display("memwait order: credit toward %0d back as two forwards take the push port", Dest);
    wait_offer_cycle(Dest, 1);
    fire_forwards();
    @(posedge clk);
    #1;
    rsv_blocked_q[Dest] = 1'b0;

    wait_push(Dest, lines[3], RSP_MEMWAIT, packet, start);
    wait_push(Dest, lines[4], RSP_MEMWAIT, packet, start);
    first = find_push(Dest, lines[3], RSP_MEMWAIT, start);
    second = find_push(Dest, lines[4], RSP_MEMWAIT, start);
    $display("memwait order: MEMWAIT of the first request pushed %0d, of the second %0d", first,
             second);
    if (second < first) begin
      fail($sformatf("MEMWAIT for line %h pushed toward %0d before the earlier one for line %h",
                     lines[4], Dest, lines[3]));
    end
    wait_push(Dest, lines[3], RSP_TOK, packet, start);
    wait_push(Dest, lines[4], RSP_TOK, packet, start);
    disarm_forwards();
  endtask

  // Two replies toward one cache leave in the order their data returned, also when two
  // forwards hold the push port while both are waiting behind another reply
  task automatic test_reply_order();
    localparam slice_id_t Dest = 6;
    localparam slice_id_t Filler = 3;
    rsp_pkt_t packet;
    int unsigned start;
    int first;
    int second;

    $display("reply order: forward credits held toward slices 4 and 5");
    arm_forwards();

    $display("reply order: first take toward %0d above a take that frees the lowest entry",
             Dest);
    start = push_log.size();
    send_req(REQ_GETS, lines[2], Filler);
    tick(100);
    send_req(REQ_GETS, lines[3], Dest);
    wait_push(Filler, lines[2], RSP_TOK, packet, start);
    tick(5);
    $display("reply order: second take toward %0d in the freed entry, and one toward %0d",
             Dest, Filler);
    send_req(REQ_GETS, lines[4], Dest);
    send_req(REQ_GETS, lines[5], Filler);
    wait_push(Dest, lines[3], RSP_MEMWAIT, packet, start);
    wait_push(Dest, lines[4], RSP_MEMWAIT, packet, start);
    wait_push(Filler, lines[5], RSP_MEMWAIT, packet, start);
    if (r_last_cycle.exists(lines[3]) || r_last_cycle.exists(lines[4])) begin
      fail("read data toward the held cache returned before both MEMWAITs left");
    end
    rsv_blocked_q[Dest] <= 1'b1;
    rsv_blocked_q[Filler] <= 1'b1;
    tick(400);
    if (!r_last_cycle.exists(lines[3]) || !r_last_cycle.exists(lines[4])
        || (r_last_cycle[lines[3]] >= r_last_cycle[lines[4]])) begin
      fail("read data of the first take toward the held cache did not return first");
    end
    if ((find_push(Dest, lines[3], RSP_TOK, start) >= 0)
        || (find_push(Dest, lines[4], RSP_TOK, start) >= 0)) begin
      fail("reply pushed toward a cache without a credit");
    end

    $display("reply order: credits back as two forwards take the push port");
    wait_offer_cycle(Filler, 2);
    fire_forwards();
    rsv_blocked_q[Filler] = 1'b0;
    @(posedge clk);
    #1;
    rsv_blocked_q[Dest] = 1'b0;

    wait_push(Dest, lines[3], RSP_TOK, packet, start);
    wait_push(Dest, lines[4], RSP_TOK, packet, start);
    wait_push(Filler, lines[5], RSP_TOK, packet, start);
    first = find_push(Dest, lines[3], RSP_TOK, start);
    second = find_push(Dest, lines[4], RSP_TOK, start);
    $display("reply order: reply with the earlier data pushed %0d, the later one %0d", first,
             second);
    if (second < first) begin
      fail($sformatf("reply for line %h pushed toward %0d before the earlier one for line %h",
                     lines[4], Dest, lines[3]));
    end
    disarm_forwards();
  endtask

  // A waiting MEMWAIT is offered at least once every 2 x 2 x NumSlices cycles, whatever the
  // other caches' responses: seven caches fill the table, one more waits at its top entry
  task automatic test_offer_gap();
    localparam slice_id_t Late = 7;
    localparam int unsigned Others = 7;
    localparam int unsigned Fill = 56;
    localparam int unsigned GapBound = 2 * 2 * NumSlices;
    line_t burst[$];
    line_t late[$];
    rsp_pkt_t packet;
    int unsigned start;
    int unsigned gap;

    add_burst(burst, line_t'(41'h0_3131_0000), 7, Fill);
    add_burst(late, line_t'(41'h0_4141_0000), 7, 1);

    $display("offer gap: %0d takes of slices 0 to %0d, then one of slice %0d, credits held",
             Fill, Others - 1, Late);
    for (int s = 0; s < NumSlices; s++) begin
      rsv_blocked_q[s] <= 1'b1;
    end
    start = push_log.size();
    foreach (burst[i]) begin
      send_req(REQ_GETS, burst[i], slice_id_t'(i % Others));
    end
    send_req(REQ_GETS, late[0], Late);

    // Let the late MEMWAIT be offered once without a credit, then free every credit
    wait_offer_cycle(Late, 1);
    while (rsv_valid && (rsv_dest == Late)) begin
      @(negedge clk);
    end
    for (int s = 0; s < NumSlices; s++) begin
      rsv_blocked_q[s] = 1'b0;
    end
    gap = 0;
    while (!(rsv_valid && (rsv_dest == Late)) && (gap < PushTimeout)) begin
      @(negedge clk);
      gap++;
    end
    $display("offer gap: slice %0d offered again after %0d cycles, %0d credits toward it free",
             Late, gap, credits_free_q[Late]);
    if (gap > GapBound) begin
      fail($sformatf("MEMWAIT toward %0d not offered for %0d cycles, bound %0d", Late, gap,
                     GapBound));
    end

    foreach (burst[i]) begin
      wait_push(slice_id_t'(i % Others), burst[i], RSP_TOK, packet, start);
    end
    wait_push(Late, late[0], RSP_TOK, packet, start);
  endtask

  // Persistent requests of the random test
  localparam int unsigned PersistentBound = 6000;
  slice_id_t active_line_slice[line_t];
  line_t active_line[NumSlices];
  int unsigned active_since[NumSlices];
  bit active[NumSlices];
  bit persistent_error[NumSlices];
  int unsigned persistents_done = 0;
  int unsigned persistent_longest = 0;

  task automatic test_random(int unsigned cycles);
    $display("random: %0d cycles of mixed traffic", cycles);
    random_traffic(cycles);
    $display("random: %0d requests, %0d returns, %0d memory TOKs, %0d MEMDONEs, %0d forwards, %0d error TOKs, %0d persistent requests completed, the longest in %0d cycles",
             reqs_accepted, rsps_accepted, memory_toks, memdones, forwards, error_toks,
             persistents_done, persistent_longest);
    if (persistents_done == 0) begin
      fail("no persistent request completed");
    end
  endtask

  // Requests, returns, writes and persistent requests at random, with backpressure and errors
  task automatic random_traffic(int unsigned cycles);
    u_mem.stall_percent = 20;
    u_mem.read_error_percent = 3;
    u_mem.write_error_percent = 3;
    rsv_open_percent = 70;
    for (int s = 0; s < NumSlices; s++) begin
      active[s] = 1'b0;
      persistent_error[s] = 1'b0;
    end
    active_line_slice.delete();
    for (int unsigned c = 0; c < cycles; c++) begin
      int unsigned choice;
      slice_id_t slice;
      line_t line;
      choice = $urandom_range(99);
      slice = slice_id_t'($urandom_range(NumSlices - 1));
      line = lines[$urandom_range(lines.size() - 1)];
      if ((choice < 6) && (req_queue.size() < 4)) begin
        send_req(($urandom_range(1) == 1) ? REQ_GETX : REQ_GETS, line, slice,
                 1'($urandom_range(1)));
      end else if ((choice < 12) && (rsp_queue.size() < 4) && !(active[slice]
                                                                && (active_line[slice] == line))) begin
        hold_t hold;
        hold = get_held(slice, line);
        if (hold.count == Tokens && hold.owner && ($urandom_range(1) == 1)) begin
          write_line(slice, line);
        end
        if (hold.count > 0) begin
          int unsigned count;
          count = $urandom_range(hold.count, 1);
          return_tokens(slice, line, count, hold.owner && (count == hold.count),
                        1'($urandom_range(1)));
        end
      end else if (choice == 12) begin
        if (!active[slice] && !active_line_slice.exists(line)) begin
          active[slice] = 1'b1;
          active_line[slice] = line;
          active_since[slice] = c;
          persistent_error[slice] = 1'b0;
          active_line_slice[line] = slice;
          pact(slice, line);
        end
      end

      // Other caches give up the line of a persistent request, as their forwards would
      for (int s = 0; s < NumSlices; s++) begin
        if (active[s] && ($urandom_range(15) == 0) && (rsp_queue.size() < 4)) begin
          int unsigned first;
          first = $urandom_range(NumSlices - 1);
          for (int n = 0; n < NumSlices; n++) begin
            slice_id_t other;
            other = slice_id_t'((first + n) % NumSlices);
            if ((other != slice_id_t'(s)) && (get_held(other, active_line[s]).count > 0)) begin
              return_all(other, active_line[s], 1'($urandom_range(1)));
              break;
            end
          end
        end
      end

      // A persistent request ends once it holds every token, or on a read error
      for (int s = 0; s < NumSlices; s++) begin
        if (active[s] && (c >= active_since[s] + 50)
            && ((get_held(slice_id_t'(s), active_line[s]).count == Tokens)
                || persistent_error[s])) begin
          persistents_done++;
          if (c - active_since[s] > persistent_longest) begin
            persistent_longest = c - active_since[s];
          end
          end_persistent(slice_id_t'(s));
        end else if (active[s] && (c >= active_since[s] + PersistentBound)) begin
          fail($sformatf("persistent request of slice %0d for line %h incomplete after %0d cycles",
                         s, active_line[s], PersistentBound));
          end_persistent(slice_id_t'(s));
        end
      end
      tick();
    end
    for (int s = 0; s < NumSlices; s++) begin
      if (active[s]) begin
        end_persistent(slice_id_t'(s));
      end
    end
    u_mem.stall_percent = 0;
    u_mem.read_error_percent = 0;
    u_mem.write_error_percent = 0;
    rsv_open_percent = 100;
  endtask

  task automatic end_persistent(slice_id_t slice);
    active[slice] = 1'b0;
    active_line_slice.delete(active_line[slice]);
    pdeact(slice);
  endtask

  // Reset in mid-traffic: every model starts again from memory's state
  task automatic test_reset();
    rsp_pkt_t packet;
    int unsigned waited;
    $display("reset: traffic before the reset");
    random_traffic(3000);
    send_req(REQ_GETX, lines[3], 4);
    send_req(REQ_GETS, lines[4], 5);
    tick(3);
    random_traffic(40);
    $display("reset: reset with %0d reads and %0d writes open at memory", u_mem.reads.size(),
             u_mem.writes.size() + u_mem.responses.size());
    @(negedge clk);
    rst_ni = 1'b0;
    mem_ready = 1'b0;
    tick(1);
    clear_models();
    tick(4);
    @(negedge clk);
    rst_ni = 1'b1;

    $display("reset: a request in the first cycle after reset waits for memory ready");
    send_req(REQ_GETS, lines[0], 1, 1'b1);
    tick(20);
    if (reqs_accepted != 0) begin
      fail("request accepted after reset before memory ready");
    end
    @(negedge clk);
    mem_ready = 1'b1;
    waited = 0;
    while ((reqs_accepted == 0) && (waited < 3)) begin
      tick();
      waited++;
    end
    if (reqs_accepted == 0) begin
      fail("request not accepted right after memory ready");
    end
    wait_push(1, lines[0], RSP_MEMWAIT, packet, 0);
    wait_push(1, lines[0], RSP_TOK, packet, 0);
    if ((packet.hdr.count != token_cnt_t'(Tokens)) || !packet.hdr.owner) begin
      fail($sformatf("first take after reset gave count %0d owner %0d", packet.hdr.count,
                     packet.hdr.owner));
    end

    $display("reset: traffic after the reset");
    random_traffic(5000);
  endtask

  // Forget everything the reset dropped; data at memory becomes the current data
  task automatic clear_models();
    req_queue.delete();
    rsp_queue.delete();
    held.delete();
    memwaits.delete();
    push_log.delete();
    rd_err_log.delete();
    wr_err_log.delete();
    credit_due.delete();
    credit_dest.delete();
    active_line_slice.delete();
    foreach (lines[i]) begin
      golden[lines[i]] = u_mem.get_data(lines[i]);
    end
    for (int s = 0; s < NumSlices; s++) begin
      reserved[s] = 0;
      rsv_blocked_q[s] <= 1'b0;
      active[s] = 1'b0;
    end
    pt_entries <= '0;
    pt_act_valid <= 1'b0;
    pt_deact_valid <= 1'b0;
    error_toks = 0;
    reqs_accepted = 0;
    rsps_accepted = 0;
    u_mem.read_errors = 0;
    u_mem.write_errors = 0;
  endtask

  //----------------------------------------------------------------------------------------------
  // Final checks shared by every test

  task automatic final_checks();
    return_everything();
    order_final();
    foreach (memwaits[k]) begin
      if (memwaits[k] != 0) begin
        fail($sformatf("%0d MEMWAITs to %0d for line %h never answered", memwaits[k],
                       k >> LineAddrW, line_t'(k)));
      end
    end
    for (int s = 0; s < NumSlices; s++) begin
      if (reserved[s] != 0) begin
        fail($sformatf("%0d credits still reserved toward %0d", reserved[s], s));
      end
    end
    if (u_mem.order_violations != 0) begin
      fail("a take was issued while a write to its line was open");
    end
    if (u_mem.protocol_errors != 0) begin
      fail("memory model saw AXI protocol errors");
    end
    if ((error_toks != u_mem.read_errors) || (rd_err_log.size() != u_mem.read_errors)) begin
      fail($sformatf("%0d read errors, %0d error TOKs, %0d logged", u_mem.read_errors,
                     error_toks, rd_err_log.size()));
    end
    if (wr_err_log.size() != u_mem.write_errors) begin
      fail($sformatf("%0d write errors, %0d logged", u_mem.write_errors, wr_err_log.size()));
    end
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test %s ran past %0d cycles", test_name, WatchdogCycles);
  end

  initial begin
    int unsigned random_cycles;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "basic";
    end
    if (!$value$plusargs("REPLY_SLOTS=%d", reply_slots)) begin
      reply_slots = 4;
    end
    if (!$value$plusargs("CYCLES=%d", random_cycles)) begin
      random_cycles = 20000;
    end
    trace = $test$plusargs("TRACE");
    build_lines();
    cycle = 0;
    rst_ni = 1'b0;
    mem_ready = 1'b0;
    pt_entries = '0;
    pt_act_valid = 1'b0;
    pt_act_slice = '0;
    pt_deact_valid = 1'b0;
    pt_deact_slice = '0;
    for (int s = 0; s < NumSlices; s++) begin
      credits_free_q[s] = CreditsPerSource;
      slots_used_q = 0;
      reserved[s] = 0;
      rsv_blocked_q[s] = 1'b0;
      credit_delay_min[s] = 1;
      credit_delay_max[s] = 20;
    end
    $display("test %s: home slice %0d, %0d lines, %0d reply slots", test_name, HomeSlice,
             lines.size(), reply_slots);
    tick(5);
    rst_ni = 1'b1;

    // A request waits while memory is not ready, and is served right after
    send_req(REQ_GETS, lines[PoolLines-2], 0);
    tick(30);
    if (reqs_accepted != 0) begin
      fail("request accepted before memory ready");
    end
    @(negedge clk);
    mem_ready = 1'b1;
    begin
      rsp_pkt_t packet;
      wait_push(0, lines[PoolLines-2], RSP_TOK, packet, 0);
    end

    case (test_name)
      "basic": test_basic();
      "filter_race": test_filter_race();
      "read_error": test_read_error();
      "write_error": test_write_error();
      "persistent": test_persistent();
      "handoff": test_handoff();
      "depth": test_depth();
      "order": test_order(1'b0);
      "order_blocked": test_order(1'b1);
      "random": test_random(random_cycles);
      "reset": test_reset();
      "memwait_order": test_memwait_order();
      "reply_order": test_reply_order();
      "offer_gap": test_offer_gap();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();

    if (errors == 0) begin
      $display("TEST PASSED: %s after %0d cycles", test_name, cycle);
    end else begin
      $display("TEST FAILED: %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
