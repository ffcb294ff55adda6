// ============================================================================
// mcc_dc_miss_waits.sv : read miss wait breakdown in the descriptor cache
// ============================================================================

// Bound into mcc_desc_cache beside mcc_tp_waits, whose package it reads for
// the measured phase. Each host read is followed from its first lookup to
// the compare pass that answers it, and the spans of its list entry are
// added: hold (no MSHR or victim), fill request, downstream request, DRAM,
// fill queue and replay. Enabled by +dc_miss_waits.
module mcc_dc_miss_waits
  import mcc_pkg::*;
#(
    parameter int TRACKERS = 128,
    parameter int ENTRIES  = TRACKERS + 6,
    parameter int ENT_W    = $clog2(ENTRIES)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             b_valid_r,
    input pipe_req_t        b_req_r,
    input logic             from_replay,
    input logic             from_promote,
    input logic             do_hit,
    input logic             merge,
    input logic             miss,
    input logic             promote,
    input logic             hold,
    input logic             hold_hit,
    input logic [ENT_W-1:0] mshr_look_id,
    input logic             mshr_look_locked,
    input logic [ENT_W-1:0] mshr_free_id,
    input logic [ENT_W-1:0] b_mshr_r,
    input logic             mfill_take,
    input logic [ENT_W-1:0] mfill_id,
    input logic             o_ds_valid,
    input logic             i_ds_ready,
    input ds_req_t          o_ds_req,
    input logic             fill_push,
    input logic             i_rsp_valid,
    input ds_rsp_t          i_rsp,
    input logic             fill_mshr_go,
    input logic [ENT_W-1:0] fill_mshr_id,
    input logic             hold_valid,
    input logic             promote_ok,
    input logic             room_fill,
    input int unsigned      active,
    input int unsigned      wbq_free,
    input logic             replay_valid,
    input logic             grant_replay,
    input logic             fill_empty,
    input logic [DESC_WAYS-1:0] b_allowed,
    input logic [DESC_WAYS-1:0] hold_allowed,
    input logic             victim_dirty,
    input logic             mark_block,
    input logic             want_fill,
    input logic             mshr_lock,
    input logic             mshr_unlock,
    input logic             lock_direct,
    input logic             room_wb,
    input logic             room_free,
    input pipe_req_t        replay_req,
    input logic             drain
);

  // Entry events, in cycles
  localparam int EV_ALLOC = 0;  // miss or hold at the compare stage
  localparam int EV_START = 1;  // fill started (miss, or held miss promoted)
  localparam int EV_REQ   = 2;  // fill request taken into the downstream register
  localparam int EV_DS    = 3;  // downstream handshake
  localparam int EV_RSP   = 4;  // response into the fill queue
  localparam int EV_FILL  = 5;  // fill leaves the fill queue
  localparam int EVENTS = 6;
  localparam int SPANS = 7;
  localparam int WORST = 12;

  typedef struct {
    longint unsigned t[EVENTS];
    bit              held;
    bit              pf;  // started by a prefetch entry's promotion
    longint unsigned t_lock;
    longint unsigned t_unlock;
  } entry_s;

  typedef struct {
    bit              on;
    longint unsigned t_look;  // first compare pass
    int              id;
    bit              merged;
    bit              locked;
  } read_s;

  typedef struct {
    longint unsigned total;
    longint unsigned start;
    int unsigned     span[SPANS];
    bit              held;
    bit              merged;
    bit              locked;
    bit              pf;
    int unsigned     lock_span;  // recompaction lock held while the read waited
  } sample_s;

  string span_name[SPANS] = '{
      "hold", "to request", "request wait", "DRAM", "fill queue", "replay", "merge offset"
  };

  bit              enabled;
  longint unsigned now;
  entry_s          ent[ENTRIES];
  read_s           rd[TRACKERS];
  sample_s         worst[$];
  longint unsigned misses, held_reads, merged_reads, locked_reads;
  longint unsigned span_sum[SPANS];
  int unsigned     span_max[SPANS];
  longint unsigned hold_cycles, hold_cap, replay_waits;
  longint unsigned rp_wb, rp_free, rp_other, rp_drains, rp_run, rp_run_max;
  longint unsigned hold_wbq, hold_ways, hold_mark, hold_behind;
  longint unsigned why_cap, why_ways, why_wbq, why_behind, why_mark;
  int unsigned     active_hist[9];

  initial enabled = $test$plusargs("dc_miss_waits");

  function automatic longint unsigned later(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic void finish(int s);
    sample_s         x;
    entry_s          e;
    longint unsigned t0, p[EVENTS];
    e        = ent[rd[s].id];
    x.total  = now - rd[s].t_look;
    x.start  = rd[s].t_look;
    x.held   = e.held;
    x.merged = rd[s].merged;
    x.locked = rd[s].locked;
    x.pf     = e.pf;
    x.lock_span = (e.t_lock > rd[s].t_look && e.t_unlock >= e.t_lock) ? int'(e.t_unlock - e.t_lock) : 0;
    // A read that merges late sees the earlier events as no wait
    t0 = rd[s].t_look;
    for (int k = 0; k < EVENTS; k++) begin
      p[k] = later(e.t[k], (k == 0) ? t0 : p[k-1]);
      if (p[k] > now) p[k] = now;
    end
    x.span[0] = int'(p[EV_START] - p[EV_ALLOC]);
    x.span[1] = int'(p[EV_REQ] - p[EV_START]);
    x.span[2] = int'(p[EV_DS] - p[EV_REQ]);
    x.span[3] = int'(p[EV_RSP] - p[EV_DS]);
    x.span[4] = int'(p[EV_FILL] - p[EV_RSP]);
    x.span[5] = int'(now - p[EV_FILL]);
    x.span[6] = int'(p[EV_ALLOC] - t0);
    for (int k = 0; k < SPANS; k++) begin
      span_sum[k] += x.span[k];
      if (x.span[k] > span_max[k]) span_max[k] = x.span[k];
    end
    misses++;
    if (x.held) held_reads++;
    if (x.merged) merged_reads++;
    if (x.locked) locked_reads++;
    worst.push_back(x);
    worst.rsort with (item.total);
    if (worst.size() > WORST) void'(worst.pop_back());
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      now = 0;
    end else if (enabled) begin
      // Entry events
      if (b_valid_r && (miss || hold) && !from_promote) begin
        ent[mshr_free_id].t[EV_ALLOC] = now;
        for (int k = 1; k < EVENTS; k++) ent[mshr_free_id].t[k] = now;
        ent[mshr_free_id].held = hold;
        ent[mshr_free_id].pf   = promote;
        if (miss || promote) ent[mshr_free_id].t[EV_START] = now;
      end
      if (b_valid_r && hold && mcc_waits_pkg::measuring) begin
        if (from_promote) ;
        else if (active >= MSHRS) why_cap++;
        else if (b_allowed == '0) why_ways++;
        else if (victim_dirty && wbq_free == 0) why_wbq++;
        else if (hold_valid) why_behind++;
        else why_mark++;
      end
      if (b_valid_r && from_promote && (miss || promote || hold_hit)) begin
        ent[b_mshr_r].t[EV_START] = now;
        ent[b_mshr_r].pf          = promote || hold_hit;
      end
      if (mshr_lock) begin
        ent[b_mshr_r].t_lock   = now;
        ent[b_mshr_r].t_unlock = 0;
      end
      if (lock_direct) begin
        ent[mshr_free_id].t_lock   = now;
        ent[mshr_free_id].t_unlock = 0;
      end
      if (mshr_unlock) ent[mshr_look_id].t_unlock = now;
      if (mfill_take) ent[mfill_id].t[EV_REQ] = now;
      if (o_ds_valid && i_ds_ready && !o_ds_req.write && o_ds_req.tag.kind == TAG_DESC
          && 32'(o_ds_req.tag.index) < ENTRIES)
        ent[o_ds_req.tag.index].t[EV_DS] = now;
      if (fill_push && i_rsp.tag.kind == TAG_DESC && 32'(i_rsp.tag.index) < ENTRIES)
        ent[i_rsp.tag.index].t[EV_RSP] = now;
      if (fill_mshr_go) ent[fill_mshr_id].t[EV_FILL] = now;

      // Reads of host slots
      if (b_valid_r && 32'(b_req_r.slot) < TRACKERS
          && (b_req_r.op == OP_READ || b_req_r.op == OP_PREAD)) begin
        automatic int s = int'(b_req_r.slot);
        if (!from_replay && !from_promote) begin
          if (merge && mcc_waits_pkg::measuring) begin
            rd[s].on     = 1'b1;
            rd[s].t_look = now;
            rd[s].id     = int'(mshr_look_id);
            rd[s].merged = 1'b1;
            rd[s].locked = mshr_look_locked;
          end else if ((miss || hold) && mcc_waits_pkg::measuring) begin
            rd[s].on     = 1'b1;
            rd[s].t_look = now;
            rd[s].id     = int'(mshr_free_id);
            rd[s].merged = 1'b0;
            rd[s].locked = 1'b0;
          end else begin
            rd[s].on = 1'b0;
          end
        end else if (from_replay && do_hit && rd[s].on) begin
          finish(s);
          rd[s].on = 1'b0;
        end
      end

      // Held misses waiting, and why
      if (mcc_waits_pkg::measuring) begin
        if (hold_valid) begin
          hold_cycles++;
          if (!room_fill && active >= MSHRS) hold_cap++;
          else if (!room_fill) hold_wbq++;
          else if (mark_block) hold_mark++;
          else if (!promote_ok) hold_ways++;
          else hold_behind++;
        end
        if (replay_valid && !grant_replay && fill_empty) begin
          replay_waits++;
          if ((replay_req.op == OP_WRITE || replay_req.op == OP_PWRITE || replay_req.op == OP_DEALLOC)
              && !room_wb) rp_wb++;
          else if ((replay_req.op == OP_WRITE || replay_req.op == OP_PWRITE || replay_req.op == OP_DEALLOC)
                   && !room_free) rp_free++;
          else rp_other++;
          if (drain) rp_drains++;
          rp_run++;
          if (rp_run > rp_run_max) rp_run_max = rp_run;
        end else begin
          rp_run = 0;
        end
        active_hist[(active * 8 / MSHRS > 8) ? 8 : active * 8 / MSHRS]++;
      end
      now++;
    end
  end

  final begin
    if (enabled && misses != 0) begin
      $display("dc_miss_waits: %0d read misses after the warm-up (%0d held, %0d merged, %0d merged into a lock), cycles per span (mean, max)",
               misses, held_reads, merged_reads, locked_reads);
      for (int k = 0; k < SPANS; k++)
        $display("dc_miss_waits: %-14s %7.1f %5d", span_name[k],
                 real'(span_sum[k]) / real'(misses), span_max[k]);
      $display("dc_miss_waits: cycles with a held miss %0d: MSHRs all busy %0d, write-back or entry room %0d, mark %0d, victim way %0d, granted or passed over %0d; replay offers refused %0d",
               hold_cycles, hold_cap, hold_wbq, hold_mark, hold_ways, hold_behind, replay_waits);
      $display("dc_miss_waits: replay offers refused %0d: write-buffer room %0d, free-queue room %0d, other %0d; drains in them %0d; longest run %0d",
               replay_waits, rp_wb, rp_free, rp_other, rp_drains, rp_run_max);
      $display("dc_miss_waits: misses held at the compare stage: MSHRs all busy %0d, no victim way %0d, dirty victim and no write-back entry %0d, behind an older held miss %0d, mark %0d",
               why_cap, why_ways, why_wbq, why_behind, why_mark);
      $display("dc_miss_waits: MSHRs busy by eighths of %0d: %0d %0d %0d %0d %0d %0d %0d %0d %0d", MSHRS,
               active_hist[0], active_hist[1], active_hist[2], active_hist[3], active_hist[4],
               active_hist[5], active_hist[6], active_hist[7], active_hist[8]);
      $display("dc_miss_waits: worst misses, cycles of hold, to request, request wait, DRAM, fill queue, replay, merge offset");
      foreach (worst[i]) begin
        automatic string line = "";
        for (int k = 0; k < SPANS; k++) line = {line, $sformatf(" %4d", worst[i].span[k])};
        $display("dc_miss_waits: worst %2d at %0d total %4d held %0d merged %0d locked %0d pf %0d lock %0d spans%s",
                 i, worst[i].start, worst[i].total, worst[i].held, worst[i].merged,
                 worst[i].locked, worst[i].pf, worst[i].lock_span, line);
      end
    end
  end

endmodule

bind mcc_desc_cache mcc_dc_miss_waits #(
    .TRACKERS(TRACKERS),
    .ENTRIES (ENTRIES),
    .ENT_W   (ENT_W)
) u_dc_miss_waits (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .b_valid_r       (b_valid_r),
    .b_req_r         (b_req_r),
    .from_replay     (from_replay),
    .from_promote    (u_cmp.from_promote),
    .do_hit          (do_hit),
    .merge           (u_cmp.merge),
    .miss            (miss),
    .promote         (promote),
    .hold            (u_cmp.hold),
    .hold_hit        (hold_hit),
    .mshr_look_id    (mshr_look_id),
    .mshr_look_locked(mshr_look_locked),
    .mshr_free_id    (mshr_free_id),
    .b_mshr_r        (b_mshr_r),
    .mfill_take      (mfill_take),
    .mfill_id        (mfill_id),
    .o_ds_valid      (o_ds_valid),
    .i_ds_ready      (i_ds_ready),
    .o_ds_req        (o_ds_req),
    .fill_push       (u_arb.fill_push),
    .i_rsp_valid     (i_rsp_valid),
    .i_rsp           (i_rsp),
    .fill_mshr_go    (fill_mshr_go),
    .fill_mshr_id    (fill_mshr_id),
    .hold_valid      (hold_valid),
    .promote_ok      (u_arb.promote_ok),
    .room_fill       (u_arb.promote_room),
    .active          (int'(mshr_active_count)),
    .wbq_free        (int'(wbq_free_count)),
    .replay_valid    (replay_valid),
    .grant_replay    (grant_replay),
    .fill_empty      (fill_empty),
    .b_allowed       (b_allowed),
    .hold_allowed    (hold_allowed),
    .victim_dirty    (u_cmp.victim_dirty),
    .mark_block      (mark_block),
    .want_fill       (u_cmp.want_fill),
    .mshr_lock       (mshr_lock),
    .mshr_unlock     (mshr_unlock),
    .lock_direct     (mshr_alloc && mshr_alloc_locked),
    .room_wb         (u_arb.room_wb),
    .room_free       (u_arb.room_free),
    .replay_req      (replay_req),
    .drain           (drain)
);
