// System testbench shared state

package bhr_tb_pkg;
  import bhr_pkg::*;

  // Reference model and memory pattern over DPI
  import "DPI-C" function void bhr_model_init(input int verbose);
  import "DPI-C" function void bhr_model_initial_line(
    input longint line,
    output bit [LineBits-1:0] data
  );
  import "DPI-C" function void bhr_model_set_initial(
    input longint line,
    input bit [LineBits-1:0] data
  );
  import "DPI-C" function void bhr_model_device_reset(input longint now);
  import "DPI-C" function void bhr_model_taint_line(input longint line);
  import "DPI-C" function void bhr_model_store(
    input int handle,
    input int chiplet,
    input int slice,
    input int scope,
    input longint addr,
    input bit [SectorBytes-1:0] mask,
    input bit [SectorBits-1:0] data,
    input longint accept
  );
  import "DPI-C" function void bhr_model_store_ack(
    input int handle,
    input longint now,
    input int error
  );
  import "DPI-C" function void bhr_model_release_accept(
    input int handle,
    input int slice,
    input int scope,
    input longint now
  );
  import "DPI-C" function void bhr_model_release_done(
    input int handle,
    input int slice,
    input longint now,
    input int error
  );
  import "DPI-C" function void bhr_model_load_accept(
    input int handle,
    input longint now
  );
  import "DPI-C" function int bhr_model_load_check(
    input int handle,
    input int chiplet,
    input longint addr,
    input longint accept,
    input longint response,
    input bit [SectorBits-1:0] data,
    input int error
  );
  import "DPI-C" function void bhr_model_load_drop(input int handle);
  import "DPI-C" function int bhr_model_atomic_check(
    input int handle,
    input int chiplet,
    input longint addr,
    input bit [SectorBytes-1:0] mask,
    input longint accept,
    input longint response,
    input bit [SectorBits-1:0] data
  );
  import "DPI-C" function int bhr_model_stats(input int which);

  localparam int unsigned HbmLatency = 150;
  localparam int unsigned D2dStages = 7;

  // Memory image, metadata and error injection, shared by the four controllers
  line_data_t mem_data[line_t];
  axi_user_t mem_meta[line_t];
  int unsigned rd_err_left[line_t];
  int unsigned wr_err_left[line_t];
  bit line_tainted[line_t];
  bit rd_err_all;
  bit wr_err_all;
  bit rd_err_decode;

  // Controller knobs (percent of cycles a ready or valid is held low)
  int unsigned hbm_ar_stall = 0;
  int unsigned hbm_aw_stall = 0;
  int unsigned hbm_w_stall = 0;
  int unsigned hbm_b_stall = 0;
  int unsigned hbm_ready_delay[NumChiplets];

  // Read latency of every controller in cycles, or 0 for the controller's own parameter
  int unsigned hbm_read_latency = 0;

  // Statistics
  int unsigned stat_reads;
  int unsigned stat_writes;
  int unsigned stat_token_only;
  int unsigned stat_read_errors;
  int unsigned stat_write_errors;
  int unsigned stat_reads_in_flight;

  // Time and error count
  longint unsigned tb_cycle;
  int unsigned tb_errors;
  int unsigned tb_error_limit = 20;

  function automatic void tb_fail(string msg);
    tb_errors++;
    if (tb_errors <= tb_error_limit) begin
      $display("ERROR @%0d: %s", tb_cycle, msg);
    end
  endfunction

  // Read and write the memory image
  function automatic line_data_t mem_read(line_t line);
    bit [LineBits-1:0] data;
    if (mem_data.exists(line)) begin
      return mem_data[line];
    end
    bhr_model_initial_line(longint'(line), data);
    return line_data_t'(data);
  endfunction

  function automatic axi_user_t meta_read(line_t line);
    axi_user_t reset_value;
    if (mem_meta.exists(line)) begin
      return mem_meta[line];
    end
    reset_value.owner = 1'b1;
    reset_value.count = token_cnt_t'(Tokens);
    return reset_value;
  endfunction

  // Build an address from a line and a sector
  function automatic addr_t line_addr(line_t line, int unsigned sector);
    return {line, 7'(sector * SectorBytes)};
  endfunction

  // Pick a line whose home slice and set are given, starting the search at seed
  function automatic line_t find_line(int home, int set, longint unsigned seed);
    line_t line;
    line = line_t'(seed);
    for (int unsigned i = 0; i < 1000000; i++) begin
      if ((home < 0 || int'(home_slice(line)) == home) && (set < 0 || int'(set_index(line)) == set)) begin
        return line;
      end
      line = line + 1'b1;
    end
    tb_fail("find_line found no line");
    return line;
  endfunction


  // One crossbar operation of a streaming multiprocessor, sent to one slice or, for a release, two
  class bhr_tb_txn;
    int unsigned handle;
    int          chiplet;
    int          stream;
    xbar_req_t   req;
    bit [1:0]    targets;
    bit [1:0]    accepted;
    bit [1:0]    answered;
    xbar_id_t    id[2];
    longint      t_issue;
    longint      t_accept[2];
    longint      t_response[2];
    longint      t_done;
    bit          done;
    bit          dropped;
    bit          error;
    bit          expect_error;
    bit          check_value;
    bit          model_atomic;
    sector_data_t rdata;

    function new(int unsigned handle);
      this.handle = handle;
      this.t_accept = '{-1, -1};
      this.t_response = '{-1, -1};
      this.t_done = -1;
      this.check_value = 1'b1;
    endfunction

    // Latency of the slowest slice that answered
    function longint latency();
      longint worst;
      worst = 0;
      for (int p = 0; p < 2; p++) begin
        if (targets[p] && t_response[p] - t_accept[p] > worst) begin
          worst = t_response[p] - t_accept[p];
        end
      end
      return worst;
    endfunction
  endclass

  // Pick a line of the given home parity in the given set (a set fixes the parity of the home
  // index, so only half of the homes of that parity occur in it)
  function automatic line_t find_line_in_set(int parity, int set, longint unsigned seed);
    line_t line;
    line = line_t'(seed);
    for (int unsigned i = 0; i < 1000000; i++) begin
      if (int'(home_slice(line) % 2) == parity && int'(set_index(line)) == set) begin
        return line;
      end
      line = line + 1'b1;
    end
    tb_fail("find_line_in_set found no line");
    return line;
  endfunction

endpackage
