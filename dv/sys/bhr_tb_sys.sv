// Eight-slice system testbench

`include "bhr_assert.svh"

module bhr_tb_sys;
  import bhr_pkg::*;
  import bhr_tb_pkg::*;

  localparam int unsigned MaxIds = 1 << XbarIdW;

  // Slice options under test
`ifdef BHR_TB_NO_ATOMICS
  localparam bit AtomicsBuilt = 1'b0;
`else
  localparam bit AtomicsBuilt = 1'b1;
`endif
`ifdef BHR_TB_NO_PREDICTOR
  localparam bit PredictorBuilt = 1'b0;
`else
  localparam bit PredictorBuilt = 1'b1;
`endif

  logic clk;
  logic rst_n;
  logic mem_ready;
  logic hbm_ready[NumChiplets];

  // Crossbar ports
  logic      req_valid[NumSlices];
  logic      req_ready[NumSlices];
  xbar_req_t req      [NumSlices];
  logic      rsp_valid[NumSlices];
  logic      rsp_ready[NumSlices];
  xbar_rsp_t rsp      [NumSlices];

  // Ring links, indexed by the slice that drives or receives them
  ring_req_t cw_req_out [NumSlices];
  ring_req_t cw_req_in  [NumSlices];
  ring_rsp_t cw_rsp_out [NumSlices];
  ring_rsp_t cw_rsp_in  [NumSlices];
  ring_crd_t cw_crd_out [NumSlices];
  ring_crd_t cw_crd_in  [NumSlices];
  ring_req_t ccw_req_out[NumSlices];
  ring_req_t ccw_req_in [NumSlices];
  ring_rsp_t ccw_rsp_out[NumSlices];
  ring_rsp_t ccw_rsp_in [NumSlices];
  ring_crd_t ccw_crd_out[NumSlices];
  ring_crd_t ccw_crd_in [NumSlices];

  // Die-to-die register stages, one set per crossing and direction
  ring_req_t cw_req_d2d [NumChiplets][D2dStages];
  ring_rsp_t cw_rsp_d2d [NumChiplets][D2dStages];
  ring_crd_t cw_crd_d2d [NumChiplets][D2dStages];
  ring_req_t ccw_req_d2d[NumChiplets][D2dStages];
  ring_rsp_t ccw_rsp_d2d[NumChiplets][D2dStages];
  ring_crd_t ccw_crd_d2d[NumChiplets][D2dStages];

  // AXI, indexed by chiplet and slice within the chiplet
  logic                awvalid[NumChiplets][2];
  logic                awready[NumChiplets][2];
  logic [AxiIdW-1:0]   awid   [NumChiplets][2];
  addr_t               awaddr [NumChiplets][2];
  logic [7:0]          awlen  [NumChiplets][2];
  logic [2:0]          awsize [NumChiplets][2];
  logic [1:0]          awburst[NumChiplets][2];
  axi_user_t           awuser [NumChiplets][2];
  logic                wvalid [NumChiplets][2];
  logic                wready [NumChiplets][2];
  logic [AxiDataW-1:0] wdata  [NumChiplets][2];
  logic [AxiStrbW-1:0] wstrb  [NumChiplets][2];
  logic                wlast  [NumChiplets][2];
  logic                bvalid [NumChiplets][2];
  logic                bready [NumChiplets][2];
  logic [AxiIdW-1:0]   bid    [NumChiplets][2];
  axi_resp_e           bresp  [NumChiplets][2];
  logic                arvalid[NumChiplets][2];
  logic                arready[NumChiplets][2];
  logic [AxiIdW-1:0]   arid   [NumChiplets][2];
  addr_t               araddr [NumChiplets][2];
  logic [7:0]          arlen  [NumChiplets][2];
  logic [2:0]          arsize [NumChiplets][2];
  logic [1:0]          arburst[NumChiplets][2];
  logic                rvalid [NumChiplets][2];
  logic                rready [NumChiplets][2];
  logic [AxiIdW-1:0]   rid    [NumChiplets][2];
  logic [AxiDataW-1:0] rdata  [NumChiplets][2];
  axi_resp_e           rresp  [NumChiplets][2];
  logic                rlast  [NumChiplets][2];
  axi_user_t           ruser  [NumChiplets][2];

  // Registers
  logic                psel   [NumSlices];
  logic                penable[NumSlices];
  logic                pwrite [NumSlices];
  logic [ApbAddrW-1:0] paddr  [NumSlices];
  logic [ApbDataW-1:0] pwdata [NumSlices];
  logic [ApbDataW-1:0] prdata [NumSlices];
  logic                pready [NumSlices];
  logic                pslverr[NumSlices];
  logic                irq    [NumSlices];

`ifdef BHR_TB_LINKS
  `include "bhr_tb_links.svh"
`endif

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
  end

  // Device-wide memory-ready: every controller ready, every slice out of reset and every link up
  always_comb begin
    mem_ready = rst_n;
