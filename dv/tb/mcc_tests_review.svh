// ============================================================================
// mcc_tests_review.svh : design-review cases and requirement corner cases
// ============================================================================

  // ==========================================================================
  // Growth and an empty free stack
  // ==========================================================================

  // Every burst of a segment holds one 5-granule line, then lines grow raw
  task automatic t_review_grow();
    bit [1:0] resp;
    init_block(256, 1024);
    for (int line = 0; line < 32; line++) write_wait({29'd2, 5'(line), 6'd0}, make_line(4), '1, resp);
    flush_block();
    write_wait({29'd2, 5'd13, 6'd0}, make_line(7), '1, resp);
    for (int line = 0; line < 32; line += 2) void'(write_line(8'(line), {29'd2, 5'(line), 6'd0}, make_line(7)));
    wait_all();
    for (int line = 0; line < 32; line++) void'(read_line(8'(line), {29'd2, 5'(line), 6'd0}));
    wait_all();
    flush_block();
    // the same with recompaction enabled
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    for (int line = 0; line < 32; line++) write_wait({29'd3, 5'(line), 6'd0}, make_line(4), '1, resp);
    for (int line = 0; line < 32; line++) void'(write_line(8'(line), {29'd3, 5'(line), 6'd0}, make_line(7)));
    wait_all();
    void'(u_host.read(8'd1, {29'd3, 11'd0}, 8'd31, 3'd6, BURST_INCR));
    wait_all();
  endtask

  // Use up every chunk; segment s of the range gets one raw line per chunk slot
  task automatic exhaust_chunks(int chunks);
    for (int segment = 0; segment < chunks / 4; segment++)
      void'(u_host.write(8'(segment), {29'(segment), 11'd0}, 8'd31, 3'd6, BURST_INCR,
                         raw_beats(32), full_strobes(32)));
    wait_all();
  endtask

  function automatic line_q_t raw_beats(int count);
    bit [511:0] beats[$];
    for (int i = 0; i < count; i++) beats.push_back(make_line(7));
    return beats;
  endfunction

  function automatic strb_q_t full_strobes(int count);
    bit [63:0] strobes[$];
    for (int i = 0; i < count; i++) strobes.push_back('1);
    return strobes;
  endfunction

  // Stack empty, growing writes parked up to the write cap, then deallocate
  task automatic t_review_stack_empty();
    bit [31:0]  value;
    mcc_axi_txn reads[$];
    int         cap = TRACKERS * 3 / 4;
    init_block(256, 64);
    exhaust_chunks(64);
    read_reg(REG_STATUS, value);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("FREE_CHUNKS %0d with every chunk in use", value));

    // growing writes to new segments park: cap of them, 4 per segment
    for (int i = 0; i < cap; i++)
      void'(write_line(8'(i), {29'(32 + i / 4), 5'(i % 4), 6'd0}, make_line(7)));
    repeat (3000) @(posedge clk);
    read_reg(REG_STATUS, value);
    if (!value[STATUS_STACK_EMPTY_LSB]) fail("STATUS.STACK_EMPTY clear with parked writes");
    read_reg(REG_OCCUPANCY, value);
    $display("parked writes: %0d of %0d", value[7:0], cap);
    if (value[7:0] == 0) fail("no write parked on the empty stack");
    read_reg(REG_IRQ_STATUS, value);
    if (!value[IRQ_STATUS_STACK_EMPTY_LSB]) fail("no stack-empty interrupt");

    // reads still pass the parked writes
    for (int i = 0; i < 64; i++) reads.push_back(read_line(8'(i), {29'(i % 16), 5'(i % 32), 6'd0}));
    foreach (reads[i]) u_host.wait_txn(reads[i]);

    // returning segments 0 to 7 frees 32 chunks, enough for every parked write
    dealloc_block(0, 8);
    wait_all();
    for (int segment = 0; segment < 8 + cap / 4; segment++)
      void'(u_host.read(8'(segment), {29'(segment < 8 ? segment : 32 + segment - 8), 11'd0}, 8'd31,
                        3'd6, BURST_INCR));
    wait_all();
  endtask

  // Flush with parked writes and reads in flight
  task automatic t_review_flush_parked();
    int cap = TRACKERS * 3 / 4;
    init_block(256, 64);
    exhaust_chunks(64);
    for (int i = 0; i < cap / 2; i++)
      void'(write_line(8'(i), {29'(32 + i / 4), 5'(i % 4), 6'd0}, make_line(7)));
    fork
      for (int i = 0; i < 400; i++) begin
        void'(read_line(8'($urandom()), {29'($urandom_range(15)), 5'($urandom_range(31)), 6'd0}));
        while (u_host.reads_out > 64) @(posedge clk);
      end
    join_none
    repeat (500) @(posedge clk);
    flush_block(100_000);
    wait fork;
    dealloc_block(0, 8);
    wait_all();
  endtask

  // Flush while a second write waits behind a parked write to its line, a
  // read waits behind both, and a finished read of the same ID waits behind
  // that read. A read behind the parked write alone would take its line from
  // the parked slot, so the second write keeps this read waiting.
  task automatic t_review_flush_parked_line();
    bit [39:0]       line_a = {29'd32, 5'd4, 6'd0};
    bit [39:0]       line_b = {29'd1, 5'd3, 6'd0};
    bit [511:0]      data_a = make_line(7);
    bit [511:0]      data_a2 = make_line(7);
    bit [511:0]      data_b = make_line(7);
    bit [31:0]       value;
    bit [1:0]        resp;
    mcc_axi_txn      write_a, write_a2, read_a, read_b;
    longint unsigned start;
    init_block(256, 64);
    exhaust_chunks(64);

    // line B keeps its size, so it needs no chunk
    write_wait(line_b, data_b, '1, resp);

    // park the growing write to line A
    write_a = write_line(8'd7, line_a, data_a);
    start = cycle;
    do begin
      read_reg(REG_OCCUPANCY, value);
      if (cycle - start > 5000) begin
        fail("write to line A not parked on the empty stack");
        break;
      end
    end while (value[7:0] == 0);

    // the second write to line A is partial, so it waits behind the parked
    // one with no merged line to give; read A waits behind both, and read B
    // behind read A
    write_a2 = write_line(8'd6, line_a, data_a2, 64'h0000_0000_FFFF_FFFF);
    start = cycle;
    while (!(write_a2.addr_done && write_a2.w_sent != 0) && cycle - start < 5000) @(posedge clk);
    if (!write_a2.addr_done) fail("second write to line A not accepted");
    // its slot is allocated once its data has entered the host port
    repeat (100) @(posedge clk);
    read_a = read_line(8'd9, line_a);
    repeat (200) @(posedge clk);
    read_b = read_line(8'd9, line_b);
    start = cycle;
    while (!(read_a.addr_done && read_b.addr_done) && cycle - start < 5000) @(posedge clk);
    if (!(read_a.addr_done && read_b.addr_done)) fail("reads of lines A and B not accepted");
    repeat (500) @(posedge clk);
    if (write_a.done) fail("write to line A completed with no free chunk");
    if (write_a2.done) fail("second write to line A passed the parked write");
    if (read_a.done) fail("read of line A passed the second write");
    if (read_b.done) fail("read of line B returned ahead of the older read of its ID");

    // the flush must not wait for either read
    start = cycle;
    flush_block(10_000);
    $display("flush with a parked line: %0d cycles", cycle - start);
    read_reg(REG_STATUS, value);
    if (value[STATUS_FLUSH_BUSY_LSB]) fail("STATUS.FLUSH_BUSY set after FLUSH_DONE");

    // a deallocate of segment 2 returns chunks for the parked write
    dealloc_block(2, 1);
    start = cycle;
    while (!(write_a.done && write_a2.done && read_a.done && read_b.done) && cycle - start < 5000)
      @(posedge clk);
    if (!write_a.done) fail("parked write to line A not completed after the deallocate");
    if (!write_a2.done) fail("second write to line A not completed after the deallocate");
    if (!read_a.done || !read_b.done) fail("reads of lines A and B not completed after the deallocate");
    if (read_a.done && (read_a.data[0] != {data_a[511:256], data_a2[255:0]}
                        || read_a.resp[0] != 2'b00))
      fail($sformatf("read of line A returned resp %0d and not the merged line of both writes",
                     read_a.resp[0]));
    if (read_b.done && (read_b.data[0] != data_b || read_b.resp[0] != 2'b00))
      fail($sformatf("read of line B returned resp %0d and not its line's data", read_b.resp[0]));
    if (read_a.done && read_b.done && read_b.t_done <= read_a.t_done)
      fail("read of line B returned before the older read of its ID");
    read_reg(REG_FREE_CHUNKS, value);
    $display("free chunks after the deallocate: %0d", value);
  endtask

  // Growing write with the stack empty while recompaction of its segment is pending
  task automatic t_corner_grow_recomp();
    bit [1:0] resp;
    init_block(256, 64);
    u_lite.wr(REG_RECOMP_THRESHOLD, 8);
    exhaust_chunks(60);
    // segment 15 takes the last 4 chunks with lines of 5 granules, one per burst
    for (int line = 0; line < 32; line++) write_wait({29'd15, 5'(line), 6'd0}, make_line(4), '1, resp);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    for (int round = 0; round < 8; round++) begin
      // shrinking lines leave holes past the threshold, then a line grows at once
      for (int line = 0; line < 32; line += 4)
        void'(write_line(8'(line), {29'd15, 5'(line), 6'd0}, make_line(1)));
      void'(write_line(8'd99, {29'd15, 5'(1 + round), 6'd0}, make_line(7)));
      void'(write_line(8'd98, {29'd15, 5'(2 + round), 6'd0}, make_line(7)));
      wait_all();
      void'(u_host.read(8'd1, {29'd15, 11'd0}, 8'd31, 3'd6, BURST_INCR));
      wait_all();
    end
  endtask

  // ==========================================================================
  // Descriptor scrub and ordering
  // ==========================================================================

  // Correctable fault in a descriptor that is dirty in the cache while scrub runs
  task automatic t_review_desc_scrub();
    bit [30:0] desc_burst = DESC_BASE[36:6] + 31'd7;
    init_block(64, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    fill_segments(7, 1);
    u_dram.add_burst_fault(desc_burst, 5, 0, 0, 1'b1, 0);
    u_lite.wr(REG_SCRUB_INTERVAL, 4);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    for (int round = 0; round < 40; round++) begin
      for (int line = 0; line < 32; line += 1 + round % 3)
        void'(write_line(8'(line), {29'd7, 5'(line), 6'd0}, random_line()));
      wait_all();
      repeat (200) @(posedge clk);
      if (round % 10 == 9) flush_block();
    end
    set_ctrl(1 << CTRL_ENABLE_LSB);
    u_dram.clear_faults();
    void'(u_host.read(8'd1, {29'd7, 11'd0}, 8'd31, 3'd6, BURST_INCR));
    wait_all();
  endtask

  // A partial write's second pass meets a younger full write of its burst
  task automatic t_review_second_pass();
    bit [39:0] addr;
    init_block(256, 1024);
    for (int round = 0; round < 200; round++) begin
      addr = {29'(round % 16), 5'(8 * ($urandom_range(3))), 6'd0};
      for (int line = 0; line < 8; line++)
        void'(write_line(8'(line), {addr[39:6] + 34'(line), 6'd0}, make_line(1 + line % 2)));
      wait_all();
      void'(write_line(8'd20, addr, make_line(1), 64'h00ff_00ff_00ff_00ff));
      repeat ($urandom_range(6)) @(posedge clk);
      void'(write_line(8'd21, {addr[39:6] + 34'd1, 6'd0}, make_line(2)));
      void'(write_line(8'd22, {addr[39:6] + 34'd2, 6'd0}, make_line(1), 64'hff00));
      void'(write_line(8'd23, {addr[39:6] + 34'd3, 6'd0}, make_line(1)));
      wait_all();
      void'(u_host.read(8'd1, addr, 8'd7, 3'd6, BURST_INCR));
    end
    wait_all();
  endtask

  // Partial writes and write groups under downstream backpressure
  task automatic t_review_rmw_loop();
    init_block(256, 1024);
    u_dram.aw_stall_pct = 60;
    u_dram.w_stall_pct  = 60;
    u_dram.ar_stall_pct = 60;
    u_dram.r_gap_pct    = 30;
    u_dram.b_gap_pct    = 30;
    u_dram.rd_latency_min = 20;
    u_dram.rd_latency_max = 150;
    for (int i = 0; i < 3000; i++) begin
      if ($urandom_range(99) < 60)
        void'(write_line(8'($urandom()), {29'($urandom_range(15)), 5'($urandom_range(31)), 6'd0},
                         make_line($urandom_range(3)), rand64()));
      else if ($urandom_range(1))
        void'(write_line(8'($urandom()), {29'($urandom_range(15)), 5'($urandom_range(31)), 6'd0},
                         make_line($urandom_range(3))));
      else
        void'(read_line(8'($urandom()), {29'($urandom_range(15)), 5'($urandom_range(31)), 6'd0}));
      while (u_host.outstanding() > 200) @(posedge clk);
    end
    wait_all();
  endtask

  // ==========================================================================
  // Write cap
  // ==========================================================================

  // Multi-line write at the write cap and a same-line read burst of another ID
  task automatic t_review_write_cap();
    mcc_axi_txn txn_write, txn_read;
    init_block(256, 2048);
    for (int round = 0; round < 8; round++) begin
      txn_write = write_burst(8'd1, {29'(round * 2), 11'd0}, 8'd63, 3'd6, BURST_INCR);
      txn_read  = u_host.read(8'd2, {29'(round * 2), 11'd0}, 8'd63, 3'd6, BURST_INCR);
      for (int i = 0; i < TRACKERS; i++)
        void'(write_line(8'(3 + i % 8), {29'(64 + i / 32), 5'(i), 6'd0}, make_line(7)));
      u_host.wait_txn(txn_write);
      u_host.wait_txn(txn_read);
      wait_all();
    end
  endtask

  // A 256-beat write burst (16-byte beats over one 4 KiB page)
  task automatic t_review_long_write();
    mcc_axi_txn txn;
    init_block(256, 1024);
    for (int round = 0; round < 4; round++) begin
      txn = write_burst(8'(round), {28'(round * 2 + 1), 12'd0}, 8'd255, 3'd4, BURST_INCR);
      void'(u_host.read(8'(round + 8), {28'(round * 2 + 1), 12'd0}, 8'd63, 3'd6, BURST_INCR));
      u_host.wait_txn(txn);
      void'(u_host.read(8'(round + 16), {28'(round * 2 + 1), 12'd0}, 8'd255, 3'd4, BURST_INCR));
    end
    wait_all();
  endtask

  // ==========================================================================
  // Row hammer and flush
  // ==========================================================================

  // Descriptor write-backs to a row at the threshold while the refresh port stalls
  task automatic t_corner_rh_writeback();
    localparam int THRESHOLD = 64;
    bit [31:0] value;
    init_block(256, 1024);
    u_lite.wr(REG_RH_THRESHOLD, THRESHOLD);
    // the longest window hardware allows, so the count is never cleared during the test
    u_lite.wr(REG_RH_CLEAR_INTERVAL, THRESHOLD * 65 * 26);
    u_dram.set_rh_threshold(THRESHOLD);
    // every other flush writes descriptors back while the refresh port is held off
    for (int round = 0; round < 24; round++) begin
      for (int segment = 0; segment < 16; segment++)
        void'(write_line(8'(segment), {29'(segment), 5'(round), 6'd0}, make_line(7)));
      wait_all();
      u_dram.nrr_hold = round[0];
      fork
        flush_block(400_000);
      join_none
      repeat (3000) @(posedge clk);
      u_dram.nrr_hold = 1'b0;
      wait fork;
    end
    u_dram.nrr_hold = 1'b0;
    read_reg(REG_STAT_RH_REQUESTS, value);
    $display("neighbour-refresh requests: %0d counted, %0d taken, peak row count %0d", value,
             u_dram.nrr_count, u_dram.act_peak);
    if (u_dram.nrr_count == 0) fail("no neighbour-refresh request seen");
  endtask

  task automatic t_corner_flush_traffic();
    init_block(512, 2048, 1 << CTRL_RECOMP_EN_LSB);
    u_dram.rd_latency_min = 30;
    u_dram.rd_latency_max = 100;
    fork
      random_traffic(3000, 128, 20, 50);
    join_none
    for (int i = 0; i < 6; i++) begin
      repeat (400 + $urandom_range(800)) @(posedge clk);
      flush_block(200_000);
    end
    wait fork;
    wait_all();
  endtask

  // ==========================================================================
  // Prefetch promotion
  // ==========================================================================

  task automatic fixed_dram_latency(int cycles);
    u_dram.rd_latency_min = cycles;
    u_dram.rd_latency_max = cycles;
    u_dram.wr_latency_min = cycles;
    u_dram.wr_latency_max = cycles;
  endtask

  // Short streams over cold descriptors with back-to-back scrub, then demand
  // reads of the segments the prefetcher is fetching
  task automatic t_review_prefetch_promote();
    localparam int FIRST    = 1024;
    localparam int ROUNDS   = 12;
    localparam int TRAIN    = 4;
    localparam int AHEAD    = 3;
    localparam int LINES    = 8;
    localparam int EVICT    = 4096;
    bit [511:0]      expected[bit [39:0]];
    bit [511:0]      data;
    bit [39:0]       addr;
    bit [31:0]       issued, useful, misses;
    mcc_axi_txn      reads[$];
    mcc_axi_txn      txn;
    longint unsigned worst = 0;
    int              evict_order[$];
    int              segment, wrong = 0;
    init_block(8192, 4096);
    // +late_latency fixes the DRAM latency only after the preparing writes
    if (!$test$plusargs("late_latency")) fixed_dram_latency(80);

    // stream segments hold their first lines
    for (int round = 0; round < ROUNDS; round++)
      for (int step = 0; step < TRAIN + AHEAD; step++)
        for (int line = 0; line < LINES; line++) begin
          addr = {29'(FIRST + round * 16 + step), 5'(line), 6'd0};
          data = random_line();
          expected[addr] = data;
          void'(write_line(8'(line), addr, data));
          while (u_host.outstanding() > 96) @(posedge clk);
        end

    // other segments push their descriptors out of the cache, in order unless
    // +evict_shuffle keeps this write stream from training the prefetcher
    for (int i = 0; i < 3072; i++) evict_order.push_back(EVICT + i);
    if ($test$plusargs("evict_shuffle")) evict_order.shuffle();
    foreach (evict_order[i]) begin
      void'(write_line(8'(i), {29'(evict_order[i]), 5'd31, 6'd0}, make_line(1)));
      while (u_host.outstanding() > 96) @(posedge clk);
    end
    wait_all();
    flush_block();

    if ($test$plusargs("late_latency")) fixed_dram_latency(80);
    u_lite.wr(REG_STAT_CLEAR, 1);
    note($sformatf("STATCLEAR %0d", cycle));

    // scrub back to back keeps the background class full
    u_lite.wr(REG_SCRUB_INTERVAL, 1);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    repeat (500) @(posedge clk);

    for (int round = 0; round < ROUNDS; round++) begin
      segment = FIRST + round * 16;
      for (int step = 0; step < TRAIN; step++) begin
        for (int line = 0; line < LINES; line++)
          reads.push_back(read_line(8'(round), {29'(segment + step), 5'(line), 6'd0}));
        wait_all();
      end
      // demand reads of the segments just ahead, on other IDs
      repeat ($urandom_range(40)) @(posedge clk);
      for (int step = TRAIN; step < TRAIN + AHEAD; step++)
        for (int line = 0; line < LINES; line++)
          reads.push_back(read_line(8'(16 + line), {29'(segment + step), 5'(line), 6'd0}));
      wait_all();
    end
    set_ctrl(1 << CTRL_ENABLE_LSB);

    foreach (reads[i]) begin
      txn = reads[i];
      if (txn.t_done - txn.t_addr > worst) worst = txn.t_done - txn.t_addr;
      if (txn.data[0] != expected[txn.addr] || txn.resp[0] != 2'b00) begin
        if (wrong < 8)
          fail($sformatf("read %0d of %010x returned resp %0d and wrong data", txn.number,
                         txn.addr, txn.resp[0]));
        wrong++;
      end
    end
    read_reg(REG_STAT_PF_ISSUED, issued);
    read_reg(REG_STAT_PF_USEFUL, useful);
    read_reg(REG_STAT_DESC_MISSES, misses);
    $display("prefetch: %0d fills issued, %0d useful, %0d demand misses, %0d wrong reads",
             issued, useful, misses, wrong);
    if (issued == 0) fail("prefetcher issued no fill, so no demand read met one");
    figure("worst demand read with prefetch fills queued", real'(worst), "cycles", "<= 400",
           worst <= 400);
  endtask
