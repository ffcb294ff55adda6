// ============================================================================
// mcc_tests_meet.svh : requests that meet write-backs, flushes and registers
// ============================================================================

  task automatic run_meet_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "meet_desc_writeback": t_meet_desc_writeback();
      "meet_flush_dirty":    t_meet_flush_dirty();
      "meet_enable_toggle":  t_meet_enable_toggle();
      "meet_capacity":       t_meet_capacity();
      "meet_dealloc_traffic": t_meet_dealloc_traffic();
      "meet_dealloc_range":   t_meet_dealloc_range();
      default:               found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Port monitors
  // ==========================================================================

  // Downstream writes with the cycles of their AW and B, and every AR;
  // host AR and AW handshakes
  bit              meet_watch;
  longint unsigned meet_aw_cycle[$];
  bit [30:0]       meet_aw_burst[$];
  longint unsigned meet_b_cycle[$];
  int              meet_aw_open[256][$];
  longint unsigned meet_ar_cycle[$];
  bit [30:0]       meet_ar_burst[$];
  longint unsigned meet_host_cycle[$];

  always @(posedge clk) begin
    if (rst_n && meet_watch) begin
      if (mem_awvalid && mem_awready) begin
        meet_aw_cycle.push_back(cycle);
        meet_aw_burst.push_back(mem_awaddr[36:6]);
        meet_b_cycle.push_back(0);
        meet_aw_open[mem_awid].push_back(meet_aw_cycle.size() - 1);
      end
      if (mem_bvalid && mem_bready && meet_aw_open[mem_bid].size() != 0)
        meet_b_cycle[meet_aw_open[mem_bid].pop_front()] = cycle;
      if (mem_arvalid && mem_arready) begin
        meet_ar_cycle.push_back(cycle);
        meet_ar_burst.push_back(mem_araddr[36:6]);
      end
      if ((host_arvalid && host_arready) || (host_awvalid && host_awready))
        meet_host_cycle.push_back(cycle);
    end
  end

  function automatic void meet_watch_start();
    meet_aw_cycle.delete();
    meet_aw_burst.delete();
    meet_b_cycle.delete();
    meet_ar_cycle.delete();
    meet_ar_burst.delete();
    meet_host_cycle.delete();
    foreach (meet_aw_open[id]) meet_aw_open[id].delete();
    meet_watch = 1'b1;
  endfunction

  // First downstream write of a burst at or after a cycle, -1 when none
  function automatic int meet_first_aw(bit [30:0] burst, longint unsigned from);
    foreach (meet_aw_burst[i])
      if (meet_aw_cycle[i] >= from && meet_aw_burst[i] == burst) return i;
    return -1;
  endfunction

  // Host AR or AW handshakes strictly between two cycles
  function automatic int meet_host_between(longint unsigned after, longint unsigned t_before);
    int count = 0;
    foreach (meet_host_cycle[i])
      if (meet_host_cycle[i] > after && meet_host_cycle[i] < t_before) count++;
    return count;
  endfunction

  // Content of a burst as last written at or before a cycle
  function automatic bit [511:0] meet_written_at(bit [30:0] burst, longint unsigned at,
                                                 output bit found);
    bit [511:0] data = '0;
    found = 1'b0;
    if (u_dram.written.exists(burst))
      for (int i = 0; i < u_dram.written[burst].size(); i++)
        if (u_dram.written[burst][i].cycle <= at) begin
          data  = u_dram.written[burst][i].data;
          found = 1'b1;
        end
    return data;
  endfunction

  // ==========================================================================
  // Request whose descriptor is being written back
  // ==========================================================================

  // Interface 3.3: a request hits while its descriptor is still cached, and
  // after an eviction its fill waits for the write-back's B. In each run a
  // raw line of segment A dirties A's descriptor, and a read of it must hit
  // without a descriptor read. With DRAM writes answered after 600 cycles,
  // set-mates are written raw in a shuffled order, so that the prefetcher
  // sees no stride, until their dirty descriptors push A out. Once the write-back's AW is seen, a read of
  // line 0 and a full-line write of line 2 of A follow after a gap that grows
  // from run to run. Every later descriptor read of A must follow the
  // write-back's B. A run reaches the case when the read's AR handshake falls
  // before that B.
  task automatic t_meet_desc_writeback();
    localparam int RUNS       = 4;
    localparam int WB_LATENCY = 600;
    localparam int MATES      = 16;
    bit [28:0]       seg_a;
    bit [30:0]       desc_a;
    bit [511:0]      line_a, line_two, data;
    bit [1:0]        resp;
    bit [31:0]       hits_before, hits_after;
    int              mate_order[MATES];
    int              wb, fill, reached, reads_before;
    longint unsigned start, wb_b;
    mcc_axi_txn      mates[$];
    mcc_axi_txn      read_a, write_a;
    init_block(SETS * (MATES + 1), 2048);
    u_dram.track_returns = 1'b1;
    meet_watch_start();
    foreach (mate_order[i]) mate_order[i] = i + 1;

    for (int run = 0; run < RUNS; run++) begin
      seg_a  = 29'(3 + 17 * run);
      desc_a = DESC_BASE[36:6] + 31'(seg_a);
      line_a = make_line(7);
      write_wait({seg_a, 5'd0, 6'd0}, line_a, '1, resp);
      if (resp != RESP_OKAY) fail($sformatf("run %0d: write of A answered %0d", run, resp));

      // hit while cached: no descriptor read of A
      reads_before = u_dram.reads_of(desc_a);
      read_reg(REG_STAT_DESC_HITS, hits_before);
      read_wait({seg_a, 5'd0, 6'd0}, data, resp);
      read_reg(REG_STAT_DESC_HITS, hits_after);
      if (resp != RESP_OKAY || data != line_a)
        fail($sformatf("run %0d: cached read of A answered %0d, %0s the written data", run, resp,
                       data == line_a ? "with" : "without"));
      if (u_dram.reads_of(desc_a) != reads_before)
        fail($sformatf("run %0d: read of A with its descriptor cached read the descriptor", run));
      if (hits_after != hits_before + 1)
        fail($sformatf("run %0d: STAT_DESC_HITS rose by %0d for one cached read", run,
                       hits_after - hits_before));

      // eviction with a slow write-back: mates are added until A leaves
      start = cycle;
      u_dram.slow_writes(WB_LATENCY);
      mate_order.shuffle();
      mates.delete();
      wb = -1;
      foreach (mate_order[i]) begin
        mates.push_back(write_line(8'(8 + i), {seg_a + 29'(SETS * mate_order[i]), 5'd1, 6'd0},
                                   make_line(7)));
        repeat (i < 7 ? 2 : 40) @(posedge clk);
        wb = meet_first_aw(desc_a, start);
        if (wb >= 0) break;
      end
      while (wb < 0 && cycle - start < 3_000) begin
        @(posedge clk);
        wb = meet_first_aw(desc_a, start);
      end
      if (wb < 0) begin
        fail($sformatf("run %0d: A's dirty descriptor was not written back after %0d set-mates",
                       run, MATES));
        u_dram.slow_writes(20);
        wait_all();
        continue;
      end
      repeat (run * 130) @(posedge clk);
      line_two = make_line(7);
      read_a   = read_line(8'd1, {seg_a, 5'd0, 6'd0});
      write_a  = write_line(8'd2, {seg_a, 5'd2, 6'd0}, line_two);
      foreach (mates[i]) expect_okay(mates[i], $sformatf("run %0d: write of mate %0d", run, i));
      u_host.wait_txn(read_a);
      u_host.wait_txn(write_a);
      wb_b = meet_b_cycle[wb];
      u_dram.slow_writes(20);

      if (read_a.resp[0] != RESP_OKAY || read_a.data[0] != line_a)
        fail($sformatf("run %0d: read of A during its write-back answered %0d, %0s the data",
                       run, read_a.resp[0], read_a.data[0] == line_a ? "with" : "without"));
      if (write_a.resp[0] != RESP_OKAY)
        fail($sformatf("run %0d: write of A during its write-back answered %0d", run,
                       write_a.resp[0]));
      if (wb_b == 0) fail($sformatf("run %0d: no B seen for A's write-back", run));
      fill = -1;
      foreach (meet_ar_burst[i])
        if (fill < 0 && meet_ar_burst[i] == desc_a && meet_ar_cycle[i] > meet_aw_cycle[wb])
          fill = i;
      if (fill < 0)
        fail($sformatf("run %0d: A's descriptor was not filled again after its eviction", run));
      else if (wb_b == 0 || meet_ar_cycle[fill] <= wb_b)
        fail($sformatf("run %0d: A's descriptor fill at %0d before the write-back's B at %0d",
                       run, meet_ar_cycle[fill], wb_b));
      if (read_a.t_addr < wb_b) reached++;
      $display("desc_writeback run %0d: write-back AW %0d B %0d, read of A accepted %0d, fill %0d, answered %0d",
               run, meet_aw_cycle[wb], wb_b, read_a.t_addr,
               fill < 0 ? 0 : meet_ar_cycle[fill], read_a.t_done);

      read_wait({seg_a, 5'd2, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != line_two)
        fail($sformatf("run %0d: line 2 of A reads back %0d, %0s the written data", run, resp,
                       data == line_two ? "with" : "without"));
      repeat (100) @(posedge clk);
    end
    $display("desc_writeback: the read of A met its write-back in %0d of %0d runs", reached, RUNS);
    if (reached < RUNS / 2)
      fail($sformatf("the read of A met its descriptor's write-back in only %0d of %0d runs",
                     reached, RUNS));
  endtask

  // ==========================================================================
  // Request during a flush
  // ==========================================================================

  // Interface 3.3 and 6.2. Raw lines of segments 0 to 63 leave 64 dirty
  // descriptors, and DRAM writes are answered after 300 cycles. A flush is
  // started while reads of those lines and write bursts of four lines to
  // their other lines are offered, and STATUS is read back to back. No host
  // AR or AW may be accepted between two readings that both show FLUSH_BUSY.
  // At the reading that shows it clear, every line written before the flush
  // must be in DRAM with its descriptor. The case is reached when requests
  // wait while FLUSH_BUSY reads set.
  task automatic t_meet_flush_dirty();
    localparam int SEGMENTS = 64;
    localparam int ROUNDS   = 2;
    bit [511:0]      stored[bit [39:0]];
    bit [511:0]      beats[$];
    bit [63:0]       strobes[$];
    bit [511:0]      data;
    bit [39:0]       addr;
    bit [31:0]       status;
    bit              busy, last_busy, found;
    longint unsigned t_before, after, last_after, flush_write, done_at;
    int              busy_reads, waiting_reads, crossed, wrong;
    int              gran, code;
    bit [30:0]       burst;
    mcc_pkg::desc_t  desc;
    bit              traffic;
    init_block(SEGMENTS * 2, 2048);
    u_dram.track_returns = 1'b1;
    meet_watch_start();

    for (int round = 0; round < ROUNDS; round++) begin
      // lines 0 to 7 of every segment written raw: 64 dirty descriptors
      for (int segment = 0; segment < SEGMENTS; segment++)
        for (int line = 0; line < 8; line++) begin
          addr         = {29'(segment), 5'(line), 6'd0};
          stored[addr] = make_line(7);
          void'(write_line(8'(line), addr, stored[addr]));
          while (u_host.outstanding() > 64) @(posedge clk);
        end
      wait_all();
      u_dram.slow_writes(300);

      // reads of the written lines and writes of lines 8 to 31 while the flush runs
      traffic = 1'b1;
      fork
        for (int i = 0; i < 200 && traffic; i++) begin
          addr = {29'($urandom_range(SEGMENTS - 1)), 5'($urandom_range(7)), 6'd0};
          void'(read_line(8'(i), addr));
          beats.delete();
          strobes.delete();
          for (int beat = 0; beat < 4; beat++) begin
            beats.push_back(make_line(7));
            strobes.push_back((beat == 2) ? 64'h0000_0000_ffff_ffff : '1);
          end
          void'(u_host.write(8'(i), {29'($urandom_range(SEGMENTS - 1)),
                                     5'(8 + 4 * $urandom_range(5)), 6'd0},
                             8'd3, 3'd6, BURST_INCR, beats, strobes));
          repeat ($urandom_range(2, 6)) @(posedge clk);
        end
      join_none
      repeat (50 + 40 * round) @(posedge clk);

      u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_FLUSH_DONE_LSB);
      note($sformatf("FLUSH %0d", cycle));
      flush_write = cycle;
      u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_FLUSH_LSB));
      last_busy = 1'b0;
      last_after = 0;
      done_at = 0;
      while (done_at == 0 && cycle - flush_write < 200_000) begin
        t_before = cycle;
        read_reg(REG_STATUS, status);
        after = cycle;
        busy  = status[STATUS_FLUSH_BUSY_LSB];
        if (busy) begin
          busy_reads++;
          if (u_host.outstanding() != 0) waiting_reads++;
        end
        if (busy && last_busy) begin
          crossed = meet_host_between(last_after, t_before);
          if (crossed != 0)
            fail($sformatf("round %0d: %0d host AR or AW accepted between cycles %0d and %0d, both within FLUSH_BUSY",
                           round, crossed, last_after, t_before));
        end
        if (!busy && last_busy) done_at = after;
        if (!busy && !last_busy && cycle - flush_write > 2_000) done_at = after;
        last_busy  = busy;
        last_after = after;
      end
      traffic = 1'b0;
      note($sformatf("FLUSHDONE %0d", cycle));
      u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_FLUSH_DONE_LSB);
      if (done_at == 0) fail($sformatf("round %0d: FLUSH_BUSY still set after 200,000 cycles", round));

      // lines written before the flush are in DRAM with their descriptors
      wrong = 0;
      foreach (stored[key]) begin
        desc = mcc_pkg::desc_t'(meet_written_at(DESC_BASE[36:6] + 31'(key[39:11]), done_at, found));
        code = desc.code[key[10:6]];
        gran = desc.offset[key[10:6]];
        burst = {desc.chunk[gran[7:6]], 3'(gran[5:3])};
        data = meet_written_at(burst, done_at, found);
        if (!found || code != 7 || gran[2:0] != 0 || data != stored[key]) begin
          if (wrong < 4)
            fail($sformatf("round %0d: line %010x not in DRAM with its descriptor when the flush ended (code %0d, burst %08x)",
                           round, key, code, burst));
          wrong++;
        end
      end
      wait fork;
      wait_all();
      u_dram.slow_writes(20);
      $display("flush_dirty round %0d: flush from %0d to %0d, %0d busy readings, %0d with requests open, %0d lines wrong",
               round, flush_write, done_at, busy_reads, waiting_reads, wrong);
    end
    if (waiting_reads == 0)
      fail("no STATUS reading showed FLUSH_BUSY with host requests open, so no request met a flush");
  endtask

  // ==========================================================================
  // Request while ENABLE is cleared and set
  // ==========================================================================

  // Interface 3.3 and 5.3. A read burst of 256 raw lines and a write burst
  // of 256 lines over written segments run together. ENABLE is cleared after
  // 48 read beats and set again 200 cycles later. Each line takes ENABLE as
  // it is formed, so the read's lines must be OKAY with their data, then
  // SLVERR, then OKAY again, and the write's lines must read back written,
  // then as t_before, then written, with each kind seen.
  task automatic t_meet_enable_toggle();
    localparam int LINES = 256;
    bit [511:0] old_data[LINES];
    bit [511:0] new_data[LINES];
    bit [511:0] beats[$];
    bit [63:0]  strobes[$];
    bit [511:0] data;
    bit [1:0]   resp;
    bit [39:0]  addr;
    mcc_axi_txn read_txn, write_txn;
    int         phase, read_phases, write_phases, faults;
    int         counts[3];
    init_block(64, 512);
    rel_fill_raw(0, 16);
    for (int line = 0; line < LINES; line++) begin
      old_data[line] = rel_data[{29'(8 + line / 32), 5'(line % 32), 6'd0}];
      new_data[line] = make_line(7);
      beats.push_back(new_data[line]);
      strobes.push_back('1);
    end
    read_txn  = u_host.read(8'h20, 40'd0, 8'(LINES - 1), 3'd6, BURST_INCR);
    write_txn = u_host.write(8'h21, {29'd8, 11'd0}, 8'(LINES - 1), 3'd6, BURST_INCR, beats,
                             strobes);
    while (read_txn.data.size() < 48 && !read_txn.done) @(posedge clk);
    set_ctrl(0);
    repeat (200) @(posedge clk);
    set_ctrl(1 << CTRL_ENABLE_LSB);
    u_host.wait_txn(read_txn);
    u_host.wait_txn(write_txn);

    // read: OKAY, SLVERR, OKAY
    phase  = 0;
    faults = 0;
    counts = '{0, 0, 0};
    for (int line = 0; line < LINES; line++) begin
      addr = {29'(line / 32), 5'(line % 32), 6'd0};
      if (read_txn.resp[line] == RESP_SLVERR) begin
        if (phase == 0) phase = 1;
        else if (phase == 2) faults++;
      end else if (read_txn.resp[line] == RESP_OKAY) begin
        if (phase == 1) phase = 2;
        if (read_txn.data[line] != rel_data[addr])
          fail($sformatf("read line %0d OKAY with other data", line));
      end else begin
        fail($sformatf("read line %0d answered %0d", line, read_txn.resp[line]));
      end
      counts[phase]++;
    end
    read_phases = (counts[0] != 0) + (counts[1] != 0) + (counts[2] != 0);
    $display("enable_toggle read: %0d OKAY, %0d SLVERR, %0d OKAY, %0d out of order",
             counts[0], counts[1], counts[2], faults);
    if (faults != 0) fail($sformatf("%0d read lines SLVERR after ENABLE was set again", faults));
    if (read_phases != 3) fail("the read burst does not show OKAY, SLVERR and OKAY lines");

    // write: written, unchanged, written
    if (write_txn.resp[0] != RESP_SLVERR)
      fail($sformatf("write burst with lines formed while ENABLE was clear answered %0d",
                     write_txn.resp[0]));
    phase  = 0;
    faults = 0;
    counts = '{0, 0, 0};
    for (int line = 0; line < LINES; line++) begin
      read_wait({29'(8 + line / 32), 5'(line % 32), 6'd0}, data, resp);
      if (resp != RESP_OKAY) fail($sformatf("write line %0d reads back %0d", line, resp));
      if (data == old_data[line]) begin
        if (phase == 0) phase = 1;
        else if (phase == 2) faults++;
      end else if (data == new_data[line]) begin
        if (phase == 1) phase = 2;
      end else begin
        fail($sformatf("write line %0d reads back neither its old nor its new data", line));
      end
      counts[phase]++;
    end
    write_phases = (counts[0] != 0) + (counts[1] != 0) + (counts[2] != 0);
    $display("enable_toggle write: %0d written, %0d unchanged, %0d written, %0d out of order",
             counts[0], counts[1], counts[2], faults);
    if (faults != 0) fail($sformatf("%0d write lines unchanged after ENABLE was set again", faults));
    if (write_phases != 3) fail("the write burst does not show written, unchanged and written lines");
  endtask

  // ==========================================================================
  // Request while CAPACITY changes
  // ==========================================================================

  // Interface 3.3 and 5.3. CAPACITY is 64 at init and segments 32 to 39 hold
  // raw lines. A read burst of 256 lines over segments 32 to 39 runs while
  // CAPACITY is lowered to 32 after 48 beats and restored to 64 20 cycles
  // later, because lines that get DECERR are formed about one a cycle. Each
  // line takes CAPACITY as it is formed, so the lines must be OKAY with their
  // data, then DECERR, then OKAY, with each kind seen, and no downstream
  // command may reach the descriptor of a segment at or above 32 while
  // CAPACITY is 32.
  task automatic t_meet_capacity();
    localparam int LINES = 256;
    bit [39:0]       addr;
    bit [30:0]       low_desc, high_desc;
    longint unsigned low_from, low_to;
    mcc_axi_txn      read_txn;
    int              phase, phases, faults, touched;
    int              counts[3];
    init_block(64, 512);
    rel_fill_raw(32, 8);
    flush_block();
    meet_watch_start();
    low_desc  = DESC_BASE[36:6] + 31'd32;
    high_desc = DESC_BASE[36:6] + 31'd63;
    read_txn  = u_host.read(8'h30, {29'd32, 11'd0}, 8'(LINES - 1), 3'd6, BURST_INCR);
    while (read_txn.data.size() < 48 && !read_txn.done) @(posedge clk);
    u_lite.wr(REG_CAPACITY, 32);
    low_from = cycle;
    repeat (20) @(posedge clk);
    low_to = cycle;
    u_lite.wr(REG_CAPACITY, 64);
    u_host.wait_txn(read_txn);

    phase  = 0;
    faults = 0;
    counts = '{0, 0, 0};
    for (int line = 0; line < LINES; line++) begin
      addr = {29'(32 + line / 32), 5'(line % 32), 6'd0};
      if (read_txn.resp[line] == RESP_DECERR) begin
        if (phase == 0) phase = 1;
        else if (phase == 2) faults++;
      end else if (read_txn.resp[line] == RESP_OKAY) begin
        if (phase == 1) phase = 2;
        if (read_txn.data[line] != rel_data[addr])
          fail($sformatf("read line %0d OKAY with other data", line));
      end else begin
        fail($sformatf("read line %0d answered %0d", line, read_txn.resp[line]));
      end
      counts[phase]++;
    end
    touched = 0;
    foreach (meet_ar_burst[i])
      if (meet_ar_cycle[i] > low_from + 4 && meet_ar_cycle[i] < low_to
          && meet_ar_burst[i] >= low_desc && meet_ar_burst[i] <= high_desc)
        touched++;
    foreach (meet_aw_burst[i])
      if (meet_aw_cycle[i] > low_from + 4 && meet_aw_cycle[i] < low_to
          && meet_aw_burst[i] >= low_desc && meet_aw_burst[i] <= high_desc)
        touched++;
    phases = (counts[0] != 0) + (counts[1] != 0) + (counts[2] != 0);
    $display("capacity: %0d OKAY, %0d DECERR, %0d OKAY, %0d out of order, %0d descriptor commands above CAPACITY",
             counts[0], counts[1], counts[2], faults, touched);
    if (faults != 0) fail($sformatf("%0d read lines DECERR after CAPACITY was restored", faults));
    if (phases != 3) fail("the read burst does not show OKAY, DECERR and OKAY lines");
    if (touched != 0)
      fail($sformatf("%0d downstream commands to descriptors at or above CAPACITY while it was 32",
                     touched));
  endtask

  // ==========================================================================
  // Request during a deallocate
  // ==========================================================================

  // Interface 3.3 and 6.3. Segments 0 to 63 hold raw lines 0 to 7 in one
  // chunk each, and DRAM writes are answered after 300 cycles. In two rounds
  // a deallocate of 16 segments (16 to 31, then 32 to 47) starts while reads
  // of every segment and write bursts of four raw lines over lines 0 to 7 of
  // segments outside the ranges are offered. Those writes keep their size,
  // so they take no chunk. STATUS is read back to back, and no host AR or AW
  // may be accepted between two readings that both show DEALLOC_BUSY. When it
  // clears, FREE_CHUNKS must be 16 higher, and every line of the range reads
  // zero. The case is reached when requests wait while DEALLOC_BUSY reads set.
  task automatic t_meet_dealloc_traffic();
    localparam int SEGMENTS = 64;
    localparam int COUNT    = 16;
    bit [511:0]      beats[$];
    bit [63:0]       strobes[$];
    bit [511:0]      data;
    bit [1:0]        resp;
    bit [39:0]       addr;
    bit [31:0]       status, free_before, free_after;
    bit              busy, last_busy, traffic;
    longint unsigned t_before, after, last_after, dealloc_write, done_at;
    int              busy_reads, waiting_reads, crossed, wrong, first, segment;
    init_block(SEGMENTS * 2, 2048);
    meet_watch_start();
    for (segment = 0; segment < SEGMENTS; segment++)
      for (int line = 0; line < 8; line++) begin
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(7)));
        while (u_host.outstanding() > 64) @(posedge clk);
      end
    wait_all();

    for (int round = 0; round < 2; round++) begin
      first = 16 + COUNT * round;
      u_dram.slow_writes(300);
      traffic = 1'b1;
      fork
        for (int i = 0; i < 200 && traffic; i++) begin
          void'(read_line(8'(i), {29'($urandom_range(SEGMENTS - 1)), 5'($urandom_range(7)),
                                  6'd0}));
          segment = $urandom_range(31);
          segment = (segment < 16) ? segment : segment + 32;
          beats.delete();
          strobes.delete();
          for (int beat = 0; beat < 4; beat++) begin
            beats.push_back(make_line(7));
            strobes.push_back((beat == 1) ? 64'hffff_0000_0000_ffff : '1);
          end
          void'(u_host.write(8'(i), {29'(segment), 5'(4 * $urandom_range(1)), 6'd0}, 8'd3, 3'd6,
                             BURST_INCR, beats, strobes));
          repeat ($urandom_range(2, 6)) @(posedge clk);
        end
      join_none
      repeat (60 + 50 * round) @(posedge clk);

      u_lite.wr(REG_DEALLOC_FIRST, first);
      u_lite.wr(REG_DEALLOC_COUNT, COUNT);
      note($sformatf("DEALLOCRANGE %0d %0d %0d", cycle, first, COUNT));
      read_reg(REG_FREE_CHUNKS, free_before);
      u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB);
      note($sformatf("DEALLOC %0d", cycle));
      dealloc_write = cycle;
      u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_DEALLOC_LSB));
      last_busy  = 1'b0;
      last_after = 0;
      done_at    = 0;
      while (done_at == 0 && cycle - dealloc_write < 200_000) begin
        t_before = cycle;
        read_reg(REG_STATUS, status);
        after = cycle;
        busy  = status[STATUS_DEALLOC_BUSY_LSB];
        if (busy) begin
          busy_reads++;
          if (u_host.outstanding() != 0) waiting_reads++;
        end
        if (busy && last_busy) begin
          crossed = meet_host_between(last_after, t_before);
          if (crossed != 0)
            fail($sformatf("round %0d: %0d host AR or AW accepted between cycles %0d and %0d, both within DEALLOC_BUSY",
                           round, crossed, last_after, t_before));
        end
        if (!busy && last_busy) done_at = after;
        if (!busy && !last_busy && cycle - dealloc_write > 2_000) done_at = after;
        last_busy  = busy;
        last_after = after;
      end
      read_reg(REG_FREE_CHUNKS, free_after);
      traffic = 1'b0;
      note($sformatf("DEALLOCDONE %0d", cycle));
      u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB);
      if (done_at == 0) fail($sformatf("round %0d: DEALLOC_BUSY still set after 200,000 cycles", round));
      if (free_after != free_before + COUNT)
        fail($sformatf("round %0d: FREE_CHUNKS %0d after the deallocate, %0d before it", round,
                       free_after, free_before));
      wait fork;
      wait_all();
      u_dram.slow_writes(20);

      wrong = 0;
      for (segment = first; segment < first + COUNT; segment++)
        for (int line = 0; line < 8; line++) begin
          read_wait({29'(segment), 5'(line), 6'd0}, data, resp);
          if (resp != RESP_OKAY || data != '0) begin
            if (wrong < 4)
              fail($sformatf("round %0d: line %0d of deallocated segment %0d answered %0d, %0s",
                             round, line, segment, resp, data == '0 ? "zero" : "not zero"));
            wrong++;
          end
        end
      $display("dealloc_traffic round %0d: deallocate from %0d to %0d, %0d busy readings, %0d with requests open, FREE_CHUNKS %0d to %0d, %0d lines wrong",
               round, dealloc_write, done_at, busy_reads, waiting_reads, free_before, free_after,
               wrong);
    end
    if (waiting_reads == 0)
      fail("no STATUS reading showed DEALLOC_BUSY with host requests open, so no request met a deallocate");
  endtask

  // ==========================================================================
  // Requests to the range of a deallocate
  // ==========================================================================

  // Interface 6.3. Segments 0 to 31 hold raw lines 0 to 7 in one chunk each,
  // and DRAM writes and reads are answered after 300 cycles. Just before a
  // deallocate of segments 8 to 23, full-line raw writes of lines 0 to 3 and
  // reads of lines 4 to 7 of every segment of the range are accepted. Each
  // written line must then read back written or zero, each read must return
  // its line's earlier data or zero, and FREE_CHUNKS must rise by 16 less one
  // for every segment of the range that holds a written line afterwards. The
  // case is reached when some of these requests are still open at the first
  // STATUS reading that shows DEALLOC_BUSY.
  task automatic t_meet_dealloc_range();
    localparam int SEGMENTS = 32;
    localparam int FIRST    = 8;
    localparam int COUNT    = 16;
    bit [511:0]      old_data[bit [39:0]];
    bit [511:0]      new_data[bit [39:0]];
    mcc_axi_txn      writes[$];
    mcc_axi_txn      reads[$];
    bit [511:0]      data;
    bit [1:0]        resp;
    bit [39:0]       addr;
    bit [31:0]       status, free_before, free_after;
    bit              busy, seen_busy, holds;
    int              open_at_busy, written, zeroed, kept, emptied, held, wrong;
    longint unsigned dealloc_write;
    init_block(SEGMENTS * 2, 1024);
    for (int segment = 0; segment < SEGMENTS; segment++)
      for (int line = 0; line < 8; line++) begin
        addr           = {29'(segment), 5'(line), 6'd0};
        old_data[addr] = make_line(7);
        void'(write_line(8'(line), addr, old_data[addr]));
      end
    wait_all();
    read_reg(REG_FREE_CHUNKS, free_before);
    fixed_dram_latency(300);

    for (int segment = FIRST; segment < FIRST + COUNT; segment++)
      for (int line = 0; line < 4; line++) begin
        addr           = {29'(segment), 5'(line), 6'd0};
        new_data[addr] = make_line(7);
        writes.push_back(write_line(8'(line), addr, new_data[addr]));
        reads.push_back(read_line(8'(4 + line), {29'(segment), 5'(4 + line), 6'd0}));
      end
    while (!writes[writes.size() - 1].addr_done || !reads[reads.size() - 1].addr_done)
      @(posedge clk);
    u_lite.wr(REG_DEALLOC_FIRST, FIRST);
    u_lite.wr(REG_DEALLOC_COUNT, COUNT);
    note($sformatf("DEALLOCRANGE %0d %0d %0d", cycle, FIRST, COUNT));
    u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB);
    note($sformatf("DEALLOC %0d", cycle));
    dealloc_write = cycle;
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_DEALLOC_LSB));
    seen_busy    = 1'b0;
    open_at_busy = -1;
    do begin
      read_reg(REG_STATUS, status);
      busy = status[STATUS_DEALLOC_BUSY_LSB];
      if (busy && !seen_busy) begin
        seen_busy    = 1'b1;
        open_at_busy = 0;
        foreach (writes[i]) if (!writes[i].done) open_at_busy++;
        foreach (reads[i]) if (!reads[i].done) open_at_busy++;
      end
    end while ((busy || !seen_busy) && cycle - dealloc_write < 200_000);
    note($sformatf("DEALLOCDONE %0d", cycle));
    u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_DEALLOC_DONE_LSB);
    if (busy) fail("DEALLOC_BUSY still set after 200,000 cycles");
    // writes that finish after the deallocate may still take a chunk
    wait_all();
    read_reg(REG_FREE_CHUNKS, free_after);
    fixed_dram_latency(20);

    // written lines: written or zero; reads: earlier data or zero
    wrong = 0;
    foreach (writes[i])
      if (writes[i].resp[0] != RESP_OKAY) begin
        fail($sformatf("write of %010x before the deallocate answered %0d", writes[i].addr,
                       writes[i].resp[0]));
        wrong++;
      end
    foreach (reads[i]) begin
      if (reads[i].resp[0] != RESP_OKAY
          || (reads[i].data[0] != '0 && reads[i].data[0] != old_data[reads[i].addr])) begin
        fail($sformatf("read of %010x before the deallocate answered %0d, %0s", reads[i].addr,
                       reads[i].resp[0], reads[i].data[0] == '0 ? "zero" : "not zero"));
        wrong++;
      end
      if (reads[i].data[0] == '0) emptied++;
      else kept++;
    end
    for (int segment = FIRST; segment < FIRST + COUNT; segment++) begin
      holds = 1'b0;
      for (int line = 0; line < 8; line++) begin
        addr = {29'(segment), 5'(line), 6'd0};
        read_wait(addr, data, resp);
        if (line < 4 && resp == RESP_OKAY && data == new_data[addr]) begin
          written++;
          holds = 1'b1;
        end else if (resp == RESP_OKAY && data == '0) begin
          zeroed++;
        end else begin
          fail($sformatf("line %0d of segment %0d reads %0d, %0s after the deallocate", line,
                         segment, resp, line < 4 ? "neither written nor zero" : "not zero"));
          wrong++;
        end
      end
      if (holds) held++;
    end
    $display("dealloc_range: %0d requests open at DEALLOC_BUSY, %0d lines written, %0d zero, reads %0d earlier data and %0d zero, FREE_CHUNKS %0d to %0d, %0d segments hold a chunk, %0d wrong",
             open_at_busy, written, zeroed, kept, emptied, free_before, free_after, held, wrong);
    if (free_after != free_before + COUNT - held)
      fail($sformatf("FREE_CHUNKS %0d after the deallocate, expected %0d (%0d before, %0d segments of the range hold written lines)",
                     free_after, free_before + COUNT - held, free_before, held));
    if (open_at_busy <= 0)
      fail("no request to the range was open when DEALLOC_BUSY was first read set, so none met the deallocate");
  endtask
