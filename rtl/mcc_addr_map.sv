// ============================================================================
// mcc_addr_map.sv : DRAM address fields and row-hammer gate
// ============================================================================

module mcc_addr_map
  import mcc_pkg::*;
#(
  parameter bit ROWHAMMER_EN = 1'b1
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  cfg_t                    i_cfg,

  // Arbitrated command
  input  logic                    i_valid,
  output logic                    o_ready,
  input  logic                    i_write,
  input  logic [BURST_ADDR_W-1:0] i_burst,
  input  logic [DS_ID_W-1:0]      i_id,

  // Command towards the AXI address channels
  output logic                    o_valid,
  input  logic                    i_ready,
  output logic                    o_write,
  output logic [DRAM_ADDR_W-1:0]  o_addr,
  output logic [DS_ID_W-1:0]      o_id,

  // Neighbour-refresh requests
  output logic                    o_nrr_valid,
  input  logic                    i_nrr_ready,
  output logic                    o_nrr_subch,
  output logic                    o_nrr_rank,
  output logic [MAP_BANK_W-1:0]   o_nrr_bank,
  output logic [MAP_ROW_W-1:0]    o_nrr_row
);

endmodule
