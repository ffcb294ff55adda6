// ============================================================================
// mcc_decompressor.sv : line extract and expand, two stages
// ============================================================================

module mcc_decompressor
  import mcc_pkg::*;
#(
    parameter int META_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_valid,
    input logic [DS_DATA_W-1:0] i_burst,
    input logic [          2:0] i_gran,
    input logic [          2:0] i_code,
    input logic [   META_W-1:0] i_meta,

    output logic                   o_valid,
    output logic [HOST_DATA_W-1:0] o_line,
    output logic [     META_W-1:0] o_meta
);

  localparam int W8 = 8;
  localparam int W4 = 16;

  typedef logic [63:0] word8_t;
  typedef logic [31:0] word4_t;

  // ==========================================================================
  // Stage 1: extract and sign-extend the deltas
  // ==========================================================================

  // The burst arrives late from the response broadcast, so this stage only
  // aligns the line and picks its deltas; every sum is formed in stage 2
  logic   [DS_DATA_W-1:0]       stored;
  logic   [       W8-1:0][32:0] in_delta8;  // sign and low half
  word4_t [       W4-1:0]       in_delta4;

  assign stored = i_burst >> (64 * i_gran);

  always_comb begin
    for (int i = 0; i < W8; i++) begin
      case (i_code)
        ENC_B8D1: in_delta8[i] = {{25{stored[64+8*i+7]}}, stored[64+8*i+:8]};
        ENC_B8D2: in_delta8[i] = {{17{stored[64+16*i+15]}}, stored[64+16*i+:16]};
        ENC_B8D4: in_delta8[i] = {stored[64+32*i+31], stored[64+32*i+:32]};
        default:  in_delta8[i] = '0;
      endcase
    end
    for (int i = 0; i < W4; i++) begin
      case (i_code)
        ENC_B4D1: in_delta4[i] = {{24{stored[32+8*i+7]}}, stored[32+8*i+:8]};
        ENC_B4D2: in_delta4[i] = {{16{stored[32+16*i+15]}}, stored[32+16*i+:16]};
        default:  in_delta4[i] = '0;
      endcase
    end
  end

  logic                        s1_valid_r;
  logic [DS_DATA_W-1:0]        s1_stored_r;
  logic [          2:0]        s1_code_r;
  logic [   META_W-1:0]        s1_meta_r;
  logic [       W8-1:0][32:0]  s1_delta8_r;
  word4_t [     W4-1:0]        s1_delta4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  // The stage takes its data in every cycle, so the valid input, which comes
  // late from the response broadcast, drives no enable of these registers.
  // Stage 2 reads them only behind s1_valid_r.
  always_ff @(posedge i_clk) begin
    s1_stored_r <= stored;
    s1_code_r   <= i_code;
    s1_meta_r   <= i_meta;
    s1_delta8_r <= in_delta8;
    s1_delta4_r <= in_delta4;
  end

  // ==========================================================================
  // Stage 2: add the base
  // ==========================================================================

  // An 8-byte word is base + sext(delta). Only the low half needs an adder:
  // the high half is base_hi + carry - sign, one of three values shared by
  // all eight words, so no 64-bit carry chain is built. Each 32-bit sum is
  // formed as two 16-bit halves, the upper one for both carries in and
  // chosen by the lower one's carry, so no carry chain runs over 16 bits.
  word4_t                         base_high;
  word4_t                         base_up;
  word4_t                         base_down;
  logic   [         W8-1:0][32:0] low8;  // low half of each word, and its carry
  word8_t [         W8-1:0]       sum8;
  word4_t [         W4-1:0]       sum4;
  logic   [HOST_DATA_W-1:0]       line;

  // 33-bit sum of two 32-bit words by carry select
  function automatic logic [32:0] add_select(input word4_t a, input word4_t b);
    logic [16:0] lo;
    logic [16:0] hi_c0;
    logic [16:0] hi_c1;
    lo    = {1'b0, a[15:0]} + {1'b0, b[15:0]};
    hi_c0 = {1'b0, a[31:16]} + {1'b0, b[31:16]};
    hi_c1 = {1'b0, a[31:16]} + {1'b0, b[31:16]} + 17'd1;
    return {(lo[16] ? hi_c1 : hi_c0), lo[15:0]};
  endfunction

  assign base_high = s1_stored_r[63:32];
  assign base_up   = base_high + 1'b1;
  assign base_down = base_high - 1'b1;

  always_comb begin
    for (int i = 0; i < W8; i++) begin
      low8[i] = add_select(s1_stored_r[31:0], s1_delta8_r[i][31:0]);
      case ({
        s1_delta8_r[i][32], low8[i][32]
      })
        2'b01:   sum8[i][63:32] = base_up;
        2'b10:   sum8[i][63:32] = base_down;
        default: sum8[i][63:32] = base_high;
      endcase
      sum8[i][31:0] = low8[i][31:0];
    end
    for (int i = 0; i < W4; i++) begin
      sum4[i] = word4_t'(add_select(s1_stored_r[31:0], s1_delta4_r[i]));
    end
  end

  always_comb begin
    case (s1_code_r)
      ENC_ZERO:                     line = '0;
      ENC_REP8:                     line = {W8{s1_stored_r[63:0]}};
      ENC_B8D1, ENC_B8D2, ENC_B8D4: line = sum8;
      ENC_B4D1, ENC_B4D2:           line = sum4;
      default:                      line = s1_stored_r;
    endcase
  end

  logic                   s2_valid_r;
  logic [HOST_DATA_W-1:0] s2_line_r;
  logic [     META_W-1:0] s2_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_line_r <= line;
      s2_meta_r <= s1_meta_r;
    end
  end

  assign o_valid = s2_valid_r;
  assign o_line  = s2_line_r;
  assign o_meta  = s2_meta_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_valid_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 o_valid);

  // A line never crosses its burst
  a_line_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 4'(i_gran) + enc_granules(
      enc_e'(i_code)
  ) <= 4'(GRANULES));
`endif

endmodule
