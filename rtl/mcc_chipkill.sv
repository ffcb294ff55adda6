// ============================================================================
// mcc_chipkill.sv : RS(10,8) burst decoder, device counts and erasure
// ============================================================================

module mcc_chipkill
  import mcc_pkg::*;
#(
  parameter int META_W = 16
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [15:0]                   i_corr_limit,

  // Received burst; o_in_ready drops only on an output collision
  input  logic                          i_valid,
  output logic                          o_in_ready,
  input  logic [DS_DATA_W-1:0]          i_data,
  input  logic [DS_USER_W-1:0]          i_user,
  input  logic                          i_subch,
  input  logic                          i_rank,
  input  logic [CODEWORDS-1:0]          i_ignore,
  input  logic [META_W-1:0]             i_meta,

  // Clean bursts one cycle later, corrected ones three
  output logic                          o_valid,
  output logic [DS_DATA_W-1:0]          o_data,
  output logic [CODEWORDS-1:0]          o_uncorr,
  output logic [CODEWORDS-1:0]          o_poisoned,
  output logic                          o_corrected,
  output logic [DEV_IDX_W-1:0]          o_device,
  output logic [15:0]                   o_syndrome,
  output logic [META_W-1:0]             o_meta,

  // Device state
  output logic [ALL_DEVICES-1:0][15:0]  o_dev_count,
  output logic [ALL_DEVICES-1:0]        o_failed,
  output logic                          o_ev_dev_failed
);

endmodule
