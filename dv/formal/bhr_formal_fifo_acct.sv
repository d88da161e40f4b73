// Token count of a response queue

// Copy of the headers written, summed between the read pointer and the count of committed packets
module bhr_formal_fifo_acct
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
#(
  parameter  int unsigned Depth  = 2,
  localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic                      clk_i,
  input  logic                      hdr_we_i,
  input  rsp_hdr_t                  hdr_i,
  input  logic         [  PtrW-1:0] write_i,
  input  logic         [  PtrW-1:0] read_i,
  input  logic         [CountW-1:0] count_i,
  input  logic                      valid_i,
  input  rsp_hdr_t                  head_i,
  output logic                      read_ok_o,
  output line_sums_t                tokens_o,
  output line_sums_t                owners_o
);

  rsp_hdr_t [Depth-1:0] copy_q;

  always_ff @(posedge clk_i) begin
    if (hdr_we_i) begin
      copy_q[write_i] <= hdr_i;
    end
  end

  // The head offered is the header written for it
  assign read_ok_o = !valid_i || (head_i == copy_q[read_i]);

  always_comb begin
    tokens_o = '0;
    owners_o = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      int unsigned age;
      age = (entry >= int'(read_i)) ? entry - int'(read_i) : entry + Depth - int'(read_i);
      if (age < int'(count_i)) begin
        for (int unsigned index = 0; index < Lines; index++) begin
          tokens_o[index] += hdr_tokens(copy_q[entry], index);
          owners_o[index] += hdr_owner(copy_q[entry], index);
        end
      end
    end
  end

endmodule
