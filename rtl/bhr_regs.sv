// Register file

`include "bhr_assert.svh"

module bhr_regs
  import bhr_pkg::*;
#(
  parameter bit ATOMICS_EN = 1'b1,
  parameter bit PREDICTOR_EN = 1'b1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  slice_id_t           slice_id_i,

  // APB
  input  logic                apb_psel_i,
  input  logic                apb_penable_i,
  input  logic                apb_pwrite_i,
  input  logic [ApbAddrW-1:0] apb_paddr_i,
  input  logic [ApbDataW-1:0] apb_pwdata_i,
  output logic [ApbDataW-1:0] apb_prdata_o,
  output logic                apb_pready_o,
  output logic                apb_pslverr_o,

  // Configuration
  output cfg_t                cfg_o,

  // Status
  input  logic                mem_ready_i,
  input  logic [MshrIdxW:0]   mshr_busy_i,
  input  wcb_mask_t           wcb_valid_i,

  // Error events
  input  err_event_t          axi_rd_err_i,
  input  err_event_t          axi_wr_err_i,
  input  err_event_t          proto_err_i,
  input  err_event_t          wcb_err_i,

  output logic                irq_o
);

endmodule
