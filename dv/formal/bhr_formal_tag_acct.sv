// Token count of a tag array

// Copy of the tag array as the pipeline sees it: empty after reset, one way written at a time
module bhr_formal_tag_acct
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  rd_valid_i,
  input  tag_entry_t [Ways-1:0] rd_entries_i,
  input  logic                  wr_valid_i,
  input  way_t                  wr_way_i,
  input  tag_entry_t            wr_entry_i,
  output tag_entry_t [Ways-1:0] entries_o,
  output logic                  read_ok_o,
  output line_sums_t            tokens_o,
  output line_sums_t            owners_o
);

  tag_entry_t [Ways-1:0] copy_q;
  tag_entry_t [Ways-1:0] copy_d;
  logic                  rd_valid_q;

  // Follow every write of the single set
  always_comb begin
    copy_d = copy_q;
    if (wr_valid_i) begin
      copy_d[wr_way_i] = wr_entry_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= '0;
      rd_valid_q <= 1'b0;
    end else begin
      copy_q <= copy_d;
      rd_valid_q <= rd_valid_i;
    end
  end

  assign entries_o = copy_q;

  // A read returns every write up to the cycle its entries are used
  assign read_ok_o = !rd_valid_q || (rd_entries_i == copy_d);

  always_comb begin
    tokens_o = '0;
    owners_o = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      for (int unsigned index = 0; index < Lines; index++) begin
        if ((copy_q[way].tokens != '0) && (line_from(copy_q[way].tag, '0) == tracked_line(index)))
            begin
          tokens_o[index] += sum_t'(copy_q[way].tokens);
          owners_o[index] += sum_t'(copy_q[way].owner);
        end
      end
    end
  end

endmodule
