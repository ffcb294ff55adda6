// ============================================================================
// mcc_compressor.sv : eight-way line encoder, three stages
// ============================================================================

module mcc_compressor
  import mcc_pkg::*;
#(
    parameter int META_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_valid,
    input logic [HOST_DATA_W-1:0] i_data,
    input logic                   i_alt,       // take i_alt_data in place of i_data
    input logic [HOST_DATA_W-1:0] i_alt_data,
    input logic [HOST_STRB_W-1:0] i_strb,
    input logic                   i_partial,  // pass data and strobes through
    input logic [     META_W-1:0] i_meta,

    output logic                   o_valid,
    output logic [            2:0] o_code,
    output logic [     GRAN_W-1:0] o_size,
    output logic [HOST_DATA_W-1:0] o_data,     // packed from byte 0, zero above
    output logic [HOST_STRB_W-1:0] o_strb,
    output logic                   o_partial,
    output logic [     META_W-1:0] o_meta
);

  localparam int W8 = 8;  // 8-byte words per line
  localparam int W4 = 16;  // 4-byte words per line

  typedef logic [63:0] word8_t;
  typedef logic [31:0] word4_t;

  // ==========================================================================
  // Stage 1: differences against the base words
  // ==========================================================================

  // The differences of both inputs are formed side by side and chosen after,
  // so the late select and its fan-out do not lie before the subtracts
  word8_t [W8-1:0] in_w8;
  word4_t [W4-1:0] in_w4;
  word8_t [W8-1:0] alt_w8;
  word4_t [W4-1:0] alt_w4;
  word8_t [W8-1:0] in_d8;
  word4_t [W4-1:0] in_d4;
  word8_t [W8-1:0] alt_d8;
  word4_t [W4-1:0] alt_d4;
  logic   [HOST_DATA_W-1:0] sel_data;

  assign in_w8  = i_data;
  assign in_w4  = i_data;
  assign alt_w8 = i_alt_data;
  assign alt_w4 = i_alt_data;

  always_comb begin
    for (int i = 0; i < W8; i++) begin
      in_d8[i]  = in_w8[i] - in_w8[0];
      alt_d8[i] = alt_w8[i] - alt_w8[0];
    end
    for (int i = 0; i < W4; i++) begin
      in_d4[i]  = in_w4[i] - in_w4[0];
      alt_d4[i] = alt_w4[i] - alt_w4[0];
    end
  end

  assign sel_data = i_alt ? i_alt_data : i_data;

  logic                     s1_valid_r;
  logic   [HOST_DATA_W-1:0] s1_data_r;
  logic   [HOST_STRB_W-1:0] s1_strb_r;
  logic                     s1_partial_r;
  logic   [     META_W-1:0] s1_meta_r;
  logic                     s1_zero_r;
  word8_t [         W8-1:0] s1_d8_r;
  word4_t [         W4-1:0] s1_d4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_data_r    <= sel_data;
      s1_strb_r    <= i_strb;
      s1_partial_r <= i_partial;
      s1_meta_r    <= i_meta;
      s1_zero_r    <= i_alt ? (i_alt_data == '0) : (i_data == '0);
      s1_d8_r      <= i_alt ? alt_d8 : in_d8;
      s1_d4_r      <= i_alt ? alt_d4 : in_d4;
    end
  end

  // ==========================================================================
  // Stage 2: fit checks and choice
  // ==========================================================================

  // A difference fits n signed bits when bits [63:n-1] are all equal
  function automatic logic fits8(input word8_t value, input int bits);
    word8_t upper;
    word8_t ones;
    ones  = '1;
    upper = value >> (bits - 1);
    fits8 = (upper == '0) || (upper == (ones >> (bits - 1)));
  endfunction

  function automatic logic fits4(input word4_t value, input int bits);
    word4_t upper;
    word4_t ones;
    ones  = '1;
    upper = value >> (bits - 1);
    fits4 = (upper == '0) || (upper == (ones >> (bits - 1)));
  endfunction

  logic [ENC_B4D2:0] fit;
  logic [       2:0] choice;

  always_comb begin
    fit[ENC_ZERO] = s1_zero_r;
    fit[ENC_REP8] = 1'b1;
    fit[ENC_B8D1] = 1'b1;
    fit[ENC_B8D2] = 1'b1;
    fit[ENC_B8D4] = 1'b1;
    fit[ENC_B4D1] = 1'b1;
    fit[ENC_B4D2] = 1'b1;
    for (int i = 1; i < W8; i++) begin
      fit[ENC_REP8] &= (s1_d8_r[i] == '0);
      fit[ENC_B8D1] &= fits8(s1_d8_r[i], 8);
      fit[ENC_B8D2] &= fits8(s1_d8_r[i], 16);
      fit[ENC_B8D4] &= fits8(s1_d8_r[i], 32);
    end
    for (int i = 1; i < W4; i++) begin
      fit[ENC_B4D1] &= fits4(s1_d4_r[i], 8);
      fit[ENC_B4D2] &= fits4(s1_d4_r[i], 16);
    end
  end

  // Fewest granules first, ties to the lower code: 0, 1, 2, 3, 5, 4, 6, 7
  always_comb begin
    if (fit[ENC_ZERO]) begin
      choice = ENC_ZERO;
    end else if (fit[ENC_REP8]) begin
      choice = ENC_REP8;
    end else if (fit[ENC_B8D1]) begin
      choice = ENC_B8D1;
    end else if (fit[ENC_B8D2]) begin
      choice = ENC_B8D2;
    end else if (fit[ENC_B4D1]) begin
      choice = ENC_B4D1;
    end else if (fit[ENC_B8D4]) begin
      choice = ENC_B8D4;
    end else if (fit[ENC_B4D2]) begin
      choice = ENC_B4D2;
    end else begin
      choice = ENC_RAW;
    end
  end

  logic                         s2_valid_r;
  logic [HOST_DATA_W-1:0]       s2_data_r;
  logic [HOST_STRB_W-1:0]       s2_strb_r;
  logic                         s2_partial_r;
  logic [     META_W-1:0]       s2_meta_r;
  logic [            2:0]       s2_code_r;
  logic [         W8-1:0][31:0] s2_d8_r;
  logic [         W4-1:0][15:0] s2_d4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_data_r    <= s1_data_r;
      s2_strb_r    <= s1_strb_r;
      s2_partial_r <= s1_partial_r;
      s2_meta_r    <= s1_meta_r;
      s2_code_r    <= choice;
      for (int i = 0; i < W8; i++) begin
        s2_d8_r[i] <= s1_d8_r[i][31:0];
      end
      for (int i = 0; i < W4; i++) begin
        s2_d4_r[i] <= s1_d4_r[i][15:0];
      end
    end
  end

  // ==========================================================================
  // Stage 3: packing
  // ==========================================================================

  logic [HOST_DATA_W-1:0] packed_line;

  always_comb begin
    packed_line = '0;
    case (s2_code_r)
      ENC_ZERO: packed_line = '0;
      ENC_REP8: packed_line[63:0] = s2_data_r[63:0];
      ENC_B8D1: begin
        packed_line[63:0] = s2_data_r[63:0];
        for (int i = 0; i < W8; i++) begin
          packed_line[64+8*i+:8] = s2_d8_r[i][7:0];
        end
      end
      ENC_B8D2: begin
        packed_line[63:0] = s2_data_r[63:0];
        for (int i = 0; i < W8; i++) begin
          packed_line[64+16*i+:16] = s2_d8_r[i][15:0];
        end
      end
      ENC_B8D4: begin
        packed_line[63:0] = s2_data_r[63:0];
        for (int i = 0; i < W8; i++) begin
          packed_line[64+32*i+:32] = s2_d8_r[i];
        end
      end
      ENC_B4D1: begin
        packed_line[31:0] = s2_data_r[31:0];
        for (int i = 0; i < W4; i++) begin
          packed_line[32+8*i+:8] = s2_d4_r[i][7:0];
        end
      end
      ENC_B4D2: begin
        packed_line[31:0] = s2_data_r[31:0];
        for (int i = 0; i < W4; i++) begin
          packed_line[32+16*i+:16] = s2_d4_r[i];
        end
      end
      default:  packed_line = s2_data_r;
    endcase
  end

  logic                   s3_valid_r;
  logic [HOST_DATA_W-1:0] s3_data_r;
  logic [HOST_STRB_W-1:0] s3_strb_r;
  logic                   s3_partial_r;
  logic [     META_W-1:0] s3_meta_r;
  logic [            2:0] s3_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_data_r    <= s2_partial_r ? s2_data_r : packed_line;
      s3_strb_r    <= s2_strb_r;
      s3_partial_r <= s2_partial_r;
      s3_meta_r    <= s2_meta_r;
      s3_code_r    <= s2_code_r;
    end
  end

  assign o_valid   = s3_valid_r;
  assign o_code    = s3_code_r;
  assign o_size    = enc_granules(enc_e'(s3_code_r));
  assign o_data    = s3_data_r;
  assign o_strb    = s3_strb_r;
  assign o_partial = s3_partial_r;
  assign o_meta    = s3_meta_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_valid_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##3 o_valid);

  a_packed_zero_above :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_partial |-> (o_data >> (64 * o_size)) == '0);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_code, o_partial}
  ));
`endif

endmodule
