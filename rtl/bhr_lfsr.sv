// Galois LFSR

`include "bhr_assert.svh"

module bhr_lfsr #(
    parameter int unsigned Width = 32,
    parameter logic [Width-1:0] Taps = 32'h8020_0003,
    parameter logic [Width-1:0] Seed = 32'h1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    output logic [Width-1:0] state_o
);

  logic [Width-1:0] state_q;
  logic [Width-1:0] state_d;

  // Shift right and fold the tapped bits in
  always_comb begin
    state_d = state_q >> 1;
    if (state_q[0]) begin
      state_d = state_d ^ Taps;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Seed;
    end else if (en_i) begin
      state_q <= state_d;
    end
  end

  assign state_o = state_q;

  `BHR_ASSERT(lfsr_never_zero, state_q != '0, clk_i, rst_ni)

endmodule
