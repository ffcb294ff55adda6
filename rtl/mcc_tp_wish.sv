// ============================================================================
// mcc_tp_wish.sv : recompaction wishes of parked writes
// ============================================================================

module mcc_tp_wish
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write candidate that found the descriptor cache's queue full
    input logic              i_drop,
    input logic [SLOT_W-1:0] i_drop_slot,

    // Slot state
    input logic [TRACKERS-1:0]            i_held,     // in the pipeline or parked
    input logic [TRACKERS-1:0]            i_parked,
    input logic [TRACKERS-1:0]            i_covered,  // segment in a write recompaction
    input logic [TRACKERS-1:0][SEG_W-1:0] i_slot_seg,

    // Wish towards the space manager
    output logic             o_valid,
    input  logic             i_ready,
    output logic [SEG_W-1:0] o_seg
);

  logic [TRACKERS-1:0] wish_r;
  logic [TRACKERS-1:0] after_r;
  logic                valid_r;
  logic [   SEG_W-1:0] seg_r;

  // ==========================================================================
  // Pick
  // ==========================================================================

  // Round robin from the slot after the last one sent. A slot whose segment
  // has just entered a write recompaction may still be picked, and the space
  // manager then takes its wish without a new entry. This keeps the segment
  // compare off the pick path.
  logic [TRACKERS-1:0] ready_vec;
  logic [TRACKERS-1:0] ahead;
  logic                pick_any;
  logic [ HSLOT_W-1:0] pick;
  logic                load;

  assign ready_vec = wish_r & i_parked;
  assign ahead     = ready_vec & after_r;
  assign pick_any  = (ready_vec != '0);
  assign load      = pick_any && (!valid_r || i_ready);

  // Lowest slot after the last one sent, else the lowest slot, as one
  // balanced tree over both sets, the slots after the last one first
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIRST_IDX:0] pick_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pick_first = first_one(FIRST_W'({ready_vec, ahead}));
  assign pick       = (int'(pick_first[FIRST_IDX-1:0]) >= TRACKERS)
                    ? HSLOT_W'(int'(pick_first[FIRST_IDX-1:0]) - TRACKERS)
                    : HSLOT_W'(pick_first[FIRST_IDX-1:0]);

  // Both sets must fit the encoder
  if (2 * TRACKERS > FIRST_W) begin : g_wide
    $error("mcc_tp_wish: 2 * TRACKERS exceeds the encoder width");
  end

  // ==========================================================================
  // Wishes
  // ==========================================================================

  // A wish lives while its slot waits in the pipeline or parks. It is dropped
  // once its segment is in a write recompaction, because that recompaction
  // locked the segment after the park and so releases or lists the write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wish_r  <= '0;
      after_r <= '0;
      valid_r <= 1'b0;
    end else begin
      for (int s = 0; s < TRACKERS; s++) begin
        if (i_drop && i_drop_slot == SLOT_W'(s)) begin
          wish_r[s] <= 1'b1;
        end else if (!i_held[s] || i_covered[s] || (load && pick == HSLOT_W'(s))) begin
          wish_r[s] <= 1'b0;
        end
      end

      if (load) begin
        valid_r <= 1'b1;
        after_r <= ~((TRACKERS'(2) << pick) - 1'b1);
      end else if (i_ready) begin
        valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      seg_r <= i_slot_seg[pick];
    end
  end

  assign o_valid = valid_r;
  assign o_seg   = seg_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_drop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop |-> 32'(i_drop_slot) < TRACKERS && i_held[HSLOT_W'(i_drop_slot)]);
  a_wish_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_seg));
  a_wish_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wish_r & ~$past(i_held)) == '0 || $past(i_drop));
`endif

endmodule
