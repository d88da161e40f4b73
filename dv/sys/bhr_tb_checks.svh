// Port checkers, ring token snoop and cover points

  // Count a cover point by name
  int unsigned cover_hits[string];

  function automatic void cover_hit(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  // Nothing is accepted or issued before the device-wide memory-ready
  always @(posedge clk) begin
    if (!mem_ready) begin
      for (int s = 0; s < NumSlices; s++) begin
        if (req_ready[s] === 1'b1) begin
          tb_fail($sformatf("slice %0d: xbar_req_ready_o high before memory-ready", s));
        end
        if (rsp_valid[s] === 1'b1) begin
          tb_fail($sformatf("slice %0d: xbar_rsp_valid_o high before memory-ready", s));
        end
        if (arvalid[s/2][s%2] === 1'b1 || awvalid[s/2][s%2] === 1'b1 ||
            wvalid[s/2][s%2] === 1'b1) begin
          tb_fail($sformatf("slice %0d: AXI request before memory-ready", s));
        end
        if (rready[s/2][s%2] === 1'b1 || bready[s/2][s%2] === 1'b1) begin
          tb_fail($sformatf("slice %0d: RREADY or BREADY high before memory-ready", s));
        end
        if (cw_req_out[s].valid === 1'b1 || ccw_req_out[s].valid === 1'b1 ||
            cw_rsp_out[s].valid === 1'b1 || ccw_rsp_out[s].valid === 1'b1 ||
            cw_crd_out[s].valid === 1'b1 || ccw_crd_out[s].valid === 1'b1) begin
          tb_fail($sformatf("slice %0d: ring flit injected before memory-ready", s));
        end
      end
    end
  end

  // Add the tokens of one response flit to the snoop totals
  int snoop_tokens[line_t];
  int snoop_owners[line_t];

  function automatic void snoop_rsp(ring_rsp_t f, string where);
    // Count each packet once, at its head slot (every packet takes a whole slot pair)
    if (f.valid !== 1'b1 || f.pair_head !== 1'b1 || f.hdr.kind != RSP_TOK) return;
    if (f.hdr.count > Tokens) begin
      tb_fail($sformatf("%s: TOK for line %h carries %0d tokens", where, f.hdr.line, f.hdr.count));
    end
    // A clean owner may go back to the home without data, because memory's copy is current
    if (f.hdr.owner && !f.hdr.has_data && (f.hdr.agent == AGENT_CACHE || f.hdr.dirty)) begin
      tb_fail($sformatf("%s: owner token for line %h travels to slice %0d without data", where,
                        f.hdr.line, f.hdr.dest));
    end
    if (f.hdr.owner && f.hdr.count == '0) begin
      tb_fail($sformatf("%s: owner token for line %h with a count of 0", where, f.hdr.line));
    end
    if (!snoop_tokens.exists(f.hdr.line)) begin
      snoop_tokens[f.hdr.line] = 0;
      snoop_owners[f.hdr.line] = 0;
    end
    snoop_tokens[f.hdr.line] += int'(f.hdr.count);
    snoop_owners[f.hdr.line] += int'(f.hdr.owner);
    if (f.hdr.memory) cover_hit("tok_from_memory");
    if (f.hdr.error) cover_hit("tok_error");
    if (f.hdr.owner && f.hdr.dirty) cover_hit("tok_owner_dirty");
  endfunction

  // Every cycle: memory tokens plus tokens in flight on the rings never exceed T per line
  always @(posedge clk) begin
    if (mem_ready) begin
      axi_user_t meta;
      snoop_tokens.delete();
      snoop_owners.delete();
      for (int s = 0; s < NumSlices; s++) begin
        snoop_rsp(cw_rsp_out[s], "cw ring");
        snoop_rsp(ccw_rsp_out[s], "ccw ring");
      end
      for (int c = 0; c < NumChiplets; c++) begin
        for (int k = 0; k < D2dStages; k++) begin
          snoop_rsp(cw_rsp_d2d[c][k], "cw crossing");
          snoop_rsp(ccw_rsp_d2d[c][k], "ccw crossing");
        end
      end
      foreach (snoop_tokens[line]) begin
        meta = meta_read(line);
        if (snoop_tokens[line] + int'(meta.count) > Tokens) begin
          tb_fail($sformatf("line %h: %0d tokens at memory and %0d on the rings (T=%0d)", line,
                            meta.count, snoop_tokens[line], Tokens));
        end
        if (snoop_owners[line] + int'(meta.owner) > 1) begin
          tb_fail($sformatf("line %h: %0d owner tokens between memory and the rings", line,
                            snoop_owners[line] + int'(meta.owner)));
        end
      end
    end
  end

  // Persistent requests seen on the rings, by requester
  bit    pers_active[NumSlices];
  line_t pers_line  [NumSlices];

  function automatic void snoop_req(ring_req_t f);
    int r;
    if (f.valid !== 1'b1) return;
    r = int'(f.msg.requester);
    case (f.msg.kind)
      REQ_GETS: cover_hit(f.msg.attempt == '0 ? "gets_first_attempt" : "gets_retry");
      REQ_GETX: cover_hit(f.msg.attempt == '0 ? "getx_first_attempt" : "getx_retry");
      REQ_PACT: begin
        if (!pers_active[r] || pers_line[r] != f.msg.line) begin
          cover_hit("pact");
          for (int o = 0; o < NumSlices; o++) begin
            if (o != r && pers_active[o] && pers_line[o] == f.msg.line) begin
              cover_hit("two_persistent_same_line");
            end
          end
        end
        pers_active[r] = 1'b1;
        pers_line[r] = f.msg.line;
      end
      REQ_PDEACT: begin
        if (pers_active[r]) cover_hit("pdeact");
        pers_active[r] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  // Ring requests at every stop output (transient counts include each hop)
  always @(posedge clk) begin
    if (mem_ready) begin
      for (int s = 0; s < NumSlices; s++) begin
        snoop_req(cw_req_out[s]);
        snoop_req(ccw_req_out[s]);
        if (cw_rsp_out[s].valid === 1'b1 && cw_rsp_out[s].hdr.kind == RSP_MEMWAIT) begin
          cover_hit("memwait");
        end
        if (cw_rsp_out[s].valid === 1'b1 && cw_rsp_out[s].hdr.kind == RSP_MEMDONE) begin
          cover_hit("memdone");
        end
      end
    end else begin
      for (int s = 0; s < NumSlices; s++) pers_active[s] = 1'b0;
    end
  end

  // Port events
  always @(posedge clk) begin
    if (mem_ready) begin
      for (int s = 0; s < NumSlices; s++) begin
        if (req_valid[s] && req_ready[s] === 1'b0) cover_hit("xbar_req_backpressure");
        if (rsp_valid[s] === 1'b1 && !rsp_ready[s]) cover_hit("xbar_rsp_backpressure");
        if (awvalid[s/2][s%2] === 1'b1 && awready[s/2][s%2]) begin
          cover_hit(awlen[s/2][s%2] == 8'd0 ? "axi_token_only_write" : "axi_writeback");
        end
        if (arvalid[s/2][s%2] === 1'b1 && !arready[s/2][s%2]) cover_hit("axi_ar_backpressure");
        if (rvalid[s/2][s%2] && rready[s/2][s%2] === 1'b1 && rresp[s/2][s%2] != AXI_RESP_OKAY) begin
          cover_hit("axi_read_error");
        end
        if (bvalid[s/2][s%2] && bready[s/2][s%2] === 1'b1 && bresp[s/2][s%2] != AXI_RESP_OKAY) begin
          cover_hit("axi_write_error");
        end
        if (outstanding[s] > NumMshrs) cover_hit("more_than_64_outstanding");
        if (irq[s] === 1'b1) cover_hit("irq");
      end
    end
  end

`ifndef BHR_TB_NO_SVA
  // Cover properties on the ports of slice 0 and its memory
  cov_req_stall: cover property (@(posedge clk) disable iff (!mem_ready)
    req_valid[0] && !req_ready[0]);
  cov_rsp_stall: cover property (@(posedge clk) disable iff (!mem_ready)
    rsp_valid[0] && !rsp_ready[0]);
  cov_token_only: cover property (@(posedge clk) disable iff (!mem_ready)
    awvalid[0][0] && awready[0][0] && awlen[0][0] == 8'd0);
  cov_writeback: cover property (@(posedge clk) disable iff (!mem_ready)
    awvalid[0][0] && awready[0][0] && awlen[0][0] == 8'd1);
  cov_read_error: cover property (@(posedge clk) disable iff (!mem_ready)
    rvalid[0][0] && rready[0][0] && rresp[0][0] != AXI_RESP_OKAY);
  cov_irq: cover property (@(posedge clk) disable iff (!mem_ready) irq[0]);
`endif

  // Watchdog and end of test
  longint unsigned watchdog = 200000;
  string test_name;

  function automatic void finish_test(bit completed);
    $display("SUMMARY test=%s cycles=%0d errors=%0d model_checks=%0d txns=%0d worst_latency=%0d",
             test_name, tb_cycle, tb_errors, model_checks, txn_count, worst_latency);
    $display("SUMMARY axi reads=%0d writes=%0d token_only=%0d read_errors=%0d write_errors=%0d",
             stat_reads, stat_writes, stat_token_only, stat_read_errors, stat_write_errors);
    $display("SUMMARY axi most reads in flight at one controller=%0d", stat_reads_in_flight);
    report_request_bound();
    report_home_watch();
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    if (completed && tb_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("test %s failed with %0d errors", test_name, tb_errors);
    end
    $finish;
  endfunction

  always @(posedge clk) begin
    if (tb_cycle >= watchdog) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", watchdog));
      finish_test(1'b0);
    end
    if (tb_errors > tb_error_limit) begin
      finish_test(1'b0);
    end
  end
