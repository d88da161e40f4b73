// HBM controller model with token metadata

module bhr_tb_hbm
  import bhr_pkg::*;
  import bhr_tb_pkg::*;
#(
  parameter int unsigned Chiplet = 0,
  parameter int unsigned Latency = HbmLatency
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  output logic                ready_o,

  // Write address, one port per slice of the chiplet
  input  logic                awvalid_i [2],
  output logic                awready_o [2],
  input  logic [AxiIdW-1:0]   awid_i    [2],
  input  addr_t               awaddr_i  [2],
  input  logic [7:0]          awlen_i   [2],
  input  logic [2:0]          awsize_i  [2],
  input  logic [1:0]          awburst_i [2],
  input  axi_user_t           awuser_i  [2],

  // Write data
  input  logic                wvalid_i [2],
  output logic                wready_o [2],
  input  logic [AxiDataW-1:0] wdata_i  [2],
  input  logic [AxiStrbW-1:0] wstrb_i  [2],
  input  logic                wlast_i  [2],

  // Write response
  output logic                bvalid_o [2],
  input  logic                bready_i [2],
  output logic [AxiIdW-1:0]   bid_o    [2],
  output axi_resp_e           bresp_o  [2],

  // Read address
  input  logic                arvalid_i [2],
  output logic                arready_o [2],
  input  logic [AxiIdW-1:0]   arid_i    [2],
  input  addr_t               araddr_i  [2],
  input  logic [7:0]          arlen_i   [2],
  input  logic [2:0]          arsize_i  [2],
  input  logic [1:0]          arburst_i [2],

  // Read data
  output logic                rvalid_o [2],
  input  logic                rready_i [2],
  output logic [AxiIdW-1:0]   rid_o    [2],
  output logic [AxiDataW-1:0] rdata_o  [2],
  output axi_resp_e           rresp_o  [2],
  output logic                rlast_o  [2],
  output axi_user_t           ruser_o  [2]
);

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t             line;
    line_data_t        data;
    axi_user_t         user;
    axi_resp_e         resp;
    longint unsigned   due;
    int unsigned       beat;
  } read_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t             line;
    logic [7:0]        len;
    axi_user_t         user;
  } write_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } beat_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t             line;
    axi_resp_e         resp;
    longint unsigned   due;
  } bresp_t;

  read_t  read_q0[$];
  read_t  read_q1[$];
  write_t aw_q0[$];
  write_t aw_q1[$];
  beat_t  w_q0[$];
  beat_t  w_q1[$];
  bresp_t b_q0[$];
  bresp_t b_q1[$];

  // Writes accepted and not yet answered, per line
  int unsigned write_pending[line_t];

  int unsigned ready_count;

  // Check the address phase of a burst
  function automatic bit check_addr(string chan, int port, addr_t addr, logic [7:0] len,
                                    logic [2:0] size, logic [1:0] burst);
    line_t line;
    bit ok;
    ok = 1'b1;
    line = addr_line(addr);
    if (addr[LineOffsetW-1:0] != '0) begin
      tb_fail($sformatf("hbm%0d %s port %0d: address %h not line aligned", Chiplet, chan, port, addr));
      ok = 1'b0;
    end
    if (size != 3'd6 || burst != 2'b01) begin
      tb_fail($sformatf("hbm%0d %s port %0d: size %0d burst %0d, expected 6 and INCR", Chiplet, chan,
                        port, size, burst));
      ok = 1'b0;
    end
    if (len > 8'd1 || (chan == "AR" && len != 8'd1)) begin
      tb_fail($sformatf("hbm%0d %s port %0d: len %0d not allowed", Chiplet, chan, port, len));
      ok = 1'b0;
    end
    if (int'(home_slice(line)) != 2 * Chiplet + port) begin
      tb_fail($sformatf("hbm%0d %s port %0d: line %h has home slice %0d", Chiplet, chan, port, line,
                        home_slice(line)));
      ok = 1'b0;
    end
    return ok;
  endfunction

  // Take a line: data and tokens leave memory unless the read fails
  function automatic read_t do_read(int port);
    read_t rd;
    line_t line;
    line = addr_line(araddr_i[port]);
    void'(check_addr("AR", port, araddr_i[port], arlen_i[port], arsize_i[port], arburst_i[port]));
    if (write_pending.exists(line) && write_pending[line] != 0) begin
      tb_fail($sformatf("hbm%0d: take of line %h while a write to it is outstanding", Chiplet, line));
    end
    if (awvalid_i[port] && addr_line(awaddr_i[port]) == line) begin
      tb_fail($sformatf("hbm%0d: take of line %h while its write address waits", Chiplet, line));
    end
    rd.id = arid_i[port];
    rd.line = line;
    rd.due = tb_cycle + ((hbm_read_latency != 0) ? hbm_read_latency : Latency) - 1;
    rd.beat = 0;
    stat_reads++;
    if (rd_err_all || (rd_err_left.exists(line) && rd_err_left[line] != 0)) begin
      if (!rd_err_all) begin
        rd_err_left[line]--;
      end
      stat_read_errors++;
      rd.resp = rd_err_decode ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      $display("[%0d] hbm%0d: read of line %h answered with %s", tb_cycle, Chiplet, line,
               rd.resp.name());
      bhr_model_taint_line(longint'(line));
      line_tainted[line] = 1'b1;
      rd.data = '0;
      rd.user = '0;
    end else begin
      rd.resp = AXI_RESP_OKAY;
      rd.data = mem_read(line);
      rd.user = meta_read(line);
      mem_meta[line] = '0;
    end
    return rd;
  endfunction

  // Apply a complete write: tokens always, data unless the write fails
  function automatic bresp_t do_write(int port, write_t aw, beat_t beats[2]);
    bresp_t b;
    axi_user_t meta;
    line_data_t data;
    int unsigned total;
    b.id = aw.id;
    b.line = aw.line;
    b.due = tb_cycle + Latency - 1;
    b.resp = AXI_RESP_OKAY;
    stat_writes++;
    if (wr_err_all || (wr_err_left.exists(aw.line) && wr_err_left[aw.line] != 0)) begin
      if (!wr_err_all) begin
        wr_err_left[aw.line]--;
      end
      stat_write_errors++;
      bhr_model_taint_line(longint'(aw.line));
      line_tainted[aw.line] = 1'b1;
      b.resp = AXI_RESP_SLVERR;
    end
    if (aw.len == 8'd0) begin
      stat_token_only++;
      if (beats[0].strb != '0) begin
        tb_fail($sformatf("hbm%0d: one-beat write to line %h has strobes %h", Chiplet, aw.line,
                          beats[0].strb));
      end
    end

    // Tokens
    meta = meta_read(aw.line);
    total = int'(meta.count) + int'(aw.user.count);
    if (aw.user.owner && aw.user.count == '0) begin
      tb_fail($sformatf("hbm%0d: write to line %h returns the owner with a count of 0", Chiplet,
                        aw.line));
    end
    if (meta.owner && aw.user.owner) begin
      tb_fail($sformatf("hbm%0d: write to line %h returns a second owner token", Chiplet, aw.line));
    end
    if (total > Tokens) begin
      tb_fail($sformatf("hbm%0d: write to line %h brings memory to %0d tokens (T=%0d)", Chiplet,
                        aw.line, total, Tokens));
    end
    meta.count = token_cnt_t'(total);
    meta.owner = meta.owner | aw.user.owner;
    mem_meta[aw.line] = meta;

    // Data under the strobes
    if (b.resp == AXI_RESP_OKAY && aw.len == 8'd1) begin
      data = mem_read(aw.line);
      for (int unsigned k = 0; k < 2; k++) begin
        for (int unsigned i = 0; i < AxiStrbW; i++) begin
          if (beats[k].strb[i]) begin
            data[(k*AxiStrbW+i)*8+:8] = beats[k].data[i*8+:8];
          end
        end
      end
      mem_data[aw.line] = data;
    end
    return b;
  endfunction

  // Drop every transaction and restore the metadata of this chiplet's lines
  task automatic reset_state();
    line_t lines[$];
    read_q0.delete();
    read_q1.delete();
    aw_q0.delete();
    aw_q1.delete();
    w_q0.delete();
    w_q1.delete();
    b_q0.delete();
    b_q1.delete();
    write_pending.delete();
    foreach (mem_meta[line]) begin
      if (int'(home_chiplet(line)) == Chiplet) begin
        lines.push_back(line);
      end
    end
    foreach (lines[i]) begin
      mem_meta.delete(lines[i]);
    end
  endtask

  // Match write data to the oldest write address
  function automatic void match_writes(int port);
    write_t aw;
    beat_t beats[2];
    bresp_t b;
    int unsigned need;
    forever begin
      if (port == 0) begin
        if (aw_q0.size() == 0) break;
        aw = aw_q0[0];
      end else begin
        if (aw_q1.size() == 0) break;
        aw = aw_q1[0];
      end
      need = int'(aw.len) + 1;
      if ((port == 0 ? w_q0.size() : w_q1.size()) < need) break;
      beats[1] = '{default: '0};
      for (int unsigned k = 0; k < need; k++) begin
        beats[k] = (port == 0) ? w_q0.pop_front() : w_q1.pop_front();
        if (beats[k].last != (k == need - 1)) begin
          tb_fail($sformatf("hbm%0d port %0d: WLAST wrong on beat %0d of %0d", Chiplet, port, k,
                            need));
        end
      end
      if (port == 0) void'(aw_q0.pop_front());
      else void'(aw_q1.pop_front());
      b = do_write(port, aw, beats);
      if (port == 0) b_q0.push_back(b);
      else b_q1.push_back(b);
    end
  endfunction

  // Accept, perform and answer
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      ready_o <= 1'b0;
      ready_count <= 0;
      for (int p = 0; p < 2; p++) begin
        awready_o[p] <= 1'b0;
        wready_o[p] <= 1'b0;
        arready_o[p] <= 1'b0;
        bvalid_o[p] <= 1'b0;
        rvalid_o[p] <= 1'b0;
        bid_o[p] <= '0;
        bresp_o[p] <= AXI_RESP_OKAY;
        rid_o[p] <= '0;
        rdata_o[p] <= '0;
        rresp_o[p] <= AXI_RESP_OKAY;
        rlast_o[p] <= 1'b0;
        ruser_o[p] <= '0;
      end
    end else begin
      // Memory-ready a set time after reset
      if (!ready_o) begin
        if (ready_count >= hbm_ready_delay[Chiplet]) begin
          ready_o <= 1'b1;
        end
        ready_count <= ready_count + 1;
      end

      for (int p = 0; p < 2; p++) begin
        read_t rd;
        write_t aw;
        beat_t w;
        bresp_t b;
        bit have_read;
        bit have_b;

        // Handshakes of this edge
        if (arvalid_i[p] && arready_o[p]) begin
          rd = do_read(p);
          if (p == 0) read_q0.push_back(rd);
          else read_q1.push_back(rd);
          if (read_q0.size() + read_q1.size() > stat_reads_in_flight) begin
            stat_reads_in_flight = read_q0.size() + read_q1.size();
          end
        end
        if (awvalid_i[p] && awready_o[p]) begin
          aw.id = awid_i[p];
          aw.line = addr_line(awaddr_i[p]);
          aw.len = awlen_i[p];
          aw.user = awuser_i[p];
          void'(check_addr("AW", p, awaddr_i[p], awlen_i[p], awsize_i[p], awburst_i[p]));
          if (!write_pending.exists(aw.line)) write_pending[aw.line] = 0;
          write_pending[aw.line]++;
          if (p == 0) aw_q0.push_back(aw);
          else aw_q1.push_back(aw);
        end
        if (wvalid_i[p] && wready_o[p]) begin
          w.data = wdata_i[p];
          w.strb = wstrb_i[p];
          w.last = wlast_i[p];
          if (p == 0) w_q0.push_back(w);
          else w_q1.push_back(w);
        end
        match_writes(p);
        if (rvalid_o[p] && rready_i[p]) begin
          if (p == 0) begin
            read_q0[0].beat++;
            if (read_q0[0].beat == 2) void'(read_q0.pop_front());
          end else begin
            read_q1[0].beat++;
            if (read_q1[0].beat == 2) void'(read_q1.pop_front());
          end
        end
        if (bvalid_o[p] && bready_i[p]) begin
          b = (p == 0) ? b_q0.pop_front() : b_q1.pop_front();
          if (write_pending.exists(b.line) && write_pending[b.line] != 0) begin
            write_pending[b.line]--;
          end
        end

        // Ready outputs with random backpressure
        arready_o[p] <= ready_o && ($urandom_range(99) >= hbm_ar_stall);
        awready_o[p] <= ready_o && ($urandom_range(99) >= hbm_aw_stall);
        wready_o[p] <= ready_o && ($urandom_range(99) >= hbm_w_stall);

        // Read data in acceptance order
        have_read = 1'b0;
        if (p == 0 && read_q0.size() != 0) begin
          rd = read_q0[0];
          have_read = 1'b1;
        end
        if (p == 1 && read_q1.size() != 0) begin
          rd = read_q1[0];
          have_read = 1'b1;
        end
        if (have_read && rd.due <= tb_cycle) begin
          rvalid_o[p] <= 1'b1;
          rid_o[p] <= rd.id;
          rdata_o[p] <= rd.data[rd.beat*AxiDataW+:AxiDataW];
          rresp_o[p] <= rd.resp;
          rlast_o[p] <= (rd.beat == 1);
          ruser_o[p] <= rd.user;
        end else begin
          rvalid_o[p] <= 1'b0;
          rlast_o[p] <= 1'b0;
        end

        // Write responses, held back at random only before they are shown
        have_b = 1'b0;
        if (p == 0 && b_q0.size() != 0) begin
          b = b_q0[0];
          have_b = 1'b1;
        end
        if (p == 1 && b_q1.size() != 0) begin
          b = b_q1[0];
          have_b = 1'b1;
        end
        if (have_b && b.due <= tb_cycle && (bvalid_o[p] || $urandom_range(99) >= hbm_b_stall)) begin
          bvalid_o[p] <= 1'b1;
          bid_o[p] <= b.id;
          bresp_o[p] <= b.resp;
        end else begin
          bvalid_o[p] <= 1'b0;
        end
      end
    end
  end

  // A master must not present AXI requests before memory-ready
  always @(posedge clk_i) begin
    if (rst_ni && !ready_o) begin
      for (int p = 0; p < 2; p++) begin
        if (arvalid_i[p] || awvalid_i[p] || wvalid_i[p]) begin
          tb_fail($sformatf("hbm%0d port %0d: AXI request before memory-ready", Chiplet, p));
        end
      end
    end
  end

endmodule
