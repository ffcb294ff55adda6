// ============================================================================
// mcc_tp_waits.sv : read wait breakdown in the tracker pool
// ============================================================================

// Shared by the monitors bound in the tracker pool, the arbiter and the
// descriptor cache
package mcc_waits_pkg;
  longint unsigned ar_time   [256];  // downstream AR handshake of a line read, by slot
  longint unsigned r_beats;           // downstream R beats taken
  longint unsigned ar_reads;          // downstream AR handshakes
  longint unsigned cycles;            // cycles out of reset
  int unsigned     mshr_peak;         // most MSHRs busy at once
  bit              measuring;         // past the reads left out
endpackage

module mcc_tp_waits
  import mcc_pkg::*;
#(
    parameter  int TRACKERS = 128,
    parameter  int ENTRIES  = TRACKERS + RESERVED_SLOTS,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             alloc,
    input logic               [HSLOT_W-1:0] free_slot,
    input host_req_t                        i_req,
    input logic                             o_pipe_valid,
    input logic                             i_pipe_ready,
    input pipe_req_t                        o_pipe_req,
    input logic                             bop_take,
    input burst_op_t                        i_bop,
    input logic               [ENTRIES-1:0] bt_granted,
    input logic               [ENTRIES-1:0] bt_issued,
    input logic               [ENTRIES-1:0] bt_writer,
    input logic               [ENTRIES-1:0] bt_sent,
    input logic                             rsp_line,
    input logic               [HSLOT_W-1:0] rsp_slot,
    input logic                             ret_emit,
    input logic               [HSLOT_W-1:0] ret_slot,
    input logic              [TRACKERS-1:0] release_vec,
    input logic              [TRACKERS-1:0] line_blocked,
    input logic                             pr_take,
    input logic               [HSLOT_W-1:0] pr_take_slot
);

  // Steps of one read, in cycles from the previous step
  localparam int STEPS = 7;
  localparam int BINS = 16;
  localparam int BIN_W = 32;
  localparam int WORST = 10;

  typedef struct {
    longint unsigned t[STEPS+1];
    bit              read;
    bit              taken;  // line taken from a buffered write, never offered
    bit              access;
    int unsigned     blocked;
    int unsigned     stalled;
  } track_t;

  typedef struct {
    longint unsigned total;
    longint unsigned start;
    int unsigned     span[STEPS];
    bit              access;
    int unsigned     blocked;
    int unsigned     stalled;
  } sample_t;

  string step_name[STEPS] = '{
      "before pipeline",
      "descriptor pipeline",
      "burst check",
      "arbiter",
      "DRAM and decode",
      "decompress",
      "return to release"
  };

  track_t          slot[TRACKERS];
  longint unsigned now;
  bit              enabled;
  int unsigned     histogram[STEPS][BINS];
  longint unsigned step_sum[STEPS];
  int unsigned     step_max[STEPS];
  longint unsigned reads;
  sample_t         worst[$];
  longint unsigned pipe_stall;

  // Reads before the measured phase (the warm-up reads of a test) are left out
  int unsigned     skip;
  int unsigned     seen;

  // Writes of the measured phase: allocation to result, then result to done
  longint unsigned w_alloc[TRACKERS];
  longint unsigned w_bop[TRACKERS];
  bit              w_on[TRACKERS];
  longint unsigned w_count, w_sum_front, w_sum_back;
  longint unsigned w_worst_front[$], w_worst_back[$], w_worst_at[$];

  // Write groups of the measured phase by their leader: arrival at the burst
  // check to the grant, the grant to the handoff, the handoff to the release
  longint unsigned g_t[TRACKERS][4];
  bit              g_on[TRACKERS];
  longint unsigned g_count, g_sum[3], g_max[3];

  // Offers to the descriptor pipeline in the measured phase, by operation
  // (retry counts unparked writes), and reads accepted while an older read
  // of the measured phase still waited unblocked before the pipeline
  longint unsigned offer_op[16];
  longint unsigned offer_retry;
  longint unsigned inversions, inversion_reads, inversion_max;
  longint unsigned write_head;  // refused cycles with a write offered and a read waiting

  initial begin
    enabled = $test$plusargs("tp_waits");
    skip    = 0;
    seen    = 0;
    void'($value$plusargs("tp_waits_skip=%d", skip));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now <= 0;
    end else begin
      now <= now + 1;
    end
  end

  function automatic void finish_read(int s);
    sample_t sample;
    sample.total  = slot[s].t[STEPS] - slot[s].t[0];
    sample.start  = slot[s].t[0];
    sample.access = slot[s].access;
    sample.blocked = slot[s].blocked;
    sample.stalled = slot[s].stalled;
    for (int k = 0; k < STEPS; k++) begin
      longint unsigned t0 = slot[s].t[k];
      longint unsigned t1 = slot[s].t[k+1];
      sample.span[k] = (t1 >= t0) ? int'(t1 - t0) : 0;
      step_sum[k] += sample.span[k];
      if (sample.span[k] > step_max[k]) step_max[k] = sample.span[k];
      histogram[k][(sample.span[k] / BIN_W < BINS) ? sample.span[k] / BIN_W : BINS-1]++;
    end
    reads++;
    worst.push_back(sample);
    worst.rsort with (item.total);
    if (worst.size() > WORST) void'(worst.pop_back());
  endfunction

  // Steps without an event of their own (zero lines) take the time of the next
  always @(posedge i_clk) begin
    if (enabled && i_rst_n) begin
      if (alloc && !i_req.write && i_req.err == RESP_OKAY && seen++ < skip) begin
        slot[free_slot].read = 1'b0;
      end else if (alloc && !i_req.write && i_req.err == RESP_OKAY) begin
        mcc_waits_pkg::measuring = 1'b1;
        slot[free_slot].read   = 1'b1;
        slot[free_slot].taken  = 1'b0;
        slot[free_slot].access = 1'b0;
        slot[free_slot].blocked = 0;
        slot[free_slot].stalled = 0;
        for (int k = 0; k <= STEPS; k++) slot[free_slot].t[k] = now;
      end else if (alloc) begin
        slot[free_slot].read = 1'b0;
      end
      for (int s = 0; s < TRACKERS; s++) begin
        if (bt_writer[s] && !g_on[s] && mcc_waits_pkg::measuring) begin
          g_on[s] = 1'b1;
          for (int k = 0; k < 4; k++) g_t[s][k] = now;
        end else if (g_on[s] && bt_writer[s]) begin
          if (!bt_granted[s]) begin
            g_t[s][1] = now;
            g_t[s][2] = now;
          end
          if (!bt_sent[s]) g_t[s][2] = now;
        end else if (g_on[s]) begin
          g_on[s] = 1'b0;
          g_t[s][3] = now;
          g_count++;
          for (int k = 0; k < 3; k++) begin
            g_sum[k] += g_t[s][k+1] - g_t[s][k];
            if (g_t[s][k+1] - g_t[s][k] > g_max[k]) g_max[k] = g_t[s][k+1] - g_t[s][k];
          end
        end
      end
      if (alloc) w_on[free_slot] = i_req.write && mcc_waits_pkg::measuring;
      if (alloc && w_on[free_slot]) begin
        w_alloc[free_slot] = now;
        w_bop[free_slot]   = now;
      end
      if (bop_take && int'(i_bop.slot) < TRACKERS && w_on[int'(i_bop.slot)]
          && i_bop.kind == BOP_WRITE)
        w_bop[int'(i_bop.slot)] = now;
      for (int s = 0; s < TRACKERS; s++) begin
        if (release_vec[s] && w_on[s]) begin
          w_on[s] = 1'b0;
          w_count++;
          w_sum_front += w_bop[s] - w_alloc[s];
          w_sum_back  += now - w_bop[s];
          w_worst_front.push_back(w_bop[s] - w_alloc[s]);
          w_worst_back.push_back(now - w_bop[s]);
          w_worst_at.push_back(w_alloc[s]);
        end
      end
      if (o_pipe_valid && i_pipe_ready && int'(o_pipe_req.slot) < TRACKERS
          && mcc_waits_pkg::measuring) begin
        automatic int taken = int'(o_pipe_req.slot);
        offer_op[o_pipe_req.op]++;
        if (o_pipe_req.retry) offer_retry++;
        if (slot[taken].read) begin
          automatic longint unsigned older = 0;
          for (int s = 0; s < TRACKERS; s++)
            if (s != taken && slot[s].read && !slot[s].taken && slot[s].t[1] == slot[s].t[0]
                && !line_blocked[s]
                && slot[s].t[0] < slot[taken].t[0]) begin
              older++;
              if (now - slot[s].t[0] > inversion_max) inversion_max = now - slot[s].t[0];
            end
          inversions += older;
          if (older != 0) inversion_reads++;
        end
      end
      if (o_pipe_valid && !i_pipe_ready && mcc_waits_pkg::measuring
          && (o_pipe_req.op == OP_WRITE || o_pipe_req.op == OP_PWRITE)) begin
        automatic bit waiting = 1'b0;
        for (int s = 0; s < TRACKERS; s++)
          if (slot[s].read && !slot[s].taken && slot[s].t[1] == slot[s].t[0]) waiting = 1'b1;
        if (waiting) write_head++;
      end
      if (o_pipe_valid && i_pipe_ready && int'(o_pipe_req.slot) < TRACKERS
          && slot[int'(o_pipe_req.slot)].read) begin
        for (int k = 1; k <= STEPS; k++) slot[int'(o_pipe_req.slot)].t[k] = now;
      end
      if (bop_take && int'(i_bop.slot) < TRACKERS && slot[int'(i_bop.slot)].read) begin
        for (int k = 2; k <= STEPS; k++) slot[int'(i_bop.slot)].t[k] = now;
        slot[int'(i_bop.slot)].access = (i_bop.kind == BOP_READ);
      end
      if (pr_take) slot[pr_take_slot].taken = 1'b1;
      if (o_pipe_valid && !i_pipe_ready) pipe_stall++;
      for (int s = 0; s < TRACKERS; s++) begin
        if (slot[s].read && slot[s].t[1] == slot[s].t[0]) begin
          if (line_blocked[s]) slot[s].blocked++;
          else if (o_pipe_valid && !i_pipe_ready) slot[s].stalled++;
        end
        // Burst check: from the result to the line read handed to the arbiter
        if (slot[s].read && slot[s].access) begin
          if (bt_issued[s] && slot[s].t[3] == slot[s].t[2])
            for (int k = 3; k <= STEPS; k++) slot[s].t[k] = now;
        end
      end
      // Arbiter: up to the downstream AR; DRAM and decode: up to the response
      if (rsp_line && slot[rsp_slot].read) begin
        if (mcc_waits_pkg::ar_time[rsp_slot] >= slot[rsp_slot].t[3])
          slot[rsp_slot].t[4] = mcc_waits_pkg::ar_time[rsp_slot];
        for (int k = 5; k <= STEPS; k++) slot[rsp_slot].t[k] = now;
      end
      if (ret_emit && slot[ret_slot].read)
        for (int k = 6; k <= STEPS; k++) slot[ret_slot].t[k] = now;
      for (int s = 0; s < TRACKERS; s++) begin
        if (release_vec[s] && slot[s].read) begin
          slot[s].t[STEPS] = now;
          finish_read(s);
          slot[s].read = 1'b0;
        end
      end
    end
  end

  final begin
    if (enabled && reads != 0) begin
      $display("tp_waits: %0d reads after the first %0d, cycles per step (mean, max, histogram in bins of %0d)",
               reads, skip, BIN_W);
      $display("tp_waits: %0d cycles with a pipeline request refused", pipe_stall);
      $display("tp_waits: offers accepted by the pipeline, read %0d, partial-write first pass %0d, write %0d, partial-write second pass %0d, unparked writes %0d",
               offer_op[OP_READ], offer_op[OP_PREAD], offer_op[OP_WRITE], offer_op[OP_PWRITE],
               offer_retry);
      $display("tp_waits: reads accepted while an older unblocked read waited %0d (older reads %0d, longest wait %0d), refused cycles with a write offered and a read waiting %0d",
               inversion_reads, inversions, inversion_max, write_head);
      for (int k = 0; k < STEPS; k++) begin
        automatic string line = "";
        for (int b = 0; b < BINS; b++) line = {line, $sformatf(" %0d", histogram[k][b])};
        $display("tp_waits: %-24s %7.1f %5d |%s", step_name[k], real'(step_sum[k]) / real'(reads),
                 step_max[k], line);
      end
      $display("tp_waits: worst reads, cycles before pipeline, pipeline, burst check, arbiter, DRAM and decode, decompress, return");
      foreach (worst[i]) begin
        automatic string line = "";
        for (int k = 0; k < STEPS; k++) line = {line, $sformatf(" %4d", worst[i].span[k])};
        $display("tp_waits: worst %2d at %0d total %4d dram %0d line check %4d refused %4d steps%s",
                 i, worst[i].start, worst[i].total, worst[i].access, worst[i].blocked,
                 worst[i].stalled, line);
      end
      $display("tp_waits: measured phase, downstream read channel %0d R beats in %0d cycles, utilisation %.3f, %0d AR",
               mcc_waits_pkg::r_beats, mcc_waits_pkg::cycles,
               real'(mcc_waits_pkg::r_beats) / real'(mcc_waits_pkg::cycles), mcc_waits_pkg::ar_reads);
      $display("tp_waits: measured phase, peak MSHRs busy %0d", mcc_waits_pkg::mshr_peak);
      if (g_count != 0)
        $display("tp_waits: %0d write groups, mean (max) cycles at the burst check %.1f (%0d), to the burst writer %.1f (%0d), in the burst writer %.1f (%0d)",
                 g_count, real'(g_sum[0]) / real'(g_count), g_max[0], real'(g_sum[1]) / real'(g_count),
                 g_max[1], real'(g_sum[2]) / real'(g_count), g_max[2]);
      if (w_count != 0) begin
        automatic int order[$];
        for (int i = 0; i < w_worst_front.size(); i++) order.push_back(i);
        order.rsort with (w_worst_front[item] + w_worst_back[item]);
        $display("tp_waits: %0d writes, mean %.1f cycles from allocation to the last result, %.1f from it to done",
                 w_count, real'(w_sum_front) / real'(w_count), real'(w_sum_back) / real'(w_count));
        for (int i = 0; i < 5 && i < order.size(); i++)
          $display("tp_waits: worst write %0d at %0d: %0d cycles to the last result, %0d to done", i,
                   w_worst_at[order[i]], w_worst_front[order[i]], w_worst_back[order[i]]);
      end
    end
  end

endmodule

bind mcc_tracker_pool mcc_tp_waits #(
    .TRACKERS(TRACKERS)
) u_tp_waits (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .alloc       (alloc),
    .free_slot   (free_slot),
    .i_req       (i_req),
    .o_pipe_valid(o_pipe_valid),
    .i_pipe_ready(i_pipe_ready),
    .o_pipe_req  (o_pipe_req),
    .bop_take    (bop_take),
    .i_bop       (i_bop),
    .bt_granted  (bt_granted),
    .bt_issued   (bt_issued),
    .bt_writer   (bt_writer),
    .bt_sent     (bt_sent),
    .rsp_line    (rsp_line),
    .rsp_slot    (rsp_slot),
    .ret_emit    (ret_emit),
    .ret_slot    (ret_slot),
    .release_vec (release_vec),
    .line_blocked(line_blocked),
    .pr_take     (pr_take),
    .pr_take_slot(pr_take_slot)
);

// Downstream AR of each line read and the read channel's use
module mcc_ma_waits
  import mcc_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               ar_push,
    input logic [DS_ID_W-1:0] id_next,
    input ds_req_t            issue_req,
    input logic               o_arvalid,
    input logic               i_arready,
    input logic [DS_ID_W-1:0] o_arid,
    input logic               i_rvalid,
    input logic               o_rready
);

  ds_tag_t         id_tag[1 << DS_ID_W];
  longint unsigned now;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      now = 0;
    end else begin
      now++;
      if (ar_push) id_tag[id_next] = issue_req.tag;
      if (o_arvalid && i_arready) begin
        if (id_tag[o_arid].kind == TAG_LINE) mcc_waits_pkg::ar_time[id_tag[o_arid].index] = now;
      end
      // Channel use over the measured phase only
      if (mcc_waits_pkg::measuring) begin
        mcc_waits_pkg::cycles++;
        if (o_arvalid && i_arready) mcc_waits_pkg::ar_reads++;
        if (i_rvalid && o_rready) mcc_waits_pkg::r_beats++;
      end
    end
  end

endmodule

bind mcc_mem_arbiter mcc_ma_waits u_ma_waits (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .ar_push  (ar_push),
    .id_next  (id_next),
    .issue_req(issue_req),
    .o_arvalid(o_arvalid),
    .i_arready(i_arready),
    .o_arid   (o_arid),
    .i_rvalid (i_rvalid),
    .o_rready (o_rready)
);

// Why the descriptor pipeline refuses a host request
module mcc_dc_waits
  import mcc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_req_valid,
    input logic o_req_ready,
    input logic fill_empty,
    input logic grant_replay,
    input logic grant_flush,
    input logic [1:0] grant_bg,
    input logic room_miss,
    input logic req_ok,
    input logic flush_block,
    input int unsigned mshr_busy,
    input logic [15:0] op_room,
    input pipe_req_t i_req
);

  bit              enabled;
  longint unsigned refused, fill, replay, background, no_mshr, other;
  longint unsigned flushing, no_victim, no_op_room, run, longest, longest_at;
  longint unsigned now;

  initial enabled = $test$plusargs("tp_waits");

  always @(posedge i_clk) begin
    if (i_rst_n && mcc_waits_pkg::measuring && mshr_busy > mcc_waits_pkg::mshr_peak)
      mcc_waits_pkg::mshr_peak = mshr_busy;
    if (enabled && i_rst_n && i_req_valid && !o_req_ready) begin
      refused++;
      if (!fill_empty) fill++;
      else if (grant_replay || grant_flush) replay++;
      else if (grant_bg != '0) background++;
      else if (!room_miss) no_mshr++;
      else if (flush_block) flushing++;
      else if (!op_room[i_req.op]) no_op_room++;
      else if (!req_ok) no_victim++;
      else other++;
      run++;
      if (run > longest) begin
        longest    = run;
        longest_at = now;
      end
    end else begin
      run = 0;
    end
    now++;
  end

  final begin
    if (enabled)
      $display("tp_waits: pipeline refusals %0d: fill %0d, replay or flush %0d, background %0d, no MSHR or write-back room %0d, flush %0d, op room %0d, no victim way %0d, other %0d; longest run %0d ending at %0d",
               refused, fill, replay, background, no_mshr, flushing, no_op_room, no_victim, other, longest, longest_at);
  end

endmodule

bind mcc_desc_cache mcc_dc_waits u_dc_waits (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_req_valid (i_req_valid),
    .o_req_ready (o_req_ready),
    .fill_empty  (fill_empty),
    .grant_replay(grant_replay),
    .grant_flush (grant_flush),
    .grant_bg    (u_arb.grant_bg),
    .room_miss   (room_miss),
    .req_ok      (u_arb.req_ok),
    .flush_block (flush_block),
    .mshr_busy   (int'(mshr_active_count)),
    .op_room     (16'(u_arb.op_room)),
    .i_req       (i_req)
);
