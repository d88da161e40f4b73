// Crossbar models, one request queue per slice port

  bhr_tb_txn   port_q  [NumSlices][$];
  bhr_tb_txn   head    [NumSlices];
  bhr_tb_txn   id_table[NumSlices][MaxIds];
  int unsigned next_id [NumSlices];
  int unsigned txn_count;
  int unsigned rsp_stall = 0;
  bit          rsp_hold[NumSlices];
  int unsigned offer_limit = 0;
  int unsigned outstanding[NumSlices];
  int unsigned max_outstanding[NumSlices];
  int unsigned model_checks;
  longint      worst_latency;

  // Slice of the chiplet that serves the line (same parity as the line's home)
  function automatic int route(int chiplet, addr_t addr);
    return int'(cache_slice(chiplet_id_t'(chiplet), addr_line(addr)));
  endfunction

  // Queue an operation; a release or acquire goes to both slices of the chiplet
  function automatic bhr_tb_txn issue(int chiplet, int stream, xbar_op_e op, scope_e scope,
                                      addr_t addr, sector_mask_t mask, sector_data_t data);
    bhr_tb_txn t;
    int slice;
    t = new(txn_count);
    txn_count++;
    t.chiplet = chiplet;
    t.stream = stream;
    t.req = '0;
    t.req.op = op;
    t.req.scope = scope;
    t.req.addr = addr;
    t.req.mask = mask;
    t.req.data = data;
    t.t_issue = longint'(tb_cycle);
    if (op == OP_RELEASE || op == OP_ACQUIRE) begin
      t.targets = 2'b11;
      port_q[2*chiplet].push_back(t);
      port_q[2*chiplet+1].push_back(t);
    end else begin
      slice = route(chiplet, addr);
      t.targets = (slice % 2 == 0) ? 2'b01 : 2'b10;
      port_q[slice].push_back(t);
    end
    return t;
  endfunction

  // Queue a request with raw fields, used for malformed requests and atomics
  function automatic bhr_tb_txn issue_raw(int chiplet, xbar_req_t raw, bit expect_error);
    bhr_tb_txn t;
    int slice;
    t = new(txn_count);
    txn_count++;
    t.chiplet = chiplet;
    t.req = raw;
    t.expect_error = expect_error;
    t.check_value = 1'b0;
    t.t_issue = longint'(tb_cycle);
    slice = route(chiplet, raw.addr);
    t.targets = (slice % 2 == 0) ? 2'b01 : 2'b10;
    port_q[slice].push_back(t);
    return t;
  endfunction

  // Register an accepted request with the reference model
  function automatic void accept(int s);
    bhr_tb_txn t;
    int p;
    t = head[s];
    p = s % 2;
    t.accepted[p] = 1'b1;
    t.t_accept[p] = longint'(tb_cycle);
    void'(port_q[s].pop_front());
    head[s] = null;
    outstanding[s]++;
    if (outstanding[s] > max_outstanding[s]) max_outstanding[s] = outstanding[s];
    if (t.expect_error) return;
    case (t.req.op)
      OP_STORE: begin
        bhr_model_store(int'(t.handle), t.chiplet, s, int'(t.req.scope),
                        longint'({t.req.addr[AddrW-1:SectorOffsetW], 6'd0}), t.req.mask,
                        t.req.data, longint'(tb_cycle));
      end
      OP_LOAD: bhr_model_load_accept(int'(t.handle), longint'(tb_cycle));
      OP_RELEASE: begin
        bhr_model_release_accept(int'(t.handle), s, int'(t.req.scope), longint'(tb_cycle));
      end
      OP_ATOMIC: begin
        if (t.model_atomic) begin
          atomic_accepted(t);
        end else begin
          bhr_model_taint_line(longint'(addr_line(t.req.addr)));
          line_tainted[addr_line(t.req.addr)] = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // Match a response to its request, check it and pass it to the model
  function automatic void respond(int s);
    bhr_tb_txn t;
    xbar_rsp_t r;
    int p;
    int bad;
    line_t line;
    r = rsp[s];
    p = s % 2;
    t = id_table[s][r.id];
    if (t == null) begin
      tb_fail($sformatf("slice %0d: response for id %0d, which has no request", s, r.id));
      return;
    end
    id_table[s][r.id] = null;
    outstanding[s]--;
    line = addr_line(t.req.addr);
    t.answered[p] = 1'b1;
    t.t_response[p] = longint'(tb_cycle);
    if (r.op != t.req.op) begin
      tb_fail($sformatf("slice %0d id %0d: response op %0d for request op %0d", s, r.id, r.op,
                        t.req.op));
    end
    t.error = t.error | r.error;
    if (t.req.op == OP_LOAD || t.req.op == OP_ATOMIC) t.rdata = r.data;

    // Data is zero except for loads and the operand lanes of atomics
    if (!r.error && t.req.op != OP_LOAD) begin
      sector_data_t allowed;
      allowed = '0;
      if (t.req.op == OP_ATOMIC) begin
        allowed[t.req.addr[SectorOffsetW-1:0]*8+:32] = '1;
        if (t.req.amo_size == AMO_SIZE_64) allowed[t.req.addr[SectorOffsetW-1:0]*8+:64] = '1;
      end
      if ((r.data & ~allowed) != '0) begin
        tb_fail($sformatf("slice %0d id %0d: op %0d answered with nonzero data outside its lanes", s,
                          r.id, t.req.op));
      end
    end

    // Error responses
    if (t.expect_error) begin
      if (!r.error || r.data != '0) begin
        tb_fail($sformatf("slice %0d id %0d: malformed request answered with error %0d data %0s",
                          s, r.id, r.error, (r.data == '0) ? "zero" : "nonzero"));
      end
    end else if (r.error) begin
      if (t.req.op == OP_RELEASE ? line_tainted.num() == 0 : !line_tainted.exists(line)) begin
        tb_fail($sformatf("slice %0d id %0d: error response (op %0d line %h) with no memory error",
                          s, r.id, t.req.op, line));
      end
    end

    // Reference model
    if (!t.expect_error) begin
      case (t.req.op)
        OP_LOAD: begin
          if (t.check_value && !r.error && atomics_open(line)) begin
            defer_check(t, p, r.data);
          end else if (t.check_value && !r.error) begin
            bad = bhr_model_load_check(int'(t.handle), t.chiplet,
                                       longint'({t.req.addr[AddrW-1:SectorOffsetW], 6'd0}),
                                       t.t_accept[p], longint'(tb_cycle), r.data, int'(r.error));
            model_checks++;
            if (bad != 0) begin
              tb_fail($sformatf("slice %0d id %0d: load of %h from chiplet %0d returned a value the model does not allow",
                                s, r.id, t.req.addr, t.chiplet));
            end
          end else begin
            bhr_model_load_drop(int'(t.handle));
          end
        end
        OP_STORE: bhr_model_store_ack(int'(t.handle), longint'(tb_cycle), int'(r.error));
        OP_RELEASE: bhr_model_release_done(int'(t.handle), s, longint'(tb_cycle), int'(r.error));
        OP_ATOMIC: if (t.model_atomic) atomic_answered(t, p, r.data, r.error);
        default: ;
      endcase
    end

    if ((t.answered & t.targets) == t.targets) begin
      t.done = 1'b1;
      t.t_done = longint'(tb_cycle);
      if (t.latency() > worst_latency) worst_latency = t.latency();
    end
  endfunction

  // Present the next request of a port once it has a free id
  function automatic void present(int s);
    bhr_tb_txn t;
    int unsigned id;
    if (head[s] != null || port_q[s].size() == 0) return;

    // Hold a request back while the port has offer_limit requests open, if a limit is set
    if (offer_limit != 0 && outstanding[s] >= offer_limit) return;
    t = port_q[s][0];
    for (int unsigned k = 0; k < MaxIds; k++) begin
      id = (next_id[s] + k) % MaxIds;
      if (id_table[s][id] == null) begin
        id_table[s][id] = t;
        next_id[s] = (id + 1) % MaxIds;
        t.id[s%2] = xbar_id_t'(id);
        head[s] = t;
        req[s] <= '{op: t.req.op, scope: t.req.scope, addr: t.req.addr, mask: t.req.mask,
                    data: t.req.data, id: xbar_id_t'(id), amo_op: t.req.amo_op,
                    amo_size: t.req.amo_size};
        req_valid[s] <= 1'b1;
        return;
      end
    end
  endfunction

  // Port process
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSlices; s++) begin
        req_valid[s] <= 1'b0;
        rsp_ready[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        if (req_valid[s] && req_ready[s] === 1'b1) begin
          accept(s);
          req_valid[s] <= 1'b0;
        end
        if (rsp_valid[s] === 1'b1 && rsp_ready[s]) begin
          respond(s);
        end
        present(s);
        rsp_ready[s] <= ($urandom_range(99) >= rsp_stall) && !rsp_hold[s];
      end
    end
  end

  // Drop every queued and outstanding request (device reset)
  function automatic void flush_ports();
    for (int s = 0; s < NumSlices; s++) begin
      for (int i = 0; i < port_q[s].size(); i++) begin
        port_q[s][i].dropped = 1'b1;
      end
      port_q[s].delete();
      head[s] = null;
      for (int unsigned id = 0; id < MaxIds; id++) begin
        if (id_table[s][id] != null) begin
          id_table[s][id].dropped = 1'b1;
          id_table[s][id] = null;
        end
      end
      outstanding[s] = 0;
    end
  endfunction

  // Blocking helpers
  task automatic wait_txn(bhr_tb_txn t);
    while (!t.done && !t.dropped) @(posedge clk);
  endtask

  task automatic wait_all(ref bhr_tb_txn list[$]);
    foreach (list[i]) wait_txn(list[i]);
  endtask

  task automatic do_load(int chiplet, addr_t addr, scope_e scope, output sector_data_t data);
    bhr_tb_txn t;
    t = issue(chiplet, 0, OP_LOAD, scope, addr, '0, '0);
    wait_txn(t);
    data = t.rdata;
  endtask

  task automatic do_store(int chiplet, addr_t addr, scope_e scope, sector_mask_t mask,
                          sector_data_t data);
    bhr_tb_txn t;
    t = issue(chiplet, 0, OP_STORE, scope, addr, mask, data);
    wait_txn(t);
  endtask

  task automatic do_release(int chiplet, scope_e scope, output bhr_tb_txn t);
    t = issue(chiplet, 0, OP_RELEASE, scope, '0, '0, '0);
    wait_txn(t);
  endtask

  task automatic do_acquire(int chiplet, scope_e scope);
    bhr_tb_txn t;
    t = issue(chiplet, 0, OP_ACQUIRE, scope, '0, '0, '0);
    wait_txn(t);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Random payloads
  function automatic sector_data_t random_data();
    sector_data_t d;
    for (int i = 0; i < SectorBits / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic sector_mask_t random_mask();
    sector_mask_t m;
    case ($urandom_range(3))
      0: m = '1;
      1: m = {$urandom, $urandom};
      2: m = sector_mask_t'(64'hff) << (8 * $urandom_range(7));
      default: m = {$urandom, $urandom} & {$urandom, $urandom};
    endcase
    if (m == '0) m[0] = 1'b1;
    return m;
  endfunction

  // Register access, one transfer at a time per slice
  task automatic apb_access(int s, bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata,
                            output logic [ApbDataW-1:0] rdata_out, output logic slverr);
    psel[s] <= 1'b1;
    penable[s] <= 1'b0;
    pwrite[s] <= write;
    paddr[s] <= addr;
    pwdata[s] <= wdata;
    @(posedge clk);
    penable[s] <= 1'b1;
    @(posedge clk);
    while (pready[s] !== 1'b1) begin
      if (tb_cycle > 0 && !rst_n) break;
      @(posedge clk);
    end
    rdata_out = prdata[s];
    slverr = pslverr[s];
    psel[s] <= 1'b0;
    penable[s] <= 1'b0;
  endtask

  task automatic apb_write(int s, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata);
    logic [ApbDataW-1:0] unused;
    logic slverr;
    apb_access(s, 1'b1, addr, wdata, unused, slverr);
    if (slverr !== 1'b0) tb_fail($sformatf("slice %0d: APB write to %h got PSLVERR", s, addr));
  endtask

  task automatic apb_read(int s, logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] value);
    logic slverr;
    apb_access(s, 1'b0, addr, '0, value, slverr);
    if (slverr !== 1'b0) tb_fail($sformatf("slice %0d: APB read of %h got PSLVERR", s, addr));
  endtask

  initial begin
    for (int s = 0; s < NumSlices; s++) begin
      psel[s] = 1'b0;
      penable[s] = 1'b0;
      pwrite[s] = 1'b0;
      paddr[s] = '0;
      pwdata[s] = '0;
      req[s] = '0;
      head[s] = null;
    end
  end
