// Far atomic ALU

module bhr_amo_alu
  import bhr_pkg::*;
(
    input  amo_op_e          op_i,
    input  amo_size_e        size_i,
    input  logic      [63:0] old_i,
    input  logic      [63:0] operand_i,
    input  logic      [63:0] compare_i,
    output logic      [63:0] new_o,
    output logic             write_o
);

  localparam int unsigned HalfW = 32;

  logic [HalfW-1:0] old_low;
  logic [HalfW-1:0] old_high;
  logic [HalfW-1:0] operand_low;
  logic [HalfW-1:0] operand_high;
  logic             wide;

  assign old_low = old_i[HalfW-1:0];
  assign old_high = old_i[63:HalfW];
  assign operand_low = operand_i[HalfW-1:0];
  assign operand_high = operand_i[63:HalfW];
  assign wide = (size_i == AMO_SIZE_64);

  // Add as a carry-select pair of 32-bit adders, so the upper half never waits on a 64-bit carry
  // chain. The upper half is summed for both carries and picked by the lower carry.
  logic [  HalfW:0] sum_low;
  logic [HalfW-1:0] sum_high_carry0;
  logic [HalfW-1:0] sum_high_carry1;
  logic [HalfW-1:0] sum_high;

  assign sum_low = {1'b0, old_low} + {1'b0, operand_low};
  assign sum_high_carry0 = old_high + operand_high;
  assign sum_high_carry1 = old_high + operand_high + {{(HalfW - 1) {1'b0}}, 1'b1};
  assign sum_high = sum_low[HalfW] ? sum_high_carry1 : sum_high_carry0;

  // Compare each half on its own, then combine
  logic low_ult;
  logic low_slt;
  logic high_ult;
  logic high_slt;
  logic high_eq;
  logic less_unsigned;
  logic less_signed;

  assign low_ult = old_low < operand_low;
  assign low_slt = $signed(old_low) < $signed(operand_low);
  assign high_ult = old_high < operand_high;
  assign high_slt = $signed(old_high) < $signed(operand_high);
  assign high_eq = old_high == operand_high;
  assign less_unsigned = wide ? (high_ult || (high_eq && low_ult)) : low_ult;
  assign less_signed = wide ? (high_slt || (high_eq && low_ult)) : low_slt;

  // Compare value for CAS
  logic compare_low_eq;
  logic compare_high_eq;
  logic compare_match;

  assign compare_low_eq  = old_low == compare_i[HalfW-1:0];
  assign compare_high_eq = old_high == compare_i[63:HalfW];
  assign compare_match   = compare_low_eq && (compare_high_eq || !wide);

  // Select the result
  logic [63:0] result;

  always_comb begin
    write_o = 1'b1;
    case (op_i)
      AMO_ADD:  result = {sum_high, sum_low[HalfW-1:0]};
      AMO_AND:  result = old_i & operand_i;
      AMO_OR:   result = old_i | operand_i;
      AMO_XOR:  result = old_i ^ operand_i;
      AMO_SMAX: result = less_signed ? operand_i : old_i;
      AMO_SMIN: result = less_signed ? old_i : operand_i;
      AMO_UMAX: result = less_unsigned ? operand_i : old_i;
      AMO_UMIN: result = less_unsigned ? old_i : operand_i;
      AMO_SWAP: result = operand_i;
      AMO_CAS: begin
        result  = compare_match ? operand_i : old_i;
        write_o = compare_match;
      end
      default: begin
        result  = old_i;
        write_o = 1'b0;
      end
    endcase
  end

  // Keep the upper word of a 32-bit operation
  assign new_o = wide ? result : {old_high, result[HalfW-1:0]};

endmodule
