// Far-atomic ALU testbench

module bhr_amo_alu_tb;
  import bhr_pkg::*;

  localparam int unsigned VectorsPerCase = 4000;

  amo_op_e     op;
  amo_size_e   size;
  logic [63:0] old_value;
  logic [63:0] operand;
  logic [63:0] compare;
  logic [63:0] result;
  logic        write;

  bhr_amo_alu u_dut (
    .op_i     (op),
    .size_i   (size),
    .old_i    (old_value),
    .operand_i(operand),
    .compare_i(compare),
    .new_o    (result),
    .write_o  (write)
  );

  int unsigned errors = 0;
  int unsigned checked = 0;

  // Reference on integer types, written apart from the design
  function automatic void reference(input amo_op_e kind, input amo_size_e width,
                                    input longint unsigned old_in, input longint unsigned value,
                                    input longint unsigned expected, output longint unsigned next,
                                    output bit store);
    longint a_signed;
    longint b_signed;
    longint unsigned a;
    longint unsigned b;
    longint unsigned computed;
    bit narrow;
    narrow = (width == AMO_SIZE_32);
    if (narrow) begin
      a = old_in & 64'hFFFF_FFFF;
      b = value & 64'hFFFF_FFFF;
      a_signed = longint'(int'(old_in[31:0]));
      b_signed = longint'(int'(value[31:0]));
    end else begin
      a = old_in;
      b = value;
      a_signed = longint'(old_in);
      b_signed = longint'(value);
    end
    store = 1'b1;
    case (kind)
      AMO_ADD: computed = a + b;
      AMO_AND: computed = a & b;
      AMO_OR: computed = a | b;
      AMO_XOR: computed = a ^ b;
      AMO_SMAX: computed = (a_signed > b_signed) ? a : b;
      AMO_SMIN: computed = (a_signed < b_signed) ? a : b;
      AMO_UMAX: computed = (a > b) ? a : b;
      AMO_UMIN: computed = (a < b) ? a : b;
      AMO_SWAP: computed = b;
      AMO_CAS: begin
        if (narrow ? (old_in[31:0] == expected[31:0]) : (old_in == expected)) begin
          computed = b;
        end else begin
          computed = a;
          store = 1'b0;
        end
      end
      default: begin
        computed = a;
        store = 1'b0;
      end
    endcase
    // A 32-bit operation leaves the upper word as it was
    if (narrow) begin
      next = {old_in[63:32], computed[31:0]};
    end else begin
      next = computed;
    end
  endfunction

  // Operands that reach the corners: zero, all ones, sign boundaries, carries across halves
  function automatic logic [63:0] pick_value();
    case ($urandom_range(9))
      0: return 64'd0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7FFF_FFFF_FFFF_FFFF;
      4: return {$urandom(), 32'hFFFF_FFFF};
      5: return {$urandom(), 32'h8000_0000};
      6: return {32'd0, $urandom()};
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  initial begin
    longint unsigned expected_value;
    bit expected_write;
    for (int kind = int'(AMO_ADD); kind <= int'(AMO_CAS); kind++) begin
      for (int width = 0; width < 2; width++) begin
        int unsigned case_errors;
        case_errors = 0;
        for (int unsigned n = 0; n < VectorsPerCase; n++) begin
          op = amo_op_e'(kind);
          size = amo_size_e'(width);
          old_value = pick_value();
          operand = pick_value();
          // CAS compares equal about half the time
          if ($urandom_range(1) == 1) begin
            compare = old_value ^ (($urandom_range(1) == 1) ? 64'hFFFF_FFFF_0000_0000 : 64'd0);
          end else begin
            compare = pick_value();
          end
          #1;
          reference(op, size, old_value, operand, compare, expected_value, expected_write);
          checked++;
          if ((result !== expected_value) || (write !== expected_write)) begin
            case_errors++;
            errors++;
            if (case_errors <= 5) begin
              $error("%s size %0d: old %h operand %h compare %h gave %h write %0d, expected %h write %0d",
                     op.name(), 32 << width, old_value, operand, compare, result, write,
                     expected_value, expected_write);
            end
          end
        end
        $display("%s size %0d: %0d vectors, %0d mismatches", op.name(), 32 << width,
                 VectorsPerCase, case_errors);
      end
    end
    if ((errors == 0) && (checked == 20 * VectorsPerCase)) begin
      $display("TEST PASSED: %0d vectors", checked);
    end else begin
      $display("TEST FAILED: %0d mismatches in %0d vectors", errors, checked);
    end
    $finish;
  end

endmodule
