// ============================================================================
// mcc_tp_bc_groups.sv : burst check sealed groups and their handoff
// ============================================================================

module mcc_tp_bc_groups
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

    // New group and its first member
    input logic                i_new,
    input logic [   ENT_W-1:0] i_entry,
    input logic                i_scrub,
    input logic [GRANULES-1:0] i_own,
    input logic [   SEG_W-1:0] i_seg,
    input logic [SBURST_W-1:0] i_sburst,

    // Open group updates
    input logic                     i_join,
    input logic      [GRANULES-1:0] i_join_mask,
    input logic                     i_seal,
    input logic      [   ENT_W-1:0] i_lead,
    input grp_body_t                i_body,

    // Host slot allocation, for the scrub rewrite's place in the order
    input logic               i_alloc,
    input logic [HSLOT_W-1:0] i_alloc_slot,

    // Entry table
    input logic [ENTRIES-1:0]                   i_release,
    input logic [ENTRIES-1:0]                   i_granted,
    input logic [ENTRIES-1:0]                   i_sent,
    input logic [ENTRIES-1:0][BURST_ADDR_W-1:0] i_burst,
    input logic [ENTRIES-1:0][       AGE_W-1:0] i_age,

    // Poison mark made visible to later lookups
    input logic                    i_mark_done,
    input logic [       SEG_W-1:0] i_mark_seg,
    input logic [    SBURST_W-1:0] i_mark_sburst,
    input logic [BURST_ADDR_W-1:0] i_mark_burst,
    input logic [    GRANULES-1:0] i_mark_gran,

    // Sealed host groups that hold their burst, and the oldest of them by
    // allocation order
    output logic [TRACKERS-1:0] o_grp_cand,
    input  logic                i_grp_pick_valid,
    input  logic [ HSLOT_W-1:0] i_grp_pick_idx,
    input  logic [TRACKERS-1:0] i_grp_pick_win,

    // Sealed and granted groups
    output logic                 o_load,
    output logic   [  ENT_W-1:0] o_load_idx,
    output logic                 o_grp_valid,
    input  logic                 i_grp_ready,
    output group_t               o_grp,
    output logic   [ENTRIES-1:0] o_lead,
    output logic   [ENTRIES-1:0] o_sealed
);

  // ==========================================================================
  // Group state under the leader's slot
  // ==========================================================================

  logic [ENTRIES-1:0]               lead_r;
  logic [ENTRIES-1:0]               sealed_r;
  logic [ENTRIES-1:0][GRANULES-1:0] gmask_r;
  logic [ENTRIES-1:0][GRANULES-1:0] gadd_r;
  logic [ENTRIES-1:0][   SEG_W-1:0] gseg_r;
  logic [ENTRIES-1:0][SBURST_W-1:0] gsburst_r;
  logic [ENTRIES-1:0]               gmark;

  // Waiting groups take a mark of their burst with its done pulse, since
  // none of them can be granted while the marking group owns the burst
  for (genvar e = 0; e < ENTRIES; e++) begin : g_gmark
    assign gmark[e] = i_mark_done && lead_r[e] && !i_sent[e] && (i_burst[e] == i_mark_burst)
                   && (gseg_r[e] == i_mark_seg) && (gsburst_r[e] == i_mark_sburst);
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_group
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lead_r[e]   <= 1'b0;
        sealed_r[e] <= 1'b0;
      end else if (i_new && i_entry == ENT_W'(e)) begin
        lead_r[e]   <= 1'b1;
        sealed_r[e] <= 1'b0;
      end else if (i_release[e]) begin
        lead_r[e]   <= 1'b0;
        sealed_r[e] <= 1'b0;
      end else if (i_seal && i_lead == ENT_W'(e)) begin
        sealed_r[e] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_new && i_entry == ENT_W'(e)) begin
        gmask_r[e]   <= i_scrub ? '0 : i_own;
        gadd_r[e]    <= '0;
        gseg_r[e]    <= i_seg;
        gsburst_r[e] <= i_sburst;
      end else begin
        if (i_join && i_lead == ENT_W'(e)) begin
          gmask_r[e] <= i_join_mask;
        end
        if (gmark[e]) begin
          gadd_r[e] <= gadd_r[e] | (i_mark_gran & ~gmask_r[e]);
        end
      end
    end
  end

  // ==========================================================================
  // Sealed group bodies
  // ==========================================================================

  // Written once at the seal and read at the handoff. Host slots keep theirs
  // in a RAM, and the scrub slot, the only reserved slot that leads groups,
  // in a register.
  localparam int SCRUB_ENTRY = TRACKERS + RSV_SCRUB;
  localparam int BODY_W = $bits(grp_body_t);

  grp_body_t               body_rd;
  grp_body_t               scrub_body_r;
  logic                    grp_load;
  logic                    seal_host;
  logic                    seal_scrub;

  logic      [ENTRIES-1:0] grp_cand;
  logic      [  ENT_W-1:0] grp_idx;
  logic                    grp_host;

  assign seal_host  = i_seal && (32'(i_lead) < TRACKERS);
  assign seal_scrub = i_seal && (i_lead == ENT_W'(SCRUB_ENTRY));
  assign grp_host   = (32'(grp_idx) < TRACKERS);

  mcc_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(BODY_W)
  ) u_body (
      .i_clk  (i_clk),
      .i_we   (seal_host),
      .i_waddr(i_lead[HSLOT_W-1:0]),
      .i_wdata(i_body),
      .i_re   (grp_load && grp_host),
      .i_raddr(grp_idx[HSLOT_W-1:0]),
      .o_rdata(body_rd)
  );

  always_ff @(posedge i_clk) begin
    if (seal_scrub) begin
      scrub_body_r <= i_body;
    end
  end

  // ==========================================================================
  // Group output
  // ==========================================================================

  logic [BURST_ADDR_W-1:0] hdr_burst_r;
  logic [       SEG_W-1:0] hdr_seg_r;
  logic [    SBURST_W-1:0] hdr_sburst_r;
  logic [       AGE_W-1:0] hdr_age_r;
  logic [    GRANULES-1:0] hdr_add_r;
  logic                    hdr_host_r;
  logic [BURST_ADDR_W-1:0] grp_burst;
  logic [       SEG_W-1:0] grp_seg;
  logic [    SBURST_W-1:0] grp_sburst;
  logic [       AGE_W-1:0] grp_age;
  logic [    GRANULES-1:0] grp_add;

  // --------------------------------------------------------------------------
  // Dispatch pick, a cycle ahead
  // --------------------------------------------------------------------------

  // Groups go oldest first among those that hold their burst. Host groups
  // are ordered by the allocation-order matrix, which is right for any wait.
  // The scrub rewrite takes its place in that order when its group forms,
  // behind every host slot allocated by then.
  logic [    TRACKERS-1:0] scrub_after_r;
  logic                    pick_valid_r;
  logic [       ENT_W-1:0] pick_idx_r;
  logic                    pick_valid_nxt;
  logic [       ENT_W-1:0] pick_idx_nxt;
  logic                    scrub_cand;
  logic                    scrub_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_after_r <= '0;
    end else begin
      if (i_new && i_entry == ENT_W'(SCRUB_ENTRY)) begin
        scrub_after_r <= '1;
      end
      if (i_alloc) begin
        scrub_after_r[i_alloc_slot] <= 1'b0;
      end
    end
  end

  // More than one bit set, as a balanced tree
  function automatic logic several(input logic [ENTRIES-1:0] vec);
    logic [FIRST_W-1:0] any;
    logic [FIRST_W-1:0] many;
    any  = FIRST_W'(vec);
    many = '0;
    for (int l = 1; l <= FIRST_IDX; l++) begin
      for (int n = 0; n < (FIRST_W >> l); n++) begin
        many[n] = many[2*n] || many[2*n+1] || (any[2*n] && any[2*n+1]);
        any[n]  = any[2*n] || any[2*n+1];
      end
    end
    several = many[0];
  endfunction

  // A group that becomes the only candidate while no pick is registered is
  // loaded at once through the lowest-slot encoder, so a lone group loses no
  // cycle. Several new candidates wait a cycle for the registered pick.
  logic [ENTRIES-1:0] grp_ready_cand;
  logic [ENTRIES-1:0] pick_loaded;
  logic               fast;
  logic               fast_load;
  logic [  ENT_W-1:0] fast_idx;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIRST_IDX:0] fast_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign grp_ready_cand = sealed_r & i_granted & ~i_sent;
  assign fast_first = first_one(FIRST_W'(grp_ready_cand));
  assign fast_idx = ENT_W'(fast_first[FIRST_IDX-1:0]);
  assign fast = !pick_valid_r && fast_first[FIRST_IDX] && !several(grp_ready_cand);
  assign fast_load = fast && (!o_grp_valid || i_grp_ready);
  assign grp_idx = fast ? fast_idx : pick_idx_r;
  assign grp_load = (pick_valid_r || fast) && (!o_grp_valid || i_grp_ready);

  // The picked entry stays a candidate until it is loaded, because only
  // the load sets sent and an entry is released only once sent. A lone
  // group loaded at once leaves nothing to pick, which gates the pick's
  // output rather than its candidates.
  assign pick_loaded = {ENTRIES{pick_valid_r && (!o_grp_valid || i_grp_ready)}}
                     & (ENTRIES'(1) << pick_idx_r);
  assign grp_cand = grp_ready_cand & ~pick_loaded;
  assign o_grp_cand = grp_cand[TRACKERS-1:0];
  assign scrub_cand = grp_cand[SCRUB_ENTRY];
  assign scrub_first = scrub_cand
                    && (!i_grp_pick_valid || ((i_grp_pick_win & scrub_after_r) == '0));

  always_comb begin
    pick_valid_nxt = (i_grp_pick_valid || scrub_cand) && !fast_load;
    pick_idx_nxt   = ENT_W'(i_grp_pick_idx);
    if (scrub_first) begin
      pick_idx_nxt = ENT_W'(SCRUB_ENTRY);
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

  always_comb begin
    grp_burst  = '0;
    grp_seg    = '0;
    grp_sburst = '0;
    grp_age    = '0;
    grp_add    = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (grp_idx == ENT_W'(e)) begin
        grp_burst  = i_burst[e];
        grp_seg    = gseg_r[e];
        grp_sburst = gsburst_r[e];
        grp_age    = i_age[e];
        grp_add    = gadd_r[e] & ~gmask_r[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grp_valid <= 1'b0;
    end else if (!o_grp_valid || i_grp_ready) begin
      o_grp_valid <= pick_valid_r || fast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grp_load) begin
      hdr_burst_r  <= grp_burst;
      hdr_seg_r    <= grp_seg;
      hdr_sburst_r <= grp_sburst;
      hdr_age_r    <= grp_age;
      hdr_add_r    <= grp_add;
      hdr_host_r   <= grp_host;
    end
  end

  grp_body_t body_out;

  assign body_out = hdr_host_r ? body_rd : scrub_body_r;

  always_comb begin
    o_grp           = '0;
    o_grp.burst     = hdr_burst_r;
    o_grp.count     = body_out.count;
    o_grp.member    = body_out.member;
    o_grp.live      = body_out.live;
    o_grp.poison    = body_out.poison | hdr_add_r;
    o_grp.need_read = body_out.need_read;
    o_grp.seg       = hdr_seg_r;
    o_grp.sburst    = hdr_sburst_r;
    o_grp.age       = hdr_age_r;
  end

  assign o_load     = grp_load;
  assign o_load_idx = grp_idx;
  assign o_lead     = lead_r;
  assign o_sealed   = sealed_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grp_valid && !i_grp_ready |=> o_grp_valid && $stable(
      o_grp
  ));
  a_group_leader_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_new |-> (32'(i_entry) < TRACKERS) || (i_entry == ENT_W'(SCRUB_ENTRY)));
  // Dispatch order, checked against unbounded allocation numbers. A group
  // that was a candidate when the pick was made is never passed over by a
  // younger one, and every dispatched group holds its burst.
  logic [       63:0] cycle_r;
  logic [       63:0] seq_r       [ENTRIES];
  logic [ENTRIES-1:0] cand_seen_r;
  logic               passed_over;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r     <= '0;
      cand_seen_r <= '0;
    end else begin
      cycle_r     <= cycle_r + 64'd1;
      cand_seen_r <= grp_cand;
    end
    if (i_new && i_entry == ENT_W'(SCRUB_ENTRY)) begin
      seq_r[SCRUB_ENTRY] <= 2 * cycle_r;
    end
    if (i_alloc) begin
      seq_r[ENT_W'(i_alloc_slot)] <= 2 * cycle_r + 64'd1;
    end
  end

  always_comb begin
    passed_over = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (cand_seen_r[e] && ENT_W'(e) != grp_idx && seq_r[e] < seq_r[grp_idx]
          && sealed_r[e] && i_granted[e] && !i_sent[e]) begin
        passed_over = 1'b1;
      end
    end
  end

  a_grp_dispatch_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grp_load |-> sealed_r[grp_idx] && i_granted[grp_idx] && !i_sent[grp_idx]);
  a_grp_dispatch_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grp_load |-> !passed_over);
  a_grp_pick_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_grp_pick_valid == (o_grp_cand != '0)) && (!i_grp_pick_valid || o_grp_cand[i_grp_pick_idx])
    && (!i_grp_pick_valid || i_grp_pick_win == (TRACKERS'(1) << i_grp_pick_idx)));
  a_scrub_body_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seal_scrub |-> !(o_grp_valid && !hdr_host_r));
  for (genvar e = 0; e < ENTRIES; e++) begin : g_mark_check
    a_group_takes_mark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gmark[e] |=> lead_r[e] && (($past(
        i_mark_gran
    ) & ~$past(
        gmask_r[e]
    ) & ~gadd_r[e]) == '0));
  end
`endif

endmodule
