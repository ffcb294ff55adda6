// ============================================================================
// mcc_sm_cand.sv : pending recompaction candidates and their retry
// ============================================================================

module mcc_sm_cand
  import mcc_pkg::*;
  import mcc_sm_pkg::*;
#(
  parameter int ENTRIES = 16,
  parameter int WRITES  = 4,
  parameter int TRIES   = 2
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_clear,
  input  logic             i_threshold_en,
  input  logic [SEG_W-1:0] i_capacity,

  // Candidates from the descriptor pipeline
  input  logic             i_rc_valid,
  output logic             o_rc_ready,
  input  logic [SEG_W-1:0] i_rc_seg,
  input  logic             i_rc_write,
  input  grow_t            i_rc_grow,

  // Wishes of parked writes whose candidate was dropped
  input  logic             i_wish_valid,
  output logic             o_wish_ready,
  input  logic [SEG_W-1:0] i_wish_seg,

  // Write recompaction in progress, and growing lines for it
  input  logic             i_busy_write,
  input  logic [SEG_W-1:0] i_busy_seg,
  output logic             o_merge_valid,
  output grow_set_t        o_merge_grow,

  // Next candidate for the engine
  output logic             o_valid,
  output logic [SEG_W-1:0] o_seg,
  output logic             o_write,
  output grow_set_t        o_grow,
  output logic             o_write_wait,
  output logic             o_force,       // locks whatever its slots in flight
  input  logic             i_take,
  input  logic             i_retry,
  input  logic             i_retry_wait,  // handed back after a whole query
  input  logic [SEG_W-1:0] i_retry_seg,
  input  logic             i_done,
  input  logic [SEG_W-1:0] i_done_seg
);

  localparam int IDX_W  = $clog2(ENTRIES);
  localparam int WIDX_W = $clog2(WRITES);
  localparam int TRY_W  = $clog2(TRIES + 1);

  // ==========================================================================
  // Write candidates
  // ==========================================================================

  // Entries fill from index 0 and move down one place at each pop.
  logic [WRITES-1:0]            wq_valid_r;
  logic [WRITES-1:0][SEG_W-1:0] wq_seg_r;
  logic [WRITES-1:0]            wq_valid_nxt;
  logic [WRITES-1:0][SEG_W-1:0] wq_seg_nxt;
  grow_set_t [WRITES-1:0]       wq_grow_r;
  grow_set_t [WRITES-1:0]       wq_grow_nxt;
  grow_set_t [WRITES-1:0]       wq_grow_m;
  logic [WRITES-1:0]            wq_match;
  grow_set_t                    in_grow;
  logic                         wq_full;
  logic                         wq_empty;
  logic [SEG_W-1:0]             wq_head;
  logic                         wq_pop;
  logic                         wq_push;
  logic [WIDX_W-1:0]            push_idx;
  logic                         in_valid;
  logic [SEG_W-1:0]             in_seg;
  logic                         in_held;
  logic                         wish_held;

  assign wq_full  = wq_valid_r[WRITES-1];
  assign wq_empty = !wq_valid_r[0];
  assign wq_head  = wq_seg_r[0];
  assign wq_pop   = i_take && o_write;

  // The descriptor cache's candidates go ahead of the wishes. A segment that
  // is queued or in a write recompaction already is not queued again. Its
  // growing line joins the entry's set, or the engine's before its ranking.
  // A recompaction that has ranked locks the segment after the write's park,
  // so it releases the write or lists its segment as full. A candidate that
  // joins an entry is taken even from a full queue.
  assign in_valid     = (i_rc_valid && i_rc_write) || i_wish_valid;
  assign in_seg       = (i_rc_valid && i_rc_write) ? i_rc_seg : i_wish_seg;
  // A wish carries no line, so it adds no line to the set
  assign in_grow      = (i_rc_valid && i_rc_write) ? grow_set_of(i_rc_grow) : '0;
  assign o_wish_ready = !(i_rc_valid && i_rc_write) && (!wq_full || wish_held);

  always_comb begin
    in_held = i_busy_write && (i_busy_seg == in_seg);
    for (int e = 0; e < WRITES; e++) begin
      wq_match[e] = in_valid && wq_valid_r[e] && (wq_seg_r[e] == in_seg);
      if (wq_match[e]) begin
        in_held = 1'b1;
      end
    end
  end

  // The wish's own match, as in_held gives it when no candidate comes, so
  // that i_rc_write reaches o_wish_ready at its last gate only
  always_comb begin
    wish_held = i_busy_write && (i_busy_seg == i_wish_seg);
    for (int e = 0; e < WRITES; e++) begin
      if (i_wish_valid && wq_valid_r[e] && (wq_seg_r[e] == i_wish_seg)) begin
        wish_held = 1'b1;
      end
    end
  end

  assign wq_push = in_valid && !wq_full && !in_held;

  assign o_merge_valid = in_valid && i_busy_write && (i_busy_seg == in_seg);
  assign o_merge_grow  = in_grow;

  always_comb begin
    for (int e = 0; e < WRITES; e++) begin
      wq_grow_m[e] = wq_match[e] ? grow_set_merge(wq_grow_r[e], in_grow) : wq_grow_r[e];
    end
  end

  always_comb begin
    wq_valid_nxt = wq_valid_r;
    wq_seg_nxt   = wq_seg_r;
    wq_grow_nxt  = wq_grow_m;
    if (wq_pop) begin
      wq_valid_nxt = wq_valid_r >> 1;
      wq_seg_nxt   = wq_seg_r >> SEG_W;
      wq_grow_nxt  = wq_grow_m >> $bits(grow_set_t);
    end
    push_idx = '0;
    for (int e = WRITES - 1; e >= 0; e--) begin
      if (!wq_valid_nxt[e]) begin
        push_idx = WIDX_W'(e);
      end
    end
    if (wq_push) begin
      wq_valid_nxt[push_idx] = 1'b1;
      wq_seg_nxt[push_idx]   = in_seg;
      wq_grow_nxt[push_idx]  = in_grow;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wq_valid_r <= '0;
    end else begin
      wq_valid_r <= wq_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wq_seg_r  <= wq_seg_nxt;
    wq_grow_r <= wq_grow_nxt;
  end

  // ==========================================================================
  // Threshold set
  // ==========================================================================

  logic [ENTRIES-1:0]   valid_r;
  logic [SEG_W-1:0]     seg_r [ENTRIES];
  logic [TRY_W-1:0]     tries_r [ENTRIES];
  logic [ENTRIES-1:0]   tries_up;
  logic [IDX_W-1:0]     rr_r;
  logic [SEG_W-1:0]     sweep_seg_r;
  logic [SEG_W-1:0]     sweep_left_r;

  logic [ENTRIES-1:0]   keep;
  logic [ENTRIES-1:0]   match;
  logic                 add_valid;
  logic [SEG_W-1:0]     add_seg;
  logic                 add_new;
  logic                 add_room;
  logic [IDX_W-1:0]     add_idx;
  logic                 overflow;
  logic                 set_any;
  logic [IDX_W-1:0]     set_idx;
  logic                 sel_set;
  logic                 sel_sweep;
  logic [SEG_W-1:0]     sweep_cur;
  logic                 sweep_pending;
  logic                 retry_drop;
  logic                 retry_held;
  logic                 retry_ahead;
  logic                 restart;
  logic                 sweep_taken_r;

  // A busy candidate given back by the engine goes in ahead of a new one,
  // which then waits in the descriptor cache's queue for a cycle. While a
  // sweep is pending, the candidate leaves the set instead, so that busy
  // entries cannot keep the sweep from starting. A busy segment met by the
  // sweep itself counts as visited and is not kept either.
  assign sweep_pending = (sweep_left_r != '0);
  assign retry_drop    = i_retry && sweep_pending;
  assign add_valid     = i_retry ? (!sweep_pending && !sweep_taken_r)
                                 : (i_rc_valid && !i_rc_write);
  assign add_seg       = i_retry ? i_retry_seg : i_rc_seg;
  assign o_rc_ready    = i_rc_write ? (!wq_full || in_held) : !i_retry;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      keep[e]  = valid_r[e] && !(i_done && seg_r[e] == i_done_seg)
                 && !(retry_drop && seg_r[e] == i_retry_seg);
      match[e] = keep[e] && (seg_r[e] == add_seg);
    end
  end

  always_comb begin
    add_room = 1'b0;
    add_idx  = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!keep[e]) begin
        add_room = 1'b1;
        add_idx  = IDX_W'(e);
      end
    end
  end

  assign add_new  = add_valid && (match == '0) && add_room;
  assign overflow = add_valid && (match == '0) && !add_room;

  // Round robin from the entry after the last one offered. An entry whose
  // recompaction ends in this cycle is not offered again.
  always_comb begin
    set_any = 1'b0;
    set_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      logic [IDX_W-1:0] e;
      e = rr_r + IDX_W'(i);
      if (keep[e] && !set_any) begin
        set_any = 1'b1;
        set_idx = e;
      end
    end
  end

  // ==========================================================================
  // Offer
  // ==========================================================================

  assign sel_set   = wq_empty && i_threshold_en && set_any;
  assign sel_sweep = wq_empty && i_threshold_en && !set_any && sweep_pending;

  assign o_valid      = !wq_empty || sel_set || sel_sweep;
  assign o_write      = !wq_empty;
  // A handback is counted in the cycle of the next take
  assign o_force      = sel_set
                        && (tries_r[set_idx] + TRY_W'(tries_up[set_idx]) == TRY_W'(TRIES));
  // The head's set with a line that joins it in the cycle of its take
  assign o_grow       = wq_empty ? '0 : wq_grow_m[0];
  assign o_write_wait = !wq_empty;

  always_comb begin
    if (!wq_empty) begin
      o_seg = wq_head;
    end else if (sel_set) begin
      o_seg = seg_r[set_idx];
    end else begin
      o_seg = sweep_cur;
    end
  end

  // CAPACITY may have been lowered since the sweep began
  assign sweep_cur = (sweep_seg_r < i_capacity) ? sweep_seg_r : '0;

  // Sweep window. The segment comes late from the engine, so both distances
  // are formed beside each other, the wrapped one from CAPACITY less the
  // first segment, and the comparison picks one.
  function automatic logic in_window(input logic [SEG_W-1:0] seg,
                                     input logic [SEG_W-1:0] first,
                                     input logic [SEG_W-1:0] count,
                                     input logic [SEG_W-1:0] capacity);
    logic [SEG_W:0] cap_less_first;
    logic [SEG_W:0] distance_on;
    logic [SEG_W:0] distance_wrap;
    cap_less_first = {1'b0, capacity} - {1'b0, first};
    distance_on    = {1'b0, seg} - {1'b0, first};
    distance_wrap  = {1'b0, seg} + cap_less_first;
    in_window = (seg >= capacity)
                || ((seg >= first) ? (distance_on < {1'b0, count})
                                   : (distance_wrap < {1'b0, count}));
  endfunction

  // An entry that leaves the set behind the sweep position would be missed,
  // so the sweep then counts every segment again from where it stands.
  always_comb begin
    retry_held = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_r[e] && seg_r[e] == i_retry_seg) begin
        retry_held = 1'b1;
      end
    end
  end

  assign retry_ahead = in_window(i_retry_seg, sweep_cur, sweep_left_r, i_capacity);
  assign restart     = retry_drop && retry_held && !retry_ahead && !sweep_taken_r;

  // ==========================================================================
  // Update
  // ==========================================================================

  // A candidate that finds the set full starts a sweep over every segment,
  // whose recompactions skip the segments below the threshold. Another
  // overflow during the sweep restarts its count, so the sweep still covers
  // every segment after the last candidate that was not kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r       <= '0;
      rr_r          <= '0;
      sweep_seg_r   <= '0;
      sweep_left_r  <= '0;
      sweep_taken_r <= 1'b0;
    end else begin
      valid_r <= keep;
      if (add_new) begin
        valid_r[add_idx] <= 1'b1;
      end

      if (i_take && sel_set) begin
        rr_r <= set_idx + 1'b1;
      end
      if (i_take) begin
        sweep_taken_r <= sel_sweep;
      end

      if (overflow || restart) begin
        sweep_left_r <= i_capacity;
      end else if (i_take && sel_sweep) begin
        sweep_left_r <= sweep_left_r - 1'b1;
      end
      if (i_take && sel_sweep) begin
        sweep_seg_r <= (sweep_cur + 1'b1 >= i_capacity) ? '0 : sweep_cur + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_new) begin
      seg_r[add_idx] <= add_seg;
    end
  end

  // Handbacks after a whole query, counted up to TRIES. Under constant
  // demand the segment never has a quiet cycle, so the next take then locks
  // at once and new requests merge into the lock.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tries_up[e] = i_retry && i_retry_wait && valid_r[e] && (seg_r[e] == i_retry_seg)
                    && (tries_r[e] != TRY_W'(TRIES));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (add_new && add_idx == IDX_W'(e)) begin
        tries_r[e] <= '0;
      end else if (tries_up[e]) begin
        tries_r[e] <= tries_r[e] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  function automatic logic [ENTRIES-1:0] held_mask(input logic [SEG_W-1:0] seg);
    for (int e = 0; e < ENTRIES; e++) begin
      held_mask[e] = (seg_r[e] == seg);
    end
  endfunction

  a_take_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_take |-> o_valid);

  a_force_set : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_force |-> o_valid && !o_write);

  a_retry_wait : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_retry_wait |-> i_retry);

  a_write_packed : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (wq_valid_r & (wq_valid_r + 1'b1)) == '0);

  for (genvar e = 0; e < WRITES; e++) begin : g_write_unique
    for (genvar f = e + 1; f < WRITES; f++) begin : g_pair
      a_write_unique : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        !(wq_valid_r[e] && wq_valid_r[f] && wq_seg_r[e] == wq_seg_r[f]));
    end
  end

  // A line for the engine adds no entry
  a_merge_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_merge_valid |-> !wq_push);

  a_set_queued : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    wq_empty |-> o_grow == '0);

  a_wish_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_wish_valid && !o_wish_ready |=> i_wish_valid && $stable(i_wish_seg));

  a_one_copy : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    add_new |-> !$isunknown(add_seg) && (match == '0));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_unique
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      a_unique : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        !(valid_r[e] && valid_r[f] && seg_r[e] == seg_r[f]));
    end
  end

  // Handed back during a sweep
  a_retry_leaves : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    retry_drop |=> (valid_r & held_mask($past(i_retry_seg))) == '0);

  a_retry_swept : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    retry_drop && retry_held && !sweep_taken_r && !(i_take && sel_sweep && sweep_cur == i_retry_seg)
    |=> in_window($past(i_retry_seg), sweep_cur, sweep_left_r, i_capacity) || !$stable(i_capacity));
`endif

endmodule
