// ============================================================================
// mcc_desc_cache.sv : descriptor cache, MSHRs and placement pipeline
// ============================================================================

module mcc_desc_cache
  import mcc_pkg::*;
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

  // Init invalidates every entry; flush writes back every dirty entry
  input  logic                       i_init,
  input  logic                       i_flush,
  input  logic                       i_quiesced,
  output logic                       o_flush_busy,
  output logic                       o_flush_done,
  output logic                       o_hold,

  // Requests from the tracker pool
  input  logic                       i_req_valid,
  output logic                       o_req_ready,
  input  pipe_req_t                  i_req,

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
  output logic [GRANULES-1:0]        o_bop_widen,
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
  localparam int WBQ_ENTRIES = 4;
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
  localparam int MARK_ID     = ENTRIES;  // fill tag of the mark's own read
  localparam int OP_CODES    = 2 ** $bits(pipe_op_e);

  typedef enum logic [2:0] {
    SRC_REQ     = 3'd0,
    SRC_BG      = 3'd1,
    SRC_REPLAY  = 3'd2,
    SRC_FLUSH   = 3'd3,
    SRC_PROMOTE = 3'd4,
    SRC_MARK    = 3'd5
  } src_e;

  typedef struct packed {
    logic                 pf;
    logic [TAG_IDX_W-1:0] id;
    logic                 bad;
    desc_t                desc;
  } fill_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [WAY_W-1:0] first_way(input logic [DESC_WAYS-1:0] mask);
    first_way = '0;
    for (int w = DESC_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        first_way = WAY_W'(w);
      end
    end
  endfunction

  // Tree pseudo-LRU: node 0 is the root, node 1+h the halves, node 3+q the quarters
  function automatic logic [WAY_W-1:0] plru_way(input logic [DESC_WAYS-2:0] bits);
    logic       half;
    logic       quarter;
    half     = bits[0];
    quarter  = bits[1 + int'(half)];
    plru_way = {half, quarter, bits[3 + int'({half, quarter})]};
  endfunction

  function automatic logic [WAY_W-1:0] pick_victim(input logic [DESC_WAYS-1:0] allowed,
                                                   input logic [DESC_WAYS-1:0] valid,
                                                   input logic [DESC_WAYS-2:0] bits);
    logic [WAY_W-1:0] lru;
    lru = plru_way(bits);
    if ((allowed & ~valid) != '0) begin
      pick_victim = first_way(allowed & ~valid);
    end else if (allowed[lru]) begin
      pick_victim = lru;
    end else begin
      pick_victim = first_way(allowed);
    end
  endfunction

  function automatic logic is_host_op(input pipe_op_e op);
    is_host_op = (op == OP_READ) || (op == OP_WRITE) || (op == OP_PREAD) || (op == OP_PWRITE);
  endfunction

  // ==========================================================================
  // Entry state rows
  // ==========================================================================

  logic [DESC_WAYS-1:0]           b_valid_row;
  logic [DESC_WAYS-1:0]           b_dirty_row;
  logic [DESC_WAYS-1:0]           b_bad_row;
  logic [DESC_WAYS-1:0]           b_pref_row;
  logic [DESC_WAYS-2:0]           b_plru_row;
  logic [DESC_WAYS-1:0]           fill_valid_row;
  logic [DESC_WAYS-1:0]           fill_dirty_row;
  logic [DESC_WAYS-1:0]           fill_allowed;
  logic [DESC_WAYS-2:0]           fill_plru_row;
  logic [DESC_WAYS-1:0]           hold_allowed;
  logic [DESC_WAYS-1:0]           probe_valid_row;
  logic [SETS-1:0][DESC_WAYS-1:0] dirty_all;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // compare stage registers
  logic                      b_valid_r;
  pipe_req_t                 b_req_r;
  src_e                      b_src_r;
  logic [ENT_W-1:0]         b_mshr_r;
  desc_t                     b_carry_desc_r;
  logic                      b_fill_r;
  logic [WAY_W-1:0]          b_fill_way_r;
  logic                      b_wb_hit_r;
  logic [WB_IDX_W-1:0]       b_wb_idx_r;
  logic [WAY_W-1:0]          b_flush_way_r;
  logic [SET_W-1:0]          b_set;

  // last update, forwarded to the next request of the same segment
  logic                      fwd_valid_r;
  logic [SEG_W-1:0]          fwd_seg_r;
  logic [WB_IDX_W-1:0]       fwd_idx_r;
  desc_t                     fwd_desc_r;

  // hole-count stage
  logic                      c_valid;

  // RAM ports
  logic [DESC_WAYS-1:0][TAG_W-1:0]  tag_rd;
  logic [DESC_WAYS-1:0][HALF_W-1:0] data_lo_rd;
  logic [DESC_WAYS-1:0][HALF_W-1:0] data_hi_rd;

  // fills
  fill_t                     fill_head;
  logic                      fill_empty;
  logic                      fill_push;
  fill_t                     fill_in;
  logic                      fill_pop;
  logic                      fill_full;
  logic                      fill_head_valid_r;
  fill_t                     fill_head_r;
  logic [SEG_W-1:0]          fill_head_seg_r;
  logic [WAY_W-1:0]          fill_head_way_r;
  logic                      fill_load;
  logic                      fill_bypass;
  fill_t                     fill_next;
  logic [SEG_W-1:0]          fill_next_seg;
  fill_t                     fill_body_head;
  logic                      fill_body_empty;
  logic                      fill_body_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FILLQ_DEPTH+1)-1:0] fill_body_count;  // only the flags matter
  /* verilator lint_on UNUSEDSIGNAL */

  // MSHRs
  logic                      mshr_look_hit;
  logic [ENT_W-1:0]         mshr_look_id;
  logic                      mshr_look_locked;
  logic                      mshr_look_held;
  logic                      mshr_probe_hit;
  logic [ENT_W-1:0]         mshr_free_id;
  logic [ENT_CNT_W-1:0]     mshr_free_count;
  logic [ENT_CNT_W-1:0]     mshr_active_count;
  logic                      mshr_alloc_new;
  logic                      mshr_alloc_hold;
  logic                      mshr_alloc_hit;
  logic [ENT_W-1:0]          mshr_alloc_id;
  logic                      hold_valid;
  logic [ENT_W-1:0]          hold_id;
  logic [SEG_W-1:0]          hold_seg;
  logic [AGE_W-1:0]          hold_age;
  logic                      hold_take;
  logic                      hold_back;
  logic                      hold_dirty_r;
  logic                      hold_dirty_nxt;
  logic                      hold_pass;
  logic                      mshr_alloc;
  logic [WAY_W-1:0]          mshr_alloc_way;
  logic                      mshr_alloc_locked;
  logic                      mshr_append;
  logic [ENT_W-1:0]         mshr_append_id;
  logic                      replay_valid;
  logic [ENT_W-1:0]         replay_id;
  pipe_req_t                 replay_req;
  logic                      replay_take;
  logic                      replay_block;
  logic                      replay_done;
  logic                      mshr_lock;
  logic                      mshr_unlock;
  logic                      mfill_valid;
  logic [ENT_W-1:0]         mfill_id;
  logic [SEG_W-1:0]          mfill_seg;
  logic [AGE_W-1:0]          mfill_age;
  logic                      mfill_take;
  logic                      fill_mshr_go;
  logic [ENT_W-1:0]         fill_mshr_id;
  pipe_req_t                 fill_head_req;
  logic                      fill_answer;
  logic [SEG_W-1:0]          mshr_load_seg;
  logic [WAY_W-1:0]          mshr_load_way;
  logic [WAY_W-1:0]          mshr_info_way;
  logic                      release_valid;
  logic [SET_W-1:0]          release_set;
  logic [WAY_W-1:0]          release_way;

  // write buffer
  logic [SEG_W-1:0]          a_seg;
  logic                      wb_look_hit;
  logic [WB_IDX_W-1:0]       wb_look_idx;
  desc_t                     wb_look_desc;
  logic                      wb_upd;
  logic                      wb_upd_alloc;
  logic [WB_IDX_W-1:0]       wb_upd_idx;
  logic [WB_IDX_W-1:0]       wb_free_idx;
  logic [WB_CNT_W-1:0]       wb_count;
  logic                      wb_drain_valid;
  logic [SET_W-1:0]          wb_drain_set;
  logic [WAY_W-1:0]          wb_drain_way;
  desc_t                     wb_drain_desc;
  logic                      drain;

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
  logic                      pf_promote;
  logic                      pf_req_valid;
  logic [PF_IDX_W-1:0]       pf_req_id;
  logic [SEG_W-1:0]          pf_req_seg;
  logic                      pf_req_promoted;
  logic [AGE_W-1:0]          pf_req_age;
  logic                      pf_take;
  logic [SEG_W-1:0]          pf_load_seg;
  logic                      pf_info_promoted;
  logic                      pf_info_stale;
  logic [ENT_W-1:0]         pf_info_mshr;
  logic                      pf_done;

  // output queues
  logic                      bop_push;
  burst_op_t                 bop_in;
  logic                      bop_empty;
  logic [Q_CNT_W-1:0]        bop_count;
  logic                      bop_full;
  burst_op_t                 bop_head;
  logic [GRANULES-1:0]       bop_widen;
  logic                      free_push;
  logic                      dealloc_done;
  logic [Q_CNT_W-1:0]        free_count;
  logic [Q_CNT_W-1:0]        rc_count;
  logic                      err_push;
  err_rec_t                  err_in;
  logic                      err_full;

  // poison marks
  logic                      mark_look_valid;
  logic [SEG_W-1:0]          mark_look_seg;
  logic [AGE_W-1:0]          mark_look_age;
  logic                      mark_cmp;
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

  // Descriptor reads ordered against write-backs: the prefetch entries and
  // the mark's own read, in that order
  localparam int ORD_READS = PF_ENTRIES + 1;
  logic [PF_ENTRIES-1:0][SEG_W-1:0] pf_order_seg;
  logic [PF_ENTRIES-1:0]     pf_order_issued;
  logic                      pf_order_stale;
  logic [ORD_READS-1:0][SEG_W-1:0] ord_rd_seg;
  logic [ORD_READS-1:0]      ord_rd_busy;
  logic [ORD_READS-1:0]      ord_rd_hold;
  logic                      mark_rd_go;
  logic                      mark_push_valid;
  logic [SEG_W-1:0]          mark_push_seg;
  logic [AGE_W-1:0]          mark_push_age;
  desc_t                     mark_push_desc;
  logic                      mark_push_take;
  logic                      mark_idle;
  logic                      fill_own;

  // flush
  logic                      flush_active;
  logic                      dirty_found;
  logic [SET_W-1:0]          flush_set_r;
  logic [WAY_W-1:0]          flush_way_r;
  logic                      flush_block;
  logic                      flush_grant;

  // ==========================================================================
  // Fill queue: responses are never back-pressured, and fills take the
  // arbitration stage ahead of everything, so four entries cannot overflow
  // ==========================================================================

  always_comb begin
    fill_in      = '0;
    fill_in.pf   = (i_rsp.tag.kind == TAG_PF);
    fill_in.id   = i_rsp.tag.index;
    fill_in.bad  = i_rsp.bus_error || (i_rsp.uncorr != '0) || (i_rsp.poisoned != '0);
    fill_in.desc = desc_t'(i_rsp_data);
  end

  assign fill_push = i_rsp_valid && !i_rsp.write
                   && ((i_rsp.tag.kind == TAG_DESC) || (i_rsp.tag.kind == TAG_PF));

  // The head entry is held in registers in front of a queue of the others,
  // with its segment and a demand fill's way resolved as it enters, so the
  // fill's RAM write, state update and answer start from flops. A push into
  // an empty queue enters the head at once, which keeps the fill's latency.
  // Four entries wait behind the head.
  assign fill_load   = (!fill_head_valid_r || fill_pop) && (!fill_body_empty || fill_push);
  assign fill_bypass = fill_load && fill_body_empty;
  assign fill_next   = fill_body_empty ? fill_in : fill_body_head;

  mcc_fifo #(
    .WIDTH ($bits(fill_t)),
    .DEPTH (FILLQ_DEPTH)
  ) u_fill_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n && !i_init),
    .i_push  (fill_push && !fill_bypass),
    .i_data  (fill_in),
    .o_full  (fill_body_full),
    .i_pop   (fill_load && !fill_body_empty),
    .o_data  (fill_body_head),
    .o_empty (fill_body_empty),
    .o_count (fill_body_count)
  );

  // Segment of a prefetch fill from its entry, of a demand fill from its MSHR
  assign fill_next_seg = fill_next.pf ? pf_load_seg : mshr_load_seg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      fill_head_valid_r <= 1'b0;
    end else if (fill_load) begin
      fill_head_valid_r <= 1'b1;
    end else if (fill_pop) begin
      fill_head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_load) begin
      fill_head_r     <= fill_next;
      fill_head_seg_r <= fill_next_seg;
      fill_head_way_r <= mshr_load_way;
    end
  end

  assign fill_head  = fill_head_r;
  assign fill_empty = !fill_head_valid_r;
  assign fill_full  = fill_head_valid_r && fill_body_full;

  // ==========================================================================
  // Arbitration stage: fill, flush, replay, background, tracker pool, drain
  // ==========================================================================

  // Fill resolution
  logic                      fill_demand;
  logic [SEG_W-1:0]          fill_seg;
  logic [SET_W-1:0]          fill_set;
  logic [DESC_WAYS-1:0]      fill_clean;
  logic [WAY_W-1:0]          fill_way;
  logic                      fill_defer;
  logic                      fill_write;
  logic                      fill_take;
  logic                      mark_stall;

  assign fill_demand  = !fill_head.pf || pf_info_promoted;
  assign fill_mshr_id = fill_head.pf ? pf_info_mshr : ENT_W'(fill_head.id);
  // A promoted prefetch fill's MSHR has the prefetch entry's segment
  assign fill_seg     = fill_head_seg_r;
  assign fill_set     = fill_seg[SET_W-1:0];
  assign fill_clean   = fill_allowed & ~fill_dirty_row;
  assign fill_way     = !fill_demand ? pick_victim(fill_clean, fill_valid_row, fill_plru_row)
                      : (fill_head.pf ? mshr_info_way : fill_head_way_r);

  // A prefetch fill picks its way here, so the compare stage must not be in the same set
  assign fill_defer   = !fill_empty && !fill_demand && b_valid_r && (b_set == fill_set);
  assign fill_pop     = !fill_empty && !fill_defer;

  // The mark's own read is not installed, and a prefetch of a segment whose
  // mark is being written back, or that a mark found in flight, is dropped
  assign fill_own     = !fill_head.pf && (32'(fill_head.id) == MARK_ID);
  assign mark_rd_data = fill_pop && fill_own;
  assign fill_take    = fill_pop && !fill_own;
  assign fill_write   = fill_pop && !fill_own
                      && (fill_demand
                          || (!fill_head.bad && (fill_clean != '0) && !pf_info_stale
                              && !(mark_block && fill_seg == mark_block_seg)));
  assign fill_mshr_go = fill_pop && fill_demand && !fill_own;

  // A demand fill also answers the first read waiting on it. That read goes
  // to the compare stage with the filled way and descriptor, so it takes no
  // lookup cycle of its own and the RAM port stays with the fill. Writes and
  // background operations replay by lookup, because placement forwards only
  // from the update stage and the write buffer.
  assign fill_answer  = fill_mshr_go && !mark_stall
                      && (fill_head_req.op == OP_READ || fill_head_req.op == OP_PREAD);
  assign pf_done      = fill_pop && fill_head.pf;

  // Room for whatever the request may produce
  logic                      room_free;
  logic                      room_wb;
  logic                      room_entry;
  logic                      rc_space;
  logic [OP_CODES-1:0]       op_room;

  assign room_free = (32'(free_count) + 32'(b_valid_r) < FREEQ_DEPTH);
  assign room_wb   = (32'(wb_count) + 32'(b_valid_r) < WB_ENTRIES);
  assign room_entry = (32'(mshr_free_count) > 32'(b_valid_r));

  always_comb begin
    for (int k = 0; k < OP_CODES; k++) begin
      if (k == int'(OP_WRITE) || k == int'(OP_PWRITE)) begin
        op_room[k] = room_free && room_wb;
      end else if (k == int'(OP_DEALLOC)) begin
        op_room[k] = room_free && room_wb;
      end else if (k == int'(OP_RECOMP_DONE)) begin
        op_room[k] = room_wb;
      end else begin
        op_room[k] = 1'b1;
      end
    end
  end

  // The recompaction engine pops a candidate only after its lock and install
  // have passed this pipeline, so nothing here may wait for the candidate
  // queue. A write candidate that finds the queue full is reported on
  // o_rc_drop instead, and the tracker pool keeps it with the parked slot
  // until the space manager has room for it.
  assign rc_space = (32'(rc_count) + 32'(c_valid) < RCQ_DEPTH);

  // A new lookup needs a victim way, counting the one the compare stage may take
  function automatic logic victim_room(input logic [DESC_WAYS-1:0] allowed,
                                       input logic                 same_set);
    logic [WAY_W:0] count;
    count = '0;
    for (int w = 0; w < DESC_WAYS; w++) begin
      count = count + (WAY_W + 1)'(allowed[w]);
    end
    victim_room = same_set ? (count >= (WAY_W + 1)'(2)) : (count != '0);
  endfunction

  logic                      req_ok;
  logic [BG_PORTS-1:0]       bg_ok;
  logic                      bg_last_r;
  logic                      bg_pick;

  // A held miss is granted when an MSHR and a victim way are free. It needs a
  // write-back entry only when its victim is dirty, which the compare stage
  // finds out, so the first try goes ahead with the write-back queue full. A
  // try that meets a dirty victim and no entry leaves the miss at the head of
  // the held order, and the next try waits for a write-back entry. One try
  // is in flight at a time, because the head leaves only at the compare stage.
  logic                      promote_ok;
  logic                      promote_room;
  logic [SET_W-1:0]          hold_set;

  assign hold_set     = hold_seg[SET_W-1:0];
  assign promote_room = (32'(mshr_active_count) + 32'(b_valid_r) < MSHRS)
                      && (!hold_dirty_r || (32'(wbq_free_count) > 32'(b_valid_r)));
  assign promote_ok   = hold_valid && promote_room && !(b_valid_r && b_src_r == SRC_PROMOTE)
                      && !(mark_block && hold_seg == mark_block_seg)
                      && victim_room(hold_allowed, b_valid_r && b_set == hold_set);

  always_comb begin
    req_ok = op_room[i_req.op] && room_entry && !flush_block;
    for (int p = 0; p < BG_PORTS; p++) begin
      if (i_bg_req[p].op == OP_RECOMP_DONE) begin
        bg_ok[p] = op_room[OP_RECOMP_DONE] && !flush_block;
      end else begin
        bg_ok[p] = op_room[i_bg_req[p].op] && room_entry && !flush_block;
      end
    end
  end

  // A replay that waits for write-buffer room stops the grants below it, so
  // that the buffer drains in that cycle. Reads from the tracker pool would
  // otherwise take every cycle, and the list would wait for a free one.
  logic                      replay_wb_wait;

  assign replay_wb_wait = replay_valid && !op_room[replay_req.op] && !room_wb;

  // Grants
  logic                      grant_flush;
  logic                      grant_replay;
  logic                      grant_promote;
  logic                      grant_mark;
  logic [BG_PORTS-1:0]       grant_bg;
  logic                      grant_req;
  logic                      a_lookup;
  pipe_req_t                 a_req;
  src_e                      a_src;
  logic [SET_W-1:0]          a_set;

  always_comb begin
    grant_flush  = 1'b0;
    grant_replay  = 1'b0;
    grant_promote = 1'b0;
    grant_mark    = 1'b0;
    grant_bg      = '0;
    grant_req    = 1'b0;
    bg_pick      = 1'b0;
    if (fill_empty && !mark_stall) begin
      if (mark_look_valid) begin
        grant_mark = 1'b1;
      end else if (flush_grant) begin
        grant_flush = 1'b1;
      end else if (replay_valid && op_room[replay_req.op]) begin
        grant_replay = 1'b1;
      end else if (replay_wb_wait) begin
        grant_replay = 1'b0;
      end else if (promote_ok) begin
        grant_promote = 1'b1;
      end else if ((i_bg_valid & bg_ok) != '0) begin
        if (i_bg_valid[0] && bg_ok[0] && !(bg_last_r == 1'b0 && i_bg_valid[1] && bg_ok[1])) begin
          grant_bg[0] = 1'b1;
        end else begin
          grant_bg[1] = 1'b1;
          bg_pick     = 1'b1;
        end
      end else if (i_req_valid && req_ok) begin
        grant_req = 1'b1;
      end
    end
  end

  // A mark goes ahead of every lookup but fills. While it waits for room in
  // the write buffer or for the write-back queue, nothing else is granted, so
  // the buffer drains and the compare stage empties.
  assign mark_stall   = (mark_look_valid && !room_wb) || mark_push_valid;

  assign a_lookup     = grant_mark || grant_flush || grant_replay || grant_promote
                      || (grant_bg != '0) || grant_req;
  assign replay_take  = grant_replay;
  assign o_req_ready  = grant_req;
  assign o_bg_ready   = grant_bg;

  always_comb begin
    a_req = i_req;
    a_src = SRC_REQ;
    if (grant_mark) begin
      a_req     = '0;
      a_req.op  = OP_POISON_MARK;
      a_req.seg = mark_look_seg;
      a_req.age = mark_look_age;
      a_src     = SRC_MARK;
    end else if (grant_flush) begin
      a_req     = '0;
      a_req.seg = SEG_W'(flush_set_r);
      a_src     = SRC_FLUSH;
    end else if (grant_replay) begin
      a_req = replay_req;
      a_src = SRC_REPLAY;
    end else if (grant_promote) begin
      a_req     = '0;
      a_req.seg = hold_seg;
      a_req.age = hold_age;
      a_src     = SRC_PROMOTE;
    end else if (grant_bg != '0) begin
      a_req = i_bg_req[bg_pick];
      a_src = SRC_BG;
    end
  end

  assign a_seg = a_req.seg;
  assign a_set = a_req.seg[SET_W-1:0];

  // Drain the write buffer in a free cycle once it fills up or something waits
  assign drain = !a_lookup && !fill_take && wb_drain_valid
               && ((32'(wb_count) >= WB_HIGH) || i_req_valid || (i_bg_valid != '0)
                   || flush_active || mark_look_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      b_valid_r <= 1'b0;
      bg_last_r <= 1'b0;
    end else begin
      b_valid_r <= a_lookup || fill_answer;
      if (grant_bg != '0) begin
        bg_last_r <= bg_pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      b_fill_r <= 1'b0;
    end else begin
      b_fill_r <= fill_answer;
    end
  end

  // The carried descriptor is a background install or the fill that answers
  always_ff @(posedge i_clk) begin
    if (a_lookup) begin
      b_req_r       <= a_req;
      b_src_r       <= a_src;
      b_mshr_r      <= grant_promote ? hold_id : replay_id;
      b_wb_hit_r    <= wb_look_hit;
      b_wb_idx_r    <= wb_look_idx;
      b_flush_way_r <= flush_way_r;
    end else if (fill_answer) begin
      b_req_r       <= fill_head_req;
      b_src_r       <= SRC_REPLAY;
      b_mshr_r      <= fill_mshr_id;
      b_wb_hit_r    <= 1'b0;
      b_fill_way_r  <= fill_way;
    end
    if (grant_bg != '0) begin
      b_carry_desc_r <= i_bg_desc;
    end else if (fill_answer) begin
      b_carry_desc_r <= DESC_W'(mark_fill_apply ? mark_fill_desc : fill_head.desc);
    end
  end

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
    assign wdata      = fill_take ? DESC_W'(mark_fill_apply ? mark_fill_desc : fill_head.desc)
                                   : DESC_W'(wb_drain_desc);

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
  // Compare stage: way select, forwarding, merge, miss and placement
  // ==========================================================================

  logic [TAG_W-1:0]          b_tag;
  logic [DESC_WAYS-1:0]      way_match;
  logic                      hit;
  logic [WAY_W-1:0]          hit_way;
  logic                      fwd;
  desc_t                     desc_cur;
  logic                      host_op;
  logic                      from_flush;
  logic                      from_replay;
  logic                      from_promote;
  logic                      from_mark;
  logic                      mark_upd;
  logic                      is_done;
  logic                      merge;
  logic                      do_hit;
  logic                      promote;
  logic                      miss;
  logic                      want_fill;
  logic                      fill_ready;
  logic                      hold;
  logic                      hold_hit;
  logic                      entry_bad;
  logic [DESC_WAYS-1:0]      b_allowed;
  logic [WAY_W-1:0]          victim;
  logic                      victim_dirty;
  logic [WAY_W-1:0]          way_sel;
  logic [TAG_W-1:0]          sel_tag;
  logic [TAG_W-1:0]          victim_tag;
  desc_t                     victim_desc;

  assign b_set       = b_req_r.seg[SET_W-1:0];
  assign b_tag       = b_req_r.seg[SEG_W-1:SET_W];
  assign host_op     = is_host_op(b_req_r.op);
  assign from_flush  = (b_src_r == SRC_FLUSH);
  assign from_replay  = (b_src_r == SRC_REPLAY);
  assign from_promote = (b_src_r == SRC_PROMOTE);
  assign from_mark    = (b_src_r == SRC_MARK);
  assign is_done     = (b_req_r.op == OP_RECOMP_DONE) && !from_flush && !from_replay;

  assign fwd = fwd_valid_r && (fwd_seg_r == b_req_r.seg);

  mcc_dc_select #(
    .SET_W (SET_W)
  ) u_select (
    .i_tag_rd      (tag_rd),
    .i_data_lo     (data_lo_rd),
    .i_data_hi     (data_hi_rd),
    .i_valid       (b_valid_row),
    .i_tag         (b_tag),
    .i_flush       (from_flush),
    .i_flush_way   (b_flush_way_r),
    .i_fwd         (fwd),
    .i_fwd_desc    (fwd_desc_r),
    .i_wb_hit      (b_wb_hit_r),
    .i_wb_desc     (wb_look_desc),
    .i_fill        (b_fill_r),
    .i_fill_way    (b_fill_way_r),
    .i_fill_desc   (b_carry_desc_r),
    .o_way_match   (way_match),
    .o_hit         (hit),
    .o_hit_way     (hit_way),
    .o_way_sel     (way_sel),
    .o_sel_tag     (sel_tag),
    .o_desc        (desc_cur),
    .i_victim      (victim),
    .o_victim_tag  (victim_tag),
    .o_victim_desc (victim_desc)
  );

  assign victim       = pick_victim(b_allowed, b_valid_row, b_plru_row);
  assign victim_dirty = b_valid_row[victim] && b_dirty_row[victim];

  // Lookup outcome. A miss without a free MSHR, a write-back entry or a victim
  // way is held in an entry of its own that later lookups of the segment merge
  // into, so hits to other segments pass it. Held misses start their fills in
  // the order they were held, and a new miss waits behind them.
  assign merge     = b_valid_r && !from_flush && !is_done && !from_replay && !from_promote
                   && !from_mark && mshr_look_hit;
  assign do_hit    = b_valid_r && !from_flush && !from_promote && !from_mark && !merge && hit;
  assign hold_hit  = b_valid_r && from_promote && hit;
  assign want_fill = b_valid_r && !from_flush && !from_mark && !merge && !hit && !is_done;
  assign fill_ready = from_promote ? (!victim_dirty || wbq_free_count != '0)
                    : ((32'(mshr_active_count) < MSHRS) && (b_allowed != '0)
                        && (!victim_dirty || wbq_free_count != '0) && (!hold_valid || hold_pass)
                        && !(mark_block && b_req_r.seg == mark_block_seg));
  // A new miss passes the held misses only while the oldest of them waits
  // for a write-back entry alone and none is free. The new miss then needs
  // none (its victim is clean), it is in another set, and it leaves an MSHR
  // for the held miss, which still starts as soon as an entry frees. The
  // test stays off the victim choice, which is the compare stage's latest path.
  assign hold_pass = hold_dirty_r && (wbq_free_count == '0) && (b_set != hold_set)
                   && (32'(mshr_active_count) + 1 < MSHRS);
  assign promote   = want_fill && fill_ready && pf_look_hit;
  assign miss      = want_fill && fill_ready && !pf_look_hit;
  assign hold      = want_fill && !fill_ready && !from_promote;

  // A held miss leaves the held order once its try starts the fill or finds
  // the segment cached, and stays at its head when the victim needs a
  // write-back entry that is not free
  assign hold_back  = want_fill && !fill_ready && from_promote;
  assign hold_take  = b_valid_r && from_promote && !hold_back;

  always_comb begin
    hold_dirty_nxt = hold_dirty_r;
    if (hold_take) begin
      hold_dirty_nxt = 1'b0;
    end else if (hold_back) begin
      hold_dirty_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      hold_dirty_r <= 1'b0;
    end else begin
      hold_dirty_r <= hold_dirty_nxt;
    end
  end

  assign entry_bad = b_bad_row[hit_way];

  // Placement
  logic                      place_bop_valid;
  burst_op_t                 place_bop;
  logic                      place_changed;
  desc_t                     place_desc;
  logic                      place_pop;
  logic                      place_rc_write;
  logic [CHUNKS_PER_SEG-1:0] place_free;
  mask_mode_e                place_mask_mode;
  logic [SBURST_W-1:0]       place_mask_sburst;

  // Offer left for this cycle. The pop of last cycle's take reaches the
  // stack only now, so that take still occupies the first offer.
  logic                      take_pend_r;
  logic [CHUNK_W-1:0]        take_chunk_r;
  logic                      offer_valid;
  logic [CHUNK_W-1:0]        offer_chunk;
  logic                      take;

  assign offer_valid = take_pend_r ? i_stk_next_valid : i_stk_valid;
  assign offer_chunk = take_pend_r ? i_stk_next_chunk : i_stk_chunk;

  mcc_dc_place u_place (
    .i_desc      (desc_cur),
    .i_req       (b_req_r),
    .i_stk_valid (offer_valid),
    .i_stk_chunk (offer_chunk),
    .o_bop_valid (place_bop_valid),
    .o_bop       (place_bop),
    .o_changed   (place_changed),
    .o_desc      (place_desc),
    .o_stk_pop   (place_pop),
    .o_rc_write  (place_rc_write),
    .o_free_mask   (place_free),
    .o_mask_mode   (place_mask_mode),
    .o_mask_sburst (place_mask_sburst)
  );

  // Outcome of a hit
  logic                      good_hit;
  logic                      upd;
  desc_t                     upd_desc;
  logic                      set_dirty;
  logic                      lock_hit;

  assign good_hit  = do_hit && !entry_bad;
  assign lock_hit  = do_hit && (b_req_r.op == OP_RECOMP_LOCK);
  assign mark_cmp  = b_valid_r && from_mark;
  assign mark_upd  = mark_cmp && hit && !entry_bad;
  assign upd       = is_done ? do_hit
                   : (good_hit && place_changed) || (do_hit && entry_bad && b_req_r.op == OP_DEALLOC)
                     || mark_upd;
  assign upd_desc  = is_done ? b_carry_desc_r : (mark_upd ? mark_cmp_desc : place_desc);
  assign set_dirty = upd || (good_hit && b_req_r.op == OP_DESC_FIX);

  // Chunk take, popped from the stack a cycle later
  assign take = good_hit && place_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      take_pend_r <= 1'b0;
    end else begin
      take_pend_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      take_chunk_r <= offer_chunk;
    end
  end

  assign o_stk_pop = take_pend_r;

  // Burst operation
  always_comb begin
    bop_push = do_hit && place_bop_valid;
    bop_in   = place_bop;
    if (entry_bad) begin
      bop_in        = '0;
      bop_in.kind   = BOP_ERROR;
      bop_in.slot   = b_req_r.slot;
      bop_in.age    = b_req_r.age;
    end
  end

  // Error record once per uncorrectable demand fill; the host lines that
  // then get SLVERR are logged by the tracker pool. The record is formed a
  // cycle after the fill from a registered segment, off the fill queue's
  // read path.
  logic                      err_fill_r;
  logic [SEG_W-1:0]          err_seg_r;
  logic [BURST_ADDR_W-1:0]   err_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      err_fill_r <= 1'b0;
      err_seg_r  <= '0;
    end else begin
      err_fill_r <= fill_write && fill_demand && fill_head.bad;
      err_seg_r  <= fill_seg;
    end
  end

  // The table base is registered so that the address sum starts at a register
  always_ff @(posedge i_clk) begin
    err_base_r <= i_cfg.desc_base;
  end

  always_comb begin
    err_push          = err_fill_r && !err_full;
    err_in            = '0;
    err_in.kind       = ERR_BAD_DESC;
    err_in.host_addr  = {err_seg_r, 11'd0};
    err_in.dram_addr  = {err_base_r + BURST_ADDR_W'(err_seg_r), 6'd0};
  end

  // Chunks of a segment that became empty, and every deallocate in order
  // behind them
  assign dealloc_done  = do_hit && (b_req_r.op == OP_DEALLOC);
  assign free_push     = (good_hit && (place_free != '0)) || dealloc_done;

  // Victim write-back and flush write-back
  assign wbq_push      = (from_flush && b_valid_r && b_valid_row[way_sel] && b_dirty_row[way_sel])
                       || ((miss || promote) && victim_dirty);
  assign wbq_push_seg  = from_flush ? {sel_tag, b_set} : {victim_tag, b_set};
  assign wbq_push_desc = from_flush ? desc_cur : victim_desc;

  // MSHR events
  assign mshr_alloc        = miss || promote || hold || hold_hit || (lock_hit && !from_replay);
  assign mshr_alloc_id     = from_promote ? b_mshr_r : mshr_free_id;
  assign mshr_alloc_new    = !from_promote;
  assign mshr_alloc_hold   = hold;
  assign mshr_alloc_hit    = hold_hit;
  assign mshr_alloc_way    = (lock_hit || hold_hit) ? hit_way : victim;
  assign mshr_alloc_locked = lock_hit;
  assign mshr_append       = merge || ((miss || promote || hold) && !from_promote);
  assign mshr_append_id    = merge ? mshr_look_id : mshr_free_id;
  assign mshr_lock         = lock_hit && from_replay;
  assign mshr_unlock       = is_done && do_hit;
  assign replay_done       = do_hit && from_replay && (b_req_r.op != OP_RECOMP_LOCK);
  assign replay_block      = b_valid_r && from_replay && (b_req_r.op == OP_RECOMP_LOCK);
  assign pf_promote        = promote;

  // Write buffer update
  assign wb_upd       = upd;
  assign wb_upd_alloc = !fwd && !b_wb_hit_r;
  assign wb_upd_idx   = fwd ? fwd_idx_r : (b_wb_hit_r ? b_wb_idx_r : wb_free_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= upd;
    end
  end

  // The forwarded copy loads every cycle, because it is read only while
  // fwd_valid_r is set, so the late update decision drives no enables. It is
  // also the write buffer's RAM write of the update, a cycle after it.
  always_ff @(posedge i_clk) begin
    fwd_seg_r  <= b_req_r.seg;
    fwd_idx_r  <= wb_upd_idx;
    fwd_desc_r <= upd_desc;
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // The entry state writes the in-write-buffer and dirty bits of an update a
  // cycle later from registers, and bypasses them to its row reads. A bad
  // flag is cleared by every hit of a deallocate or an install, because
  // clearing a flag that is already clear changes nothing, which keeps the
  // placement result off the flag's enable.
  logic clear_bad;
  logic state_upd_pend;

  assign clear_bad = do_hit && (is_done || b_req_r.op == OP_DEALLOC);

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
    .i_fill_dirty   (mark_fill_apply && !fill_head.bad),
    .i_fill_bad     (fill_demand && fill_head.bad),
    .i_fill_pref    (!fill_demand),
    .i_set          (b_set),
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
  // Submodules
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
    .i_replay_take     (replay_take),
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
    .i_load_id         (ENT_W'(fill_next.id)),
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
    .i_look_seg    (a_seg),
    .o_look_hit    (wb_look_hit),
    .o_look_idx    (wb_look_idx),
    .o_look_desc   (wb_look_desc),
    .i_upd_valid   (wb_upd),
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

  assign mark_push_take = mark_push_valid && !wbq_push && (wbq_free_count != '0);

  mcc_dc_wbq #(
    .ENTRIES (WBQ_ENTRIES),
    .READS   (ORD_READS)
  ) u_wbq (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_init),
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

  assign wbq_bresp = i_rsp_valid && i_rsp.write && (i_rsp.tag.kind == TAG_DESC);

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
      .i_pf_valid      (i_pf_valid),
      .o_pf_ready      (o_pf_ready),
      .i_pf_seg        (i_pf_seg),
      .i_block         (!fill_empty || flush_active),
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
      .i_promote       (pf_promote),
      .i_promote_id    (pf_look_id),
      .i_promote_mshr  (mshr_alloc_id),
      .i_promote_age   (b_req_r.age),
      .o_req_valid     (pf_req_valid),
      .o_req_id        (pf_req_id),
      .o_req_seg       (pf_req_seg),
      .o_req_promoted  (pf_req_promoted),
      .o_req_age       (pf_req_age),
      .i_req_take      (pf_take),
      .i_info_id       (PF_IDX_W'(fill_head.id)),
      .i_load_id       (PF_IDX_W'(fill_next.id)),
      .o_load_seg      (pf_load_seg),
      .o_info_promoted (pf_info_promoted),
      .o_info_stale    (pf_info_stale),
      .o_info_mshr     (pf_info_mshr),
      .i_drop          (mark_pf_drop && pf_look_hit),
      .i_drop_id       (pf_look_id),
      .i_done          (pf_done),
      .i_done_id       (PF_IDX_W'(fill_head.id)),
      .o_order_seg     (pf_order_seg),
      .o_order_issued  (pf_order_issued),
      .o_order_stale   (pf_order_stale),
      .i_order_hold    (ord_rd_hold[PF_ENTRIES-1:0])
    );
  end else begin : g_no_probe
    // The prefetcher is left out of this build, so the probe inputs are idle
    /* verilator lint_off UNUSEDSIGNAL */
    logic probe_unused;
    assign probe_unused = i_pf_valid ^ (^i_pf_seg) ^ (^probe_check_set) ^ probe_busy
                        ^ (^pf_look_id) ^ pf_promote ^ pf_done ^ mark_pf_drop ^ (^probe_valid_row)
                        ^ (^ord_rd_hold[PF_ENTRIES-1:0]);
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
  end

  // ==========================================================================
  // Downstream requests: demand fills, write-backs, prefetch fills
  // ==========================================================================

  logic                      ds_valid_r;
  ds_req_t                   ds_req_r;
  desc_t                     ds_wdata_r;
  logic                      ds_load;

  // Interface 2.5: no descriptor write is outstanding together with another
  // command to its burst. The write-back queue offers only entries with no
  // prefetch fill or mark read of their segment outstanding, and prefetch
  // fills and the mark read wait while a write-back of their segment is
  // queued or outstanding. A demand fill is never requested while its
  // segment is in the write-back queue (section 4.2 of the Microarchitecture
  // document), and a segment with a demand fill outstanding is not cached,
  // so it is never written back. A victim or flushed segment is cached, so
  // the only prefetch read of it that can be out is one that a mark dropped.
  assign ord_rd_seg  = {mark_rd_seg, pf_order_seg};
  assign ord_rd_busy = {mark_rd_busy, pf_order_issued};
  assign mark_rd_go  = mark_rd_valid && !ord_rd_hold[PF_ENTRIES];

  assign ds_load    = !ds_valid_r || i_ds_ready;
  assign mfill_take   = ds_load && mfill_valid;
  assign mark_rd_take = ds_load && !mfill_valid && mark_rd_go;
  assign wbq_take     = ds_load && !mfill_valid && !mark_rd_go && wbq_req_valid;
  assign pf_take      = ds_load && !mfill_valid && !mark_rd_go && !wbq_req_valid && pf_req_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      ds_valid_r <= 1'b0;
    end else if (ds_load) begin
      ds_valid_r <= mfill_valid || mark_rd_go || wbq_req_valid || pf_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_load) begin
      ds_req_r <= '0;
      if (mfill_valid) begin
        ds_req_r.burst     <= i_cfg.desc_base + BURST_ADDR_W'(mfill_seg);
        ds_req_r.tag.kind  <= TAG_DESC;
        ds_req_r.tag.index <= TAG_IDX_W'(mfill_id);
        ds_req_r.age       <= mfill_age;
      end else if (mark_rd_go) begin
        ds_req_r.burst     <= i_cfg.desc_base + BURST_ADDR_W'(mark_rd_seg);
        ds_req_r.tag.kind  <= TAG_DESC;
        ds_req_r.tag.index <= TAG_IDX_W'(MARK_ID);
        ds_req_r.age       <= mark_rd_age;
      end else if (wbq_req_valid) begin
        ds_req_r.write     <= 1'b1;
        ds_req_r.burst     <= i_cfg.desc_base + BURST_ADDR_W'(wbq_req_seg);
        ds_req_r.tag.kind  <= TAG_DESC;
        ds_req_r.tag.index <= TAG_IDX_W'(wbq_req_id);
        ds_req_r.age       <= wbq_req_age;
      end else begin
        ds_req_r.burst      <= i_cfg.desc_base + BURST_ADDR_W'(pf_req_seg);
        ds_req_r.tag.kind   <= TAG_PF;
        ds_req_r.tag.index  <= TAG_IDX_W'(pf_req_id);
        ds_req_r.background <= !pf_req_promoted;
        ds_req_r.age        <= pf_req_promoted ? pf_req_age : i_now;
      end
      ds_wdata_r <= wbq_req_desc;
    end
  end

  assign o_ds_valid = ds_valid_r;
  assign o_ds_req   = ds_req_r;
  assign o_ds_wdata = ds_wdata_r;

  // ==========================================================================
  // Output queues
  // ==========================================================================

  mcc_fifo #(
    .WIDTH ($bits(burst_op_t)),
    .DEPTH (BOPQ_DEPTH)
  ) u_bop_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n && !i_init),
    .i_push  (bop_push),
    .i_data  (bop_in),
    .o_full  (bop_full),
    .i_pop   (!bop_empty),
    .o_data  (bop_head),
    .o_empty (bop_empty),
    .o_count (bop_count)
  );

  assign o_bop_valid = !bop_empty;

  // The burst check takes the head in every cycle, so the queue holds one
  // result for one cycle. A mark of its burst in that cycle widens its
  // poison beside it.
  assign o_bop       = bop_head;
  assign o_bop_widen = bop_widen;

  assign o_scrub_looked = do_hit && (b_req_r.slot == SLOT_W'(TRACKERS + RSV_SCRUB));

  // ==========================================================================
  // Recompaction candidates, chunk release and error records
  // ==========================================================================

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
    .i_bop_pop          (!bop_empty),
    .o_bop_mask         (o_bop_mask),
    .i_upd              (upd && !is_done),
    .i_rc_write         (good_hit && place_rc_write && rc_space),
    .i_seg              (b_req_r.seg),
    .i_code             (upd_desc.code),
    .i_tail             (upd_desc.tail),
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

  logic                      lock_valid_r;
  logic                      lock_pend_r;
  logic [Q_CNT_W-1:0]        lock_ahead_r;
  logic [Q_CNT_W-1:0]        lock_ahead;
  logic [Q_CNT_W-1:0]        lock_left;
  logic                      lock_grant;
  logic [SEG_W-1:0]          lock_seg_r;
  desc_t                     lock_desc_r;
  logic                      demand_valid_r;
  logic [SEG_W-1:0]          demand_seg_r;
  logic                      stat_hit_r;
  logic                      stat_miss_r;
  logic                      stat_pf_issued_r;
  logic                      stat_pf_useful_r;
  logic                      pf_late_r;
  logic                      first_pass;

  assign first_pass = b_valid_r && host_op && (b_src_r == SRC_REQ);

  // Hold the grant until every bop placed ahead of the lock has left the
  // queue. The recompaction drain only sees slots in the burst check.
  assign lock_ahead = lock_hit ? bop_count : lock_ahead_r;
  assign lock_left  = lock_ahead - Q_CNT_W'(!bop_empty && lock_ahead != '0);
  assign lock_grant = (lock_hit || lock_pend_r) && (lock_left == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      lock_valid_r     <= 1'b0;
      lock_pend_r      <= 1'b0;
      lock_ahead_r     <= '0;
      demand_valid_r   <= 1'b0;
      stat_hit_r       <= 1'b0;
      stat_miss_r      <= 1'b0;
      stat_pf_issued_r <= 1'b0;
      stat_pf_useful_r <= 1'b0;
      pf_late_r        <= 1'b0;
    end else begin
      lock_valid_r     <= lock_grant;
      lock_pend_r      <= (lock_hit || lock_pend_r) && (lock_left != '0);
      lock_ahead_r     <= lock_left;
      demand_valid_r   <= first_pass;
      stat_hit_r       <= first_pass && do_hit;
      stat_miss_r      <= first_pass && !do_hit;
      stat_pf_issued_r <= pf_take;
      stat_pf_useful_r <= first_pass && do_hit && b_pref_row[hit_way];
      pf_late_r        <= promote;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lock_hit) begin
      lock_seg_r  <= b_req_r.seg;
      lock_desc_r <= desc_cur;
    end
    if (first_pass) begin
      demand_seg_r <= b_req_r.seg;
    end
  end

  assign o_lock_valid     = lock_valid_r;
  assign o_lock_seg       = lock_seg_r;
  assign o_lock_desc      = lock_desc_r;
  assign o_demand_valid   = demand_valid_r;
  assign o_demand_seg     = demand_seg_r;
  assign o_stat_hit       = stat_hit_r;
  assign o_stat_miss      = stat_miss_r;
  assign o_stat_pf_issued = stat_pf_issued_r;
  assign o_stat_pf_useful = stat_pf_useful_r;
  assign o_pf_late        = pf_late_r;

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
    .i_bop_read     (bop_in.kind == BOP_READ),
    .i_bop_rewrite  (bop_in.kind == BOP_WRITE || bop_in.kind == BOP_SCRUB),
    .i_bop_seg      (bop_in.seg),
    .i_bop_sburst   (bop_in.sburst),
    .i_bop_gran     (bop_in.gran),
    .i_bop_size     (bop_in.size),
    .i_bop_burst    (bop_in.burst),
    .i_bop_pop      (!bop_empty),
    .o_bop_widen    (bop_widen),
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
    .i_fill_desc    (fill_head.desc),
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
    .i_rd_bad       (fill_head.bad),
    .o_push_valid   (mark_push_valid),
    .o_push_seg     (mark_push_seg),
    .o_push_age     (mark_push_age),
    .o_push_desc    (mark_push_desc),
    .i_push_take    (mark_push_take),
    .o_idle         (mark_idle)
  );

  // ==========================================================================
  // Host requests waiting on the recompaction lock
  // ==========================================================================

  // Only requests queued behind the lock operation wait on it, so tracking
  // starts when the lock is queued or taken. One recompaction runs at a time.
  logic                      rd_track_r;
  logic                      rd_locked_r;
  logic [ENT_W-1:0]          rd_entry_r;
  logic                      rd_valid_r;
  logic [AGE_W-1:0]          rd_age_r;
  logic                      rd_lock_queued;
  logic                      rd_lock_direct;
  logic                      rd_demand;

  function automatic logic age_older(input logic [AGE_W-1:0] a, input logic [AGE_W-1:0] b);
    logic [AGE_W-1:0] diff;
    diff      = b - a;
    age_older = !diff[AGE_W-1];
  endfunction

  assign rd_lock_queued = mshr_append && (b_req_r.op == OP_RECOMP_LOCK);
  assign rd_lock_direct = mshr_alloc && mshr_alloc_locked;
  assign rd_demand      = rd_track_r && mshr_append && host_op
                        && (mshr_append_id == rd_entry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      rd_track_r  <= 1'b0;
      rd_locked_r <= 1'b0;
      rd_valid_r  <= 1'b0;
    end else begin
      if (rd_lock_queued || rd_lock_direct) begin
        rd_track_r <= 1'b1;
        rd_valid_r <= 1'b0;
      end else if (mshr_unlock) begin
        rd_track_r  <= 1'b0;
        rd_locked_r <= 1'b0;
        rd_valid_r  <= 1'b0;
      end else if (rd_demand) begin
        rd_valid_r <= 1'b1;
      end
      if (rd_lock_direct || mshr_lock) begin
        rd_locked_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_lock_queued) begin
      rd_entry_r <= mshr_append_id;
    end else if (rd_lock_direct) begin
      rd_entry_r <= mshr_alloc_id;
    end
    if (rd_demand && (!rd_valid_r || age_older(b_req_r.age, rd_age_r))) begin
      rd_age_r <= b_req_r.age;
    end
  end

  assign o_recomp_demand     = rd_locked_r && rd_valid_r;
  assign o_recomp_demand_age = rd_age_r;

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
    .i_recomp_lock ((grant_bg != '0) && (a_req.op == OP_RECOMP_LOCK)),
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
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(i_req));
  a_bop_one : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    32'(bop_count) <= 1);
  a_ds_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_ds_valid && !i_ds_ready |=> o_ds_valid && $stable(o_ds_req) && $stable(o_ds_wdata));
  a_free_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(o_free_chunk));
  a_rc_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_rc_valid && !i_rc_ready |=> o_rc_valid && $stable(o_rc_seg) && $stable(o_rc_write));
  a_rc_drop_host : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_rc_drop |-> 32'(o_rc_drop_slot) < TRACKERS);
  a_one_way_per_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    b_valid_r |-> $onehot0(way_match));
  a_victim_exists : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    miss || promote |-> b_allowed != '0);
  a_held_fill_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    b_valid_r && from_promote && !hit |-> (32'(mshr_active_count) < MSHRS));
  a_held_back_dirty : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    hold_back |-> victim_dirty && (wbq_free_count == '0) && hold_valid && (hold_id == b_mshr_r));
  a_held_take_head : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    hold_take |-> hold_valid && (hold_id == b_mshr_r));
  a_entry_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    mshr_alloc && mshr_alloc_new |-> mshr_free_count != '0);
  a_list_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    i_req_valid || (i_bg_valid != '0) |-> room_entry);
  a_dirty_never_dropped : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    (miss || promote) && b_valid_row[victim] && b_dirty_row[victim] |-> wbq_push);
  a_replay_hits : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    b_valid_r && (from_replay || is_done) |-> hit);
  a_done_locked : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    is_done && b_valid_r |-> mshr_look_hit && mshr_look_locked);
  a_wb_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    wb_upd && wb_upd_alloc |-> wb_count != WB_CNT_W'(WB_ENTRIES));
  a_fill_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    fill_push |-> !fill_full || fill_pop);
  a_fill_head_first : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    !fill_body_empty |-> fill_head_valid_r);
  a_one_lock : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    lock_hit |-> !lock_pend_r);
  a_bop_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    bop_push |-> !bop_full);
  a_scrub_has_chunk : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    bop_push && bop_in.kind == BOP_SCRUB |-> bop_in.burst[BURST_ADDR_W-1:3] != '0);
  a_stk_pop_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_stk_pop |-> i_stk_valid);
  a_fill_answer_read : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    b_valid_r && b_fill_r |-> from_replay && hit && !fwd && !upd && !wbq_push && !mshr_alloc
                              && (b_req_r.op == OP_READ || b_req_r.op == OP_PREAD));
  a_fill_answer_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    fill_answer |-> !a_lookup && fill_write && !drain);
  a_single_ram_op : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    $onehot0({a_lookup, fill_take, drain}));
  a_flush_done_clean : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_flush_done |-> !dirty_found);

  // Descriptor bursts with a command outstanding, by tag, from the request's
  // handshake to its response (Interface 2.5)
  localparam int ORD_DESC_W = $clog2(ENTRIES + 1);

  logic [ENTRIES:0]                        ord_desc_rd_r;
  logic [ENTRIES:0][BURST_ADDR_W-1:0]      ord_desc_burst_r;
  logic [PF_ENTRIES-1:0]                   ord_pf_rd_r;
  logic [PF_ENTRIES-1:0][BURST_ADDR_W-1:0] ord_pf_burst_r;
  logic [WBQ_ENTRIES-1:0]                  ord_wr_r;
  logic [WBQ_ENTRIES-1:0][BURST_ADDR_W-1:0] ord_wr_burst_r;
  logic                                    ord_issue;
  logic                                    ord_rd_same;
  logic                                    ord_wr_same;

  assign ord_issue = o_ds_valid && i_ds_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      ord_desc_rd_r <= '0;
      ord_pf_rd_r   <= '0;
      ord_wr_r      <= '0;
    end else begin
      if (i_rsp_valid && i_rsp.tag.kind == TAG_DESC && i_rsp.write) begin
        ord_wr_r[WBQ_IDX_W'(i_rsp.tag.index)] <= 1'b0;
      end
      if (i_rsp_valid && i_rsp.tag.kind == TAG_DESC && !i_rsp.write) begin
        ord_desc_rd_r[ORD_DESC_W'(i_rsp.tag.index)] <= 1'b0;
      end
      if (i_rsp_valid && i_rsp.tag.kind == TAG_PF && !i_rsp.write) begin
        ord_pf_rd_r[PF_IDX_W'(i_rsp.tag.index)] <= 1'b0;
      end
      if (ord_issue && o_ds_req.write) begin
        ord_wr_r[WBQ_IDX_W'(o_ds_req.tag.index)]       <= 1'b1;
        ord_wr_burst_r[WBQ_IDX_W'(o_ds_req.tag.index)] <= o_ds_req.burst;
      end
      if (ord_issue && !o_ds_req.write && o_ds_req.tag.kind == TAG_DESC) begin
        ord_desc_rd_r[ORD_DESC_W'(o_ds_req.tag.index)]    <= 1'b1;
        ord_desc_burst_r[ORD_DESC_W'(o_ds_req.tag.index)] <= o_ds_req.burst;
      end
      if (ord_issue && !o_ds_req.write && o_ds_req.tag.kind == TAG_PF) begin
        ord_pf_rd_r[PF_IDX_W'(o_ds_req.tag.index)]    <= 1'b1;
        ord_pf_burst_r[PF_IDX_W'(o_ds_req.tag.index)] <= o_ds_req.burst;
      end
    end
  end

  always_comb begin
    ord_rd_same = 1'b0;
    ord_wr_same = 1'b0;
    for (int k = 0; k <= ENTRIES; k++) begin
      if (ord_desc_rd_r[k] && ord_desc_burst_r[k] == o_ds_req.burst) begin
        ord_rd_same = 1'b1;
      end
    end
    for (int k = 0; k < PF_ENTRIES; k++) begin
      if (ord_pf_rd_r[k] && ord_pf_burst_r[k] == o_ds_req.burst) begin
        ord_rd_same = 1'b1;
      end
    end
    for (int k = 0; k < WBQ_ENTRIES; k++) begin
      if (ord_wr_r[k] && ord_wr_burst_r[k] == o_ds_req.burst) begin
        ord_wr_same = 1'b1;
      end
    end
  end

  a_ds_write_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    ord_issue && o_ds_req.write |-> !ord_rd_same && !ord_wr_same);
  a_ds_read_after_write : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    ord_issue && !o_ds_req.write |-> !ord_wr_same);

  // A taken chunk was on offer, and the pop removes that chunk
  a_take_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    take |-> offer_valid && offer_chunk != '0);
  a_pop_is_take : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_stk_pop |-> i_stk_valid && i_stk_chunk == take_chunk_r);

  // No chunk is handed out twice: back-to-back takes get distinct chunks, and
  // a chunk placed in a descriptor is off the offer until it is freed again
  a_take_distinct : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    take && take_pend_r |-> offer_chunk != take_chunk_r);
  a_taken_off_offer : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    take_pend_r |=> !(i_stk_valid && i_stk_chunk == $past(take_chunk_r))
                    && !(i_stk_next_valid && i_stk_next_chunk == $past(take_chunk_r)));
`endif

endmodule
