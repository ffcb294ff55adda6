// ============================================================================
// mcc_dc_update.sv : descriptor cache placement, update and forwarding
// ============================================================================

module mcc_dc_update
  import mcc_pkg::*;
#(
  parameter int  WB_ENTRIES = 16,
  parameter int  Q_CNT_W    = 3,
  localparam int WB_IDX_W   = $clog2(WB_ENTRIES),
  localparam int WB_CNT_W   = $clog2(WB_ENTRIES + 1)
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_clear,

  // Compare stage
  input  logic                       i_valid,
  input  pipe_req_t                  i_req,
  input  desc_t                      i_carry_desc,
  input  logic                       i_wb_hit,
  input  logic [WB_IDX_W-1:0]        i_wb_idx,
  input  desc_t                      i_desc,
  input  logic                       i_hit,
  input  logic                       i_do_hit,
  input  logic                       i_entry_bad,
  input  logic                       i_is_done,
  input  logic                       i_from_mark,
  input  desc_t                      i_mark_desc,

  // Offered free chunks and the pop a cycle after the take
  input  logic                       i_stk_valid,
  input  logic [CHUNK_W-1:0]         i_stk_chunk,
  input  logic                       i_stk_next_valid,
  input  logic [CHUNK_W-1:0]         i_stk_next_chunk,
  output logic                       o_stk_pop,

  // Hit outcome
  output logic                       o_good_hit,
  output logic                       o_mark_cmp,
  output logic                       o_mark_upd,
  output logic                       o_upd,
  output logic [LINES_PER_SEG-1:0][2:0] o_upd_code,
  output logic [TAIL_W-1:0]          o_upd_tail,
  output logic                       o_set_dirty,
  output logic                       o_clear_bad,
  output logic                       o_rc_write,
  output logic [CHUNKS_PER_SEG-1:0]  o_free_mask,
  output logic                       o_free_push,
  output logic                       o_dealloc_done,
  output mask_mode_e                 o_mask_mode,
  output logic [SBURST_W-1:0]        o_mask_sburst,

  // Burst-op queue
  output logic                       o_bop_push,
  output burst_op_t                  o_bop_in,
  output logic                       o_bop_valid,
  output burst_op_t                  o_bop,
  output logic [Q_CNT_W-1:0]         o_bop_count,

  // Forwarded copy and write buffer update
  output logic                       o_fwd,
  output logic                       o_fwd_valid,
  output logic [WB_IDX_W-1:0]        o_fwd_idx,
  output desc_t                      o_fwd_desc,
  input  logic [WB_IDX_W-1:0]        i_wb_free_idx,
  input  logic [WB_CNT_W-1:0]        i_wb_count,
  output logic                       o_wb_upd_alloc,
  output logic [WB_IDX_W-1:0]        o_wb_upd_idx
);

  // ==========================================================================
  // Placement
  // ==========================================================================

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
    .i_desc        (i_desc),
    .i_req         (i_req),
    .i_stk_valid   (offer_valid),
    .i_stk_chunk   (offer_chunk),
    .o_bop_valid   (place_bop_valid),
    .o_bop         (place_bop),
    .o_changed     (place_changed),
    .o_desc        (place_desc),
    .o_stk_pop     (place_pop),
    .o_rc_write    (place_rc_write),
    .o_free_mask   (place_free),
    .o_mask_mode   (place_mask_mode),
    .o_mask_sburst (place_mask_sburst)
  );

  // ==========================================================================
  // Outcome of a hit
  // ==========================================================================

  logic                      good_hit;
  logic                      mark_cmp;
  logic                      mark_upd;
  logic                      upd;
  desc_t                     upd_desc;

  assign good_hit    = i_do_hit && !i_entry_bad;
  assign mark_cmp    = i_valid && i_from_mark;
  assign mark_upd    = mark_cmp && i_hit && !i_entry_bad;
  assign upd         = i_is_done ? i_do_hit
                     : (good_hit && place_changed)
                       || (i_do_hit && i_entry_bad && i_req.op == OP_DEALLOC)
                       || mark_upd;
  assign upd_desc    = i_is_done ? i_carry_desc : (mark_upd ? i_mark_desc : place_desc);
  assign o_set_dirty = upd || (good_hit && i_req.op == OP_DESC_FIX);

  // A bad flag is cleared by every hit of a deallocate or an install, because
  // clearing a flag that is already clear changes nothing, which keeps the
  // placement result off the flag's enable
  assign o_clear_bad = i_do_hit && (i_is_done || i_req.op == OP_DEALLOC);

  assign o_good_hit    = good_hit;
  assign o_mark_cmp    = mark_cmp;
  assign o_mark_upd    = mark_upd;
  assign o_upd         = upd;
  assign o_upd_code    = upd_desc.code;
  assign o_upd_tail    = upd_desc.tail;
  assign o_rc_write    = place_rc_write;
  assign o_free_mask   = place_free;
  assign o_mask_mode   = place_mask_mode;
  assign o_mask_sburst = place_mask_sburst;

  // Chunk take, popped from the stack a cycle later
  assign take = good_hit && place_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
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

  // Chunks of a segment that became empty, and every deallocate in order
  // behind them
  assign o_dealloc_done = i_do_hit && (i_req.op == OP_DEALLOC);
  assign o_free_push    = (good_hit && (place_free != '0)) || o_dealloc_done;

  // ==========================================================================
  // Burst operation
  // ==========================================================================

  logic                      bop_push;
  burst_op_t                 bop_in;
  logic                      bop_valid_r;
  burst_op_t                 bop_r;

  always_comb begin
    bop_push = i_do_hit && place_bop_valid;
    bop_in   = place_bop;
    if (i_entry_bad) begin
      bop_in        = '0;
      bop_in.kind   = BOP_ERROR;
      bop_in.slot   = i_req.slot;
      bop_in.age    = i_req.age;
    end
  end

  // The burst check takes the result in every cycle, so one register holds
  // it for one cycle. It loads in every cycle and is read only while valid,
  // so the late hit drives no enable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bop_valid_r <= 1'b0;
    end else begin
      bop_valid_r <= bop_push;
    end
  end

  always_ff @(posedge i_clk) begin
    bop_r <= bop_in;
  end

  assign o_bop_valid = bop_valid_r;
  assign o_bop       = bop_r;
  assign o_bop_count = Q_CNT_W'(bop_valid_r);
  assign o_bop_push  = bop_push;
  assign o_bop_in    = bop_in;

  // ==========================================================================
  // Write buffer update and forwarding
  // ==========================================================================

  logic                      fwd;
  logic                      fwd_valid_r;
  logic [SEG_W-1:0]          fwd_seg_r;
  logic [WB_IDX_W-1:0]       fwd_idx_r;
  desc_t                     fwd_desc_r;
  logic                      wb_upd_alloc;
  logic [WB_IDX_W-1:0]       wb_upd_idx;

  assign fwd = fwd_valid_r && (fwd_seg_r == i_req.seg);

  assign wb_upd_alloc = !fwd && !i_wb_hit;
  assign wb_upd_idx   = fwd ? fwd_idx_r : (i_wb_hit ? i_wb_idx : i_wb_free_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= upd;
    end
  end

  // The forwarded copy loads every cycle, because it is read only while
  // fwd_valid_r is set, so the late update decision drives no enables. It is
  // also the write buffer's RAM write of the update, a cycle after it.
  always_ff @(posedge i_clk) begin
    fwd_seg_r  <= i_req.seg;
    fwd_idx_r  <= wb_upd_idx;
    fwd_desc_r <= upd_desc;
  end

  assign o_fwd          = fwd;
  assign o_fwd_valid    = fwd_valid_r;
  assign o_fwd_idx      = fwd_idx_r;
  assign o_fwd_desc     = fwd_desc_r;
  assign o_wb_upd_alloc = wb_upd_alloc;
  assign o_wb_upd_idx   = wb_upd_idx;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_bop_taken : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    bop_push |=> o_bop_valid && o_bop == $past(bop_in));
  a_scrub_has_chunk : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    bop_push && bop_in.kind == BOP_SCRUB |-> bop_in.burst[BURST_ADDR_W-1:3] != '0);
  a_wb_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    upd && wb_upd_alloc |-> i_wb_count != WB_CNT_W'(WB_ENTRIES));
  a_stk_pop_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_stk_pop |-> i_stk_valid);

  // A taken chunk was on offer, and the pop removes that chunk
  a_take_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    take |-> offer_valid && offer_chunk != '0);
  a_pop_is_take : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_stk_pop |-> i_stk_valid && i_stk_chunk == take_chunk_r);

  // No chunk is handed out twice: back-to-back takes get distinct chunks, and
  // a chunk placed in a descriptor is off the offer until it is freed again
  a_take_distinct : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    take && take_pend_r |-> offer_chunk != take_chunk_r);
  a_taken_off_offer : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    take_pend_r |=> !(i_stk_valid && i_stk_chunk == $past(take_chunk_r))
                    && !(i_stk_next_valid && i_stk_next_chunk == $past(take_chunk_r)));
`endif

endmodule
