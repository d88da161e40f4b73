// Own persistent request of a slice

module bhr_formal_pers_acct (
  input  logic [1:0] state_i,
  output logic [1:0] state_o,
  output logic       active_o,
  output logic       sending_o
);

  // Own state encoding: idle, PACT to send, active, PDEACT to send
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StatePact = 2'd1;
  localparam logic [1:0] StatePdeact = 2'd3;

  assign state_o = state_i;
  assign active_o = (state_i != StateIdle);
  assign sending_o = (state_i == StatePact) || (state_i == StatePdeact);

endmodule
