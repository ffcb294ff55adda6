// ============================================================================
// mcc_dc_probe.sv : prefetch probes on the duplicate tags
// ============================================================================

module mcc_dc_probe
  import mcc_pkg::*;
#(
  parameter int SETS     = 256,
  parameter int ENTRIES  = PF_ENTRIES,
  parameter int ID_W     = MSHR_W,
  localparam int SET_W   = $clog2(SETS),
  localparam int TAG_W   = SEG_W - SET_W,
  localparam int WAY_W   = $clog2(DESC_WAYS),
  localparam int IDX_W   = $clog2(ENTRIES),
  localparam int CNT_W   = $clog2(ENTRIES + 1)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_clear,
  input  logic [AGE_W-1:0]      i_now,

  // Probes from the prefetcher
  input  logic                  i_pf_valid,
  output logic                  o_pf_ready,
  input  logic [SEG_W-1:0]      i_pf_seg,
  input  logic                  i_block,

  // Duplicate tag writes, with every tag write
  input  logic                  i_tag_we,
  input  logic [SET_W-1:0]      i_tag_set,
  input  logic [WAY_W-1:0]      i_tag_way,
  input  logic [TAG_W-1:0]      i_tag,

  // Probe check against valid flops and segments in flight
  output logic [SEG_W-1:0]      o_check_seg,
  input  logic [DESC_WAYS-1:0]  i_check_ways,
  input  logic                  i_check_busy,

  // Compare-stage lookup and promotion to demand
  input  logic [SEG_W-1:0]      i_look_seg,
  output logic                  o_look_hit,
  output logic [IDX_W-1:0]      o_look_id,
  input  logic                  i_promote,
  input  logic [IDX_W-1:0]      i_promote_id,
  input  logic [ID_W-1:0]     i_promote_mshr,
  input  logic [AGE_W-1:0]      i_promote_age,

  // Fetch requests
  output logic                  o_req_valid,
  output logic [IDX_W-1:0]      o_req_id,
  output logic [SEG_W-1:0]      o_req_seg,
  output logic                  o_req_promoted,
  output logic [AGE_W-1:0]      o_req_age,
  input  logic                  i_req_take,

  // Fill resolution
  input  logic [IDX_W-1:0]      i_info_id,
  input  logic [IDX_W-1:0]      i_load_id,
  output logic [SEG_W-1:0]      o_load_seg,
  output logic                  o_info_promoted,
  output logic                  o_info_stale,
  output logic [ID_W-1:0]     o_info_mshr,

  // Entry whose fill may miss a poison mark
  input  logic                  i_drop,
  input  logic [IDX_W-1:0]      i_drop_id,

  input  logic                  i_done,
  input  logic [IDX_W-1:0]      i_done_id,

  // Order against descriptor write-backs: each entry's segment, or the
  // checked probe's for a free entry, its read outstanding, and entries
  // whose segment has a write-back queued or outstanding
  output logic [ENTRIES-1:0][SEG_W-1:0] o_order_seg,
  output logic [ENTRIES-1:0]    o_order_issued,
  output logic                  o_order_stale,
  input  logic [ENTRIES-1:0]    i_order_hold,

  // No probe in the check stage and every entry free
  output logic                  o_idle
);

  typedef enum logic [1:0] {
    P_FREE = 2'd0,
    P_REQ  = 2'd1,
    P_WAIT = 2'd2
  } pf_state_e;

  pf_state_e [ENTRIES-1:0]             state_r;
  logic [ENTRIES-1:0][SEG_W-1:0]       seg_r;
  logic [ENTRIES-1:0]                  promoted_r;
  logic [ENTRIES-1:0]                  stale_r;
  logic [ENTRIES-1:0][ID_W-1:0]      mshr_r;
  logic [ENTRIES-1:0][AGE_W-1:0]       age_r;

  logic                                check_valid_r;
  logic [SEG_W-1:0]                    check_seg_r;

  // ==========================================================================
  // Free entries
  // ==========================================================================

  logic [IDX_W-1:0] free_id;
  logic [CNT_W-1:0] free_count;

  always_comb begin
    free_id     = '0;
    free_count  = '0;
    o_req_valid = 1'b0;
    o_req_id    = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (state_r[e] == P_FREE) begin
        free_id = IDX_W'(e);
      end
      if (state_r[e] == P_REQ && !i_order_hold[e]) begin
        o_req_valid = 1'b1;
        o_req_id    = IDX_W'(e);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      free_count = free_count + CNT_W'(state_r[e] == P_FREE);
    end
  end

  // Keep one entry for the probe already in the check stage
  assign o_pf_ready = !i_block && (free_count >= CNT_W'(2));

  // ==========================================================================
  // Duplicate tags
  // ==========================================================================

  logic                              probe_read;
  logic [SET_W-1:0]                  probe_set;
  logic [DESC_WAYS-1:0][TAG_W-1:0]   probe_tag;

  assign probe_read = i_pf_valid && o_pf_ready;
  assign probe_set  = i_pf_seg[SET_W-1:0];

  for (genvar w = 0; w < DESC_WAYS; w++) begin : g_dup
    logic write;
    assign write = i_tag_we && (i_tag_way == WAY_W'(w));

    // Macros at every size, as for the tags of the cache
    mcc_ram_1rw #(
      .DEPTH       (SETS),
      .WIDTH       (TAG_W),
      .FORCE_MACRO (1'b1)
    ) u_dup_tag (
      .i_clk   (i_clk),
      .i_en    (write || probe_read),
      .i_we    (write),
      .i_addr  (write ? i_tag_set : probe_set),
      .i_wdata (i_tag),
      .o_rdata (probe_tag[w])
    );
  end

  // ==========================================================================
  // Check stage
  // ==========================================================================

  logic [ENTRIES-1:0] look_match;
  logic [ENTRIES-1:0] check_match;
  logic               tag_hit;
  logic               alloc;

  always_comb begin
    o_look_hit = 1'b0;
    o_look_id  = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      look_match[e]  = (state_r[e] != P_FREE) && !stale_r[e] && (seg_r[e] == i_look_seg);
      check_match[e] = (state_r[e] != P_FREE) && (seg_r[e] == check_seg_r);
      if (look_match[e]) begin
        o_look_hit = 1'b1;
        o_look_id  = IDX_W'(e);
      end
    end
    tag_hit = 1'b0;
    for (int w = 0; w < DESC_WAYS; w++) begin
      if (i_check_ways[w] && probe_tag[w] == check_seg_r[SEG_W-1:SET_W]) begin
        tag_hit = 1'b1;
      end
    end
  end

  assign o_check_seg   = check_seg_r;
  assign alloc         = check_valid_r && !tag_hit && !i_check_busy && (check_match == '0)
                       && (free_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= probe_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (probe_read) begin
      check_seg_r <= i_pf_seg;
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int e = 0; e < ENTRIES; e++) begin
        state_r[e] <= P_FREE;
      end
      promoted_r <= '0;
      stale_r    <= '0;
    end else begin
      if (i_req_take) begin
        state_r[o_req_id] <= P_WAIT;
      end
      if (i_promote) begin
        promoted_r[i_promote_id] <= 1'b1;
      end
      // A dropped entry not yet issued is freed, and one whose read is
      // outstanding stays allocated until its response returns
      if (i_drop) begin
        if (state_r[i_drop_id] == P_REQ && !(i_req_take && o_req_id == i_drop_id)) begin
          state_r[i_drop_id] <= P_FREE;
        end else begin
          stale_r[i_drop_id] <= 1'b1;
        end
      end
      if (i_done) begin
        state_r[i_done_id]    <= P_FREE;
        promoted_r[i_done_id] <= 1'b0;
        stale_r[i_done_id]    <= 1'b0;
      end
      if (alloc) begin
        state_r[free_id]    <= P_REQ;
        promoted_r[free_id] <= 1'b0;
        stale_r[free_id]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      seg_r[free_id] <= check_seg_r;
    end
    if (i_promote) begin
      mshr_r[i_promote_id] <= i_promote_mshr;
    end
  end

  // Promoted ages, kept from wrapping
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < ENTRIES; p++) begin
      if (i_promote && i_promote_id == IDX_W'(p)) begin
        age_r[p] <= i_promote_age;
      end else begin
        age_r[p] <= age_keep(i_now, age_r[p]);
      end
    end
  end

  assign o_req_seg       = seg_r[o_req_id];
  assign o_req_promoted  = promoted_r[o_req_id];
  assign o_req_age       = age_r[o_req_id];
  assign o_load_seg      = seg_r[i_load_id];
  assign o_info_promoted = promoted_r[i_info_id];
  assign o_info_stale    = stale_r[i_info_id];
  assign o_info_mshr     = mshr_r[i_info_id];

  // A free entry shows the probe in the check stage, which it may take
  for (genvar e = 0; e < ENTRIES; e++) begin : g_order
    assign o_order_seg[e]    = (state_r[e] == P_FREE) ? check_seg_r : seg_r[e];
    assign o_order_issued[e] = (state_r[e] == P_WAIT);
  end

  // Only a dropped entry's read can be of a segment that is written back, so
  // a new write-back waits for its first compare only while one is out
  logic [ENTRIES-1:0] stale_wait;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_stale
    assign stale_wait[e] = (state_r[e] == P_WAIT) && stale_r[e];
  end

  assign o_order_stale = (stale_wait != '0);

  assign o_idle = !check_valid_r && (free_count == CNT_W'(ENTRIES));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_entry_per_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    $onehot0(look_match));
  a_no_read_during_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_tag_we && probe_read));
  a_promote_live : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_promote |-> state_r[i_promote_id] != P_FREE && !promoted_r[i_promote_id]);
  a_drop_unpromoted : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_drop |-> state_r[i_drop_id] != P_FREE && !promoted_r[i_drop_id]);
  a_stale_never_promoted : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (stale_r & promoted_r) == '0);
  a_done_live : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_done |-> state_r[i_done_id] == P_WAIT);
  a_take_not_held : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_req_take |-> !i_order_hold[o_req_id]);
  // Init clears the entries only once every prefetch fill has returned
  a_clear_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> o_idle);
  a_drop_done_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_drop && i_done |-> i_drop_id != i_done_id);
`endif

endmodule
