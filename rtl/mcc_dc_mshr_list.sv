// ============================================================================
// mcc_dc_mshr_list.sv : MSHR replay lists, replay pick and filled head
// ============================================================================

module mcc_dc_mshr_list
  import mcc_pkg::*;
#(
  parameter  int SLOTS        = 132,
  parameter  int ENTRIES      = SLOTS + 2,
  parameter  int DEALLOC_SLOT = SLOTS - RESERVED_SLOTS + RSV_DEALLOC,
  localparam int ELEMENTS     = SLOTS + DEALLOC_OPEN,
  localparam int SIDX_W       = $clog2(ELEMENTS),
  localparam int ID_W         = $clog2(ENTRIES)
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_clear,

  // Entry table: entries in replay, locked entries and their segments
  input  logic [ENTRIES-1:0]            i_replay_mask,
  input  logic [ENTRIES-1:0]            i_locked_mask,
  input  logic [ENTRIES-1:0][SEG_W-1:0] i_seg,
  output logic [ENTRIES-1:0]            o_busy,

  // Allocation and lock, which end the ordering of retries
  input  logic                          i_alloc,
  input  logic                          i_alloc_locked,
  input  logic [ID_W-1:0]               i_alloc_id,
  input  logic                          i_lock,
  input  logic [ID_W-1:0]               i_lock_id,

  // Merge into a list
  input  logic                          i_append,
  input  logic [ID_W-1:0]               i_append_id,
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_req_t                     i_append_req,  // the segment is kept once per MSHR
  /* verilator lint_on UNUSEDSIGNAL */

  // Replay towards the arbitration stage
  output logic                          o_replay_valid,
  output logic [ID_W-1:0]               o_replay_id,
  output pipe_req_t                     o_replay_req,
  input  logic                          i_replay_take,
  input  logic                          i_replay_block,
  input  logic [ID_W-1:0]               i_replay_block_id,

  // Head of the filled list, answered from the fill in its own cycle
  input  logic                          i_fill,
  input  logic [ID_W-1:0]               i_fill_id,
  output pipe_req_t                     o_fill_head_req,
  input  logic                          i_fill_take
);

  typedef struct packed {
    pipe_op_e              op;
    logic [LINE_IDX_W-1:0] line;
    logic [2:0]            code;
    logic [GRAN_W-1:0]     size;
    logic [AGE_W-1:0]      age;
  } entry_t;

  logic [ENTRIES-1:0]                   busy_r;
  logic [ENTRIES-1:0][SIDX_W-1:0]       head_r;
  logic [ENTRIES-1:0][SIDX_W-1:0]       tail_r;
  logic [ENTRIES-1:0]                   front_r;
  logic [ENTRIES-1:0][SIDX_W-1:0]       front_tail_r;
  entry_t                             entry_r [ELEMENTS];
  logic [SIDX_W-1:0]                  next_r [ELEMENTS];

  // Arrays are written and read only through these decodes, so that an id or
  // slot past the last entry selects nothing. ENTRIES and ELEMENTS need not
  // be powers of two.
  function automatic logic [ENTRIES-1:0] id_hot(input logic [ID_W-1:0] id);
    for (int m = 0; m < ENTRIES; m++) begin
      id_hot[m] = (id == ID_W'(m));
    end
  endfunction

  function automatic logic [ELEMENTS-1:0] slot_hot(input logic [SIDX_W-1:0] slot);
    for (int k = 0; k < ELEMENTS; k++) begin
      slot_hot[k] = (slot == SIDX_W'(k));
    end
  endfunction

  logic [ENTRIES-1:0] lock_hot;
  logic [ENTRIES-1:0] alloc_hot;

  assign lock_hot  = id_hot(i_lock_id);
  assign alloc_hot = id_hot(i_alloc_id);

  // ==========================================================================
  // Replay choice and list heads
  // ==========================================================================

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
      replay_ready[m] = i_replay_mask[m] && busy_r[m];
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
      replay_seg  |= i_seg[m] & {SEG_W{cand_hot_r[m]}};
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
      fill_seg      |= i_seg[m] & {SEG_W{fill_hot[m]}};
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
      append_locked |= append_hot[m] && i_locked_mask[m];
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

  assign o_busy = busy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_replay_choice_one : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    $onehot0(cand_hot_r));
  a_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_replay_take |-> o_replay_valid);
  a_fill_take_one : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill_take |-> i_fill && !i_replay_take && 32'(fill_head_idx) < SLOTS);
  a_filled_list_nonempty : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill |-> busy_r[i_fill_id]);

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
