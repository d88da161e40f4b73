// One-port RAM wrapper

`include "bhr_assert.svh"

module bhr_ram_1rw #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`ifdef BHR_MACROS
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned MacroAddrW = 8;
  localparam bit UseMacro = (Depth * Width > 4096);

  if (UseMacro) begin : g_macro
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0] wdata_padded;
    logic [Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
    logic [RowW-1:0] row_q;

    assign wdata_padded = (Cols * MacroWidth)'(wdata_i);

    // Remember the row read, to select its output a cycle later
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        row_q <= RowW'(addr_i >> MacroAddrW);
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_sel;
      assign row_sel = (Rows == 1) || (RowW'(addr_i >> MacroAddrW) == RowW'(row));
      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeram7_256x256 u_macro (
          .clk   (clk_i),
          .ce_in (req_i && row_sel),
          .we_in (we_i),
          .addr_in(addr_i[MacroAddrW-1:0]),
          .wd_in (wdata_padded[col*MacroWidth+:MacroWidth]),
          .rd_out(row_rdata[row][col*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata_o = Width'(row_rdata[row_q]);
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [Width-1:0] mem_q[Depth];

    // Write, or read with one cycle of latency; a write leaves the output unknown as the macro does
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
          rdata_o <= 'x;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

  `BHR_ASSERT_KNOWN(ram_req_known, req_i, clk_i, 1'b1)
  `BHR_ASSERT(ram_addr_range, !req_i || (int'(addr_i) < int'(Depth)), clk_i, 1'b1)

endmodule
