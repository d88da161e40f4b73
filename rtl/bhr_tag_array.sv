// Tag array

`include "bhr_assert.svh"

module bhr_tag_array
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Cleared after reset
    output logic ready_o,

    // Read of a whole set, address in one cycle and entries the next
    input  logic                  rd_valid_i,
    input  set_t                  rd_set_i,
    output tag_entry_t [Ways-1:0] rd_entries_o,

    // Write of one way
    input logic       wr_valid_i,
    input set_t       wr_set_i,
    input way_t       wr_way_i,
    input tag_entry_t wr_entry_i
);

  logic init_q;
  set_t init_set_q;
  set_t rd_set_q;
  logic last_valid_q;
  set_t last_set_q;
  way_t last_way_q;
  tag_entry_t last_entry_q;
  tag_entry_t [Ways-1:0] ram_rdata;

  // Clear every set after reset, one set a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      if (int'(init_set_q) == int'(Sets) - 1) begin
        init_q <= 1'b0;
      end else begin
        init_set_q <= init_set_q + set_t'(1);
      end
    end
  end

  assign ready_o = !init_q;

  // One register file per way
  for (genvar way = 0; way < Ways; way++) begin : g_way
    logic we;
    set_t waddr;
    tag_entry_t wdata;

    assign we = init_q || (wr_valid_i && (wr_way_i == way_t'(way)));
    assign waddr = init_q ? init_set_q : wr_set_i;
    assign wdata = init_q ? '0 : wr_entry_i;

    bhr_ram_1r1w #(
        .Depth(Sets),
        .Width(TagEntryW)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (rd_valid_i),
        .raddr_i(rd_set_i),
        .rdata_o(ram_rdata[way]),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );
  end

  // Remember the read set and the write that met the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_set_q <= '0;
      last_valid_q <= 1'b0;
      last_set_q <= '0;
      last_way_q <= '0;
      last_entry_q <= '0;
    end else begin
      if (rd_valid_i) begin
        rd_set_q <= rd_set_i;
      end
      last_valid_q <= wr_valid_i && !init_q;
      last_set_q   <= wr_set_i;
      last_way_q   <= wr_way_i;
      last_entry_q <= wr_entry_i;
    end
  end

  // Patch the entries with the write of the read cycle and the write of this cycle
  always_comb begin
    rd_entries_o = ram_rdata;
    if (last_valid_q && (last_set_q == rd_set_q)) begin
      rd_entries_o[last_way_q] = last_entry_q;
    end
    if (wr_valid_i && (wr_set_i == rd_set_q)) begin
      rd_entries_o[wr_way_i] = wr_entry_i;
    end
  end

  `BHR_ASSERT(tag_no_access_in_init, !(init_q && (rd_valid_i || wr_valid_i)), clk_i, rst_ni)
  `BHR_ASSERT(tag_write_tokens, !wr_valid_i || (int'(wr_entry_i.tokens) <= int'(Tokens)), clk_i,
              rst_ni)
  `BHR_ASSERT(tag_write_owner_token, !wr_valid_i || !wr_entry_i.owner || (wr_entry_i.tokens != '0),
              clk_i, rst_ni)

endmodule
