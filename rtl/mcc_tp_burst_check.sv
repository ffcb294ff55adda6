// ============================================================================
// mcc_tp_burst_check.sv : storage burst ownership and write groups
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
    input logic i_clk,
    input logic i_rst_n,

    // Results of the descriptor pipeline, one taken in every cycle
    input logic                     i_bop_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_op_t                i_bop,        // code field for the slots
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [GRANULES-1:0] i_bop_widen,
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
  localparam int IDLE_W = $clog2(IDLE_SEAL);
  localparam int MEMBER_W = $bits(group_member_t);
  localparam int BODY_W = $bits(grp_body_t);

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

  logic                                  og_valid_r;
  logic                                  og_full_r;
  logic                                  og_scrub_r;
  logic                                  og_upd_r;
  logic [       ENT_W-1:0]               og_lead_r;
  logic [BURST_ADDR_W-1:0]               og_burst_r;
  logic [    GRANULES-1:0]               og_mask_r;
  logic [             3:0]               og_count_r;
  logic [   GROUP_MAX-1:0][MEMBER_W-1:0] og_member_r;
  logic [    GRANULES-1:0]               og_live_r;
  logic [    GRANULES-1:0]               og_poison_r;
  logic [      IDLE_W-1:0]               og_idle_r;

  logic                                  join_group;
  logic                                  new_group;
  logic [    GRANULES-1:0]               join_mask;
  logic                                  join_full;
  logic                                  new_full;
  logic                                  seal_other;
  logic                                  seal_open;

  // A full group is sealed in the next cycle, once its last result's masks
  // have arrived, so at most one group is sealed per cycle
  assign join_group = kind_write && og_valid_r && !og_full_r && (og_burst_r == i_bop.burst);
  assign new_group = (kind_write && !join_group) || kind_scrub;
  assign join_mask = og_mask_r | bop_own;
  assign join_full = (join_mask == '1) || (og_count_r == 4'(GROUP_MAX - 1));
  assign new_full = kind_scrub || (bop_own == '1);

  assign arrive = kind_read || new_group;
  assign arrive_writer = new_group;

  // Seal the open group on another write or scrub, on a read of its own
  // burst, or after a spell without members. Reads of other bursts pass it,
  // because the host interleaves them with writes and would split every group.
  assign seal_other = bop_take && !join_group
                   && (kind_write || kind_scrub || (kind_read && i_bop.burst == og_burst_r));
  assign seal_open  = og_valid_r
                   && (seal_other || og_full_r
                    || (!join_group && og_idle_r == IDLE_W'(IDLE_SEAL - 1)));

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
  logic     [GRANULES-1:0] arr_widen_r;
  logic     [GRANULES-1:0] arr_mark_r;
  logic                    bop_marked;

  assign bop_marked = i_mark_done && (i_bop.seg == i_mark_seg) && (i_bop.sburst == i_mark_sburst)
                   && (i_bop.burst == i_mark_burst);

  assign bop_mask_r.live = i_bop_mask.live;
  assign bop_mask_r.poison = i_bop_mask.poison;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_read_r <= 1'b0;
      og_upd_r   <= 1'b0;
    end else begin
      arr_read_r <= kind_read;
      og_upd_r   <= join_group || new_group;
    end
  end

  always_ff @(posedge i_clk) begin
    arr_entry_r  <= bop_entry;
    arr_own_r    <= bop_own;
    arr_beside_r <= beside_writer;
    arr_widen_r  <= i_bop_widen;
    arr_mark_r   <= bop_marked ? i_mark_gran : '0;
  end

  // Read ignore mask. A read that meets a writer of its burst can be served
  // after the rewrite, which may poison a neighbour that its lookup saw
  // unmarked, so every granule outside its own line leaves the device check.
  logic [GRANULES-1:0] read_ignore;

  assign read_ignore = arr_beside_r ? ~arr_own_r : (bop_mask_r.poison | arr_widen_r);

  // Open group masks, with the last member's result applied
  logic [GRANULES-1:0] og_live;
  logic [GRANULES-1:0] og_poison;

  assign og_live = og_upd_r ? (bop_mask_r.live & ~og_mask_r) : og_live_r;
  assign og_poison = og_upd_r ? ((bop_mask_r.poison | arr_widen_r | arr_mark_r) & ~og_mask_r)
                              : og_poison_r;

  group_member_t new_member;

  always_comb begin
    new_member      = '0;
    new_member.slot = i_bop.slot;
    new_member.gran = i_bop.gran;
    new_member.size = i_bop.size;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      og_valid_r <= 1'b0;
      og_full_r  <= 1'b0;
      og_idle_r  <= '0;
    end else begin
      if (seal_open) begin
        og_valid_r <= 1'b0;
        og_full_r  <= 1'b0;
      end
      if (join_group) begin
        og_full_r <= join_full;
      end
      if (join_group || new_group) begin
        og_idle_r <= '0;
      end else if (og_valid_r) begin
        og_idle_r <= og_idle_r + 1'b1;
      end
      if (new_group) begin
        og_valid_r <= 1'b1;
        og_full_r  <= new_full;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    og_live_r   <= og_live;
    og_poison_r <= og_poison;
    if (new_group) begin
      og_lead_r   <= bop_entry;
      og_burst_r  <= i_bop.burst;
      og_scrub_r  <= kind_scrub;
      og_mask_r   <= kind_scrub ? '0 : bop_own;
      og_count_r  <= kind_scrub ? 4'd0 : 4'd1;
      og_member_r <= '0;
      if (!kind_scrub) begin
        og_member_r[0] <= MEMBER_W'(new_member);
      end
    end else if (join_group) begin
      og_mask_r                    <= join_mask;
      og_count_r                   <= og_count_r + 1'b1;
      og_member_r[og_count_r[2:0]] <= MEMBER_W'(new_member);
    end
  end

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
    assign gmark[e] = i_mark_done && lead_r[e] && !sent_r[e] && (burst_r[e] == i_mark_burst)
                   && (gseg_r[e] == i_mark_seg) && (gsburst_r[e] == i_mark_sburst);
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_group
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lead_r[e]   <= 1'b0;
        sealed_r[e] <= 1'b0;
      end else if (new_group && bop_entry == ENT_W'(e)) begin
        lead_r[e]   <= 1'b1;
        sealed_r[e] <= 1'b0;
      end else if (release_vec[e]) begin
        lead_r[e]   <= 1'b0;
        sealed_r[e] <= 1'b0;
      end else if (seal_open && og_lead_r == ENT_W'(e)) begin
        sealed_r[e] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (new_group && bop_entry == ENT_W'(e)) begin
        gmask_r[e]   <= kind_scrub ? '0 : bop_own;
        gadd_r[e]    <= '0;
        gseg_r[e]    <= i_bop.seg;
        gsburst_r[e] <= i_bop.sburst;
      end else begin
        if (join_group && og_lead_r == ENT_W'(e)) begin
          gmask_r[e] <= join_mask;
        end
        if (gmark[e]) begin
          gadd_r[e] <= gadd_r[e] | (i_mark_gran & ~gmask_r[e]);
        end
      end
    end
  end

  // Sealed group bodies, written once at the seal and read at the handoff.
  // Host slots keep theirs in a RAM, and the scrub slot, the only reserved
  // slot that leads groups, in a register.
  localparam int SCRUB_ENTRY = TRACKERS + RSV_SCRUB;

  grp_body_t               og_body;
  grp_body_t               body_rd;
  grp_body_t               scrub_body_r;
  logic                    grp_load;
  logic                    seal_host;
  logic                    seal_scrub;

  logic      [ENTRIES-1:0] grp_cand;
  logic      [  ENT_W-1:0] grp_idx;
  logic                    grp_any;
  logic                    grp_host;

  /* verilator lint_off UNUSEDSIGNAL */
  logic      [FIRST_IDX:0] grp_first;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    og_body           = '0;
    og_body.count     = og_count_r;
    og_body.member    = og_member_r;
    og_body.live      = og_live;
    og_body.poison    = og_poison;
    og_body.need_read = og_scrub_r || (og_live != '0);
  end

  assign seal_host  = seal_open && (32'(og_lead_r) < TRACKERS);
  assign seal_scrub = seal_open && (og_lead_r == ENT_W'(SCRUB_ENTRY));
  assign grp_host   = (32'(grp_idx) < TRACKERS);

  mcc_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(BODY_W)
  ) u_body (
      .i_clk  (i_clk),
      .i_we   (seal_host),
      .i_waddr(og_lead_r[HSLOT_W-1:0]),
      .i_wdata(og_body),
      .i_re   (grp_load && grp_host),
      .i_raddr(grp_idx[HSLOT_W-1:0]),
      .o_rdata(body_rd)
  );

  always_ff @(posedge i_clk) begin
    if (seal_scrub) begin
      scrub_body_r <= og_body;
    end
  end

  // ==========================================================================
  // Entry table update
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
  assign ds_cand = granted & ~writer_r & ~issued_r;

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

  if (ENTRIES > FIRST_W) begin : g_width_check
    $error("the encoder is narrower than the entry table");
  end

  assign ds_free = !o_ds_valid || i_ds_ready;
  assign ds_fast = kind_read && (ds_cand == '0);
  assign ds_load = ds_free && (ds_any || ds_fast);

  // A read that arrives behind no other waiting read is the next pick
  assign ds_arr_wait = kind_read && !(ds_fast && ds_free);

  always_comb begin
    pick_valid_nxt = i_ds_pick_valid;
    pick_idx_nxt   = i_ds_pick_idx;
    if (!i_ds_pick_valid && ds_arr_wait) begin
      pick_valid_nxt = 1'b1;
      pick_idx_nxt   = i_bop.slot[HSLOT_W-1:0];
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
      end
      if (arr_read_r && arr_entry_r == ENT_W'(e)) begin
        ignore_r[e] <= read_ignore;
      end
    end
  end

  // ==========================================================================
  // Line read requests
  // ==========================================================================

  ds_req_t                    ds_req_nxt;
  ds_req_t                    ds_req_r;
  logic                       ds_fast_r;

  logic    [BURST_ADDR_W-1:0] ds_burst;
  logic    [       AGE_W-1:0] ds_age;
  logic    [    GRANULES-1:0] ds_ignore;

  // A read that arrived in the last cycle has its ignore mask only now
  always_comb begin
    ds_burst  = '0;
    ds_age    = '0;
    ds_ignore = '0;
    for (int e = 0; e < TRACKERS; e++) begin
      if (ds_idx == ENT_W'(e)) begin
        ds_burst  = burst_r[e];
        ds_age    = age_r[e];
        ds_ignore = ignore_r[e];
      end
    end
    if (arr_read_r && arr_entry_r == ds_idx) begin
      ds_ignore = read_ignore;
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

  // A read granted at arrival takes its ignore mask in the cycle after
  always_ff @(posedge i_clk) begin
    if (ds_load) begin
      ds_req_r <= ds_req_nxt;
    end else if (ds_fast_r) begin
      ds_req_r.ignore <= read_ignore;
    end
  end

  always_comb begin
    o_ds_req = ds_req_r;
    if (ds_fast_r) begin
      o_ds_req.ignore = read_ignore;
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

  assign grp_cand  = sealed_r & granted & ~sent_r;
  assign grp_first = first_one(FIRST_W'(grp_cand));
  assign grp_any   = grp_first[FIRST_IDX];
  assign grp_idx   = ENT_W'(grp_first[FIRST_IDX-1:0]);
  assign grp_load  = grp_any && (!o_grp_valid || i_grp_ready);

  always_comb begin
    grp_burst  = '0;
    grp_seg    = '0;
    grp_sburst = '0;
    grp_age    = '0;
    grp_add    = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (grp_idx == ENT_W'(e)) begin
        grp_burst  = burst_r[e];
        grp_seg    = gseg_r[e];
        grp_sburst = gsburst_r[e];
        grp_age    = age_r[e];
        grp_add    = gadd_r[e] & ~gmask_r[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grp_valid <= 1'b0;
    end else if (!o_grp_valid || i_grp_ready) begin
      o_grp_valid <= grp_any;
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
  a_sealed_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sealed_r & ~(lead_r & hold_r & writer_r)) == '0);
  a_open_group_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    og_valid_r |-> hold_r[og_lead_r] && lead_r[og_lead_r] && !sealed_r[og_lead_r]);
  a_group_leader_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    new_group |-> (32'(bop_entry) < TRACKERS) || (bop_entry == ENT_W'(SCRUB_ENTRY)));
  a_scrub_body_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seal_scrub |-> !(o_grp_valid && !hdr_host_r));
  a_join_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    join_group |-> !new_group && og_count_r < 4'(GROUP_MAX));
  for (genvar e = 0; e < ENTRIES; e++) begin : g_mark_check
    a_group_takes_mark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gmark[e] |=> lead_r[e] && (($past(
        i_mark_gran
    ) & ~$past(
        gmask_r[e]
    ) & ~gadd_r[e]) == '0));
  end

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
  a_ds_host_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ds_cand[ENTRIES-1:TRACKERS] == '0);
  a_ds_pick_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ds_pick_valid == (o_ds_cand != '0)) && (!i_ds_pick_valid || o_ds_cand[i_ds_pick_idx]));
  a_ds_arr_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ds_arr_wait |-> 32'(bop_entry) < TRACKERS);
  // The registered pick stays a candidate unless this check issued it
  a_ds_pick_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r && !ds_any |-> issued_r[ENT_W'(pick_idx_r)] || !hold_r[ENT_W'(pick_idx_r)]);
  a_ds_ignore_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid && !ds_fast_r |-> o_ds_req.ignore == ignore_r[ENT_W'(o_ds_req.tag.index)]);
`endif

endmodule
