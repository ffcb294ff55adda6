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
  localparam int ID_W        = $clog2(ENTRIES),
  localparam int WBQ_ID_W    = $clog2(WBQ),
  localparam int WAY_W       = $clog2(DESC_WAYS),
  localparam int CNT_W       = $clog2(ENTRIES + 1)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_clear,
  input  logic [AGE_W-1:0]      i_now,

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

  mshr_state_e [ENTRIES-1:0]            state_r;
  logic [ENTRIES-1:0][SEG_W-1:0]        seg_r;
  logic [ENTRIES-1:0][WAY_W-1:0]        way_r;
  logic [ENTRIES-1:0][AGE_W-1:0]        age_r;
  logic [ENTRIES-1:0][WBQ_ID_W-1:0]     wait_id_r;
  logic [ENTRIES-1:0]                   list_busy;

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
  // Free entry, fill request and entry reads
  // ==========================================================================

  // Arrays are written and read only through this decode, so that an id past
  // the last entry selects nothing. ENTRIES need not be a power of two.
  function automatic logic [ENTRIES-1:0] id_hot(input logic [ID_W-1:0] id);
    for (int m = 0; m < ENTRIES; m++) begin
      id_hot[m] = (id == ID_W'(m));
    end
  endfunction

  // Next place of a queue of ENTRIES ids
  function automatic logic [ID_W-1:0] hold_next(input logic [ID_W-1:0] ptr);
    hold_next = (32'(ptr) == ENTRIES - 1) ? '0 : ptr + ID_W'(1);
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

  // ==========================================================================
  // Replay lists
  // ==========================================================================

  logic [ENTRIES-1:0] replay_mask;
  logic [ENTRIES-1:0] fill_hot;

  always_comb begin
    for (int m = 0; m < ENTRIES; m++) begin
      replay_mask[m] = (state_r[m] == M_REPLAY);
    end
  end

  assign fill_hot = id_hot(i_fill_id);

  mcc_dc_mshr_list #(
    .SLOTS        (SLOTS),
    .ENTRIES      (ENTRIES),
    .DEALLOC_SLOT (DEALLOC_SLOT)
  ) u_list (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_clear           (i_clear),
    .i_replay_mask     (replay_mask),
    .i_locked_mask     (locked_mask),
    .i_seg             (seg_r),
    .o_busy            (list_busy),
    .i_alloc           (i_alloc),
    .i_alloc_locked    (i_alloc_locked),
    .i_alloc_id        (i_alloc_id),
    .i_lock            (i_lock),
    .i_lock_id         (i_lock_id),
    .i_append          (i_append),
    .i_append_id       (i_append_id),
    .i_append_req      (i_append_req),
    .o_replay_valid    (o_replay_valid),
    .o_replay_id       (o_replay_id),
    .o_replay_req      (o_replay_req),
    .i_replay_take     (i_replay_take),
    .i_replay_block    (i_replay_block),
    .i_replay_block_id (i_replay_block_id),
    .i_fill            (i_fill),
    .i_fill_id         (i_fill_id),
    .o_fill_head_req   (o_fill_head_req),
    .i_fill_take       (i_fill_take)
  );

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
    if (i_replay_done && (list_busy & done_hot) == '0) begin
      free_now = 1'b1;
      free_hot = done_hot;
    end
    if (i_unlock && (list_busy & unlock_hot) == '0) begin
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
    end else begin
      for (int m = 0; m < ENTRIES; m++) begin
        if (state_r[m] == M_WAIT_WB && i_wbq_retire[wait_id_r[m]]) begin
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

  // A segment has at most one write-back entry, so a miss waits for one B
  logic [WBQ_ID_W-1:0] alloc_wait_id;

  always_comb begin
    alloc_wait_id = '0;
    for (int q = 0; q < WBQ; q++) begin
      if (i_alloc_wait[q]) begin
        alloc_wait_id = WBQ_ID_W'(q);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < ENTRIES; m++) begin
      if (i_alloc && alloc_hot[m]) begin
        wait_id_r[m] <= alloc_wait_id;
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
      end else begin
        age_r[m] <= age_keep(i_now, age_r[m]);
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

  mcc_dc_mshr_hold #(
    .ENTRIES (ENTRIES)
  ) u_hold (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_clear),
    .i_now        (i_now),
    .i_alloc      (i_alloc),
    .i_alloc_hold (i_alloc_hold),
    .i_alloc_id   (i_alloc_id),
    .i_alloc_seg  (i_alloc_seg),
    .i_alloc_age  (i_alloc_age),
    .i_seg        (seg_r),
    .i_age        (age_r),
    .o_hold_valid (o_hold_valid),
    .o_hold_id    (o_hold_id),
    .o_hold_seg   (o_hold_seg),
    .o_hold_age   (o_hold_age),
    .i_hold_take  (i_hold_take)
  );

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

  a_alloc_one_wait : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_alloc |-> $onehot0(i_alloc_wait));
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
  a_hold_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_hold_take |-> o_hold_valid && state_r[o_hold_id] == M_HOLD);
  a_append_live : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_append && !i_alloc |-> state_r[i_append_id] != M_FREE);
  // Init clears the entries only once none is in use, so no held miss,
  // replay list or lock is dropped and no fill returns to a cleared entry
  a_clear_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> free_mask == '1);
  a_fill_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill |-> state_r[i_fill_id] == M_FILL_WAIT);
  a_unlock_locked : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_unlock |-> state_r[i_unlock_id] == M_LOCKED);
  a_free_head : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    free_head_valid_r |-> state_r[free_head_r] == M_FREE);
  a_free_list_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    32'(free_count_r) == 32'(free_head_valid_r) + 32'(free_q_count_r));
  a_ids_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (!i_alloc || 32'(i_alloc_id) < ENTRIES)
    && (!i_append || 32'(i_append_id) < ENTRIES)
    && (!i_append || i_append_req.op == OP_DEALLOC || 32'(i_append_req.slot) < SLOTS)
    && (!i_fill || 32'(i_fill_id) < ENTRIES)
    && (!i_lock || 32'(i_lock_id) < ENTRIES)
    && (!i_unlock || 32'(i_unlock_id) < ENTRIES)
    && (!i_replay_done || 32'(i_replay_done_id) < ENTRIES));
`endif

endmodule