`ifdef BHR_TB_LINKS
    mem_ready = mem_ready & links_up;
`endif
    for (int c = 0; c < NumChiplets; c++) begin
      mem_ready = mem_ready & hbm_ready[c];
    end
  end

  // Slices
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
`ifdef BHR_NETLIST
    // Take the build that the netlist was synthesized with
    bhr_l2_slice u_slice (
`else
    bhr_l2_slice #(
      .ATOMICS_EN  (AtomicsBuilt),
      .PREDICTOR_EN(PredictorBuilt)
    ) u_slice (
`endif
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slice_id_i      (slice_id_t'(s)),
      .mem_ready_i     (mem_ready),
      .xbar_req_valid_i(req_valid[s]),
      .xbar_req_ready_o(req_ready[s]),
      .xbar_req_i      (req[s]),
      .xbar_rsp_valid_o(rsp_valid[s]),
      .xbar_rsp_ready_i(rsp_ready[s]),
      .xbar_rsp_o      (rsp[s]),
      .ring_cw_req_i   (cw_req_in[s]),
      .ring_cw_req_o   (cw_req_out[s]),
      .ring_cw_rsp_i   (cw_rsp_in[s]),
      .ring_cw_rsp_o   (cw_rsp_out[s]),
      .ring_cw_crd_i   (cw_crd_in[s]),
      .ring_cw_crd_o   (cw_crd_out[s]),
      .ring_ccw_req_i  (ccw_req_in[s]),
      .ring_ccw_req_o  (ccw_req_out[s]),
      .ring_ccw_rsp_i  (ccw_rsp_in[s]),
      .ring_ccw_rsp_o  (ccw_rsp_out[s]),
      .ring_ccw_crd_i  (ccw_crd_in[s]),
      .ring_ccw_crd_o  (ccw_crd_out[s]),
      .axi_awvalid_o   (awvalid[s/2][s%2]),
      .axi_awready_i   (awready[s/2][s%2]),
      .axi_awid_o      (awid[s/2][s%2]),
      .axi_awaddr_o    (awaddr[s/2][s%2]),
      .axi_awlen_o     (awlen[s/2][s%2]),
      .axi_awsize_o    (awsize[s/2][s%2]),
      .axi_awburst_o   (awburst[s/2][s%2]),
      .axi_awuser_o    (awuser[s/2][s%2]),
      .axi_wvalid_o    (wvalid[s/2][s%2]),
      .axi_wready_i    (wready[s/2][s%2]),
      .axi_wdata_o     (wdata[s/2][s%2]),
      .axi_wstrb_o     (wstrb[s/2][s%2]),
      .axi_wlast_o     (wlast[s/2][s%2]),
      .axi_bvalid_i    (bvalid[s/2][s%2]),
      .axi_bready_o    (bready[s/2][s%2]),
      .axi_bid_i       (bid[s/2][s%2]),
      .axi_bresp_i     (bresp[s/2][s%2]),
      .axi_arvalid_o   (arvalid[s/2][s%2]),
      .axi_arready_i   (arready[s/2][s%2]),
      .axi_arid_o      (arid[s/2][s%2]),
      .axi_araddr_o    (araddr[s/2][s%2]),
      .axi_arlen_o     (arlen[s/2][s%2]),
      .axi_arsize_o    (arsize[s/2][s%2]),
      .axi_arburst_o   (arburst[s/2][s%2]),
      .axi_rvalid_i    (rvalid[s/2][s%2]),
      .axi_rready_o    (rready[s/2][s%2]),
      .axi_rid_i       (rid[s/2][s%2]),
      .axi_rdata_i     (rdata[s/2][s%2]),
      .axi_rresp_i     (rresp[s/2][s%2]),
      .axi_rlast_i     (rlast[s/2][s%2]),
      .axi_ruser_i     (ruser[s/2][s%2]),
      .apb_psel_i      (psel[s]),
      .apb_penable_i   (penable[s]),
      .apb_pwrite_i    (pwrite[s]),
      .apb_paddr_i     (paddr[s]),
      .apb_pwdata_i    (pwdata[s]),
      .apb_prdata_o    (prdata[s]),
      .apb_pready_o    (pready[s]),
      .apb_pslverr_o   (pslverr[s]),
      .irq_o           (irq[s])
    );
  end

  // On-die hops connect directly, die-to-die crossings go through the stages
  for (genvar s = 0; s < NumSlices; s++) begin : g_ring
    if (s % 2 == 1) begin : g_cw_cross
`ifdef BHR_TB_LINKS
      assign {cw_req_in[(s+1)%NumSlices], cw_rsp_in[(s+1)%NumSlices], cw_crd_in[(s+1)%NumSlices]} =
          link_rx_beat[s];
`else
      assign cw_req_in[(s+1)%NumSlices] = cw_req_d2d[s/2][D2dStages-1];
      assign cw_rsp_in[(s+1)%NumSlices] = cw_rsp_d2d[s/2][D2dStages-1];
      assign cw_crd_in[(s+1)%NumSlices] = cw_crd_d2d[s/2][D2dStages-1];
`endif
    end else begin : g_cw_hop
      assign cw_req_in[(s+1)%NumSlices] = cw_req_out[s];
      assign cw_rsp_in[(s+1)%NumSlices] = cw_rsp_out[s];
      assign cw_crd_in[(s+1)%NumSlices] = cw_crd_out[s];
    end
    if (s % 2 == 0) begin : g_ccw_cross
`ifdef BHR_TB_LINKS
      assign {ccw_req_in[(s+NumSlices-1)%NumSlices], ccw_rsp_in[(s+NumSlices-1)%NumSlices],
              ccw_crd_in[(s+NumSlices-1)%NumSlices]} = link_rx_beat[(s+NumSlices-2)%NumSlices];
`else
      assign ccw_req_in[(s+NumSlices-1)%NumSlices] = ccw_req_d2d[((s/2)+NumChiplets-1)%NumChiplets][D2dStages-1];
      assign ccw_rsp_in[(s+NumSlices-1)%NumSlices] = ccw_rsp_d2d[((s/2)+NumChiplets-1)%NumChiplets][D2dStages-1];
      assign ccw_crd_in[(s+NumSlices-1)%NumSlices] = ccw_crd_d2d[((s/2)+NumChiplets-1)%NumChiplets][D2dStages-1];
`endif
    end else begin : g_ccw_hop
      assign ccw_req_in[s-1] = ccw_req_out[s];
      assign ccw_rsp_in[s-1] = ccw_rsp_out[s];
      assign ccw_crd_in[s-1] = ccw_crd_out[s];
    end
  end

  // Shift the crossings: clockwise from slice 2c+1, counter-clockwise from slice 2c+2
`ifndef BHR_TB_LINKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChiplets; c++) begin
        for (int k = 0; k < D2dStages; k++) begin
          cw_req_d2d[c][k] <= '0;
          cw_rsp_d2d[c][k] <= '0;
          cw_crd_d2d[c][k] <= '0;
          ccw_req_d2d[c][k] <= '0;
          ccw_rsp_d2d[c][k] <= '0;
          ccw_crd_d2d[c][k] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NumChiplets; c++) begin
        cw_req_d2d[c][0] <= cw_req_out[2*c+1];
        cw_rsp_d2d[c][0] <= cw_rsp_out[2*c+1];
        cw_crd_d2d[c][0] <= cw_crd_out[2*c+1];
        ccw_req_d2d[c][0] <= ccw_req_out[(2*c+2)%NumSlices];
        ccw_rsp_d2d[c][0] <= ccw_rsp_out[(2*c+2)%NumSlices];
        ccw_crd_d2d[c][0] <= ccw_crd_out[(2*c+2)%NumSlices];
        for (int k = 1; k < D2dStages; k++) begin
          cw_req_d2d[c][k] <= cw_req_d2d[c][k-1];
          cw_rsp_d2d[c][k] <= cw_rsp_d2d[c][k-1];
          cw_crd_d2d[c][k] <= cw_crd_d2d[c][k-1];
          ccw_req_d2d[c][k] <= ccw_req_d2d[c][k-1];
          ccw_rsp_d2d[c][k] <= ccw_rsp_d2d[c][k-1];
          ccw_crd_d2d[c][k] <= ccw_crd_d2d[c][k-1];
        end
      end
    end
  end
