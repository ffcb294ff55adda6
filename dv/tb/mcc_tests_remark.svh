// ============================================================================
// mcc_tests_remark.svh : poison marks against lines written again
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Two data devices with the same symbol error on one codeword
  task automatic fault_granule(bit [30:0] burst, int gran);
    u_dram.add_burst_fault(burst, 1, 2, symbol_pattern(gran, 8'h03), 1'b1, 0);
    u_dram.add_burst_fault(burst, 6, 2, symbol_pattern(gran, 8'h03), 1'b1, 0);
  endtask

  task automatic slow_reads(int unsigned cycles, output int unsigned saved_min,
                            output int unsigned saved_max);
    saved_min              = u_dram.rd_latency_min;
    saved_max              = u_dram.rd_latency_max;
    u_dram.rd_latency_min  = cycles;
    u_dram.rd_latency_max  = cycles;
  endtask

  // The downstream AR of the group's read, seen at the handshake
  task automatic wait_read_issued(bit [30:0] burst, string what);
    longint unsigned start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > 20_000) begin
        fail($sformatf("%s: the group never read its burst", what));
        return;
      end
    end while (!(mem_arvalid && mem_arready && mem_araddr[36:6] == burst));
  endtask

  // The fault goes once the group's write is out, so the later group of the
  // same burst reads it clean
  task automatic clear_after_write(bit [30:0] burst, int unsigned writes_before);
    longint unsigned start = cycle;
    while (u_dram.writes_of(burst) == writes_before && cycle - start < 20_000) @(posedge clk);
    u_dram.clear_faults();
  endtask

  task automatic check_line(bit [28:0] segment, int index, bit [511:0] expected, string what);
    bit [511:0] line;
    bit [1:0]   resp;
    read_wait({segment, 5'(index), 6'd0}, line, resp);
    if (resp != RESP_OKAY) fail($sformatf("%s: line %0d answered %0d", what, index, resp));
    else if (line != expected) fail($sformatf("%s: line %0d returns wrong data", what, index));
  endtask

  // ==========================================================================
  // Neighbour rewritten in place
  // ==========================================================================

  // Lines 0 to 3 of codes 1, 2, 2 and 3 fill one burst and granule 0 reads
  // uncorrectable. A full write of line 3 forms a group that reads the burst
  // slowly. Once the read is out, an even run rewrites line 0 at its old size,
  // which keeps its granule and waits for the group; an odd run rewrites line
  // 1 instead. Line 0 must end good and unmarked in even runs, and marked in
  // odd runs, with every other line good.
  task automatic t_mark_rewrite();
    localparam int RUNS = 8;
    bit [28:0]   segment;
    bit [30:0]   burst;
    bit [511:0]  data[4];
    bit [1:0]    resp;
    int          gran, code, target;
    int unsigned writes_before, saved_min, saved_max;
    mcc_axi_txn  group, rewrite;
    mcc_pkg::desc_t desc;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    for (int run = 0; run < RUNS; run++) begin
      segment = 29'(48 + run);
      target  = run % 2;
      layout_poison_segment(segment, data);
      flush_block();
      burst = image_burst({segment, 5'd0, 6'd0}, gran, code);
      if (code != 1 || gran != 0) begin
        fail($sformatf("run %0d: line 0 stored as code %0d at granule %0d", run, code, gran));
        continue;
      end

      fault_granule(burst, 0);
      slow_reads(400, saved_min, saved_max);
      writes_before = u_dram.writes_of(burst);
      data[3] = make_line(3);
      group   = write_line(8'd1, {segment, 5'd3, 6'd0}, data[3]);
      wait_read_issued(burst, $sformatf("run %0d", run));
      repeat (8 * (run / 2)) @(posedge clk);
      data[target] = make_line(target == 0 ? 1 : 2);
      rewrite = write_line(8'd2, {segment, 5'(target), 6'd0}, data[target]);
      clear_after_write(burst, writes_before);
      u_host.wait_txn(group);
      u_host.wait_txn(rewrite);
      u_dram.rd_latency_min = saved_min;
      u_dram.rd_latency_max = saved_max;
      if (group.resp[0] != RESP_OKAY || rewrite.resp[0] != RESP_OKAY)
        fail($sformatf("run %0d: writes answered %0d and %0d", run, group.resp[0],
                       rewrite.resp[0]));

      for (int index = 0; index < 4; index++) begin
        if (index == 0 && target != 0) begin
          read_wait({segment, 5'd0, 6'd0}, data[0], resp);
          if (resp != RESP_SLVERR)
            fail($sformatf("run %0d: uncorrectable line 0 answered %0d", run, resp));
        end else begin
          check_line(segment, index, data[index], $sformatf("run %0d", run));
        end
      end
      flush_block();
      desc = image_desc(segment);
      if (desc.poison != (target == 0 ? 32'd0 : 32'd1))
        fail($sformatf("run %0d: poison mask %08x after rewriting line %0d", run, desc.poison,
                       target));
    end
  endtask

  // ==========================================================================
  // Neighbour moved and its granules taken
  // ==========================================================================

  // Line 0 holds granules 0-1, line 1 granules 2-4 and line 2 granules 5-7 of
  // one burst, and granule 2 reads uncorrectable. A full write of line 2
  // forms a group that reads the burst slowly. Meanwhile line 1 is rewritten
  // raw, which moves it to the tail, and line 0 grows to five granules. It
  // does not end at the tail, so it moves there as well and never takes the
  // granules line 1 left. Neither line may be marked.
  task automatic t_mark_moved();
    localparam int RUNS = 4;
    bit [28:0]   segment;
    bit [30:0]   burst, moved;
    bit [511:0]  data[3];
    bit [1:0]    resp;
    int          gran, code;
    int          codes[3] = '{2, 3, 3};
    int unsigned writes_before, saved_min, saved_max;
    mcc_axi_txn  group, grow;
    mcc_pkg::desc_t desc;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    for (int run = 0; run < RUNS; run++) begin
      segment = 29'(64 + run);
      for (int index = 0; index < 3; index++) begin
        data[index] = make_line(codes[index]);
        write_wait({segment, 5'(index), 6'd0}, data[index], '1, resp);
      end
      flush_block();
      burst = image_burst({segment, 5'd1, 6'd0}, gran, code);
      if (code != 3 || gran != 2) begin
        fail($sformatf("run %0d: line 1 stored as code %0d at granule %0d", run, code, gran));
        continue;
      end

      fault_granule(burst, 2);
      slow_reads(600, saved_min, saved_max);
      writes_before = u_dram.writes_of(burst);
      data[2] = make_line(3);
      group   = write_line(8'd1, {segment, 5'd2, 6'd0}, data[2]);
      wait_read_issued(burst, $sformatf("run %0d", run));
      repeat (6 * run) @(posedge clk);
      data[1] = make_line(7);
      write_wait({segment, 5'd1, 6'd0}, data[1], '1, resp);
      if (resp != RESP_OKAY) fail($sformatf("run %0d: raw rewrite of line 1 answered %0d", run, resp));
      data[0] = make_line(4);
      grow = write_line(8'd2, {segment, 5'd0, 6'd0}, data[0]);
      clear_after_write(burst, writes_before);
      u_host.wait_txn(group);
      u_host.wait_txn(grow);
      u_dram.rd_latency_min = saved_min;
      u_dram.rd_latency_max = saved_max;
      if (group.resp[0] != RESP_OKAY || grow.resp[0] != RESP_OKAY)
        fail($sformatf("run %0d: writes answered %0d and %0d", run, group.resp[0], grow.resp[0]));

      for (int index = 0; index < 3; index++)
        check_line(segment, index, data[index], $sformatf("run %0d", run));
      flush_block();
      desc  = image_desc(segment);
      moved = image_burst({segment, 5'd1, 6'd0}, gran, code);
      if (moved == burst) fail($sformatf("run %0d: raw line 1 stayed in its burst", run));
      if (image_burst({segment, 5'd0, 6'd0}, gran, code) == burst || code != 4 || gran != 0)
        fail($sformatf("run %0d: line 0 did not move to the tail (code %0d, granule %0d)", run,
                       code, gran));
      if (desc.poison != '0)
        fail($sformatf("run %0d: poison mask %08x after the lines were written again", run,
                       desc.poison));
    end
  endtask

  // ==========================================================================
  // Segment deallocated under a group
  // ==========================================================================

  // Lines 0 to 3 of codes 1, 2, 2 and 3 fill one burst and granule 0 reads
  // uncorrectable. While a full write of line 3 waits 800 cycles for its read,
  // the segment is deallocated and line 0 is written again at one granule, so
  // it takes granule 0 of the first burst of the chunk the stack gives. The
  // two chunks on offer above the freed one go first to two empty segments.
  // In even runs line 0 then gets the freed chunk, and in odd runs a write to
  // another segment takes the freed chunk first. Line 0 reads back as written, the
  // other lines read zero, and the stored poison mask stays zero.
  task automatic t_mark_dealloc();
    localparam int RUNS = 4;
    bit [28:0]   segment;
    bit [30:0]   burst;
    bit [511:0]  data[4];
    bit [511:0]  line, other;
    bit [1:0]    resp;
    int          gran, code;
    int unsigned writes_before, saved_min, saved_max;
    mcc_axi_txn  group, rewrite, taker;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    for (int run = 0; run < RUNS; run++) begin
      segment = 29'(80 + run);
      layout_poison_segment(segment, data);
      flush_block();
      burst = image_burst({segment, 5'd0, 6'd0}, gran, code);
      if (code != 1 || gran != 0) begin
        fail($sformatf("run %0d: line 0 stored as code %0d at granule %0d", run, code, gran));
        continue;
      end

      // the other segment's descriptor is cached, so its write is placed first
      if (run % 2 == 1) read_wait({segment + 29'd100, 5'd1, 6'd0}, line, resp);
      // two empty segments, cached, take the two chunks on offer above the
      // freed one
      for (int k = 0; k < 2; k++) read_wait({29'(200 + 2 * run + k), 5'd1, 6'd0}, line, resp);
      fault_granule(burst, 0);
      slow_reads(800, saved_min, saved_max);
      writes_before = u_dram.writes_of(burst);
      group = write_line(8'd1, {segment, 5'd3, 6'd0}, make_line(3));
      wait_read_issued(burst, $sformatf("run %0d", run));
      repeat (10 * run) @(posedge clk);
      dealloc_block(32'(segment), 1);
      for (int k = 0; k < 2; k++) void'(write_line(8'd4, {29'(200 + 2 * run + k), 5'd0, 6'd0}, make_line(7)));
      other = make_line(7);
      if (run % 2 == 1) taker = write_line(8'd3, {segment + 29'd100, 5'd0, 6'd0}, other);
      line    = make_line(1);
      rewrite = write_line(8'd2, {segment, 5'd0, 6'd0}, line);
      while (!rewrite.addr_done) @(posedge clk);
      if (group.done) fail($sformatf("run %0d: the group ended before line 0 was written", run));
      clear_after_write(burst, writes_before);
      u_host.wait_txn(group);
      u_host.wait_txn(rewrite);
      if (run % 2 == 1) u_host.wait_txn(taker);
      u_dram.rd_latency_min = saved_min;
      u_dram.rd_latency_max = saved_max;
      if (rewrite.resp[0] != RESP_OKAY)
        fail($sformatf("run %0d: write of line 0 after the deallocate answered %0d", run,
                       rewrite.resp[0]));

      check_line(segment, 0, line, $sformatf("run %0d", run));
      for (int index = 1; index < 4; index++)
        check_line(segment, index, '0, $sformatf("run %0d, deallocated", run));
      if (run % 2 == 1) check_line(segment + 29'd100, 0, other, $sformatf("run %0d", run));
      flush_block();
      if ((image_burst({segment, 5'd0, 6'd0}, gran, code) == burst) != (run % 2 == 0))
        fail($sformatf("run %0d: line 0 placed in burst %08x, the freed one was %08x", run,
                       image_burst({segment, 5'd0, 6'd0}, gran, code), burst));
      if (image_desc(segment).poison != '0)
        fail($sformatf("run %0d: poison mask %08x after the deallocate", run,
                       image_desc(segment).poison));
    end
  endtask
