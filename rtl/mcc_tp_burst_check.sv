// ============================================================================
// mcc_tp_burst_check.sv : storage burst ownership and entry table
// ============================================================================

module mcc_tp_burst_check
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter int TRACKERS = 128,
    localparam int ENTRIES = TRACKERS + RESERVED_SLOTS,
    localparam int ENT_W = $clog2(ENTRIES),
    localparam int HSLOT_W = $clog2(TRACKERS)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_now,

    // Results of the descriptor pipeline, one taken in every cycle
    input logic                     i_bop_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_op_t                i_bop,        // code field for the slots
    /* verilator lint_on UNUSEDSIGNAL */
    input bop_mask_t                i_bop_mask,

    // Burst releases: line read returned, group written
    input logic              i_line_rel_valid,
    input logic [SLOT_W-1:0] i_line_rel_slot,
    input logic              i_brel_valid,
    input logic [SLOT_W-1:0] i_brel_slot,

    // Poison mark made visible to later lookups
    input logic                    i_mark_done,
    input logic [       SEG_W-1:0] i_mark_seg,
    input logic [    SBURST_W-1:0] i_mark_sburst,
    input logic [BURST_ADDR_W-1:0] i_mark_burst,
    input logic [    GRANULES-1:0] i_mark_gran,

    // Granted line reads, the oldest waiting one picked by allocation order
    output logic    [TRACKERS-1:0] o_ds_cand,
    input  logic                   i_ds_pick_valid,
    input  logic    [ HSLOT_W-1:0] i_ds_pick_idx,
    output logic                   o_ds_valid,
    input  logic                   i_ds_ready,
    output ds_req_t                o_ds_req,
    output ds_mask_t               o_ds_mask,

    // Host slot allocation, for the scrub rewrite's place in the group order
    input logic               i_alloc,
    input logic [HSLOT_W-1:0] i_alloc_slot,

    // Every write slot is in use and none can reach a group
    input logic i_write_closed,

    // Sealed and granted groups, oldest first by allocation order
    output logic   [TRACKERS-1:0] o_grp_cand,
    input  logic                  i_grp_pick_valid,
    input  logic   [ HSLOT_W-1:0] i_grp_pick_idx,
    input  logic   [TRACKERS-1:0] i_grp_pick_win,
    output logic                  o_grp_valid,
    input  logic                  i_grp_ready,
    output group_t                o_grp,

    // Entry state for the slots and for checks
    output logic [ENTRIES-1:0]                   o_hold,
    output logic [ENTRIES-1:0]                   o_granted,
    output logic [ENTRIES-1:0]                   o_writer,
    output logic [ENTRIES-1:0]                   o_issued,
    output logic [ENTRIES-1:0]                   o_sent,
    output logic [ENTRIES-1:0][BURST_ADDR_W-1:0] o_burst,
    output logic [ENTRIES-1:0][     ENTRIES-1:0] o_wait
);


  function automatic logic [GRANULES-1:0] gran_mask(input logic [2:0] gran,
                                                    input logic [GRAN_W-1:0] size);
    logic [2*GRANULES-1:0] wide;
    wide      = ((2 * GRANULES)'(1) << size) - 1'b1;
    wide      = wide << gran;
    gran_mask = wide[GRANULES-1:0];
  endfunction

  // ==========================================================================
  // Entry table
  // ==========================================================================

  logic [ENTRIES-1:0]                   hold_r;
  logic [ENTRIES-1:0]                   writer_r;
  logic [ENTRIES-1:0]                   issued_r;
  logic [ENTRIES-1:0]                   sent_r;
  logic [ENTRIES-1:0][BURST_ADDR_W-1:0] burst_r;
  logic [ENTRIES-1:0][    GRANULES-1:0] ignore_r;
  logic [ENTRIES-1:0][    GRANULES-1:0] hole_r;
  logic [ENTRIES-1:0][       AGE_W-1:0] age_r;

  logic [ENTRIES-1:0]                   blocked;
  logic [ENTRIES-1:0]                   granted;
  logic [ENTRIES-1:0]                   release_vec;
  logic [ENTRIES-1:0]                   match;

  logic                                 bop_take;
  logic [  ENT_W-1:0]                   bop_entry;
  logic                                 arrive;
  logic                                 arrive_writer;

  assign granted = hold_r & ~blocked;

  always_comb begin
    release_vec = '0;
    if (i_line_rel_valid) begin
      release_vec[ENT_W'(i_line_rel_slot)] = 1'b1;
    end
    if (i_brel_valid) begin
      release_vec[ENT_W'(i_brel_slot)] = 1'b1;
    end
  end

  // Arrival compare. A writer waits for every entry of its burst. A reader
  // waits for nothing, because a rewrite leaves the granules of every other
  // live line unchanged, and codeword j covers granule j alone. Same-line
  // order comes from the line check, and recompaction waits for the reads
  // of its segment.
  logic [ENTRIES-1:0] same_burst;
  logic               beside_writer;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    assign same_burst[e] = hold_r[e] && (burst_r[e] == i_bop.burst);
    assign match[e]      = arrive_writer && same_burst[e];
  end

  assign beside_writer = (same_burst & writer_r) != '0;

  mcc_hazard_chain #(
      .ENTRIES(ENTRIES)
  ) u_chain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arrive      (arrive),
      .i_arrive_idx  (bop_entry),
      .i_arrive_match(match),
      .i_leave       (release_vec),
      .i_clear       (1'b0),
      .i_clear_idx   ('0),
      .o_blocked     (blocked),
      .o_wait        (o_wait)
  );

  // ==========================================================================
  // Arrival decode
  // ==========================================================================

  // Every result belongs to a slot whose entry is free, and a group lives
  // with its first slot, so the check takes a result in every cycle.
  logic                kind_write;
  logic                kind_scrub;
  logic                kind_read;
  logic [GRANULES-1:0] bop_own;

  assign bop_take   = i_rst_n && i_bop_valid;
  assign bop_entry  = ENT_W'(i_bop.slot);
  assign kind_write = bop_take && (i_bop.kind == BOP_WRITE);
  assign kind_scrub = bop_take && (i_bop.kind == BOP_SCRUB);
  assign kind_read  = bop_take && (i_bop.kind == BOP_READ);
  assign bop_own    = gran_mask(i_bop.gran, i_bop.size);


  // ==========================================================================
  // Open group
  // ==========================================================================

  logic                         join_group;
  logic                         new_group;
  logic          [GRANULES-1:0] join_mask;
  logic                         seal_open;
  logic                         og_valid;
  logic          [   ENT_W-1:0] og_lead;
  grp_body_t                    og_body;
  group_member_t                new_member;

  assign arrive = kind_read || new_group;
  assign arrive_writer = new_group;

  always_comb begin
    new_member      = '0;
    new_member.slot = i_bop.slot;
    new_member.gran = i_bop.gran;
    new_member.size = i_bop.size;
  end

  // ==========================================================================
  // Masks one cycle after the result
  // ==========================================================================

  // Live and poison reach the check one cycle after the result. A read is
  // granted from the result and needs its ignore mask only when its
  // downstream request is formed, and a group only when it is sealed.
  bc_mask_t                bop_mask_r;  // masks of the result taken last cycle
  logic                    arr_read_r;
  logic     [   ENT_W-1:0] arr_entry_r;
  logic     [GRANULES-1:0] arr_own_r;
  logic                    arr_beside_r;
  logic     [GRANULES-1:0] arr_mark_r;
  logic                    bop_marked;

  assign bop_marked = i_mark_done && (i_bop.seg == i_mark_seg) && (i_bop.sburst == i_mark_sburst)
                   && (i_bop.burst == i_mark_burst);

  assign bop_mask_r.live = i_bop_mask.live;
  assign bop_mask_r.poison = i_bop_mask.poison;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_read_r <= 1'b0;
    end else begin
      arr_read_r <= kind_read;
    end
  end

  always_ff @(posedge i_clk) begin
    arr_entry_r  <= bop_entry;
    arr_own_r    <= bop_own;
    arr_beside_r <= beside_writer;
    arr_mark_r   <= bop_marked ? i_mark_gran : '0;
  end

  // Read ignore mask. A read that meets a writer of its burst can be served
  // after the rewrite, which may poison a neighbour that its lookup saw
  // unmarked, so every granule outside its own line leaves the device check.
  logic [GRANULES-1:0] read_ignore;

  assign read_ignore = arr_beside_r ? ~arr_own_r : bop_mask_r.poison;

  // Read hole mask: granules outside the read's own line and the other live
  // lines. The decoder leaves a granule in both masks out of the check.
  logic [GRANULES-1:0] read_hole;

  assign read_hole = ~(bop_mask_r.live | arr_own_r);

  mcc_tp_bc_open #(
      .TRACKERS(TRACKERS)
  ) u_open (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (bop_take),
      .i_write    (kind_write),
      .i_scrub    (kind_scrub),
      .i_read     (kind_read),
      .i_closed   (i_write_closed),
      .i_burst    (i_bop.burst),
      .i_entry    (bop_entry),
      .i_own      (bop_own),
      .i_member   (new_member),
      .i_live     (bop_mask_r.live),
      .i_poison   (bop_mask_r.poison | arr_mark_r),
      .o_join     (join_group),
      .o_new      (new_group),
      .o_join_mask(join_mask),
      .o_seal     (seal_open),
      .o_valid    (og_valid),
      .o_lead     (og_lead),
      .o_body     (og_body)
  );

  // ==========================================================================
  // Entry table update
  // ==========================================================================

  logic             ds_issue;
  logic [ENT_W-1:0] ds_issue_idx;
  logic             ds_issue_arrival;
  logic             grp_load;
  logic [ENT_W-1:0] grp_idx;

  if (ENTRIES > FIRST_W) begin : g_width_check
    $error("the encoder is narrower than the entry table");
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r[e]   <= 1'b0;
        writer_r[e] <= 1'b0;
        issued_r[e] <= 1'b0;
        sent_r[e]   <= 1'b0;
      end else begin
        if (arrive && bop_entry == ENT_W'(e)) begin
          hold_r[e]   <= 1'b1;
          writer_r[e] <= arrive_writer;
          issued_r[e] <= ds_issue_arrival;
          sent_r[e]   <= 1'b0;
        end else if (release_vec[e]) begin
          hold_r[e]   <= 1'b0;
          writer_r[e] <= 1'b0;
          issued_r[e] <= 1'b0;
          sent_r[e]   <= 1'b0;
        end else begin
          if (ds_issue && ds_issue_idx == ENT_W'(e)) begin
            issued_r[e] <= 1'b1;
          end
          if (grp_load && grp_idx == ENT_W'(e)) begin
            sent_r[e] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (arrive && bop_entry == ENT_W'(e)) begin
        burst_r[e] <= i_bop.burst;
        age_r[e]   <= i_bop.age;
      end else begin
        age_r[e] <= age_keep(i_now, age_r[e]);
      end
      if (arr_read_r && arr_entry_r == ENT_W'(e)) begin
        ignore_r[e] <= read_ignore;
        hole_r[e]   <= read_hole;
      end
    end
  end

  // ==========================================================================
  // Line read requests
  // ==========================================================================

  mcc_tp_bc_read #(
      .TRACKERS(TRACKERS)
  ) u_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read         (kind_read),
      .i_bop_burst    (i_bop.burst),
      .i_bop_slot     (i_bop.slot),
      .i_bop_age      (i_bop.age),
      .i_arr_read     (arr_read_r),
      .i_arr_entry    (arr_entry_r),
      .i_read_ignore  (read_ignore),
      .i_read_hole    (read_hole),
      .i_hold         (hold_r),
      .i_granted      (granted),
      .i_writer       (writer_r),
      .i_issued       (issued_r),
      .i_burst        (burst_r),
      .i_age          (age_r),
      .i_ignore       (ignore_r),
      .i_hole         (hole_r),
      .o_issue        (ds_issue),
      .o_issue_idx    (ds_issue_idx),
      .o_issue_arrival(ds_issue_arrival),
      .o_ds_cand      (o_ds_cand),
      .i_ds_pick_valid(i_ds_pick_valid),
      .i_ds_pick_idx  (i_ds_pick_idx),
      .o_ds_valid     (o_ds_valid),
      .i_ds_ready     (i_ds_ready),
      .o_ds_req       (o_ds_req),
      .o_ds_mask      (o_ds_mask)
  );

  // ==========================================================================
  // Write groups
  // ==========================================================================

  logic [ENTRIES-1:0] lead_r;
  logic [ENTRIES-1:0] sealed_r;

  mcc_tp_bc_groups #(
      .TRACKERS(TRACKERS)
  ) u_groups (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_new           (new_group),
      .i_entry         (bop_entry),
      .i_scrub         (kind_scrub),
      .i_own           (bop_own),
      .i_seg           (i_bop.seg),
      .i_sburst        (i_bop.sburst),
      .i_alloc         (i_alloc),
      .i_alloc_slot    (i_alloc_slot),
      .i_join          (join_group),
      .i_join_mask     (join_mask),
      .i_seal          (seal_open),
      .i_lead          (og_lead),
      .i_body          (og_body),
      .i_release       (release_vec),
      .i_granted       (granted),
      .i_sent          (sent_r),
      .i_burst         (burst_r),
      .i_age           (age_r),
      .i_mark_done     (i_mark_done),
      .i_mark_seg      (i_mark_seg),
      .i_mark_sburst   (i_mark_sburst),
      .i_mark_burst    (i_mark_burst),
      .i_mark_gran     (i_mark_gran),
      .o_load          (grp_load),
      .o_load_idx      (grp_idx),
      .o_grp_cand      (o_grp_cand),
      .i_grp_pick_valid(i_grp_pick_valid),
      .i_grp_pick_idx  (i_grp_pick_idx),
      .i_grp_pick_win  (i_grp_pick_win),
      .o_grp_valid     (o_grp_valid),
      .i_grp_ready     (i_grp_ready),
      .o_grp           (o_grp),
      .o_lead          (lead_r),
      .o_sealed        (sealed_r)
  );

  assign o_hold    = hold_r;
  assign o_granted = granted;
  assign o_writer  = writer_r;
  assign o_issued  = issued_r;
  assign o_sent    = sent_r;
  assign o_burst   = burst_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] overlap;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_overlap
    always_comb begin
      overlap[e] = 1'b0;
      for (int f = 0; f < ENTRIES; f++) begin
        if (f != e && granted[e] && granted[f] && burst_r[e] == burst_r[f]
            && writer_r[e] && writer_r[f]) begin
          overlap[e] = 1'b1;
        end
      end
    end
  end

  a_burst_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overlap == '0);
  // A result is never offered while the check cannot take it
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive |-> !hold_r[bop_entry]);
  a_bop_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bop_take |-> int'(i_bop.slot) < ENTRIES);
  a_line_rel_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_rel_valid |-> hold_r[ENT_W'(i_line_rel_slot)] && issued_r[ENT_W'(i_line_rel_slot)]);
  a_brel_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_brel_valid |-> hold_r[ENT_W'(i_brel_slot)] && sent_r[ENT_W'(i_brel_slot)]);
  a_release_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_rel_valid && i_brel_valid |-> i_line_rel_slot != i_brel_slot);
  a_sealed_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sealed_r & ~(lead_r & hold_r & writer_r)) == '0);
  a_open_group_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    og_valid |-> hold_r[og_lead] && lead_r[og_lead] && !sealed_r[og_lead]);

  // Reads that can land after a rewrite of their burst
  logic [ENTRIES-1:0][GRANULES-1:0] own_r;
  logic [ENTRIES-1:0]               after_writer;
  logic [ENTRIES-1:0]               ignore_short;

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      own_r[bop_entry] <= bop_own;
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_after_writer
    always_comb begin
      after_writer[e] = 1'b0;
      for (int w = 0; w < ENTRIES; w++) begin
        if (w != e && hold_r[w] && writer_r[w] && burst_r[w] == burst_r[e] && !o_wait[w][e]) begin
          after_writer[e] = 1'b1;
        end
      end
    end
    assign ignore_short[e] = hold_r[e] && !writer_r[e] && after_writer[e]
                          && !(arr_read_r && arr_entry_r == ENT_W'(e))
                          && ((ignore_r[e] | own_r[e]) != '1);
  end

  a_read_beside_writer_ignore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ignore_short == '0);
`endif

endmodule
