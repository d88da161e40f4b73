// Reset smoke test

module bhr_smoke_tb;
  import bhr_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned MemWaitCycles = 32;

  logic clk;
  logic rst_ni;
  logic mem_ready;
  int unsigned errors;

  // Idle inputs
  xbar_req_t xbar_req;
  ring_req_t ring_req_idle;
  ring_rsp_t ring_rsp_idle;
  ring_crd_t ring_crd_idle;

  // Outputs under check
  logic xbar_req_ready;
  logic xbar_rsp_valid;
  xbar_rsp_t xbar_rsp;
  ring_req_t ring_cw_req;
  ring_rsp_t ring_cw_rsp;
  ring_crd_t ring_cw_crd;
  ring_req_t ring_ccw_req;
  ring_rsp_t ring_ccw_rsp;
  ring_crd_t ring_ccw_crd;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_arvalid;
  logic [AxiIdW-1:0] axi_awid;
  addr_t axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  axi_user_t axi_awuser;
  logic [AxiDataW-1:0] axi_wdata;
  logic [AxiStrbW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bready;
  logic [AxiIdW-1:0] axi_arid;
  addr_t axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rready;
  logic [ApbDataW-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  assign xbar_req = '0;
  assign ring_req_idle = '0;
  assign ring_rsp_idle = '0;
  assign ring_crd_idle = '0;

  bhr_l2_slice dut (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .slice_id_i      (slice_id_t'(0)),
    .mem_ready_i     (mem_ready),
    .xbar_req_valid_i(1'b0),
    .xbar_req_ready_o(xbar_req_ready),
    .xbar_req_i      (xbar_req),
    .xbar_rsp_valid_o(xbar_rsp_valid),
    .xbar_rsp_ready_i(1'b1),
    .xbar_rsp_o      (xbar_rsp),
    .ring_cw_req_i   (ring_req_idle),
    .ring_cw_req_o   (ring_cw_req),
    .ring_cw_rsp_i   (ring_rsp_idle),
    .ring_cw_rsp_o   (ring_cw_rsp),
    .ring_cw_crd_i   (ring_crd_idle),
    .ring_cw_crd_o   (ring_cw_crd),
    .ring_ccw_req_i  (ring_req_idle),
    .ring_ccw_req_o  (ring_ccw_req),
    .ring_ccw_rsp_i  (ring_rsp_idle),
    .ring_ccw_rsp_o  (ring_ccw_rsp),
    .ring_ccw_crd_i  (ring_crd_idle),
    .ring_ccw_crd_o  (ring_ccw_crd),
    .axi_awvalid_o   (axi_awvalid),
    .axi_awready_i   (1'b1),
    .axi_awid_o      (axi_awid),
    .axi_awaddr_o    (axi_awaddr),
    .axi_awlen_o     (axi_awlen),
    .axi_awsize_o    (axi_awsize),
    .axi_awburst_o   (axi_awburst),
    .axi_awuser_o    (axi_awuser),
    .axi_wvalid_o    (axi_wvalid),
    .axi_wready_i    (1'b1),
    .axi_wdata_o     (axi_wdata),
    .axi_wstrb_o     (axi_wstrb),
    .axi_wlast_o     (axi_wlast),
    .axi_bvalid_i    (1'b0),
    .axi_bready_o    (axi_bready),
    .axi_bid_i       ('0),
    .axi_bresp_i     (AXI_RESP_OKAY),
    .axi_arvalid_o   (axi_arvalid),
    .axi_arready_i   (1'b1),
    .axi_arid_o      (axi_arid),
    .axi_araddr_o    (axi_araddr),
    .axi_arlen_o     (axi_arlen),
    .axi_arsize_o    (axi_arsize),
    .axi_arburst_o   (axi_arburst),
    .axi_rvalid_i    (1'b0),
    .axi_rready_o    (axi_rready),
    .axi_rid_i       ('0),
    .axi_rdata_i     ('0),
    .axi_rresp_i     (AXI_RESP_OKAY),
    .axi_rlast_i     (1'b0),
    .axi_ruser_i     ('0),
    .apb_psel_i      (1'b0),
    .apb_penable_i   (1'b0),
    .apb_pwrite_i    (1'b0),
    .apb_paddr_i     ('0),
    .apb_pwdata_i    ('0),
    .apb_prdata_o    (apb_prdata),
    .apb_pready_o    (apb_pready),
    .apb_pslverr_o   (apb_pslverr),
    .irq_o           (irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Check that the slice accepts nothing and injects nothing
  task automatic check_quiet(string phase);
    if (xbar_req_ready !== 1'b0) begin
      errors++;
      $error("%s: xbar_req_ready_o is %b, expected 0", phase, xbar_req_ready);
    end
    if (xbar_rsp_valid !== 1'b0) begin
      errors++;
      $error("%s: xbar_rsp_valid_o is %b, expected 0", phase, xbar_rsp_valid);
    end
    if ({ring_cw_req.valid, ring_ccw_req.valid, ring_cw_rsp.valid, ring_ccw_rsp.valid} !== 4'b0) begin
      errors++;
      $error("%s: a ring output is not low", phase);
    end
    if ({ring_cw_crd.valid, ring_ccw_crd.valid} !== 2'b0) begin
      errors++;
      $error("%s: a ring credit is not low", phase);
    end
    if ({axi_awvalid, axi_wvalid, axi_arvalid} !== 3'b0) begin
      errors++;
      $error("%s: an AXI request is not low", phase);
    end
  endtask

  // Stimulus and checks
  initial begin
    errors = 0;
    rst_ni = 1'b0;
    mem_ready = 1'b0;

    // Hold reset
    repeat (ResetCycles) begin
      @(negedge clk);
      check_quiet("in reset");
    end

    // Leave reset with memory not ready
    rst_ni = 1'b1;
    repeat (MemWaitCycles) begin
      @(negedge clk);
      check_quiet("memory not ready");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
