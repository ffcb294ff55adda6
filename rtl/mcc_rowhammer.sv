// ============================================================================
// mcc_rowhammer.sv : per-bank space-saving activation tables
// ============================================================================

module mcc_rowhammer
  import mcc_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  cfg_t                    i_cfg,

  // One access per cycle at most
  input  logic                    i_valid,
  output logic                    o_ready,
  input  dram_loc_t               i_loc,
  input  logic [DS_ID_W-1:0]      i_id,
  input  logic                    i_write,

  // Accesses allowed to issue, held rows released after their refresh
  output logic                    o_valid,
  input  logic                    i_ready,
  output dram_loc_t               o_loc,
  output logic [DS_ID_W-1:0]      o_id,
  output logic                    o_write,

  output logic                    o_nrr_valid,
  input  logic                    i_nrr_ready,
  output logic                    o_nrr_subch,
  output logic                    o_nrr_rank,
  output logic [MAP_BANK_W-1:0]   o_nrr_bank,
  output logic [MAP_ROW_W-1:0]    o_nrr_row
);

endmodule
