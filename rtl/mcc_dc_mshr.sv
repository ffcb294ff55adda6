// ============================================================================
// mcc_dc_mshr.sv : descriptor miss registers and per-slot replay lists
// ============================================================================

module mcc_dc_mshr
  import mcc_pkg::*;
#(
  parameter int SLOTS        = 132,
  parameter int ENTRIES      = SLOTS + 2,
  parameter int WBQ          = 4,
  parameter int SET_W        = 8,
  parameter int DEALLOC_SLOT = SLOTS - RESERVED_SLOTS + RSV_DEALLOC,
  localparam int ELEMENTS    = SLOTS + DEALLOC_OPEN,
  localparam int SIDX_W      = $clog2(ELEMENTS),
  localparam int ID_W        = $clog2(ENTRIES),
  localparam int WAY_W       = $clog2(DESC_WAYS),
  localparam int CNT_W       = $clog2(ENTRIES + 1)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_clear,

  // Segment lookups: compare stage and prefetch probe
  input  logic [SEG_W-1:0]      i_look_seg,
  output logic                  o_look_hit,
  output logic [ID_W-1:0]     o_look_id,
  output logic                  o_look_locked,
  output logic                  o_look_held,
  input  logic [SEG_W-1:0]      i_probe_seg,
  output logic                  o_probe_hit,

  // Allocation
  output logic [ID_W-1:0]     o_free_id,
  output logic [CNT_W-1:0]      o_free_count,
  output logic [CNT_W-1:0]      o_active_count,
  input  logic                  i_alloc,
  input  logic [ID_W-1:0]       i_alloc_id,
  input  logic                  i_alloc_new,
  input  logic                  i_alloc_hold,
  input  logic                  i_alloc_hit,
  input  logic [SEG_W-1:0]      i_alloc_seg,
  input  logic [WAY_W-1:0]      i_alloc_way,
  input  logic [WBQ-1:0]        i_alloc_wait,
  input  logic                  i_alloc_pf,
  input  logic                  i_alloc_locked,
  input  logic [AGE_W-1:0]      i_alloc_age,

  // Held misses, oldest first, waiting for a fill register and a victim
  output logic                  o_hold_valid,
  output logic [ID_W-1:0]       o_hold_id,
  output logic [SEG_W-1:0]      o_hold_seg,
  output logic [AGE_W-1:0]      o_hold_age,
  input  logic                  i_hold_take,

  // Merge into a list
  input  logic                  i_append,
  input  logic [ID_W-1:0]     i_append_id,
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_req_t             i_append_req,  // the segment is kept once per MSHR
  /* verilator lint_on UNUSEDSIGNAL */

  // Replay towards the arbitration stage
  output logic                  o_replay_valid,
  output logic [ID_W-1:0]     o_replay_id,
  output pipe_req_t             o_replay_req,
  input  logic                  i_replay_take,
  input  logic                  i_replay_block,
  input  logic [ID_W-1:0]     i_replay_block_id,

  // Compare stage events
  input  logic                  i_replay_done,
  input  logic [ID_W-1:0]     i_replay_done_id,
  input  logic                  i_lock,
  input  logic [ID_W-1:0]     i_lock_id,
  input  logic                  i_unlock,
  input  logic [ID_W-1:0]     i_unlock_id,

  // Fill requests and fills
  output logic                  o_req_valid,
  output logic [ID_W-1:0]     o_req_id,
  output logic [SEG_W-1:0]      o_req_seg,
  output logic [AGE_W-1:0]      o_req_age,
  input  logic                  i_req_take,
  input  logic [WBQ-1:0]        i_wbq_retire,
  input  logic                  i_fill,
  input  logic [ID_W-1:0]     i_fill_id,

  // Head of the filled list, answered from the fill in its own cycle
  output pipe_req_t             o_fill_head_req,
  input  logic                  i_fill_take,
  input  logic [ID_W-1:0]     i_info_id,
  output logic [WAY_W-1:0]      o_info_way,

  // Entry of a fill that enters the head of the fill queue
  input  logic [ID_W-1:0]     i_load_id,
  output logic [SEG_W-1:0]      o_load_seg,
  output logic [WAY_W-1:0]      o_load_way,

  // Entry released
  output logic                  o_release,
  output logic [SET_W-1:0]      o_release_set,
  output logic [WAY_W-1:0]      o_release_way
);

  typedef enum logic [2:0] {
    M_FREE      = 3'd0,
    M_WAIT_WB   = 3'd1,
    M_FILL_REQ  = 3'd2,
    M_FILL_WAIT = 3'd3,
    M_REPLAY    = 3'd4,
    M_LOCKED    = 3'd5,
    M_HOLD      = 3'd6
  } mshr_state_e;

  typedef struct packed {
    pipe_op_e              op;
    logic [LINE_IDX_W-1:0] line;
    logic [2:0]            code;
    logic [GRAN_W-1:0]     size;
    logic [AGE_W-1:0]      age;
  } entry_t;

  mshr_state_e [ENTRIES-1:0]            state_r;
  logic [ENTRIES-1:0][SEG_W-1:0]        seg_r;
  logic [ENTRIES-1:0][WAY_W-1:0]        way_r;
  logic [ENTRIES-1:0][AGE_W-1:0]        age_r;
  logic [ENTRIES-1:0][WBQ-1:0]          wait_r;
  logic [ENTRIES-1:0]                   busy_r;
  logic [ENTRIES-1:0][SIDX_W-1:0]       head_r;
  logic [ENTRIES-1:0][SIDX_W-1:0]       tail_r;
  logic [ENTRIES-1:0]                   front_r;
  logic [ENTRIES-1:0][SIDX_W-1:0]       front_tail_r;
  entry_t                             entry_r [ELEMENTS];
  logic [SIDX_W-1:0]                  next_r [ELEMENTS];

  // ==========================================================================
  // Lookups
  // ==========================================================================

  logic [ENTRIES-1:0] look_match;
  logic [ENTRIES-1:0] probe_match;
  logic [ENTRIES-1:0] locked_mask;
  logic [ENTRIES-1:0] held_mask;

  // At most one entry matches (a_one_mshr_per_segment), so the matching
  // entry is selected by an OR of the matches
  always_comb begin
    o_look_id = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      look_match[m]  = (state_r[m] != M_FREE) && (seg_r[m] == i_look_seg);
      probe_match[m] = (state_r[m] != M_FREE) && (seg_r[m] == i_probe_seg);
      locked_mask[m] = (state_r[m] == M_LOCKED);
      held_mask[m]   = (state_r[m] == M_HOLD);
      o_look_id |= ID_W'(m) & {ID_W{look_match[m]}};
    end
    o_look_hit    = |look_match;
    o_look_locked = |(look_match & locked_mask);
    o_look_held   = |(look_match & held_mask);
  end

  assign o_probe_hit = |probe_match;

  // ==========================================================================
  // Free entry, fill request and replay choice
  // ==========================================================================

  // Arrays are written and read only through these decodes, so that an id or
  // slot past the last entry selects nothing. ENTRIES and ELEMENTS need not
  // be powers of two.
  function automatic logic [ENTRIES-1:0] id_hot(input logic [ID_W-1:0] id);
    for (int m = 0; m < ENTRIES; m++) begin
      id_hot[m] = (id == ID_W'(m));
    end
  endfunction

  // Next place of a queue of ENTRIES ids
  function automatic logic [ID_W-1:0] hold_next(input logic [ID_W-1:0] ptr);
    hold_next = (32'(ptr) == ENTRIES - 1) ? '0 : ptr + ID_W'(1);
  endfunction

  function automatic logic [ELEMENTS-1:0] slot_hot(input logic [SIDX_W-1:0] slot);
    for (int k = 0; k < ELEMENTS; k++) begin
      slot_hot[k] = (slot == SIDX_W'(k));
    end
  endfunction

  // The entry that requests its fill is chosen a cycle ahead, lowest first,
  // into a one-hot register, and kept until its request is taken
  logic [ENTRIES-1:0] fill_req_mask;
  logic [ENTRIES-1:0] req_other;
  logic [ENTRIES-1:0] req_hot_r;
  logic [ENTRIES-1:0] req_hot_nxt;

  always_comb begin
    for (int m = 0; m < ENTRIES; m++) begin
      fill_req_mask[m] = (state_r[m] == M_FILL_REQ);
    end
    o_req_valid = |(req_hot_r & fill_req_mask);
    o_req_id    = '0;
    o_req_seg   = '0;
    o_req_age   = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      o_req_id  |= ID_W'(m) & {ID_W{req_hot_r[m]}};
      o_req_seg |= seg_r[m] & {SEG_W{req_hot_r[m]}};
      o_req_age |= age_r[m] & {AGE_W{req_hot_r[m]}};
    end
  end

  always_comb begin
    req_other   = fill_req_mask & ~req_hot_r;
    req_other   = req_other & (~req_other + ENTRIES'(1));
    req_hot_nxt = (o_req_valid && !i_req_take) ? req_hot_r : req_other;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      req_hot_r <= '0;
    end else begin
      req_hot_r <= req_hot_nxt;
    end
  end

  logic [ENTRIES-1:0] info_hot;
  logic [ENTRIES-1:0] load_hot;

  always_comb begin
    info_hot   = id_hot(i_info_id);
    load_hot   = id_hot(i_load_id);
    o_info_way = '0;
    o_load_seg = '0;
    o_load_way = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      o_info_way |= way_r[m] & {WAY_W{info_hot[m]}};
      o_load_seg |= seg_r[m] & {SEG_W{load_hot[m]}};
      o_load_way |= way_r[m] & {WAY_W{load_hot[m]}};
    end
  end

  // The entry that replays is chosen a cycle ahead, lowest first, and held
  // in a register. It is offered while it still has an element waiting and
  // is not the entry that the compare stage locks in this cycle. When its
  // offer is taken and it had one element left, it is not chosen again for
  // the next cycle, so another list can follow.
  logic [ENTRIES-1:0] replay_ready;
  logic [ENTRIES-1:0] replay_block_hot;
  logic [ENTRIES-1:0] cand_hot_r;
  logic [ENTRIES-1:0] cand_hot_nxt;
  logic [SIDX_W-1:0]  replay_head;
  logic [SIDX_W-1:0]  replay_tail;
  logic [SEG_W-1:0]   replay_seg;

  always_comb begin
    replay_block_hot = i_replay_block ? id_hot(i_replay_block_id) : '0;
    for (int m = 0; m < ENTRIES; m++) begin
      replay_ready[m] = (state_r[m] == M_REPLAY) && busy_r[m];
    end
    o_replay_valid = |(cand_hot_r & replay_ready & ~replay_block_hot);
    o_replay_id    = '0;
    replay_head    = '0;
    replay_tail    = '0;
    replay_seg     = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      o_replay_id |= ID_W'(m) & {ID_W{cand_hot_r[m]}};
      replay_head |= head_r[m] & {SIDX_W{cand_hot_r[m]}};
      replay_tail |= tail_r[m] & {SIDX_W{cand_hot_r[m]}};
      replay_seg  |= seg_r[m] & {SEG_W{cand_hot_r[m]}};
    end
  end

  logic [ENTRIES-1:0] cand_ok;
  logic [ENTRIES-1:0] cand_other;

  // Lowest eligible entry, as the lowest set bit of the mask. An offer that
  // is not taken stays, so that a replay waiting for room keeps its place.
  always_comb begin
    for (int m = 0; m < ENTRIES; m++) begin
      cand_ok[m] = replay_ready[m] && !(cand_hot_r[m] && head_r[m] == tail_r[m]);
    end
    cand_other = cand_ok & (~cand_ok + ENTRIES'(1));
  end

  assign cand_hot_nxt = (o_replay_valid && !i_replay_take) ? cand_hot_r : cand_other;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cand_hot_r <= '0;
    end else begin
      cand_hot_r <= cand_hot_nxt;
    end
  end

  logic [ELEMENTS-1:0]       head_hot;
  logic [$bits(entry_t)-1:0] head_bits;
  entry_t                    head;
  logic [SIDX_W-1:0]         head_next;
  logic                      head_dealloc;

  always_comb begin
    head_hot  = slot_hot(replay_head);
    head_bits = '0;
    head_next = '0;
    for (int k = 0; k < ELEMENTS; k++) begin
      head_bits |= entry_r[k] & {$bits(entry_t){head_hot[k]}};
      head_next |= next_r[k] & {SIDX_W{head_hot[k]}};
    end
    head         = entry_t'(head_bits);
    head_dealloc = (head_hot[ELEMENTS-1:SLOTS] != '0);
  end

  always_comb begin
    o_replay_req      = '0;
    o_replay_req.op   = head.op;
    o_replay_req.slot = head_dealloc ? SLOT_W'(DEALLOC_SLOT) : SLOT_W'(replay_head);
    o_replay_req.seg  = replay_seg;
    o_replay_req.line = head.line;
    o_replay_req.code = head.code;
    o_replay_req.size = head.size;
    o_replay_req.age  = head.age;
  end

  // The head of the filled list is read beside the replay offer. The entry
  // is waiting for its fill, so it is never the offered entry.
  logic [ENTRIES-1:0]        fill_hot;
  logic [SIDX_W-1:0]         fill_head_idx;
  logic [SIDX_W-1:0]         fill_tail_idx;
  logic [SEG_W-1:0]          fill_seg;
  logic [ELEMENTS-1:0]       fill_head_hot;
  logic [$bits(entry_t)-1:0] fill_head_bits;
  entry_t                    fill_head;
  logic [SIDX_W-1:0]         fill_head_next;
  logic                      fill_take_single;

  always_comb begin
    fill_hot      = id_hot(i_fill_id);
    fill_head_idx = '0;
    fill_tail_idx = '0;
    fill_seg      = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      fill_head_idx |= head_r[m] & {SIDX_W{fill_hot[m]}};
      fill_tail_idx |= tail_r[m] & {SIDX_W{fill_hot[m]}};
      fill_seg      |= seg_r[m] & {SEG_W{fill_hot[m]}};
    end
    fill_head_hot  = slot_hot(fill_head_idx);
    fill_head_bits = '0;
    fill_head_next = '0;
    for (int k = 0; k < ELEMENTS; k++) begin
      fill_head_bits |= entry_r[k] & {$bits(entry_t){fill_head_hot[k]}};
      fill_head_next |= next_r[k] & {SIDX_W{fill_head_hot[k]}};
    end
    fill_head = entry_t'(fill_head_bits);
  end

  assign fill_take_single = i_fill_take && (fill_head_idx == fill_tail_idx);

  // Deallocate elements are never taken here, so the slot is the element
  always_comb begin
    o_fill_head_req      = '0;
    o_fill_head_req.op   = fill_head.op;
    o_fill_head_req.slot = SLOT_W'(fill_head_idx);
    o_fill_head_req.seg  = fill_seg;
    o_fill_head_req.line = fill_head.line;
    o_fill_head_req.code = fill_head.code;
    o_fill_head_req.size = fill_head.size;
    o_fill_head_req.age  = fill_head.age;
  end

  // ==========================================================================
  // Release
  // ==========================================================================

  logic               free_now;
  logic [ENTRIES-1:0] done_hot;
  logic [ENTRIES-1:0] unlock_hot;
  logic [ENTRIES-1:0] free_hot;

  always_comb begin
    done_hot   = id_hot(i_replay_done_id);
    unlock_hot = id_hot(i_unlock_id);
    free_now   = 1'b0;
    free_hot   = '0;
    if (i_replay_done && (busy_r & done_hot) == '0) begin
      free_now = 1'b1;
      free_hot = done_hot;
    end
    if (i_unlock && (busy_r & unlock_hot) == '0) begin
      free_now = 1'b1;
      free_hot = unlock_hot;
    end
  end

  always_comb begin
    o_release_set = '0;
    o_release_way = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      o_release_set |= SET_W'(seg_r[m]) & {SET_W{free_hot[m]}};
      o_release_way |= way_r[m] & {WAY_W{free_hot[m]}};
    end
  end

  assign o_release = free_now;

  // ==========================================================================
  // Free entries
  // ==========================================================================

  // The free entry on offer sits in a register in front of a FIFO of free
  // ids. A released id goes straight to the offer when the offer and the
  // FIFO are empty. An entry is never taken and released in one cycle
  // (a_alloc_free_apart).
  logic [ENTRIES-1:0][ID_W-1:0] free_q_r;
  logic [ID_W-1:0]              free_rd_r;
  logic [ID_W-1:0]              free_wr_r;
  logic [CNT_W-1:0]             free_q_count_r;
  logic                         free_head_valid_r;
  logic                         free_head_valid_nxt;
  logic [ID_W-1:0]              free_head_r;
  logic [ID_W-1:0]              free_head_nxt;
  logic [ID_W-1:0]              free_id;
  logic [ID_W-1:0]              free_q_head;
  logic [ENTRIES-1:0]           free_rd_hot;
  logic [ENTRIES-1:0]           free_wr_hot;
  logic                         free_refill;
  logic                         free_load;
  logic                         free_bypass;
  logic                         free_push;

  always_comb begin
    free_id     = '0;
    free_rd_hot = id_hot(free_rd_r);
    free_wr_hot = id_hot(free_wr_r);
    free_q_head = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      free_id     |= ID_W'(m) & {ID_W{free_hot[m]}};
      free_q_head |= free_q_r[m] & {ID_W{free_rd_hot[m]}};
    end
  end

  assign free_refill = (i_alloc && i_alloc_new) || !free_head_valid_r;
  assign free_load   = free_refill && (free_q_count_r != '0);
  assign free_bypass = free_refill && (free_q_count_r == '0) && free_now;
  assign free_push   = free_now && !free_bypass;
  assign o_free_id   = free_head_r;

  always_comb begin
    free_head_valid_nxt = free_head_valid_r;
    free_head_nxt       = free_head_r;
    if (free_load) begin
      free_head_valid_nxt = 1'b1;
      free_head_nxt       = free_q_head;
    end else if (free_bypass) begin
      free_head_valid_nxt = 1'b1;
      free_head_nxt       = free_id;
    end else if (free_refill) begin
      free_head_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      free_head_valid_r <= 1'b1;
      free_head_r       <= '0;
      free_rd_r         <= hold_next('0);
      free_wr_r         <= '0;
      free_q_count_r    <= CNT_W'(ENTRIES - 1);
    end else begin
      free_head_valid_r <= free_head_valid_nxt;
      free_head_r       <= free_head_nxt;
      if (free_load) begin
        free_rd_r <= hold_next(free_rd_r);
      end
      if (free_push) begin
        free_wr_r <= hold_next(free_wr_r);
      end
      free_q_count_r <= free_q_count_r + CNT_W'(free_push) - CNT_W'(free_load);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < ENTRIES; m++) begin
      if (!i_rst_n || i_clear) begin
        free_q_r[m] <= ID_W'(m);
      end else if (free_push && free_wr_hot[m]) begin
        free_q_r[m] <= free_id;
      end
    end
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================

  logic [ENTRIES-1:0] req_hot;
  logic [ENTRIES-1:0] lock_hot;
  logic [ENTRIES-1:0] alloc_hot;

  assign req_hot   = req_hot_r;
  assign lock_hot  = id_hot(i_lock_id);
  assign alloc_hot = id_hot(i_alloc_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int m = 0; m < ENTRIES; m++) begin
        state_r[m] <= M_FREE;
      end
      wait_r <= '0;
    end else begin
      for (int m = 0; m < ENTRIES; m++) begin
        wait_r[m] <= wait_r[m] & ~i_wbq_retire;
        if (state_r[m] == M_WAIT_WB && (wait_r[m] & ~i_wbq_retire) == '0) begin
          state_r[m] <= M_FILL_REQ;
        end
        if (i_req_take && req_hot[m]) begin
          state_r[m] <= M_FILL_WAIT;
        end
        if (i_fill && fill_hot[m]) begin
          state_r[m] <= M_REPLAY;
        end
        if (i_lock && lock_hot[m]) begin
          state_r[m] <= M_LOCKED;
        end
        if (i_unlock && unlock_hot[m]) begin
          state_r[m] <= M_REPLAY;
        end
        if (free_hot[m]) begin
          state_r[m] <= M_FREE;
        end
        if (i_alloc && alloc_hot[m]) begin
          wait_r[m] <= i_alloc_wait & ~i_wbq_retire;
          if (i_alloc_hold) begin
            state_r[m] <= M_HOLD;
          end else if (i_alloc_locked) begin
            state_r[m] <= M_LOCKED;
          end else if (i_alloc_hit) begin
            state_r[m] <= M_REPLAY;
          end else if (i_alloc_pf) begin
            state_r[m] <= M_FILL_WAIT;
          end else if ((i_alloc_wait & ~i_wbq_retire) != '0) begin
            state_r[m] <= M_WAIT_WB;
          end else begin
            state_r[m] <= M_FILL_REQ;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < ENTRIES; m++) begin
      if (i_alloc && i_alloc_new && alloc_hot[m]) begin
        seg_r[m] <= i_alloc_seg;
      end
      if (i_alloc && alloc_hot[m]) begin
        way_r[m] <= i_alloc_way;
        age_r[m] <= i_alloc_age;
      end
    end
  end

  // ==========================================================================
  // Entry counts, kept in registers for the admission and miss decisions
  // ==========================================================================

  logic [CNT_W-1:0] free_count_r;
  logic [CNT_W-1:0] active_count_r;
  logic             count_take;
  logic             count_start;

  assign count_take  = i_alloc && i_alloc_new;
  assign count_start = i_alloc && !i_alloc_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      free_count_r   <= CNT_W'(ENTRIES);
      active_count_r <= '0;
    end else begin
      free_count_r   <= free_count_r - CNT_W'(count_take) + CNT_W'(free_now);
      active_count_r <= active_count_r + CNT_W'(count_start) - CNT_W'(free_now);
    end
  end

  assign o_free_count   = free_count_r;
  assign o_active_count = active_count_r;

  // ==========================================================================
  // Hold order
  // ==========================================================================

  // An entry is queued once when it is held and leaves only through i_hold_take,
  // so the queue never holds more than ENTRIES ids
  logic [ENTRIES-1:0][ID_W-1:0] hold_q_r;
  logic [ID_W-1:0]              hold_rd_r;
  logic [ID_W-1:0]              hold_wr_r;
  logic [CNT_W-1:0]             hold_count_r;
  logic                         hold_push;

  // The queue head is kept in registers, so that the held lookup starts from
  // flops. The entry behind the head is read a cycle ahead for a take.
  logic [ENTRIES-1:0] hold_second_hot;
  logic [ID_W-1:0]    hold_second_id;
  logic [ENTRIES-1:0] hold_second_id_hot;
  logic [SEG_W-1:0]   hold_second_seg;
  logic [AGE_W-1:0]   hold_second_age;
  logic               hold_head_new;
  logic [ID_W-1:0]    hold_id_r;
  logic [ID_W-1:0]    hold_id_nxt;
  logic [SEG_W-1:0]   hold_seg_r;
  logic [SEG_W-1:0]   hold_seg_nxt;
  logic [AGE_W-1:0]   hold_age_r;
  logic [AGE_W-1:0]   hold_age_nxt;

  assign hold_push    = i_alloc && i_alloc_hold;
  assign o_hold_valid = (hold_count_r != '0);
  assign o_hold_id    = hold_id_r;
  assign o_hold_seg   = hold_seg_r;
  assign o_hold_age   = hold_age_r;

  always_comb begin
    hold_second_hot = id_hot(hold_next(hold_rd_r));
    hold_second_id  = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      hold_second_id |= hold_q_r[m] & {ID_W{hold_second_hot[m]}};
    end
    hold_second_id_hot = id_hot(hold_second_id);
    hold_second_seg    = '0;
    hold_second_age    = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      hold_second_seg |= seg_r[m] & {SEG_W{hold_second_id_hot[m]}};
      hold_second_age |= age_r[m] & {AGE_W{hold_second_id_hot[m]}};
    end
  end

  // A push becomes the head when the queue is empty or its one entry leaves
  assign hold_head_new = (hold_count_r == '0)
                       || (i_hold_take && hold_count_r == CNT_W'(1));

  always_comb begin
    hold_id_nxt  = hold_id_r;
    hold_seg_nxt = hold_seg_r;
    hold_age_nxt = hold_age_r;
    if (hold_push && hold_head_new) begin
      hold_id_nxt  = i_alloc_id;
      hold_seg_nxt = i_alloc_seg;
      hold_age_nxt = i_alloc_age;
    end else if (i_hold_take) begin
      hold_id_nxt  = hold_second_id;
      hold_seg_nxt = hold_second_seg;
      hold_age_nxt = hold_second_age;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_id_r  <= '0;
      hold_seg_r <= '0;
      hold_age_r <= '0;
    end else begin
      hold_id_r  <= hold_id_nxt;
      hold_seg_r <= hold_seg_nxt;
      hold_age_r <= hold_age_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_rd_r    <= '0;
      hold_wr_r    <= '0;
      hold_count_r <= '0;
    end else begin
      if (hold_push) begin
        hold_wr_r <= hold_next(hold_wr_r);
      end
      if (i_hold_take) begin
        hold_rd_r <= hold_next(hold_rd_r);
      end
      hold_count_r <= hold_count_r + CNT_W'(hold_push) - CNT_W'(i_hold_take);
    end
  end

  logic [ENTRIES-1:0] hold_wr_hot;

  assign hold_wr_hot = id_hot(hold_wr_r);

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < ENTRIES; m++) begin
      if (hold_push && hold_wr_hot[m]) begin
        hold_q_r[m] <= i_alloc_id;
      end
    end
  end

  // ==========================================================================
  // Replay lists
  // ==========================================================================

  logic [SIDX_W-1:0]       append_slot;
  logic [ELEMENTS-1:0]     append_slot_hot;
  logic [ELEMENTS-1:0]     append_tail_hot;
  logic [ELEMENTS-1:0]     append_after_hot;
  logic [ENTRIES-1:0]      append_hot;
  logic [ENTRIES-1:0]      replay_hot;
  logic                    append_starts;
  logic                    append_fresh;
  logic                    append_busy;
  logic [SIDX_W-1:0]       append_tail;
  logic [SIDX_W-1:0]       append_head;
  logic                    append_locked;
  logic                    append_has_front;
  logic [SIDX_W-1:0]       append_after;
  logic [SIDX_W-1:0]       after_next;
  logic                    append_retry;
  logic                    append_front;
  logic                    take_single;
  logic [DEALLOC_OPEN-1:0] dl_used_r;
  logic [DEALLOC_OPEN-1:0] dl_pick;
  logic [DEALLOC_OPEN-1:0] dl_take;

  // Deallocate operations take one of their own elements, the lowest free
  // one, because up to DEALLOC_OPEN of them wait in different lists at once
  always_comb begin
    dl_pick = '0;
    for (int d = DEALLOC_OPEN - 1; d >= 0; d--) begin
      if (!dl_used_r[d]) begin
        dl_pick = DEALLOC_OPEN'(1) << d;
      end
    end
    append_slot = SIDX_W'(i_append_req.slot);
    if (i_append_req.op == OP_DEALLOC) begin
      for (int d = 0; d < DEALLOC_OPEN; d++) begin
        if (dl_pick[d]) begin
          append_slot = SIDX_W'(SLOTS + d);
        end
      end
    end
  end

  assign dl_take     = i_replay_take ? head_hot[ELEMENTS-1:SLOTS] : '0;
  assign take_single = i_replay_take && (replay_head == replay_tail);

  always_comb begin
    append_hot       = id_hot(i_append_id);
    append_busy      = (busy_r & append_hot) != '0;
    append_has_front = (front_r & append_hot) != '0;
    append_locked    = 1'b0;
    append_head      = '0;
    append_tail      = '0;
    append_after     = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      append_locked |= append_hot[m] && (state_r[m] == M_LOCKED);
      append_head   |= head_r[m] & {SIDX_W{append_hot[m]}};
      append_tail   |= tail_r[m] & {SIDX_W{append_hot[m]}};
      append_after  |= front_tail_r[m] & {SIDX_W{append_hot[m]}};
    end
    append_slot_hot  = slot_hot(append_slot);
    append_tail_hot  = slot_hot(append_tail);
    append_after_hot = slot_hot(append_after);
    after_next       = '0;
    for (int k = 0; k < ELEMENTS; k++) begin
      after_next |= next_r[k] & {SIDX_W{append_after_hot[k]}};
    end
  end

  // An append to an empty list, or to one whose last element leaves now by
  // replay or with its fill, starts the list afresh
  assign replay_hot    = cand_hot_r;
  assign append_starts = !append_busy || (take_single && o_replay_id == i_append_id);
  assign append_fresh  = append_starts || (fill_take_single && i_fill_id == i_append_id);

  // A parked write sent again while its segment is locked for recompaction
  // goes ahead of the writes that merged into the lock, behind earlier
  // retries, so the room that the repack makes is offered to it first
  assign append_retry = i_append && i_append_req.retry && append_locked;
  assign append_front = append_retry && append_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      dl_used_r <= '0;
    end else if (i_append && i_append_req.op == OP_DEALLOC) begin
      dl_used_r <= (dl_used_r & ~dl_take) | dl_pick;
    end else begin
      dl_used_r <= dl_used_r & ~dl_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r  <= '0;
      front_r <= '0;
    end else begin
      for (int m = 0; m < ENTRIES; m++) begin
        if (i_replay_take && replay_hot[m]) begin
          if (take_single) begin
            busy_r[m] <= 1'b0;
          end else begin
            head_r[m] <= head_next;
          end
        end
        if (i_fill_take && fill_hot[m]) begin
          if (fill_take_single) begin
            busy_r[m] <= 1'b0;
          end else begin
            head_r[m] <= fill_head_next;
          end
        end

        if (append_front && !append_has_front) begin
          if (append_hot[m]) begin
            head_r[m] <= append_slot;
          end
        end else if (append_front) begin
          if (append_hot[m] && append_after == append_tail) begin
            tail_r[m] <= append_slot;
          end
        end else if (i_append && append_hot[m]) begin
          if (append_fresh) begin
            busy_r[m] <= 1'b1;
            head_r[m] <= append_slot;
          end
          tail_r[m] <= append_slot;
        end

        // Retries are only ordered while the entry is locked
        if (i_lock && lock_hot[m]) begin
          front_r[m] <= 1'b0;
        end
        if (i_alloc && i_alloc_locked && alloc_hot[m]) begin
          front_r[m] <= 1'b0;
        end
        if (append_retry && append_hot[m]) begin
          front_r[m]      <= 1'b1;
          front_tail_r[m] <= append_slot;
        end
      end

      for (int k = 0; k < ELEMENTS; k++) begin
        if (append_front && !append_has_front) begin
          if (append_slot_hot[k]) begin
            next_r[k] <= append_head;
          end
        end else if (append_front) begin
          if (append_slot_hot[k]) begin
            next_r[k] <= after_next;
          end
          if (append_after_hot[k]) begin
            next_r[k] <= append_slot;
          end
        end else if (i_append && !append_fresh && append_tail_hot[k]) begin
          next_r[k] <= append_slot;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ELEMENTS; k++) begin
      if (i_append && append_slot_hot[k]) begin
        entry_r[k] <= '{op:   i_append_req.op,
                        line: i_append_req.line,
                        code: i_append_req.code,
                        size: i_append_req.size,
                        age:  i_append_req.age};
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] free_mask;

  always_comb begin
    for (int m = 0; m < ENTRIES; m++) begin
      free_mask[m] = (state_r[m] == M_FREE);
    end
  end

  a_one_mshr_per_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    $onehot0(look_match));
  a_alloc_needs_free : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_alloc && i_alloc_new |-> state_r[i_alloc_id] == M_FREE);
  a_alloc_from_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_alloc && !i_alloc_new |-> state_r[i_alloc_id] == M_HOLD && !i_alloc_hold);
  a_alloc_new_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_alloc && i_alloc_new |-> !o_look_hit || i_look_seg != i_alloc_seg);
  a_free_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    32'(free_count_r) == $countones(free_mask));
  a_active_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    32'(active_count_r) == ENTRIES - $countones(free_mask) - $countones(held_mask));
  a_alloc_free_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    !(i_alloc && free_now));
  a_hold_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    hold_push |-> 32'(hold_count_r) < ENTRIES || i_hold_take);
  a_hold_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_hold_take |-> o_hold_valid && state_r[o_hold_id] == M_HOLD);
  a_append_live : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_append && !i_alloc |-> state_r[i_append_id] != M_FREE);
  a_fill_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill |-> state_r[i_fill_id] == M_FILL_WAIT);
  a_unlock_locked : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_unlock |-> state_r[i_unlock_id] == M_LOCKED);
  a_hold_head : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_hold_valid |-> hold_id_r == hold_q_r[hold_rd_r] && hold_seg_r == seg_r[hold_id_r]
                     && hold_age_r == age_r[hold_id_r]);
  a_replay_choice_one : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    $onehot0(cand_hot_r));
  a_free_head : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    free_head_valid_r |-> state_r[free_head_r] == M_FREE);
  a_free_list_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    32'(free_count_r) == 32'(free_head_valid_r) + 32'(free_q_count_r));
  a_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_replay_take |-> o_replay_valid);
  a_fill_take_one : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill_take |-> i_fill && !i_replay_take && 32'(fill_head_idx) < SLOTS);
  a_filled_list_nonempty : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill |-> busy_r[i_fill_id]);
  a_ids_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (!i_alloc || 32'(i_alloc_id) < ENTRIES)
    && (!i_append || 32'(i_append_id) < ENTRIES)
    && (!i_append || i_append_req.op == OP_DEALLOC || 32'(i_append_req.slot) < SLOTS)
    && (!i_fill || 32'(i_fill_id) < ENTRIES)
    && (!i_lock || 32'(i_lock_id) < ENTRIES)
    && (!i_unlock || 32'(i_unlock_id) < ENTRIES)
    && (!i_replay_done || 32'(i_replay_done_id) < ENTRIES));

  // Elements waiting in some list, to show that none is appended twice
  logic [ELEMENTS-1:0] queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      queued_r <= '0;
    end else begin
      queued_r <= (queued_r & ~(i_replay_take ? head_hot : '0)
                             & ~(i_fill_take ? fill_head_hot : '0))
                | (i_append ? ELEMENTS'(1) << append_slot : '0);
    end
  end

  a_dealloc_element_free : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_append && i_append_req.op == OP_DEALLOC |-> dl_pick != '0);
  a_element_not_queued : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_append |-> !queued_r[append_slot]);
  a_fill_take_queued : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill_take |-> queued_r[fill_head_idx]);
`endif

endmodule
