// ============================================================================
// tp_codec_models.sv : line codec stand-ins for the tracker pool testbench
// ============================================================================

// The compressor stand-in has the real unit's three-stage latency. It calls a
// line zero (code 0), small when only its first 16 bytes are used (code 2,
// two granules) and raw otherwise, and passes the bytes through unpacked.
module mcc_compressor
  import mcc_pkg::*;
#(
    parameter int META_W = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [HOST_DATA_W-1:0] i_data,
    input  logic                   i_alt,
    input  logic [HOST_DATA_W-1:0] i_alt_data,
    input  logic [HOST_STRB_W-1:0] i_strb,
    input  logic                   i_partial,
    input  logic [     META_W-1:0] i_meta,
    output logic                   o_valid,
    output logic [            2:0] o_code,
    output logic [     GRAN_W-1:0] o_size,
    output logic [HOST_DATA_W-1:0] o_data,
    output logic [HOST_STRB_W-1:0] o_strb,
    output logic                   o_partial,
    output logic [     META_W-1:0] o_meta
);

  localparam int STAGES = 3;

  logic                   valid_r  [STAGES];
  logic [HOST_DATA_W-1:0] data_r   [STAGES];
  logic [HOST_STRB_W-1:0] strb_r   [STAGES];
  logic                   partial_r[STAGES];
  logic [     META_W-1:0] meta_r   [STAGES];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STAGES; s++) begin
      if (!i_rst_n) begin
        valid_r[s] <= 1'b0;
      end else begin
        valid_r[s] <= (s == 0) ? i_valid : valid_r[s-1];
      end
      data_r[s]    <= (s == 0) ? (i_alt ? i_alt_data : i_data) : data_r[s-1];
      strb_r[s]    <= (s == 0) ? i_strb : strb_r[s-1];
      partial_r[s] <= (s == 0) ? i_partial : partial_r[s-1];
      meta_r[s]    <= (s == 0) ? i_meta : meta_r[s-1];
    end
  end

  assign o_valid   = valid_r[STAGES-1];
  assign o_data    = data_r[STAGES-1];
  assign o_strb    = strb_r[STAGES-1];
  assign o_partial = partial_r[STAGES-1];
  assign o_meta    = meta_r[STAGES-1];
  always_comb begin
    if (data_r[STAGES-1] == '0) begin
      o_code = 3'd0;
      o_size = 4'd0;
    end else if (data_r[STAGES-1][HOST_DATA_W-1:128] == '0) begin
      o_code = 3'd2;
      o_size = 4'd2;
    end else begin
      o_code = 3'd7;
      o_size = 4'd8;
    end
  end

endmodule

// The decompressor stand-in returns the burst with the first granule and code
// folded into its low bits, so the testbench sees which were used
module mcc_decompressor
  import mcc_pkg::*;
#(
    parameter int META_W = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [  DS_DATA_W-1:0] i_burst,
    input  logic [            2:0] i_gran,
    input  logic [            2:0] i_code,
    input  logic [     META_W-1:0] i_meta,
    output logic                   o_valid,
    output logic [HOST_DATA_W-1:0] o_line,
    output logic [     META_W-1:0] o_meta
);

  logic                   valid_r[2];
  logic [HOST_DATA_W-1:0] line_r [2];
  logic [     META_W-1:0] meta_r [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
      valid_r[1] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
      valid_r[1] <= valid_r[0];
    end
    line_r[0] <= i_burst ^ HOST_DATA_W'({i_gran, i_code});
    line_r[1] <= line_r[0];
    meta_r[0] <= i_meta;
    meta_r[1] <= meta_r[0];
  end

  assign o_valid = valid_r[1];
  assign o_line  = line_r[1];
  assign o_meta  = meta_r[1];

endmodule
