// ============================================================================
// tb_desc_prefetch.sv : descriptor prefetcher unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_desc_prefetch;
  import mcc_pkg::*;

  localparam int STREAMS_RUN = 8;
  localparam int SEGS_EACH = 400;
  localparam int WARMUP = 16;
  localparam int LEAD_MAX = 8;
  localparam int LEAD_START = 2;
  localparam int MAX_CYCLE = 400000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cfg_t             cfg;
  logic             demand_valid;
  logic [SEG_W-1:0] demand_seg;
  logic             late;
  logic             pf_valid;
  logic             pf_ready;
  logic [SEG_W-1:0] pf_seg;

  mcc_desc_prefetch dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_demand_valid(demand_valid),
      .i_demand_seg  (demand_seg),
      .i_late        (late),
      .o_pf_valid    (pf_valid),
      .i_pf_ready    (pf_ready),
      .o_pf_seg      (pf_seg)
  );

  task automatic fail(input string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ==========================================================================
  // Streams
  // ==========================================================================

  longint position    [STREAMS_RUN];
  int     stride      [STREAMS_RUN];
  int     visited     [STREAMS_RUN];
  int     lines_left  [STREAMS_RUN];
  int     probed      [longint];  // cycle of the probe
  int     active;
  int     late_pulses;
  localparam int FILL = 80;
  int     demanded_after_warmup;
  int     demanded_probed;
  int     probes;
  int     stray;
  int     max_lead;
  int     stream_lead           [STREAMS_RUN];
  int     lead_stream;
  int     late_stream;
  bit     directed;
  bit     back_to_back;
  longint directed_q            [          $];
  bit     bounded;
  int     out_of_table;
  int     edge_probes;
  localparam int EDGE_STEPS = 40;

  // A probe is good when it lies ahead of a stream on its stride, within
  // the largest lead
  function automatic int lead_of(input longint segment);
    for (int s = 0; s < STREAMS_RUN; s++) begin
      for (int k = 1; k <= LEAD_MAX; k++) begin
        if (segment == position[s] + longint'(k * stride[s])) begin
          lead_stream = s;
          return k;
        end
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      demand_valid <= 1'b0;
      late         <= 1'b0;
      pf_ready     <= 1'b0;
    end else begin
      // probes
      if (pf_valid && pf_ready) begin
        int lead;
        lead = lead_of(longint'(pf_seg));
        if (lead == 0) stray++;
        if (lead > max_lead) max_lead = lead;
        if (lead != 0 && lead > stream_lead[lead_stream]) stream_lead[lead_stream] = lead;
        if (!probed.exists(longint'(pf_seg))) probed[longint'(pf_seg)] = cycle;
        probes++;
        if (bounded && longint'(pf_seg) >= longint'(cfg.capacity)) begin
          out_of_table++;
          fail($sformatf("probe of segment %0d at or above CAPACITY %0d", pf_seg, cfg.capacity));
        end
      end

      // demand: one line of a random stream; eight lines per segment
      demand_valid <= 1'b0;
      late         <= 1'b0;
      if (directed) begin
        if (directed_q.size() != 0 && (back_to_back || $urandom_range(1) == 0)) begin
          demand_valid <= 1'b1;
          demand_seg   <= SEG_W'(directed_q.pop_front());
        end
      end else if ($urandom_range(3) != 0) begin
        int s;
        s = $urandom_range(active - 1);
        if (visited[s] < SEGS_EACH) begin
          if (lines_left[s] == 0) begin
            position[s] = position[s] + stride[s];
            visited[s]++;
            lines_left[s] = 8;
            if (visited[s] > WARMUP) begin
              demanded_after_warmup++;
              // a probe whose fill has not returned makes a late miss
              if (late_stream >= 0) begin
                if (s == late_stream && probed.exists(position[s])) begin
                  late <= 1'b1;
                  late_pulses++;
                end
              end else if (probed.exists(position[s]) && cycle - probed[position[s]] >= FILL) begin
                demanded_probed++;
              end else if (probed.exists(position[s])) begin
                late <= 1'b1;
                late_pulses++;
              end
            end
          end
          lines_left[s]--;
          demand_valid <= 1'b1;
          demand_seg   <= SEG_W'(position[s]);
        end
      end
      pf_ready <= ($urandom_range(3) != 0);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors                = 0;
    demanded_after_warmup = 0;
    demanded_probed       = 0;
    probes                = 0;
    stray                 = 0;
    max_lead              = 0;
    late_pulses           = 0;
    late_stream           = -1;
    directed              = 1'b0;
    back_to_back          = 1'b0;
    bounded               = 1'b0;
    out_of_table          = 0;
    edge_probes           = 0;
    active                = STREAMS_RUN;
    cfg                   = '0;
    cfg.enable            = 1'b1;
    // above every segment of the phases without a bound
    cfg.capacity          = SEG_W'(1 << 24);
    for (int s = 0; s < STREAMS_RUN; s++) begin
      stride[s]      = (s == 3) ? -5 : 1 + (s * 5) % 16;
      position[s]    = 64'd100000 + 64'd40000 * s;
      visited[s]     = 0;
      lines_left[s]  = 8;
      stream_lead[s] = 0;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // eight interleaved streams: every segment after warm-up is probed in time
    active = STREAMS_RUN;
    while (cycle < MAX_CYCLE / 2) begin
      bit done;
      done = 1'b1;
      for (int s = 0; s < STREAMS_RUN; s++) if (visited[s] < SEGS_EACH) done = 1'b0;
      if (done) break;
      @(posedge clk);
    end
    $display(
        "probes %0d, off-stream %0d, demanded %0d of which probed in time %0d, late %0d, largest lead %0d",
        probes, stray, demanded_after_warmup, demanded_probed, late_pulses, max_lead);
    if (demanded_probed * 100 < demanded_after_warmup * 95)
      fail("fewer than 95% of segments probed in time");
    if (stray * 100 > probes * 5) fail("more than 5% of probes off every stream");

    // two fast streams outrun a lead of two, so the lead must grow
    for (int s = 0; s < 2; s++) visited[s] = 0;
    active                = 2;
    demanded_after_warmup = 0;
    demanded_probed       = 0;
    while (cycle < MAX_CYCLE - 1000 && (visited[0] < SEGS_EACH || visited[1] < SEGS_EACH)) begin
      @(posedge clk);
    end
    $display("fast streams: demanded %0d of which probed in time %0d, late %0d, largest lead %0d",
             demanded_after_warmup, demanded_probed, late_pulses, max_lead);
    if (max_lead <= 2) fail("lead never grew past its start");
    if (demanded_probed * 100 < demanded_after_warmup * 80)
      fail("fast streams: fewer than 80% in time");

    // late prefetches of one stream lengthen that stream's lead alone
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    for (int s = 0; s < STREAMS_RUN; s++) begin
      position[s]    = 64'd2000000 + 64'd40000 * s;
      visited[s]     = 0;
      lines_left[s]  = 8;
      stream_lead[s] = 0;
    end
    probed.delete();
    late_stream = 2;
    active      = STREAMS_RUN;
    rst_n <= 1'b1;
    while (cycle < MAX_CYCLE - 1000) begin
      bit done;
      done = 1'b1;
      for (int s = 0; s < STREAMS_RUN; s++) if (visited[s] < SEGS_EACH / 4) done = 1'b0;
      if (done) break;
      @(posedge clk);
    end
    $display("late stream %0d: leads %p", late_stream, stream_lead);
    if (stream_lead[late_stream] <= 2) fail("the late stream's lead never grew");
    for (int s = 0; s < STREAMS_RUN; s++) begin
      if (s != late_stream && stream_lead[s] > 2) begin
        fail($sformatf(
             "stream %0d's lead grew to %0d for another stream's late prefetches", s, stream_lead[s]
             ));
      end
    end
    // Entries left by an earlier pass hold segments of a new stride-16 stream
    // as their last ones, and the stream must step through them
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    probed.delete();
    directed = 1'b1;
    rst_n <= 1'b1;
    directed_q.push_back(64'd5000000 + 16 * 5);
    directed_q.push_back(64'd5000000 + 16 * 9);
    while (directed_q.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    for (int k = 0; k < 14; k++) begin
      for (int line = 0; line < 8; line++) directed_q.push_back(64'd5000000 + 16 * k);
      while (directed_q.size() != 0) @(posedge clk);
      repeat (20) @(posedge clk);
    end
    for (int k = 4; k < 14; k++)
    if (!probed.exists(64'd5000000 + 16 * k))
      fail($sformatf("segment %0d of the stream through old entries was never probed", k));

    // One segment of one stream in every cycle, so that each demand reaches
    // the compare while the one before it updates the same stream. The stream
    // must train on its stride and probe only on it.
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    probed.delete();
    back_to_back = 1'b1;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int k = 0; k < 32; k++) directed_q.push_back(64'd6000000 + 3 * k);
    while (directed_q.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    for (int k = 32; k < 34; k++)
    if (!probed.exists(64'd6000000 + 3 * k))
      fail($sformatf("back-to-back stream: segment %0d past its end was never probed", k));
    foreach (probed[segment])
    if (segment < 64'd6000000 || (segment - 64'd6000000) % 3 != 0
          || segment > 64'd6000000 + 3 * (31 + LEAD_START))
      fail($sformatf("back-to-back stream: probe of segment %0d is off its stride", segment));
    $display("back-to-back stream: %0d segments probed", probed.size());
    back_to_back = 1'b0;

    // Descending streams down to segment 0 beside ascending ones up to
    // CAPACITY-1. No probe may leave the table, and each stream's last
    // segment must still be probed before its demand.
    bounded = 1'b1;
    begin
      longint caps[4];
      int     down[4];
      int     up  [4];
      caps = '{64'd6661, 64'd4096, 64'd2047, 64'h1fff_ffff};
      down = '{-1, -5, -16, -63};
      up   = '{1, 7, 13, 63};
      foreach (caps[c]) begin
        rst_n <= 1'b0;
        repeat (5) @(posedge clk);
        probed.delete();
        cfg.capacity = SEG_W'(caps[c]);
        rst_n <= 1'b1;
        repeat (4) @(posedge clk);
        foreach (down[p]) begin
          longint low_end;
          longint high_end;
          longint seg_down;
          longint seg_up;
          // every other descending stream ends short of 0 by less than a stride
          low_end  = (p % 2 == 0) ? 64'd0 : longint'(29 % -down[p]);
          high_end = caps[c] - 1;
          for (int k = EDGE_STEPS; k >= 0; k--) begin
            seg_down = low_end + longint'(k) * longint'(-down[p]);
            seg_up   = high_end - longint'(k) * longint'(up[p]);
            if (seg_down < caps[c])
              for (int line = 0; line < 8; line++) directed_q.push_back(seg_down);
            if (seg_up >= 0) for (int line = 0; line < 8; line++) directed_q.push_back(seg_up);
          end
          while (directed_q.size() != 0) @(posedge clk);
          repeat (40) @(posedge clk);
          if (!probed.exists(low_end))
            fail($sformatf(
                 "CAPACITY %0d: segment %0d, the end of the stride %0d stream, was never probed",
                 caps[c],
                 low_end,
                 down[p]
                 ));
          else edge_probes++;
          if (!probed.exists(high_end))
            fail($sformatf(
                 "CAPACITY %0d: segment %0d, the end of the stride %0d stream, was never probed",
                 caps[c],
                 high_end,
                 up[p]
                 ));
          else edge_probes++;
        end
      end
    end
    $display("bounded streams: %0d stream ends probed, %0d probes outside the table", edge_probes,
             out_of_table);
    bounded  = 1'b0;
    directed = 1'b0;

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLE) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

  initial cycle = 0;

endmodule