`endif

  // Memory controllers
  for (genvar c = 0; c < NumChiplets; c++) begin : g_hbm
    bhr_tb_hbm #(
      .Chiplet(c)
    ) u_hbm (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .ready_o  (hbm_ready[c]),
      .awvalid_i(awvalid[c]),
      .awready_o(awready[c]),
      .awid_i   (awid[c]),
      .awaddr_i (awaddr[c]),
      .awlen_i  (awlen[c]),
      .awsize_i (awsize[c]),
      .awburst_i(awburst[c]),
      .awuser_i (awuser[c]),
      .wvalid_i (wvalid[c]),
      .wready_o (wready[c]),
      .wdata_i  (wdata[c]),
      .wstrb_i  (wstrb[c]),
      .wlast_i  (wlast[c]),
      .bvalid_o (bvalid[c]),
      .bready_i (bready[c]),
      .bid_o    (bid[c]),
      .bresp_o  (bresp[c]),
      .arvalid_i(arvalid[c]),
      .arready_o(arready[c]),
      .arid_i   (arid[c]),
      .araddr_i (araddr[c]),
      .arlen_i  (arlen[c]),
      .arsize_i (arsize[c]),
      .arburst_i(arburst[c]),
      .rvalid_o (rvalid[c]),
      .rready_i (rready[c]),
      .rid_o    (rid[c]),
      .rdata_o  (rdata[c]),
      .rresp_o  (rresp[c]),
      .rlast_o  (rlast[c]),
      .ruser_o  (ruser[c])
    );
  end

  `include "bhr_tb_xbar.svh"
  `include "bhr_tb_checks.svh"
  `include "bhr_tb_monitors.svh"
  `include "bhr_tb_tests.svh"
  `include "bhr_tb_errors.svh"
  `include "bhr_tb_random.svh"
  `include "bhr_tb_measure.svh"
  `include "bhr_tb_corner.svh"
  `include "bhr_tb_counters.svh"
  `include "bhr_tb_order.svh"
  `include "bhr_tb_load.svh"
  `include "bhr_tb_stress.svh"
  `include "bhr_tb_side_stream.svh"
  `include "bhr_tb_home_credits.svh"
`ifdef BHR_TB_LINKS
  `include "bhr_tb_link_tests.svh"
`endif

endmodule
