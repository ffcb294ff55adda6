// ============================================================================
// fv_burst_exclusive.sv : formal harness, burst rewrite exclusion
// ============================================================================

module fv_burst_exclusive
  import mcc_pkg::*;
#(
    parameter int TRACKERS = 4,
    localparam int ENTRIES = TRACKERS + RESERVED_SLOTS,
    localparam int ENT_W = $clog2(ENTRIES),
    localparam int BURSTS = 4,
    localparam int HSLOT_W = $clog2(TRACKERS)
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic      [       AGE_W-1:0] i_now,        // free: ages order nothing here
    input logic                         i_bop_valid,
    input burst_op_t                    i_bop,
    input bop_mask_t                    i_bop_mask,
    input logic                         i_line_rel_valid,
    input logic      [      SLOT_W-1:0] i_line_rel_slot,
    input logic                         i_brel_valid,
    input logic      [      SLOT_W-1:0] i_brel_slot,
    input logic                         i_ds_ready,
    input logic      [     HSLOT_W-1:0] i_ds_pick_idx,
    input logic                         i_alloc,
    input logic      [     HSLOT_W-1:0] i_alloc_slot,
    input logic                         i_write_closed,
    input logic      [     HSLOT_W-1:0] i_grp_pick_idx,
    input logic                         i_grp_ready,
    input logic                         i_mark_done,
    input logic      [       SEG_W-1:0] i_mark_seg,
    input logic      [    SBURST_W-1:0] i_mark_sburst,
    input logic      [BURST_ADDR_W-1:0] i_mark_burst,
    input logic      [    GRANULES-1:0] i_mark_gran
);

  logic                                     ds_valid;
  logic    [TRACKERS-1:0]                   ds_cand;
  logic    [TRACKERS-1:0]                   grp_cand;
  ds_req_t                                  ds_req;
  ds_mask_t                                 ds_mask;
  logic                                     grp_valid;
  group_t                                   grp;
  logic    [ ENTRIES-1:0]                   hold;
  logic    [ ENTRIES-1:0]                   granted;
  logic    [ ENTRIES-1:0]                   writer;
  logic    [ ENTRIES-1:0]                   issued;
  logic    [ ENTRIES-1:0]                   sent;
  logic    [ ENTRIES-1:0][BURST_ADDR_W-1:0] burst;
  logic    [ ENTRIES-1:0][     ENTRIES-1:0] waits;

  mcc_tp_burst_check #(
      .TRACKERS(TRACKERS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_bop_valid     (i_bop_valid),
      .i_bop           (i_bop),
      .i_bop_mask      (i_bop_mask),
      .i_line_rel_valid(i_line_rel_valid),
      .i_line_rel_slot (i_line_rel_slot),
      .i_brel_valid    (i_brel_valid),
      .i_brel_slot     (i_brel_slot),
      .i_mark_done     (i_mark_done),
      .i_mark_seg      (i_mark_seg),
      .i_mark_sburst   (i_mark_sburst),
      .i_mark_burst    (i_mark_burst),
      .i_mark_gran     (i_mark_gran),
      .o_ds_cand       (ds_cand),
      .i_ds_pick_valid (ds_cand != '0),
      .i_ds_pick_idx   (i_ds_pick_idx),
      .o_ds_valid      (ds_valid),
      .i_ds_ready      (i_ds_ready),
      .o_ds_req        (ds_req),
      .o_ds_mask       (ds_mask),
      .i_alloc         (i_alloc),
      .i_alloc_slot    (i_alloc_slot),
      .i_write_closed  (i_write_closed),
      .o_grp_cand      (grp_cand),
      .i_grp_pick_valid(grp_cand != '0),
      .i_grp_pick_idx  (i_grp_pick_idx),
      .i_grp_pick_win  (TRACKERS'(1) << i_grp_pick_idx),
      .o_grp_valid     (grp_valid),
      .i_grp_ready     (i_grp_ready),
      .o_grp           (grp),
      .o_hold          (hold),
      .o_granted       (granted),
      .o_writer        (writer),
      .o_issued        (issued),
      .o_sent          (sent),
      .o_burst         (burst),
      .o_wait          (waits)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Results arrive only for entries that hold nothing, and releases only
  // come for reads that were issued and groups that were sent
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_bop_valid) begin
      assume (int'(i_bop.slot) < ENTRIES);
      assume (!hold[ENT_W'(i_bop.slot)]);
      assume ((i_bop.kind == BOP_SCRUB) == (int'(i_bop.slot) >= TRACKERS));
      assume (i_bop.burst < BURSTS);
      assume (!(i_write_closed && i_bop.kind == BOP_WRITE));
    end
    if (i_line_rel_valid) begin
      assume (int'(i_line_rel_slot) < ENTRIES);
      assume (hold[ENT_W'(i_line_rel_slot)] && issued[ENT_W'(i_line_rel_slot)]);
    end
    if (i_brel_valid) begin
      assume (int'(i_brel_slot) < ENTRIES);
      assume (hold[ENT_W'(i_brel_slot)] && sent[ENT_W'(i_brel_slot)]);
    end
    // Any waiting read or group may be picked, so the proof holds for every
    // order
    if (ds_cand != '0) begin
      assume (ds_cand[i_ds_pick_idx]);
    end
    if (grp_cand != '0) begin
      assume (grp_cand[i_grp_pick_idx]);
    end
    if (i_line_rel_valid && i_brel_valid) begin
      assume (i_line_rel_slot != i_brel_slot);
    end
  end

  // --------------------------------------------------------------------------
  // Arrival order
  // --------------------------------------------------------------------------

  // earlier_r[e][f]: f held the burst check when e arrived
  logic [ENTRIES-1:0]              leaving;
  logic [ENTRIES-1:0][ENTRIES-1:0] earlier_r;
  logic                            arrive;

  // The check takes a result in every cycle
  assign arrive = i_bop_valid && i_rst_n
               && (i_bop.kind == BOP_READ || i_bop.kind == BOP_WRITE || i_bop.kind == BOP_SCRUB);

  always_comb begin
    leaving = '0;
    if (i_line_rel_valid) leaving[ENT_W'(i_line_rel_slot)] = 1'b1;
    if (i_brel_valid) leaving[ENT_W'(i_brel_slot)] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      earlier_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        earlier_r[e] <= earlier_r[e] & ~leaving;
        if (leaving[e]) begin
          earlier_r[e] <= '0;
        end
      end
      if (arrive) begin
        earlier_r[ENT_W'(i_bop.slot)] <= hold & ~leaving;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // No two rewrites of one burst are granted together, and of two writers
  // one waits for the other. A writer also waits for every reader that
  // arrived before it. Readers are not held back by writers.
  always_comb begin
    if (i_rst_n && !init_r) begin
      for (int e = 0; e < ENTRIES; e++) begin
        for (int f = 0; f < ENTRIES; f++) begin
          if (e != f && hold[e] && hold[f] && burst[e] == burst[f] && writer[e] && writer[f]) begin
            assert (!(granted[e] && granted[f]));
            assert (waits[e][f] || waits[f][e]);
          end
          if (e != f && hold[e] && hold[f] && burst[e] == burst[f] && writer[e]
              && earlier_r[e][f]) begin
            assert (waits[e][f] && !granted[e]);
          end
          if (hold[e] && !writer[e]) begin
            assert (!waits[e][f]);
          end
          if (waits[e][f]) begin
            assert (hold[e] && hold[f] && e != f);
          end
        end
        if (sent[e] || issued[e]) begin
          assert (hold[e] && granted[e]);
        end
        if (issued[e]) begin
          assert (!writer[e]);
        end
        if (hold[e]) begin
          assert (burst[e] < BURSTS);
        end
      end
    end
  end

endmodule
