// Line metadata of the abstract memory

module bhr_formal_mem
  import bhr_pkg::*;
  import bhr_formal_pkg::*;
#(
  parameter int unsigned Ports = NumSlices
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic      [Ports-1:0]  take_i,
  input  logic      [Ports-1:0]  add_i,
  input  logic      [Lines-1:0]  take_line_i[Ports],
  input  logic      [Lines-1:0]  add_line_i [Ports],
  input  axi_user_t              add_user_i [Ports],
  output axi_user_t [Lines-1:0]  meta_o,
  output logic                   clash_o
);

  axi_user_t [Lines-1:0] meta_q;
  axi_user_t [Lines-1:0] meta_d;

  // Apply the adds, then the takes of this cycle. A line is homed at one port and is never taken
  // while a write to it is outstanding, so two operations on one line in a cycle are flagged.
  always_comb begin
    int unsigned ops;
    meta_d = meta_q;
    clash_o = 1'b0;
    for (int unsigned index = 0; index < Lines; index++) begin
      ops = 0;
      for (int unsigned port = 0; port < Ports; port++) begin
        if (add_i[port] && add_line_i[port][index]) begin
          ops++;
          meta_d[index].count = meta_d[index].count + add_user_i[port].count;
          meta_d[index].owner = meta_d[index].owner | add_user_i[port].owner;
        end
      end
      for (int unsigned port = 0; port < Ports; port++) begin
        if (take_i[port] && take_line_i[port][index]) begin
          ops++;
          meta_d[index] = '0;
        end
      end
      if (ops > 1) begin
        clash_o = 1'b1;
      end
    end
  end

  // Every line starts at memory with all tokens and the owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Lines; index++) begin
        meta_q[index] <= '{owner: 1'b1, count: token_cnt_t'(Tokens)};
      end
    end else begin
      meta_q <= meta_d;
    end
  end

  assign meta_o = meta_q;

endmodule
