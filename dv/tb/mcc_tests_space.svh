// ============================================================================
// mcc_tests_space.svh : chunk conservation, deallocate and recompaction tests
// ============================================================================

  // ==========================================================================
  // Chunk conservation
  // ==========================================================================

  // Every chunk pointer of the stored descriptor table lies in the range and
  // belongs to one segment, and FREE_CHUNKS plus the chunks in use fill the
  // range. The stored table is complete only after a flush with no host
  // request open, no parked write and recompaction off, so callers choose
  // such points. The model repeats the check from its own log.
  task automatic audit_chunks(string when, output int unsigned used);
    bit [31:0]      free;
    int             owner[bit [27:0]];
    bit [27:0]      chunk;
    mcc_pkg::desc_t desc;
    read_reg(REG_FREE_CHUNKS, free);
    note($sformatf("FREECHECK %0d %0d", cycle, free));
    for (int segment = 0; segment < capacity_segments; segment++) begin
      desc = image_desc(29'(segment));
      for (int index = 0; index < 4; index++) begin
        chunk = desc.chunk[index];
        if (chunk == 0) continue;
        if (chunk < CHUNK_FIRST || chunk >= CHUNK_FIRST + chunk_count)
          fail($sformatf("%s: segment %0d chunk %0d pointer %07x outside the range", when,
                         segment, index, chunk));
        if (owner.exists(chunk))
          fail($sformatf("%s: chunk %07x held by segments %0d and %0d", when, chunk,
                         owner[chunk], segment));
        else
          owner[chunk] = segment;
      end
    end
    used = owner.num();
    if (free + used != chunk_count)
      fail($sformatf("%s: %0d free and %0d held chunks in a range of %0d", when, free, used,
                     chunk_count));
  endtask

  function automatic bit [31:0] ctrl_with_recomp();
    return (1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB);
  endfunction

  // ==========================================================================
  // Deallocate completion
  // ==========================================================================

  function automatic int unsigned range_fills(int segments);
    int unsigned count = 0;
    for (int segment = 0; segment < segments; segment++)
      count += u_dram.reads_of(DESC_BASE[36:6] + 31'(segment));
    return count;
  endfunction

  // Segments 0 to 63 hold two chunks each (nine raw lines) and segments 64 to
  // 95 one chunk each. Set-mates push the first 64 out of the cache, so the
  // deallocate of 0 to 63 mostly misses, and it runs with a slow DRAM. The
  // free count read at completion is then taken at once by writes to empty
  // segments, one new chunk each. One more such write must park.
  task automatic t_cmd_dealloc_complete();
    localparam int RANGE  = 64;
    localparam int OTHERS = 32;
    localparam int CHUNKS = 2 * RANGE + OTHERS + 32;
    localparam int FRESH  = 4 * SETS;
    bit [31:0]       free_before, free_after, value;
    bit [511:0]      beats[$];
    bit [63:0]       strobes[$];
    int unsigned     used;
    int unsigned     misses_before, misses_after;
    mcc_axi_txn      writes[$];
    mcc_axi_txn      extra;
    longint unsigned start;
    init_block(9 * SETS, CHUNKS);

    for (int segment = 0; segment < RANGE; segment++)
      void'(u_host.write(8'(segment), {29'(segment), 11'd0}, 8'd8, 3'd6, BURST_INCR,
                         raw_beats(9), full_strobes(9)));
    for (int segment = RANGE; segment < RANGE + OTHERS; segment++)
      void'(write_line(8'(segment), {29'(segment), 11'd0}, make_line(7)));
    wait_all();
    for (int mate = 1; mate <= 8; mate++)
      for (int segment = 0; segment < RANGE; segment++)
        void'(read_line(8'(segment), {29'(segment + SETS * mate), 5'd3, 6'd0}));
    wait_all();
    flush_block();
    audit_chunks("before the deallocate", used);
    read_reg(REG_FREE_CHUNKS, free_before);

    // slow DRAM for the deallocate and the allocations after it
    u_dram.rd_latency_min = 250;
    u_dram.rd_latency_max = 350;
    u_dram.wr_latency_min = 100;
    u_dram.wr_latency_max = 150;
    misses_before = range_fills(RANGE);
    dealloc_block(0, RANGE);
    read_reg(REG_FREE_CHUNKS, free_after);
    misses_after = range_fills(RANGE);
    $display("dealloc_complete: %0d free before, %0d at completion, %0d descriptor fills by then",
             free_before, free_after, misses_after - misses_before);
    if (free_after != free_before + 2 * RANGE)
      fail($sformatf("deallocate of %0d two-chunk segments: FREE_CHUNKS %0d, then %0d", RANGE,
                     free_before, free_after));

    // take every free chunk at once
    for (int index = 0; index < free_after; index++)
      writes.push_back(write_line(8'(index), {29'(FRESH + index), 5'd0, 6'd0}, make_line(7)));
    wait_all(200_000);
    foreach (writes[index])
      if (writes[index].resp[0] != RESP_OKAY)
        fail($sformatf("allocation %0d of %0d answered %0d", index, free_after,
                       writes[index].resp[0]));
    if (range_fills(RANGE) - misses_before < RANGE / 2)
      fail($sformatf("%0d of %0d descriptors filled for the deallocate, so most hit",
                     range_fills(RANGE) - misses_before, RANGE));
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("FREE_CHUNKS %0d after taking all %0d", value, free_after));
    read_reg(REG_OCCUPANCY, value);
    if (value[7:0] != 0) fail($sformatf("%0d writes parked while taking the free count", value[7:0]));
    flush_block();
    audit_chunks("after the allocations", used);

    // the count was exact, so the next chunk is not there
    extra = write_line(8'd1, {29'(FRESH + free_after), 5'd0, 6'd0}, make_line(7));
    start = cycle;
    do begin
      read_reg(REG_OCCUPANCY, value);
    end while (value[7:0] == 0 && cycle - start < 5_000);
    if (value[7:0] != 1 || extra.done)
      fail($sformatf("write beyond the free count: PARKED %0d, done %0d", value[7:0], extra.done));
    dealloc_block(RANGE, 1);
    u_host.wait_txn(extra);
    if (extra.resp[0] != RESP_OKAY) fail($sformatf("parked write answered %0d", extra.resp[0]));
    flush_block();
    audit_chunks("at the end", used);
  endtask

  // ==========================================================================
  // Threshold recompaction candidates
  // ==========================================================================

  // Line 0 raw in burst 0, line 1 of two granules in burst 1, line 2 raw in
  // burst 2: tail 24, six holes. A zero write of line 1 makes eight, which is
  // the threshold. The repack moves line 2 to granule 8 and the tail to 16.
  localparam int CANDIDATE_THRESHOLD = 8;

  task automatic layout_candidate(bit [28:0] segment);
    write_codes(segment, '{7, 2, 7});
  endtask

  function automatic bit repacked(bit [28:0] segment);
    mcc_pkg::desc_t desc = image_desc(segment);
    return desc.code[1] == 0 && desc.offset[2] == 8 && desc.tail == 16;
  endfunction

  // Zero write of line 1 while a slow read of line 0 is in flight
  task automatic hole_under_read(bit [28:0] segment, int delay);
    bit [1:0]   resp;
    mcc_axi_txn read;
    read = read_line(8'd5, {segment, 5'd0, 6'd0});
    while (!read.addr_done) @(posedge clk);
    repeat (delay) @(posedge clk);
    write_wait({segment, 5'd1, 6'd0}, '0, '1, resp);
    if (resp != RESP_OKAY) fail($sformatf("zero write of segment %0d answered %0d", segment, resp));
    if (read.done)
      $display("candidate: segment %0d read done before the zero write completed", segment);
    u_host.wait_txn(read);
  endtask

  // The holes reach the threshold while a read of the segment is in flight
  task automatic t_recomp_candidate_busy();
    int delays[5] = '{0, 5, 20, 60, 150};
    init_block(256, 1024);
    u_lite.wr(REG_RECOMP_THRESHOLD, CANDIDATE_THRESHOLD);
    set_ctrl(ctrl_with_recomp());
    foreach (delays[run]) layout_candidate(29'(1 + run));
    u_dram.rd_latency_min = 400;
    u_dram.rd_latency_max = 400;
    foreach (delays[run]) hole_under_read(29'(1 + run), delays[run]);
    u_dram.rd_latency_min = 40;
    u_dram.rd_latency_max = 40;
    repeat (3_000) @(posedge clk);
    flush_block();
    foreach (delays[run])
      if (!repacked(29'(1 + run)))
        fail($sformatf("segment %0d, hole made %0d cycles into a read: not recompacted (tail %0d)",
                       1 + run, delays[run], image_desc(29'(1 + run)).tail));
  endtask

  // The holes reach the threshold while RECOMP_EN is clear, once with the
  // descriptor cached and once pushed out by set-mates, and once with a read
  // in flight; RECOMP_EN is set afterwards.
  task automatic t_recomp_candidate_enable();
    bit [1:0] resp;
    init_block(SETS * 13, 1024);
    u_lite.wr(REG_RECOMP_THRESHOLD, CANDIDATE_THRESHOLD);
    for (int run = 0; run < 3; run++) layout_candidate(29'(1 + run));
    write_wait({29'd1, 5'd1, 6'd0}, '0, '1, resp);
    write_wait({29'd2, 5'd1, 6'd0}, '0, '1, resp);
    u_dram.rd_latency_min = 400;
    u_dram.rd_latency_max = 400;
    hole_under_read(29'd3, 10);
    u_dram.rd_latency_min = 40;
    u_dram.rd_latency_max = 40;
    for (int mate = 1; mate <= 12; mate++)
      void'(read_line(8'(mate), {29'(2 + SETS * mate), 5'd0, 6'd0}));
    wait_all();

    repeat (2_000) @(posedge clk);
    flush_block();
    for (int run = 0; run < 3; run++)
      if (repacked(29'(1 + run)))
        fail($sformatf("segment %0d recompacted while RECOMP_EN was clear", 1 + run));

    set_ctrl(ctrl_with_recomp());
    repeat (3_000) @(posedge clk);
    flush_block();
    for (int run = 0; run < 3; run++)
      if (!repacked(29'(1 + run)))
        fail($sformatf("segment %0d, at the threshold before RECOMP_EN was set: not recompacted",
                       1 + run));
  endtask

  // ==========================================================================
  // Write-triggered recompaction
  // ==========================================================================

  // Segment 0 holds lines 0 to 7 raw in its one chunk, and segments 1 to 7
  // one raw line each, so a range of eight chunks leaves the stack empty.
  // RECOMP_EN stays clear, so only a growing write starts a recompaction.
  task automatic fill_one_chunk_each();
    bit [31:0] value;
    init_block(16, 8);
    write_codes(29'd0, '{7, 7, 7, 7, 7, 7, 7, 7});
    for (int segment = 1; segment < 8; segment++)
      void'(write_line(8'(segment), {29'(segment), 11'd0}, make_line(7)));
    wait_all();
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("set-up leaves %0d free chunks, expected none", value));
  endtask

  // Lines 0 to 3 shrink to one granule, then line 8 grows from zero to raw.
  // The repack puts lines 0 to 3 at granules 0 to 3 and lines 4 to 7 at 8 to
  // 39, which leaves room for line 8 and two more raw lines in the chunk.
  task automatic t_recomp_grow_empty();
    bit [511:0] data;
    bit [511:0] line;
    bit [1:0]   resp;
    bit [31:0]  value;
    mcc_axi_txn grow;
    int unsigned used;
    fill_one_chunk_each();
    for (int index = 0; index < 4; index++)
      write_wait({29'd0, 5'(index), 6'd0}, make_line(1), '1, resp);
    data = make_line(7);
    grow = write_line(8'd9, {29'd0, 5'd8, 6'd0}, data);
    u_host.wait_txn(grow);
    if (grow.resp[0] != RESP_OKAY) fail($sformatf("growing write answered %0d", grow.resp[0]));
    read_wait({29'd0, 5'd8, 6'd0}, line, resp);
    if (resp != RESP_OKAY || line != data) fail("grown line does not read back");
    read_reg(REG_OCCUPANCY, value);
    if (value[7:0] != 0) fail($sformatf("%0d writes still parked", value[7:0]));
    flush_block();
    if (image_desc(29'd0).chunk[1] != 0) fail("recompacted segment holds a second chunk");
    if (image_desc(29'd0).offset[8] != 40)
      fail($sformatf("grown line placed at granule %0d, expected 40", image_desc(29'd0).offset[8]));
    audit_chunks("after the write-triggered recompaction", used);
  endtask

  // Two growing writes on one segment, the second a swept number of cycles
  // after the first, so it arrives before, during or after the repack.
  //   room:  lines 0 to 3 shrink, room for three raw lines, both complete
  //   tight: line 0 becomes zero, room for one raw line, the other parks
  //          until a deallocate frees a chunk, and the repack does not repeat
  task automatic grow_pair(bit room, int delay);
    bit [1:0]    resp;
    bit [31:0]   value;
    bit [511:0]  data_a, data_b, line;
    mcc_axi_txn  first, second;
    int unsigned writes, used;
    string       label = $sformatf("%s, delay %0d", room ? "room" : "tight", delay);
    fill_one_chunk_each();
    if (room)
      for (int index = 0; index < 4; index++)
        write_wait({29'd0, 5'(index), 6'd0}, make_line(1), '1, resp);
    else
      write_wait({29'd0, 5'd0, 6'd0}, '0, '1, resp);
    data_a = make_line(7);
    data_b = make_line(7);
    first = write_line(8'd1, {29'd0, 5'd8, 6'd0}, data_a);
    repeat (delay) @(posedge clk);
    second = write_line(8'd2, {29'd0, 5'd9, 6'd0}, data_b);

    if (room) begin
      expect_okay(first, {label, ": first growing write"});
      expect_okay(second, {label, ": second growing write"});
    end else begin
      repeat (3_000) @(posedge clk);
      read_reg(REG_OCCUPANCY, value);
      if (value[7:0] != 1 || first.done == second.done)
        fail($sformatf("%s: PARKED %0d with writes done %0d and %0d, expected one of each", label,
                       value[7:0], first.done, second.done));

      // a parked write must not restart the repack without end
      writes = u_dram.writes;
      repeat (2_000) @(posedge clk);
      if (u_dram.writes - writes > 8)
        fail($sformatf("%s: %0d DRAM writes in 2,000 cycles with one write parked", label,
                       u_dram.writes - writes));
      dealloc_block(7, 1);
      expect_okay(first, {label, ": first growing write"});
      expect_okay(second, {label, ": second growing write"});
    end
    read_wait({29'd0, 5'd8, 6'd0}, line, resp);
    if (resp != RESP_OKAY || line != data_a) fail({label, ": line 8 does not read back"});
    read_wait({29'd0, 5'd9, 6'd0}, line, resp);
    if (resp != RESP_OKAY || line != data_b) fail({label, ": line 9 does not read back"});
    flush_block();
    audit_chunks(label, used);
  endtask

  task automatic t_recomp_grow_starve();
    int delays[6] = '{0, 4, 12, 30, 60, 120};
    foreach (delays[run]) grow_pair(1'b1, delays[run]);
    foreach (delays[run]) grow_pair(1'b0, delays[run]);
  endtask
