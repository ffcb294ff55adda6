// ============================================================================
// mcc_tp_writes.sv : tracker pool merge queue, completions and mark busy
// ============================================================================

module mcc_tp_writes
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot state
    input slot_phase_e [TRACKERS-1:0]                  i_phase,
    input logic        [TRACKERS-1:0]                  i_write,
    input logic        [TRACKERS-1:0]                  i_wbuf_ok,
    input logic        [TRACKERS-1:0][            1:0] i_resp,
    input logic        [TRACKERS-1:0][            2:0] i_gran,
    input logic        [TRACKERS-1:0][     GRAN_W-1:0] i_size,
    input logic        [TRACKERS-1:0][LINE_ADDR_W-1:0] i_line_addr,

    // Host write placed by the result taken this cycle
    input logic                i_bop_write,
    input logic [ HSLOT_W-1:0] i_bop_slot,
    input logic [   SEG_W-1:0] i_bop_seg,
    input logic [SBURST_W-1:0] i_bop_sburst,
    input logic [         2:0] i_bop_gran,
    input logic [  GRAN_W-1:0] i_bop_size,

    // Mark in progress and the granules of host writes placed in its burst
    input  logic [   SEG_W-1:0] i_mark_seg,
    input  logic [SBURST_W-1:0] i_mark_sburst,
    output logic [GRANULES-1:0] o_mark_busy_gran,

    // Partial-write merge queue, its oldest member by allocation order
    output logic [TRACKERS-1:0] o_merge_cand,
    input  logic                i_merge_pick_valid,
    input  logic [ HSLOT_W-1:0] i_merge_pick_idx,
    output logic                o_mrg_pend_valid,
    output logic [ HSLOT_W-1:0] o_mrg_pend_slot,
    input  logic                i_mrg_take,

    // Write completions to the host port
    output logic               o_wdone_valid,
    output logic [HSLOT_W-1:0] o_wdone_slot,
    output logic [        1:0] o_wdone_resp
);

  // ==========================================================================
  // Writes waiting on a marked burst
  // ==========================================================================

  // A write placed after a group in its burst waits for that group, so its
  // line must not take the group's poison mark. The bop taken in this cycle
  // counts as well. The burst check keeps the burst of group leaders only,
  // so each write keeps the burst within its segment here.
  logic [TRACKERS-1:0][SBURST_W-1:0] write_sburst_r;
  logic [GRANULES-1:0]               mark_busy;

  always_ff @(posedge i_clk) begin
    if (i_bop_write) begin
      write_sburst_r[i_bop_slot] <= i_bop_sburst;
    end
  end

  always_comb begin
    mark_busy = '0;
    for (int s = 0; s < TRACKERS; s++) begin
      if (i_phase[s] == PH_GROUP && write_sburst_r[s] == i_mark_sburst
          && i_line_addr[s][LINE_ADDR_W-1:LINE_IDX_W] == i_mark_seg) begin
        mark_busy = mark_busy | slot_gran_mask(i_gran[s], i_size[s]);
      end
    end
    if (i_bop_write && i_bop_seg == i_mark_seg && i_bop_sburst == i_mark_sburst) begin
      mark_busy = mark_busy | slot_gran_mask(i_bop_gran, i_bop_size);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mark_busy_gran <= '0;
    end else begin
      o_mark_busy_gran <= mark_busy;
    end
  end

  // ==========================================================================
  // Partial-write merge
  // ==========================================================================

  logic               merge_valid_r;
  logic [HSLOT_W-1:0] merge_idx_r;

  for (genvar s = 0; s < TRACKERS; s++) begin : g_merge
    assign o_merge_cand[s] = (i_phase[s] == PH_MERGE) && i_wbuf_ok[s]
                          && !(merge_valid_r && merge_idx_r == HSLOT_W'(s));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
      merge_idx_r   <= '0;
    end else if (!merge_valid_r || i_mrg_take) begin
      merge_valid_r <= i_merge_pick_valid;
      merge_idx_r   <= i_merge_pick_idx;
    end
  end

  assign o_mrg_pend_valid = merge_valid_r;
  assign o_mrg_pend_slot  = merge_idx_r;

  // ==========================================================================
  // Write completions
  // ==========================================================================

  logic [TRACKERS-1:0] done_cand;
  logic                done_pick_valid;
  logic [ HSLOT_W-1:0] done_pick_idx;

  // A slot is released in the cycle its completion is presented, so the host
  // port never sees a completion for a slot that was handed out again
  for (genvar s = 0; s < TRACKERS; s++) begin : g_done
    assign done_cand[s] = (i_phase[s] == PH_DONE) && !(o_wdone_valid && o_wdone_slot == HSLOT_W'(s));
  end

  // Upper index bits are zero for vectors narrower than the encoder
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIRST_IDX:0] done_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done_first = first_one(FIRST_W'(done_cand));
  assign done_pick_valid = done_first[FIRST_IDX];
  assign done_pick_idx = HSLOT_W'(done_first[FIRST_IDX-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wdone_valid <= 1'b0;
    end else begin
      o_wdone_valid <= done_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_pick_valid) begin
      o_wdone_slot <= done_pick_idx;
      o_wdone_resp <= i_resp[done_pick_idx];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_mrg_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mrg_take |-> o_mrg_pend_valid);
  a_merge_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge_valid_r |-> i_phase[merge_idx_r] == PH_MERGE);
  a_wdone_slot_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wdone_valid |-> i_write[o_wdone_slot] && i_phase[o_wdone_slot] == PH_DONE);
`endif

endmodule
