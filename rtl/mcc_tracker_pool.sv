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
    output logic                        o_req_ready,
    input  host_req_t                   i_req,
    input  logic      [HOST_DATA_W-1:0] i_req_wdata,
    input  logic      [HOST_STRB_W-1:0] i_req_wstrb,
    output logic      [    HSLOT_W-1:0] o_alloc_slot,
    output logic                        o_write_ok,    // write slot free below the cap

    // Descriptor pipeline requests
    output logic      o_pipe_valid,
    input  logic      i_pipe_ready,
    output pipe_req_t o_pipe_req,

    // Descriptor pipeline results, one taken in every cycle
    input  logic      i_bop_valid,
    input  burst_op_t i_bop,
    input  logic [GRANULES-1:0] i_bop_widen,
    input  bop_mask_t i_bop_mask,  // one cycle after the take

    // Scrub slot offered to or held at the burst check
    output logic      o_scrub_held,

    // Granted line reads towards the downstream arbiter
    output logic    o_ds_valid,
    input  logic    i_ds_ready,
    output ds_req_t o_ds_req,

    // Decoded downstream responses (TAG_LINE taken here)
    input logic                    i_rsp_valid,
    input ds_rsp_t                 i_rsp,
    input logic    [DS_DATA_W-1:0] i_rsp_data,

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
    input  logic [   SEG_W-1:0] i_mark_seg,
    input  logic [SBURST_W-1:0] i_mark_sburst,
    output logic [GRANULES-1:0] o_mark_busy_gran,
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
  localparam int CMP_META = HSLOT_W + 1;
  localparam int DEC_META = HSLOT_W + 2 + 1 + $bits(err_type_e);
  localparam int WBUF_W = HOST_STRB_W + HOST_DATA_W;
  localparam int ERR_FIFO = 4;

  function automatic logic [GRANULES-1:0] gran_mask(input logic [2:0] gran,
                                                    input logic [GRAN_W-1:0] size);
    logic [2*GRANULES-1:0] wide;
    wide      = ((2 * GRANULES)'(1) << size) - 1'b1;
    wide      = wide << gran;
    gran_mask = wide[GRANULES-1:0];
  endfunction

  // ==========================================================================
  // Slot state
  // ==========================================================================

  slot_phase_e [   TRACKERS-1:0]                   phase;
  logic        [   TRACKERS-1:0]                   busy;
  logic        [   TRACKERS-1:0]                   is_write;
  logic        [   TRACKERS-1:0]                   is_partial;
  pipe_op_e    [   TRACKERS-1:0]                   slot_op;
  logic        [   TRACKERS-1:0][             2:0] slot_code;
  logic        [   TRACKERS-1:0][      GRAN_W-1:0] slot_size;
  logic        [   TRACKERS-1:0][             2:0] slot_gran;
  logic        [   TRACKERS-1:0][             1:0] slot_resp;
  err_type_e   [   TRACKERS-1:0]                   slot_kind;
  logic        [   TRACKERS-1:0]                   wbuf_ok;
  logic        [   TRACKERS-1:0]                   in_check;
  logic        [   TRACKERS-1:0]                   leave;
  logic        [   TRACKERS-1:0]                   park;
  logic        [   TRACKERS-1:0]                   retry;
  logic        [   TRACKERS-1:0]                   seg_match;
  logic        [   TRACKERS-1:0]                   release_vec;

  logic        [   TRACKERS-1:0][ LINE_ADDR_W-1:0] line_addr_r;
  logic        [   TRACKERS-1:0][       AGE_W-1:0] age_r;
  logic        [   TRACKERS-1:0]                   access_r;

  // Burst check state
  logic        [    ENTRIES-1:0]                   bt_hold;
  logic        [    ENTRIES-1:0]                   bt_granted;
  logic        [    ENTRIES-1:0]                   bt_writer;
  logic        [    ENTRIES-1:0]                   bt_issued;
  logic        [    ENTRIES-1:0]                   bt_sent;
  logic        [    ENTRIES-1:0][BURST_ADDR_W-1:0] bt_burst;
  logic        [   TRACKERS-1:0]                   bt_ds_cand;

  // Allocation-order selects, the take's pick among them
  localparam int ORDER_PORTS = 7;

  logic        [ORDER_PORTS-1:0][    TRACKERS-1:0] oldest_cand;
  logic        [ORDER_PORTS-1:0]                   oldest_valid;
  logic        [ORDER_PORTS-1:0][     HSLOT_W-1:0] oldest_idx;

  // Wait rows of the burst check are read only by its formal harness
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    ENTRIES-1:0][     ENTRIES-1:0] bt_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Allocation and compressor input
  // ==========================================================================

  logic                                            free_any;
  logic                                            write_ok;
  logic        [    HSLOT_W-1:0]                   free_slot;
  logic                                            alloc;
  logic                                            alloc_ok_err;
  logic                                            host_cmp;
  logic                                            merge_first_r;
  logic                                            merge_in;

  logic                                            cmp_in_valid;
  logic        [HOST_DATA_W-1:0]                   cmp_in_data;
  logic        [HOST_STRB_W-1:0]                   cmp_in_strb;
  logic                                            cmp_in_partial;
  logic        [   CMP_META-1:0]                   cmp_in_meta;
  logic                                            cmp_valid;
  logic        [            2:0]                   cmp_code;
  logic        [     GRAN_W-1:0]                   cmp_size;
  logic        [HOST_DATA_W-1:0]                   cmp_data;
  logic        [HOST_STRB_W-1:0]                   cmp_strb;
  logic                                            cmp_partial;
  logic        [   CMP_META-1:0]                   cmp_meta;
  logic        [    HSLOT_W-1:0]                   cmp_slot;
  logic                                            cmp_second;

  // Host writes and merged lines share the compressor and alternate when
  // both wait
  assign alloc_ok_err = (i_req.err == RESP_OKAY);
  assign o_req_ready  = i_rst_n && free_any
                     && (!i_req.write || (write_ok && !(i_mrg_valid && merge_first_r)));
  assign alloc = i_req_valid && o_req_ready;
  assign host_cmp = alloc && i_req.write && alloc_ok_err;
  assign o_mrg_ready = i_rst_n && !host_cmp;
  assign merge_in = i_mrg_valid && o_mrg_ready;
  assign o_alloc_slot = free_slot;
  assign o_write_ok   = write_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_first_r <= 1'b0;
    end else if (merge_in) begin
      merge_first_r <= 1'b0;
    end else if (host_cmp) begin
      merge_first_r <= 1'b1;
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
      .o_free_any     (free_any),
      .o_write_ok     (write_ok),
      .o_free_slot    (free_slot)
  );

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      line_addr_r[free_slot] <= i_req.line_addr;
      age_r[free_slot]       <= i_now;
    end
  end

  always_comb begin
    if (host_cmp) begin
      cmp_in_data    = i_req_wdata;
      cmp_in_strb    = i_req_wstrb;
      cmp_in_partial = i_req.partial;
      cmp_in_meta    = {1'b0, free_slot};
    end else begin
      cmp_in_data    = i_mrg_data;
      cmp_in_strb    = '1;
      cmp_in_partial = 1'b0;
      cmp_in_meta    = {1'b1, i_mrg_slot};
    end
  end

  assign cmp_in_valid = host_cmp || merge_in;

  mcc_compressor #(
      .META_W(CMP_META)
  ) u_compressor (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (cmp_in_valid),
      .i_data   (cmp_in_data),
      .i_strb   (cmp_in_strb),
      .i_partial(cmp_in_partial),
      .i_meta   (cmp_in_meta),
      .o_valid  (cmp_valid),
      .o_code   (cmp_code),
      .o_size   (cmp_size),
      .o_data   (cmp_data),
      .o_strb   (cmp_strb),
      .o_partial(cmp_partial),
      .o_meta   (cmp_meta)
  );

  assign cmp_slot   = cmp_meta[HSLOT_W-1:0];
  assign cmp_second = cmp_meta[HSLOT_W];

  // ==========================================================================
  // Write line buffer
  // ==========================================================================

  logic [     WBUF_W-1:0] wbuf_rdata;
  logic                   pr_wbuf_re;
  logic [    HSLOT_W-1:0] pr_wbuf_slot;
  logic [HOST_DATA_W-1:0] pr_wbuf_rdata;

  mcc_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(WBUF_W)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_we   (cmp_valid),
      .i_waddr(cmp_slot),
      .i_wdata({cmp_strb, cmp_data}),
      .i_re   (i_wbuf_re),
      .i_raddr(i_wbuf_slot),
      .o_rdata(wbuf_rdata)
  );

  // A copy of the compressed lines gives reads of buffered lines a read port
  // of their own, so they never wait for the burst writer
  mcc_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(HOST_DATA_W)
  ) u_wbuf_take (
      .i_clk  (i_clk),
      .i_we   (cmp_valid),
      .i_waddr(cmp_slot),
      .i_wdata(cmp_data),
      .i_re   (pr_wbuf_re),
      .i_raddr(pr_wbuf_slot),
      .o_rdata(pr_wbuf_rdata)
  );

  assign o_wbuf_data = wbuf_rdata[HOST_DATA_W-1:0];
  assign o_wbuf_strb = wbuf_rdata[WBUF_W-1:HOST_DATA_W];

  // ==========================================================================
  // Line check
  // ==========================================================================

  logic                              line_conflict;
  logic [TRACKERS-1:0]               line_blocked;
  logic [TRACKERS-1:0][TRACKERS-1:0] line_wait;
  logic [TRACKERS-1:0]               line_parked;
  logic [TRACKERS-1:0]               line_buffered;
  logic [TRACKERS-1:0]               line_take_ok;
  logic [TRACKERS-1:0][ HSLOT_W-1:0] line_take_src;
  logic                              pr_take;
  logic [ HSLOT_W-1:0]               pr_take_slot;
  logic [ HSLOT_W-1:0]               pr_take_src;

  // A write's compressed line is buffered from its compression on, and a
  // partial write's once its merged line is compressed
  for (genvar s = 0; s < TRACKERS; s++) begin : g_line_parked
    assign line_parked[s]   = (phase[s] == PH_PARK);
    assign line_buffered[s] = is_write[s] && wbuf_ok[s] && in_check[s]
                           && (slot_op[s] == OP_WRITE || slot_op[s] == OP_PWRITE);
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
      .o_take_src   (line_take_src)
  );

  // ==========================================================================
  // Scheduler towards the descriptor pipeline
  // ==========================================================================

  // Consecutive reads picked ahead of waiting writes
  localparam int READ_FIRST_MAX = 8;
  localparam int READ_FIRST_W = $clog2(READ_FIRST_MAX + 1);

  logic      [    TRACKERS-1:0] queue_cand;
  logic      [    TRACKERS-1:0] queue_read;
  logic      [    TRACKERS-1:0] queue_write;
  logic                         sched_valid_r;
  logic      [     HSLOT_W-1:0] sched_idx_r;
  logic                         sched_tree_valid;
  logic      [     HSLOT_W-1:0] sched_tree_idx;
  logic                         sched_load;
  logic                         sched_swap;
  logic                         sched_room_op;
  logic                         read_first;
  logic                         room_refused_r;
  logic      [READ_FIRST_W-1:0] read_first_cnt_r;
  logic                         pipe_first_r;
  logic                         pipe_free;
  logic                         pipe_take;
  logic                         pipe_room_op;
  logic                         alloc_direct;
  pipe_req_t                    sched_req;

  // Writes need room in the pipeline's write buffer and free queue, reads and
  // first passes of partial writes do not
  function automatic logic needs_room(input pipe_op_e op);
    needs_room = (op == OP_WRITE || op == OP_PWRITE);
  endfunction

  // The held pick is left out of the select so that its successor is ready
  // when it is taken
  for (genvar s = 0; s < TRACKERS; s++) begin : g_queue
    assign queue_cand[s]  = (phase[s] == PH_QUEUE) && !line_blocked[s]
                         && !(sched_valid_r && sched_idx_r == HSLOT_W'(s));
    assign queue_read[s] = queue_cand[s] && !needs_room(slot_op[s]);
    assign queue_write[s] = queue_cand[s] && needs_room(slot_op[s]);
  end

  assign pipe_free = !o_pipe_valid || i_pipe_ready;
  assign pipe_take = sched_valid_r && pipe_free;
  assign alloc_direct = alloc && alloc_ok_err && (!i_req.write || i_req.partial)
                     && !line_conflict && pipe_free && !sched_valid_r;

  // Read first: once the pipeline has refused the last write offered, the
  // oldest read goes ahead of older writes, which would wait for room anyway.
  // Requests of one line still wait for each other in the line check, and
  // after READ_FIRST_MAX reads in a row the oldest request goes, whatever it is.
  assign pipe_room_op = needs_room(o_pipe_req.op);
  assign sched_room_op = needs_room(slot_op[sched_idx_r]);
  assign read_first    = room_refused_r && oldest_valid[6]
                      && (read_first_cnt_r != READ_FIRST_W'(READ_FIRST_MAX));

  // A held write pick gives way to the oldest read, so that read is offered next
  assign sched_swap = read_first && sched_valid_r && sched_room_op && !pipe_take;
  assign sched_load = !sched_valid_r || pipe_take || sched_swap;
  assign sched_tree_valid = oldest_valid[0];
  assign sched_tree_idx = read_first ? oldest_idx[6] : oldest_idx[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_valid_r <= 1'b0;
      sched_idx_r   <= '0;
    end else if (sched_load) begin
      sched_valid_r <= sched_tree_valid;
      sched_idx_r   <= sched_tree_idx;
    end
  end

  // The flag clears when a write is taken in the first cycle of its offer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_first_r     <= 1'b0;
      room_refused_r   <= 1'b0;
      read_first_cnt_r <= '0;
    end else begin
      pipe_first_r <= pipe_free;
      if (o_pipe_valid && pipe_room_op) begin
        room_refused_r <= !i_pipe_ready || (room_refused_r && !pipe_first_r);
      end
      if (pipe_take && sched_room_op) begin
        read_first_cnt_r <= '0;
      end else if (sched_load && read_first && (sched_swap || queue_write != '0)) begin
        read_first_cnt_r <= read_first_cnt_r + 1'b1;
      end
    end
  end

  always_comb begin
    sched_req      = '0;
    sched_req.op   = slot_op[sched_idx_r];
    sched_req.slot = SLOT_W'(sched_idx_r);
    sched_req.seg  = line_addr_r[sched_idx_r][LINE_ADDR_W-1:LINE_IDX_W];
    sched_req.line = line_addr_r[sched_idx_r][LINE_IDX_W-1:0];
    sched_req.code = slot_code[sched_idx_r];
    sched_req.size = slot_size[sched_idx_r];
    sched_req.age  = age_r[sched_idx_r];
    sched_req.retry = retry[sched_idx_r];
    if (!pipe_take) begin
      sched_req.op   = i_req.write ? OP_PREAD : OP_READ;
      sched_req.slot = SLOT_W'(free_slot);
      sched_req.seg  = i_req.line_addr[LINE_ADDR_W-1:LINE_IDX_W];
      sched_req.line = i_req.line_addr[LINE_IDX_W-1:0];
      sched_req.code = '0;
      sched_req.size = '0;
      sched_req.age  = i_now;
      sched_req.retry = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pipe_valid <= 1'b0;
    end else if (pipe_free) begin
      o_pipe_valid <= pipe_take || alloc_direct;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_take || alloc_direct) begin
      o_pipe_req <= sched_req;
    end
  end

  // ==========================================================================
  // Burst check
  // ==========================================================================

  logic                  rsp_line;
  logic                  rsp_land;
  logic    [HSLOT_W-1:0] rsp_slot;
  logic                  bop_take;
  logic                  bop_host;

  // Burst, corrected and device fields of the response are for the codec
  // counters and the arbiter's own log, not for the slots
  /* verilator lint_off UNUSEDSIGNAL */
  ds_rsp_t               rsp_unused;
  assign rsp_unused = i_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_line   = i_rsp_valid && (i_rsp.tag.kind == TAG_LINE) && !i_rsp.write;
  assign rsp_slot   = HSLOT_W'(i_rsp.tag.index);
  assign bop_take   = i_bop_valid;
  assign bop_host   = bop_take && (int'(i_bop.slot) < TRACKERS);

  mcc_tp_burst_check #(
      .TRACKERS(TRACKERS)
  ) u_burst_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bop_valid     (i_bop_valid),
      .i_bop           (i_bop),
      .i_bop_widen     (i_bop_widen),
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
  // Writes waiting on a marked burst
  // ==========================================================================

  // A write placed after a group in its burst waits for that group, so its
  // line must not take the group's poison mark. The bop taken in this cycle
  // counts as well. The burst check keeps the burst of group leaders only,
  // so each write keeps the burst within its segment here.
  logic [TRACKERS-1:0][SBURST_W-1:0] write_sburst_r;
  logic [GRANULES-1:0]               mark_busy;

  always_ff @(posedge i_clk) begin
    if (bop_host && i_bop.kind == BOP_WRITE) begin
      write_sburst_r[HSLOT_W'(i_bop.slot)] <= i_bop.sburst;
    end
  end

  always_comb begin
    mark_busy = '0;
    for (int s = 0; s < TRACKERS; s++) begin
      if (phase[s] == PH_GROUP && write_sburst_r[s] == i_mark_sburst
          && line_addr_r[s][LINE_ADDR_W-1:LINE_IDX_W] == i_mark_seg) begin
        mark_busy = mark_busy | gran_mask(slot_gran[s], slot_size[s]);
      end
    end
    if (bop_host && i_bop.kind == BOP_WRITE && i_bop.seg == i_mark_seg
        && i_bop.sburst == i_mark_sburst) begin
      mark_busy = mark_busy | gran_mask(i_bop.gran, i_bop.size);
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
  // Return path
  // ==========================================================================

  logic      [   GRANULES-1:0] rsp_mask;
  logic                        rsp_poisoned;
  logic                        rsp_uncorr;
  logic      [            1:0] rsp_resp;
  err_type_e                   rsp_kind;
  logic      [   DEC_META-1:0] dec_in_meta;
  logic                        dec_valid;
  logic      [HOST_DATA_W-1:0] dec_line;
  logic      [   DEC_META-1:0] dec_meta;

  assign rsp_mask     = gran_mask(slot_gran[rsp_slot], slot_size[rsp_slot]);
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

  // Reads of a line whose older writes are all buffered take the newest
  // one's compressed line from the write buffer. It enters a decompressor
  // of its own in a cycle without a returned burst, so the two
  // decompressors never return in one cycle and the returned burst's path
  // has no select.
  logic [   TRACKERS-1:0] pr_cand;
  logic [   TRACKERS-1:0] pr_pick_cand;
  logic                   pr_valid;
  logic                   pr_ready;
  logic [    HSLOT_W-1:0] pr_slot;
  logic [            2:0] pr_code;
  logic [HOST_DATA_W-1:0] pr_data;
  logic                   pr_dec_valid;
  logic [HOST_DATA_W-1:0] pr_dec_line;
  logic [    HSLOT_W-1:0] pr_dec_slot;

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
      .o_data      (pr_data)
  );

  // A read-modify-write burst lands in the host port's read buffer two
  // cycles after its response, when a line entering the decompressor now
  // would be written there as well
  assign rsp_land = i_rsp_valid && (i_rsp.tag.kind == TAG_RMW) && !i_rsp.write;
  assign pr_ready = !rsp_line && !rsp_land;

  mcc_decompressor #(
      .META_W(HSLOT_W)
  ) u_park_decompressor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pr_valid && pr_ready),
      .i_burst(DS_DATA_W'(pr_data)),
      .i_gran (3'd0),
      .i_code (pr_code),
      .i_meta (pr_slot),
      .o_valid(pr_dec_valid),
      .o_line (pr_dec_line),
      .o_meta (pr_dec_slot)
  );

  assign dec_in_meta = {rsp_kind, !is_partial[rsp_slot], rsp_resp, rsp_slot};

  mcc_decompressor #(
      .META_W(DEC_META)
  ) u_decompressor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_line),
      .i_burst(i_rsp_data),
      .i_gran (slot_gran[rsp_slot]),
      .i_code (slot_code[rsp_slot]),
      .i_meta (dec_in_meta),
      .o_valid(dec_valid),
      .o_line (dec_line),
      .o_meta (dec_meta)
  );

  // Lines returned without an access fill the gaps of the decompressor
  logic      [TRACKERS-1:0] zero_cand;
  logic                     zero_valid_r;
  logic      [ HSLOT_W-1:0] zero_idx_r;
  logic                     zero_pick_valid;
  logic      [ HSLOT_W-1:0] zero_pick_idx;
  logic                     zero_emit;
  logic                     ret_emit;
  logic      [ HSLOT_W-1:0] ret_slot;
  logic      [         1:0] ret_resp;
  err_type_e                ret_kind;

  for (genvar s = 0; s < TRACKERS; s++) begin : g_zero
    assign zero_cand[s] = (phase[s] == PH_ZERO) && !(zero_valid_r && zero_idx_r == HSLOT_W'(s));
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

  always_comb begin
    if (dec_valid) begin
      ret_slot      = dec_meta[HSLOT_W-1:0];
      ret_resp      = dec_meta[HSLOT_W+1:HSLOT_W];
      o_ret_to_host = dec_meta[HSLOT_W+2];
      ret_kind      = err_type_e'(dec_meta[DEC_META-1:HSLOT_W+3]);
      o_ret_data    = dec_line;
    end else if (pr_dec_valid) begin
      ret_slot      = pr_dec_slot;
      ret_resp      = RESP_OKAY;
      o_ret_to_host = 1'b1;
      ret_kind      = ERR_NONE;
      o_ret_data    = pr_dec_line;
    end else begin
      ret_slot      = zero_idx_r;
      ret_resp      = slot_resp[zero_idx_r];
      o_ret_to_host = !is_partial[zero_idx_r];
      ret_kind      = slot_kind[zero_idx_r];
      o_ret_data    = '0;
    end
  end

  assign ret_emit    = dec_valid || pr_dec_valid || zero_emit;
  assign o_ret_valid = ret_emit;
  assign o_ret_slot  = ret_slot;
  assign o_ret_resp  = ret_resp;

  // ==========================================================================
  // Partial-write merge
  // ==========================================================================

  logic [TRACKERS-1:0] merge_cand;
  logic                merge_tree_valid;
  logic [ HSLOT_W-1:0] merge_tree_idx;
  logic                merge_valid_r;
  logic [ HSLOT_W-1:0] merge_idx_r;

  for (genvar s = 0; s < TRACKERS; s++) begin : g_merge
    assign merge_cand[s] = (phase[s] == PH_MERGE) && wbuf_ok[s]
                        && !(merge_valid_r && merge_idx_r == HSLOT_W'(s));
  end

  // One allocation-order matrix serves the scheduler and its read-first pick,
  // the merge queue, the reads of buffered lines and the line reads offered
  // downstream
  logic [TRACKERS-1:0] park_waiter;
  logic [TRACKERS-1:0] scrub_waiter;

  assign oldest_cand[0]   = queue_cand;
  assign oldest_cand[1]   = merge_cand;
  assign oldest_cand[2]   = park_waiter;
  assign oldest_cand[3]   = scrub_waiter;
  assign oldest_cand[4]   = pr_pick_cand;
  assign oldest_cand[5]   = bt_ds_cand;
  assign oldest_cand[6]   = queue_read;
  assign merge_tree_valid = oldest_valid[1];
  assign merge_tree_idx   = oldest_idx[1];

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
      .o_idx      (oldest_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
      merge_idx_r   <= '0;
    end else if (!merge_valid_r || i_mrg_take) begin
      merge_valid_r <= merge_tree_valid;
      merge_idx_r   <= merge_tree_idx;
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
    assign done_cand[s] = (phase[s] == PH_DONE) && !(o_wdone_valid && o_wdone_slot == HSLOT_W'(s));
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
      o_wdone_resp <= slot_resp[done_pick_idx];
    end
  end

  assign o_bw_done_ready = i_rst_n;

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
        .i_pipe_take    (pipe_take && sched_idx_r == HSLOT_W'(s)),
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
        .i_mrg_take     (i_mrg_take && merge_valid_r && merge_idx_r == HSLOT_W'(s)),
        .i_mrg_in       (merge_in && i_mrg_slot == HSLOT_W'(s)),
        .i_bw_done      (i_bw_done_valid && i_bw_done_slot == SLOT_W'(s)),
        .i_bw_done_resp (i_bw_done_resp),
        .i_wdone_emit   (o_wdone_valid && o_wdone_slot == HSLOT_W'(s)),
        .i_rsent        (i_rsent_valid && i_rsent_slot == HSLOT_W'(s)),
        .i_unpark       (i_unpark || (i_unpark_other && !seg_match[s])),
        .i_unpark_parked(i_unpark_seg && seg_match[s]),
        .i_burst_hold   (bt_hold[s]),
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

    assign busy[s] = (phase[s] != PH_FREE);
  end

  // ==========================================================================
  // Space manager and flush status
  // ==========================================================================

  logic [         7:0] parked_r;
  logic [TRACKERS-1:0] seg_hit;
  logic [TRACKERS-1:0] quiet;
  logic [TRACKERS-1:0] parked_vec;
  logic [TRACKERS-1:0] stalled_vec;
  logic                seg_busy_r;
  logic                seg_demand_r;
  logic [TRACKERS-1:0] seg_read;
  logic                idle_r;
  logic                quiesced_r;

  // An unpark of one segment leaves the other parked writes in place, so the
  // count is taken from the phases
  logic [TRACKERS-1:0] stay_parked;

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

  // A bop taken in the query cycle counts, so a burst can never be taken
  // unseen between two queries. A write queued again by an unpark counts until
  // the pipeline has taken it, so a recompaction can let it merge into its
  // lock before the install.
  logic pipe_retry_hit;

  assign pipe_retry_hit = o_pipe_valid && o_pipe_req.retry && (o_pipe_req.seg == i_seg_query);

  // Scrub entry segment. A scrub rewrite holds its burst from its read to
  // its write, so a recompaction must not read or repack the segment until
  // the entry is released. The bop of the query cycle counts as well.
  localparam int SCRUB_ENTRY = TRACKERS + RSV_SCRUB;

  logic             scrub_bop;
  logic [SEG_W-1:0] scrub_seg_r;
  logic             scrub_hit;

  assign scrub_bop = i_bop_valid && (i_bop.slot == SLOT_W'(SCRUB_ENTRY));
  assign scrub_hit = (bt_hold[SCRUB_ENTRY] && (scrub_seg_r == i_seg_query))
                  || (scrub_bop && (i_bop.seg == i_seg_query));

  always_ff @(posedge i_clk) begin
    if (scrub_bop) begin
      scrub_seg_r <= i_bop.seg;
    end
  end

  for (genvar s = 0; s < TRACKERS; s++) begin : g_seg
    assign seg_match[s] = (line_addr_r[s][LINE_ADDR_W-1:LINE_IDX_W] == i_seg_query);
    assign seg_hit[s]   = seg_match[s]
                       && (bt_hold[s] || phase[s] == PH_GROUP || retry[s]
                        || (bop_host && i_bop.slot == SLOT_W'(s)
                            && (i_bop.kind == BOP_READ || i_bop.kind == BOP_WRITE)));
  end

  // Reads of the queried segment before or in the descriptor pipeline
  for (genvar s = 0; s < TRACKERS; s++) begin : g_seg_read
    assign seg_read[s] = seg_match[s] && !is_write[s]
                      && (phase[s] == PH_QUEUE || phase[s] == PH_PIPE);
  end

  // Flush may proceed past parked writes, slots waiting in the line check
  // behind them, and reads that only wait for the host to take R
  for (genvar s = 0; s < TRACKERS; s++) begin : g_quiet
    assign parked_vec[s] = (phase[s] == PH_PARK);
    assign stalled_vec[s] = line_blocked[s] && (phase[s] == PH_QUEUE || phase[s] == PH_COMPRESS);
    assign quiet[s]       = (phase[s] == PH_FREE) || parked_vec[s] || (phase[s] == PH_SEND)
                         || (stalled_vec[s] && ((line_wait[s] & ~(parked_vec | stalled_vec)) == '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_busy_r <= 1'b0;
      seg_demand_r <= 1'b0;
      idle_r     <= 1'b0;
      quiesced_r <= 1'b0;
    end else begin
      seg_busy_r <= (seg_hit != '0) || pipe_retry_hit || scrub_hit;
      seg_demand_r <= (seg_read != '0);
      idle_r     <= (busy == '0) && (bt_hold == '0) && !o_pipe_valid && !o_ds_valid && !o_grp_valid;
      quiesced_r <= (quiet == '1) && (bt_hold[ENTRIES-1:TRACKERS] == '0);
    end
  end

  assign o_seg_busy = seg_busy_r;
  assign o_seg_demand = seg_demand_r;

  // Background work a host slot waits on: the recompaction its parked write
  // waits for, or a scrub rewrite that holds its burst
  for (genvar s = 0; s < TRACKERS; s++) begin : g_bg_wait
    assign park_waiter[s]  = stalled_vec[s] && ((line_wait[s] & parked_vec) != '0);
    assign scrub_waiter[s] = bt_wait[s][TRACKERS+RSV_SCRUB];
  end

  logic             park_wait_r;
  logic [AGE_W-1:0] park_wait_age_r;
  logic             scrub_wait_r;
  logic [AGE_W-1:0] scrub_wait_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_wait_r  <= 1'b0;
      scrub_wait_r <= 1'b0;
    end else begin
      park_wait_r  <= oldest_valid[2];
      scrub_wait_r <= oldest_valid[3];
    end
  end

  always_ff @(posedge i_clk) begin
    park_wait_age_r  <= age_r[oldest_idx[2]];
    scrub_wait_age_r <= age_r[oldest_idx[3]];
  end

  assign o_park_wait      = park_wait_r;
  assign o_park_wait_age  = park_wait_age_r;
  assign o_scrub_wait     = scrub_wait_r;
  assign o_scrub_wait_age = scrub_wait_age_r;
  assign o_idle     = idle_r;
  assign o_quiesced = quiesced_r;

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

  err_rec_t                          ret_rec;
  err_rec_t                          done_rec;
  err_rec_t                          ret_head;
  err_rec_t                          done_head;
  logic                              ret_err;
  logic                              done_err;
  logic                              ret_empty;
  logic                              done_empty;
  logic                              ret_pop;
  logic                              done_pop;
  logic                              err_turn_r;
  logic                              ret_full;
  logic                              done_full;
  logic                              err_lost_r;

  // Occupancy is only watched by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(ERR_FIFO+1)-1:0] ret_count;
  logic     [$clog2(ERR_FIFO+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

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
        end else if (bop_host && i_bop.slot == SLOT_W'(s)
                     && (i_bop.kind == BOP_READ || i_bop.kind == BOP_WRITE)) begin
          access_r[s] <= 1'b1;
        end
      end
    end
  end

  assign ret_err  = ret_emit && o_ret_to_host && (ret_resp != RESP_OKAY);
  assign done_err = o_wdone_valid && (o_wdone_resp != RESP_OKAY);

  // A record that meets a full queue is dropped, and the host still sees
  // the error response
  mcc_fifo #(
      .WIDTH($bits(err_rec_t)),
      .DEPTH(ERR_FIFO)
  ) u_ret_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ret_err && (!ret_full || ret_pop)),
      .i_data (ret_rec),
      .o_full (ret_full),
      .i_pop  (ret_pop),
      .o_data (ret_head),
      .o_empty(ret_empty),
      .o_count(ret_count)
  );

  mcc_fifo #(
      .WIDTH($bits(err_rec_t)),
      .DEPTH(ERR_FIFO)
  ) u_done_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (done_err && (!done_full || done_pop)),
      .i_data (done_rec),
      .o_full (done_full),
      .i_pop  (done_pop),
      .o_data (done_head),
      .o_empty(done_empty),
      .o_count(done_count)
  );

  logic err_take_done;
  logic err_held_r;
  logic err_held_done_r;

  // An offered record stays offered until taken, also when the other queue
  // fills in the meantime
  assign err_take_done = err_held_r ? err_held_done_r : (!done_empty && (ret_empty || err_turn_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_held_r      <= 1'b0;
      err_held_done_r <= 1'b0;
    end else begin
      err_held_r      <= o_err_valid && !i_err_ready;
      err_held_done_r <= err_take_done;
    end
  end
  assign o_err_valid   = !ret_empty || !done_empty;
  assign o_err_lost    = err_lost_r;
  assign o_err_rec     = err_take_done ? done_head : ret_head;
  assign ret_pop       = i_err_ready && o_err_valid && !err_take_done;
  assign done_pop      = i_err_ready && o_err_valid && err_take_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_turn_r   <= 1'b0;
      err_lost_r   <= 1'b0;
      o_stat_read  <= 1'b0;
      o_stat_write <= 1'b0;
    end else begin
      if (ret_pop) begin
        err_turn_r <= 1'b1;
      end else if (done_pop) begin
        err_turn_r <= 1'b0;
      end
      err_lost_r   <= (ret_err && ret_full && !ret_pop) || (done_err && done_full && !done_pop);
      o_stat_read  <= alloc && !i_req.write;
      o_stat_write <= alloc && i_req.write;
    end
  end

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

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_pipe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pipe_valid && !i_pipe_ready |=> o_pipe_valid && $stable(
      o_pipe_req
  ));
  a_mrg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mrg_valid && !o_mrg_ready |=> i_mrg_valid && $stable(
      i_mrg_slot
  ));
  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_rec
  ));
  a_mrg_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mrg_take |-> o_mrg_pend_valid);
  a_done_host_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bw_done_valid |-> int'(i_bw_done_slot) < TRACKERS);
  a_rsp_line_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_line |-> int'(i_rsp.tag.index) < TRACKERS && phase[rsp_slot] == PH_READ);
  a_ret_zero_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_valid_r |-> phase[zero_idx_r] == PH_ZERO);
  a_sched_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_valid_r |-> phase[sched_idx_r] == PH_QUEUE && !line_blocked[sched_idx_r]);
  a_sched_swap_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_swap |-> oldest_valid[6] && !needs_room(slot_op[oldest_idx[6]]));
  a_read_first_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(read_first_cnt_r) <= READ_FIRST_MAX);
  a_merge_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge_valid_r |-> phase[merge_idx_r] == PH_MERGE);
  a_grp_leader_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grp_leader_ok);
  a_brel_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bw_brel_valid |-> bt_sent[ENT_W'(i_bw_brel_slot)]);
  a_rsp_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_line |-> bt_issued[ENT_W'(rsp_slot)]);
  a_cmp_passthrough_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmp_valid && cmp_partial |-> !cmp_second);
  c_err_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_lost_r);
  a_err_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(ret_count) + int'(done_count) <= 2 * ERR_FIFO);
  a_write_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      busy & is_write
  ) <= WRITE_CAP);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_vec & ~busy) == '0);
  a_wdone_slot_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wdone_valid |-> is_write[o_wdone_slot] && phase[o_wdone_slot] == PH_DONE);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pr_valid |-> phase[pr_slot] == PH_TAKE);
  a_park_ret_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dec_valid && pr_dec_valid));
  a_rsent_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsent_valid |-> !is_write[i_rsent_slot] && phase[i_rsent_slot] == PH_SEND);

  // A held scrub rewrite keeps its segment busy for the recompaction
  a_scrub_seg_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bt_hold[SCRUB_ENTRY] && scrub_seg_r == i_seg_query |=> o_seg_busy);
`endif

endmodule
