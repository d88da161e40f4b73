// Token count of a response queue

// Committed packets of one response queue
module bhr_formal_fifo_acct
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
#(
  parameter  int unsigned Depth  = 2,
  localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  rsp_hdr_t                  hdr_i   [Depth],
  input  logic         [  PtrW-1:0] read_i,
  input  logic         [CountW-1:0] count_i,
  output line_sums_t                tokens_o,
  output line_sums_t                owners_o
);

  // Sum the headers between the read pointer and the count
  always_comb begin
    tokens_o = '0;
    owners_o = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      int unsigned age;
      age = (entry >= int'(read_i)) ? entry - int'(read_i) : entry + Depth - int'(read_i);
      if (age < int'(count_i)) begin
        for (int unsigned index = 0; index < Lines; index++) begin
          tokens_o[index] += hdr_tokens(hdr_i[entry], index);
          owners_o[index] += hdr_owner(hdr_i[entry], index);
        end
      end
    end
  end

endmodule
