// ============================================================================
// mcc_compressor.sv : eight-way line encoder, three stages
// ============================================================================

module mcc_compressor
  import mcc_pkg::*;
#(
  parameter int META_W = 8
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  input  logic                    i_valid,
  input  logic [HOST_DATA_W-1:0]  i_data,
  input  logic [HOST_STRB_W-1:0]  i_strb,
  input  logic                    i_partial,   // pass data and strobes through
  input  logic [META_W-1:0]       i_meta,

  output logic                    o_valid,
  output logic [2:0]              o_code,
  output logic [GRAN_W-1:0]       o_size,
  output logic [HOST_DATA_W-1:0]  o_data,      // packed from byte 0, zero above
  output logic [HOST_STRB_W-1:0]  o_strb,
  output logic                    o_partial,
  output logic [META_W-1:0]       o_meta
);

endmodule
