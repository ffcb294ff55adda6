// ============================================================================
// mcc_dc_wbuf.sv : descriptor write buffer in front of the data RAM
// ============================================================================

module mcc_dc_wbuf
  import mcc_pkg::*;
  import mcc_dc_pkg::*;
#(
  parameter int ENTRIES = 16,
  parameter int SET_W   = 8,
  localparam int IDX_W  = $clog2(ENTRIES),
  localparam int CNT_W  = $clog2(ENTRIES + 1),
  localparam int WAY_W  = $clog2(DESC_WAYS)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_clear,

  // Lookup from the arbitration stage, data in the compare stage: the
  // segment of each grant, and the grant
  input  logic             i_look_en,
  input  logic [DC_LOOK_SRCS-1:0] i_look_sel,
  input  logic [DC_LOOK_SRCS-1:0][SEG_W-1:0] i_look_segs,
  output logic             o_look_hit,
  output logic [IDX_W-1:0] o_look_idx,
  output desc_t            o_look_desc,

  // Update from the compare stage
  input  logic             i_upd_valid,
  input  logic             i_upd_alloc,
  input  logic [IDX_W-1:0] i_upd_idx,
  input  logic [SEG_W-1:0] i_upd_seg,
  input  logic [WAY_W-1:0] i_upd_way,
  output logic [IDX_W-1:0] o_free_idx,
  output logic [CNT_W-1:0] o_count,

  // Data of the update, registered, a cycle after it
  input  logic             i_wr_valid,
  input  logic [IDX_W-1:0] i_wr_idx,
  input  desc_t            i_wr_desc,

  // Drain to the data RAM
  output logic             o_drain_valid,
  output logic [SET_W-1:0] o_drain_set,
  output logic [WAY_W-1:0] o_drain_way,
  output desc_t            o_drain_desc,
  input  logic             i_drain
);

  logic [ENTRIES-1:0]             valid_r;
  logic [ENTRIES-1:0]             valid;
  logic [ENTRIES-1:0][SEG_W-1:0]  seg_r;
  logic [ENTRIES-1:0][WAY_W-1:0]  way_r;
  logic [IDX_W-1:0]               drain_ptr_r;
  logic [IDX_W-1:0]               drain_idx;
  logic                           drain_next;

  // ==========================================================================
  // Lookup
  // ==========================================================================

  // Every candidate segment is compared and encoded before the grant is
  // known; the grant, one-hot, then picks a result
  logic [DC_LOOK_SRCS-1:0][ENTRIES-1:0] cand_match;
  logic [DC_LOOK_SRCS-1:0]              cand_hit;
  logic [DC_LOOK_SRCS-1:0][IDX_W-1:0]   cand_idx;
  logic [ENTRIES-1:0]                   look_match;

  // An update reaches the entry flags a cycle late, from the registers of its
  // RAM write, so that its late decision drives none of them. Every read of
  // the flags sees it through this bypass, as though it had been written.
  logic [ENTRIES-1:0] wr_sel;

  always_comb begin
    wr_sel = '0;
    wr_sel[i_wr_idx] = i_wr_valid;
  end

  assign valid = valid_r | wr_sel;

  always_comb begin
    for (int c = 0; c < DC_LOOK_SRCS; c++) begin
      cand_hit[c] = 1'b0;
      cand_idx[c] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        cand_match[c][e] = valid[e] && (seg_r[e] == i_look_segs[c]);
        if (cand_match[c][e]) begin
          cand_hit[c] = 1'b1;
          cand_idx[c] = IDX_W'(e);
        end
      end
    end
  end

  always_comb begin
    o_look_hit = 1'b0;
    o_look_idx = '0;
    look_match = '0;
    for (int c = 0; c < DC_LOOK_SRCS; c++) begin
      if (i_look_sel[c]) begin
        o_look_hit = o_look_hit | cand_hit[c];
        o_look_idx = o_look_idx | cand_idx[c];
        look_match = look_match | cand_match[c];
      end
    end
  end

  // ==========================================================================
  // Free entry and occupancy
  // ==========================================================================

  always_comb begin
    o_free_idx = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid[e]) begin
        o_free_idx = IDX_W'(e);
      end
    end
  end

  always_comb begin
    o_count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      o_count = o_count + CNT_W'(valid[e]);
    end
  end

  // ==========================================================================
  // Drain choice, round robin from the last drained entry
  // ==========================================================================

  // Entries already staged or being read are left out
  localparam int STAGES = 2;

  logic [STAGES-1:0]            stage_valid_r;
  logic [STAGES-1:0][IDX_W-1:0] stage_idx_r;
  desc_t [STAGES-1:0]           stage_desc_r;
  logic                         stage_read_r;
  logic [IDX_W-1:0]             stage_read_idx_r;
  logic                         stage_read_ok_r;
  logic                         stage_read_dest_r;
  logic [STAGES-1:0]            stage_upd_r;
  logic                         stage_read_upd_r;
  logic [STAGES-1:0]            stage_drop;
  logic [STAGES-1:0]            stage_valid;
  logic [ENTRIES-1:0]           drain_busy;
  logic [ENTRIES-1:0]           drain_cand;

  // A staged copy whose entry the last cycle updated is dropped now, when
  // that update's write comes, and counts as gone. Whether the staged entry
  // is the updated one was compared a cycle ahead, without the update's
  // late decision.
  assign stage_drop  = {STAGES{i_wr_valid}} & stage_upd_r;
  assign stage_valid = stage_valid_r & ~stage_drop;

  always_comb begin
    drain_busy = '0;
    for (int p = 0; p < STAGES; p++) begin
      if (stage_valid_r[p]) begin
        drain_busy[stage_idx_r[p]] = drain_busy[stage_idx_r[p]] || !stage_drop[p];
      end
    end
    if (stage_read_r) begin
      drain_busy[stage_read_idx_r] = 1'b1;
    end
  end

  assign drain_cand = valid & ~drain_busy;

  always_comb begin
    logic [IDX_W-1:0] idx;
    drain_next = 1'b0;
    drain_idx  = '0;
    for (int k = ENTRIES - 1; k >= 0; k--) begin
      idx = IDX_W'(drain_ptr_r + IDX_W'(k));
      if (drain_cand[idx]) begin
        drain_next = 1'b1;
        drain_idx  = idx;
      end
    end
  end

  // ==========================================================================
  // Data RAM and drain staging
  // ==========================================================================

  // The read port serves the lookup, and in every other cycle reads the next
  // entry to drain while a staging register is free for it. The read's data
  // drains in the cycle it arrives, or waits in a staging register, so a
  // drain can follow in every cycle. A staged copy is dropped when its entry
  // is updated, also in the cycle of its read, because a read of the address
  // written in the same cycle returns the old contents. An update's data
  // reaches the RAM a cycle after its entry, so a read in the cycle of the
  // update or of its write is stale. A copy drained in the cycle of its
  // entry's update is harmless, because the entry then stays for the newer
  // copy. Each drop takes effect in the cycle of the update's write (above).
  logic              look_read;
  logic              stage_read;
  logic [DESC_W-1:0] ram_rdata;
  logic              wr_hit_drain;
  logic              look_byp_r;
  desc_t             look_byp_desc_r;
  logic              stage_room;
  logic              stage_free_slot;
  logic              read_live;
  logic              out_from_read;
  logic              out_slot;
  logic [IDX_W-1:0]  out_idx;
  logic              read_keep;

  // A read may start while at most one staging place is taken, so its data
  // always finds a free register, the one that a read in flight leaves
  assign stage_room      = (32'(stage_valid[0]) + 32'(stage_valid[1]) + 32'(stage_read_r)) <= 1;
  assign stage_free_slot = stage_read_r ? !stage_read_dest_r : stage_valid[0];

  assign look_read     = i_look_en && o_look_hit;
  assign wr_hit_drain  = i_wr_valid && i_wr_idx == drain_idx;
  assign stage_read    = !look_read && drain_next && stage_room;

  mcc_ram_1r1w #(
    .DEPTH (ENTRIES),
    .WIDTH (DESC_W)
  ) u_data (
    .i_clk   (i_clk),
    .i_we    (i_wr_valid),
    .i_waddr (i_wr_idx),
    .i_wdata (DESC_W'(i_wr_desc)),
    .i_re    (look_read || stage_read),
    .i_raddr (look_read ? o_look_idx : drain_idx),
    .o_rdata (ram_rdata)
  );

  // Lookup bypass: a lookup in the cycle of its entry's write reads the old
  // contents, so the written data is kept and answers in its place. The test
  // takes the match vector, not the encoded index, to stay off the lookup path.
  logic               look_byp_nxt;

  assign look_byp_nxt = i_look_en && ((look_match & wr_sel) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      look_byp_r <= 1'b0;
    end else begin
      look_byp_r <= look_byp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    look_byp_desc_r <= i_wr_desc;
  end

  assign o_look_desc = look_byp_r ? look_byp_desc_r : desc_t'(ram_rdata);

  // Drain output: a staged copy first, else the data of the read
  // The read kept by an update of its entry is dropped in the next cycle
  assign read_live     = stage_read_r && stage_read_ok_r && !(i_wr_valid && stage_read_upd_r);
  assign out_from_read = (stage_valid == '0);
  assign out_slot      = !stage_valid[0];
  assign out_idx       = out_from_read ? stage_read_idx_r : stage_idx_r[out_slot];
  assign read_keep     = read_live && !(i_drain && out_from_read);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_read_r  <= 1'b0;
      stage_valid_r <= '0;
    end else begin
      stage_read_r  <= stage_read;
      stage_valid_r <= stage_valid;
      for (int p = 0; p < STAGES; p++) begin
        if (i_drain && !out_from_read && out_slot == 1'(p)) begin
          stage_valid_r[p] <= 1'b0;
        end
      end
      if (read_keep) begin
        stage_valid_r[stage_read_dest_r] <= 1'b1;
      end
    end
  end

  // Whether an update now names the entry that each staging register holds
  // in the next cycle, and the entry of a read that starts now
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < STAGES; p++) begin
      stage_upd_r[p] <= (stage_read_r && stage_read_dest_r == 1'(p))
                        ? (i_upd_idx == stage_read_idx_r) : (i_upd_idx == stage_idx_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_read) begin
      stage_read_idx_r  <= drain_idx;
      stage_read_ok_r   <= !wr_hit_drain;
      stage_read_upd_r  <= i_upd_idx == drain_idx;
      stage_read_dest_r <= stage_free_slot;
    end
    // Loaded on every arriving read, which finds its place free, so the
    // wide load stays off the update's compare path; read_keep sets the flag
    if (stage_read_r) begin
      stage_idx_r[stage_read_dest_r]  <= stage_read_idx_r;
      stage_desc_r[stage_read_dest_r] <= desc_t'(ram_rdata);
    end
  end

  assign o_drain_valid = (stage_valid != '0) || read_live;
  assign o_drain_set   = SET_W'(seg_r[out_idx]);
  assign o_drain_way   = way_r[out_idx];
  assign o_drain_desc  = out_from_read ? desc_t'(ram_rdata) : stage_desc_r[out_slot];

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r     <= '0;
      drain_ptr_r <= '0;
    end else begin
      // A drained entry that is updated in the same cycle stays, holding the
      // newer copy: the update's flag is set in the next cycle
      valid_r <= valid;
      if (i_drain && o_drain_valid) begin
        valid_r[out_idx] <= 1'b0;
        drain_ptr_r      <= out_idx + 1'b1;
      end
    end
  end

  // An update of a live entry keeps its segment and way, and only a free
  // entry is allocated, so the segment and way are written into the entry
  // named by the update whenever it is free, without waiting for the late
  // decision to update. A free entry's segment and way are never read.
  always_ff @(posedge i_clk) begin
    if (!valid[i_upd_idx]) begin
      seg_r[i_upd_idx]  <= i_upd_seg;
      way_r[i_upd_idx]  <= i_upd_way;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_entry_per_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(look_match));
  a_alloc_free_entry : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_upd_valid && i_upd_alloc |-> !valid[i_upd_idx]);
  a_staged_entry_live : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_drain_valid |-> valid[out_idx]);
  a_update_same_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_upd_valid && !i_upd_alloc |-> valid[i_upd_idx] && seg_r[i_upd_idx] == i_upd_seg
                                    && way_r[i_upd_idx] == i_upd_way);
  a_write_follows_update : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_wr_valid |-> $past(i_upd_valid) && i_wr_idx == $past(i_upd_idx));
  a_staged_copy_fresh : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_drain_valid |-> !(i_wr_valid && i_wr_idx == out_idx));
  a_stage_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    read_keep |-> !stage_valid[stage_read_dest_r]
                  || (i_drain && !out_from_read && out_slot == stage_read_dest_r));
  a_stage_dest_free : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    stage_read_r |-> !stage_valid[stage_read_dest_r]);
  a_stage_distinct : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    stage_valid == '1 |-> stage_idx_r[0] != stage_idx_r[1]);
  // The flags seen through the bypass are those that the update sets
  a_update_seen : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_upd_valid |=> valid[$past(i_upd_idx)]);
  a_stage_drop : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_upd_valid ##1 stage_valid_r[0] && stage_idx_r[0] == $past(i_upd_idx) |-> !stage_valid[0]);
`endif

endmodule
