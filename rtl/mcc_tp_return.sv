// ============================================================================
// mcc_tp_return.sv : tracker pool decompressors and read line return
// ============================================================================

module mcc_tp_return
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decoded downstream responses (TAG_LINE taken here)
    input  logic                    i_rsp_valid,
    input  ds_rsp_t                 i_rsp,
    input  logic    [DS_DATA_W-1:0] i_rsp_data,
    output logic                    o_rsp_line,
    output logic    [  HSLOT_W-1:0] o_rsp_slot,

    // Slot state
    input slot_phase_e [TRACKERS-1:0]             i_phase,
    input logic        [TRACKERS-1:0][       2:0] i_gran,
    input logic        [TRACKERS-1:0][GRAN_W-1:0] i_size,
    input logic        [TRACKERS-1:0][       2:0] i_code,
    input logic        [TRACKERS-1:0]             i_partial,
    input logic        [TRACKERS-1:0][       1:0] i_resp,
    input err_type_e   [TRACKERS-1:0]             i_kind,

    // Compressed lines of buffered writes for reads of their line
    input  logic                   i_pr_valid,
    output logic                   o_pr_ready,
    input  logic [    HSLOT_W-1:0] i_pr_slot,
    input  logic [            2:0] i_pr_code,
    input  logic [HOST_DATA_W-1:0] i_pr_data,

    // Decompressed read lines to the host port
    output logic                        o_ret_valid,
    output logic      [    HSLOT_W-1:0] o_ret_slot,
    output logic      [HOST_DATA_W-1:0] o_ret_data,
    output logic      [            1:0] o_ret_resp,
    output logic                        o_ret_to_host,
    output err_type_e                   o_ret_kind
);

  localparam int DEC_META = HSLOT_W + 2 + 1 + $bits(err_type_e);

  logic      [   GRANULES-1:0] rsp_mask;
  logic                        rsp_poisoned;
  logic                        rsp_uncorr;
  logic                        rsp_land;
  logic      [            1:0] rsp_resp;
  err_type_e                   rsp_kind;
  logic      [   DEC_META-1:0] dec_in_meta;
  logic                        dec_valid;
  logic      [HOST_DATA_W-1:0] dec_line;
  logic      [   DEC_META-1:0] dec_meta;
  logic                        pr_dec_valid;
  logic      [HOST_DATA_W-1:0] pr_dec_line;
  logic      [    HSLOT_W-1:0] pr_dec_slot;

  // Burst, corrected and device fields of the response are for the codec
  // counters and the arbiter's own log, not for the slots
  /* verilator lint_off UNUSEDSIGNAL */
  ds_rsp_t                     rsp_unused;
  assign rsp_unused   = i_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Response status
  // ==========================================================================

  assign o_rsp_line   = i_rsp_valid && (i_rsp.tag.kind == TAG_LINE) && !i_rsp.write;
  assign o_rsp_slot   = HSLOT_W'(i_rsp.tag.index);
  assign rsp_mask     = slot_gran_mask(i_gran[o_rsp_slot], i_size[o_rsp_slot]);
  assign rsp_poisoned = |(i_rsp.poisoned & rsp_mask);
  assign rsp_uncorr   = |(i_rsp.uncorr & rsp_mask);

  always_comb begin
    rsp_resp = RESP_OKAY;
    rsp_kind = ERR_NONE;
    if (i_rsp.bus_error) begin
      rsp_resp = RESP_SLVERR;
      rsp_kind = ERR_DS_RESP;
    end else if (rsp_poisoned) begin
      rsp_resp = RESP_SLVERR;
      rsp_kind = ERR_POISON_READ;
    end else if (rsp_uncorr) begin
      rsp_resp = RESP_SLVERR;
      rsp_kind = ERR_UNCORRECTABLE;
    end
  end

  // ==========================================================================
  // Decompressors
  // ==========================================================================

  // A read-modify-write burst lands in the host port's read buffer two
  // cycles after its response, when a line entering the decompressor now
  // would be written there as well
  assign rsp_land   = i_rsp_valid && (i_rsp.tag.kind == TAG_RMW) && !i_rsp.write;
  assign o_pr_ready = !o_rsp_line && !rsp_land;

  mcc_decompressor #(
      .META_W(HSLOT_W)
  ) u_park_decompressor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pr_valid && o_pr_ready),
      .i_burst(DS_DATA_W'(i_pr_data)),
      .i_gran (3'd0),
      .i_code (i_pr_code),
      .i_meta (i_pr_slot),
      .o_valid(pr_dec_valid),
      .o_line (pr_dec_line),
      .o_meta (pr_dec_slot)
  );

  assign dec_in_meta = {rsp_kind, !i_partial[o_rsp_slot], rsp_resp, o_rsp_slot};

  mcc_decompressor #(
      .META_W(DEC_META)
  ) u_decompressor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_rsp_line),
      .i_burst(i_rsp_data),
      .i_gran (i_gran[o_rsp_slot]),
      .i_code (i_code[o_rsp_slot]),
      .i_meta (dec_in_meta),
      .o_valid(dec_valid),
      .o_line (dec_line),
      .o_meta (dec_meta)
  );

  // ==========================================================================
  // Zero lines
  // ==========================================================================

  // Lines returned without an access fill the gaps of the decompressor
  logic [TRACKERS-1:0] zero_cand;
  logic                zero_valid_r;
  logic [ HSLOT_W-1:0] zero_idx_r;
  logic                zero_pick_valid;
  logic [ HSLOT_W-1:0] zero_pick_idx;
  logic                zero_emit;

  for (genvar s = 0; s < TRACKERS; s++) begin : g_zero
    assign zero_cand[s] = (i_phase[s] == PH_ZERO) && !(zero_valid_r && zero_idx_r == HSLOT_W'(s));
  end

  // Upper index bits are zero for vectors narrower than the encoder
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIRST_IDX:0] zero_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign zero_first = first_one(FIRST_W'(zero_cand));
  assign zero_pick_valid = zero_first[FIRST_IDX];
  assign zero_pick_idx = HSLOT_W'(zero_first[FIRST_IDX-1:0]);

  assign zero_emit = zero_valid_r && !dec_valid && !pr_dec_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_valid_r <= 1'b0;
      zero_idx_r   <= '0;
    end else if (!zero_valid_r || zero_emit) begin
      zero_valid_r <= zero_pick_valid;
      zero_idx_r   <= zero_pick_idx;
    end
  end

  // ==========================================================================
  // Return select
  // ==========================================================================

  always_comb begin
    if (dec_valid) begin
      o_ret_slot    = dec_meta[HSLOT_W-1:0];
      o_ret_resp    = dec_meta[HSLOT_W+1:HSLOT_W];
      o_ret_to_host = dec_meta[HSLOT_W+2];
      o_ret_kind    = err_type_e'(dec_meta[DEC_META-1:HSLOT_W+3]);
      o_ret_data    = dec_line;
    end else if (pr_dec_valid) begin
      o_ret_slot    = pr_dec_slot;
      o_ret_resp    = RESP_OKAY;
      o_ret_to_host = 1'b1;
      o_ret_kind    = ERR_NONE;
      o_ret_data    = pr_dec_line;
    end else begin
      o_ret_slot    = zero_idx_r;
      o_ret_resp    = i_resp[zero_idx_r];
      o_ret_to_host = !i_partial[zero_idx_r];
      o_ret_kind    = i_kind[zero_idx_r];
      o_ret_data    = '0;
    end
  end

  assign o_ret_valid = dec_valid || pr_dec_valid || zero_emit;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rsp_line_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_line |-> int'(i_rsp.tag.index) < TRACKERS && i_phase[o_rsp_slot] == PH_READ);
  a_ret_zero_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_valid_r |-> i_phase[zero_idx_r] == PH_ZERO);
  a_park_ret_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dec_valid && pr_dec_valid));
`endif

endmodule
