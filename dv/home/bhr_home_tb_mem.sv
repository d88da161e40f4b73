// AXI memory model with token metadata

module bhr_home_tb_mem
  import bhr_pkg::*;
  import bhr_home_tb_pkg::*;
#(
  parameter int unsigned Latency = MemLatency
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  input  logic                awvalid_i,
  output logic                awready_o,
  input  logic [AxiIdW-1:0]   awid_i,
  input  addr_t               awaddr_i,
  input  logic [7:0]          awlen_i,
  input  logic [2:0]          awsize_i,
  input  logic [1:0]          awburst_i,
  input  axi_user_t           awuser_i,

  input  logic                wvalid_i,
  output logic                wready_o,
  input  logic [AxiDataW-1:0] wdata_i,
  input  logic [AxiStrbW-1:0] wstrb_i,
  input  logic                wlast_i,

  output logic                bvalid_o,
  input  logic                bready_i,
  output logic [AxiIdW-1:0]   bid_o,
  output axi_resp_e           bresp_o,

  input  logic                arvalid_i,
  output logic                arready_o,
  input  logic [AxiIdW-1:0]   arid_i,
  input  addr_t               araddr_i,
  input  logic [7:0]          arlen_i,
  input  logic [2:0]          arsize_i,
  input  logic [1:0]          arburst_i,

  output logic                rvalid_o,
  input  logic                rready_i,
  output logic [AxiIdW-1:0]   rid_o,
  output logic [AxiDataW-1:0] rdata_o,
  output axi_resp_e           rresp_o,
  output logic                rlast_o,
  output axi_user_t           ruser_o
);

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t             line;
    longint unsigned   due;
    bit                started;
    int unsigned       beat;
    axi_user_t         user;
    axi_resp_e         resp;
    line_data_t        data;
  } read_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t             line;
    int unsigned       beats;
    int unsigned       received;
    axi_user_t         user;
    line_data_t        data;
    line_mask_t        strobes;
  } write_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t             line;
    longint unsigned   due;
    axi_resp_e         resp;
  } response_t;

  // Knobs set by the test
  int unsigned stall_percent = 0;
  int unsigned latency_spread = 0;
  int unsigned read_error_percent = 0;
  int unsigned write_error_percent = 0;
  int unsigned forced_read_errors[line_t];
  int unsigned forced_write_errors[line_t];

  // Memory state
  axi_user_t meta[line_t];
  line_data_t contents[line_t];
  int unsigned writes_open[line_t];
  bit read_ids_open[int unsigned];

  // Statistics
  int unsigned reads_done = 0;
  int unsigned writes_done = 0;
  int unsigned read_errors = 0;
  int unsigned write_errors = 0;
  int unsigned order_violations = 0;
  int unsigned protocol_errors = 0;

  line_t b_line;
  read_t reads[$];
  write_t writes[$];
  response_t responses[$];
  longint unsigned now;

  function automatic axi_user_t get_meta(line_t line);
    if (meta.exists(line)) begin
      return meta[line];
    end
    return '{owner: 1'b1, count: token_cnt_t'(Tokens)};
  endfunction

  function automatic line_data_t get_data(line_t line);
    if (contents.exists(line)) begin
      return contents[line];
    end
    return initial_data(line);
  endfunction

  function automatic int unsigned open_writes(line_t line);
    if (writes_open.exists(line)) begin
      return writes_open[line];
    end
    return 0;
  endfunction

  function automatic bit stall();
    return ($urandom_range(99) < stall_percent);
  endfunction

  function automatic void report(string text);
    protocol_errors++;
    $error("memory model: %s", text);
  endfunction

  // Take a forced or random error for this line
  function automatic bit pick_error(ref int unsigned forced[line_t], input line_t line,
                                    input int unsigned percent);
    if (forced.exists(line) && (forced[line] > 0)) begin
      forced[line]--;
      return 1'b1;
    end
    return ($urandom_range(99) < percent);
  endfunction

  // Previous cycle's requests, for stability checks
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic [AxiIdW+AddrW-1:0] ar_payload_q;
  logic [AxiIdW+AddrW+AxiUserW+8-1:0] aw_payload_q;
  logic [AxiDataW+AxiStrbW:0] w_payload_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Reset drops every transaction and hands all tokens back to memory
      reads.delete();
      writes.delete();
      responses.delete();
      writes_open.delete();
      read_ids_open.delete();
      meta.delete();
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= AXI_RESP_OKAY;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= AXI_RESP_OKAY;
      rlast_o   <= 1'b0;
      ruser_o   <= '0;
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
      now = 0;
    end else begin
      now++;

      // Valid and payload hold until accepted
      if (ar_wait_q && !(arvalid_i && ({arid_i, araddr_i} == ar_payload_q))) begin
        report("AR valid dropped or payload changed before ready");
      end
      if (aw_wait_q
          && !(awvalid_i && ({awid_i, awaddr_i, awuser_i, awlen_i} == aw_payload_q))) begin
        report("AW valid dropped or payload changed before ready");
      end
      if (w_wait_q && !(wvalid_i && ({wdata_i, wstrb_i, wlast_i} == w_payload_q))) begin
        report("W valid dropped or payload changed before ready");
      end
      ar_wait_q <= arvalid_i && !arready_o;
      aw_wait_q <= awvalid_i && !awready_o;
      w_wait_q <= wvalid_i && !wready_o;
      ar_payload_q <= {arid_i, araddr_i};
      aw_payload_q <= {awid_i, awaddr_i, awuser_i, awlen_i};
      w_payload_q <= {wdata_i, wstrb_i, wlast_i};

      // Read address: a take while a write to the line is open breaks the contract
      if (arvalid_i && arready_o) begin
        read_t read;
        if ((arlen_i != 8'd1) || (arsize_i != 3'd6) || (arburst_i != 2'b01)
            || (araddr_i[LineOffsetW-1:0] != '0)) begin
          report($sformatf("bad AR burst len %0d size %0d burst %0d addr %h", arlen_i, arsize_i,
                           arburst_i, araddr_i));
        end
        if (read_ids_open.exists(int'(arid_i))) begin
          report($sformatf("AR id %0d reused while open", arid_i));
        end
        read_ids_open[int'(arid_i)] = 1'b1;
        read.id = arid_i;
        read.line = addr_line(araddr_i);
        read.due = now + Latency;
        if (latency_spread > 0) begin
          read.due += $urandom_range(latency_spread);
        end
        read.started = 1'b0;
        read.beat = 0;
        read.user = '0;
        read.resp = AXI_RESP_OKAY;
        read.data = '0;
        if (open_writes(read.line) > 0) begin
          order_violations++;
          $error("memory model: take of line %h while %0d writes to it are open", read.line,
                 open_writes(read.line));
        end
        // The take happens on acceptance, so a later write stays at memory
        read.started = 1'b1;
        read.data = get_data(read.line);
        if (pick_error(forced_read_errors, read.line, read_error_percent)) begin
          read.resp = AXI_RESP_SLVERR;
          read_errors++;
        end else begin
          read.user = get_meta(read.line);
          meta[read.line] = '0;
        end
        reads.push_back(read);
      end

      // Read data: due reads interleave beat by beat in random order
      if (rvalid_o && rready_i) begin
        rvalid_o <= 1'b0;
      end
      if (!rvalid_o || rready_i) begin
        int candidates[$];
        candidates.delete();
        foreach (reads[i]) begin
          if (reads[i].due <= now) begin
            candidates.push_back(i);
          end
        end
        if ((candidates.size() > 0) && !stall()) begin
          int pick;
          pick = candidates[$urandom_range(candidates.size() - 1)];
          rvalid_o <= 1'b1;
          rid_o <= reads[pick].id;
          rdata_o <= reads[pick].data[reads[pick].beat*AxiDataW+:AxiDataW];
          rresp_o <= reads[pick].resp;
          ruser_o <= reads[pick].user;
          rlast_o <= (reads[pick].beat == 1);
          reads[pick].beat++;
          if (reads[pick].beat == 2) begin
            read_ids_open.delete(int'(reads[pick].id));
            reads.delete(pick);
            reads_done++;
          end
        end
      end

      // Write address
      if (awvalid_i && awready_o) begin
        write_t write;
        if ((awlen_i > 8'd1) || (awsize_i != 3'd6) || (awburst_i != 2'b01)
            || (awaddr_i[LineOffsetW-1:0] != '0)) begin
          report($sformatf("bad AW burst len %0d size %0d addr %h", awlen_i, awsize_i, awaddr_i));
        end
        if (awuser_i.count > token_cnt_t'(Tokens)) begin
          report($sformatf("AW carries %0d tokens", awuser_i.count));
        end
        write.id = awid_i;
        write.line = addr_line(awaddr_i);
        write.beats = int'(awlen_i) + 1;
        write.received = 0;
        write.user = awuser_i;
        write.data = '0;
        write.strobes = '0;
        writes.push_back(write);
        writes_open[write.line] = open_writes(write.line) + 1;
      end

      // Write data, in address order; the write lands with its last beat
      if (wvalid_i && wready_o) begin
        if (writes.size() == 0) begin
          report("W beat without an address");
        end else begin
          int unsigned beat;
          beat = writes[0].received;
          if (wlast_i != (beat + 1 == writes[0].beats)) begin
            report($sformatf("WLAST wrong on beat %0d of %0d", beat, writes[0].beats));
          end
          if ((writes[0].beats == 1) && (wstrb_i != '0)) begin
            report("token-only return with strobes set");
          end
          for (int byte_index = 0; byte_index < AxiStrbW; byte_index++) begin
            if (wstrb_i[byte_index]) begin
              writes[0].data[(beat*AxiStrbW+byte_index)*8+:8] = wdata_i[byte_index*8+:8];
              writes[0].strobes[beat*AxiStrbW+byte_index] = 1'b1;
            end
          end
          writes[0].received++;
          if (writes[0].received == writes[0].beats) begin
            response_t response;
            axi_user_t current;
            current = get_meta(writes[0].line);
            if (current.owner && writes[0].user.owner) begin
              report($sformatf("second owner token written to line %h", writes[0].line));
            end
            if (int'(current.count) + int'(writes[0].user.count) > int'(Tokens)) begin
              report($sformatf("line %h would hold %0d tokens", writes[0].line,
                               int'(current.count) + int'(writes[0].user.count)));
            end
            current.count = current.count + writes[0].user.count;
            current.owner = current.owner | writes[0].user.owner;
            meta[writes[0].line] = current;
            // Merge the strobed bytes into the contents as they are now
            begin
              line_data_t merged;
              merged = get_data(writes[0].line);
              for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
                if (writes[0].strobes[byte_index]) begin
                  merged[byte_index*8+:8] = writes[0].data[byte_index*8+:8];
                end
              end
              contents[writes[0].line] = merged;
            end
            response.id = writes[0].id;
            response.line = writes[0].line;
            response.due = now + Latency;
            response.resp = AXI_RESP_OKAY;
            if (pick_error(forced_write_errors, writes[0].line, write_error_percent)) begin
              response.resp = AXI_RESP_SLVERR;
              write_errors++;
            end
            responses.push_back(response);
            writes.pop_front();
          end
        end
      end

      // Write responses, any due one
      if (bvalid_o && bready_i) begin
        bvalid_o <= 1'b0;
        writes_open[b_line] = open_writes(b_line) - 1;
      end
      if (!bvalid_o || bready_i) begin
        int candidates[$];
        candidates.delete();
        foreach (responses[i]) begin
          if (responses[i].due <= now) begin
            candidates.push_back(i);
          end
        end
        if ((candidates.size() > 0) && !stall()) begin
          int pick;
          pick = candidates[$urandom_range(candidates.size() - 1)];
          bvalid_o <= 1'b1;
          bid_o <= responses[pick].id;
          bresp_o <= responses[pick].resp;
          b_line = responses[pick].line;
          responses.delete(pick);
          writes_done++;
        end
      end

      // Random backpressure
      arready_o <= !stall();
      awready_o <= !stall();
      wready_o <= (writes.size() > 0) && !stall();
    end
  end

  // Outstanding work, for the drain at the end of a test
  function automatic bit idle();
    return (reads.size() == 0) && (writes.size() == 0) && (responses.size() == 0)
           && !rvalid_o && !bvalid_o;
  endfunction

endmodule
