// ============================================================================
// mcc_tests_gaps.svh : prefetch against a bus-error mark, busy deallocate
// ============================================================================

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_gaps_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "mark_prefetch_bus_error": t_gaps_mark_prefetch();
      "dealloc_open_candidates": t_gaps_dealloc_open();
      default:                   found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Prefetch of a descriptor racing a mark made by a bus error
  // ==========================================================================

  // Burst 0 of segment A holds M (code 3, granules 0 to 2), N (code 3, 3 to
  // 5) and L (code 2, 6 and 7). A write of L forms a group whose read is held
  // 1,000 cycles and answered SLVERR, so M and N are written poisoned and
  // marked. A leaves the cache meanwhile, and a stream on A - 3, A - 2 and
  // A - 1 makes the prefetcher probe A near the landing of the group read,
  // which is when the mark reads A's descriptor with a tag of its own. Were
  // the prefetched copy without the marks installed over the marked one, M
  // and N would read DRAM, and L, read with device 4 wrong in every
  // codeword, would fail the device check on the poisoned codewords of M and
  // N and answer SLVERR.
  localparam int GAPS_MARK_RUNS    = 26;
  localparam int GAPS_MARK_FIRST   = -20;
  localparam int GAPS_GROUP_READ   = 1000;
  localparam int GAPS_FIRST_READ   = 200;
  localparam int GAPS_NEXT_READ    = 120;
  localparam int GAPS_FAULTY       = 4;

  // Runs in which a prefetch read of A, issued before the group's read
  // landed, was still out when the mark's own read of A landed
  int gaps_prefetch_races;

  // The port does not name the purpose of a read, because the block chooses
  // its IDs (Interface 2.5), so each read of A is placed by its cause. The
  // mark is made from the group read's response, so a read of A issued no
  // later than that response is not the mark's. Nothing else reads A then,
  // with no host access to A and scrub off, so it is a prefetch fill. The
  // mark's own read is the one read of A issued after the group read landed
  // and before the write-back that carries both marks. Where two reads of A
  // follow the group read, the port cannot tell them apart and the run
  // counts as undecided, not as reached.
  task automatic gaps_race_reached(bit [30:0] descriptor, longint unsigned armed,
                                   longint unsigned group_r, bit [31:0] prefetches,
                                   string what);
    mcc_pkg::desc_t  stored;
    longint unsigned copy_at, issued, landed, mark_ar, mark_r, pf_ar, pf_r;
    int              taken, after_group, before_group;
    bit [31:0]       prefetches_after;
    read_reg(REG_STAT_PF_ISSUED, prefetches_after);

    // first write-back of A that carries both marks
    copy_at = 0;
    if (u_dram.written.exists(descriptor))
      for (int index = 0; index < u_dram.written[descriptor].size(); index++) begin
        stored = mcc_pkg::desc_t'(u_dram.written[descriptor][index].data);
        if (copy_at == 0 && u_dram.written[descriptor][index].cycle > group_r
            && stored.poison[0] && stored.poison[1])
          copy_at = u_dram.written[descriptor][index].cycle;
      end

    // reads of A from arming to that write-back, the first two of them slowed
    mark_ar      = 0;
    mark_r       = 0;
    pf_ar        = 0;
    pf_r         = 0;
    taken        = 0;
    after_group  = 0;
    before_group = 0;
    if (copy_at != 0 && u_dram.issues.exists(descriptor))
      for (int index = 0; index < u_dram.issues[descriptor].size(); index++) begin
        issued = u_dram.issues[descriptor][index];
        if (issued < armed) continue;
        landed = read_return(descriptor, issued + (taken == 0 ? GAPS_FIRST_READ : taken == 1
                                                   ? GAPS_NEXT_READ : u_dram.rd_latency_min) - 1);
        taken++;
        if (issued > copy_at) continue;
        if (issued <= group_r) begin
          before_group++;
          pf_ar = issued;
          pf_r  = landed;
        end else begin
          after_group++;
          mark_ar = issued;
          mark_r  = landed;
        end
      end
    $display("%s", $sformatf({"mark_prefetch_bus_error: %s: group read back at %0d, prefetch",
                              " read %0d to %0d, mark's read %0d to %0d, marked write-back at",
                              " %0d, %0d reads of A after the group read, %0d prefetches"}, what,
                             group_r, pf_ar, pf_r, mark_ar, mark_r, copy_at, after_group,
                             prefetches_after - prefetches));
    if (copy_at == 0)
      fail($sformatf("%s: no write-back of A carries the marks of M and N", what));
    if (pf_r != 0 && copy_at != 0 && copy_at <= pf_r)
      fail($sformatf("%s: write-back of A at %0d before its prefetch read landed at %0d", what,
                     copy_at, pf_r));
    if (after_group > 1)
      $display("mark_prefetch_bus_error: %s: undecided, %0d reads of A after the group read",
               what, after_group);
    else if (before_group == 1 && after_group == 1 && pf_r > mark_r && mark_r != 0
             && prefetches_after != prefetches)
      gaps_prefetch_races++;
  endtask

  task automatic t_gaps_mark_prefetch();
    bit [28:0]       segment;
    bit [30:0]       burst, descriptor;
    bit [511:0]      data[];
    bit [511:0]      extra;
    bit [31:0]       prefetches;
    bit [1:0]        resp;
    mcc_axi_txn      group, trigger;
    longint unsigned start, armed, group_ar, group_r;
    int              offset;
    string           what;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;
    gaps_prefetch_races = 0;

    for (int run = 0; run < GAPS_MARK_RUNS; run++) begin
      offset     = GAPS_MARK_FIRST + run;
      what       = $sformatf("offset %0d", offset);
      segment    = 29'(40 + 8 * run);
      descriptor = desc_burst(segment);
      place_lines(segment, 0, '{3, 3, 2}, data);
      flush_block();
      burst = placed(segment, 0, 3, 0, what);
      if (placed(segment, 1, 3, 3, what) != burst || placed(segment, 2, 2, 6, what) != burst)
        fail($sformatf("%s: lines 0 to 2 are not stored in one burst", what));

      // group of L whose slow read of the burst is answered SLVERR
      u_dram.add_bus_error(burst, 1'b0, RESP_SLVERR, 1);
      u_dram.delay_read(burst, GAPS_GROUP_READ);
      start   = cycle;
      data[2] = make_line(2);
      group   = write_line(8'd1, {segment, 5'd2, 6'd0}, data[2]);
      wait_read_issue(burst, start, what, group_ar);

      // A leaves the cache and a stream steps towards it
      evict_descriptor(segment, what);
      for (int step = 3; step >= 2; step--) begin
        read_wait({segment - 29'(step), 5'd0, 6'd0}, extra, resp);
        if (resp != RESP_OKAY) fail($sformatf("%s: read of A - %0d answered %0d", what, step, resp));
      end
      if (cycle + 100 > group_ar + GAPS_GROUP_READ)
        fail($sformatf("%s: set-up took until the group read was due", what));

      // step onto A - 1 at the swept offset from the group read's landing
      read_reg(REG_STAT_PF_ISSUED, prefetches);
      armed = cycle;
      u_dram.delay_read(descriptor, GAPS_FIRST_READ);
      u_dram.delay_read(descriptor, GAPS_NEXT_READ);
      while (longint'(cycle) < longint'(group_ar) + GAPS_GROUP_READ + offset) @(posedge clk);
      trigger = read_line(8'd2, {segment - 29'd1, 5'd0, 6'd0});
      expect_okay(trigger, $sformatf("%s: read of A - 1", what));
      expect_okay(group, $sformatf("%s: write of L whose group read got a bus error", what));
      wait_all();
      repeat (GAPS_FIRST_READ) @(posedge clk);
      group_r = read_return(burst, group_ar + 1);
      gaps_race_reached(descriptor, armed, group_r, prefetches, what);

      // M and N stay marked, and L survives a device fault beside them
      expect_marked(segment, 0, burst, what);
      expect_marked(segment, 1, burst, what);
      device_error(burst, GAPS_FAULTY, 0, 8);
      expect_line(segment, 2, data[2], $sformatf("%s, device %0d faulty", what, GAPS_FAULTY));
      u_dram.clear_faults();

      // after the write-back and a fill of A from DRAM
      flush_block();
      expect_poison_mask(segment, 32'h3, $sformatf("%s, after the write-back", what));
      evict_descriptor(segment, $sformatf("%s, second eviction", what));
      expect_marked(segment, 1, burst, $sformatf("%s, after a fill", what));
      device_error(burst, GAPS_FAULTY, 0, 8);
      expect_line(segment, 2, data[2], $sformatf("%s, after a fill, device %0d faulty", what,
                                                 GAPS_FAULTY));
      u_dram.clear_faults();

      // a partial write of M is refused and leaves it marked, a full write heals N
      write_wait({segment, 5'd0, 6'd0}, make_line(3), 64'h00ff, resp);
      if (resp != RESP_SLVERR)
        fail($sformatf("%s: partial write of marked M answered %0d, expected SLVERR", what, resp));
      data[1] = make_line(3);
      write_wait({segment, 5'd1, 6'd0}, data[1], '1, resp);
      if (resp != RESP_OKAY) fail($sformatf("%s: full write of marked N answered %0d", what, resp));
      flush_block();
      expect_poison_mask(segment, 32'h1, $sformatf("%s, after N was written", what));
      expect_marked(segment, 0, burst, $sformatf("%s, after N was written", what));
      expect_line(segment, 1, data[1], $sformatf("%s, after N was written", what));
    end
    $display("mark_prefetch_bus_error: prefetch read of A out across the mark in %0d of %0d runs",
             gaps_prefetch_races, GAPS_MARK_RUNS);
    if (gaps_prefetch_races == 0)
      fail("race not reached: no prefetch read of A was out across the mark");
  endtask

  // ==========================================================================
  // Deallocate of segments with open requests and recompaction candidates
  // ==========================================================================

  // Each wave's range holds 16 segments of raw lines 0 and 3 to 8 in two
  // chunks, with lines 1 and 2 zeroed, so each has 16 holes and is a
  // recompaction candidate while RECOMP_EN is clear. Set-mates push the range
  // out of the cache: the eight mates of a set miss together at slow DRAM
  // reads, and a way being filled is never a victim, so they take all eight
  // ways. With DRAM reads at 400 cycles, every host slot then
  // waits for a fill: a read of its own fresh segment for every slot but 8,
  // and then a read or a zero write on every other segment of the range.
  // The deallocate's operations on the idle segments of the range miss and
  // wait in the descriptor lists beside every host slot, and those on the
  // busy segments meet the open requests. The deallocate of the range
  // is written once every request has been accepted, in the second wave
  // together with RECOMP_EN. The zero writes and reads take no chunk, so
  // FREE_CHUNKS at completion must be 32 above its value before the traffic,
  // whichever order the deallocate and the requests take.
  localparam int GAPS_RANGE       = 16;
  localparam int GAPS_RANGE_CHUNKS = 2 * GAPS_RANGE;
  localparam int GAPS_BUSY        = GAPS_RANGE / 2;
  localparam int GAPS_LATENCY     = 400;
  localparam int GAPS_DEALLOC_MAX = 50_000;
  localparam int GAPS_LISTS       = TRACKERS + mcc_pkg::RESERVED_SLOTS + 2;
  localparam int GAPS_MATES       = mcc_pkg::DESC_WAYS;
  localparam int GAPS_MATE_SETS   = 2;

  // Range segments in the order their mates are read. A hit on a mate would
  // take no way, so the mates must not be prefetched. Mates of one tag step
  // by +8 and -7 in turn, and at 256 sets other tags lie outside the
  // prefetcher's window of 64 segments, so no stream sees two equal strides.
  // At 64 sets neighbouring tags can share a window, and the check at the
  // end of the set-up is what shows that no range segment stayed cached.
  function automatic int gaps_mate_order(int position);
    return position % 2 == 0 ? position / 2 : GAPS_RANGE / 2 + position / 2;
  endfunction

  task automatic gaps_evict_range(int first, string label);
    int unsigned latency_min = u_dram.rd_latency_min;
    int unsigned latency_max = u_dram.rd_latency_max;
    int          index;
    u_dram.rd_latency_min = GAPS_LATENCY;
    u_dram.rd_latency_max = GAPS_LATENCY;
    for (int position = 0; position < GAPS_RANGE; position += GAPS_MATE_SETS) begin
      for (int set = 0; set < GAPS_MATE_SETS; set++) begin
        index = first + gaps_mate_order(position + set);
        for (int mate = 1; mate <= GAPS_MATES; mate++)
          void'(read_line(8'(set * GAPS_MATES + mate), {29'(index + SETS * mate), 5'd3, 6'd0}));
      end
      wait_all();
    end
    u_dram.rd_latency_min = latency_min;
    u_dram.rd_latency_max = latency_max;
    for (int segment = first; segment < first + GAPS_RANGE; segment++)
      if (mcc_tb_probe_pkg::dc_cached(29'(segment), SETS))
        fail($sformatf("%s: reach: segment %0d still cached after its %0d set-mates", label,
                       segment, GAPS_MATES));
  endtask

  task automatic gaps_fill_range(int first);
    mcc_pkg::desc_t desc;
    bit [511:0]     zero = '0;
    for (int segment = first; segment < first + GAPS_RANGE; segment++)
      void'(u_host.write(8'(segment), {29'(segment), 11'd0}, 8'd8, 3'd6, BURST_INCR,
                         raw_beats(9), full_strobes(9)));
    wait_all();
    for (int segment = first; segment < first + GAPS_RANGE; segment++)
      for (int line = 1; line <= 2; line++)
        void'(write_line(8'(segment), {29'(segment), 5'(line), 6'd0}, zero));
    wait_all();
    flush_block();
    for (int segment = first; segment < first + GAPS_RANGE; segment++) begin
      desc = image_desc(29'(segment));
      if (desc.tail != 72 || chunks_held(29'(segment)) != 2 || desc.code[1] != 0
          || desc.code[2] != 0)
        fail($sformatf("segment %0d: stored tail %0d with %0d chunks, not 16 holes in two chunks",
                       segment, desc.tail, chunks_held(29'(segment))));
    end
  endtask

  task automatic gaps_dealloc_wave(int wave, bit [28:0] hosts_first);
    int              first = wave * GAPS_RANGE;
    string           label = $sformatf("wave %0d", wave);
    bit [31:0]       free_before, free_after, value, ctrl;
    bit [28:0]       segment;
    bit [511:0]      zero = '0;
    bit [511:0]      data;
    bit [1:0]        resp;
    mcc_axi_txn      txns[$];
    int unsigned     used, fills_before, range_filled;
    int              busy, range_open, peak;
    bit              watching;
    longint unsigned start;

    // range out of the cache, then the count before any request
    gaps_evict_range(first, label);
    flush_block();
    audit_chunks({label, ": before the traffic"}, used);
    read_reg(REG_FREE_CHUNKS, free_before);
    fills_before = range_fills(first + GAPS_RANGE) - range_fills(first);

    // every slot waits for a fill
    u_dram.rd_latency_min = GAPS_LATENCY;
    u_dram.rd_latency_max = GAPS_LATENCY;
    u_dram.wr_latency_min = 100;
    u_dram.wr_latency_max = 150;
    segment = hosts_first;
    for (int slot = GAPS_BUSY; slot < TRACKERS; slot++) begin
      segment = segment + 29'(slot + 1);
      txns.push_back(read_line(8'(slot), {segment, 5'd2, 6'd0}));
    end
    for (int index = first; index < first + GAPS_RANGE; index += 2)
      if (index % 4 == 0) txns.push_back(read_line(8'(index), {29'(index), 5'(3 + index % 6), 6'd0}));
      else txns.push_back(write_line(8'(index), {29'(index), 5'(4 + index % 5), 6'd0}, zero));
    foreach (txns[index]) while (!txns[index].addr_done) @(posedge clk);

    // list occupancy while the deallocate runs
    peak     = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        @(posedge clk);
        if (u_dut.dealloc_busy && GAPS_LISTS - int'(u_dut.u_desc_cache.mshr_free_count) > peak)
          peak = GAPS_LISTS - int'(u_dut.u_desc_cache.mshr_free_count);
      end
    join_none

    u_lite.wr(REG_DEALLOC_FIRST, first);
    u_lite.wr(REG_DEALLOC_COUNT, GAPS_RANGE);
    u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB);
    ctrl = ctrl_shadow | (wave == 1 ? (1 << CTRL_RECOMP_EN_LSB) : 0);
    note($sformatf("DEALLOCRANGE %0d %0d %0d", cycle, first, GAPS_RANGE));
    note($sformatf("DEALLOC %0d", cycle));
    set_ctrl(ctrl | (1 << CTRL_DEALLOC_LSB));
    busy       = slots_busy();
    range_open = 0;
    foreach (txns[index]) if (index >= TRACKERS - GAPS_BUSY && !txns[index].done) range_open++;
    $display("dealloc_open_candidates: %s: %0d slots busy, %0d range requests open at the deallocate",
             label, busy, range_open);
    if (busy < TRACKERS)
      fail($sformatf("%s: reach: %0d of %0d host slots busy at the deallocate", label, busy,
                     TRACKERS));
    if (range_open != GAPS_BUSY)
      fail($sformatf("%s: reach: %0d of %0d requests to the range open at the deallocate", label,
                     range_open, GAPS_BUSY));

    start = cycle;
    do begin
      repeat (16) @(posedge clk);
      read_reg(REG_IRQ_STATUS, value);
    end while (!value[IRQ_STATUS_DEALLOC_DONE_LSB] && cycle - start < GAPS_DEALLOC_MAX);
    watching = 1'b0;
    if (!value[IRQ_STATUS_DEALLOC_DONE_LSB]) begin
      read_reg(REG_STATUS, value);
      fail($sformatf("%s: deallocate not done %0d cycles after it was written (STATUS %08x, %0d slots busy)",
                     label, GAPS_DEALLOC_MAX, value, slots_busy()));
      finish_run();
    end
    note($sformatf("DEALLOCDONE %0d", cycle));
    read_reg(REG_FREE_CHUNKS, free_after);
    note($sformatf("DEALLOCFREE %0d %0d", cycle, free_after));
    u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB);
    range_filled = range_fills(first + GAPS_RANGE) - range_fills(first) - fills_before;
    $display("dealloc_open_candidates: %s: deallocate took %0d cycles, %0d of %0d list entries held, %0d range descriptor reads",
             label, cycle - start, peak, GAPS_LISTS, range_filled);
    if (peak <= TRACKERS)
      fail($sformatf("%s: reach: the lists held %0d entries at most during the deallocate, so no deallocate operation waited beside %0d host slots",
                     label, peak, TRACKERS));
    if (free_after != free_before + GAPS_RANGE_CHUNKS)
      fail($sformatf("%s: FREE_CHUNKS %0d before the traffic and %0d when the deallocate of %0d two-chunk segments completed",
                     label, free_before, free_after, GAPS_RANGE));

    // every request answered, the range empty
    wait_all(200_000);
    foreach (txns[index])
      if (txns[index].resp[0] != RESP_OKAY)
        fail($sformatf("%s: host request %0d answered %0d", label, index, txns[index].resp[0]));
    u_dram.rd_latency_min = 40;
    u_dram.rd_latency_max = 40;
    u_dram.wr_latency_min = 20;
    u_dram.wr_latency_max = 20;
    for (int index = first; index < first + GAPS_RANGE; index += 3) begin
      read_wait({29'(index), 5'd8, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != '0)
        fail($sformatf("%s: deallocated segment %0d line 8 answers %0d, %0s zero", label, index,
                       resp, data == '0 ? "" : "not"));
    end
    flush_block();
    audit_chunks({label, ": after the deallocate"}, used);
    for (int index = first; index < first + GAPS_RANGE; index++)
      if (chunks_held(29'(index)) != 0)
        fail($sformatf("%s: deallocated segment %0d still holds %0d chunks", label, index,
                       chunks_held(29'(index))));
  endtask

  task automatic t_gaps_dealloc_open();
    localparam bit [28:0] HOSTS = 29'(9 * SETS);
    int unsigned used;
    bit [1:0]    resp;
    bit [511:0]  lines[GAPS_RANGE];
    max_cycles = 800_000;
    init_block(HOSTS + 2 * TRACKERS * (TRACKERS + 1) / 2 + 2, 1024);
    gaps_fill_range(0);
    gaps_fill_range(GAPS_RANGE);
    gaps_dealloc_wave(0, HOSTS);

    // the first range's stale candidates meet new lines once RECOMP_EN is set
    for (int index = 0; index < GAPS_RANGE; index++) begin
      lines[index] = make_line(7);
      write_wait({29'(index), 5'd5, 6'd0}, lines[index], '1, resp);
      if (resp != RESP_OKAY) fail($sformatf("write into deallocated segment %0d answered %0d", index,
                                            resp));
    end
    gaps_dealloc_wave(1, HOSTS + 29'(TRACKERS * (TRACKERS + 1) / 2 + 1));
    repeat (5_000) @(posedge clk);
    for (int index = 0; index < GAPS_RANGE; index++) begin
      bit [511:0] data;
      read_wait({29'(index), 5'd5, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != lines[index])
        fail($sformatf("segment %0d line 5, written after the deallocate, answers %0d, %0s its data",
                       index, resp, data == lines[index] ? "with" : "without"));
    end
    set_ctrl(1 << CTRL_ENABLE_LSB);
    flush_block();
    audit_chunks("at the end", used);
  endtask
