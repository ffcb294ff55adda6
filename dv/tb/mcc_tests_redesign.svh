// ============================================================================
// mcc_tests_redesign.svh : review cases and write targets of the redesign
// ============================================================================

  // Front of a write slot, from its AW to its burst read: AW and W beat 2,
  // compressor 3, descriptor read, compare, burst check, arbitration and AR
  // register 5, and 2 more for the group seal by the next write
  localparam int RD_FRONT_CYCLES = 12;
  localparam int RD_WRITE_CAP    = `MCC_TRACKERS * 3 / 4;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_redesign_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "review_empty_segment_loop": rd_empty_segment_loop();
      "review_mark_moved":         rd_mark_moved(1'b0);
      "review_mark_moved_failed":  rd_mark_moved(1'b1);
      "perf_slow_writes":          rd_perf_slow_writes();
      "perf_write_rate":           rd_perf_write_rate();
      default:                     found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Empty segment in the placement loop
  // ==========================================================================

  // Line E (code 2) is the only live line of segment S, in chunk P0. A zero
  // write of E empties S, and a write of line F (code 3) of S reaches the
  // block 0 to 3 cycles before or after it. F is placed at the tail of P0 or
  // in a new chunk, and S must keep every chunk that F's placement uses.
  // Raw writes to segment T then take chunks from the stack, so a chunk that
  // went back to the stack while S still used it is written over by T.
  task automatic rd_empty_segment_loop();
    localparam int GAPS = 4;
    bit [28:0]       segment, other;
    bit [511:0]      line_e, line_f, raw[16];
    bit [511:0]      data;
    bit [1:0]        resp;
    bit [30:0]       burst_f;
    bit [31:0]       free_before, free_after;
    mcc_axi_txn      zero, full, first;
    mcc_axi_txn      fills[$];
    mcc_pkg::desc_t  desc_s, desc_t;
    int              gran, code, run;
    bit              zero_first;
    string           what;
    init_block(256, 1024);

    for (int order = 0; order < 2; order++)
      for (int gap = 0; gap < GAPS; gap++) begin
        run        = order * GAPS + gap;
        zero_first = order == 0;
        segment    = 29'(20 + run);
        other      = 29'(60 + run);
        what       = $sformatf("run %0d (%s first, gap %0d)", run, zero_first ? "zero" : "full",
                               gap);
        line_e = make_line(2);
        write_wait({segment, 5'd4, 6'd0}, line_e, '1, resp);
        if (resp != RESP_OKAY) fail($sformatf("%s: set-up write of E answered %0d", what, resp));
        repeat (20) @(posedge clk);
        read_reg(REG_FREE_CHUNKS, free_before);

        // the pair, with the gap counted between the two AW handshakes
        line_f = make_line(3);
        if (gap == 0) begin
          if (zero_first) begin
            zero = write_line(8'd1, {segment, 5'd4, 6'd0}, '0);
            full = write_line(8'd2, {segment, 5'd9, 6'd0}, line_f);
          end else begin
            full = write_line(8'd2, {segment, 5'd9, 6'd0}, line_f);
            zero = write_line(8'd1, {segment, 5'd4, 6'd0}, '0);
          end
        end else begin
          if (zero_first) zero = write_line(8'd1, {segment, 5'd4, 6'd0}, '0);
          else full = write_line(8'd2, {segment, 5'd9, 6'd0}, line_f);
          first = zero_first ? zero : full;
          // the host model takes one cycle from the queue to AW valid
          while (!first.addr_done) @(posedge clk);
          repeat (gap - 1) @(posedge clk);
          if (zero_first) full = write_line(8'd2, {segment, 5'd9, 6'd0}, line_f);
          else zero = write_line(8'd1, {segment, 5'd4, 6'd0}, '0);
        end
        expect_okay(zero, $sformatf("%s: zero write of E", what));
        expect_okay(full, $sformatf("%s: write of F", what));
        $display("%s: AW of the zero write at %0d, of F at %0d", what, zero.t_addr, full.t_addr);
        if ((zero_first ? full.t_addr - zero.t_addr : zero.t_addr - full.t_addr) != gap + 1)
          fail($sformatf("%s: the two AWs are not %0d cycles apart", what, gap + 1));

        // chunks taken from the stack by T
        for (int line = 0; line < 16; line++) begin
          raw[line] = make_line(7);
          fills.push_back(write_line(8'(16 + line), {other, 5'(line), 6'd0}, raw[line]));
        end
        while (fills.size() != 0) expect_okay(fills.pop_front(), $sformatf("%s: raw write of T", what));

        read_wait({segment, 5'd9, 6'd0}, data, resp);
        if (resp != RESP_OKAY || data != line_f)
          fail($sformatf("%s: F reads %0d and %s its data after T took chunks", what, resp,
                         data == line_f ? "keeps" : "has lost"));
        read_wait({segment, 5'd4, 6'd0}, data, resp);
        if (resp != RESP_OKAY || data != '0)
          fail($sformatf("%s: zeroed E reads %0d with non-zero data", what, resp));
        for (int line = 0; line < 16; line++) expect_line(other, line, raw[line], what);

        // S keeps the chunk of F, which T never takes
        flush_block();
        read_reg(REG_FREE_CHUNKS, free_after);
        burst_f = image_burst({segment, 5'd9, 6'd0}, gran, code);
        desc_s  = image_desc(segment);
        desc_t  = image_desc(other);
        if (code != 3) fail($sformatf("%s: F stored as code %0d, expected 3", what, code));
        for (int index = 0; index < 4; index++)
          if (desc_t.chunk[index] != 0 && desc_t.chunk[index] == burst_f[30:3])
            fail($sformatf("%s: chunk %07x holds F of segment %0d and belongs to segment %0d",
                           what, burst_f[30:3], segment, other));
        for (int index = 0; index < 4; index++)
          for (int mate = 0; mate < 4; mate++)
            if (desc_s.chunk[index] != 0 && desc_s.chunk[index] == desc_t.chunk[mate])
              fail($sformatf("%s: chunk %07x belongs to segments %0d and %0d", what,
                             desc_s.chunk[index], segment, other));
        // S holds one chunk and T two, so the count falls by two at most
        if (free_before - free_after > 2)
          fail($sformatf("%s: free chunks fell from %0d to %0d, more than T's two", what,
                         free_before, free_after));
      end
  endtask

  // ==========================================================================
  // Poison marks against lines that moved
  // ==========================================================================

  // Segment S holds lines 0 to 3 of codes 1, 2, 2 and 3 in one burst B, so N
  // (line 1) takes granules 1 and 2 and L (line 3) granules 5 to 7. A write
  // of L forms group G1, whose read of B is slowed and finds N's granules
  // uncorrectable. After G1's look-up and before its mark, N is written raw
  // (it grows, so it moves to the tail) or zero. N's new data must read OKAY,
  // and N's bit must stay clear. In the device-failed build of the case,
  // device 3 of B's rank has failed and is corrected by erasure in every
  // burst. The first runs leave N in B, and reads of N and of lines 0 and 2
  // reach the block after G1's look-up and before its mark: N answers SLVERR,
  // lines 0 and 2 their data, and N is marked. The last runs move or zero N
  // with the device failed.
  task automatic rd_mark_moved(bit failed);
    localparam int GROUP_LATENCY = 400;
    localparam int FAILED_DEVICE = 3;
    localparam int RUNS          = 4;
    int                 delays[RUNS] = '{20, 120, 240, 60};
    bit [28:0]          segment;
    bit [30:0]          burst, moved;
    bit [511:0]         data[4];
    bit [511:0]         value;
    bit [1:0]           resp;
    bit [31:0]          status;
    mcc_axi_txn         group, rewrite;
    mcc_axi_txn         queued[3];
    mcc_pkg::dram_loc_t loc;
    longint unsigned    start, group_ar, group_r;
    int                 gran, code, place, poisoned, reached, records, held;
    bit                 stays, to_zero;
    string              what;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, failed ? 16'd4 : 16'hffff);
    u_dram.track_returns = 1'b1;
    reached = 0;

    for (int run = 0; run < RUNS; run++) begin
      stays   = failed && run < 2;
      to_zero = !failed && run == 1 || run == 3;
      what    = $sformatf("run %0d (N %s)", run, stays ? "stays" : to_zero ? "zeroed" : "grows");
      segment = 29'(5 + run);
      layout_poison_segment(segment, data);
      flush_block();
      burst = placed(segment, 0, 1, 0, what);
      if (placed(segment, 1, 2, 1, what) != burst || placed(segment, 3, 3, 5, what) != burst)
        fail($sformatf("%s: lines 0, 1 and 3 are not stored in one burst", what));

      // device 3 fails on B's rank before the first run
      if (failed && run == 0) begin
        loc   = mcc_pkg::dram_decode({burst, 6'd0});
        place = 20 * loc.subch + 10 * loc.rank + FAILED_DEVICE;
        u_dram.add_fault(loc.subch, loc.rank, FAILED_DEVICE, 0, 1'b1, 0, 1'b1, '0);
        for (int line = 0; line < 4; line++) begin
          for (int repeat_read = 0; repeat_read < 2; repeat_read++) begin
            read_wait({segment, 5'(line), 6'd0}, value, resp);
            if (resp != RESP_OKAY || value != data[line])
              fail($sformatf("%s: read of line %0d with device %0d wrong answered %0d", what,
                             line, FAILED_DEVICE, resp));
          end
        end
        read_reg(place < 32 ? REG_FAILED_LO : REG_FAILED_HI, status);
        if (!status[place%32])
          fail($sformatf("%s: device %0d of subchannel %0d rank %0d not marked failed", what,
                         FAILED_DEVICE, loc.subch, loc.rank));
        drain_error_log(records);
      end

      // G1: write of L with a slow read that finds N uncorrectable. Reads that
      // pass G1 may reach B first, so N's fault stays for every read when N
      // stays in B.
      break_granules(burst, 1, 2, stays);
      u_dram.delay_read(burst, GROUP_LATENCY);
      start   = cycle;
      data[3] = make_line(3);
      group   = write_line(8'd1, {segment, 5'd3, 6'd0}, data[3]);
      wait_read_issue(burst, start, what, group_ar);
      repeat (delays[run]) @(posedge clk);

      if (stays) begin
        // reads queued behind G1, looked up before its mark
        queued[0] = read_line(8'd2, {segment, 5'd1, 6'd0});
        queued[1] = read_line(8'd3, {segment, 5'd0, 6'd0});
        queued[2] = read_line(8'd4, {segment, 5'd2, 6'd0});
        expect_okay(group, $sformatf("%s: write of L beside an uncorrectable N", what));
        for (int index = 0; index < 3; index++) u_host.wait_txn(queued[index]);
        group_r = read_return(burst, group_ar + 1);
        if (group_r == 0 || queued[0].t_addr > group_r || queued[2].t_addr > group_r)
          fail($sformatf("%s: race not reached, the queued reads' AR at %0d and G1's read back at %0d",
                         what, queued[2].t_addr, group_r));
        else
          reached++;
        // The Interface specification lets a read pass a rewrite of its burst,
        // so a read that answers before G1's write is counted, not failed.
        poisoned = burst_write(burst, group_r);
        held     = 0;
        for (int index = 0; index < 3; index++)
          if (poisoned >= 0 && queued[index].t_first > u_dram.written[burst][poisoned].cycle)
            held++;
        $display("%s: %0d of 3 reads answered after G1's write of B", what, held);
        if (queued[0].resp[0] != RESP_SLVERR)
          fail($sformatf("%s: read of N queued behind G1 answered %0d, expected SLVERR", what,
                         queued[0].resp[0]));
        if (queued[1].resp[0] != RESP_OKAY || queued[1].data[0] != data[0])
          fail($sformatf("%s: read of line 0 queued behind G1 answered %0d%s", what,
                         queued[1].resp[0], queued[1].data[0] == data[0] ? "" : " with other data"));
        if (queued[2].resp[0] != RESP_OKAY || queued[2].data[0] != data[2])
          fail($sformatf("%s: read of line 2 queued behind G1 answered %0d%s", what,
                         queued[2].resp[0], queued[2].data[0] == data[2] ? "" : " with other data"));
        expect_marked(segment, 1, burst, what);
        for (int line = 0; line < 4; line++)
          if (line != 1) expect_line(segment, line, data[line], what);
        flush_block();
        expect_poison_mask(segment, 32'h2, what);
        u_dram.clear_faults();
        u_dram.add_fault(loc.subch, loc.rank, FAILED_DEVICE, 0, 1'b1, 0, 1'b1, '0);
        drain_error_log(records);
        continue;
      end

      // N moves to the tail or becomes zero while G1's read is out
      data[1] = to_zero ? '0 : make_line(7);
      rewrite = write_line(8'd2, {segment, 5'd1, 6'd0}, data[1]);
      expect_okay(rewrite, $sformatf("%s: write of N", what));
      expect_okay(group, $sformatf("%s: write of L beside an uncorrectable N", what));

      // Reach: N's write had completed before G1's read came back, and G1
      // then wrote B.
      group_r  = read_return(burst, group_ar + 1);
      poisoned = burst_write(burst, group_r);
      if (group_r == 0 || rewrite.t_done > group_r)
        fail($sformatf("%s: race not reached, N's B at %0d and G1's read back at %0d", what,
                       rewrite.t_done, group_r));
      else if (poisoned < 0)
        fail($sformatf("%s: G1 did not write B after its read", what));
      else
        reached++;

      for (int line = 0; line < 4; line++) expect_line(segment, line, data[line], what);
      flush_block();
      moved = image_burst({segment, 5'd1, 6'd0}, gran, code);
      if (!to_zero && (code != 7 || moved == burst))
        fail($sformatf("%s: N did not move to another burst", what));
      if (to_zero && code != 0) fail($sformatf("%s: zeroed N stored as code %0d", what, code));
      expect_poison_mask(segment, '0, what);
      expect_line(segment, 1, data[1], what);
      // every correction of the failed device is logged, so the log is read
      // before it can overflow
      if (failed) drain_error_log(records);
    end
    $display("review_mark_moved%s: race reached in %0d of %0d runs", failed ? "_failed" : "",
             reached, RUNS);
    if (failed) u_dram.clear_faults();
  endtask

  // ==========================================================================
  // Reads beside slowed writes
  // ==========================================================================

  // Segments 0 to 63 hold 32 code-2 lines each, four to a burst, and
  // segments 100 to 107 hold raw lines, all with cached descriptors. The
  // DRAM model then answers writes after 500 cycles while reads keep 40.
  // Full-line writes of code-2 lines hold the 96 write slots, each on a
  // read-modify-write of its burst, and single reads of the raw segments
  // are issued while 96 writes are open. Each read must return within the
  // idle hit budget.
  task automatic rd_perf_slow_writes();
    localparam int DRAM_LATENCY  = 40;
    localparam int WRITE_LATENCY = 500;
    localparam int WRITE_SEGS    = 64;
    localparam int READ_FIRST    = 100;
    localparam int READ_SEGS     = 8;
    localparam int WRITES        = 640;
    localparam int READS         = 32;
    bit [511:0]      raw[READ_SEGS][32];
    bit [39:0]       addr, read_addr;
    mcc_axi_txn      txn;
    longint unsigned worst = 0;
    longint unsigned latency;
    longint unsigned start;
    int unsigned     open;
    int unsigned     fewest = RD_WRITE_CAP;
    int              ended = 0;
    bit              writing;
    bit              reading;
    init_block(256, 1024);
    u_dram.rd_latency_min = DRAM_LATENCY;
    u_dram.rd_latency_max = DRAM_LATENCY;
    for (int segment = 0; segment < WRITE_SEGS; segment++) begin
      for (int line = 0; line < 32; line++)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(2)));
      while (u_host.outstanding() > 96) @(posedge clk);
    end
    for (int segment = 0; segment < READ_SEGS; segment++)
      for (int line = 0; line < 32; line++) begin
        raw[segment][line] = make_line(7);
        void'(write_line(8'(line), {29'(READ_FIRST + segment), 5'(line), 6'd0}, raw[segment][line]));
      end
    wait_all();
    for (int segment = 0; segment < WRITE_SEGS; segment++)
      void'(read_line(8'(segment), {29'(segment), 11'd0}));
    for (int segment = 0; segment < READ_SEGS; segment++)
      void'(read_line(8'(segment), {29'(READ_FIRST + segment), 11'd0}));
    wait_all();

    u_dram.slow_writes(WRITE_LATENCY);
    writing = 1'b1;
    reading = 1'b1;
    start   = cycle;
    fork
      begin
        // writes stop once every read has been measured
        for (int i = 0; i < WRITES && reading; i++) begin
          addr = {29'($urandom_range(WRITE_SEGS - 1)), 5'($urandom_range(31)), 6'd0};
          void'(write_line(8'($urandom_range(63)), addr, make_line(2)));
          while (reading && u_host.aw_queue.size() > 32) @(posedge clk);
        end
        writing = 1'b0;
      end
      begin
        // reads start once the write slots are full, or after the time the
        // slots take to fill at one write line per cycle
        while (u_host.writes_out < RD_WRITE_CAP && cycle - start < 2 * WRITE_LATENCY)
          @(posedge clk);
        for (int i = 0; i < READS; i++) begin
          read_addr = {29'(READ_FIRST + $urandom_range(READ_SEGS - 1)), 5'($urandom_range(31)), 6'd0};
          txn  = read_line(8'(64 + i), read_addr);
          open = u_host.writes_out;
          u_host.wait_txn(txn);
          if (txn.resp[0] != RESP_OKAY || txn.data[0] != raw[read_addr[39:11] - READ_FIRST][read_addr[10:6]])
            fail($sformatf("read of %010x beside slowed writes answered %0d%s", read_addr, txn.resp[0],
                           txn.data[0] == raw[read_addr[39:11] - READ_FIRST][read_addr[10:6]] ? ""
                           : " with other data"));
          latency = txn.t_first - txn.t_addr;
          if (latency > worst) worst = latency;
          if (open < fewest) fewest = open;
          if (!writing) ended++;
          repeat (20) @(posedge clk);
        end
        reading = 1'b0;
      end
    join
    wait_all();
    u_dram.slow_writes(20);
    $display("slow writes: %0d reads, %0d to %0d write lines open at their AR, write B after %0d cycles",
             READS, fewest, RD_WRITE_CAP, WRITE_LATENCY);
    if (fewest < RD_WRITE_CAP)
      fail($sformatf("only %0d write lines open at a read's AR, so %0d write slots did not wait",
                     fewest, RD_WRITE_CAP));
    if (ended != 0)
      fail($sformatf("%0d reads came after the last write was issued", ended));
    figure("read hit latency above DRAM beside slowed writes", real'(worst) - DRAM_LATENCY,
           "cycles", "<= 10", worst <= DRAM_LATENCY + 10);
  endtask

  // ==========================================================================
  // Write rate into compressed bursts
  // ==========================================================================

  // Read-modify-writes seen at the DRAM port: a read of a burst in the chunk
  // range, open until the B of the next write of that burst
  bit              rate_watch;
  longint unsigned rate_read_at[bit [30:0]];
  bit [30:0]       rate_aw_burst[256][$];
  longint unsigned rate_aw_read[256][$];
  longint unsigned rate_opens[$];
  longint unsigned rate_closes[$];
  bit [30:0]       rate_open_burst[$];
  longint unsigned rate_host_aw[$];
  bit [39:0]       rate_host_addr[$];

  // The monitor is forked by its test alone, so the other tests keep the
  // random streams of their own processes.
  task automatic rate_monitor();
    bit [30:0] burst;
    bit [27:0] chunk;
    while (rate_watch) begin
      @(posedge clk);
      if (!rst_n) continue;
      if (mem_arvalid && mem_arready) begin
        burst = mem_araddr[36:6];
        chunk = burst[30:3];
        if (chunk >= CHUNK_FIRST && chunk < CHUNK_FIRST + chunk_count
            && !rate_read_at.exists(burst))
          rate_read_at[burst] = cycle;
      end
      if (mem_awvalid && mem_awready) begin
        burst = mem_awaddr[36:6];
        rate_aw_burst[mem_awid].push_back(burst);
        if (rate_read_at.exists(burst)) begin
          rate_aw_read[mem_awid].push_back(rate_read_at[burst]);
          rate_read_at.delete(burst);
        end else begin
          rate_aw_read[mem_awid].push_back(0);
        end
      end
      if (mem_bvalid && mem_bready && rate_aw_burst[mem_bid].size() != 0) begin
        if (rate_aw_read[mem_bid][0] != 0) begin
          rate_opens.push_back(rate_aw_read[mem_bid][0]);
          rate_closes.push_back(cycle);
          rate_open_burst.push_back(rate_aw_burst[mem_bid][0]);
        end
        void'(rate_aw_burst[mem_bid].pop_front());
        void'(rate_aw_read[mem_bid].pop_front());
      end
      if (host_awvalid && host_awready) begin
        rate_host_aw.push_back(cycle);
        rate_host_addr.push_back(host_awaddr);
      end
    end
  endtask

  // Segments 0 to 127 hold 32 code-2 lines each, four to a burst. Random
  // full-line code-2 writes then keep their places, so each is a
  // read-modify-write of its burst. No two open writes share a burst, so no
  // write slot waits on another's burst. Slots held by other work at a cycle
  // are the write lines whose AW came within RD_FRONT_CYCLES before it and
  // whose burst read has not been issued yet. The peak of read-modify-writes
  // in flight must reach the write cap less those slots at some cycle.
  task automatic rd_perf_write_rate();
    localparam int DRAM_LATENCY = 80;
    localparam int SEGMENTS     = 128;
    localparam int WRITES       = 1200;
    bit [30:0]       line_burst[SEGMENTS*32];
    bit              burst_open[bit [30:0]];
    mcc_axi_txn      open[$];
    mcc_axi_txn      txn;
    bit [30:0]       open_burst[$];
    bit [39:0]       addr;
    int              line, gran, code;
    longint unsigned first_aw, last_b, span;
    int              level_step[longint unsigned];
    int              other_step[longint unsigned];
    longint unsigned opens_of[bit [30:0]][$];
    longint unsigned times[$];
    int              level, peak, best, best_other, best_rmw, other;
    real             rate;
    init_block(256, 1024);
    u_dram.rd_latency_min = DRAM_LATENCY;
    u_dram.rd_latency_max = DRAM_LATENCY;
    u_dram.wr_latency_min = DRAM_LATENCY;
    u_dram.wr_latency_max = DRAM_LATENCY;

    // fill, then the places of every line from the stored descriptors
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      for (int index = 0; index < 32; index++)
        void'(write_line(8'(index), {29'(segment), 5'(index), 6'd0}, make_line(2)));
      while (u_host.outstanding() > 96) @(posedge clk);
    end
    wait_all();
    flush_block();
    for (int index = 0; index < SEGMENTS * 32; index++) begin
      line_burst[index] = image_burst({29'(index / 32), 5'(index % 32), 6'd0}, gran, code);
      if (code != 2) fail($sformatf("fill line %0d stored as code %0d", index, code));
    end

    // write-only phase
    rate_watch = 1'b1;
    first_aw   = cycle;
    fork
      rate_monitor();
    join_none
    for (int i = 0; i < WRITES; i++) begin
      do line = $urandom_range(SEGMENTS * 32 - 1);
      while (burst_open.exists(line_burst[line]));
      burst_open[line_burst[line]] = 1'b1;
      open.push_back(write_line(8'($urandom_range(255)), {29'(line / 32), 5'(line % 32), 6'd0},
                                make_line(2)));
      open_burst.push_back(line_burst[line]);
      // keep a backlog beyond the write cap
      while (u_host.outstanding() >= RD_WRITE_CAP + 32) begin
        @(posedge clk);
        for (int index = open.size() - 1; index >= 0; index--)
          if (open[index].done) begin
            if (open[index].resp[0] != RESP_OKAY)
              fail($sformatf("write of %010x answered %0d", open[index].addr, open[index].resp[0]));
            burst_open.delete(open_burst[index]);
            open.delete(index);
            open_burst.delete(index);
          end
      end
    end
    wait_all();
    foreach (open[index])
      if (open[index].resp[0] != RESP_OKAY)
        fail($sformatf("write of %010x answered %0d", open[index].addr, open[index].resp[0]));
    rate_watch = 1'b0;
    last_b     = cycle;

    // Read-modify-writes in flight at every cycle, and slots in the front: a
    // write line from its AW until its burst read or RD_FRONT_CYCLES later,
    // whichever comes first, so that no slot is counted twice
    foreach (rate_opens[index]) begin
      if (!level_step.exists(rate_opens[index])) level_step[rate_opens[index]] = 0;
      if (!level_step.exists(rate_closes[index] + 1)) level_step[rate_closes[index] + 1] = 0;
      level_step[rate_opens[index]]++;
      level_step[rate_closes[index] + 1]--;
      opens_of[rate_open_burst[index]].push_back(rate_opens[index]);
    end
    foreach (rate_host_aw[index]) begin
      longint unsigned front_end = rate_host_aw[index] + RD_FRONT_CYCLES;
      bit [30:0]       burst = line_burst[rate_host_addr[index][17:6]];
      if (opens_of.exists(burst))
        for (int open_index = 0; open_index < opens_of[burst].size(); open_index++)
          if (opens_of[burst][open_index] >= rate_host_aw[index]) begin
            if (opens_of[burst][open_index] < front_end) front_end = opens_of[burst][open_index];
            break;
          end
      if (!other_step.exists(rate_host_aw[index])) other_step[rate_host_aw[index]] = 0;
      if (!other_step.exists(front_end)) other_step[front_end] = 0;
      other_step[rate_host_aw[index]]++;
      other_step[front_end]--;
    end
    level      = 0;
    other      = 0;
    peak       = 0;
    best       = -1;
    best_other = 0;
    best_rmw   = 0;
    foreach (level_step[when]) times.push_back(when);
    foreach (other_step[when]) times.push_back(when);
    times.sort();
    foreach (times[index]) begin
      if (index > 0 && times[index] == times[index - 1]) continue;
      if (level_step.exists(times[index])) level += level_step[times[index]];
      if (other_step.exists(times[index])) other += other_step[times[index]];
      if (level > peak) peak = level;
      if (level + other > best) begin
        best       = level + other;
        best_other = other;
        best_rmw   = level;
      end
    end
    span = last_b - first_aw;
    rate = span == 0 ? 0.0 : real'(WRITES) / real'(span);
    $display("FIGURE full-line write rate into compressed bursts = %0.3f lines/cycle (reported)",
             rate);
    $display("write rate: %0d read-modify-writes seen, peak %0d in flight, best cycle %0d in flight with %0d slots in the front",
             rate_opens.size(), peak, best_rmw, best_other);
    if (rate_opens.size() < WRITES / 2)
      fail($sformatf("only %0d read-modify-writes seen for %0d writes", rate_opens.size(), WRITES));
    figure("read-modify-writes in flight at the fullest cycle", real'(best_rmw), "writes",
           $sformatf(">= %0d, the cap %0d less %0d slots in the front", RD_WRITE_CAP - best_other,
                     RD_WRITE_CAP, best_other), best >= RD_WRITE_CAP);
  endtask
