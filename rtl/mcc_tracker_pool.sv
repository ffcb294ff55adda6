// ============================================================================
// mcc_tracker_pool.sv : slots, hazard checks, line buffers and return path
// ============================================================================

module mcc_tracker_pool
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter  int TRACKERS  = 128,
    localparam int HSLOT_W   = $clog2(TRACKERS),
    localparam int WRITE_CAP = TRACKERS * 3 / 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_now,

    // Line requests from the host port
    input  logic                        i_req_valid,
    output logic                        o_read_ready,  // ready for a read, from registers
    output logic                        o_write_ready, // ready for a write, from registers
    input  host_req_t                   i_req,
    input  logic      [HOST_DATA_W-1:0] i_req_wdata,
    input  logic      [HOST_STRB_W-1:0] i_req_wstrb,
    output logic      [    HSLOT_W-1:0] o_alloc_slot,
    output logic                        o_write_ok,    // write slot free below the cap

    // Descriptor pipeline requests
    output logic      o_pipe_valid,
    input  logic      i_pipe_ready,
    output pipe_req_t o_pipe_req,
    input  logic      i_pipe_write_room,  // a write offered now finds room

    // Descriptor pipeline results, one taken in every cycle
    input logic                     i_bop_valid,
    input burst_op_t                i_bop,
    input bop_mask_t                i_bop_mask,   // one cycle after the take

    // Scrub slot offered to or held at the burst check
    output logic o_scrub_held,

    // Granted line reads towards the downstream arbiter
    output logic    o_ds_valid,
    input  logic    i_ds_ready,
    output ds_req_t o_ds_req,
    output ds_mask_t o_ds_mask,

    // Decoded downstream responses (TAG_LINE taken here)
    input logic                    i_rsp_valid,
    input ds_rsp_t                 i_rsp,
    input logic    [DS_DATA_W-1:0] i_rsp_data,
    output logic                   o_rsp_hold,  // read data paused for a held line

    // Decompressed read lines to the host port
    output logic                   o_ret_valid,
    output logic [    HSLOT_W-1:0] o_ret_slot,
    output logic [HOST_DATA_W-1:0] o_ret_data,
    output logic [            1:0] o_ret_resp,
    output logic                   o_ret_to_host,

    // Sealed write groups and scrub rewrites to the burst writer
    output logic   o_grp_valid,
    input  logic   i_grp_ready,
    output group_t o_grp,

    // Write line buffer read port for the burst writer, data one cycle later
    input  logic                   i_wbuf_re,
    input  logic [    HSLOT_W-1:0] i_wbuf_slot,
    output logic [HOST_DATA_W-1:0] o_wbuf_data,
    output logic [HOST_STRB_W-1:0] o_wbuf_strb,

    // Burst writer completions, one slot per cycle
    input  logic              i_bw_done_valid,
    output logic              o_bw_done_ready,
    input  logic [SLOT_W-1:0] i_bw_done_slot,
    input  logic [       1:0] i_bw_done_resp,
    input  logic              i_bw_brel_valid,
    input  logic [SLOT_W-1:0] i_bw_brel_slot,

    // Mark in progress: granules of host writes placed in its burst and not
    // yet done, and its own granules with the done pulse
    input  logic [       SEG_W-1:0] i_mark_seg,
    input  logic [    SBURST_W-1:0] i_mark_sburst,
    output logic [    GRANULES-1:0] o_mark_busy_gran,
    input  logic                    i_mark_done,
    input  logic [BURST_ADDR_W-1:0] i_mark_done_burst,
    input  logic [    GRANULES-1:0] i_mark_done_gran,

    // Partial-write merge: oldest slot with its old line captured
    output logic                   o_mrg_pend_valid,
    output logic [    HSLOT_W-1:0] o_mrg_pend_slot,
    input  logic                   i_mrg_take,
    input  logic                   i_mrg_valid,
    output logic                   o_mrg_ready,
    input  logic [    HSLOT_W-1:0] i_mrg_slot,
    input  logic [HOST_DATA_W-1:0] i_mrg_data,

    // Host port bookkeeping
    input  logic               i_rsent_valid,
    input  logic [HSLOT_W-1:0] i_rsent_slot,
    output logic               o_wdone_valid,
    output logic [HSLOT_W-1:0] o_wdone_slot,
    output logic [        1:0] o_wdone_resp,

    // Space manager
    input  logic             i_unpark,
    input  logic             i_unpark_seg,    // only the writes parked on i_seg_query
    input  logic             i_unpark_other,  // every write but those of i_seg_query
    output logic [      7:0] o_parked,
    input  logic [SEG_W-1:0] i_seg_query,
    output logic             o_seg_busy,
    output logic             o_seg_demand,    // a host read of i_seg_query awaits its descriptor
    input  logic             i_recomp_write,  // write recompaction of i_seg_query

    // Recompaction wishes of parked writes
    input  logic              i_rc_drop,
    input  logic [SLOT_W-1:0] i_rc_drop_slot,
    output logic              o_wish_valid,
    input  logic              i_wish_ready,
    output logic [ SEG_W-1:0] o_wish_seg,

    // Oldest host slot waiting on background work
    output logic             o_park_wait,      // behind a parked write
    output logic [AGE_W-1:0] o_park_wait_age,
    output logic             o_scrub_wait,     // on a scrub rewrite's burst
    output logic [AGE_W-1:0] o_scrub_wait_age,

    // Flush support
    output logic o_idle,
    output logic o_quiesced,
    output logic o_init_quiet,

    // Errors and statistics
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_rec_t o_err_rec,
    output logic     o_err_lost,
    output logic     o_stat_read,
    output logic     o_stat_write
);

  localparam int ENTRIES = TRACKERS + RESERVED_SLOTS;
  localparam int ENT_W = $clog2(ENTRIES);

  // ==========================================================================
  // Slot state
  // ==========================================================================

  slot_phase_e [TRACKERS-1:0]                   phase;
  logic        [TRACKERS-1:0]                   busy;
  logic        [TRACKERS-1:0]                   is_write;
  logic        [TRACKERS-1:0]                   is_partial;
  pipe_op_e    [TRACKERS-1:0]                   slot_op;
  logic        [TRACKERS-1:0][             2:0] slot_code;
  logic        [TRACKERS-1:0][      GRAN_W-1:0] slot_size;
  logic        [TRACKERS-1:0][             2:0] slot_gran;
  logic        [TRACKERS-1:0][             1:0] slot_resp;
  err_type_e   [TRACKERS-1:0]                   slot_kind;
  logic        [TRACKERS-1:0]                   wbuf_ok;
  logic        [TRACKERS-1:0]                   in_check;
  logic        [TRACKERS-1:0]                   leave;
  logic        [TRACKERS-1:0]                   park;
  logic        [TRACKERS-1:0]                   retry;
  logic        [TRACKERS-1:0]                   seg_match;
  logic        [TRACKERS-1:0]                   write_ahead;
  logic        [TRACKERS-1:0]                   release_vec;

  logic        [TRACKERS-1:0][ LINE_ADDR_W-1:0] line_addr_r;
  logic        [TRACKERS-1:0][       AGE_W-1:0] age_r;
  logic        [TRACKERS-1:0]                   access_r;
  logic        [TRACKERS-1:0]                   parked_vec;

  // Burst check state
  logic        [ ENTRIES-1:0]                   bt_hold;
  logic        [ ENTRIES-1:0]                   bt_granted;
  logic        [ ENTRIES-1:0]                   bt_writer;
  logic        [ ENTRIES-1:0]                   bt_issued;
  logic        [ ENTRIES-1:0]                   bt_sent;
  logic        [ ENTRIES-1:0][BURST_ADDR_W-1:0] bt_burst;
  logic        [TRACKERS-1:0]                   bt_ds_cand;
  logic        [TRACKERS-1:0]                   bt_grp_cand;

  // Allocation-order selects, the take's pick among them
  localparam int ORDER_PORTS = 8;

  logic [ORDER_PORTS-1:0][TRACKERS-1:0] oldest_cand;
  logic [ORDER_PORTS-1:0]               oldest_valid;

  // The wait ages take the one-hot picks, the other ports the encoded ones
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ORDER_PORTS-1:0][ HSLOT_W-1:0] oldest_idx;
  logic [ORDER_PORTS-1:0][TRACKERS-1:0] oldest_win;
  /* verilator lint_on UNUSEDSIGNAL */

  // Wait rows of the burst check are read only by its formal harness
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    ENTRIES-1:0][ ENTRIES-1:0] bt_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Allocation
  // ==========================================================================

  logic                                 free_any;
  logic                                 req_ready;
  logic                                 write_ok;
  logic                                 write_closed;
  logic [    HSLOT_W-1:0]               free_slot;
  logic                                 alloc;
  logic                                 alloc_ok_err;
  logic                                 host_cmp;
  logic                                 mrg_sel_r;
  logic                                 mrg_sel_nxt;
  logic                                 merge_in;

  logic                                 cmp_valid;
  logic [            2:0]               cmp_code;
  logic [     GRAN_W-1:0]               cmp_size;
  logic [    HSLOT_W-1:0]               cmp_slot;
  logic                                 cmp_second;
  logic                                 pr_wbuf_re;
  logic [    HSLOT_W-1:0]               pr_wbuf_slot;
  logic [HOST_DATA_W-1:0]               pr_wbuf_rdata;

  // Host writes and merged lines share the compressor and alternate when
  // both wait. Its owner is set a cycle ahead, so that the input select of
  // the compressor comes from a register and not from the request: a
  // waiting merged line takes the next cycle, and one just taken keeps it
  // for the next merged line unless a host write waits.
  assign alloc_ok_err = (i_req.err == RESP_OKAY);
  // The readies to other units come from a flop that reset clears, so no
  // path runs from i_rst_n to them
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // The host port picks between the two readies with its own request, so
  // no path runs from the request back to the host port
  assign o_read_ready  = run_r && free_any;
  assign o_write_ready = run_r && free_any && write_ok && !mrg_sel_r;
  assign req_ready     = i_req.write ? o_write_ready : o_read_ready;
  assign alloc = i_req_valid && req_ready;
  assign host_cmp = alloc && i_req.write && alloc_ok_err;
  assign o_mrg_ready = run_r && mrg_sel_r;
  assign merge_in = i_mrg_valid && o_mrg_ready;
  assign o_alloc_slot = free_slot;
  assign o_write_ok = write_ok;
  assign mrg_sel_nxt = (i_mrg_valid && !merge_in) || (merge_in && !(i_req_valid && i_req.write));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrg_sel_r <= 1'b0;
    end else begin
      mrg_sel_r <= mrg_sel_nxt;
    end
  end

  mcc_tp_alloc #(
      .TRACKERS (TRACKERS),
      .WRITE_CAP(WRITE_CAP)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_busy         (busy),
      .i_alloc        (alloc),
      .i_alloc_write  (i_req.write),
      .i_release      (release_vec),
      .i_release_write(is_write),
      .i_write_ahead  (write_ahead),
      .o_free_any     (free_any),
      .o_write_ok     (write_ok),
      .o_write_closed (write_closed),
      .o_free_slot    (free_slot)
  );

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      line_addr_r[free_slot] <= i_req.line_addr;
    end
  end

  // Stamps of long waits follow the count, so they never wrap
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < TRACKERS; s++) begin
      if (alloc && free_slot == HSLOT_W'(s)) begin
        age_r[s] <= i_now;
      end else begin
        age_r[s] <= age_keep(i_now, age_r[s]);
      end
    end
  end

  // ==========================================================================
  // Compressor and write line buffers
  // ==========================================================================

  mcc_tp_cmp_path #(
      .TRACKERS(TRACKERS)
  ) u_cmp_path (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_host        (host_cmp),
      .i_host_data   (i_req_wdata),
      .i_host_strb   (i_req_wstrb),
      .i_host_partial(i_req.partial),
      .i_host_slot   (free_slot),
      .i_merge       (merge_in),
      .i_merge_sel   (mrg_sel_r),
      .i_merge_slot  (i_mrg_slot),
      .i_merge_data  (i_mrg_data),
      .o_valid       (cmp_valid),
      .o_code        (cmp_code),
      .o_size        (cmp_size),
      .o_slot        (cmp_slot),
      .o_second      (cmp_second),
      .i_wbuf_re     (i_wbuf_re),
      .i_wbuf_slot   (i_wbuf_slot),
      .o_wbuf_data   (o_wbuf_data),
      .o_wbuf_strb   (o_wbuf_strb),
      .i_take_re     (pr_wbuf_re),
      .i_take_slot   (pr_wbuf_slot),
      .o_take_data   (pr_wbuf_rdata)
  );

  // ==========================================================================
  // Line check
  // ==========================================================================

  logic                              line_conflict;
  logic [TRACKERS-1:0]               line_blocked;
  logic [TRACKERS-1:0][TRACKERS-1:0] line_wait;
  logic [TRACKERS-1:0]               line_parked;
  logic [TRACKERS-1:0]               line_buffered;
  logic [TRACKERS-1:0]               line_keep;
  logic [TRACKERS-1:0]               line_wbuf;
  logic [TRACKERS-1:0]               line_closing;
  logic [TRACKERS-1:0]               line_take_ok;
  logic [TRACKERS-1:0][ HSLOT_W-1:0] line_take_src;
  logic                              pr_take;
  logic [ HSLOT_W-1:0]               pr_take_slot;
  logic [ HSLOT_W-1:0]               pr_take_src;

  // A write's compressed line is buffered from its compression on, and a
  // partial write's once its merged line is compressed. A completed write
  // stays buffered while it is kept for reads that wait to take its line.
  for (genvar s = 0; s < TRACKERS; s++) begin : g_line_parked
    assign line_parked[s] = (phase[s] == PH_PARK);
    assign line_wbuf[s]     = is_write[s] && wbuf_ok[s]
                           && (slot_op[s] == OP_WRITE || slot_op[s] == OP_PWRITE);
    assign line_buffered[s] = line_wbuf[s] && (in_check[s] || line_keep[s]);
    // Completed and OKAY, its response not yet sent
    assign line_closing[s]  = line_wbuf[s] && (phase[s] == PH_DONE) && (slot_resp[s] == RESP_OKAY)
                           && !(o_wdone_valid && o_wdone_slot == HSLOT_W'(s));
  end

  mcc_tp_line_check #(
      .TRACKERS(TRACKERS)
  ) u_line_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_in_check   (in_check),
      .i_write      (is_write),
      .i_parked     (line_parked),
      .i_buffered   (line_buffered),
      .i_closing    (line_closing),
      .i_line_addr  (line_addr_r),
      .i_alloc      (alloc && alloc_ok_err),
      .i_alloc_slot (free_slot),
      .i_alloc_write(i_req.write),
      .i_alloc_line (i_req.line_addr),
      .i_leave      (leave),
      .i_clear      (pr_take),
      .i_clear_slot (pr_take_slot),
      .i_clear_src  (pr_take_src),
      .o_conflict   (line_conflict),
      .o_blocked    (line_blocked),
      .o_wait       (line_wait),
      .o_take_ok    (line_take_ok),
      .o_take_src   (line_take_src),
      .o_keep       (line_keep)
  );

  // ==========================================================================
  // Offer to the descriptor pipeline
  // ==========================================================================

  logic [TRACKERS-1:0] queue_cand;
  logic [TRACKERS-1:0] queue_read;
  logic                pipe_take;
  logic [ HSLOT_W-1:0] pipe_take_slot;
  logic                alloc_direct;

  mcc_tp_sched #(
      .TRACKERS(TRACKERS)
  ) u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (i_now),
      .i_phase        (phase),
      .i_blocked      (line_blocked),
      .i_op           (slot_op),
      .i_code         (slot_code),
      .i_size         (slot_size),
      .i_age          (age_r),
      .i_retry        (retry),
      .i_line_addr    (line_addr_r),
      .i_alloc        (alloc && alloc_ok_err),
      .i_alloc_write  (i_req.write),
      .i_alloc_partial(i_req.partial),
      .i_alloc_line   (i_req.line_addr),
      .i_alloc_slot   (free_slot),
      .i_conflict     (line_conflict),
      .o_queue_cand   (queue_cand),
      .o_queue_read   (queue_read),
      .i_pick_valid   (oldest_valid[0]),
      .i_pick_idx     (oldest_idx[0]),
      .i_read_valid   (oldest_valid[6]),
      .i_read_idx     (oldest_idx[6]),
      .o_take         (pipe_take),
      .o_take_slot    (pipe_take_slot),
      .o_alloc_direct (alloc_direct),
      .o_pipe_valid   (o_pipe_valid),
      .i_pipe_ready   (i_pipe_ready),
      .o_pipe_req     (o_pipe_req),
      .i_write_room   (i_pipe_write_room)
  );

  // ==========================================================================
  // Burst check
  // ==========================================================================

  logic               rsp_line;
  logic [HSLOT_W-1:0] rsp_slot;
  logic               bop_take;
  logic               bop_host;
  logic               bop_access;

  assign bop_take   = i_bop_valid;
  assign bop_host   = bop_take && (int'(i_bop.slot) < TRACKERS);
  assign bop_access = bop_host && (i_bop.kind == BOP_READ || i_bop.kind == BOP_WRITE);

  mcc_tp_burst_check #(
      .TRACKERS(TRACKERS)
  ) u_burst_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_bop_valid     (i_bop_valid),
      .i_bop           (i_bop),
      .i_bop_mask      (i_bop_mask),
      .i_line_rel_valid(rsp_line),
      .i_line_rel_slot (i_rsp.tag.index),
      .i_brel_valid    (i_bw_brel_valid),
      .i_brel_slot     (i_bw_brel_slot),
      .i_mark_done     (i_mark_done),
      .i_mark_seg      (i_mark_seg),
      .i_mark_sburst   (i_mark_sburst),
      .i_mark_burst    (i_mark_done_burst),
      .i_mark_gran     (i_mark_done_gran),
      .o_ds_cand       (bt_ds_cand),
      .i_ds_pick_valid (oldest_valid[5]),
      .i_ds_pick_idx   (oldest_idx[5]),
      .o_ds_valid      (o_ds_valid),
      .i_ds_ready      (i_ds_ready),
      .o_ds_req        (o_ds_req),
      .o_ds_mask       (o_ds_mask),
      .i_alloc         (alloc),
      .i_alloc_slot    (free_slot),
      .i_write_closed  (write_closed),
      .o_grp_cand      (bt_grp_cand),
      .i_grp_pick_valid(oldest_valid[7]),
      .i_grp_pick_idx  (oldest_idx[7]),
      .i_grp_pick_win  (oldest_win[7]),
      .o_grp_valid     (o_grp_valid),
      .i_grp_ready     (i_grp_ready),
      .o_grp           (o_grp),
      .o_hold          (bt_hold),
      .o_granted       (bt_granted),
      .o_writer        (bt_writer),
      .o_issued        (bt_issued),
      .o_sent          (bt_sent),
      .o_burst         (bt_burst),
      .o_wait          (bt_wait)
  );

  assign o_scrub_held = bt_hold[TRACKERS+RSV_SCRUB]
                     || (i_bop_valid && i_bop.slot == SLOT_W'(TRACKERS + RSV_SCRUB));

  // ==========================================================================
  // Merge queue, write completions and mark busy
  // ==========================================================================

  logic [TRACKERS-1:0] merge_cand;

  mcc_tp_writes #(
      .TRACKERS(TRACKERS)
  ) u_writes (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_phase           (phase),
      .i_write           (is_write),
      .i_wbuf_ok         (wbuf_ok),
      .i_resp            (slot_resp),
      .i_gran            (slot_gran),
      .i_size            (slot_size),
      .i_line_addr       (line_addr_r),
      .i_bop_write       (bop_host && i_bop.kind == BOP_WRITE),
      .i_bop_slot        (HSLOT_W'(i_bop.slot)),
      .i_bop_seg         (i_bop.seg),
      .i_bop_sburst      (i_bop.sburst),
      .i_bop_gran        (i_bop.gran),
      .i_bop_size        (i_bop.size),
      .i_mark_seg        (i_mark_seg),
      .i_mark_sburst     (i_mark_sburst),
      .o_mark_busy_gran  (o_mark_busy_gran),
      .o_merge_cand      (merge_cand),
      .i_merge_pick_valid(oldest_valid[1]),
      .i_merge_pick_idx  (oldest_idx[1]),
      .o_mrg_pend_valid  (o_mrg_pend_valid),
      .o_mrg_pend_slot   (o_mrg_pend_slot),
      .i_mrg_take        (i_mrg_take),
      .o_wdone_valid     (o_wdone_valid),
      .o_wdone_slot      (o_wdone_slot),
      .o_wdone_resp      (o_wdone_resp)
  );

  assign o_bw_done_ready = run_r;

  // ==========================================================================
  // Return path
  // ==========================================================================

  logic                        ret_emit;
  logic      [    HSLOT_W-1:0] ret_slot;
  logic      [            1:0] ret_resp;
  err_type_e                   ret_kind;

  // Reads of a line whose older writes are all buffered take the newest
  // one's compressed line from the write buffer. It enters a decompressor
  // of its own in a cycle without a returned burst, so the two
  // decompressors never return in one cycle and the returned burst's path
  // has no select.
  logic      [   TRACKERS-1:0] pr_cand;
  logic      [   TRACKERS-1:0] pr_pick_cand;
  logic                        pr_valid;
  logic                        pr_lent;
  logic      [    HSLOT_W-1:0] pr_lent_slot;
  logic                        pr_ready;
  logic      [    HSLOT_W-1:0] pr_slot;
  logic      [            2:0] pr_code;
  logic      [HOST_DATA_W-1:0] pr_data;

  for (genvar s = 0; s < TRACKERS; s++) begin : g_pr_cand
    assign pr_cand[s] = (phase[s] == PH_QUEUE) && !is_write[s] && line_take_ok[s];
  end

  mcc_tp_park_read #(
      .TRACKERS(TRACKERS)
  ) u_park_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cand      (pr_cand),
      .i_buffered  (line_buffered),
      .i_wait      (line_wait),
      .i_src       (line_take_src),
      .i_code      (slot_code),
      .o_pick_cand (pr_pick_cand),
      .i_pick_valid(oldest_valid[4]),
      .i_pick_idx  (oldest_idx[4]),
      .o_take      (pr_take),
      .o_take_slot (pr_take_slot),
      .o_take_src  (pr_take_src),
      .o_wbuf_re   (pr_wbuf_re),
      .o_wbuf_slot (pr_wbuf_slot),
      .i_wbuf_data (pr_wbuf_rdata),
      .o_valid     (pr_valid),
      .i_ready     (pr_ready),
      .o_slot      (pr_slot),
      .o_code      (pr_code),
      .o_data      (pr_data),
      .o_lent      (pr_lent),
      .o_lent_slot (pr_lent_slot),
      .o_rsp_hold  (o_rsp_hold)
  );

  mcc_tp_return #(
      .TRACKERS(TRACKERS)
  ) u_return (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp        (i_rsp),
      .i_rsp_data   (i_rsp_data),
      .o_rsp_line   (rsp_line),
      .o_rsp_slot   (rsp_slot),
      .i_phase      (phase),
      .i_gran       (slot_gran),
      .i_size       (slot_size),
      .i_code       (slot_code),
      .i_partial    (is_partial),
      .i_resp       (slot_resp),
      .i_kind       (slot_kind),
      .i_pr_valid   (pr_valid),
      .o_pr_ready   (pr_ready),
      .i_pr_slot    (pr_slot),
      .i_pr_code    (pr_code),
      .i_pr_data    (pr_data),
      .o_ret_valid  (ret_emit),
      .o_ret_slot   (ret_slot),
      .o_ret_data   (o_ret_data),
      .o_ret_resp   (ret_resp),
      .o_ret_to_host(o_ret_to_host),
      .o_ret_kind   (ret_kind)
  );

  assign o_ret_valid = ret_emit;
  assign o_ret_slot  = ret_slot;
  assign o_ret_resp  = ret_resp;

  // ==========================================================================
  // Allocation order
  // ==========================================================================

  // One allocation-order matrix serves the scheduler and its read-first pick,
  // the merge queue, the reads of buffered lines, and the line reads and
  // write groups offered downstream
  logic [TRACKERS-1:0] park_waiter;
  logic [TRACKERS-1:0] scrub_waiter;

  for (genvar s = 0; s < TRACKERS; s++) begin : g_scrub_wait
    assign scrub_waiter[s] = bt_wait[s][TRACKERS+RSV_SCRUB];
  end

  assign oldest_cand[0] = queue_cand;
  assign oldest_cand[1] = merge_cand;
  assign oldest_cand[2] = park_waiter;
  assign oldest_cand[3] = scrub_waiter;
  assign oldest_cand[4] = pr_pick_cand;
  assign oldest_cand[5] = bt_ds_cand;
  assign oldest_cand[6] = queue_read;
  assign oldest_cand[7] = bt_grp_cand;

  mcc_tp_oldest #(
      .ENTRIES(TRACKERS),
      .PORTS  (ORDER_PORTS)
  ) u_oldest (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (alloc),
      .i_alloc_idx(free_slot),
      .i_cand     (oldest_cand),
      .o_valid    (oldest_valid),
      .o_idx      (oldest_idx),
      .o_win      (oldest_win)
  );

  // ==========================================================================
  // Slots
  // ==========================================================================

  for (genvar s = 0; s < TRACKERS; s++) begin : g_slot
    mcc_tp_slot u_slot (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_alloc        (alloc && free_slot == HSLOT_W'(s)),
        .i_alloc_write  (i_req.write),
        .i_alloc_partial(i_req.partial),
        .i_alloc_err    (i_req.err),
        .i_alloc_direct (alloc_direct),
        .i_cmp_done     (cmp_valid && cmp_slot == HSLOT_W'(s)),
        .i_cmp_second   (cmp_second),
        .i_cmp_code     (cmp_code),
        .i_cmp_size     (cmp_size),
        .i_pipe_take    (pipe_take && pipe_take_slot == HSLOT_W'(s)),
        .i_park_take    (pr_take && pr_take_slot == HSLOT_W'(s)),
        .i_bop          (bop_host && i_bop.slot == SLOT_W'(s)),
        .i_bop_kind     (i_bop.kind),
        .i_bop_gran     (i_bop.gran),
        .i_bop_code     (i_bop.code),
        .i_bop_size     (i_bop.size),
        .i_bop_marked   (i_bop.size != '0),
        .i_ret          (ret_emit && ret_slot == HSLOT_W'(s)),
        .i_ret_resp     (ret_resp),
        .i_ret_kind     (ret_kind),
        .i_mrg_take     (i_mrg_take && o_mrg_pend_valid && o_mrg_pend_slot == HSLOT_W'(s)),
        .i_mrg_in       (merge_in && i_mrg_slot == HSLOT_W'(s)),
        .i_bw_done      (i_bw_done_valid && i_bw_done_slot == SLOT_W'(s)),
        .i_bw_done_resp (i_bw_done_resp),
        .i_wdone_emit   (o_wdone_valid && o_wdone_slot == HSLOT_W'(s)),
        .i_rsent        (i_rsent_valid && i_rsent_slot == HSLOT_W'(s)),
        .i_unpark       (i_unpark || (i_unpark_other && !seg_match[s])),
        .i_unpark_parked(i_unpark_seg && seg_match[s]),
        .i_burst_hold   (bt_hold[s]),
        .i_lent         ((pr_lent && pr_lent_slot == HSLOT_W'(s)) || line_keep[s]),
        .o_phase        (phase[s]),
        .o_write        (is_write[s]),
        .o_partial      (is_partial[s]),
        .o_op           (slot_op[s]),
        .o_code         (slot_code[s]),
        .o_size         (slot_size[s]),
        .o_gran         (slot_gran[s]),
        .o_resp         (slot_resp[s]),
        .o_err_kind     (slot_kind[s]),
        .o_wbuf_ok      (wbuf_ok[s]),
        .o_in_check     (in_check[s]),
        .o_leave        (leave[s]),
        .o_park         (park[s]),
        .o_retry        (retry[s]),
        .o_release      (release_vec[s])
    );

    assign busy[s]       = (phase[s] != PH_FREE);

    // A write can still reach a group until its result is taken as one
    assign write_ahead[s] = is_write[s]
                         && !(phase[s] inside {PH_FREE, PH_GROUP, PH_DONE, PH_HOLD})
                         && !(bop_host && i_bop.kind == BOP_WRITE && i_bop.slot == SLOT_W'(s));
    assign parked_vec[s] = (phase[s] == PH_PARK);
    assign seg_match[s]  = (line_addr_r[s][LINE_ADDR_W-1:LINE_IDX_W] == i_seg_query);
  end

  // ==========================================================================
  // Space manager and flush status
  // ==========================================================================

  logic [         7:0] parked_r;
  logic [TRACKERS-1:0] stay_parked;

  // An unpark of one segment leaves the other parked writes in place, so the
  // count is taken from the phases

  assign stay_parked = parked_vec & ~({TRACKERS{i_unpark_seg}} & seg_match)
                     & ~({TRACKERS{i_unpark_other}} & ~seg_match);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
    end else if (i_unpark) begin
      parked_r <= '0;
    end else begin
      parked_r <= 8'($countones(stay_parked)) + 8'(park != '0);
    end
  end

  assign o_parked = parked_r;

  mcc_tp_status #(
      .TRACKERS(TRACKERS)
  ) u_status (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_phase           (phase),
      .i_busy            (busy),
      .i_write           (is_write),
      .i_retry           (retry),
      .i_parked          (parked_vec),
      .i_seg_match       (seg_match),
      .i_age             (age_r),
      .i_blocked         (line_blocked),
      .i_wait            (line_wait),
      .i_hold            (bt_hold),
      .i_bop_valid       (i_bop_valid),
      .i_bop_slot        (i_bop.slot),
      .i_bop_seg         (i_bop.seg),
      .i_bop_access      (bop_access),
      .i_pipe_valid      (o_pipe_valid),
      .i_pipe_retry      (o_pipe_req.retry),
      .i_pipe_seg        (o_pipe_req.seg),
      .i_ds_valid        (o_ds_valid),
      .i_grp_valid       (o_grp_valid),
      .i_seg_query       (i_seg_query),
      .o_seg_busy        (o_seg_busy),
      .o_seg_demand      (o_seg_demand),
      .o_park_waiter     (park_waiter),
      .i_park_pick_valid (oldest_valid[2]),
      .i_park_pick       (oldest_win[2]),
      .i_scrub_pick_valid(oldest_valid[3]),
      .i_scrub_pick      (oldest_win[3]),
      .o_park_wait       (o_park_wait),
      .o_park_wait_age   (o_park_wait_age),
      .o_scrub_wait      (o_scrub_wait),
      .o_scrub_wait_age  (o_scrub_wait_age),
      .o_idle            (o_idle),
      .o_quiesced        (o_quiesced),
      .o_init_quiet      (o_init_quiet)
  );

  // ==========================================================================
  // Recompaction wishes
  // ==========================================================================

  logic [TRACKERS-1:0]            wish_held;
  logic [TRACKERS-1:0][SEG_W-1:0] slot_seg;

  for (genvar s = 0; s < TRACKERS; s++) begin : g_wish
    assign wish_held[s] = (phase[s] == PH_PIPE) || parked_vec[s];
    assign slot_seg[s]  = line_addr_r[s][LINE_ADDR_W-1:LINE_IDX_W];
  end

  mcc_tp_wish #(
      .TRACKERS(TRACKERS)
  ) u_wish (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_drop     (i_rc_drop),
      .i_drop_slot(i_rc_drop_slot),
      .i_held     (wish_held),
      .i_parked   (parked_vec),
      .i_covered  (seg_match & {TRACKERS{i_recomp_write}}),
      .i_slot_seg (slot_seg),
      .o_valid    (o_wish_valid),
      .i_ready    (i_wish_ready),
      .o_seg      (o_wish_seg)
  );

  // ==========================================================================
  // Error records and statistics
  // ==========================================================================

  err_rec_t ret_rec;
  err_rec_t done_rec;
  logic     ret_err;
  logic     done_err;

  always_comb begin
    ret_rec            = '0;
    ret_rec.kind       = ret_kind;
    ret_rec.host_addr  = {line_addr_r[ret_slot], 6'b0};
    ret_rec.dram_addr  = {bt_burst[ret_slot], 6'b0};
    done_rec           = '0;
    done_rec.kind      = slot_kind[o_wdone_slot];
    done_rec.host_addr = {line_addr_r[o_wdone_slot], 6'b0};
    done_rec.dram_addr = {bt_burst[o_wdone_slot], 6'b0};
    if (!access_r[ret_slot]) begin
      ret_rec.dram_addr = '0;
    end
    if (!access_r[o_wdone_slot]) begin
      done_rec.dram_addr = '0;
    end
  end

  // A slot that never reached DRAM logs no DRAM address, because its burst
  // register still holds the previous owner's burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= '0;
    end else begin
      for (int s = 0; s < TRACKERS; s++) begin
        if (alloc && free_slot == HSLOT_W'(s)) begin
          access_r[s] <= 1'b0;
        end else if (bop_access && i_bop.slot == SLOT_W'(s)) begin
          access_r[s] <= 1'b1;
        end
      end
    end
  end

  assign ret_err  = ret_emit && o_ret_to_host && (ret_resp != RESP_OKAY);
  assign done_err = o_wdone_valid && (o_wdone_resp != RESP_OKAY);

  mcc_tp_errors u_errors (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ret_err    (ret_err),
      .i_ret_rec    (ret_rec),
      .i_done_err   (done_err),
      .i_done_rec   (done_rec),
      .i_alloc      (alloc),
      .i_alloc_write(i_req.write),
      .o_err_valid  (o_err_valid),
      .i_err_ready  (i_err_ready),
      .o_err_rec    (o_err_rec),
      .o_err_lost   (o_err_lost),
      .o_stat_read  (o_stat_read),
      .o_stat_write (o_stat_write)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [SLOT_W-1:0] grp_leader;
  logic              grp_leader_ok;

  assign grp_leader = o_grp.member[0][$bits(group_member_t)-1-:SLOT_W];
  assign grp_leader_ok = !o_grp_valid || (o_grp.count == '0)
                      || (int'(grp_leader) < ENTRIES
                          && bt_granted[ENT_W'(grp_leader)] && bt_writer[ENT_W'(grp_leader)]);

  // Quiet in a reset from its second cycle on
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_read_ready && !o_write_ready && !o_mrg_ready
                              && !o_bw_done_ready);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_mrg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mrg_valid && !o_mrg_ready |=> i_mrg_valid && $stable(
      i_mrg_slot
  ));
  a_done_host_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bw_done_valid |-> int'(i_bw_done_slot) < TRACKERS);
  a_grp_leader_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grp_leader_ok);
  a_brel_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bw_brel_valid |-> bt_sent[ENT_W'(i_bw_brel_slot)]);
  a_rsp_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_line |-> bt_issued[ENT_W'(rsp_slot)]);
  a_write_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      busy & is_write
  ) <= WRITE_CAP);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_vec & ~busy) == '0);
  a_park_take_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pr_take |-> is_write[pr_take_src] && !(cmp_valid && cmp_slot == pr_take_src)
             && line_addr_r[pr_take_src] == line_addr_r[pr_take_slot]);
  // The written slot stays allocated until its line is captured, the cycle
  // after the take
  logic               pr_took_r;
  logic [HSLOT_W-1:0] pr_took_src_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pr_took_r <= 1'b0;
    end else begin
      pr_took_r <= pr_take;
    end
    if (pr_take) begin
      pr_took_src_r <= pr_take_src;
    end
  end

  a_park_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pr_take |-> busy[pr_take_src] && !release_vec[pr_take_src]);
  a_park_take_captured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pr_took_r |-> busy[pr_took_src_r] && is_write[pr_took_src_r]);
  a_park_take_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pr_valid |-> phase[pr_slot] == PH_TAKE);
  a_rsent_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsent_valid |-> !is_write[i_rsent_slot] && phase[i_rsent_slot] == PH_SEND);
`endif

endmodule
