// ============================================================================
// mcc_dc_wbq.sv : descriptor write-back queue
// ============================================================================

// An entry holds a write-back from its push to its B. Its descriptor needs
// one of DATA slots only until the downstream request takes it, so most
// entries, those waiting for their B, hold a segment and an age alone.
module mcc_dc_wbq
  import mcc_pkg::*;
#(
  parameter int ENTRIES = 16,
  parameter int DATA    = 4,
  parameter int READS   = 17,
  localparam int IDX_W  = $clog2(ENTRIES),
  localparam int DSLOT_W = $clog2(DATA),
  localparam int CNT_W  = $clog2(ENTRIES + 1)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_clear,
  input  logic [AGE_W-1:0]      i_now,

  // Dirty victims and flush write-backs. The free count is the number of
  // pushes that find both an entry and a descriptor slot.
  input  logic                  i_push,
  input  logic [SEG_W-1:0]      i_push_seg,
  input  logic [AGE_W-1:0]      i_push_age,
  input  desc_t                 i_push_desc,
  output logic [CNT_W-1:0]      o_free_count,
  output logic                  o_empty,

  // Segment lookups: miss allocation and prefetch probe
  input  logic [SEG_W-1:0]      i_look_seg,
  output logic [ENTRIES-1:0]    o_look_mask,
  input  logic [SEG_W-1:0]      i_probe_seg,
  output logic                  o_probe_hit,

  // Downstream write
  output logic                  o_req_valid,
  output logic [IDX_W-1:0]      o_req_id,
  output logic [SEG_W-1:0]      o_req_seg,
  output logic [AGE_W-1:0]      o_req_age,
  output desc_t                 o_req_desc,
  input  logic                  i_req_take,

  // B responses
  input  logic                  i_bresp,
  input  logic [IDX_W-1:0]      i_bresp_id,
  output logic [ENTRIES-1:0]    o_retire,

  // Other descriptor reads: segment, read outstanding, and the reads that
  // must wait because a write-back of their segment is queued or outstanding
  input  logic [READS-1:0][SEG_W-1:0] i_rd_seg,
  input  logic [READS-1:0]      i_rd_busy,
  input  logic                  i_fresh_wait,
  output logic [READS-1:0]      o_rd_hold
);

  typedef enum logic [1:0] {
    Q_FREE = 2'd0,
    Q_PEND = 2'd1,
    Q_SENT = 2'd2
  } wbq_state_e;

  wbq_state_e [ENTRIES-1:0]       state_r;
  logic [ENTRIES-1:0][SEG_W-1:0]  seg_r;
  logic [ENTRIES-1:0][AGE_W-1:0]  age_r;
  logic [ENTRIES-1:0][DSLOT_W-1:0] slot_r;
  logic [DATA-1:0]                slot_busy_r;
  desc_t                          desc_r [DATA];

  logic [IDX_W-1:0]               push_id;
  logic [DSLOT_W-1:0]              push_slot;
  logic [CNT_W-1:0]               ids_free_r;
  logic [CNT_W-1:0]               slots_free_r;
  logic [CNT_W-1:0]               free_count_r;
  logic [ENTRIES-1:0]             id_free;

  // Segment matches of entries and reads, one cycle old. An entry pushed in
  // the last cycle is not yet compared. It waits one cycle while a read that
  // may be of its segment is outstanding (i_fresh_wait), and holds no read
  // in that cycle.
  logic [ENTRIES-1:0][READS-1:0]  match_r;
  logic [ENTRIES-1:0]             fresh_r;
  logic [ENTRIES-1:0]             rd_wait;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int r = 0; r < READS; r++) begin
        match_r[e][r] <= (seg_r[e] == i_rd_seg[r]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fresh_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        fresh_r[e] <= i_push && (push_id == IDX_W'(e));
      end
    end
  end

  always_comb begin
    o_rd_hold = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      rd_wait[e] = (fresh_r[e] && i_fresh_wait) || ((match_r[e] & i_rd_busy) != '0);
      if (state_r[e] != Q_FREE && !fresh_r[e]) begin
        o_rd_hold = o_rd_hold | match_r[e];
      end
    end
  end

  // ==========================================================================
  // Lookups and choices
  // ==========================================================================

  always_comb begin
    push_id     = '0;
    o_req_valid = 1'b0;
    o_req_id    = '0;
    o_probe_hit = 1'b0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (state_r[e] == Q_FREE) begin
        push_id = IDX_W'(e);
      end
      if (state_r[e] == Q_PEND && !rd_wait[e]) begin
        o_req_valid = 1'b1;
        o_req_id    = IDX_W'(e);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      id_free[e]     = (state_r[e] == Q_FREE);
      o_look_mask[e] = (state_r[e] != Q_FREE) && (seg_r[e] == i_look_seg);
      if (state_r[e] != Q_FREE && seg_r[e] == i_probe_seg) begin
        o_probe_hit = 1'b1;
      end
    end
  end

  // Descriptor slots
  always_comb begin
    push_slot = '0;
    for (int d = DATA - 1; d >= 0; d--) begin
      if (!slot_busy_r[d]) begin
        push_slot = DSLOT_W'(d);
      end
    end
  end

  // Free counts in registers, so that the compare stage reads a flop. The
  // push comes late from the compare stage and only steps the result down.
  logic [CNT_W-1:0] ids_up;
  logic [CNT_W-1:0] slots_up;

  assign ids_up   = ids_free_r + CNT_W'(i_bresp);
  assign slots_up = slots_free_r + CNT_W'(i_req_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ids_free_r   <= CNT_W'(ENTRIES);
      slots_free_r <= CNT_W'(DATA);
      free_count_r <= CNT_W'(DATA);
    end else begin
      ids_free_r   <= ids_up - CNT_W'(i_push);
      slots_free_r <= slots_up - CNT_W'(i_push);
      free_count_r <= ((slots_up < ids_up) ? slots_up : ids_up) - CNT_W'(i_push);
    end
  end

  assign o_free_count = free_count_r;
  assign o_empty      = (id_free == '1);
  assign o_req_seg    = seg_r[o_req_id];
  assign o_req_age    = age_r[o_req_id];
  assign o_req_desc   = desc_r[slot_r[o_req_id]];

  always_comb begin
    o_retire             = '0;
    o_retire[i_bresp_id] = i_bresp;
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int e = 0; e < ENTRIES; e++) begin
        state_r[e] <= Q_FREE;
      end
    end else begin
      if (i_req_take) begin
        state_r[o_req_id] <= Q_SENT;
      end
      if (i_bresp) begin
        state_r[i_bresp_id] <= Q_FREE;
      end
      if (i_push) begin
        state_r[push_id] <= Q_PEND;
      end
    end
  end

  // A slot is free again once its descriptor is taken downstream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_busy_r <= '0;
    end else begin
      if (i_req_take) begin
        slot_busy_r[slot_r[o_req_id]] <= 1'b0;
      end
      if (i_push) begin
        slot_busy_r[push_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      seg_r[push_id]    <= i_push_seg;
      slot_r[push_id]   <= push_slot;
      desc_r[push_slot] <= i_push_desc;
    end
  end

  // Ages, kept from wrapping
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_push && push_id == IDX_W'(e)) begin
        age_r[e] <= i_push_age;
      end else begin
        age_r[e] <= age_keep(i_now, age_r[e]);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Entries leave in index order, not push order, so a second write-back of
  // one descriptor could pass the first
  logic [ENTRIES-1:0] push_same;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      push_same[e] = (state_r[e] != Q_FREE) && (seg_r[e] == i_push_seg);
    end
  end

  a_one_per_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push |-> push_same == '0);
  a_push_space : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push |-> o_free_count != '0);
  logic [CNT_W-1:0] ids_counted;
  logic [CNT_W-1:0] slots_counted;

  always_comb begin
    ids_counted   = '0;
    slots_counted = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      ids_counted = ids_counted + CNT_W'(id_free[e]);
    end
    for (int d = 0; d < DATA; d++) begin
      slots_counted = slots_counted + CNT_W'(!slot_busy_r[d]);
    end
  end

  a_ids_free_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ids_free_r == ids_counted);
  a_slots_free_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    slots_free_r == slots_counted);
  a_free_count_min : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    free_count_r == ((slots_counted < ids_counted) ? slots_counted : ids_counted));
  a_push_slot_free : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push |-> !slot_busy_r[push_slot]);
  a_bresp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_bresp |-> state_r[i_bresp_id] == Q_SENT);
  a_take_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_req_take |-> o_req_valid);
  a_take_no_read : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_req_take |-> (match_r[o_req_id] & i_rd_busy) == '0);
  a_take_slot_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_req_take |-> slot_busy_r[slot_r[o_req_id]]);

  // Every slot in use belongs to exactly one queued entry
  logic [DATA-1:0][CNT_W-1:0] slot_users;

  always_comb begin
    slot_users = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (state_r[e] == Q_PEND) begin
        slot_users[slot_r[e]] = slot_users[slot_r[e]] + 1'b1;
      end
    end
  end

  for (genvar d = 0; d < DATA; d++) begin : g_slot_check
    a_slot_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      slot_users[d] == CNT_W'(slot_busy_r[d]));
  end
`endif

endmodule
