// Token count of the home agent registers

// The return register and the take entries holding memory's reply
module bhr_formal_home_acct
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
#(
  parameter int unsigned Entries = 8
) (
  input  logic                          ret_valid_i,
  input  rsp_hdr_t                      ret_hdr_i,
  input  logic      [Entries-1:0][2:0]  state_i,
  input  logic      [Entries-1:0]       error_i,
  input  axi_user_t [Entries-1:0]       user_i,
  input  line_t     [Entries-1:0]       line_i,
  output line_sums_t                    tokens_o,
  output line_sums_t                    owners_o
);

  // Take states from the last read beat until the reply is pushed
  localparam logic [2:0] StateData = 3'd3;
  localparam logic [2:0] StateSend = 3'd5;

  always_comb begin
    tokens_o = '0;
    owners_o = '0;
    for (int unsigned index = 0; index < Lines; index++) begin
      if (ret_valid_i) begin
        tokens_o[index] += hdr_tokens(ret_hdr_i, index);
        owners_o[index] += hdr_owner(ret_hdr_i, index);
      end
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if ((state_i[entry] >= StateData) && (state_i[entry] <= StateSend) && !error_i[entry]
            && (line_i[entry] == tracked_line(index))) begin
          tokens_o[index] += sum_t'(user_i[entry].count);
          owners_o[index] += sum_t'(user_i[entry].owner);
        end
      end
    end
  end

endmodule
