// Data array, one bank per half line

`include "bhr_assert.svh"

module bhr_data_array
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // One access a cycle, read data the next cycle
    input  logic       [SectorsPerLine-1:0] req_i,
    input  logic                            we_i,
    input  set_t                            set_i,
    input  way_t                            way_i,
    input  line_data_t                      wdata_i,
    output line_data_t                      rdata_o
);

  localparam int unsigned Depth = Sets * Ways;
  localparam int unsigned DataAddrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [DataAddrW-1:0] addr;

  // Set and way side by side; both counts are powers of two
  if (Sets > 1) begin : g_set_addr
    assign addr = {set_i, way_i};
  end else begin : g_way_addr
    logic unused_set;
    assign unused_set = ^set_i;
    assign addr = DataAddrW'(way_i);
  end

  for (genvar bank = 0; bank < SectorsPerLine; bank++) begin : g_bank
    bhr_ram_1rw #(
        .Depth(Depth),
        .Width(SectorBits)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req_i[bank]),
        .we_i   (we_i),
        .addr_i (addr),
        .wdata_i(wdata_i[bank*SectorBits+:SectorBits]),
        .rdata_o(rdata_o[bank*SectorBits+:SectorBits])
    );
  end

  `BHR_ASSERT(data_write_whole_line, !we_i || (req_i == '1) || (req_i == '0), clk_i, rst_ni)

endmodule
