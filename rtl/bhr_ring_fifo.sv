// Register FIFO with several push ports

`include "bhr_assert.svh"

module bhr_ring_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 2,
  parameter int unsigned Pushes = 1,
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [Pushes-1:0] push_i,
  input  T     [Pushes-1:0] data_i,
  input  logic              pop_i,
  output logic              valid_o,
  output T                  data_o,
  output logic [CountW-1:0] count_o
);

  T                  mem_q   [ Depth];
  logic [  PtrW-1:0] read_q;
  logic [  PtrW-1:0] read_d;
  logic [  PtrW-1:0] write_q;
  logic [  PtrW-1:0] write_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [  PtrW-1:0] slot    [Pushes];
  logic [CountW-1:0] pushed;

  // Place the pushes of one cycle in port order
  always_comb begin
    logic [PtrW-1:0] position;
    position = write_q;
    pushed   = '0;
    for (int unsigned port = 0; port < Pushes; port++) begin
      slot[port] = position;
      if (push_i[port]) begin
        pushed   = pushed + 1'b1;
        position = (int'(position) == Depth - 1) ? '0 : position + 1'b1;
      end
    end
    write_d = position;
  end

  always_comb begin
    read_d = read_q;
    if (pop_i) begin
      read_d = (int'(read_q) == Depth - 1) ? '0 : read_q + 1'b1;
    end
    count_d = count_q + pushed - CountW'(pop_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      read_q  <= read_d;
      write_q <= write_d;
      count_q <= count_d;
    end
  end

  // Store the payloads
  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Pushes; port++) begin
      if (push_i[port]) begin
        mem_q[slot[port]] <= data_i[port];
      end
    end
  end

  assign valid_o = (count_q != '0);
  assign data_o  = mem_q[read_q];
  assign count_o = count_q;

  `BHR_ASSERT(fifo_no_overflow, int'(count_q) + int'(pushed) - int'(pop_i) <= Depth, clk_i, rst_ni)
  `BHR_ASSERT(fifo_no_underflow, !pop_i || valid_o, clk_i, rst_ni)

endmodule
