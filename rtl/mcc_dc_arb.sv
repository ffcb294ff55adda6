// ============================================================================
// mcc_dc_arb.sv : descriptor cache fill queue and arbitration stage
// ============================================================================

module mcc_dc_arb
  import mcc_pkg::*;
  import mcc_dc_pkg::*;
#(
  parameter int  SET_W       = 8,
  parameter int  ENTRIES     = 136,
  parameter int  WB_ENTRIES  = 16,
  parameter int  WB_HIGH     = 8,
  parameter int  FILLQ_DEPTH = 4,
  parameter int  FREEQ_DEPTH = 4,
  parameter int  WBQ_ENTRIES = 4,
  parameter int  Q_CNT_W     = 3,
  localparam int BG_PORTS    = 2,
  localparam int WAY_W       = $clog2(DESC_WAYS),
  localparam int ENT_W       = $clog2(ENTRIES),
  localparam int ENT_CNT_W   = $clog2(ENTRIES + 1),
  localparam int WB_IDX_W    = $clog2(WB_ENTRIES),
  localparam int WB_CNT_W    = $clog2(WB_ENTRIES + 1),
  localparam int WBQ_CNT_W   = $clog2(WBQ_ENTRIES + 1),
  localparam int PF_IDX_W    = $clog2(PF_ENTRIES),
  localparam int MARK_ID     = ENTRIES,
  localparam int PORTS       = BG_PORTS + 1,
  localparam int PORT_REQ    = 0,
  localparam int PORT_BG     = 1
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_clear,
  input  logic [AGE_W-1:0]           i_now,

  // Descriptor responses
  input  logic                       i_rsp_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ds_rsp_t                    i_rsp,  // burst and corrected-device fields are for the codec
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [DS_DATA_W-1:0]       i_rsp_data,

  // Segment and way of the entry that enters the fill head
  output logic [ENT_W-1:0]           o_fill_next_id,
  input  logic [SEG_W-1:0]           i_pf_load_seg,
  input  logic [SEG_W-1:0]           i_mshr_load_seg,
  input  logic [WAY_W-1:0]           i_mshr_load_way,

  // Fill head: its prefetch entry, MSHR, set rows and mark
  input  logic                       i_pf_info_promoted,
  input  logic                       i_pf_info_stale,
  input  logic [ENT_W-1:0]           i_pf_info_mshr,
  input  logic [WAY_W-1:0]           i_mshr_info_way,
  input  pipe_req_t                  i_fill_head_req,
  input  logic [DESC_WAYS-1:0]       i_fill_valid_row,
  input  logic [DESC_WAYS-1:0]       i_fill_dirty_row,
  input  logic [DESC_WAYS-1:0]       i_fill_allowed,
  input  logic [DESC_WAYS-2:0]       i_fill_plru_row,
  input  logic                       i_mark_fill_apply,
  input  desc_t                      i_mark_fill_desc,

  // Fill head and its outcome
  output logic [PF_IDX_W-1:0]        o_fill_pf_id,
  output logic                       o_fill_head_bad,
  output desc_t                      o_fill_head_desc,
  output desc_t                      o_fill_desc,
  output logic                       o_fill_empty,
  output logic                       o_fill_demand,
  output logic [ENT_W-1:0]           o_fill_mshr_id,
  output logic [SEG_W-1:0]           o_fill_seg,
  output logic [SET_W-1:0]           o_fill_set,
  output logic [WAY_W-1:0]           o_fill_way,
  output logic                       o_fill_take,
  output logic                       o_fill_write,
  output logic                       o_fill_mshr_go,
  output logic                       o_fill_answer,
  output logic                       o_mark_rd_data,
  output logic                       o_pf_done,

  // Error record of a bad demand fill
  input  logic [BURST_ADDR_W-1:0]    i_desc_base,
  input  logic                       i_err_full,
  output logic                       o_err_push,
  output err_rec_t                   o_err_rec,

  // Requesters
  input  logic                       i_req_valid,
  output logic                       o_req_ready,
  input  pipe_req_t                  i_req,
  output logic                       o_write_room,
  input  logic [BG_PORTS-1:0]        i_bg_valid,
  output logic [BG_PORTS-1:0]        o_bg_ready,
  input  pipe_req_t [BG_PORTS-1:0]   i_bg_req,
  input  desc_t                      i_bg_desc,
  input  logic                       i_mark_look_valid,
  input  logic [SEG_W-1:0]           i_mark_look_seg,
  input  logic [AGE_W-1:0]           i_mark_look_age,
  input  logic                       i_mark_push_valid,
  input  logic                       i_mark_block,
  input  logic [SEG_W-1:0]           i_mark_block_seg,
  input  logic                       i_flush_grant,
  input  logic [SET_W-1:0]           i_flush_set,
  input  logic [WAY_W-1:0]           i_flush_way,
  input  logic                       i_flush_block,
  input  logic                       i_flush_active,
  input  logic                       i_replay_valid,
  input  logic [ENT_W-1:0]           i_replay_id,
  input  pipe_req_t                  i_replay_req,
  input  logic                       i_hold_valid,
  input  logic [ENT_W-1:0]           i_hold_id,
  input  logic [SEG_W-1:0]           i_hold_seg,
  input  logic [AGE_W-1:0]           i_hold_age,
  input  logic                       i_hold_dirty,
  input  logic [DESC_WAYS-1:0]       i_hold_allowed,

  // Room downstream of the compare stage
  input  logic [ENT_CNT_W-1:0]       i_mshr_free_count,
  input  logic [ENT_CNT_W-1:0]       i_mshr_active_count,
  input  logic [WBQ_CNT_W-1:0]       i_wbq_free_count,
  input  logic [Q_CNT_W-1:0]         i_free_count,
  input  logic [WB_CNT_W-1:0]        i_wb_count,
  input  logic                       i_wb_look_hit,
  input  logic [WB_IDX_W-1:0]        i_wb_look_idx,
  input  logic                       i_wb_drain_valid,

  // Grants, the RAM port and the write buffer drain
  output logic                       o_grant_mark,
  output logic                       o_grant_flush,
  output logic                       o_grant_replay,
  output logic                       o_recomp_lock,
  output logic                       o_lookup,
  output logic [DC_LOOK_SRCS-1:0]    o_look_sel,
  output logic [DC_LOOK_SRCS-1:0][SEG_W-1:0] o_look_segs,
  output logic [SET_W-1:0]           o_lookup_set,
  output logic                       o_drain,

  // Compare-stage registers
  output logic                       o_b_valid,
  output pipe_req_t                  o_b_req,
  output src_e                       o_b_src,
  output logic [ENT_W-1:0]           o_b_mshr,
  output desc_t                      o_b_carry_desc,
  output logic                       o_b_fill,
  output logic [WAY_W-1:0]           o_b_fill_way,
  output logic                       o_b_wb_hit,
  output logic [WB_IDX_W-1:0]        o_b_wb_idx,
  output logic [WAY_W-1:0]           o_b_flush_way,
  output logic [SET_W-1:0]           o_b_set,
  output logic [2**SET_W-1:0]        o_b_set_hot
);

  localparam int OP_CODES = 2 ** $bits(pipe_op_e);

  // Operations that may take a write-buffer or free-queue entry
  function automatic logic needs_room(input pipe_op_e op);
    needs_room = (op == OP_WRITE || op == OP_PWRITE || op == OP_DEALLOC
                  || op == OP_RECOMP_DONE);
  endfunction

  // ==========================================================================
  // Fill queue: responses are never back-pressured, and fills take the
  // arbitration stage ahead of everything, so four entries cannot overflow
  // ==========================================================================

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
    .i_rst_n (i_rst_n && !i_clear),
    .i_push  (fill_push && !fill_bypass),
    .i_data  (fill_in),
    .o_full  (fill_body_full),
    .i_pop   (fill_load && !fill_body_empty),
    .o_data  (fill_body_head),
    .o_empty (fill_body_empty),
    .o_count (fill_body_count)
  );

  // Segment of a prefetch fill from its entry, of a demand fill from its MSHR
  assign fill_next_seg  = fill_next.pf ? i_pf_load_seg : i_mshr_load_seg;
  assign o_fill_next_id = ENT_W'(fill_next.id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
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
      fill_head_way_r <= i_mshr_load_way;
    end
  end

  assign fill_head  = fill_head_r;
  assign fill_empty = !fill_head_valid_r;
  assign fill_full  = fill_head_valid_r && fill_body_full;

  // ==========================================================================
  // Fill resolution
  // ==========================================================================

  logic                      fill_demand;
  logic [ENT_W-1:0]          fill_mshr_id;
  logic [SEG_W-1:0]          fill_seg;
  logic [SET_W-1:0]          fill_set;
  logic [DESC_WAYS-1:0]      fill_clean;
  logic [WAY_W-1:0]          fill_way;
  logic                      fill_defer;
  logic                      fill_own;
  logic                      fill_write;
  logic                      fill_take;
  logic                      fill_answer;
  logic                      mark_stall;
  logic                      b_valid_r;
  pipe_req_t                 b_req_r;
  logic [SET_W-1:0]          b_set;

  assign b_set        = b_req_r.seg[SET_W-1:0];

  assign fill_demand  = !fill_head.pf || i_pf_info_promoted;
  assign fill_mshr_id = fill_head.pf ? i_pf_info_mshr : ENT_W'(fill_head.id);
  // A promoted prefetch fill's MSHR has the prefetch entry's segment
  assign fill_seg     = fill_head_seg_r;
  assign fill_set     = fill_seg[SET_W-1:0];
  assign fill_clean   = i_fill_allowed & ~i_fill_dirty_row;
  assign fill_way     = !fill_demand ? pick_victim(fill_clean, i_fill_valid_row, i_fill_plru_row)
                      : (fill_head.pf ? i_mshr_info_way : fill_head_way_r);

  // A prefetch fill picks its way here, so the compare stage must not be in the same set
  assign fill_defer   = !fill_empty && !fill_demand && b_valid_r && (b_set == fill_set);
  assign fill_pop     = !fill_empty && !fill_defer;

  // The mark's own read is not installed, and a prefetch of a segment whose
  // mark is being written back, or that a mark found in flight, is dropped
  assign fill_own       = !fill_head.pf && (32'(fill_head.id) == MARK_ID);
  assign o_mark_rd_data = fill_pop && fill_own;
  assign fill_take      = fill_pop && !fill_own;
  assign fill_write     = fill_pop && !fill_own
                        && (fill_demand
                            || (!fill_head.bad && (fill_clean != '0) && !i_pf_info_stale
                                && !(i_mark_block && fill_seg == i_mark_block_seg)));
  assign o_fill_mshr_go = fill_pop && fill_demand && !fill_own;

  // A demand fill also answers the first read waiting on it. That read goes
  // to the compare stage with the filled way and descriptor, so it takes no
  // lookup cycle of its own and the RAM port stays with the fill. Writes and
  // background operations replay by lookup, because placement forwards only
  // from the update stage and the write buffer.
  assign fill_answer  = o_fill_mshr_go && !mark_stall
                      && (i_fill_head_req.op == OP_READ || i_fill_head_req.op == OP_PREAD);
  assign o_pf_done    = fill_pop && fill_head.pf;

  assign o_fill_pf_id     = PF_IDX_W'(fill_head.id);
  assign o_fill_head_bad  = fill_head.bad;
  assign o_fill_head_desc = fill_head.desc;
  assign o_fill_desc    = DESC_W'(i_mark_fill_apply ? i_mark_fill_desc : fill_head.desc);
  assign o_fill_empty   = fill_empty;
  assign o_fill_demand  = fill_demand;
  assign o_fill_mshr_id = fill_mshr_id;
  assign o_fill_seg     = fill_seg;
  assign o_fill_set     = fill_set;
  assign o_fill_way     = fill_way;
  assign o_fill_take    = fill_take;
  assign o_fill_write   = fill_write;
  assign o_fill_answer  = fill_answer;

  // Error record once per uncorrectable demand fill; the host lines that
  // then get SLVERR are logged by the tracker pool. The record is formed two
  // cycles after the fill from a registered segment, off the fill queue's
  // read path, and its address sum has a cycle of its own.
  logic                      err_fill_r;
  logic [SEG_W-1:0]          err_seg_r;
  logic [BURST_ADDR_W-1:0]   err_base_r;
  logic                      err_push_r;
  logic [SEG_W-1:0]          err_host_r;
  logic [BURST_ADDR_W-1:0]   err_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      err_fill_r <= 1'b0;
      err_seg_r  <= '0;
      err_push_r <= 1'b0;
    end else begin
      err_fill_r <= fill_write && fill_demand && fill_head.bad;
      err_seg_r  <= fill_seg;
      err_push_r <= err_fill_r;
    end
  end

  // The table base is registered so that the address sum starts at a register
  always_ff @(posedge i_clk) begin
    err_base_r <= i_desc_base;
    err_host_r <= err_seg_r;
    err_addr_r <= err_base_r + BURST_ADDR_W'(err_seg_r);
  end

  always_comb begin
    o_err_push          = err_push_r && !i_err_full;
    o_err_rec           = '0;
    o_err_rec.kind      = ERR_BAD_DESC;
    o_err_rec.host_addr = {err_host_r, 11'd0};
    o_err_rec.dram_addr = {err_addr_r, 6'd0};
  end

  // ==========================================================================
  // Room for whatever the request may produce
  // ==========================================================================

  logic                      room_free;
  logic                      room_wb;
  logic                      room_entry;
  logic                      room_free_other;
  logic                      room_wb_other;
  logic                      req_reserve;
  logic                      b_takes_room;
  logic [OP_CODES-1:0]       op_room;
  logic [OP_CODES-1:0]       op_room_other;

  // A write of the tracker pool that waits at the input keeps its entry in
  // the write buffer and free queue, so grants ahead of it cannot take the
  // room that was shown for it
  // Only an operation that may update the descriptor takes an entry from the
  // compare stage, so a read or a fill answer there leaves the room as it is
  assign b_takes_room    = b_valid_r && (needs_room(b_req_r.op) || b_req_r.op == OP_POISON_MARK);
  assign req_reserve     = i_req_valid && needs_room(i_req.op);
  assign room_free       = (32'(i_free_count) + 32'(b_takes_room) < FREEQ_DEPTH);
  assign room_wb         = (32'(i_wb_count) + 32'(b_takes_room) < WB_ENTRIES);
  assign room_free_other = (32'(i_free_count) + 32'(b_takes_room) + 32'(req_reserve) < FREEQ_DEPTH);
  assign room_wb_other   = (32'(i_wb_count) + 32'(b_takes_room) + 32'(req_reserve) < WB_ENTRIES);
  assign room_entry      = (32'(i_mshr_free_count) > 32'(b_valid_r));

  always_comb begin
    for (int k = 0; k < OP_CODES; k++) begin
      if (k == int'(OP_WRITE) || k == int'(OP_PWRITE) || k == int'(OP_DEALLOC)) begin
        op_room[k]       = room_free && room_wb;
        op_room_other[k] = room_free_other && room_wb_other;
      end else if (k == int'(OP_RECOMP_DONE)) begin
        op_room[k]       = room_wb;
        op_room_other[k] = room_wb_other;
      end else begin
        op_room[k]       = 1'b1;
        op_room_other[k] = 1'b1;
      end
    end
  end

  logic                      req_ok;
  logic [BG_PORTS-1:0]       bg_ok;
  logic                      bg_last_r;
  logic                      bg_pick;
  src_e                      b_src_r;

  // A held miss is granted when an MSHR and a victim way are free. It needs a
  // write-back entry only when its victim is dirty, which the compare stage
  // finds out, so the first try goes ahead with the write-back queue full. A
  // try that meets a dirty victim and no entry leaves the miss at the head of
  // the held order, and the next try waits for a write-back entry. One try
  // is in flight at a time, because the head leaves only at the compare stage.
  logic                      promote_ok;
  logic                      promote_room;
  logic [SET_W-1:0]          hold_set;

  assign hold_set     = i_hold_seg[SET_W-1:0];
  assign promote_room = (32'(i_mshr_active_count) + 32'(b_valid_r) < MSHRS)
                      && (!i_hold_dirty || (32'(i_wbq_free_count) > 32'(b_valid_r)));
  assign promote_ok   = i_hold_valid && promote_room && !(b_valid_r && b_src_r == SRC_PROMOTE)
                      && !(i_mark_block && i_hold_seg == i_mark_block_seg)
                      && victim_room(i_hold_allowed, b_valid_r && b_set == hold_set);

  always_comb begin
    req_ok = op_room[i_req.op] && room_entry && !i_flush_block;
    for (int p = 0; p < BG_PORTS; p++) begin
      if (i_bg_req[p].op == OP_RECOMP_DONE) begin
        bg_ok[p] = op_room_other[OP_RECOMP_DONE] && !i_flush_block;
      end else begin
        bg_ok[p] = op_room_other[i_bg_req[p].op] && room_entry && !i_flush_block;
      end
    end
  end

  // A replay that waits for write-buffer room stops the grants below it, so
  // that the buffer drains in that cycle. Reads from the tracker pool would
  // otherwise take every cycle, and the list would wait for a free one.
  logic                      replay_wb_wait;

  assign replay_wb_wait = i_replay_valid && !op_room_other[i_replay_req.op] && !room_wb_other;

  // While the buffer shows no room, a drain goes ahead of a tracker-pool
  // request that follows a granted read, so reads in every cycle cannot keep
  // the buffer full. A read after a write or an idle cycle is not delayed.
  logic                      wb_room_r;
  logic                      free_room_r;
  logic                      req_read_last_r;
  logic                      drain_first;

  assign drain_first = !wb_room_r && req_read_last_r && i_wb_drain_valid;

  // ==========================================================================
  // Grants: mark, flush, replay, held miss, background, tracker pool
  // ==========================================================================

  logic                      grant_flush;
  logic                      grant_replay;
  logic                      grant_promote;
  logic                      grant_mark;
  logic [BG_PORTS-1:0]       grant_bg;
  logic                      grant_req;
  logic                      a_lookup;
  pipe_req_t                 a_req;
  src_e                      a_src;

  always_comb begin
    grant_flush   = 1'b0;
    grant_replay  = 1'b0;
    grant_promote = 1'b0;
    grant_mark    = 1'b0;
    grant_bg      = '0;
    grant_req     = 1'b0;
    bg_pick       = 1'b0;
    if (fill_empty && !mark_stall) begin
      if (i_mark_look_valid) begin
        grant_mark = 1'b1;
      end else if (i_flush_grant) begin
        grant_flush = 1'b1;
      end else if (i_replay_valid && op_room_other[i_replay_req.op]) begin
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
      end else if (i_req_valid && req_ok && !drain_first) begin
        grant_req = 1'b1;
      end
    end
  end

  // A mark goes ahead of every lookup but fills. While it waits for room in
  // the write buffer or for the write-back queue, nothing else is granted, so
  // the buffer drains and the compare stage empties.
  assign mark_stall   = (i_mark_look_valid && !room_wb_other) || i_mark_push_valid;

  assign a_lookup     = grant_mark || grant_flush || grant_replay || grant_promote
                      || (grant_bg != '0) || grant_req;
  assign o_req_ready  = grant_req;
  assign o_bg_ready   = grant_bg;

  // ==========================================================================
  // Stamps of waiting offers
  // ==========================================================================

  // A requester holds its stamp unchanged until the offer is taken, and a
  // flush may hold it off past a wrap of the count. The stamp is kept here
  // from the first cycle the offer waits, as a stored stamp is kept.
  logic [PORTS-1:0]             port_valid;
  logic [PORTS-1:0]             port_take;
  logic [PORTS-1:0][AGE_W-1:0]  port_age;
  logic [PORTS-1:0]             port_wait_r;
  logic [PORTS-1:0][AGE_W-1:0]  port_keep_r;
  logic [PORTS-1:0][AGE_W-1:0]  port_kept;

  always_comb begin
    port_valid[PORT_REQ] = i_req_valid;
    port_take[PORT_REQ]  = grant_req;
    port_age[PORT_REQ]   = i_req.age;
    for (int b = 0; b < BG_PORTS; b++) begin
      port_valid[PORT_BG+b] = i_bg_valid[b];
      port_take[PORT_BG+b]  = grant_bg[b];
      port_age[PORT_BG+b]   = i_bg_req[b].age;
    end
    for (int p = 0; p < PORTS; p++) begin
      port_kept[p] = port_wait_r[p] ? port_keep_r[p] : port_age[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_wait_r <= '0;
    end else begin
      port_wait_r <= port_valid & ~port_take;
    end
  end

  // Kept stamps
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      port_keep_r[p] <= age_keep(i_now, port_kept[p]);
    end
  end

  always_comb begin
    a_req     = i_req;
    a_req.age = port_kept[PORT_REQ];
    a_src     = SRC_REQ;
    if (grant_mark) begin
      a_req     = '0;
      a_req.op  = OP_POISON_MARK;
      a_req.seg = i_mark_look_seg;
      a_req.age = i_mark_look_age;
      a_src     = SRC_MARK;
    end else if (grant_flush) begin
      a_req     = '0;
      a_req.seg = SEG_W'(i_flush_set);
      a_src     = SRC_FLUSH;
    end else if (grant_replay) begin
      a_req = i_replay_req;
      a_src = SRC_REPLAY;
    end else if (grant_promote) begin
      a_req     = '0;
      a_req.seg = i_hold_seg;
      a_req.age = i_hold_age;
      a_src     = SRC_PROMOTE;
    end else if (grant_bg != '0) begin
      a_req     = i_bg_req[bg_pick];
      a_req.age = port_kept[PORT_BG+32'(bg_pick)];
      a_src     = SRC_BG;
    end
  end

  assign o_grant_mark   = grant_mark;
  assign o_grant_flush  = grant_flush;
  assign o_grant_replay = grant_replay;
  assign o_recomp_lock  = (grant_bg != '0) && (a_req.op == OP_RECOMP_LOCK);
  assign o_lookup       = a_lookup;

  // The write buffer compares every candidate segment while the grant
  // settles and takes the granted one's result, so its lookup and read
  // address do not wait for the chosen segment
  always_comb begin
    o_look_sel                   = '0;
    o_look_sel[LOOK_MARK]        = grant_mark;
    o_look_sel[LOOK_FLUSH]       = grant_flush;
    o_look_sel[LOOK_REPLAY]      = grant_replay;
    o_look_sel[LOOK_PROMOTE]     = grant_promote;
    o_look_sel[LOOK_BG+:BG_PORTS] = grant_bg;
    o_look_sel[LOOK_REQ]         = grant_req;
    o_look_segs                  = '0;
    o_look_segs[LOOK_MARK]       = i_mark_look_seg;
    o_look_segs[LOOK_FLUSH]      = SEG_W'(i_flush_set);
    o_look_segs[LOOK_REPLAY]     = i_replay_req.seg;
    o_look_segs[LOOK_PROMOTE]    = i_hold_seg;
    for (int p = 0; p < BG_PORTS; p++) begin
      o_look_segs[LOOK_BG+p] = i_bg_req[p].seg;
    end
    o_look_segs[LOOK_REQ]        = i_req.seg;
  end
  assign o_lookup_set   = a_req.seg[SET_W-1:0];

  // Drain the write buffer in a free cycle once it fills up or something
  // waits. A held miss may wait for a way that only the buffer holds.
  assign o_drain = !a_lookup && !fill_take && i_wb_drain_valid
                 && ((32'(i_wb_count) >= WB_HIGH) || i_req_valid || (i_bg_valid != '0)
                     || i_flush_active || i_mark_look_valid || i_hold_valid);

  // ==========================================================================
  // Write room, a cycle ahead
  // ==========================================================================

  // Room shown now is for a write that reaches this stage in the cycle after
  // next. The operation granted now and one grant in the next cycle may each
  // take an entry before it, on top of those counted here, and an entry
  // drained now is free by then. A drained entry that its update keeps
  // belongs to the operation in the compare stage, which took no entry.
  logic [WB_CNT_W:0]         wb_used;
  logic [Q_CNT_W:0]          free_used;
  logic                      a_takes_room;
  logic                      wb_room_nxt;
  logic                      free_room_nxt;

  assign a_takes_room  = a_lookup && (needs_room(a_req.op) || a_req.op == OP_POISON_MARK);
  assign wb_used       = (WB_CNT_W + 1)'(i_wb_count) + (WB_CNT_W + 1)'(b_takes_room)
                       - (WB_CNT_W + 1)'(o_drain);
  assign free_used     = (Q_CNT_W + 1)'(i_free_count) + (Q_CNT_W + 1)'(b_takes_room);
  assign wb_room_nxt   = a_takes_room ? (32'(wb_used) + 2 < WB_ENTRIES)
                                      : (32'(wb_used) + 1 < WB_ENTRIES);
  assign free_room_nxt = a_takes_room ? (32'(free_used) + 2 < FREEQ_DEPTH)
                                      : (32'(free_used) + 1 < FREEQ_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wb_room_r       <= 1'b0;
      free_room_r     <= 1'b0;
      req_read_last_r <= 1'b0;
    end else begin
      wb_room_r       <= wb_room_nxt;
      free_room_r     <= free_room_nxt;
      req_read_last_r <= grant_req && !needs_room(i_req.op);
    end
  end

  assign o_write_room = wb_room_r && free_room_r;

  // ==========================================================================
  // Compare-stage registers
  // ==========================================================================

  logic [ENT_W-1:0]          b_mshr_r;
  desc_t                     b_carry_desc_r;
  logic                      b_fill_r;
  logic [WAY_W-1:0]          b_fill_way_r;
  logic                      b_wb_hit_r;
  logic [WB_IDX_W-1:0]       b_wb_idx_r;
  logic [WAY_W-1:0]          b_flush_way_r;
  logic [2**SET_W-1:0]       b_set_hot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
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
    if (!i_rst_n || i_clear) begin
      b_fill_r <= 1'b0;
    end else begin
      b_fill_r <= fill_answer;
    end
  end

  // The set of the compare stage is also held one-hot, decoded a cycle
  // ahead, so that the entry state's row reads and writes take no decode
  always_ff @(posedge i_clk) begin
    if (a_lookup) begin
      b_set_hot_r <= (2**SET_W)'(1) << a_req.seg[SET_W-1:0];
    end else if (fill_answer) begin
      b_set_hot_r <= (2**SET_W)'(1) << i_fill_head_req.seg[SET_W-1:0];
    end
  end

  // The carried descriptor is a background install or the fill that answers
  always_ff @(posedge i_clk) begin
    if (a_lookup) begin
      b_req_r       <= a_req;
      b_src_r       <= a_src;
      b_mshr_r      <= grant_promote ? i_hold_id : i_replay_id;
      b_wb_hit_r    <= i_wb_look_hit;
      b_wb_idx_r    <= i_wb_look_idx;
      b_flush_way_r <= i_flush_way;
    end else if (fill_answer) begin
      b_req_r       <= i_fill_head_req;
      b_src_r       <= SRC_REPLAY;
      b_mshr_r      <= fill_mshr_id;
      b_wb_hit_r    <= 1'b0;
      b_fill_way_r  <= fill_way;
    end
    if (grant_bg != '0) begin
      b_carry_desc_r <= i_bg_desc;
    end else if (fill_answer) begin
      b_carry_desc_r <= o_fill_desc;
    end
  end

  assign o_b_valid      = b_valid_r;
  assign o_b_req        = b_req_r;
  assign o_b_src        = b_src_r;
  assign o_b_mshr       = b_mshr_r;
  assign o_b_carry_desc = b_carry_desc_r;
  assign o_b_fill       = b_fill_r;
  assign o_b_fill_way   = b_fill_way_r;
  assign o_b_wb_hit     = b_wb_hit_r;
  assign o_b_wb_idx     = b_wb_idx_r;
  assign o_b_flush_way  = b_flush_way_r;
  assign o_b_set        = b_set;
  assign o_b_set_hot    = b_set_hot_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(i_req));
  a_list_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_req_valid || (i_bg_valid != '0) |-> room_entry);
  a_fill_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    fill_push |-> !fill_full || fill_pop);
  a_fill_head_first : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    !fill_body_empty |-> fill_head_valid_r);
  a_fill_answer_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    fill_answer |-> !a_lookup && fill_write && !o_drain);
  // A write offered in the cycle after room was shown is never refused for
  // room while it waits
  logic room_promised_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      room_promised_r <= 1'b0;
    end else if (!i_req_valid || grant_req) begin
      room_promised_r <= o_write_room;
    end
  end

  a_write_room_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_req_valid && needs_room(i_req.op) && room_promised_r |-> op_room[i_req.op]);

  // A stamp that enters the pipeline has waited at most AGE_CLAMP + 3
  // cycles. The wait is counted here in full from the first cycle of the
  // offer; a kept stamp shows it exactly up to AGE_CLAMP.
  int unsigned port_wait_chk [PORTS];
  int unsigned port_wait_chk_r [PORTS];
  logic [PORTS-1:0][AGE_W-1:0] port_kept_wait;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      port_wait_chk[p]  = port_wait_r[p] ? port_wait_chk_r[p] + 1
                        : 32'(AGE_W'(i_now - port_age[p]));
      port_kept_wait[p] = i_now - port_kept[p];
    end
  end

  always_ff @(posedge i_clk) begin
    port_wait_chk_r <= port_wait_chk;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_chk
    a_port_first_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_valid[p] && !port_wait_r[p]) |-> port_wait_chk[p] <= AGE_CLAMP + 3);
    a_port_age_exact : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_valid[p] && port_wait_chk[p] <= AGE_CLAMP)
      |-> 32'(port_kept_wait[p]) == port_wait_chk[p]);
    a_port_age_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_valid[p] && port_wait_chk[p] > AGE_CLAMP)
      |-> port_kept_wait[p] >= AGE_W'(AGE_CLAMP) && port_kept_wait[p] <= AGE_W'(AGE_CLAMP + 3));
  end

  a_take_age_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant_bg != '0 || grant_req) |-> AGE_W'(i_now - a_req.age) <= AGE_W'(AGE_CLAMP + 3));

  a_single_ram_op : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    $onehot0({a_lookup, fill_take, o_drain}));
  a_set_hot : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    b_valid_r |-> b_set_hot_r == (2**SET_W)'(1) << b_set);
`endif

endmodule
