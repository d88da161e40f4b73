// Home agent testbench definitions

package bhr_home_tb_pkg;
  import bhr_pkg::*;

  localparam int unsigned MemLatency = 150;

  // Line contents before any write: every 64-bit word names its line and position
  function automatic line_data_t initial_data(line_t line);
    line_data_t data;
    for (int word = 0; word < LineBits / 64; word++) begin
      data[word*64+:64] = {16'hA5A5, 6'(word), 42'(line)};
    end
    return data;
  endfunction

  function automatic line_data_t random_data();
    line_data_t data;
    for (int word = 0; word < LineBits / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

endpackage
