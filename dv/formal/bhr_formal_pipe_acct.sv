// Token count of the pipeline

// Tokens carried by pipeline operations between ejection and the tag write, and evictions pushed at
// P4. A cache reply pushed at P3 enters its queue at the edge that writes the tag, so it is not
// counted here.
module bhr_formal_pipe_acct
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
(
  input  logic       [2:0] stage_valid_i,
  input  logic       [2:0] stage_rsp_i,
  input  rsp_hdr_t [2:0]   stage_hdr_i,
  input  logic             evq_push_valid_i,
  input  rsp_hdr_t         evq_push_hdr_i,
  input  logic             write_valid_i,
  input  way_t             write_way_i,
  input  line_t            write_line_i,
  output line_sums_t       tokens_o,
  output line_sums_t       owners_o,
  output logic             write_valid_o,
  output way_t             write_way_o,
  output line_t            write_line_o
);

  assign write_valid_o = write_valid_i;
  assign write_way_o = write_way_i;
  assign write_line_o = write_line_i;

  always_comb begin
    tokens_o = '0;
    owners_o = '0;
    for (int unsigned index = 0; index < Lines; index++) begin
      for (int unsigned stage = 0; stage < 3; stage++) begin
        if (stage_valid_i[stage] && stage_rsp_i[stage]) begin
          tokens_o[index] += hdr_tokens(stage_hdr_i[stage], index);
          owners_o[index] += hdr_owner(stage_hdr_i[stage], index);
        end
      end
      if (evq_push_valid_i) begin
        tokens_o[index] += hdr_tokens(evq_push_hdr_i, index);
        owners_o[index] += hdr_owner(evq_push_hdr_i, index);
      end
    end
  end

endmodule
