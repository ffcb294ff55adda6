// ============================================================================
// mcc_tests_perf.svh : latency, throughput and prefetch targets
// ============================================================================

  // ==========================================================================
  // Idle latency of a descriptor hit
  // ==========================================================================

  task automatic idle_reads(bit [39:0] addr, int count, output longint unsigned worst);
    mcc_axi_txn txn;
    worst = 0;
    for (int i = 0; i < count; i++) begin
      repeat (200) @(posedge clk);
      txn = read_line(8'(i), addr);
      u_host.wait_txn(txn);
      if (txn.t_first - txn.t_addr > worst) worst = txn.t_first - txn.t_addr;
    end
  endtask

  task automatic t_perf_latency();
    localparam int DRAM_LATENCY = 40;
    longint unsigned worst;
    bit [39:0]       addr = {29'd3, 5'd9, 6'd0};
    bit [30:0]       burst;
    int              gran, code;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.rd_latency_min = DRAM_LATENCY;
    u_dram.rd_latency_max = DRAM_LATENCY;
    void'(write_line(8'd1, addr, make_line(7)));
    wait_all();
    flush_block();
    burst = image_burst(addr, gran, code);

    // descriptor now cached; every read below hits
    idle_reads(addr, 1, worst);
    idle_reads(addr, 8, worst);
    figure("idle hit latency above DRAM, clean", real'(worst) - DRAM_LATENCY, "cycles", "<= 10",
           worst <= DRAM_LATENCY + 10);

    u_dram.add_burst_fault(burst, 2, 0, 0, 1'b1, 0);
    idle_reads(addr, 8, worst);
    figure("idle hit latency above DRAM, one device corrected", real'(worst) - DRAM_LATENCY,
           "cycles", "<= 12", worst <= DRAM_LATENCY + 12);
    u_dram.clear_faults();
  endtask

  // ==========================================================================
  // Sustained hit throughput
  // ==========================================================================

  task automatic t_perf_throughput();
    longint unsigned start, stop;
    int unsigned     lines = 0;
    int unsigned     first_beat;
    init_block(256, 1024);
    u_dram.rd_latency_min = 40;
    u_dram.rd_latency_max = 40;
    for (int segment = 0; segment < 16; segment++)
      for (int line = 0; line < 32; line++)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(7)));
    wait_all();
    // warm the descriptors
    for (int segment = 0; segment < 16; segment++) void'(read_line(8'(segment), {29'(segment), 11'd0}));
    wait_all();

    first_beat = u_host.beats_r;
    for (int round = 0; round < 8; round++)
      for (int segment = 0; segment < 16; segment++)
        void'(u_host.read(8'(segment), {29'(segment), 11'd0}, 8'd31, 3'd6, BURST_INCR));
    // Steady window: the pipeline has filled after 256 lines and drains in the last 256.
    // A hit read takes one line per cycle there, so every cycle must carry an R beat.
    while (u_host.beats_r < first_beat + 256) @(posedge clk);
    start = cycle;
    while (u_host.beats_r < first_beat + 8 * 16 * 32 - 256) @(posedge clk);
    stop = cycle;
    lines = u_host.beats_r - first_beat - 256;
    $display("throughput: %0d lines in %0d cycles of the steady window, %0d cycles without a line",
             lines, stop - start, (stop - start) - lines);
    figure("sustained hit read rate", real'(lines) / real'(stop - start), "lines/cycle", "= 1",
           lines == stop - start);
    wait_all();
  endtask

  // ==========================================================================
  // Worst read under load
  // ==========================================================================

  // 128 random reads in flight, DRAM at 80 cycles, one segment in three cold,
  // scrub, prefetch and recompaction running and recompaction on read segments
  task automatic t_perf_worst_read();
    localparam int HOT  = 1024;
    localparam int COLD = 32768;
    longint unsigned worst = 0;
    mcc_axi_txn      open_reads[$];
    mcc_axi_txn      txn;
    bit [39:0]       addr;
    int              reads = 6000;
    void'($value$plusargs("reads=%d", reads));
    init_block(COLD, 4 * 4096, (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    u_lite.wr(REG_SCRUB_INTERVAL, 16);
    u_lite.wr(REG_RECOMP_THRESHOLD, 4);
    u_dram.rd_latency_min = 80;
    u_dram.rd_latency_max = 80;
    u_dram.wr_latency_min = 80;
    u_dram.wr_latency_max = 80;

    // hot segments with holes, so recompaction has work on the segments read
    for (int segment = 0; segment < HOT / 4; segment++)
      for (int line = 0; line < 32; line++)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(4)));
    wait_all();
    for (int segment = 0; segment < HOT / 4; segment++)
      for (int line = 0; line < 32; line += 3)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(1)));
    wait_all();
    for (int segment = 0; segment < HOT; segment++) void'(read_line(8'(segment), {29'(segment), 11'd0}));
    wait_all();

    for (int i = 0; i < reads; i++) begin
      if ($urandom_range(2) == 0) addr = {29'($urandom_range(COLD - 1, HOT)), 5'($urandom_range(31)), 6'd0};
      else addr = {29'($urandom_range(HOT - 1)), 5'($urandom_range(31)), 6'd0};
      // keep recompaction busy on the segments being read
      if (i % 64 == 0)
        for (int line = 1; line < 32; line += 3)
          void'(write_line(8'(line), {addr[39:11], 5'(line), 6'd0}, make_line(1 + i % 2)));
      open_reads.push_back(read_line(8'($urandom()), addr));
      while (u_host.reads_out + u_host.ar_queue.size() >= 128) @(posedge clk);
      while (open_reads.size() != 0 && open_reads[0].done) begin
        txn = open_reads.pop_front();
        if (txn.t_done - txn.t_addr > worst) worst = txn.t_done - txn.t_addr;
      end
    end
    wait_all();
    foreach (open_reads[i])
      if (open_reads[i].t_done - open_reads[i].t_addr > worst)
        worst = open_reads[i].t_done - open_reads[i].t_addr;
    figure("worst read under load", real'(worst), "cycles", "<= 400", worst <= 400);
  endtask

  // ==========================================================================
  // Stream prefetch
  // ==========================================================================

  // Eight interleaved read streams over 64 MiB, strides 1 to 16 segments,
  // eight lines in order from every segment visited
  task automatic t_perf_streams();
    localparam int SEGMENTS = 32768;
    localparam int WARM     = 16;
    int          strides[8] = '{1, 2, 3, 5, 7, 11, 13, 16};
    int          rounds = 200;
    int unsigned position[8];
    bit [31:0]   misses, hits;
    int          touched;
    mcc_axi_txn  txn;
    mcc_axi_txn  visits[8][$];
    int          late[8];
    int          late_total = 0;
    bit [30:0]   desc_burst;
    void'($value$plusargs("rounds=%d", rounds));
    init_block(SEGMENTS, 16384);
    u_dram.rd_latency_min = 60;
    u_dram.rd_latency_max = 60;
    // every segment a stream visits gets a stored descriptor, then other
    // segments push those descriptors out of the cache
    for (int stream = 0; stream < 8; stream++)
      for (int round = 0; round < rounds; round++) begin
        void'(write_line(8'(stream), {29'(stream * (SEGMENTS / 8) + round * strides[stream]), 5'd31,
                                      6'd0}, make_line(1)));
        while (u_host.outstanding() > 96) @(posedge clk);
      end
    for (int stream = 0; stream < 8; stream++)
      for (int segment = 3300; segment < SEGMENTS / 8; segment++) begin
        void'(write_line(8'(stream), {29'(stream * (SEGMENTS / 8) + segment), 5'd30, 6'd0},
                         make_line(1)));
        while (u_host.outstanding() > 96) @(posedge clk);
      end
    wait_all();
    flush_block();

    for (int stream = 0; stream < 8; stream++) position[stream] = stream * (SEGMENTS / 8);
    u_dram.track_returns = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      if (round == WARM) begin
        wait_all();
        u_lite.wr(REG_STAT_CLEAR, 1);
        note($sformatf("STATCLEAR %0d", cycle));
      end
      for (int stream = 0; stream < 8; stream++) begin
        txn = u_host.read(8'(stream), {29'(position[stream]), 5'(stream), 6'd0}, 8'd7, 3'd6,
                          BURST_INCR);
        if (round >= WARM) visits[stream].push_back(txn);
        position[stream] += strides[stream];
      end
      while (u_host.outstanding() > 96) @(posedge clk);
    end
    wait_all();
    read_reg(REG_STAT_DESC_MISSES, misses);
    read_reg(REG_STAT_DESC_HITS, hits);
    touched = 8 * (rounds - WARM);
    $display("streams: %0d segments touched after warm-up, %0d demand misses, %0d hits", touched,
             misses, hits);

    // Per stream, a visit missed when its descriptor came back from DRAM while the read waited
    for (int stream = 0; stream < 8; stream++) begin
      late[stream] = 0;
      for (int i = 0; i < visits[stream].size(); i++) begin
        txn        = visits[stream][i];
        desc_burst = DESC_BASE[36:6] + 31'(txn.addr[39:11]);
        if (!u_dram.returns.exists(desc_burst)) continue;
        for (int j = 0; j < u_dram.returns[desc_burst].size(); j++)
          if (u_dram.returns[desc_burst][j] >= txn.t_addr
              && u_dram.returns[desc_burst][j] <= txn.t_first) begin
            late[stream]++;
            break;
          end
      end
      late_total += late[stream];
      $display("FIGURE stream %0d, stride %0d: descriptor after the read = %0.2f %% (%0d of %0d segments, no target)",
               stream, strides[stream], 100.0 * late[stream] / visits[stream].size(), late[stream],
               visits[stream].size());
    end
    $display("FIGURE all streams: descriptor after the read = %0.2f %% (%0d of %0d segments, no target)",
             100.0 * late_total / touched, late_total, touched);
    u_dram.track_returns = 1'b0;
    u_dram.returns.delete();

    if (hits + misses == 0) fail("statistics registers count no descriptor lookup");
    figure("stream demand miss rate", 100.0 * misses / touched, "%", "< 2", 100.0 * misses / touched < 2.0);
  endtask

  // Full-line write streams of 32-beat bursts into fresh segments, one
  // segment per burst, taking turns between the streams
  task automatic write_streams(int streams, int first_segment, int stride, int segments,
                               output real rate);
    longint unsigned start = cycle;
    for (int segment = 0; segment < segments; segment++)
      for (int stream = 0; stream < streams; stream++)
        void'(write_burst(8'(stream), {29'(first_segment + stream * stride + segment), 11'd0},
                          8'd31, 3'd6, BURST_INCR));
    wait_all();
    rate = real'(streams * segments * 32) / real'(cycle - start);
  endtask

  // Eight interleaved write streams against one stream of the same lines
  task automatic t_perf_write_streams();
    real one, eight;
    init_block(2304, 4096);
    u_dram.rd_latency_min = 40;
    u_dram.rd_latency_max = 40;
    u_dram.wr_latency_min = 40;
    u_dram.wr_latency_max = 40;
    write_streams(1, 2048, 0, 256, one);
    $display("FIGURE one write stream = %0.2f lines/cycle", one);
    write_streams(8, 0, 256, 32, eight);
    $display("FIGURE eight write streams = %0.2f lines/cycle", eight);
    figure("eight write streams against one", eight / one, "of one stream", ">= 0.5",
           eight >= 0.5 * one);
  endtask

  // ==========================================================================
  // Hits under outstanding descriptor misses
  // ==========================================================================

  // Descriptor fills in flight downstream
  function automatic int desc_reads_pending();
    int count = 0;
    foreach (u_dram.rd_pending[i])
      if (u_dram.rd_pending[i].burst >= DESC_BASE[36:6]
          && u_dram.rd_pending[i].burst < DESC_BASE[36:6] + 31'(capacity_segments))
        count++;
    return count;
  endfunction

  task automatic t_perf_nonblocking();
    localparam int LATENCY = 500;
    localparam int MISSES  = 32;
    localparam int HITS    = 16;
    localparam int SETS    = `MCC_DESC_ENTRIES / 8;
    localparam int HOT     = 64;
    mcc_axi_txn      hits[$];
    longint unsigned worst = 0;
    int              pending, peak = 0;
    init_block(4096, 8192);

    // cold segments 0 to 31, each pushed out by eight set-mates written after it
    for (int segment = 0; segment < MISSES; segment++)
      void'(write_line(8'(segment), {29'(segment), 5'd0, 6'd0}, make_line(7)));
    wait_all();
    for (int way = 1; way <= 8; way++)
      for (int segment = 0; segment < MISSES; segment++)
        void'(write_line(8'(segment), {29'(segment + way * SETS), 5'd1, 6'd0}, make_line(7)));
    wait_all();

    // hot segments in sets of their own, written, flushed clean and read once
    for (int segment = HOT; segment < HOT + HITS; segment++)
      void'(write_line(8'(segment), {29'(segment), 5'd0, 6'd0}, make_line(7)));
    wait_all();
    flush_block();
    for (int segment = HOT; segment < HOT + HITS; segment++)
      void'(read_line(8'(segment), {29'(segment), 5'd0, 6'd0}));
    wait_all();

    u_dram.rd_latency_min = LATENCY;
    u_dram.rd_latency_max = LATENCY;
    for (int segment = 0; segment < MISSES; segment++)
      void'(read_line(8'(segment), {29'(segment), 5'd0, 6'd0}));

    // Every miss has sent its fill before the first hit, and the hits go 8 cycles
    // apart, so nothing queues ahead of a hit and the idle bound applies to each.
    repeat (100) begin
      @(posedge clk);
      pending = desc_reads_pending();
      if (pending > peak) peak = pending;
    end
    for (int i = 0; i < HITS; i++) begin
      hits.push_back(read_line(8'(128 + i), {29'(HOT + i), 5'd0, 6'd0}));
      repeat (8) @(posedge clk);
    end
    wait_all();
    foreach (hits[i])
      if (hits[i].t_first - hits[i].t_addr > worst) worst = hits[i].t_first - hits[i].t_addr;

    figure("descriptor fills in flight", real'(peak), "misses", ">= 32", peak >= MISSES);
    figure("hit latency above DRAM with 32 misses in flight", real'(worst) - LATENCY, "cycles",
           "<= 10", worst <= LATENCY + 10);
  endtask

  // ==========================================================================
  // Read merging into a running recompaction
  // ==========================================================================

  bit background_on;

  // Keep 96 random reads of the background lines in flight while background_on
  task automatic background_reads(int segments);
    while (background_on) begin
      if (u_host.reads_out + u_host.ar_queue.size() < 96)
        void'(read_line(8'($urandom_range(127)),
                        {29'($urandom_range(segments - 1)), 5'($urandom_range(3)), 6'd0}));
      else @(posedge clk);
    end
  endtask

  task automatic t_perf_recomp_read();
    localparam int BACKGROUND = 256;
    localparam int TARGET     = 1024;
    localparam int TRIALS     = 6;
    localparam int LIMIT      = 20_000;
    mcc_pkg::desc_t  desc;
    bit [511:0]      stored[32];
    int unsigned     reads_seen[32];
    bit [30:0]       bursts[32];
    mcc_axi_txn      txn;
    longint unsigned start, latency, worst = 0;
    int              moved, met = 0;
    bit              seen;
    init_block(2048, 8192);
    u_lite.wr(REG_RECOMP_THRESHOLD, 64);
    u_lite.wr(REG_SCRUB_INTERVAL, 16);

    // background lines and raw target segments of four full chunks
    for (int segment = 0; segment < BACKGROUND; segment++)
      for (int line = 0; line < 4; line++)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(4)));
    for (int trial = 0; trial < TRIALS; trial++)
      for (int line = 0; line < 32; line++)
        void'(write_line(8'(line), {29'(TARGET + trial), 5'(line), 6'd0}, make_line(7)));
    wait_all();
    flush_block();

    u_dram.rd_latency_min = 80;
    u_dram.rd_latency_max = 80;
    u_dram.wr_latency_min = 80;
    u_dram.wr_latency_max = 80;
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    background_on = 1'b1;
    fork
      background_reads(BACKGROUND);
    join_none

    for (int trial = 0; trial < TRIALS; trial++) begin
      desc = image_desc(29'(TARGET + trial));
      for (int line = 0; line < 32; line++)
        bursts[line] = {desc.chunk[desc.offset[line][7:6]], desc.offset[line][5:3]};

      // ten lines shrink from 8 granules to 1, leaving 70 holes against a threshold of 64
      for (int line = 0; line < 10; line++) begin
        txn = write_line(8'(200 + line), {29'(TARGET + trial), 5'(line), 6'd0}, make_line(1));
        u_host.wait_txn(txn);
      end
      foreach (bursts[line]) reads_seen[line] = u_dram.reads_of(bursts[line]);

      // Recompaction starts by reading the live bursts, so the read below arrives at its
      // start, the worst time. A scrub read of the segment would start it early, which
      // the rewrite count after the read tells.
      start = cycle;
      seen  = 1'b0;
      while (!seen && cycle - start < LIMIT) begin
        @(posedge clk);
        foreach (bursts[line])
          if (u_dram.reads_of(bursts[line]) != reads_seen[line]) seen = 1'b1;
      end
      if (!seen) begin
        fail($sformatf("no recompaction of segment %0d within %0d cycles", TARGET + trial, LIMIT));
        continue;
      end

      foreach (bursts[line]) stored[line] = u_dram.peek_data(bursts[line]);
      txn = read_line(8'(250), {29'(TARGET + trial), 5'($urandom_range(31, 10)), 6'd0});
      u_host.wait_txn(txn);
      latency = txn.t_done - txn.t_addr;
      if (latency > worst) worst = latency;

      // the read met a running recompaction when bursts were still rewritten after it arrived
      moved = 0;
      foreach (bursts[line])
        if (u_dram.peek_data(bursts[line]) != stored[line]) moved++;
      if (moved != 0) met++;
      $display("recompaction of segment %0d: read took %0d cycles, %0d bursts rewritten meanwhile",
               TARGET + trial, latency, moved);
    end
    background_on = 1'b0;
    wait_all();

    if (met == 0) fail("no read arrived while a recompaction was still writing");
    figure("read merging into a recompaction under load", real'(worst), "cycles", "<= 400",
           worst <= 400);
  endtask
