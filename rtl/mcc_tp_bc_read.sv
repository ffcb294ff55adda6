// ============================================================================
// mcc_tp_bc_read.sv : burst check line read requests, oldest first
// ============================================================================

module mcc_tp_bc_read
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter int TRACKERS = 128,
    localparam int ENTRIES = TRACKERS + RESERVED_SLOTS,
    localparam int ENT_W = $clog2(ENTRIES),
    localparam int HSLOT_W = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read result taken this cycle
    input logic                    i_read,
    input logic [BURST_ADDR_W-1:0] i_bop_burst,
    input logic [      SLOT_W-1:0] i_bop_slot,
    input logic [       AGE_W-1:0] i_bop_age,

    // Read result taken last cycle and its ignore and hole masks
    input logic                i_arr_read,
    input logic [   ENT_W-1:0] i_arr_entry,
    input logic [GRANULES-1:0] i_read_ignore,
    input logic [GRANULES-1:0] i_read_hole,

    // Entry table
    input logic [ENTRIES-1:0]                   i_hold,
    input logic [ENTRIES-1:0]                   i_granted,
    input logic [ENTRIES-1:0]                   i_writer,
    input logic [ENTRIES-1:0]                   i_issued,
    input logic [ENTRIES-1:0][BURST_ADDR_W-1:0] i_burst,
    input logic [ENTRIES-1:0][       AGE_W-1:0] i_age,
    input logic [ENTRIES-1:0][    GRANULES-1:0] i_ignore,
    input logic [ENTRIES-1:0][    GRANULES-1:0] i_hole,

    // Issue marks for the entry table
    output logic             o_issue,
    output logic [ENT_W-1:0] o_issue_idx,
    output logic             o_issue_arrival,

    // Granted line reads, the oldest waiting one picked by allocation order
    output logic    [TRACKERS-1:0] o_ds_cand,
    input  logic                   i_ds_pick_valid,
    input  logic    [ HSLOT_W-1:0] i_ds_pick_idx,
    output logic                   o_ds_valid,
    input  logic                   i_ds_ready,
    output ds_req_t                o_ds_req,
    output ds_mask_t               o_ds_mask
);

  // ==========================================================================
  // Registered pick
  // ==========================================================================

  logic [ENTRIES-1:0] ds_cand;
  logic [  ENT_W-1:0] ds_idx;
  logic               ds_any;
  logic               ds_free;
  logic               ds_fast;
  logic               ds_load;
  logic               ds_arr_wait;
  logic               pick_valid_nxt;
  logic               pick_valid_r;
  logic [HSLOT_W-1:0] pick_idx_nxt;
  logic [HSLOT_W-1:0] pick_idx_r;

  // Only host slots read lines, and the order matrix ranks them by
  // allocation, so a slot taken again after a younger one goes after it
  assign ds_cand = i_granted & ~i_writer & ~i_issued;

  // The matrix's pick is registered and loads the request a cycle later.
  // The slot loaded now leaves the set, so the next pick is the next oldest.
  always_comb begin
    o_ds_cand = ds_cand[TRACKERS-1:0];
    if (pick_valid_r && ds_free) begin
      o_ds_cand[pick_idx_r] = 1'b0;
    end
  end

  // A registered pick that was taken or released in between loses its cycle
  assign ds_any = pick_valid_r && ds_cand[ENT_W'(pick_idx_r)];
  assign ds_idx = ENT_W'(pick_idx_r);

  assign ds_free = !o_ds_valid || i_ds_ready;
  assign ds_fast = i_read && (ds_cand == '0);
  assign ds_load = ds_free && (ds_any || ds_fast);

  // A read that arrives behind no other waiting read is the next pick
  assign ds_arr_wait = i_read && !(ds_fast && ds_free);

  always_comb begin
    pick_valid_nxt = i_ds_pick_valid;
    pick_idx_nxt   = i_ds_pick_idx;
    if (!i_ds_pick_valid && ds_arr_wait) begin
      pick_valid_nxt = 1'b1;
      pick_idx_nxt   = i_bop_slot[HSLOT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_idx_r   <= '0;
    end else begin
      pick_valid_r <= pick_valid_nxt;
      pick_idx_r   <= pick_idx_nxt;
    end
  end

  assign o_issue         = ds_load && ds_any;
  assign o_issue_idx     = ds_idx;
  assign o_issue_arrival = ds_fast && ds_free;

  // ==========================================================================
  // Line read requests
  // ==========================================================================

  ds_req_t                    ds_req_nxt;
  ds_req_t                    ds_req_r;
  logic                       ds_fast_r;

  logic    [BURST_ADDR_W-1:0] ds_burst;
  logic    [       AGE_W-1:0] ds_age;
  logic    [    GRANULES-1:0] ds_ignore;
  logic    [    GRANULES-1:0] ds_hole;

  // A read that arrived in the last cycle has its masks only now
  always_comb begin
    ds_burst  = '0;
    ds_age    = '0;
    ds_ignore = '0;
    ds_hole   = '0;
    for (int e = 0; e < TRACKERS; e++) begin
      if (ds_idx == ENT_W'(e)) begin
        ds_burst  = i_burst[e];
        ds_age    = i_age[e];
        ds_ignore = i_ignore[e];
        ds_hole   = i_hole[e];
      end
    end
    if (i_arr_read && i_arr_entry == ds_idx) begin
      ds_ignore = i_read_ignore;
      ds_hole   = i_read_hole;
    end
  end

  always_comb begin
    ds_req_nxt            = '0;
    ds_req_nxt.write      = 1'b0;
    ds_req_nxt.tag.kind   = TAG_LINE;
    ds_req_nxt.background = 1'b0;
    if (ds_any) begin
      ds_req_nxt.burst     = ds_burst;
      ds_req_nxt.tag.index = TAG_IDX_W'(ds_idx);
      ds_req_nxt.age       = ds_age;
      ds_req_nxt.ignore    = ds_ignore;
      ds_req_nxt.hole      = ds_hole;
    end else begin
      ds_req_nxt.burst     = i_bop_burst;
      ds_req_nxt.tag.index = TAG_IDX_W'(i_bop_slot);
      ds_req_nxt.age       = i_bop_age;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ds_valid <= 1'b0;
      ds_fast_r  <= 1'b0;
    end else begin
      ds_fast_r <= ds_load && !ds_any;
      if (ds_free) begin
        o_ds_valid <= ds_any || ds_fast;
      end
    end
  end

  // A read granted at arrival takes its masks in the cycle after
  always_ff @(posedge i_clk) begin
    if (ds_load) begin
      ds_req_r <= ds_req_nxt;
    end else if (ds_fast_r) begin
      ds_req_r.ignore <= i_read_ignore;
      ds_req_r.hole   <= i_read_hole;
    end
  end

  // The request leaves from its register alone. The masks go on their own
  // port, because a read granted at arrival has them only in its first cycle.
  always_comb begin
    o_ds_req        = ds_req_r;
    o_ds_req.ignore = '0;
    o_ds_req.hole   = '0;
    o_ds_req.poison = '0;
    o_ds_mask       = mask_of(ds_req_r);
    if (ds_fast_r) begin
      o_ds_mask.ignore = i_read_ignore;
      o_ds_mask.hole   = i_read_hole;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ds_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid && !i_ds_ready |=> o_ds_valid && $stable(
      o_ds_req
  ) && $stable(
      o_ds_mask
  ));
  a_ds_host_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ds_cand[ENTRIES-1:TRACKERS] == '0);
  a_ds_pick_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ds_pick_valid == (o_ds_cand != '0)) && (!i_ds_pick_valid || o_ds_cand[i_ds_pick_idx]));
  a_ds_arr_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ds_arr_wait |-> 32'(ENT_W'(i_bop_slot)) < TRACKERS);
  // The registered pick stays a candidate unless this check issued it
  a_ds_pick_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r && !ds_any |-> i_issued[ENT_W'(pick_idx_r)] || !i_hold[ENT_W'(pick_idx_r)]);
  a_ds_ignore_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid && !ds_fast_r |-> o_ds_mask.ignore == i_ignore[ENT_W'(o_ds_req.tag.index)]);
  a_ds_hole_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid && !ds_fast_r |-> o_ds_mask.hole == i_hole[ENT_W'(o_ds_req.tag.index)]);
`endif

endmodule
