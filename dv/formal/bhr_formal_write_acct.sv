// Token count of the home write entries

// Home write entries whose address has not yet gone to memory
module bhr_formal_write_acct
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
#(
  parameter int unsigned Entries = 8
) (
  input  logic      [Entries-1:0][1:0] state_i,
  input  line_t     [Entries-1:0]      line_i,
  input  axi_user_t [Entries-1:0]      user_i,
  output line_sums_t                   tokens_o,
  output line_sums_t                   owners_o
);

  // State encoding of an entry waiting for its write address
  localparam logic [1:0] StateAddr = 2'd1;

  always_comb begin
    tokens_o = '0;
    owners_o = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      for (int unsigned index = 0; index < Lines; index++) begin
        if ((state_i[entry] == StateAddr) && (line_i[entry] == tracked_line(index))) begin
          tokens_o[index] += sum_t'(user_i[entry].count);
          owners_o[index] += sum_t'(user_i[entry].owner);
        end
      end
    end
  end

endmodule
