// ============================================================================
// mcc_desc_cache.sv : descriptor cache, MSHRs and placement pipeline
// ============================================================================

module mcc_desc_cache
  import mcc_pkg::*;
  import mcc_dc_pkg::*;
#(
  parameter int DESC_ENTRIES = 2048,
  parameter int TRACKERS     = 128,
  parameter bit PREFETCH_EN  = 1'b1,
  localparam int BG_PORTS    = 2
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic [AGE_W-1:0]           i_now,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                       i_cfg,  // descriptor base and recompaction fields only
  /* verilator lint_on UNUSEDSIGNAL */

  // Init invalidates every entry, once nothing of a request in flight is
  // left (o_init_idle) and the pipeline is closed (i_init_hold); flush
  // writes back every dirty entry
  input  logic                       i_init,
  input  logic                       i_init_busy,
  input  logic                       i_init_hold,
  input  logic                       i_init_quiet,
  output logic                       o_init_idle,
  input  logic                       i_flush,
  input  logic                       i_quiesced,
  output logic                       o_flush_busy,
  output logic                       o_flush_done,
  output logic                       o_hold,

  // Requests from the tracker pool
  input  logic                       i_req_valid,
  output logic                       o_req_ready,
  input  pipe_req_t                  i_req,
  output logic                       o_write_room,  // a write offered next cycle finds room

  // Background requests: 0 space manager, 1 scrubber
  input  logic [BG_PORTS-1:0]        i_bg_valid,
  output logic [BG_PORTS-1:0]        o_bg_ready,
  input  pipe_req_t [BG_PORTS-1:0]   i_bg_req,
  input  desc_t                      i_bg_desc,

  // Poison marks from the burst writer
  input  logic                       i_mark_valid,
  output logic                       o_mark_ready,
  input  logic [SEG_W-1:0]           i_mark_seg,
  input  logic [SBURST_W-1:0]        i_mark_sburst,
  input  logic [GRANULES-1:0]        i_mark_gran,
  input  logic [BURST_ADDR_W-1:0]    i_mark_burst,
  output logic                       o_mark_done,
  output logic [BURST_ADDR_W-1:0]    o_mark_done_burst,
  output logic [GRANULES-1:0]        o_mark_done_gran,

  // Granules of host writes placed in the marked burst and not yet done
  output logic [SEG_W-1:0]           o_mark_busy_seg,
  output logic [SBURST_W-1:0]        o_mark_busy_sburst,
  input  logic [GRANULES-1:0]        i_mark_busy_gran,

  // Results towards the burst check
  output logic                       o_bop_valid,
  output burst_op_t                  o_bop,
  output bop_mask_t                  o_bop_mask,  // one cycle after the take

  // An operation of the scrub slot has passed the compare stage
  output logic                       o_scrub_looked,

  // Recompaction lock grant with the segment's descriptor
  output logic                       o_lock_valid,
  output logic [SEG_W-1:0]           o_lock_seg,
  output desc_t                      o_lock_desc,

  // Oldest host request waiting on the locked segment
  output logic                       o_recomp_demand,
  output logic [AGE_W-1:0]           o_recomp_demand_age,

  // Recompaction candidates
  output logic                       o_rc_valid,
  input  logic                       i_rc_ready,
  output logic [SEG_W-1:0]           o_rc_seg,
  output logic                       o_rc_write,
  output grow_t                      o_rc_grow,
  output logic                       o_rc_drop,
  output logic [SLOT_W-1:0]          o_rc_drop_slot,
  output logic                       o_hole_valid,
  output logic [SEG_W-1:0]           o_hole_seg,

  // Offered free chunks, the pop a cycle after the take, chunk release
  input  logic                       i_stk_valid,
  input  logic [CHUNK_W-1:0]         i_stk_chunk,
  input  logic                       i_stk_next_valid,
  input  logic [CHUNK_W-1:0]         i_stk_next_chunk,
  output logic                       o_stk_pop,
  output logic                       o_free_valid,
  input  logic                       i_free_ready,
  output logic [CHUNK_W-1:0]         o_free_chunk,
  output logic                       o_dealloc_retired,

  // Descriptor fills and write-backs
  output logic                       o_ds_valid,
  input  logic                       i_ds_ready,
  output ds_req_t                    o_ds_req,
  output logic [DS_DATA_W-1:0]       o_ds_wdata,
  input  logic                       i_rsp_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ds_rsp_t                    i_rsp,  // burst and corrected-device fields are for the codec
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [DS_DATA_W-1:0]       i_rsp_data,

  // Prefetcher
  output logic                       o_demand_valid,
  output logic [SEG_W-1:0]           o_demand_seg,
  input  logic                       i_pf_valid,
  output logic                       o_pf_ready,
  input  logic [SEG_W-1:0]           i_pf_seg,
  output logic                       o_pf_late,

  // Errors and statistics
  output logic                       o_err_valid,
  input  logic                       i_err_ready,
  output err_rec_t                   o_err_rec,
  output logic                       o_stat_hit,
  output logic                       o_stat_miss,
  output logic                       o_stat_pf_issued,
  output logic                       o_stat_pf_useful
);

  localparam int SETS        = DESC_ENTRIES / DESC_WAYS;
  localparam int SET_W       = $clog2(SETS);
  localparam int TAG_W       = SEG_W - SET_W;
  localparam int WAY_W       = $clog2(DESC_WAYS);
  localparam int HALF_W      = DESC_W / 2;
  localparam int SLOTS       = TRACKERS + RESERVED_SLOTS;
  localparam int WB_ENTRIES  = 16;
  localparam int WB_IDX_W    = $clog2(WB_ENTRIES);
  localparam int WB_CNT_W    = $clog2(WB_ENTRIES + 1);
  localparam int WB_HIGH     = 8;
  localparam int WBQ_ENTRIES = 16;
  localparam int WBQ_DATA    = 4;
  localparam int WBQ_IDX_W   = $clog2(WBQ_ENTRIES);
  localparam int WBQ_CNT_W   = $clog2(WBQ_ENTRIES + 1);
  localparam int PF_IDX_W    = $clog2(PF_ENTRIES);
  localparam int FILLQ_DEPTH = 4;
  localparam int BOPQ_DEPTH  = 4;
  localparam int FREEQ_DEPTH = 4;
  localparam int RCQ_DEPTH   = 4;
  localparam int Q_CNT_W     = 3;
  localparam int ENTRIES     = SLOTS + 2;
  localparam int ENT_W       = $clog2(ENTRIES);
  localparam int ENT_CNT_W   = $clog2(ENTRIES + 1);
  localparam int ORD_READS   = PF_ENTRIES + 1;

  // Nets between the submodules keep the names of the signals they carried
  // before the unit was split, so probes and binds name them as before

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // entry state rows
  logic [DESC_WAYS-1:0]           b_valid_row;
  logic [DESC_WAYS-1:0]           b_dirty_row;
  logic [DESC_WAYS-1:0]           b_bad_row;
  logic [DESC_WAYS-1:0]           b_pref_row;
  logic [DESC_WAYS-2:0]           b_plru_row;
  logic [DESC_WAYS-1:0]           b_allowed;
  logic [DESC_WAYS-1:0]           fill_valid_row;
  logic [DESC_WAYS-1:0]           fill_dirty_row;
  logic [DESC_WAYS-1:0]           fill_allowed;
  logic [DESC_WAYS-2:0]           fill_plru_row;
  logic [DESC_WAYS-1:0]           hold_allowed;
  logic [DESC_WAYS-1:0]           probe_valid_row;
  logic [SETS-1:0][DESC_WAYS-1:0] dirty_all;
  logic                           clear_bad;
  logic                           state_upd_pend;

  // compare-stage registers
  logic                      b_valid_r;
  pipe_req_t                 b_req_r;
  src_e                      b_src_r;
  logic [ENT_W-1:0]          b_mshr_r;
  desc_t                     b_carry_desc_r;
  logic                      b_fill_r;
  logic [WAY_W-1:0]          b_fill_way_r;
  logic                      b_wb_hit_r;
  logic [WB_IDX_W-1:0]       b_wb_idx_r;
  logic [WAY_W-1:0]          b_flush_way_r;
  logic [SET_W-1:0]          b_set;
  logic [SETS-1:0]           b_set_hot;

  // RAM ports
  logic [DESC_WAYS-1:0][TAG_W-1:0]  tag_rd;
  logic [DESC_WAYS-1:0][HALF_W-1:0] data_lo_rd;
  logic [DESC_WAYS-1:0][HALF_W-1:0] data_hi_rd;

  // fills
  logic [PF_IDX_W-1:0]       fill_pf_id;
  logic                      fill_head_bad;
  desc_t                     fill_head_desc;
  desc_t                     fill_desc;
  logic [ENT_W-1:0]          fill_next_id;
  logic                      fill_empty;
  logic                      fill_demand;
  logic [ENT_W-1:0]          fill_mshr_id;
  logic [SEG_W-1:0]          fill_seg;
  logic [SET_W-1:0]          fill_set;
  logic [WAY_W-1:0]          fill_way;
  logic                      fill_take;
  logic                      fill_write;
  logic                      fill_mshr_go;
  logic                      fill_answer;
  logic                      pf_done;
  logic                      err_push;
  err_rec_t                  err_in;
  logic                      err_full;

  // grants
  logic                      grant_mark;
  logic                      grant_flush;
  logic                      grant_replay;
  logic                      recomp_lock;
  logic                      a_lookup;
  logic [DC_LOOK_SRCS-1:0]   look_sel;
  logic [DC_LOOK_SRCS-1:0][SEG_W-1:0] look_segs;
  logic [SET_W-1:0]          a_set;
  logic                      drain;

  // compare stage
  logic                      hit;
  logic [WAY_W-1:0]          hit_way;
  logic [WAY_W-1:0]          way_sel;
  desc_t                     desc_cur;
  logic [WAY_W-1:0]          victim;
  logic                      entry_bad;
  logic                      host_op;
  logic                      from_flush;
  logic                      from_replay;
  logic                      from_mark;
  logic                      is_done;
  logic                      do_hit;
  logic                      lock_hit;
  logic                      hold_hit;
  logic                      promote;
  logic                      miss;
  logic                      hold_take;
  logic                      hold_dirty;
  logic                      first_pass;

  // update stage
  logic                      good_hit;
  logic                      mark_cmp;
  logic                      mark_upd;
  logic                      upd;
  logic [LINES_PER_SEG-1:0][2:0] upd_code;
  logic [TAIL_W-1:0]         upd_tail;
  logic                      set_dirty;
  logic                      place_rc_write;
  logic [CHUNKS_PER_SEG-1:0] place_free;
  mask_mode_e                place_mask_mode;
  logic [SBURST_W-1:0]       place_mask_sburst;
  logic                      free_push;
  logic                      dealloc_done;
  logic                      bop_push;
  /* verilator lint_off UNUSEDSIGNAL */
  burst_op_t                 bop_in;  // the mark reads the burst fields only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Q_CNT_W-1:0]        bop_count;
  logic                      fwd;
  logic                      fwd_valid_r;
  logic [WB_IDX_W-1:0]       fwd_idx_r;
  desc_t                     fwd_desc_r;

  // MSHRs
  logic                      mshr_look_hit;
  logic [ENT_W-1:0]          mshr_look_id;
  logic                      mshr_look_locked;
  logic                      mshr_look_held;
  logic                      mshr_probe_hit;
  logic [ENT_W-1:0]          mshr_free_id;
  logic [ENT_CNT_W-1:0]      mshr_free_count;
  logic [ENT_CNT_W-1:0]      mshr_active_count;
  logic                      mshr_alloc;
  logic [ENT_W-1:0]          mshr_alloc_id;
  logic                      mshr_alloc_new;
  logic                      mshr_alloc_hold;
  logic                      mshr_alloc_hit;
  logic [WAY_W-1:0]          mshr_alloc_way;
  logic                      mshr_alloc_locked;
  logic                      mshr_append;
  logic [ENT_W-1:0]          mshr_append_id;
  logic                      mshr_lock;
  logic                      mshr_unlock;
  logic                      hold_valid;
  logic [ENT_W-1:0]          hold_id;
  logic [SEG_W-1:0]          hold_seg;
  logic [AGE_W-1:0]          hold_age;
  logic [SET_W-1:0]          hold_set;
  logic                      replay_valid;
  logic [ENT_W-1:0]          replay_id;
  pipe_req_t                 replay_req;
  logic                      replay_block;
  logic                      replay_done;
  logic                      mfill_valid;
  logic [ENT_W-1:0]          mfill_id;
  logic [SEG_W-1:0]          mfill_seg;
  logic [AGE_W-1:0]          mfill_age;
  logic                      mfill_take;
  pipe_req_t                 fill_head_req;
  logic [SEG_W-1:0]          mshr_load_seg;
  logic [WAY_W-1:0]          mshr_load_way;
  logic [WAY_W-1:0]          mshr_info_way;
  logic                      release_valid;
  logic [SET_W-1:0]          release_set;
  logic [WAY_W-1:0]          release_way;

  // write buffer
  logic                      wb_look_hit;
  logic [WB_IDX_W-1:0]       wb_look_idx;
  desc_t                     wb_look_desc;
  logic                      wb_upd_alloc;
  logic [WB_IDX_W-1:0]       wb_upd_idx;
  logic [WB_IDX_W-1:0]       wb_free_idx;
  logic [WB_CNT_W-1:0]       wb_count;
  logic                      wb_drain_valid;
  logic [SET_W-1:0]          wb_drain_set;
  logic [WAY_W-1:0]          wb_drain_way;
  desc_t                     wb_drain_desc;

  // write-back queue
  logic                      wbq_push;
  logic [SEG_W-1:0]          wbq_push_seg;
  desc_t                     wbq_push_desc;
  logic [WBQ_CNT_W-1:0]      wbq_free_count;
  logic                      wbq_empty;
  logic [WBQ_ENTRIES-1:0]    wbq_look_mask;
  logic                      wbq_probe_hit;
  logic                      wbq_req_valid;
  logic [WBQ_IDX_W-1:0]      wbq_req_id;
  logic [SEG_W-1:0]          wbq_req_seg;
  logic [AGE_W-1:0]          wbq_req_age;
  desc_t                     wbq_req_desc;
  logic                      wbq_take;
  logic                      wbq_bresp;
  logic [WBQ_ENTRIES-1:0]    wbq_retire;

  // prefetch entries
  logic [SEG_W-1:0]          probe_check_seg;
  logic [SET_W-1:0]          probe_check_set;
  logic                      probe_busy;
  logic                      pf_look_hit;
  logic [PF_IDX_W-1:0]       pf_look_id;
  logic                      pf_req_valid;
  logic [PF_IDX_W-1:0]       pf_req_id;
  logic [SEG_W-1:0]          pf_req_seg;
  logic                      pf_req_promoted;
  logic [AGE_W-1:0]          pf_req_age;
  logic                      pf_take;
  logic [SEG_W-1:0]          pf_load_seg;
  logic                      pf_info_promoted;
  logic                      pf_info_stale;
  logic [ENT_W-1:0]          pf_info_mshr;

  // output queues
  logic                      c_valid;
  logic [Q_CNT_W-1:0]        free_count;
  logic [Q_CNT_W-1:0]        rc_count;
  logic                      rc_space;

  // poison marks
  logic                      mark_look_valid;
  logic [SEG_W-1:0]          mark_look_seg;
  logic [AGE_W-1:0]          mark_look_age;
  desc_t                     mark_cmp_desc;
  logic                      mark_fill_apply;
  desc_t                     mark_fill_desc;
  logic                      mark_pf_drop;
  logic                      mark_block;
  logic [SEG_W-1:0]          mark_block_seg;
  logic                      mark_rd_valid;
  logic [SEG_W-1:0]          mark_rd_seg;
  logic [AGE_W-1:0]          mark_rd_age;
  logic                      mark_rd_take;
  logic                      mark_rd_data;
  logic                      mark_rd_busy;
  logic                      mark_push_valid;
  logic [SEG_W-1:0]          mark_push_seg;
  logic [AGE_W-1:0]          mark_push_age;
  desc_t                     mark_push_desc;
  logic                      mark_push_take;
  logic                      mark_idle;

  // Descriptor reads ordered against write-backs: the prefetch entries and
  // the mark's own read, in that order
  logic [PF_ENTRIES-1:0][SEG_W-1:0] pf_order_seg;
  logic [PF_ENTRIES-1:0]     pf_order_issued;
  logic                      pf_order_stale;
  logic                      pf_idle;
  logic [ORD_READS-1:0][SEG_W-1:0] ord_rd_seg;
  logic [ORD_READS-1:0]      ord_rd_busy;
  logic [ORD_READS-1:0]      ord_rd_hold;

  // flush
  logic                      flush_active;
  logic                      dirty_found;
  logic [SET_W-1:0]          flush_set_r;
  logic [WAY_W-1:0]          flush_way_r;
  logic                      flush_block;
  logic                      flush_grant;

  // ==========================================================================
  // Fill queue and arbitration stage: fill, mark, flush, replay, held miss,
  // background, tracker pool, drain
  // ==========================================================================

  mcc_dc_arb #(
    .SET_W       (SET_W),
    .ENTRIES     (ENTRIES),
    .WB_ENTRIES  (WB_ENTRIES),
    .WB_HIGH     (WB_HIGH),
    .FILLQ_DEPTH (FILLQ_DEPTH),
    .FREEQ_DEPTH (FREEQ_DEPTH),
    .WBQ_ENTRIES (WBQ_ENTRIES),
    .Q_CNT_W     (Q_CNT_W)
  ) u_arb (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_clear             (i_init),
    .i_now               (i_now),
    .i_rsp_valid         (i_rsp_valid),
    .i_rsp               (i_rsp),
    .i_rsp_data          (i_rsp_data),
    .o_fill_next_id      (fill_next_id),
    .i_pf_load_seg       (pf_load_seg),
    .i_mshr_load_seg     (mshr_load_seg),
    .i_mshr_load_way     (mshr_load_way),
    .i_pf_info_promoted  (pf_info_promoted),
    .i_pf_info_stale     (pf_info_stale),
    .i_pf_info_mshr      (pf_info_mshr),
    .i_mshr_info_way     (mshr_info_way),
    .i_fill_head_req     (fill_head_req),
    .i_fill_valid_row    (fill_valid_row),
    .i_fill_dirty_row    (fill_dirty_row),
    .i_fill_allowed      (fill_allowed),
    .i_fill_plru_row     (fill_plru_row),
    .i_mark_fill_apply   (mark_fill_apply),
    .i_mark_fill_desc    (mark_fill_desc),
    .o_fill_pf_id        (fill_pf_id),
    .o_fill_head_bad     (fill_head_bad),
    .o_fill_head_desc    (fill_head_desc),
    .o_fill_desc         (fill_desc),
    .o_fill_empty        (fill_empty),
    .o_fill_demand       (fill_demand),
    .o_fill_mshr_id      (fill_mshr_id),
    .o_fill_seg          (fill_seg),
    .o_fill_set          (fill_set),
    .o_fill_way          (fill_way),
    .o_fill_take         (fill_take),
    .o_fill_write        (fill_write),
    .o_fill_mshr_go      (fill_mshr_go),
    .o_fill_answer       (fill_answer),
    .o_mark_rd_data      (mark_rd_data),
    .o_pf_done           (pf_done),
    .i_desc_base         (i_cfg.desc_base),
    .i_err_full          (err_full),
    .o_err_push          (err_push),
    .o_err_rec           (err_in),
    .i_req_valid         (i_req_valid),
    .o_req_ready         (o_req_ready),
    .i_req               (i_req),
    .o_write_room        (o_write_room),
    .i_bg_valid          (i_bg_valid),
    .o_bg_ready          (o_bg_ready),
    .i_bg_req            (i_bg_req),
    .i_bg_desc           (i_bg_desc),
    .i_mark_look_valid   (mark_look_valid),
    .i_mark_look_seg     (mark_look_seg),
    .i_mark_look_age     (mark_look_age),
    .i_mark_push_valid   (mark_push_valid),
    .i_mark_block        (mark_block),
    .i_mark_block_seg    (mark_block_seg),
    .i_flush_grant       (flush_grant),
    .i_flush_set         (flush_set_r),
    .i_flush_way         (flush_way_r),
    .i_flush_block       (flush_block || i_init_hold),
    .i_flush_active      (flush_active),
    .i_replay_valid      (replay_valid),
    .i_replay_id         (replay_id),
    .i_replay_req        (replay_req),
    .i_hold_valid        (hold_valid),
    .i_hold_id           (hold_id),
    .i_hold_seg          (hold_seg),
    .i_hold_age          (hold_age),
    .i_hold_dirty        (hold_dirty),
    .i_hold_allowed      (hold_allowed),
    .i_mshr_free_count   (mshr_free_count),
    .i_mshr_active_count (mshr_active_count),
    .i_wbq_free_count    (wbq_free_count),
    .i_free_count        (free_count),
    .i_wb_count          (wb_count),
    .i_wb_look_hit       (wb_look_hit),
    .i_wb_look_idx       (wb_look_idx),
    .i_wb_drain_valid    (wb_drain_valid),
    .o_grant_mark        (grant_mark),
    .o_grant_flush       (grant_flush),
    .o_grant_replay      (grant_replay),
    .o_recomp_lock       (recomp_lock),
    .o_lookup            (a_lookup),
    .o_look_sel          (look_sel),
    .o_look_segs         (look_segs),
    .o_lookup_set        (a_set),
    .o_drain             (drain),
    .o_b_valid           (b_valid_r),
    .o_b_req             (b_req_r),
    .o_b_src             (b_src_r),
    .o_b_mshr            (b_mshr_r),
    .o_b_carry_desc      (b_carry_desc_r),
    .o_b_fill            (b_fill_r),
    .o_b_fill_way        (b_fill_way_r),
    .o_b_wb_hit          (b_wb_hit_r),
    .o_b_wb_idx          (b_wb_idx_r),
    .o_b_flush_way       (b_flush_way_r),
    .o_b_set             (b_set),
    .o_b_set_hot         (b_set_hot)
  );

  // ==========================================================================
  // Tag and data RAMs
  // ==========================================================================

  for (genvar w = 0; w < DESC_WAYS; w++) begin : g_way
    logic             tag_write;
    logic             data_write;
    logic [SET_W-1:0] addr;
    logic [DESC_W-1:0] wdata;

    assign tag_write  = fill_write && (fill_way == WAY_W'(w));
    assign data_write = tag_write || (drain && wb_drain_way == WAY_W'(w));
    // The port goes to a fill that leaves the queue, written or dropped, so
    // the address, data and enables do not wait for the prefetch victim
    assign addr       = a_lookup ? a_set : (fill_take ? fill_set : wb_drain_set);
    assign wdata      = fill_take ? DESC_W'(fill_desc) : DESC_W'(wb_drain_desc);

    // Tags map to macros in the layout build as they do at full size, so the
    // lookup reads a macro and not a multiplexer over 64 sets of flops
    mcc_ram_1rw #(
      .DEPTH       (SETS),
      .WIDTH       (TAG_W),
      .FORCE_MACRO (1'b1)
    ) u_tag (
      .i_clk   (i_clk),
      .i_en    (a_lookup || fill_take),
      .i_we    (tag_write),
      .i_addr  (addr),
      .i_wdata (fill_seg[SEG_W-1:SET_W]),
      .o_rdata (tag_rd[w])
    );

    mcc_ram_1rw #(
      .DEPTH (SETS),
      .WIDTH (HALF_W)
    ) u_data_lo (
      .i_clk   (i_clk),
      .i_en    (a_lookup || fill_take || drain),
      .i_we    (data_write),
      .i_addr  (addr),
      .i_wdata (wdata[HALF_W-1:0]),
      .o_rdata (data_lo_rd[w])
    );

    mcc_ram_1rw #(
      .DEPTH (SETS),
      .WIDTH (HALF_W)
    ) u_data_hi (
      .i_clk   (i_clk),
      .i_en    (a_lookup || fill_take || drain),
      .i_we    (data_write),
      .i_addr  (addr),
      .i_wdata (wdata[DESC_W-1:HALF_W]),
      .o_rdata (data_hi_rd[w])
    );
  end

  // ==========================================================================
  // Compare stage: way select, lookup outcome, held misses, write-back
  // ==========================================================================

  mcc_dc_cmp #(
    .SET_W       (SET_W),
    .ENTRIES     (ENTRIES),
    .WBQ_ENTRIES (WBQ_ENTRIES)
  ) u_cmp (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_clear             (i_init),
    .i_b_valid           (b_valid_r),
    .i_b_req             (b_req_r),
    .i_b_src             (b_src_r),
    .i_b_mshr            (b_mshr_r),
    .i_b_fill            (b_fill_r),
    .i_b_fill_way        (b_fill_way_r),
    .i_b_carry_desc      (b_carry_desc_r),
    .i_b_wb_hit          (b_wb_hit_r),
    .i_b_flush_way       (b_flush_way_r),
    .i_b_set             (b_set),
    .i_tag_rd            (tag_rd),
    .i_data_lo           (data_lo_rd),
    .i_data_hi           (data_hi_rd),
    .i_valid_row         (b_valid_row),
    .i_dirty_row         (b_dirty_row),
    .i_bad_row           (b_bad_row),
    .i_allowed           (b_allowed),
    .i_plru_row          (b_plru_row),
    .i_fwd               (fwd),
    .i_fwd_desc          (fwd_desc_r),
    .i_wb_desc           (wb_look_desc),
    .i_mshr_look_hit     (mshr_look_hit),
    .i_mshr_look_id      (mshr_look_id),
    .i_mshr_look_locked  (mshr_look_locked),
    .i_mshr_free_id      (mshr_free_id),
    .i_mshr_free_count   (mshr_free_count),
    .i_mshr_active_count (mshr_active_count),
    .i_hold_valid        (hold_valid),
    .i_hold_id           (hold_id),
    .i_hold_set          (hold_set),
    .i_wbq_free_count    (wbq_free_count),
    .i_mark_block        (mark_block),
    .i_mark_block_seg    (mark_block_seg),
    .i_pf_look_hit       (pf_look_hit),
    .o_hit               (hit),
    .o_hit_way           (hit_way),
    .o_way_sel           (way_sel),
    .o_desc              (desc_cur),
    .o_victim            (victim),
    .o_entry_bad         (entry_bad),
    .o_host_op           (host_op),
    .o_from_flush        (from_flush),
    .o_from_replay       (from_replay),
    .o_from_mark         (from_mark),
    .o_is_done           (is_done),
    .o_do_hit            (do_hit),
    .o_lock_hit          (lock_hit),
    .o_hold_hit          (hold_hit),
    .o_promote           (promote),
    .o_miss              (miss),
    .o_hold_take         (hold_take),
    .o_hold_dirty        (hold_dirty),
    .o_wbq_push          (wbq_push),
    .o_wbq_push_seg      (wbq_push_seg),
    .o_wbq_push_desc     (wbq_push_desc),
    .o_mshr_alloc        (mshr_alloc),
    .o_mshr_alloc_id     (mshr_alloc_id),
    .o_mshr_alloc_new    (mshr_alloc_new),
    .o_mshr_alloc_hold   (mshr_alloc_hold),
    .o_mshr_alloc_hit    (mshr_alloc_hit),
    .o_mshr_alloc_way    (mshr_alloc_way),
    .o_mshr_alloc_locked (mshr_alloc_locked),
    .o_mshr_append       (mshr_append),
    .o_mshr_append_id    (mshr_append_id),
    .o_mshr_lock         (mshr_lock),
    .o_mshr_unlock       (mshr_unlock),
    .o_replay_done       (replay_done),
    .o_replay_block      (replay_block)
  );

  // ==========================================================================
  // Update stage: placement, burst operation, forwarded copy
  // ==========================================================================

  mcc_dc_update #(
    .WB_ENTRIES (WB_ENTRIES),
    .Q_CNT_W    (Q_CNT_W)
  ) u_update (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_clear          (i_init),
    .i_valid          (b_valid_r),
    .i_req            (b_req_r),
    .i_carry_desc     (b_carry_desc_r),
    .i_wb_hit         (b_wb_hit_r),
    .i_wb_idx         (b_wb_idx_r),
    .i_desc           (desc_cur),
    .i_hit            (hit),
    .i_do_hit         (do_hit),
    .i_entry_bad      (entry_bad),
    .i_is_done        (is_done),
    .i_from_mark      (from_mark),
    .i_mark_desc      (mark_cmp_desc),
    .i_stk_valid      (i_stk_valid),
    .i_stk_chunk      (i_stk_chunk),
    .i_stk_next_valid (i_stk_next_valid),
    .i_stk_next_chunk (i_stk_next_chunk),
    .o_stk_pop        (o_stk_pop),
    .o_good_hit       (good_hit),
    .o_mark_cmp       (mark_cmp),
    .o_mark_upd       (mark_upd),
    .o_upd            (upd),
    .o_upd_code       (upd_code),
    .o_upd_tail       (upd_tail),
    .o_set_dirty      (set_dirty),
    .o_clear_bad      (clear_bad),
    .o_rc_write       (place_rc_write),
    .o_free_mask      (place_free),
    .o_free_push      (free_push),
    .o_dealloc_done   (dealloc_done),
    .o_mask_mode      (place_mask_mode),
    .o_mask_sburst    (place_mask_sburst),
    .o_bop_push       (bop_push),
    .o_bop_in         (bop_in),
    .o_bop_valid      (o_bop_valid),
    .o_bop            (o_bop),
    .o_bop_count      (bop_count),
    .o_fwd            (fwd),
    .o_fwd_valid      (fwd_valid_r),
    .o_fwd_idx        (fwd_idx_r),
    .o_fwd_desc       (fwd_desc_r),
    .i_wb_free_idx    (wb_free_idx),
    .i_wb_count       (wb_count),
    .o_wb_upd_alloc   (wb_upd_alloc),
    .o_wb_upd_idx     (wb_upd_idx)
  );

  // Scrub fix looked up, a cycle later from a register, in the cycle its
  // burst operation leaves the update stage
  logic scrub_looked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_looked_r <= 1'b0;
    end else begin
      scrub_looked_r <= do_hit && (b_req_r.slot == SLOT_W'(TRACKERS + RSV_SCRUB));
    end
  end

  assign o_scrub_looked = scrub_looked_r;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // The entry state writes the in-write-buffer and dirty bits of an update a
  // cycle later from registers, and bypasses them to its row reads
  mcc_dc_state #(
    .SETS (SETS)
  ) u_state (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_init),
    .i_release      (release_valid),
    .i_release_set  (release_set),
    .i_release_way  (release_way),
    .i_drain        (drain),
    .i_drain_set    (wb_drain_set),
    .i_drain_way    (wb_drain_way),
    .i_fill         (fill_write),
    .i_fill_set     (fill_set),
    .i_fill_way     (fill_way),
    .i_fill_dirty   (mark_fill_apply && !fill_head_bad),
    .i_fill_bad     (fill_demand && fill_head_bad),
    .i_fill_pref    (!fill_demand),
    .i_set          (b_set),
    .i_set_hot      (b_set_hot),
    .i_hit_way      (hit_way),
    .i_victim       (victim),
    .i_flush_way    (way_sel),
    .i_mark_upd     (mark_upd),
    .i_hold_hit     (hold_hit),
    .i_take         (miss || promote),
    .i_hit          (do_hit),
    .i_touch        (host_op),
    .i_upd          (upd),
    .i_set_dirty    (set_dirty),
    .i_clear_bad    (clear_bad),
    .i_lock         (lock_hit),
    .i_unlock       (is_done),
    .i_clean        (wbq_push && from_flush),
    .o_valid        (b_valid_row),
    .o_dirty        (b_dirty_row),
    .o_allowed      (b_allowed),
    .o_bad          (b_bad_row),
    .o_pref         (b_pref_row),
    .o_plru         (b_plru_row),
    .o_fill_valid   (fill_valid_row),
    .o_fill_dirty   (fill_dirty_row),
    .o_fill_allowed (fill_allowed),
    .o_fill_plru    (fill_plru_row),
    .i_hold_set     (hold_set),
    .o_hold_allowed (hold_allowed),
    .i_probe_set    (probe_check_set),
    .o_probe_valid  (probe_valid_row),
    .o_dirty_all    (dirty_all),
    .o_upd_pend     (state_upd_pend)
  );

  // ==========================================================================
  // MSHRs, write buffer and write-back queue
  // ==========================================================================

  mcc_dc_mshr #(
    .SLOTS        (SLOTS),
    .ENTRIES      (ENTRIES),
    .WBQ          (WBQ_ENTRIES),
    .SET_W        (SET_W),
    .DEALLOC_SLOT (TRACKERS + RSV_DEALLOC)
  ) u_mshr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_clear           (i_init),
    .i_now             (i_now),
    .i_look_seg        (b_req_r.seg),
    .o_look_hit        (mshr_look_hit),
    .o_look_id         (mshr_look_id),
    .o_look_locked     (mshr_look_locked),
    .o_look_held       (mshr_look_held),
    .i_probe_seg       (probe_check_seg),
    .o_probe_hit       (mshr_probe_hit),
    .o_free_id         (mshr_free_id),
    .o_free_count      (mshr_free_count),
    .o_active_count    (mshr_active_count),
    .i_alloc           (mshr_alloc),
    .i_alloc_id        (mshr_alloc_id),
    .i_alloc_new       (mshr_alloc_new),
    .i_alloc_hold      (mshr_alloc_hold),
    .i_alloc_hit       (mshr_alloc_hit),
    .i_alloc_seg       (b_req_r.seg),
    .i_alloc_way       (mshr_alloc_way),
    .i_alloc_wait      (wbq_look_mask),
    .i_alloc_pf        (promote),
    .i_alloc_locked    (mshr_alloc_locked),
    .i_alloc_age       (b_req_r.age),
    .o_hold_valid      (hold_valid),
    .o_hold_id         (hold_id),
    .o_hold_seg        (hold_seg),
    .o_hold_age        (hold_age),
    .i_hold_take       (hold_take),
    .i_append          (mshr_append),
    .i_append_id       (mshr_append_id),
    .i_append_req      (b_req_r),
    .o_replay_valid    (replay_valid),
    .o_replay_id       (replay_id),
    .o_replay_req      (replay_req),
    .i_replay_take     (grant_replay),
    .i_replay_block    (replay_block),
    .i_replay_block_id (b_mshr_r),
    .i_replay_done     (replay_done),
    .i_replay_done_id  (b_mshr_r),
    .i_lock            (mshr_lock),
    .i_lock_id         (b_mshr_r),
    .i_unlock          (mshr_unlock),
    .i_unlock_id       (mshr_look_id),
    .o_req_valid       (mfill_valid),
    .o_req_id          (mfill_id),
    .o_req_seg         (mfill_seg),
    .o_req_age         (mfill_age),
    .i_req_take        (mfill_take),
    .i_wbq_retire      (wbq_retire),
    .i_fill            (fill_mshr_go),
    .i_fill_id         (fill_mshr_id),
    .o_fill_head_req   (fill_head_req),
    .i_fill_take       (fill_answer),
    .i_info_id         (fill_mshr_id),
    .o_info_way        (mshr_info_way),
    .i_load_id         (fill_next_id),
    .o_load_seg        (mshr_load_seg),
    .o_load_way        (mshr_load_way),
    .o_release         (release_valid),
    .o_release_set     (release_set),
    .o_release_way     (release_way)
  );

  mcc_dc_wbuf #(
    .ENTRIES (WB_ENTRIES),
    .SET_W   (SET_W)
  ) u_wbuf (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (i_init),
    .i_look_en     (a_lookup),
    .i_look_sel    (look_sel),
    .i_look_segs   (look_segs),
    .o_look_hit    (wb_look_hit),
    .o_look_idx    (wb_look_idx),
    .o_look_desc   (wb_look_desc),
    .i_upd_valid   (upd),
    .i_upd_alloc   (wb_upd_alloc),
    .i_upd_idx     (wb_upd_idx),
    .i_upd_seg     (b_req_r.seg),
    .i_upd_way     (hit_way),
    .o_free_idx    (wb_free_idx),
    .o_count       (wb_count),
    .i_wr_valid    (fwd_valid_r),
    .i_wr_idx      (fwd_idx_r),
    .i_wr_desc     (fwd_desc_r),
    .o_drain_valid (wb_drain_valid),
    .o_drain_set   (wb_drain_set),
    .o_drain_way   (wb_drain_way),
    .o_drain_desc  (wb_drain_desc),
    .i_drain       (drain)
  );

  assign hold_set       = hold_seg[SET_W-1:0];
  assign mark_push_take = mark_push_valid && !wbq_push && (wbq_free_count != '0);
  assign wbq_bresp      = i_rsp_valid && i_rsp.write && (i_rsp.tag.kind == TAG_DESC);

  mcc_dc_wbq #(
    .ENTRIES (WBQ_ENTRIES),
    .DATA    (WBQ_DATA),
    .READS   (ORD_READS)
  ) u_wbq (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_init),
    .i_now        (i_now),
    .i_push       (wbq_push || mark_push_take),
    .i_push_seg   (wbq_push ? wbq_push_seg : mark_push_seg),
    .i_push_age   (wbq_push ? b_req_r.age : mark_push_age),
    .i_push_desc  (wbq_push ? wbq_push_desc : mark_push_desc),
    .o_free_count (wbq_free_count),
    .o_empty      (wbq_empty),
    .i_look_seg   (b_req_r.seg),
    .o_look_mask  (wbq_look_mask),
    .i_probe_seg  (probe_check_seg),
    .o_probe_hit  (wbq_probe_hit),
    .o_req_valid  (wbq_req_valid),
    .o_req_id     (wbq_req_id),
    .o_req_seg    (wbq_req_seg),
    .o_req_age    (wbq_req_age),
    .o_req_desc   (wbq_req_desc),
    .i_req_take   (wbq_take),
    .i_bresp      (wbq_bresp),
    .i_bresp_id   (WBQ_IDX_W'(i_rsp.tag.index)),
    .o_retire     (wbq_retire),
    .i_rd_seg     (ord_rd_seg),
    .i_rd_busy    (ord_rd_busy),
    .i_fresh_wait (pf_order_stale),
    .o_rd_hold    (ord_rd_hold)
  );

  // ==========================================================================
  // Prefetch probes
  // ==========================================================================

  assign probe_check_set = probe_check_seg[SET_W-1:0];
  assign probe_busy      = mshr_probe_hit || wbq_probe_hit
                         || (b_valid_r && b_req_r.seg == probe_check_seg)
                         || (mark_block && mark_block_seg == probe_check_seg)
                         || flush_active;

  if (PREFETCH_EN) begin : g_probe
    mcc_dc_probe #(
      .SETS    (SETS),
      .ID_W    (ENT_W),
      .ENTRIES (PF_ENTRIES)
    ) u_probe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_init),
      .i_now           (i_now),
      .i_pf_valid      (i_pf_valid),
      .o_pf_ready      (o_pf_ready),
      .i_pf_seg        (i_pf_seg),
      .i_block         (!fill_empty || flush_active || i_init_busy),
      .i_tag_we        (fill_write),
      .i_tag_set       (fill_set),
      .i_tag_way       (fill_way),
      .i_tag           (fill_seg[SEG_W-1:SET_W]),
      .o_check_seg     (probe_check_seg),
      .i_check_ways    (probe_valid_row),
      .i_check_busy    (probe_busy),
      .i_look_seg      (b_req_r.seg),
      .o_look_hit      (pf_look_hit),
      .o_look_id       (pf_look_id),
      .i_promote       (promote),
      .i_promote_id    (pf_look_id),
      .i_promote_mshr  (mshr_alloc_id),
      .i_promote_age   (b_req_r.age),
      .o_req_valid     (pf_req_valid),
      .o_req_id        (pf_req_id),
      .o_req_seg       (pf_req_seg),
      .o_req_promoted  (pf_req_promoted),
      .o_req_age       (pf_req_age),
      .i_req_take      (pf_take),
      .i_info_id       (fill_pf_id),
      .i_load_id       (PF_IDX_W'(fill_next_id)),
      .o_load_seg      (pf_load_seg),
      .o_info_promoted (pf_info_promoted),
      .o_info_stale    (pf_info_stale),
      .o_info_mshr     (pf_info_mshr),
      .i_drop          (mark_pf_drop && pf_look_hit),
      .i_drop_id       (pf_look_id),
      .i_done          (pf_done),
      .i_done_id       (fill_pf_id),
      .o_order_seg     (pf_order_seg),
      .o_order_issued  (pf_order_issued),
      .o_order_stale   (pf_order_stale),
      .i_order_hold    (ord_rd_hold[PF_ENTRIES-1:0]),
      .o_idle          (pf_idle)
    );
  end else begin : g_no_probe
    // The prefetcher is left out of this build, so the probe inputs are idle
    /* verilator lint_off UNUSEDSIGNAL */
    logic probe_unused;
    assign probe_unused = i_pf_valid ^ (^i_pf_seg) ^ (^probe_check_set) ^ probe_busy
                        ^ (^pf_look_id) ^ promote ^ pf_done ^ mark_pf_drop ^ (^probe_valid_row)
                        ^ (^ord_rd_hold[PF_ENTRIES-1:0]) ^ (^fill_pf_id) ^ fill_empty;
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_pf_ready        = 1'b0;
    assign probe_check_seg   = '0;
    assign pf_look_hit       = 1'b0;
    assign pf_look_id        = '0;
    assign pf_req_valid      = 1'b0;
    assign pf_req_id         = '0;
    assign pf_req_seg        = '0;
    assign pf_req_promoted   = 1'b0;
    assign pf_req_age        = '0;
    assign pf_load_seg       = '0;
    assign pf_info_promoted  = 1'b0;
    assign pf_info_stale     = 1'b0;
    assign pf_info_mshr      = '0;
    assign pf_order_seg      = '0;
    assign pf_order_issued   = '0;
    assign pf_order_stale    = 1'b0;
    assign pf_idle           = 1'b1;
  end

  // ==========================================================================
  // Downstream requests: demand fills, write-backs, prefetch fills
  // ==========================================================================

  assign ord_rd_seg  = {mark_rd_seg, pf_order_seg};
  assign ord_rd_busy = {mark_rd_busy, pf_order_issued};

  mcc_dc_dsreq #(
    .ENTRIES     (ENTRIES),
    .WBQ_ENTRIES (WBQ_ENTRIES)
  ) u_dsreq (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_clear         (i_init),
    .i_now           (i_now),
    .i_desc_base     (i_cfg.desc_base),
    .i_mfill_valid   (mfill_valid),
    .i_mfill_id      (mfill_id),
    .i_mfill_seg     (mfill_seg),
    .i_mfill_age     (mfill_age),
    .o_mfill_take    (mfill_take),
    .i_mark_rd_valid (mark_rd_valid),
    .i_mark_rd_hold  (ord_rd_hold[PF_ENTRIES]),
    .i_mark_rd_seg   (mark_rd_seg),
    .i_mark_rd_age   (mark_rd_age),
    .o_mark_rd_take  (mark_rd_take),
    .i_wbq_valid     (wbq_req_valid),
    .i_wbq_id        (wbq_req_id),
    .i_wbq_seg       (wbq_req_seg),
    .i_wbq_age       (wbq_req_age),
    .i_wbq_desc      (wbq_req_desc),
    .o_wbq_take      (wbq_take),
    .i_pf_valid      (pf_req_valid),
    .i_pf_id         (pf_req_id),
    .i_pf_seg        (pf_req_seg),
    .i_pf_promoted   (pf_req_promoted),
    .i_pf_age        (pf_req_age),
    .o_pf_take       (pf_take),
    .o_ds_valid      (o_ds_valid),
    .i_ds_ready      (i_ds_ready),
    .o_ds_req        (o_ds_req),
    .o_ds_wdata      (o_ds_wdata),
    .i_rsp_valid     (i_rsp_valid),
    .i_rsp           (i_rsp)
  );

  // ==========================================================================
  // Recompaction candidates, chunk release and error records
  // ==========================================================================

  // The recompaction engine pops a candidate only after its lock and install
  // have passed this pipeline, so nothing here may wait for the candidate
  // queue. A write candidate that finds the queue full is reported on
  // o_rc_drop instead, and the tracker pool keeps it with the parked slot
  // until the space manager has room for it.
  assign rc_space = (32'(rc_count) + 32'(c_valid) < RCQ_DEPTH);

  logic                      rc_drop_r;
  logic [SLOT_W-1:0]         rc_drop_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      rc_drop_r <= 1'b0;
    end else begin
      rc_drop_r <= good_hit && place_rc_write && !rc_space;
    end
  end

  always_ff @(posedge i_clk) begin
    rc_drop_slot_r <= b_req_r.slot;
  end

  assign o_rc_drop      = rc_drop_r;
  assign o_rc_drop_slot = rc_drop_slot_r;

  mcc_dc_outq #(
    .BOPQ_DEPTH (BOPQ_DEPTH)
  ) u_outq (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_clear            (i_init),
    .i_recomp_threshold (i_cfg.recomp_threshold),
    .i_mask_load        (b_valid_r),
    .i_mask_push        (bop_push),
    .i_mask_mode        (entry_bad ? MASK_NONE : place_mask_mode),
    .i_mask_sburst      (place_mask_sburst),
    .i_mask_line        (b_req_r.line),
    .i_mask_code        (desc_cur.code),
    .i_mask_offset      (desc_cur.offset),
    .i_mask_poison      (desc_cur.poison),
    .i_bop_pop          (o_bop_valid),
    .o_bop_mask         (o_bop_mask),
    .i_upd              (upd && !is_done),
    .i_rc_write         (good_hit && place_rc_write && rc_space),
    .i_seg              (b_req_r.seg),
    .i_code             (upd_code),
    .i_tail             (upd_tail),
    .o_stage_valid      (c_valid),
    .o_rc_count         (rc_count),
    .o_hole_valid       (o_hole_valid),
    .o_hole_seg         (o_hole_seg),
    .o_rc_valid         (o_rc_valid),
    .i_rc_ready         (i_rc_ready),
    .o_rc_seg           (o_rc_seg),
    .o_rc_write         (o_rc_write),
    .i_rc_grow          ('{valid: 1'b1, line: b_req_r.line, size: b_req_r.size}),
    .o_rc_grow          (o_rc_grow),
    .i_free_push        (free_push),
    .i_free_retire      (dealloc_done),
    .i_free_mask        (good_hit ? place_free : '0),
    .i_free_chunk       (desc_cur.chunk),
    .o_free_count       (free_count),
    .o_free_valid       (o_free_valid),
    .i_free_ready       (i_free_ready),
    .o_free_chunk       (o_free_chunk),
    .o_dealloc_retired  (o_dealloc_retired),
    .i_err_push         (err_push),
    .i_err_rec          (err_in),
    .o_err_full         (err_full),
    .o_err_valid        (o_err_valid),
    .i_err_ready        (i_err_ready),
    .o_err_rec          (o_err_rec)
  );

  // ==========================================================================
  // Lock grant, demand segments and statistics
  // ==========================================================================

  assign first_pass = b_valid_r && host_op && (b_src_r == SRC_REQ);

  mcc_dc_lock #(
    .ENTRIES (ENTRIES),
    .Q_CNT_W (Q_CNT_W)
  ) u_lock (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_clear             (i_init),
    .i_now               (i_now),
    .i_first_pass        (first_pass),
    .i_req               (b_req_r),
    .i_desc              (desc_cur),
    .i_host_op           (host_op),
    .i_do_hit            (do_hit),
    .i_pref              (b_pref_row[hit_way]),
    .i_promote           (promote),
    .i_lock_hit          (lock_hit),
    .i_pf_take           (pf_take),
    .i_bop_count         (bop_count),
    .i_bop_valid         (o_bop_valid),
    .i_append            (mshr_append),
    .i_append_id         (mshr_append_id),
    .i_alloc             (mshr_alloc),
    .i_alloc_locked      (mshr_alloc_locked),
    .i_alloc_id          (mshr_alloc_id),
    .i_lock              (mshr_lock),
    .i_unlock            (mshr_unlock),
    .o_lock_valid        (o_lock_valid),
    .o_lock_seg          (o_lock_seg),
    .o_lock_desc         (o_lock_desc),
    .o_recomp_demand     (o_recomp_demand),
    .o_recomp_demand_age (o_recomp_demand_age),
    .o_demand_valid      (o_demand_valid),
    .o_demand_seg        (o_demand_seg),
    .o_stat_hit          (o_stat_hit),
    .o_stat_miss         (o_stat_miss),
    .o_stat_pf_issued    (o_stat_pf_issued),
    .o_stat_pf_useful    (o_stat_pf_useful),
    .o_pf_late           (o_pf_late)
  );

  // ==========================================================================
  // Poison marks
  // ==========================================================================

  mcc_dc_mark #(
    .WBQ  (WBQ_ENTRIES),
    .BOPQ (BOPQ_DEPTH)
  ) u_mark (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_init),
    .i_now          (i_now),
    .i_mark_valid   (i_mark_valid),
    .o_mark_ready   (o_mark_ready),
    .i_mark_seg     (i_mark_seg),
    .i_mark_sburst  (i_mark_sburst),
    .i_mark_gran    (i_mark_gran),
    .i_mark_burst   (i_mark_burst),
    .o_mark_done    (o_mark_done),
    .o_done_burst   (o_mark_done_burst),
    .o_done_gran    (o_mark_done_gran),
    .o_busy_seg     (o_mark_busy_seg),
    .o_busy_sburst  (o_mark_busy_sburst),
    .i_busy_gran    (i_mark_busy_gran),
    .i_bop_push     (bop_push),
    .i_bop_write    (bop_in.kind == BOP_WRITE),
    .i_bop_seg      (bop_in.seg),
    .i_bop_sburst   (bop_in.sburst),
    .i_bop_gran     (bop_in.gran),
    .i_bop_size     (bop_in.size),
    .i_bop_pop      (o_bop_valid),
    .o_look_valid   (mark_look_valid),
    .o_look_seg     (mark_look_seg),
    .o_look_age     (mark_look_age),
    .i_look_grant   (grant_mark),
    .i_cmp_valid    (mark_cmp),
    .i_cmp_hit      (hit),
    .i_cmp_fill_due (mshr_look_hit && !mshr_look_held),
    .i_cmp_wbq_wait (wbq_look_mask),
    .i_cmp_desc     (desc_cur),
    .o_cmp_desc     (mark_cmp_desc),
    .o_pf_drop      (mark_pf_drop),
    .i_fill_install (fill_write),
    .i_fill_seg     (fill_seg),
    .i_fill_desc    (fill_head_desc),
    .o_fill_apply   (mark_fill_apply),
    .o_fill_desc    (mark_fill_desc),
    .o_block        (mark_block),
    .o_block_seg    (mark_block_seg),
    .i_wbq_retire   (wbq_retire),
    .o_rd_valid     (mark_rd_valid),
    .o_rd_seg       (mark_rd_seg),
    .o_rd_age       (mark_rd_age),
    .i_rd_take      (mark_rd_take),
    .o_rd_busy      (mark_rd_busy),
    .i_rd_data      (mark_rd_data),
    .i_rd_bad       (fill_head_bad),
    .o_push_valid   (mark_push_valid),
    .o_push_seg     (mark_push_seg),
    .o_push_age     (mark_push_age),
    .o_push_desc    (mark_push_desc),
    .i_push_take    (mark_push_take),
    .o_idle         (mark_idle)
  );

  // ==========================================================================
  // Flush sequencer
  // ==========================================================================

  mcc_dc_flush #(
    .SETS (SETS)
  ) u_flush (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (i_init),
    .i_flush       (i_flush),
    .i_quiesced    (i_quiesced),
    .i_dirty       (dirty_all),
    .i_pipe_idle   ((wb_count == '0) && !b_valid_r && !state_upd_pend && mark_idle),
    .i_issue_ok    ((wbq_free_count >= WBQ_CNT_W'(2)) && !replay_valid),
    .i_taken       (grant_flush),
    .i_wbq_empty   (wbq_empty),
    .i_recomp_lock (recomp_lock),
    .i_recomp_done (mshr_unlock),
    .o_grant       (flush_grant),
    .o_set         (flush_set_r),
    .o_way         (flush_way_r),
    .o_active      (flush_active),
    .o_block       (flush_block),
    .o_dirty_found (dirty_found),
    .o_busy        (o_flush_busy),
    .o_done        (o_flush_done)
  );

  assign o_hold = o_flush_busy;

  // ==========================================================================
  // Init drain
  // ==========================================================================

  // Nothing of a request in flight is left: no operation in the pipeline or
  // its queues, no MSHR in use (fills, held misses, replay lists, locks), no
  // prefetch entry, write-back, mark or downstream request outstanding, no
  // result, chunk release or error record waiting, and the tracker pool
  // quiet for init. Registered, so the space manager samples it a cycle late.
  // The write buffer holds only copies of cached entries, which init drops.
  logic init_idle_now;
  logic init_idle_r;
  logic init_run_r;

  assign init_idle_now = (32'(mshr_free_count) == ENTRIES) && fill_empty && !b_valid_r
                       && !fwd_valid_r && !state_upd_pend && mark_idle
                       && wbq_empty && pf_idle && !o_ds_valid && !c_valid && (bop_count == '0)
                       && !o_bop_valid && (free_count == '0) && !o_err_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_idle_r <= 1'b0;
    end else begin
      init_idle_r <= init_idle_now && i_init_quiet;
    end
  end

  assign o_init_idle = init_idle_r;

  // From the clear to the end of init
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_run_r <= 1'b0;
    end else if (i_init) begin
      init_run_r <= 1'b1;
    end else if (!i_init_busy) begin
      init_run_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_free_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(o_free_chunk));
  a_rc_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_rc_valid && !i_rc_ready |=> o_rc_valid && $stable(o_rc_seg) && $stable(o_rc_write));
  a_rc_drop_host : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_rc_drop |-> 32'(o_rc_drop_slot) < TRACKERS);
  a_fill_answer_read : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    b_valid_r && b_fill_r |-> from_replay && hit && !fwd && !upd && !wbq_push && !mshr_alloc
                              && (b_req_r.op == OP_READ || b_req_r.op == OP_PREAD));
  a_flush_done_clean : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_flush_done |-> !dirty_found);

  // Init clears the cache only with the pipeline closed and nothing in
  // flight, so no operation is dropped and no fill returns to a cleared entry
  a_init_clear_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init |-> i_init_hold && init_idle_now && !i_mark_valid
               && !(i_rsp_valid && (i_rsp.tag.kind == TAG_DESC || i_rsp.tag.kind == TAG_PF)));

  // While init writes the descriptor table nothing enters the pipeline and
  // no descriptor is read or written back, so no fill meets a zero write
  a_init_run_closed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_run_r && i_init_busy |-> !a_lookup && !fill_take && !o_ds_valid && !i_mark_valid);

  a_init_hold_closed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_hold |-> !o_req_ready && (o_bg_ready == '0) && !o_pf_ready);
`endif

endmodule
