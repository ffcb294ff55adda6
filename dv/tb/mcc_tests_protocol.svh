// ============================================================================
// mcc_tests_protocol.svh : directed cases from the protocol models
// ============================================================================

  // Segments that share a descriptor set are taken SETS apart, which assumes
  // the set index is the segment number modulo the number of sets.
  localparam int SETS = `MCC_DESC_ENTRIES / 8;

  function automatic bit [30:0] desc_burst(bit [28:0] segment);
    return DESC_BASE[36:6] + 31'(segment);
  endfunction

  function automatic int chunks_held(bit [28:0] segment);
    mcc_pkg::desc_t desc = image_desc(segment);
    int             count = 0;
    for (int index = 0; index < 4; index++) if (desc.chunk[index] != 0) count++;
    return count;
  endfunction

  task automatic write_codes(bit [28:0] segment, int codes[]);
    bit [1:0] resp;
    foreach (codes[line]) begin
      write_wait({segment, 5'(line), 6'd0}, make_line(codes[line]), '1, resp);
      if (resp != RESP_OKAY) fail($sformatf("set-up write of segment %0d line %0d answered %0d",
                                            segment, line, resp));
    end
  endtask

  task automatic expect_okay(mcc_axi_txn txn, string what);
    u_host.wait_txn(txn);
    if (txn.resp[0] != RESP_OKAY) fail($sformatf("%s answered %0d", what, txn.resp[0]));
  endtask

  // ==========================================================================
  // Lost unpark
  // ==========================================================================

  // Segment A holds lines 0 to 8 with lines 2 and 3 of one granule side by
  // side, so chunk 0 is full and line 2 cannot grow in place. B is laid out the
  // same way around line 1. C holds two chunks and is freed by the deallocate.
  task automatic t_protocol_park_unpark_race();
    localparam bit [28:0] SEG_A = 29'd1;
    localparam bit [28:0] SEG_B = 29'd2;
    localparam bit [28:0] SEG_C = 29'd3;
    bit [31:0]  value;
    mcc_axi_txn first, second;
    longint unsigned dealloc_done;
    for (int delay = 0; delay <= 12; delay++) begin
      init_block(16, 4);
      write_codes(SEG_C, '{7, 7, 7, 7, 7, 7, 7, 7, 7});
      write_codes(SEG_A, '{7, 7, 1, 1, 7, 7, 7, 7, 7});
      write_codes(SEG_B, '{7, 1, 1, 7, 7, 7, 7, 7, 7});
      read_reg(REG_FREE_CHUNKS, value);
      if (value != 0) fail($sformatf("set-up leaves %0d free chunks, expected none", value));

      // growing write of A parks on the empty stack
      first = write_line(8'd1, {SEG_A, 5'd2, 6'd0}, make_line(7));
      u_lite.poll(REG_OCCUPANCY, 8'hff, 1, 2_000, value);

      // the deallocate of C is written a swept number of cycles after B's AW
      u_lite.wr(REG_DEALLOC_FIRST, 32'(SEG_C));
      u_lite.wr(REG_DEALLOC_COUNT, 1);
      u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB);
      second = write_line(8'd0, {SEG_B, 5'd1, 6'd0}, make_line(7));
      while (!second.addr_done) @(posedge clk);
      repeat (delay) @(posedge clk);
      note($sformatf("DEALLOCRANGE %0d %0d %0d", cycle, SEG_C, 1));
      note($sformatf("DEALLOC %0d", cycle));
      u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_DEALLOC_LSB));
      u_lite.poll(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB,
                  1 << IRQ_STATUS_DEALLOC_DONE_LSB, 20_000, value);
      u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB);
      note($sformatf("DEALLOCDONE %0d", cycle));
      dealloc_done = cycle;

      u_lite.poll(REG_OCCUPANCY, 8'hff, 0, 2_000, value);
      expect_okay(first, $sformatf("delay %0d: growing write of A", delay));
      expect_okay(second, $sformatf("delay %0d: growing write of B", delay));
      expect_okay(read_line(8'd2, {SEG_A, 5'd2, 6'd0}), "read of A line 2");
      expect_okay(read_line(8'd3, {SEG_B, 5'd1, 6'd0}), "read of B line 1");

      flush_block();
      read_reg(REG_FREE_CHUNKS, value);
      if (value + chunks_held(SEG_A) + chunks_held(SEG_B) + chunks_held(SEG_C) != 4)
        fail($sformatf("delay %0d: %0d free chunks and %0d, %0d, %0d held, range of 4", delay,
                       value, chunks_held(SEG_A), chunks_held(SEG_B), chunks_held(SEG_C)));
    end
  endtask

  // ==========================================================================
  // Flush waits on a paused lock
  // ==========================================================================

  // Lines 0 to 3 of code 2 fill burst 0 and line 1 shrinks to one granule, so
  // the segment has one hole and its repack moves lines 2 and 3 down one
  // granule (tail 8 to 7). Set-mates push the descriptor out before threshold
  // recompaction is enabled, so the lock request waits for a fill.
  task automatic t_protocol_flush_recomp_lock();
    localparam int RUNS = 12;
    bit [28:0]       segment;
    bit [31:0]       value;
    bit [1:0]        resp;
    mcc_axi_txn      read;
    longint unsigned start;
    int unsigned     writes;
    int unsigned     burst_writes, burst_reads;
    bit [30:0]       burst;
    int              filled, repacked, raced;
    init_block(SETS * 13, 1024);
    u_lite.wr(REG_RECOMP_THRESHOLD, 1);
    for (int delay = 0; delay < RUNS; delay++) begin
      segment = 29'(1 + delay);
      write_codes(segment, '{2, 2, 2, 2});
      write_wait({segment, 5'd1, 6'd0}, make_line(1), '1, resp);
      flush_block();
      burst = {image_desc(segment).chunk[0], 3'd0};
      for (int mate = 1; mate <= 12; mate++)
        void'(read_line(8'(mate), {segment + 29'(SETS * mate), 5'd0, 6'd0}));
      wait_all();
      value = u_dram.reads_of(desc_burst(segment));

      set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
      repeat (delay) @(posedge clk);
      read = read_line(8'd1, {segment, 5'd0, 6'd0});
      while (!read.addr_done) @(posedge clk);
      start = cycle;
      burst_writes = u_dram.writes_of(burst);
      burst_reads = u_dram.reads_of(burst);
      flush_block(5_000);
      if (cycle - start > 5_000) fail($sformatf("delay %0d: flush took %0d cycles", delay,
                                                cycle - start));

      // the repack reads and writes burst 0 of the segment while the flush runs
      if (u_dram.writes_of(burst) != burst_writes) raced++;
      $display("flush_recomp_lock: delay %0d, %0d reads and %0d writes of burst 0 during the flush",
               delay, u_dram.reads_of(burst) - burst_reads, u_dram.writes_of(burst) - burst_writes);
      expect_okay(read, $sformatf("delay %0d: read behind the lock", delay));
      if (u_dram.reads_of(desc_burst(segment)) != value) filled++;

      // nothing is dirty after flush done, so a second flush writes nothing
      writes = u_dram.writes;
      flush_block();
      if (u_dram.writes != writes)
        fail($sformatf("delay %0d: %0d DRAM writes in a flush right after flush done", delay,
                       u_dram.writes - writes));
      set_ctrl(1 << CTRL_ENABLE_LSB);
      repeat (2_000) @(posedge clk);
      flush_block();
      if (image_desc(segment).tail == 7) repacked++;
    end
    $display("flush_recomp_lock: descriptor filled again in %0d of %0d runs, repacked in %0d, during a flush in %0d",
             filled, RUNS, repacked, raced);
    if (repacked == 0) fail("threshold recompaction repacked the segment in no run");
    if (raced == 0) fail("no run repacked the segment while a flush was running, so the race was not reached");
  endtask

  // ==========================================================================
  // Lock granted beside a burst op
  // ==========================================================================

  // Lines 0 and 1 of two granules share burst 0 and line 2 of five granules
  // lies in burst 1. Line 0 grows to five granules and moves to burst 2, which
  // leaves nine holes. The repack puts line 0 back in burst 1 (tail 21 to 13).
  task automatic t_protocol_recomp_grant_order();
    localparam int RUNS = 13;
    bit [28:0]  segment;
    bit [511:0] data;
    bit [1:0]   resp;
    mcc_axi_txn grow, read;
    int         repacked;
    init_block(256, 1024);
    u_lite.wr(REG_RECOMP_THRESHOLD, 8);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    for (int delay = 0; delay < RUNS; delay++) begin
      segment = 29'(1 + delay);
      write_codes(segment, '{2, 2, 4});
      data = make_line(4);
      grow = write_line(8'd0, {segment, 5'd0, 6'd0}, data);
      expect_okay(grow, $sformatf("delay %0d: growing write", delay));

      // the read's burst op waits at the pipeline output while AR is held
      repeat (delay) @(posedge clk);
      read = read_line(8'd1, {segment, 5'd0, 6'd0});
      while (!read.addr_done) @(posedge clk);
      u_dram.ar_stall_pct = 100;
      repeat (8) @(posedge clk);
      u_dram.ar_stall_pct = 0;
      expect_okay(read, $sformatf("delay %0d: read beside the lock", delay));
      if (read.data[0] != data) fail($sformatf("delay %0d: read returns other data", delay));

      repeat (1_000) @(posedge clk);
      read_wait({segment, 5'd0, 6'd0}, data, resp);
      if (resp != RESP_OKAY) fail($sformatf("delay %0d: read after the repack answered %0d",
                                            delay, resp));
    end
    flush_block();
    for (int delay = 0; delay < RUNS; delay++)
      if (image_desc(29'(1 + delay)).tail == 13) repacked++;
    $display("recomp_grant_order: repacked in %0d of %0d runs", repacked, RUNS);
    if (repacked == 0) fail("threshold recompaction repacked the segment in no run");
  endtask

  // ==========================================================================
  // Descriptor victims
  // ==========================================================================

  // Seven set-mates start fills together, so their ways cannot be victims and
  // a miss of B in the same set can only take A's way or wait. The last read
  // is returned, so that a caller can time B from its AR.
  function automatic mcc_axi_txn start_mate_fills(bit [28:0] segment);
    mcc_axi_txn last;
    for (int mate = 1; mate <= 7; mate++)
      last = read_line(8'(mate + 8), {segment + 29'(SETS * mate), 5'd1, 6'd0});
    return last;
  endfunction

  // A is written, flushed and read, so that it is cached, clean and the one
  // valid way of its set. A descriptor left dirty by the set-up writes was
  // never taken as a victim while the mates filled, hence the flush.
  task automatic settle_alone(bit [28:0] segment, string what, output bit [511:0] line_one);
    bit [1:0] resp;
    write_codes(segment, '{3, 7});
    flush_block();
    read_wait({segment, 5'd1, 6'd0}, line_one, resp);
    if (resp != RESP_OKAY) fail($sformatf("%s: set-up read of A answered %0d", what, resp));
    repeat (50) @(posedge clk);
  endtask

  // A write that shrinks A's line 1 hits, and B's read is compared in the
  // next cycle, while A's update is in the update stage. The runs are set up
  // as in the stale-hit test below, and the read of B follows the write of A
  // by a gap that grows by one cycle from run to run. A probe of the pipeline
  // marks a run as reaching the case when B's miss is compared in the cycle
  // after A's update with every other way of the set owned by a mate fill.
  task automatic t_protocol_desc_victim_update();
    localparam int RUNS         = 16;
    localparam int FILL_LATENCY = 160;
    bit [28:0]   seg_a, seg_b;
    bit [28:0]   segments[RUNS];
    mcc_axi_txn  last_mate, update, miss;
    bit [511:0]  data, line_one, line_new;
    bit [1:0]    resp;
    int unsigned fills, latency_min, latency_max;
    int          refilled, reached;
    string       reached_gaps;
    bit          watching, seen;
    init_block(SETS * 9, 1024);
    latency_min = u_dram.rd_latency_min;
    latency_max = u_dram.rd_latency_max;

    for (int gap = 0; gap < RUNS; gap++) begin
      seg_a = 29'(1 + gap * (gap + 1) / 2);
      seg_b = seg_a + 29'(SETS * 8);
      segments[gap] = seg_a;
      settle_alone(seg_a, $sformatf("gap %0d", gap), line_one);
      fills = u_dram.reads_of(desc_burst(seg_a));

      // B's miss beside A's update
      seen     = 1'b0;
      watching = 1'b1;
      fork
        while (watching) begin
          @(posedge clk);
          if (victim_case(seg_a, seg_b)) seen = 1'b1;
        end
      join_none
      u_dram.rd_latency_min = FILL_LATENCY;
      u_dram.rd_latency_max = FILL_LATENCY;
      last_mate = start_mate_fills(seg_a);
      while (!last_mate.addr_done) @(posedge clk);
      line_new = make_line(1);
      update   = write_line(8'd0, {seg_a, 5'd1, 6'd0}, line_new);
      repeat (gap) @(posedge clk);
      miss = read_line(8'd1, {seg_b, 5'd1, 6'd0});
      expect_okay(update, $sformatf("gap %0d: update of A", gap));
      expect_okay(miss, $sformatf("gap %0d: read of B", gap));
      wait_all();
      watching = 1'b0;
      u_dram.rd_latency_min = latency_min;
      u_dram.rd_latency_max = latency_max;
      if (seen) begin
        reached++;
        reached_gaps = {reached_gaps, $sformatf(" %0d", gap)};
      end

      // checks of A after the race
      repeat (200) @(posedge clk);
      read_wait({seg_a, 5'd1, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != line_new)
        fail($sformatf("gap %0d: line 1 of A answered %0d, %0s the written data", gap, resp,
                       data == line_new ? "with" : "without"));
      if (u_dram.reads_of(desc_burst(seg_a)) != fills) refilled++;
    end
    flush_block();
    foreach (segments[gap])
      if (image_desc(segments[gap]).code[1] != 1)
        fail($sformatf("gap %0d: A's stored descriptor has code %0d for line 1", gap,
                       image_desc(segments[gap]).code[1]));
    $display("desc_victim_update: case reached in %0d of %0d runs (gaps%s), A's descriptor filled again in %0d",
             reached, RUNS, reached_gaps, refilled);
    if (reached == 0)
      fail("B's miss was never compared right after A's update with only A's way left, so the case was not reached");
  endtask

  // The compare stage holds a new lookup of B that misses, the update stage
  // holds A's update, and the mates own every way of the set but one
  function automatic bit victim_case(bit [28:0] seg_a, bit [28:0] seg_b);
    bit [7:0] taken;
    taken = u_dut.u_desc_cache.u_state.lock_r[u_dut.u_desc_cache.b_set]
          | u_dut.u_desc_cache.u_state.own_r[u_dut.u_desc_cache.b_set];
    return u_dut.u_desc_cache.u_cmp.want_fill && !u_dut.u_desc_cache.u_cmp.from_promote
           && u_dut.u_desc_cache.b_req_r.seg == seg_b
           && u_dut.u_desc_cache.fwd_valid_r && u_dut.u_desc_cache.u_update.fwd_seg_r == seg_a
           && $countones(taken) == 7;
  endfunction

  // A zero write of A's line 0 is looked up while B's miss takes A's way.
  // Each run uses a fresh set, and the set steps grow by one from run to run,
  // so that the prefetcher never sees two equal strides and never fills a
  // set-mate or B ahead of time. Fills are slowed while the mates fill, which
  // keeps their ways busy for the whole sweep of B's start after the last
  // mate's AR.
  task automatic t_protocol_desc_stale_hit();
    localparam int        RUNS         = 16;
    localparam int        FILL_LATENCY = 160;
    localparam bit [28:0] SEG_CONTROL  = 29'd250;
    bit [28:0]   seg_a, seg_b;
    bit [28:0]   segments[RUNS];
    mcc_axi_txn  last_mate, taker, zero;
    bit [511:0]  data, line_one;
    bit [1:0]    resp;
    bit [31:0]   prefetches, prefetches_after;
    int unsigned fills, latency_min, latency_max;
    int          refilled, prefetched;
    init_block(SETS * 9, 1024);
    latency_min = u_dram.rd_latency_min;
    latency_max = u_dram.rd_latency_max;

    // Control run without B. A read of A while the mates fill must hit, or a
    // refill of A in the sweep would not show that B took A's way.
    settle_alone(SEG_CONTROL, "control", line_one);
    fills = u_dram.reads_of(desc_burst(SEG_CONTROL));
    u_dram.rd_latency_min = FILL_LATENCY;
    u_dram.rd_latency_max = FILL_LATENCY;
    last_mate = start_mate_fills(SEG_CONTROL);
    while (!last_mate.addr_done) @(posedge clk);
    repeat (8) @(posedge clk);
    read_wait({SEG_CONTROL, 5'd1, 6'd0}, data, resp);
    wait_all();
    u_dram.rd_latency_min = latency_min;
    u_dram.rd_latency_max = latency_max;
    if (resp != RESP_OKAY || data != line_one)
      fail("control: read of A beside the mate fills returns other data");
    if (u_dram.reads_of(desc_burst(SEG_CONTROL)) != fills)
      fail("control: a set-mate took A's way, so a refill of A does not show B's take");

    for (int delay = 0; delay < RUNS; delay++) begin
      seg_a = 29'(1 + delay * (delay + 1) / 2);
      seg_b = seg_a + 29'(SETS * 8);
      segments[delay] = seg_a;
      settle_alone(seg_a, $sformatf("delay %0d", delay), line_one);
      fills = u_dram.reads_of(desc_burst(seg_a));
      read_reg(REG_STAT_PF_ISSUED, prefetches);

      // B and the zero write follow the last mate's AR by the swept delay
      u_dram.rd_latency_min = FILL_LATENCY;
      u_dram.rd_latency_max = FILL_LATENCY;
      last_mate = start_mate_fills(seg_a);
      while (!last_mate.addr_done) @(posedge clk);
      repeat (delay) @(posedge clk);
      taker = write_line(8'd1, {seg_b, 5'd1, 6'd0}, make_line(7));
      zero  = write_line(8'd0, {seg_a, 5'd0, 6'd0}, '0);
      expect_okay(taker, $sformatf("delay %0d: write of B", delay));
      expect_okay(zero, $sformatf("delay %0d: zero write of A", delay));
      wait_all();
      u_dram.rd_latency_min = latency_min;
      u_dram.rd_latency_max = latency_max;
      read_reg(REG_STAT_PF_ISSUED, prefetches_after);
      if (prefetches_after != prefetches) prefetched++;

      // checks of A after the race
      repeat (200) @(posedge clk);
      read_wait({seg_a, 5'd0, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != '0)
        fail($sformatf("delay %0d: line 0 of A reads %0d, %0s zero", delay, resp,
                       data == '0 ? "" : "not"));
      read_wait({seg_a, 5'd1, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != line_one)
        fail($sformatf("delay %0d: line 1 of A answered %0d, %0s its data", delay, resp,
                       data == line_one ? "with" : "without"));
      if (u_dram.reads_of(desc_burst(seg_a)) != fills) refilled++;
    end
    flush_block();
    foreach (segments[delay])
      if (image_desc(segments[delay]).code[0] != 0)
        fail($sformatf("delay %0d: A's stored descriptor has code %0d for the zero line", delay,
                       image_desc(segments[delay]).code[0]));
    $display("desc_stale_hit: A's way taken in %0d of %0d runs, prefetches issued in %0d", refilled,
             RUNS, prefetched);
    if (refilled == 0) fail("B's miss took A's way in no run, so the case was not reached");
  endtask
