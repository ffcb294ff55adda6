// ============================================================================
// mcc_dc_cmp.sv : descriptor cache compare stage and miss handling
// ============================================================================

module mcc_dc_cmp
  import mcc_pkg::*;
  import mcc_dc_pkg::*;
#(
  parameter int  SET_W       = 8,
  parameter int  ENTRIES     = 136,
  parameter int  WBQ_ENTRIES = 4,
  localparam int TAG_W       = SEG_W - SET_W,
  localparam int HALF_W      = DESC_W / 2,
  localparam int WAY_W       = $clog2(DESC_WAYS),
  localparam int ENT_W       = $clog2(ENTRIES),
  localparam int ENT_CNT_W   = $clog2(ENTRIES + 1),
  localparam int WBQ_CNT_W   = $clog2(WBQ_ENTRIES + 1)
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_clear,

  // Compare-stage registers
  input  logic                             i_b_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_req_t                        i_b_req,  // the segment and operation only
  /* verilator lint_on UNUSEDSIGNAL */
  input  src_e                             i_b_src,
  input  logic [ENT_W-1:0]                 i_b_mshr,
  input  logic                             i_b_fill,
  input  logic [WAY_W-1:0]                 i_b_fill_way,
  input  desc_t                            i_b_carry_desc,
  input  logic                             i_b_wb_hit,
  input  logic [WAY_W-1:0]                 i_b_flush_way,
  input  logic [SET_W-1:0]                 i_b_set,

  // RAM reads, the set's entry state and the forwarded copies
  input  logic [DESC_WAYS-1:0][TAG_W-1:0]  i_tag_rd,
  input  logic [DESC_WAYS-1:0][HALF_W-1:0] i_data_lo,
  input  logic [DESC_WAYS-1:0][HALF_W-1:0] i_data_hi,
  input  logic [DESC_WAYS-1:0]             i_valid_row,
  input  logic [DESC_WAYS-1:0]             i_dirty_row,
  input  logic [DESC_WAYS-1:0]             i_bad_row,
  input  logic [DESC_WAYS-1:0]             i_allowed,
  input  logic [DESC_WAYS-2:0]             i_plru_row,
  input  logic                             i_fwd,
  input  desc_t                            i_fwd_desc,
  input  desc_t                            i_wb_desc,

  // MSHRs, held misses, write-back room, mark and prefetch entries
  input  logic                             i_mshr_look_hit,
  input  logic [ENT_W-1:0]                 i_mshr_look_id,
  input  logic                             i_mshr_look_locked,
  input  logic [ENT_W-1:0]                 i_mshr_free_id,
  input  logic [ENT_CNT_W-1:0]             i_mshr_free_count,
  input  logic [ENT_CNT_W-1:0]             i_mshr_active_count,
  input  logic                             i_hold_valid,
  input  logic [ENT_W-1:0]                 i_hold_id,
  input  logic [SET_W-1:0]                 i_hold_set,
  input  logic [WBQ_CNT_W-1:0]             i_wbq_free_count,
  input  logic                             i_mark_block,
  input  logic [SEG_W-1:0]                 i_mark_block_seg,
  input  logic                             i_pf_look_hit,

  // Match, descriptor and victim
  output logic                             o_hit,
  output logic [WAY_W-1:0]                 o_hit_way,
  output logic [WAY_W-1:0]                 o_way_sel,
  output desc_t                            o_desc,
  output logic [WAY_W-1:0]                 o_victim,
  output logic                             o_entry_bad,

  // Source and lookup outcome
  output logic                             o_host_op,
  output logic                             o_from_flush,
  output logic                             o_from_replay,
  output logic                             o_from_mark,
  output logic                             o_is_done,
  output logic                             o_do_hit,
  output logic                             o_lock_hit,
  output logic                             o_hold_hit,
  output logic                             o_promote,
  output logic                             o_miss,
  output logic                             o_hold_take,
  output logic                             o_hold_dirty,

  // Victim and flush write-back
  output logic                             o_wbq_push,
  output logic [SEG_W-1:0]                 o_wbq_push_seg,
  output desc_t                            o_wbq_push_desc,

  // MSHR events
  output logic                             o_mshr_alloc,
  output logic [ENT_W-1:0]                 o_mshr_alloc_id,
  output logic                             o_mshr_alloc_new,
  output logic                             o_mshr_alloc_hold,
  output logic                             o_mshr_alloc_hit,
  output logic [WAY_W-1:0]                 o_mshr_alloc_way,
  output logic                             o_mshr_alloc_locked,
  output logic                             o_mshr_append,
  output logic [ENT_W-1:0]                 o_mshr_append_id,
  output logic                             o_mshr_lock,
  output logic                             o_mshr_unlock,
  output logic                             o_replay_done,
  output logic                             o_replay_block
);

  // ==========================================================================
  // Way select and forwarding
  // ==========================================================================

  logic [TAG_W-1:0]          b_tag;
  logic [DESC_WAYS-1:0]      way_match;
  logic                      hit;
  logic [WAY_W-1:0]          hit_way;
  desc_t                     desc_cur;
  logic                      host_op;
  logic                      from_flush;
  logic                      from_replay;
  logic                      from_promote;
  logic                      from_mark;
  logic                      is_done;
  logic                      merge;
  logic                      do_hit;
  logic                      promote;
  logic                      miss;
  logic                      want_fill;
  logic                      fill_ready;
  logic                      hold;
  logic                      hold_hit;
  logic                      hold_back;
  logic                      hold_take;
  logic                      hold_pass;
  logic                      hold_dirty_r;
  logic                      hold_dirty_nxt;
  logic                      lock_hit;
  logic [WAY_W-1:0]          victim;
  logic                      victim_dirty;
  logic [WAY_W-1:0]          way_sel;
  logic [TAG_W-1:0]          sel_tag;
  logic [TAG_W-1:0]          victim_tag;
  desc_t                     victim_desc;

  assign b_tag        = i_b_req.seg[SEG_W-1:SET_W];
  assign host_op      = is_host_op(i_b_req.op);
  assign from_flush   = (i_b_src == SRC_FLUSH);
  assign from_replay  = (i_b_src == SRC_REPLAY);
  assign from_promote = (i_b_src == SRC_PROMOTE);
  assign from_mark    = (i_b_src == SRC_MARK);
  assign is_done      = (i_b_req.op == OP_RECOMP_DONE) && !from_flush && !from_replay;

  mcc_dc_select #(
    .SET_W (SET_W)
  ) u_select (
    .i_tag_rd      (i_tag_rd),
    .i_data_lo     (i_data_lo),
    .i_data_hi     (i_data_hi),
    .i_valid       (i_valid_row),
    .i_tag         (b_tag),
    .i_flush       (from_flush),
    .i_flush_way   (i_b_flush_way),
    .i_fwd         (i_fwd),
    .i_fwd_desc    (i_fwd_desc),
    .i_wb_hit      (i_b_wb_hit),
    .i_wb_desc     (i_wb_desc),
    .i_fill        (i_b_fill),
    .i_fill_way    (i_b_fill_way),
    .i_fill_desc   (i_b_carry_desc),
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

  assign victim       = pick_victim(i_allowed, i_valid_row, i_plru_row);
  assign victim_dirty = i_valid_row[victim] && i_dirty_row[victim];

  // ==========================================================================
  // Lookup outcome
  // ==========================================================================

  // A miss without a free MSHR, a write-back entry or a victim way is held in
  // an entry of its own that later lookups of the segment merge into, so hits
  // to other segments pass it. Held misses start their fills in the order
  // they were held, and a new miss waits behind them.
  assign merge      = i_b_valid && !from_flush && !is_done && !from_replay && !from_promote
                    && !from_mark && i_mshr_look_hit;
  assign do_hit     = i_b_valid && !from_flush && !from_promote && !from_mark && !merge && hit;
  assign hold_hit   = i_b_valid && from_promote && hit;
  assign want_fill  = i_b_valid && !from_flush && !from_mark && !merge && !hit && !is_done;
  assign fill_ready = from_promote ? (!victim_dirty || i_wbq_free_count != '0)
                    : ((32'(i_mshr_active_count) < MSHRS) && (i_allowed != '0)
                        && (!victim_dirty || i_wbq_free_count != '0) && (!i_hold_valid || hold_pass)
                        && !(i_mark_block && i_b_req.seg == i_mark_block_seg));
  // A new miss passes the held misses only while the oldest of them waits
  // for a write-back entry alone and none is free. The new miss then needs
  // none (its victim is clean), it is in another set, and it leaves an MSHR
  // for the held miss, which still starts as soon as an entry frees. The
  // test stays off the victim choice, which is the compare stage's latest path.
  assign hold_pass  = hold_dirty_r && (i_wbq_free_count == '0) && (i_b_set != i_hold_set)
                    && (32'(i_mshr_active_count) + 1 < MSHRS);
  assign promote    = want_fill && fill_ready && i_pf_look_hit;
  assign miss       = want_fill && fill_ready && !i_pf_look_hit;
  assign hold       = want_fill && !fill_ready && !from_promote;
  assign lock_hit   = do_hit && (i_b_req.op == OP_RECOMP_LOCK);

  // A held miss leaves the held order once its try starts the fill or finds
  // the segment cached, and stays at its head when the victim needs a
  // write-back entry that is not free
  assign hold_back  = want_fill && !fill_ready && from_promote;
  assign hold_take  = i_b_valid && from_promote && !hold_back;

  always_comb begin
    hold_dirty_nxt = hold_dirty_r;
    if (hold_take) begin
      hold_dirty_nxt = 1'b0;
    end else if (hold_back) begin
      hold_dirty_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_dirty_r <= 1'b0;
    end else begin
      hold_dirty_r <= hold_dirty_nxt;
    end
  end

  // ==========================================================================
  // Victim and flush write-back, MSHR events
  // ==========================================================================

  assign o_wbq_push      = (from_flush && i_b_valid && i_valid_row[way_sel] && i_dirty_row[way_sel])
                         || ((miss || promote) && victim_dirty);
  assign o_wbq_push_seg  = from_flush ? {sel_tag, i_b_set} : {victim_tag, i_b_set};
  assign o_wbq_push_desc = from_flush ? desc_cur : victim_desc;

  assign o_mshr_alloc        = miss || promote || hold || hold_hit || (lock_hit && !from_replay);
  assign o_mshr_alloc_id     = from_promote ? i_b_mshr : i_mshr_free_id;
  assign o_mshr_alloc_new    = !from_promote;
  assign o_mshr_alloc_hold   = hold;
  assign o_mshr_alloc_hit    = hold_hit;
  assign o_mshr_alloc_way    = (lock_hit || hold_hit) ? hit_way : victim;
  assign o_mshr_alloc_locked = lock_hit;
  assign o_mshr_append       = merge || ((miss || promote || hold) && !from_promote);
  assign o_mshr_append_id    = merge ? i_mshr_look_id : i_mshr_free_id;
  assign o_mshr_lock         = lock_hit && from_replay;
  assign o_mshr_unlock       = is_done && do_hit;
  assign o_replay_done       = do_hit && from_replay && (i_b_req.op != OP_RECOMP_LOCK);
  assign o_replay_block      = i_b_valid && from_replay && (i_b_req.op == OP_RECOMP_LOCK);

  assign o_hit          = hit;
  assign o_hit_way      = hit_way;
  assign o_way_sel      = way_sel;
  assign o_desc         = desc_cur;
  assign o_victim       = victim;
  assign o_entry_bad    = i_bad_row[hit_way];
  assign o_host_op      = host_op;
  assign o_from_flush   = from_flush;
  assign o_from_replay  = from_replay;
  assign o_from_mark    = from_mark;
  assign o_is_done      = is_done;
  assign o_do_hit       = do_hit;
  assign o_lock_hit     = lock_hit;
  assign o_hold_hit     = hold_hit;
  assign o_promote      = promote;
  assign o_miss         = miss;
  assign o_hold_take    = hold_take;
  assign o_hold_dirty   = hold_dirty_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_way_per_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_b_valid |-> $onehot0(way_match));
  a_victim_exists : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    miss || promote |-> i_allowed != '0);
  a_held_fill_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_b_valid && from_promote && !hit |-> (32'(i_mshr_active_count) < MSHRS));
  a_held_back_dirty : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    hold_back |-> victim_dirty && (i_wbq_free_count == '0) && i_hold_valid
                  && (i_hold_id == i_b_mshr));
  a_held_take_head : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    hold_take |-> i_hold_valid && (i_hold_id == i_b_mshr));
  a_entry_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_mshr_alloc && o_mshr_alloc_new |-> i_mshr_free_count != '0);
  a_dirty_never_dropped : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (miss || promote) && i_valid_row[victim] && i_dirty_row[victim] |-> o_wbq_push);
  a_replay_hits : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_b_valid && (from_replay || is_done) |-> hit);
  a_done_locked : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    is_done && i_b_valid |-> i_mshr_look_hit && i_mshr_look_locked);
`endif

endmodule
