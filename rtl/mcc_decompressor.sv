// ============================================================================
// mcc_decompressor.sv : line extract and expand, two stages
// ============================================================================

module mcc_decompressor
  import mcc_pkg::*;
#(
  parameter int META_W = 8
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  input  logic                    i_valid,
  input  logic [DS_DATA_W-1:0]    i_burst,
  input  logic [2:0]              i_gran,
  input  logic [2:0]              i_code,
  input  logic [META_W-1:0]       i_meta,

  output logic                    o_valid,
  output logic [HOST_DATA_W-1:0]  o_line,
  output logic [META_W-1:0]       o_meta
);

endmodule
