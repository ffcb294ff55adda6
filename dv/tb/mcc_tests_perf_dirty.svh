// ============================================================================
// mcc_tests_perf_dirty.svh : worst read under load with dirty victims
// ============================================================================

  // ==========================================================================
  // Descriptor write-backs at the downstream port
  // ==========================================================================

  // Downstream writes into the descriptor table while pd_count_on is set.
  // Init and flush write there too, so the window holds neither. Writes into
  // the chunks are counted as well: the measured phase has no host write, so
  // they are recompaction and scrub rewrites.
  bit          pd_count_on;
  int unsigned pd_writebacks;
  int unsigned pd_chunk_writes;

  always @(posedge clk) begin
    if (rst_n && pd_count_on && mem_awvalid && mem_awready) begin
      if (mem_awaddr[36:6] >= DESC_BASE[36:6]
          && mem_awaddr[36:6] < DESC_BASE[36:6] + 31'(capacity_segments))
        pd_writebacks++;
      if (mem_awaddr[36:9] >= CHUNK_FIRST && mem_awaddr[36:9] < CHUNK_FIRST + 28'(chunk_count))
        pd_chunk_writes++;
    end
  end

  // ==========================================================================
  // Reads with distinct IDs among those in flight
  // ==========================================================================

  bit              pd_id_busy[256];
  mcc_axi_txn      pd_open[$];
  bit [511:0]      pd_expect[$];
  longint unsigned pd_worst;
  int unsigned     pd_done;

  // Check and retire every finished read of the open list
  function automatic void pd_reap(bit measure);
    int index = 0;
    while (index < pd_open.size()) begin
      mcc_axi_txn txn = pd_open[index];
      if (!txn.done) begin
        index++;
        continue;
      end
      if (txn.resp[0] != RESP_OKAY)
        fail($sformatf("read %0d of %010x answered %0d", txn.number, txn.addr, txn.resp[0]));
      else if (txn.data[0] != pd_expect[index])
        fail($sformatf("read %0d of %010x returned wrong data", txn.number, txn.addr));
      if (measure && txn.t_first - txn.t_addr > pd_worst) pd_worst = txn.t_first - txn.t_addr;
      pd_id_busy[txn.id] = 1'b0;
      pd_done++;
      pd_open.delete(index);
      pd_expect.delete(index);
    end
  endfunction

  // Issue one read with an ID that no open read holds, keeping at most
  // IN_FLIGHT open
  task automatic pd_read(bit [39:0] addr, bit [511:0] expect_data, int in_flight, bit measure);
    bit [7:0] id;
    pd_reap(measure);
    while (pd_open.size() >= in_flight) begin
      @(posedge clk);
      pd_reap(measure);
    end
    do id = 8'($urandom()); while (pd_id_busy[id]);
    pd_id_busy[id] = 1'b1;
    pd_open.push_back(read_line(id, addr));
    pd_expect.push_back(expect_data);
  endtask

  task automatic pd_drain(bit measure, int limit = 200_000);
    longint unsigned start = cycle;
    pd_reap(measure);
    while (pd_open.size() != 0 && cycle - start < limit) begin
      @(posedge clk);
      pd_reap(measure);
    end
    if (pd_open.size() != 0)
      fail($sformatf("%0d reads still open after %0d cycles", pd_open.size(), limit));
  endtask

  // ==========================================================================
  // Worst read with dirty descriptors in the cache
  // ==========================================================================

  // DRAM at 80 cycles for reads and writes, scrub every 4 cycles,
  // recompaction at a threshold of 1 and the prefetcher of the full build.
  // The 768 segments of sets 0 to 63 (12 on each set, taken SETS apart, so
  // that the 8 ways hold two thirds of them) are used. Line 0 of every other
  // segment of each set (the even set-mates) is written raw, and every sixth
  // of those segments gets line 1 of one granule, zeroed again, so that it
  // leaves a hole. Line 2 of all 768 is read once with 128 reads in flight,
  // and no flush follows, so the written descriptors stay dirty in the cache.
  // Then 600 reads of line 0 of random segments of the 768, 128 in flight on
  // distinct IDs, are timed from the AR handshake to the first R beat. Every
  // read is checked against the written data here and by the reference model.
  task automatic t_perf_worst_read_dirty();
    localparam int CAPACITY  = 2880;
    localparam int CHUNKS    = 1024;
    localparam int SET_COUNT = 64;
    localparam int MATES     = 12;
    localparam int IN_FLIGHT = 128;
    localparam int LATENCY   = 80;
    localparam int LIMIT     = 400;
    bit [28:0]   segments[$];
    bit [511:0]  line0[bit [28:0]];
    bit [28:0]   segment;
    bit [31:0]   hits, misses;
    int          written = 0;
    int          holed = 0;
    int          reads = 600;
    void'($value$plusargs("reads=%d", reads));
    if (CAPACITY < (MATES - 1) * SETS + SET_COUNT)
      fail($sformatf("CAPACITY %0d does not hold %0d mates on %0d sets of %0d", CAPACITY, MATES,
                     SET_COUNT, SETS));

    init_block(CAPACITY, CHUNKS, (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    u_lite.wr(REG_SCRUB_INTERVAL, 4);
    u_lite.wr(REG_RECOMP_THRESHOLD, 1);
    u_dram.rd_latency_min = LATENCY;
    u_dram.rd_latency_max = LATENCY;
    u_dram.wr_latency_min = LATENCY;
    u_dram.wr_latency_max = LATENCY;

    // the segments in ascending order: set s, mate m is segment s + m * SETS
    for (int mate = 0; mate < MATES; mate++)
      for (int set = 0; set < SET_COUNT; set++) segments.push_back(29'(set + mate * SETS));

    // line 0 raw in the even mates of each set
    foreach (segments[index]) begin
      segment = segments[index];
      if ((segment / SETS) % 2 != 0) continue;
      line0[segment] = make_line(7);
      void'(write_line(8'(index), {segment, 5'd0, 6'd0}, line0[segment]));
      while (u_host.outstanding() > 96) @(posedge clk);
    end
    wait_all();
    // line 1 of one granule in every sixth written segment, then zeroed
    foreach (segments[index]) begin
      segment = segments[index];
      if (!line0.exists(segment)) continue;
      if (written++ % 6 != 0) continue;
      void'(write_line(8'(index), {segment, 5'd1, 6'd0}, make_line(1)));
      holed++;
    end
    wait_all();
    written = 0;
    foreach (segments[index]) begin
      segment = segments[index];
      if (!line0.exists(segment)) continue;
      if (written++ % 6 != 0) continue;
      void'(write_line(8'(index), {segment, 5'd1, 6'd0}, '0));
    end
    wait_all();
    $display("perf_worst_read_dirty: %0d segments, %0d with line 0 raw, %0d with a hole",
             segments.size(), line0.num(), holed);

    // steady state: line 2 of every segment once, no flush
    foreach (segments[index]) pd_read({segments[index], 5'd2, 6'd0}, '0, IN_FLIGHT, 1'b0);
    pd_drain(1'b0);
    // +pd_flush cleans the cache first, for a comparison run only: the row
    // then fails its write-back check, as it measures clean victims
    if ($test$plusargs("pd_flush")) flush_block();

    // measured reads
    u_lite.wr(REG_STAT_CLEAR, 1);
    note($sformatf("STATCLEAR %0d", cycle));
    pd_worst      = 0;
    pd_done       = 0;
    pd_writebacks   = 0;
    pd_chunk_writes = 0;
    pd_count_on     = 1'b1;
    for (int i = 0; i < reads; i++) begin
      segment = segments[$urandom_range(segments.size() - 1)];
      pd_read({segment, 5'd0, 6'd0}, line0.exists(segment) ? line0[segment] : '0, IN_FLIGHT,
              1'b1);
    end
    pd_drain(1'b1);
    pd_count_on = 1'b0;
    read_reg(REG_STAT_DESC_HITS, hits);
    read_reg(REG_STAT_DESC_MISSES, misses);

    $display("perf_worst_read_dirty: %0d reads checked, %0d lookups, %0d misses", pd_done,
             hits + misses, misses);
    $display("FIGURE descriptor misses of the measured lookups = %0.2f %% (no target)",
             hits + misses == 0 ? 0.0 : 100.0 * misses / (hits + misses));
    $display("FIGURE descriptor write-backs during the measured reads = %0d (must not be 0)",
             pd_writebacks);
    $display("perf_worst_read_dirty: %0d downstream writes into the chunks during the measured reads",
             pd_chunk_writes);
    note($sformatf("PDIRTY %0d %0d %0d %0d %0d %0d", cycle, pd_worst, hits, misses, pd_writebacks,
                   pd_chunk_writes));
    if (pd_done != reads) fail($sformatf("%0d of %0d measured reads checked", pd_done, reads));
    if (hits + misses == 0) fail("statistics registers count no descriptor lookup");
    if (misses == 0) fail("no measured lookup missed the descriptor cache");
    if (pd_writebacks == 0)
      fail("no descriptor write-back during the measured reads: no dirty victim was evicted");
    figure("worst read under load with dirty victims", real'(pd_worst), "cycles", "<= 400",
           pd_worst <= LIMIT);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_perf_dirty_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_worst_read_dirty": t_perf_worst_read_dirty();
      default:                 found = 1'b0;
    endcase
  endtask
