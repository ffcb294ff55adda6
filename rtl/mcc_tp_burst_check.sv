// ============================================================================
// mcc_tp_burst_check.sv : storage burst ownership and write groups
// ============================================================================

module mcc_tp_burst_check
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter int TRACKERS = 128,
    parameter int GROUPS = 8,
    localparam int ENTRIES = TRACKERS + RESERVED_SLOTS,
    localparam int ENT_W = $clog2(ENTRIES),
    localparam int GRP_W = $clog2(GROUPS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Results of the descriptor pipeline in arrival order
    input  logic      i_bop_valid,
    output logic      o_bop_ready,
    input  burst_op_t i_bop,
    input  logic [GRANULES-1:0] i_bop_widen,
    input  bop_mask_t i_bop_mask,  // masks of the result taken in the previous cycle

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

    // Granted line reads
    output logic    o_ds_valid,
    input  logic    i_ds_ready,
    output ds_req_t o_ds_req,

    // Sealed and granted groups
    output logic   o_grp_valid,
    input  logic   i_grp_ready,
    output group_t o_grp,

    // Entry state for the slots and for checks
    output logic [ENTRIES-1:0]                   o_hold,
    output logic [ENTRIES-1:0]                   o_granted,
    output logic [ENTRIES-1:0]                   o_writer,
    output logic [ENTRIES-1:0]                   o_issued,
    output logic [ENTRIES-1:0]                   o_sent,
    output logic [ENTRIES-1:0][BURST_ADDR_W-1:0] o_burst,
    output logic [ENTRIES-1:0][     ENTRIES-1:0] o_wait
);

  localparam int IDLE_SEAL = 8;
  localparam int MEMBER_W = $bits(group_member_t);

  // ==========================================================================
  // Entry table
  // ==========================================================================

  logic [ENTRIES-1:0]                   hold_r;
  logic [ENTRIES-1:0]                   writer_r;
  logic [ENTRIES-1:0]                   issued_r;
  logic [ENTRIES-1:0]                   sent_r;
  logic [ENTRIES-1:0][BURST_ADDR_W-1:0] burst_r;
  logic [ENTRIES-1:0][    GRANULES-1:0] ignore_r;
  logic [ENTRIES-1:0][    GRANULES-1:0] ignore_now;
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
      .o_blocked     (blocked),
      .o_wait        (o_wait)
  );

  // ==========================================================================
  // Group table
  // ==========================================================================

  logic   [           GROUPS-1:0]               gt_valid_r;
  logic   [           GROUPS-1:0]               gt_sealed_r;
  logic   [           GROUPS-1:0][   ENT_W-1:0] gt_leader_r;
  logic   [           GROUPS-1:0][GRANULES-1:0] gt_mask_r;
  group_t [           GROUPS-1:0]               gt_grp_r;

  // Masks arrive one cycle after the take. They are joined into the read's
  // ignore mask and the group's masks then, and a group whose granules leave
  // room for other lines is not sent in that cycle.
  logic                                         mpend_read_r;
  logic                                         mpend_grp_r;
  logic                                         mpend_scrub_r;
  logic                                         mpend_fast_r;
  logic   [            ENT_W-1:0]               mpend_entry_r;
  logic   [            GRP_W-1:0]               mpend_gidx_r;
  ds_req_t                                      ds_req_r;

  logic                                         og_valid_r;
  logic   [            GRP_W-1:0]               og_idx_r;
  logic   [$clog2(IDLE_SEAL)-1:0]               og_idle_r;

  logic   [            GRP_W-1:0]               gt_free_idx;
  logic                                         gt_free_any;
  logic   [           GROUPS-1:0]               gt_ready;
  logic   [            GRP_W-1:0]               gt_ready_idx;
  logic                                         gt_ready_any;

  logic                                         kind_write;
  logic                                         kind_scrub;
  logic                                         kind_read;
  logic                                         join_group;
  logic                                         new_group;
  logic   [         GRANULES-1:0]               bop_mask;
  logic   [         GRANULES-1:0]               join_mask;
  logic                                         join_full;
  logic                                         new_full;
  logic                                         seal_open;
  logic                                         grp_load;

  function automatic logic [GRANULES-1:0] gran_mask(input logic [2:0] gran,
                                                    input logic [GRAN_W-1:0] size);
    logic [2*GRANULES-1:0] wide;
    wide      = ((2 * GRANULES)'(1) << size) - 1'b1;
    wide      = wide << gran;
    gran_mask = wide[GRANULES-1:0];
  endfunction

  always_comb begin
    gt_free_idx = '0;
    gt_free_any = 1'b0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (!gt_valid_r[g]) begin
        gt_free_idx = GRP_W'(g);
        gt_free_any = 1'b1;
      end
    end
  end

  // Padded to a power of two, so a leader index never reads past the table
  logic [(1<<ENT_W)-1:0] granted_pad;

  assign granted_pad = (1 << ENT_W)'(granted);

  for (genvar g = 0; g < GROUPS; g++) begin : g_ready
    assign gt_ready[g] = gt_valid_r[g] && gt_sealed_r[g] && granted_pad[gt_leader_r[g]]
                      && !(mpend_grp_r && mpend_gidx_r == GRP_W'(g) && gt_mask_r[g] != '1);
  end

  always_comb begin
    gt_ready_idx = '0;
    gt_ready_any = 1'b0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (gt_ready[g]) begin
        gt_ready_idx = GRP_W'(g);
        gt_ready_any = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Arrival decode
  // ==========================================================================

  // Only a write that opens a group and a scrub rewrite need a free group
  // entry. Reads and the other results pass a full group table, so line reads
  // keep flowing while the burst writer is busy.
  logic needs_entry;

  assign needs_entry = (i_bop.kind == BOP_SCRUB)
                    || (i_bop.kind == BOP_WRITE
                        && !(og_valid_r && (gt_grp_r[og_idx_r].burst == i_bop.burst)));

  // A scrub rewrite waits at the queue head while the previous one still
  // holds the reserved slot. The scrubber does not wait for its rewrites, so
  // with long read latencies its next fix-up can arrive before the last
  // rewrite has written its burst.
  localparam int SCRUB_ENTRY = TRACKERS + RSV_SCRUB;

  logic scrub_busy;

  assign scrub_busy = i_bop_valid && (i_bop.kind == BOP_SCRUB) && hold_r[SCRUB_ENTRY];
  assign o_bop_ready = i_rst_n && (gt_free_any || !needs_entry) && !scrub_busy;
  assign bop_take = i_bop_valid && o_bop_ready;
  assign bop_entry = ENT_W'(i_bop.slot);

  assign kind_write = bop_take && (i_bop.kind == BOP_WRITE);
  assign kind_scrub = bop_take && (i_bop.kind == BOP_SCRUB);
  assign kind_read = bop_take && (i_bop.kind == BOP_READ);

  assign bop_mask = gran_mask(i_bop.gran, i_bop.size);

  // Groups looked up before a mark of their burst. The burst-op queue adds
  // the mark to a rewrite that waits in it while the mark is made, and the
  // groups that are already here take it with the done pulse, since none of
  // them can have been granted while the marking group owns the burst.
  logic [  GROUPS-1:0] gt_marked;
  logic                bop_marked;
  logic [GRANULES-1:0] bop_poison_in;
  logic [GRANULES-1:0] bop_poison;

  for (genvar g = 0; g < GROUPS; g++) begin : g_marked
    assign gt_marked[g] = i_mark_done && gt_valid_r[g] && (gt_grp_r[g].seg == i_mark_seg)
                       && (gt_grp_r[g].sburst == i_mark_sburst)
                       && (gt_grp_r[g].burst == i_mark_burst);
  end

  assign bop_marked = i_mark_done && (i_bop.seg == i_mark_seg) && (i_bop.sburst == i_mark_sburst)
                   && (i_bop.burst == i_mark_burst);
  assign bop_poison_in = i_bop_widen;
  assign bop_poison    = bop_poison_in | (bop_marked ? i_mark_gran : '0);


  // Read ignore mask. A read that meets a writer of its burst can be served
  // after the rewrite, which may poison a neighbour that its lookup saw
  // unmarked, so every granule outside its own line leaves the device check.
  logic [GRANULES-1:0] read_ignore;

  assign read_ignore = beside_writer ? ~bop_mask : bop_poison_in;
  assign join_group = kind_write && og_valid_r && (gt_grp_r[og_idx_r].burst == i_bop.burst);
  assign new_group = (kind_write && !join_group) || kind_scrub;
  assign join_mask = gt_mask_r[og_idx_r] | bop_mask;
  assign join_full  = (join_mask == '1)
                   || (gt_grp_r[og_idx_r].count == 4'(GROUP_MAX - 1));
  assign new_full = kind_scrub || (bop_mask == '1);

  assign arrive = kind_read || new_group;
  assign arrive_writer = new_group;

  // Seal the open group on another write or scrub, on a read of its own
  // burst, or after a spell without members. Reads of other bursts pass it,
  // because the host interleaves them with writes and would split every group.
  logic seal_other;
  assign seal_other = bop_take && !join_group
                   && (kind_write || kind_scrub
                    || (kind_read && i_bop.burst == gt_grp_r[og_idx_r].burst));
  assign seal_open = og_valid_r
                  && (seal_other
                   || (join_group && join_full)
                   || (!join_group && og_idle_r == ($clog2(
      IDLE_SEAL
  ))'(IDLE_SEAL - 1)));

  // ==========================================================================
  // Entry table update
  // ==========================================================================

  logic [ENTRIES-1:0] ds_cand;
  logic [  ENT_W-1:0] ds_idx;
  logic               ds_any;
  logic               ds_free;
  logic               ds_fast;
  logic               ds_load;

  assign ds_cand = granted & ~writer_r & ~issued_r;

  if (ENTRIES > FIRST_W) begin : g_width_check
    $error("the encoder is narrower than the entry table");
  end

  // Upper index bits are zero for vectors narrower than the encoder
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIRST_IDX:0] ds_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ds_first = first_one(FIRST_W'(ds_cand));
  assign ds_any   = ds_first[FIRST_IDX];
  assign ds_idx   = ENT_W'(ds_first[FIRST_IDX-1:0]);

  assign ds_free  = !o_ds_valid || i_ds_ready;
  assign ds_fast  = kind_read && !ds_any;
  assign ds_load  = ds_free && (ds_any || ds_fast);

  // Results whose masks arrive in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mpend_read_r  <= 1'b0;
      mpend_grp_r   <= 1'b0;
      mpend_scrub_r <= 1'b0;
      mpend_fast_r  <= 1'b0;
    end else begin
      mpend_read_r  <= kind_read && !beside_writer;
      mpend_grp_r   <= join_group || new_group;
      mpend_scrub_r <= kind_scrub;
      mpend_fast_r  <= kind_read && !beside_writer && ds_fast && ds_free;
    end
  end

  always_ff @(posedge i_clk) begin
    mpend_entry_r <= bop_entry;
    mpend_gidx_r  <= join_group ? og_idx_r : gt_free_idx;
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
          issued_r[e] <= ds_fast && ds_free;
          sent_r[e]   <= 1'b0;
        end else if (release_vec[e]) begin
          hold_r[e]   <= 1'b0;
          writer_r[e] <= 1'b0;
          issued_r[e] <= 1'b0;
          sent_r[e]   <= 1'b0;
        end else begin
          if (ds_load && ds_any && ds_idx == ENT_W'(e)) begin
            issued_r[e] <= 1'b1;
          end
          if (grp_load && gt_leader_r[gt_ready_idx] == ENT_W'(e)) begin
            sent_r[e] <= 1'b1;
          end
        end
      end
    end

    assign ignore_now[e] = ignore_r[e]
                         | ((mpend_read_r && mpend_entry_r == ENT_W'(e)) ? i_bop_mask.poison : '0);

    always_ff @(posedge i_clk) begin
      if (arrive && bop_entry == ENT_W'(e)) begin
        burst_r[e]  <= i_bop.burst;
        ignore_r[e] <= read_ignore;
        age_r[e]    <= i_bop.age;
      end else begin
        ignore_r[e] <= ignore_now[e];
      end
    end
  end

  // ==========================================================================
  // Line read requests
  // ==========================================================================

  ds_req_t                    ds_req_nxt;

  logic    [BURST_ADDR_W-1:0] ds_burst;
  logic    [       AGE_W-1:0] ds_age;
  logic    [    GRANULES-1:0] ds_ignore;

  always_comb begin
    ds_burst  = '0;
    ds_age    = '0;
    ds_ignore = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ds_idx == ENT_W'(e)) begin
        ds_burst  = burst_r[e];
        ds_age    = age_r[e];
        ds_ignore = ignore_now[e];
      end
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
    end else begin
      ds_req_nxt.burst     = i_bop.burst;
      ds_req_nxt.tag.index = TAG_IDX_W'(i_bop.slot);
      ds_req_nxt.age       = i_bop.age;
      ds_req_nxt.ignore    = read_ignore;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ds_valid <= 1'b0;
    end else if (ds_free) begin
      o_ds_valid <= ds_any || ds_fast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_load) begin
      ds_req_r <= ds_req_nxt;
    end else if (mpend_fast_r) begin
      ds_req_r.ignore <= ds_req_r.ignore | i_bop_mask.poison;
    end
  end

  // A read sent on in its own take cycle gets its masks in the next
  always_comb begin
    o_ds_req = ds_req_r;
    if (mpend_fast_r) begin
      o_ds_req.ignore = ds_req_r.ignore | i_bop_mask.poison;
    end
  end

  // ==========================================================================
  // Group table update
  // ==========================================================================

  assign grp_load = gt_ready_any && (!o_grp_valid || i_grp_ready);

  group_member_t new_member;

  always_comb begin
    new_member      = '0;
    new_member.slot = i_bop.slot;
    new_member.gran = i_bop.gran;
    new_member.size = i_bop.size;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gt_valid_r  <= '0;
      gt_sealed_r <= '0;
      og_valid_r  <= 1'b0;
      og_idx_r    <= '0;
      og_idle_r   <= '0;
    end else begin
      if (grp_load) begin
        gt_valid_r[gt_ready_idx] <= 1'b0;
      end
      if (seal_open) begin
        gt_sealed_r[og_idx_r] <= 1'b1;
        og_valid_r            <= 1'b0;
      end
      if (join_group || new_group) begin
        og_idle_r <= '0;
      end else if (og_valid_r) begin
        og_idle_r <= og_idle_r + 1'b1;
      end
      if (new_group) begin
        gt_valid_r[gt_free_idx]  <= 1'b1;
        gt_sealed_r[gt_free_idx] <= new_full;
        og_valid_r               <= !new_full;
        og_idx_r                 <= gt_free_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      if (gt_marked[g] || (mpend_grp_r && mpend_gidx_r == GRP_W'(g))) begin
        gt_grp_r[g].poison <= gt_grp_r[g].poison
                            | ((gt_marked[g] ? i_mark_gran : '0) & ~gt_mask_r[g])
                            | ((mpend_grp_r && mpend_gidx_r == GRP_W'(g))
                               ? (i_bop_mask.poison & ~gt_mask_r[g]) : '0);
      end
      if (mpend_grp_r && mpend_gidx_r == GRP_W'(g)) begin
        gt_grp_r[g].live      <= i_bop_mask.live & ~gt_mask_r[g];
        gt_grp_r[g].need_read <= mpend_scrub_r || |(i_bop_mask.live & ~gt_mask_r[g]);
      end
    end
    if (new_group) begin
      gt_leader_r[gt_free_idx]    <= bop_entry;
      gt_mask_r[gt_free_idx]      <= kind_scrub ? '0 : bop_mask;
      gt_grp_r[gt_free_idx]       <= '0;
      gt_grp_r[gt_free_idx].burst  <= i_bop.burst;
      gt_grp_r[gt_free_idx].seg    <= i_bop.seg;
      gt_grp_r[gt_free_idx].sburst <= i_bop.sburst;
      gt_grp_r[gt_free_idx].age   <= i_bop.age;
      if (kind_scrub) begin
        gt_grp_r[gt_free_idx].count     <= '0;
        gt_grp_r[gt_free_idx].poison    <= bop_poison;
        gt_grp_r[gt_free_idx].need_read <= 1'b1;
      end else begin
        gt_grp_r[gt_free_idx].count     <= 4'd1;
        gt_grp_r[gt_free_idx].member[0] <= MEMBER_W'(new_member);
        gt_grp_r[gt_free_idx].poison    <= bop_poison & ~bop_mask;
      end
    end
    if (join_group) begin
      gt_mask_r[og_idx_r]                                      <= join_mask;
      gt_grp_r[og_idx_r].count                                 <= gt_grp_r[og_idx_r].count + 1'b1;
      gt_grp_r[og_idx_r].member[gt_grp_r[og_idx_r].count[2:0]] <= MEMBER_W'(new_member);
      gt_grp_r[og_idx_r].live                                  <= '0;
      gt_grp_r[og_idx_r].poison                                <= bop_poison & ~join_mask;
      gt_grp_r[og_idx_r].need_read                             <= 1'b0;
    end
  end

  // ==========================================================================
  // Group output
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grp_valid <= 1'b0;
    end else if (!o_grp_valid || i_grp_ready) begin
      o_grp_valid <= gt_ready_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grp_load) begin
      o_grp <= gt_grp_r[gt_ready_idx];
    end
  end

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
  a_arrive_free :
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
  a_ds_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid && !i_ds_ready |=> o_ds_valid && $stable(
      o_ds_req
  ));
  a_grp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grp_valid && !i_grp_ready |=> o_grp_valid && $stable(
      o_grp
  ));
  a_bop_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bop_valid && !o_bop_ready |=> i_bop_valid && $stable(
      i_bop
  ));
  for (genvar g = 0; g < GROUPS; g++) begin : g_mark_check
    a_group_takes_mark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gt_marked[g] |=> gt_valid_r[g]
                       && (($past(i_mark_gran) & ~gt_mask_r[g] & ~gt_grp_r[g].poison) == '0));
  end
  a_open_group_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    og_valid_r |-> gt_valid_r[og_idx_r] && !gt_sealed_r[og_idx_r]);

  // Reads that can land after a rewrite of their burst
  logic [ENTRIES-1:0][GRANULES-1:0] own_r;
  logic [ENTRIES-1:0]               after_writer;
  logic [ENTRIES-1:0]               ignore_short;

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      own_r[bop_entry] <= bop_mask;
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
                          && ((ignore_r[e] | own_r[e]) != '1);
  end

  a_read_beside_writer_ignore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ignore_short == '0);
  a_ds_ignore_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid |-> o_ds_req.ignore == ignore_now[ENT_W'(o_ds_req.tag.index)]);
`endif

endmodule
