// Register file testbench

module bhr_regs_tb;
  import bhr_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;
  localparam slice_id_t SliceId = slice_id_t'(NumSlices - 1);

  // Offsets and expected values taken from the register map
  localparam logic [ApbAddrW-1:0] IdAddr = 12'h000;
  localparam logic [ApbAddrW-1:0] ConfigAddr = 12'h004;
  localparam logic [ApbAddrW-1:0] CtrlAddr = 12'h008;
  localparam logic [ApbAddrW-1:0] TimeoutAddr = 12'h00C;
  localparam logic [ApbAddrW-1:0] BackoffAddr = 12'h010;
  localparam logic [ApbAddrW-1:0] StatusAddr = 12'h014;
  localparam logic [ApbAddrW-1:0] IrqStatusAddr = 12'h018;
  localparam logic [ApbAddrW-1:0] IrqEnableAddr = 12'h01C;
  localparam logic [ApbAddrW-1:0] ErrInfoAddr = 12'h020;
  localparam logic [ApbAddrW-1:0] ErrAddrLoAddr = 12'h024;
  localparam logic [ApbAddrW-1:0] ErrAddrHiAddr = 12'h028;

  // Addresses outside the map: misaligned, between registers and past the end
  logic [ApbAddrW-1:0] paddr_list[6] = '{12'h002, 12'h02C, 12'h030, 12'h040, 12'h0FC, 12'hFFC};

  logic clk;
  logic rst_ni;
  int unsigned errors;
  int unsigned checks;

  // APB bus shared by both builds
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;

  // Status and error inputs
  logic mem_ready;
  logic [MshrIdxW:0] mshr_busy;
  wcb_mask_t wcb_valid;
  err_event_t axi_rd_err;
  err_event_t axi_wr_err;
  err_event_t proto_err;
  err_event_t wcb_err;

  // Outputs of the full build (index 0) and the build without options (index 1)
  logic [ApbDataW-1:0] prdata[2];
  logic pready[2];
  logic pslverr[2];
  cfg_t cfg[2];
  logic irq[2];

  bhr_regs #(
      .ATOMICS_EN  (1'b1),
      .PREDICTOR_EN(1'b1)
  ) dut_full (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .slice_id_i   (SliceId),
      .apb_psel_i   (psel),
      .apb_penable_i(penable),
      .apb_pwrite_i (pwrite),
      .apb_paddr_i  (paddr),
      .apb_pwdata_i (pwdata),
      .apb_prdata_o (prdata[0]),
      .apb_pready_o (pready[0]),
      .apb_pslverr_o(pslverr[0]),
      .cfg_o        (cfg[0]),
      .mem_ready_i  (mem_ready),
      .mshr_busy_i  (mshr_busy),
      .wcb_valid_i  (wcb_valid),
      .axi_rd_err_i (axi_rd_err),
      .axi_wr_err_i (axi_wr_err),
      .proto_err_i  (proto_err),
      .wcb_err_i    (wcb_err),
      .irq_o        (irq[0])
  );

  bhr_regs #(
      .ATOMICS_EN  (1'b0),
      .PREDICTOR_EN(1'b0)
  ) dut_bare (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .slice_id_i   (SliceId),
      .apb_psel_i   (psel),
      .apb_penable_i(penable),
      .apb_pwrite_i (pwrite),
      .apb_paddr_i  (paddr),
      .apb_pwdata_i (pwdata),
      .apb_prdata_o (prdata[1]),
      .apb_pready_o (pready[1]),
      .apb_pslverr_o(pslverr[1]),
      .cfg_o        (cfg[1]),
      .mem_ready_i  (mem_ready),
      .mshr_busy_i  (mshr_busy),
      .wcb_valid_i  (wcb_valid),
      .axi_rd_err_i (axi_rd_err),
      .axi_wr_err_i (axi_wr_err),
      .proto_err_i  (proto_err),
      .wcb_err_i    (wcb_err),
      .irq_o        (irq[1])
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: the test did not finish in %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $finish;
  end

  task automatic check(string what, logic [ApbDataW-1:0] got, logic [ApbDataW-1:0] expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got 0x%08h, expected 0x%08h", what, got, expected);
    end
  endtask

  // One APB transfer; returns both builds' read data and error flags
  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata[2],
                     output logic slverr[2]);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    #1;
    for (int b = 0; b < 2; b++) begin
      rdata[b]  = prdata[b];
      slverr[b] = pslverr[b];
      if (pready[b] !== 1'b1) begin
        errors++;
        $error("pready is %b in the access phase", pready[b]);
      end
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Read both builds and compare with the expected values
  task automatic read_check(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected_full,
                            logic [ApbDataW-1:0] expected_bare, string name);
    logic [ApbDataW-1:0] rdata[2];
    logic slverr[2];
    apb(1'b0, addr, '0, rdata, slverr);
    check({name, " (full build)"}, rdata[0], expected_full);
    check({name, " (bare build)"}, rdata[1], expected_bare);
    check({name, " pslverr"}, {30'b0, slverr[1], slverr[0]}, '0);
  endtask

  task automatic write_reg(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
    logic [ApbDataW-1:0] rdata[2];
    logic slverr[2];
    apb(1'b1, addr, data, rdata, slverr);
    check($sformatf("write 0x%03h pslverr", addr), {30'b0, slverr[1], slverr[0]}, '0);
  endtask

  // Pulse one error event for a cycle
  task automatic raise(int unsigned source, err_kind_e kind, line_t line);
    err_event_t event_in;
    event_in.valid = 1'b1;
    event_in.kind  = kind;
    event_in.line  = line;
    @(negedge clk);
    case (source)
      0: axi_rd_err = event_in;
      1: axi_wr_err = event_in;
      2: proto_err = event_in;
      default: wcb_err = event_in;
    endcase
    @(negedge clk);
    axi_rd_err = '0;
    axi_wr_err = '0;
    proto_err = '0;
    wcb_err = '0;
  endtask

  function automatic logic [ApbDataW-1:0] config_value();
    return {8'($clog2(Sets)), 8'(Tokens), 8'(Ways), 8'(SliceId)};
  endfunction

  initial begin
    logic [ApbDataW-1:0] rdata[2];
    logic slverr[2];
    logic [AddrW-1:0] byte_addr;
    line_t line_a;
    line_t line_b;

    errors = 0;
    checks = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    mem_ready = 1'b0;
    mshr_busy = '0;
    wcb_valid = '0;
    axi_rd_err = '0;
    axi_wr_err = '0;
    proto_err = '0;
    wcb_err = '0;
    rst_ni = 1'b0;
    repeat (4) @(negedge clk);

    // Configuration outputs in reset
    check("cfg timeout in reset", 32'(cfg[0].timeout), 32'd96);
    check("cfg backoff in reset", 32'(cfg[0].backoff_mask), 32'h1F);
    check("cfg enables in reset (full)", {30'b0, cfg[0].predictor_en, cfg[0].atomics_en}, 32'h3);
    check("cfg enables in reset (bare)", {30'b0, cfg[1].predictor_en, cfg[1].atomics_en}, 32'h0);
    rst_ni = 1'b1;

    // Reset values
    $display("checking reset values");
    read_check(IdAddr, 32'h4248_0103, 32'h4248_0100, "ID");
    read_check(ConfigAddr, config_value(), config_value(), "CONFIG");
    read_check(CtrlAddr, 32'h3, 32'h0, "CTRL");
    read_check(TimeoutAddr, 32'd96, 32'd96, "TIMEOUT");
    read_check(BackoffAddr, 32'h1F, 32'h1F, "BACKOFF");
    read_check(StatusAddr, 32'h0, 32'h0, "STATUS");
    read_check(IrqStatusAddr, 32'h0, 32'h0, "IRQ_STATUS");
    read_check(IrqEnableAddr, 32'h0, 32'h0, "IRQ_ENABLE");
    read_check(ErrInfoAddr, 32'h0, 32'h0, "ERR_INFO");
    read_check(ErrAddrLoAddr, 32'h0, 32'h0, "ERR_ADDR_LO");
    read_check(ErrAddrHiAddr, 32'h0, 32'h0, "ERR_ADDR_HI");
    check("irq after reset", {30'b0, irq[1], irq[0]}, '0);

    // Read-write registers keep only their fields
    $display("checking read-write registers");
    write_reg(CtrlAddr, 32'hFFFF_FFFC);
    read_check(CtrlAddr, 32'h0, 32'h0, "CTRL cleared");
    check("cfg enables cleared", {30'b0, cfg[0].predictor_en, cfg[0].atomics_en}, 32'h0);
    write_reg(CtrlAddr, 32'h0000_0001);
    read_check(CtrlAddr, 32'h1, 32'h0, "CTRL atomics only");
    check("cfg atomics only", {30'b0, cfg[0].predictor_en, cfg[0].atomics_en}, 32'h1);
    write_reg(CtrlAddr, 32'h0000_0002);
    read_check(CtrlAddr, 32'h2, 32'h0, "CTRL predictor only");
    write_reg(CtrlAddr, 32'hFFFF_FFFF);
    read_check(CtrlAddr, 32'h3, 32'h0, "CTRL set");
    check("cfg enables (bare) stay off", {30'b0, cfg[1].predictor_en, cfg[1].atomics_en}, 32'h0);
    write_reg(TimeoutAddr, 32'hFFFF_F5A5);
    read_check(TimeoutAddr, 32'h5A5, 32'h5A5, "TIMEOUT");
    check("cfg timeout", 32'(cfg[0].timeout), 32'h5A5);
    write_reg(BackoffAddr, 32'hFFFF_FFEA);
    read_check(BackoffAddr, 32'h0A, 32'h0A, "BACKOFF");
    check("cfg backoff", 32'(cfg[0].backoff_mask), 32'h0A);
    write_reg(IrqEnableAddr, 32'hFFFF_FFF5);
    read_check(IrqEnableAddr, 32'h5, 32'h5, "IRQ_ENABLE");

    // Read-only registers ignore writes
    $display("checking read-only registers");
    write_reg(IdAddr, 32'h0);
    write_reg(ConfigAddr, 32'h0);
    write_reg(StatusAddr, 32'hFFFF_FFFF);
    write_reg(ErrAddrLoAddr, 32'hFFFF_FFFF);
    write_reg(ErrAddrHiAddr, 32'hFFFF_FFFF);
    read_check(IdAddr, 32'h4248_0103, 32'h4248_0100, "ID after write");
    read_check(ConfigAddr, config_value(), config_value(), "CONFIG after write");
    read_check(StatusAddr, 32'h0, 32'h0, "STATUS after write");
    read_check(ErrAddrLoAddr, 32'h0, 32'h0, "ERR_ADDR_LO after write");
    read_check(ErrAddrHiAddr, 32'h0, 32'h0, "ERR_ADDR_HI after write");

    // Status follows its inputs
    $display("checking status");
    mem_ready = 1'b1;
    mshr_busy = (MshrIdxW + 1)'(NumMshrs - 3);
    wcb_valid = '0;
    for (int i = 0; i < int'(WcbEntries); i += 2) begin
      wcb_valid[i] = 1'b1;
    end
    read_check(StatusAddr, {8'b0, 8'((WcbEntries + 1) / 2), 8'(NumMshrs - 3), 8'h01}, {
               8'b0, 8'((WcbEntries + 1) / 2), 8'(NumMshrs - 3), 8'h01}, "STATUS busy");
    wcb_valid = '1;
    read_check(StatusAddr, {8'b0, 8'(WcbEntries), 8'(NumMshrs - 3), 8'h01}, {
               8'b0, 8'(WcbEntries), 8'(NumMshrs - 3), 8'h01}, "STATUS full buffer");
    wcb_valid = '0;
    mshr_busy = '0;

    // Error log keeps the first error, interrupt status collects every source
    $display("checking error log and interrupts");
    line_a = line_t'(64'h1_2345_6789_ABCD);
    line_b = line_t'(64'h0_0000_0000_0042);
    raise(1, ERR_AXI_WRITE, line_a);
    byte_addr = {line_a, 7'b0};
    read_check(ErrInfoAddr, 32'h8000_0002, 32'h8000_0002, "ERR_INFO first");
    read_check(ErrAddrLoAddr, byte_addr[31:0], byte_addr[31:0], "ERR_ADDR_LO first");
    read_check(ErrAddrHiAddr, 32'(byte_addr[47:32]), 32'(byte_addr[47:32]), "ERR_ADDR_HI first");
    read_check(IrqStatusAddr, 32'h2, 32'h2, "IRQ_STATUS write error");
    check("irq masked", {30'b0, irq[1], irq[0]}, '0);
    raise(2, ERR_TOKEN_OVER, line_b);
    read_check(ErrInfoAddr, 32'h8000_0002, 32'h8000_0002, "ERR_INFO keeps the first");
    read_check(ErrAddrLoAddr, byte_addr[31:0], byte_addr[31:0], "ERR_ADDR_LO keeps the first");
    read_check(IrqStatusAddr, 32'h6, 32'h6, "IRQ_STATUS two sources");
    read_check(StatusAddr, 32'h3, 32'h3, "STATUS protocol error");
    check("irq on protocol error", {30'b0, irq[1], irq[0]}, 32'h3);

    // W1C: clear only the bits written as one
    write_reg(IrqStatusAddr, 32'h4);
    read_check(IrqStatusAddr, 32'h2, 32'h2, "IRQ_STATUS after clearing bit 2");
    check("irq after clear", {30'b0, irq[1], irq[0]}, '0);
    read_check(StatusAddr, 32'h3, 32'h3, "STATUS protocol error stays set");
    write_reg(IrqEnableAddr, 32'h2);
    check("irq on enabled write error", {30'b0, irq[1], irq[0]}, 32'h3);
    write_reg(IrqStatusAddr, 32'h0);
    read_check(IrqStatusAddr, 32'h2, 32'h2, "IRQ_STATUS write of zero");
    write_reg(IrqStatusAddr, 32'hFFFF_FFFF);
    read_check(IrqStatusAddr, 32'h0, 32'h0, "IRQ_STATUS cleared");
    check("irq off", {30'b0, irq[1], irq[0]}, '0);

    // ERR_INFO clears only with bit 31, then logs the next error
    write_reg(ErrInfoAddr, 32'h7FFF_FFFF);
    read_check(ErrInfoAddr, 32'h8000_0002, 32'h8000_0002, "ERR_INFO without bit 31");
    write_reg(ErrInfoAddr, 32'h8000_0000);
    read_check(ErrInfoAddr, 32'h0, 32'h0, "ERR_INFO cleared");
    read_check(ErrAddrLoAddr, 32'h0, 32'h0, "ERR_ADDR_LO cleared");
    raise(3, ERR_WCB_LOST, line_b);
    byte_addr = {line_b, 7'b0};
    read_check(ErrInfoAddr, 32'h8000_0005, 32'h8000_0005, "ERR_INFO buffer lost");
    read_check(ErrAddrLoAddr, byte_addr[31:0], byte_addr[31:0], "ERR_ADDR_LO buffer lost");
    read_check(ErrAddrHiAddr, 32'(byte_addr[47:32]), 32'(byte_addr[47:32]), "ERR_ADDR_HI lost");
    read_check(IrqStatusAddr, 32'h8, 32'h8, "IRQ_STATUS buffer lost");
    write_reg(IrqEnableAddr, 32'hF);
    check("irq on buffer lost", {30'b0, irq[1], irq[0]}, 32'h3);

    // Two events in one cycle: both raise status, the read error is logged
    write_reg(ErrInfoAddr, 32'h8000_0000);
    write_reg(IrqStatusAddr, 32'hF);
    @(negedge clk);
    axi_rd_err = '{valid: 1'b1, kind: ERR_AXI_READ, line: line_a};
    wcb_err = '{valid: 1'b1, kind: ERR_WCB_LOST, line: line_b};
    @(negedge clk);
    axi_rd_err = '0;
    wcb_err = '0;
    byte_addr = {line_a, 7'b0};
    read_check(ErrInfoAddr, 32'h8000_0001, 32'h8000_0001, "ERR_INFO read error wins");
    read_check(ErrAddrLoAddr, byte_addr[31:0], byte_addr[31:0], "ERR_ADDR_LO read error");
    read_check(IrqStatusAddr, 32'h9, 32'h9, "IRQ_STATUS two at once");

    // An event in the cycle of its clear stays set
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = IrqStatusAddr;
    pwdata = 32'h1;
    @(negedge clk);
    penable = 1'b1;
    axi_rd_err = '{valid: 1'b1, kind: ERR_AXI_READ, line: line_a};
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    axi_rd_err = '0;
    read_check(IrqStatusAddr, 32'h9, 32'h9, "IRQ_STATUS event beats clear");

    // Unmapped addresses answer with pslverr and read zero
    $display("checking unmapped addresses");
    foreach (paddr_list[i]) begin
      apb(1'b0, paddr_list[i], '0, rdata, slverr);
      check($sformatf("unmapped read 0x%03h pslverr", paddr_list[i]), {30'b0, slverr[1], slverr[0]},
            32'h3);
      check($sformatf("unmapped read 0x%03h data", paddr_list[i]), rdata[0], '0);
      apb(1'b1, paddr_list[i], 32'hFFFF_FFFF, rdata, slverr);
      check($sformatf("unmapped write 0x%03h pslverr", paddr_list[i]), {30'b0, slverr[1], slverr[0]
            }, 32'h3);
    end
    read_check(TimeoutAddr, 32'h5A5, 32'h5A5, "TIMEOUT after unmapped writes");
    read_check(IrqEnableAddr, 32'hF, 32'hF, "IRQ_ENABLE after unmapped writes");

    // Reset in the middle of use returns every register to its reset value
    $display("checking reset after use");
    @(negedge clk);
    rst_ni = 1'b0;
    @(negedge clk);
    check("irq in reset", {30'b0, irq[1], irq[0]}, '0);
    rst_ni = 1'b1;
    read_check(CtrlAddr, 32'h3, 32'h0, "CTRL after reset");
    read_check(TimeoutAddr, 32'd96, 32'd96, "TIMEOUT after reset");
    read_check(BackoffAddr, 32'h1F, 32'h1F, "BACKOFF after reset");
    read_check(IrqStatusAddr, 32'h0, 32'h0, "IRQ_STATUS after reset");
    read_check(IrqEnableAddr, 32'h0, 32'h0, "IRQ_ENABLE after reset");
    read_check(ErrInfoAddr, 32'h0, 32'h0, "ERR_INFO after reset");
    read_check(StatusAddr, 32'h1, 32'h1, "STATUS after reset");

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
