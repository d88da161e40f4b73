// Die-to-die delay model

module bhr_ring_tb_delay #(
  parameter type T = logic,
  parameter int unsigned Stages = 7
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  T     data_i,
  output T     data_o
);

  if (Stages == 0) begin : g_wire
    assign data_o = data_i;
  end else begin : g_stages
    T stage_q[Stages];

    // Shift the whole slot, reservation included
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned stage = 0; stage < Stages; stage++) begin
          stage_q[stage] <= '0;
        end
      end else begin
        stage_q[0] <= data_i;
        for (int unsigned stage = 1; stage < Stages; stage++) begin
          stage_q[stage] <= stage_q[stage-1];
        end
      end
    end

    assign data_o = stage_q[Stages-1];
  end

endmodule
