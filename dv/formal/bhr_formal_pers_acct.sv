// Own persistent request of a slice

module bhr_formal_pers_acct (
  input  logic active_i,
  output logic active_o
);

  assign active_o = active_i;

endmodule
