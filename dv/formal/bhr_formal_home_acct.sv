// Token count of the home agent registers

// Home agent: the return register and the memory reply register
module bhr_formal_home_acct
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
(
  input  logic       ret_valid_i,
  input  rsp_hdr_t   ret_hdr_i,
  input  logic       rep_valid_i,
  input  logic       rep_error_i,
  input  axi_user_t  rep_user_i,
  input  line_t      rep_line_i,
  output line_sums_t tokens_o,
  output line_sums_t owners_o
);

  always_comb begin
    tokens_o = '0;
    owners_o = '0;
    for (int unsigned index = 0; index < Lines; index++) begin
      if (ret_valid_i) begin
        tokens_o[index] += hdr_tokens(ret_hdr_i, index);
        owners_o[index] += hdr_owner(ret_hdr_i, index);
      end
      if (rep_valid_i && !rep_error_i && (rep_line_i == tracked_line(index))) begin
        tokens_o[index] += sum_t'(rep_user_i.count);
        owners_o[index] += sum_t'(rep_user_i.owner);
      end
    end
  end

endmodule
