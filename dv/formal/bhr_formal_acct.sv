// Token counters bound into the units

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

// Tokens carried by pipeline operations between ejection and the tag write, and pushes at P4
module bhr_formal_pipe_acct
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
(
  input  logic       [2:0] stage_valid_i,
  input  logic       [2:0] stage_rsp_i,
  input  rsp_hdr_t [2:0]   stage_hdr_i,
  input  logic             cpush_valid_i,
  input  rsp_hdr_t         cpush_hdr_i,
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
      if (cpush_valid_i) begin
        tokens_o[index] += hdr_tokens(cpush_hdr_i, index);
        owners_o[index] += hdr_owner(cpush_hdr_i, index);
      end
      if (evq_push_valid_i) begin
        tokens_o[index] += hdr_tokens(evq_push_hdr_i, index);
        owners_o[index] += hdr_owner(evq_push_hdr_i, index);
      end
    end
  end

endmodule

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

// Own persistent request of a slice, from grant to PDEACT
module bhr_formal_pers_acct (
  input  logic active_i,
  output logic active_o
);

  assign active_o = active_i;

endmodule
