// ============================================================================
// mcc_tests_init_flight.svh : INIT written while requests are in flight
// ============================================================================

  localparam int IF_SEGMENTS     = 40;
  localparam int IF_CHUNKS       = 200;
  localparam int IF_LATENCY      = 20;
  localparam int IF_FILL_WRITES  = 60;
  localparam int IF_REQUESTS     = 24;
  localparam int IF_COLD         = 6;
  localparam int IF_DELAY_MIN    = 5;
  localparam int IF_DELAY_MAX    = 25;
  localparam int IF_PARK_CHUNKS  = 8;
  localparam int IF_PARKED       = 4;
  localparam int IF_AFTER_WRITES = 24;
  localparam int IF_AFTER_ZEROS  = 8;
  localparam int IF_PARK_WAIT    = 5_000;

  // Bound on every response, init and IDLE, counted from the INIT write.
  // Init writes 40 descriptors and 13 stack blocks and refills at most 4
  // blocks: under 60 commands and one round trip, about 100 cycles at a DRAM
  // latency of 20. Each request in flight needs at most a descriptor fill
  // with its victim's write-back, a read and a write of its burst, and a
  // recompaction of its segment (two round trips and a cycle per burst, 64
  // bursts): 3 x (20 + 16) + 2 x (20 + 16) + 64 = 244 cycles, taken one
  // request after another. 24 x 244 + 100 = 5,956, rounded up to 8,000.
  localparam int IF_BOUND        = 8_000;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_init_flight_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "init_in_flight": t_init_in_flight();
      default:          found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Shadow of the lines since the last init
  // ==========================================================================

  // Lines written since the last init, and lines whose content after it is
  // not known because a write of theirs was in flight at the INIT
  bit [511:0] if_shadow[bit [33:0]];
  bit         if_unknown[bit [33:0]];

  function automatic bit [39:0] if_line_addr(int segment, int index);
    return {29'(segment), 5'(index), 6'd0};
  endfunction

  // A random line of the given segments that no write in flight at an INIT touched
  function automatic bit [39:0] if_known_line(int first, int count);
    bit [39:0] addr;
    do addr = if_line_addr(first + $urandom_range(count - 1), $urandom_range(31));
    while (if_unknown.exists(addr[39:6]));
    return addr;
  endfunction

  // ==========================================================================
  // INIT write
  // ==========================================================================

  // Cycle of the handshake of the CTRL write with INIT set, and whether a host
  // request was open then (the sampling condition of
  // cover_command.command_x_traffic.init_x_busy)
  longint unsigned if_init_at;
  bit              if_init_busy;
  bit              if_init_seen;

  task automatic if_watch_init();
    if_init_seen = 1'b0;
    while (!if_init_seen) begin
      @(posedge clk);
      if (lite_wvalid && lite_wready && lite_awaddr == REG_CTRL && lite_wdata[CTRL_INIT_LSB]) begin
        if_init_at   = cycle;
        if_init_busy = u_host.outstanding() != 0;
        if_init_seen = 1'b1;
        // requests taken at the handshake belong to the epoch before it
        note($sformatf("INIT %0d", cycle + 1));
      end
    end
  endtask

  // Writes CTRL with ENABLE and INIT so that its handshake falls at the given
  // cycle, and returns once the write is answered
  task automatic if_write_init(longint unsigned at);
    fork
      if_watch_init();
    join_none
    // the register driver raises AW and W at the edge after the call and the
    // block takes them at the next one
    while (cycle + 2 < at) @(posedge clk);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_INIT_LSB));
    while (!if_init_seen) @(posedge clk);
  endtask

  // Init completes within the bound: STATUS.INIT_DONE set, INIT_BUSY clear
  task automatic if_wait_init_done(string phase, output bit [31:0] free);
    bit [31:0] status;
    u_lite.poll(REG_STATUS, (1 << STATUS_INIT_DONE_LSB) | (1 << STATUS_INIT_BUSY_LSB),
                1 << STATUS_INIT_DONE_LSB, IF_BOUND, status);
    note($sformatf("INITDONE %0d", cycle));
    read_reg(REG_FREE_CHUNKS, free);
    $display("%s: init done %0d cycles after the INIT write, STATUS %08x, FREE_CHUNKS %0d",
             phase, cycle - if_init_at, status, free);
    if (!status[STATUS_INIT_DONE_LSB] || status[STATUS_INIT_BUSY_LSB])
      fail($sformatf("%s: init not complete %0d cycles after the INIT write (STATUS %08x)", phase,
                     cycle - if_init_at, status));
    u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
    if_shadow.delete();
  endtask

  // Every request gets its response and STATUS.IDLE returns within the
  // bound; otherwise the counts are printed and the block is reset, which
  // drops what it holds, so that the next phase can run. With lookups set,
  // the descriptor lookups counted since the last STAT_CLEAR are printed,
  // and at least one must have missed.
  task automatic if_wait_answered(string phase, mcc_axi_txn txns[$], output bit stuck,
                                 input bit lookups = 1'b0);
    bit [31:0] status, occupancy, hits, misses;
    int        open;
    do begin
      @(posedge clk);
      open = 0;
      foreach (txns[i]) open += int'(!txns[i].done);
    end while (open != 0 && cycle - if_init_at < IF_BOUND);
    do begin
      read_reg(REG_STATUS, status);
    end while (!status[STATUS_IDLE_LSB] && cycle - if_init_at < IF_BOUND);
    read_reg(REG_OCCUPANCY, occupancy);
    if (lookups) begin
      read_reg(REG_STAT_DESC_HITS, hits);
      read_reg(REG_STAT_DESC_MISSES, misses);
      $display("%s: descriptor lookups of the requests: %0d hits, %0d misses", phase, hits,
               misses);
      if (misses == 0) fail($sformatf("%s: no request missed the descriptor cache", phase));
    end
    $display("%s", $sformatf({"%s: %0d of %0d requests unanswered %0d cycles after the INIT",
                              " write, OCCUPANCY.PARKED %0d, STATUS.IDLE %0d (STATUS %08x)"},
                             phase, open, txns.size(), cycle - if_init_at,
                             occupancy[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W],
                             status[STATUS_IDLE_LSB], status));
    foreach (txns[i])
      if (!txns[i].done)
        $display("%s: unanswered %s %0d of %010x (ID %02x), handshake at %0d", phase,
                 txns[i].write ? "write" : "read", i, txns[i].addr, txns[i].id,
                 txns[i].t_addr);
    if (open != 0)
      fail($sformatf("%s: %0d of %0d requests in flight at the INIT never answered", phase, open,
                     txns.size()));
    if (!status[STATUS_IDLE_LSB])
      fail($sformatf("%s: STATUS.IDLE not back %0d cycles after the INIT write", phase,
                     cycle - if_init_at));
    if (occupancy[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W] != 0)
      fail($sformatf("%s: OCCUPANCY.PARKED %0d at the end of the bound", phase,
                     occupancy[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W]));
    stuck = open != 0 || !status[STATUS_IDLE_LSB];
    if (stuck) begin
      $display("%s: the block is reset, because it cannot be flushed or checked", phase);
      reset_block(8);
    end
  endtask

  // Lines formed once the INIT has taken effect are answered SLVERR
  function automatic void if_check_late(string phase, mcc_axi_txn txns[$]);
    int late = 0;
    foreach (txns[i])
      if (txns[i].done && txns[i].t_addr > if_init_at + 4) begin
        late++;
        if (txns[i].resp[0] != RESP_SLVERR)
          fail($sformatf("%s: %s %0d of %010x taken %0d cycles after the INIT write answered %0d",
                         phase, txns[i].write ? "write" : "read", i, txns[i].addr,
                         txns[i].t_addr - if_init_at, txns[i].resp[0]));
      end
    $display("%s: %0d of %0d requests taken after the INIT write", phase, late, txns.size());
  endfunction

  // ==========================================================================
  // Traffic after init
  // ==========================================================================

  // Writes of random encodings to lines of the given segments, in turn, that no
  // write in flight at the INIT touched, then reads of them and of lines not written
  // since init, each checked against the shadow
  task automatic if_after_init(string phase, int first, int count, int writes);
    bit [39:0]  addr;
    bit [511:0] data;
    bit [39:0]  read_addr[$];
    mcc_axi_txn txns[$];
    mcc_axi_txn reads[$];
    int         bad = 0;
    for (int i = 0; i < writes; i++) begin
      addr = if_known_line(first + i % count, 1);
      data = make_line($urandom_range(7));
      if_shadow[addr[39:6]] = data;
      txns.push_back(write_line(8'($urandom()), addr, data));
    end
    wait_all(IF_BOUND);
    foreach (txns[i])
      if (txns[i].resp[0] != RESP_OKAY) begin
        fail($sformatf("%s: write of %010x after init answered %0d", phase, txns[i].addr,
                       txns[i].resp[0]));
        bad++;
      end
    foreach (if_shadow[line]) read_addr.push_back({line, 6'd0});
    for (int i = 0; i < IF_AFTER_ZEROS; i++) begin
      do addr = if_known_line(first, count);
      while (if_shadow.exists(addr[39:6]));
      read_addr.push_back(addr);
    end
    foreach (read_addr[i]) reads.push_back(read_line(8'($urandom()), read_addr[i]));
    wait_all(IF_BOUND);
    foreach (reads[i]) begin
      bit [511:0] expected = if_shadow.exists(read_addr[i][39:6]) ? if_shadow[read_addr[i][39:6]]
                                                                   : '0;
      if (!reads[i].done || reads[i].resp[0] != RESP_OKAY || reads[i].data[0] != expected) begin
        if (bad < 8)
          fail($sformatf("%s: read of %010x after init returned resp %0d and %s", phase,
                         read_addr[i], reads[i].done ? reads[i].resp[0] : 2'bxx,
                         reads[i].done && reads[i].data[0] == expected ? "its data"
                         : "not the written data"));
        bad++;
      end
    end
    $display("%s: %0d writes and %0d reads after init, %0d wrong", phase, txns.size(),
             reads.size(), bad);
  endtask

  // ==========================================================================
  // INIT with requests in flight, then with growing writes parked
  // ==========================================================================

  // Interface specification, sections 6.1 and 6.6: INIT written while IDLE is
  // clear and no command is busy starts init, and every request in flight is
  // answered, with any response. Lines formed once the INIT has taken effect
  // get SLVERR. Parked writes are retried after init. The lines of writes in
  // flight at the INIT are not known afterwards; every other line reads zero
  // until it is written again.
  task automatic t_init_in_flight();
    int              cold[$];
    bit              is_cold[int];
    int              segment;
    bit [39:0]       addr;
    bit [511:0]      data;
    bit [31:0]       free, value;
    mcc_axi_txn      txns[$];
    int              delay;
    bit              stuck;
    int              cold_reads = 0;
    int              reads = 0;
    longint unsigned first_at;

    u_dram.rd_latency_min = IF_LATENCY;
    u_dram.rd_latency_max = IF_LATENCY;
    u_dram.wr_latency_min = IF_LATENCY;
    u_dram.wr_latency_max = IF_LATENCY;

    // ------------------------------------------------------------------------
    // Phase 1: requests in flight
    // ------------------------------------------------------------------------

    init_block(IF_SEGMENTS, IF_CHUNKS);
    if_shadow.delete();
    if_unknown.delete();

    // segments left cold, so that reads of them miss the descriptor cache
    while (cold.size() < IF_COLD) begin
      segment = $urandom_range(IF_SEGMENTS - 1);
      if (!is_cold.exists(segment)) begin
        is_cold[segment] = 1'b1;
        cold.push_back(segment);
      end
    end

    for (int i = 0; i < IF_FILL_WRITES; i++) begin
      do segment = $urandom_range(IF_SEGMENTS - 1);
      while (is_cold.exists(segment));
      addr = if_line_addr(segment, $urandom_range(31));
      txns.push_back(write_line(8'(i), addr, make_line($urandom_range(7))));
    end
    wait_all(IF_BOUND);
    foreach (txns[i])
      if (txns[i].resp[0] != RESP_OKAY)
        fail($sformatf("write %0d of %010x before the INIT answered %0d", i, txns[i].addr,
                       txns[i].resp[0]));
    txns.delete();
    u_lite.wr(REG_STAT_CLEAR, 0);

    // 24 requests back to back: raw full-line writes and reads, every third
    // one a read of a cold segment
    for (int i = 0; i < IF_REQUESTS; i++) begin
      if (i % 3 == 0) begin
        addr = if_line_addr(cold[$urandom_range(IF_COLD - 1)], $urandom_range(31));
        txns.push_back(read_line(8'(i), addr));
        cold_reads++;
        reads++;
      end else if ($urandom_range(1) == 0) begin
        addr = if_line_addr($urandom_range(IF_SEGMENTS - 1), $urandom_range(31));
        txns.push_back(read_line(8'(i), addr));
        reads++;
      end else begin
        addr = if_line_addr($urandom_range(IF_SEGMENTS - 1), $urandom_range(31));
        data = make_line(7);
        if_unknown[addr[39:6]] = 1'b1;
        txns.push_back(write_line(8'(i), addr, data));
      end
    end
    do @(posedge clk);
    while (!host_awvalid && !host_arvalid);
    first_at = cycle;
    delay = $urandom_range(IF_DELAY_MAX, IF_DELAY_MIN);
    if_write_init(first_at + delay);
    $display("%s", $sformatf({"phase 1: %0d reads (%0d of cold segments) and %0d writes,",
                              " INIT written %0d cycles after the first was presented (%0d",
                              " drawn), %0d requests open then"}, reads, cold_reads,
                             IF_REQUESTS - reads, if_init_at - first_at, delay,
                             u_host.outstanding()));
    if (if_init_at - first_at < IF_DELAY_MIN || if_init_at - first_at > IF_DELAY_MAX)
      fail($sformatf("INIT written %0d cycles after the first request, outside %0d to %0d",
                     if_init_at - first_at, IF_DELAY_MIN, IF_DELAY_MAX));
    if (!if_init_busy)
      fail("no host request open at the INIT write (bin init_x_busy not sampled)");
    else
      $display("phase 1: INIT written with host requests open (bin init_x_busy sampled)");

    if_wait_init_done("phase 1", free);
    if (free == 0 || free > IF_CHUNKS)
      fail($sformatf("phase 1: FREE_CHUNKS %0d after init of %0d chunks", free, IF_CHUNKS));
    if_wait_answered("phase 1", txns, stuck, 1'b1);
    if_check_late("phase 1", txns);
    if (!stuck) begin
      read_reg(REG_FREE_CHUNKS, free);
      $display("phase 1: FREE_CHUNKS %0d with every request answered", free);
      if (free == 0 || free > IF_CHUNKS)
        fail($sformatf("phase 1: FREE_CHUNKS %0d after init of %0d chunks", free, IF_CHUNKS));
      if_after_init("phase 1", 0, IF_SEGMENTS, IF_AFTER_WRITES);
    end

    // ------------------------------------------------------------------------
    // Phase 2: growing writes parked on the empty stack
    // ------------------------------------------------------------------------

    // Segments 0 and 1 take every chunk with raw lines, so a write of a zero
    // line of another segment needs a chunk and parks. Its segment holds no
    // holes, so its recompaction frees nothing and it stays parked.
    init_block(IF_SEGMENTS, IF_PARK_CHUNKS);
    if_shadow.delete();
    if_unknown.delete();
    exhaust_chunks(IF_PARK_CHUNKS);
    read_reg(REG_FREE_CHUNKS, free);
    if (free != 0) fail($sformatf("phase 2: FREE_CHUNKS %0d with every chunk in use", free));
    txns.delete();
    for (int i = 0; i < IF_PARKED; i++) begin
      addr = if_line_addr(4 + i, $urandom_range(31));
      if_unknown[addr[39:6]] = 1'b1;
      txns.push_back(write_line(8'(i), addr, make_line(7)));
    end
    first_at = cycle;
    do begin
      read_reg(REG_OCCUPANCY, value);
    end while (value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W] < IF_PARKED
               && cycle - first_at < IF_PARK_WAIT);
    $display("phase 2: OCCUPANCY.PARKED %0d before the INIT write",
             value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W]);
    if (value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W] != IF_PARKED)
      fail($sformatf("phase 2: %0d writes parked, expected %0d",
                     value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W], IF_PARKED));
    foreach (txns[i])
      if (txns[i].done) fail($sformatf("phase 2: write %0d answered with no free chunk", i));

    if_write_init(cycle + 4);
    if (!if_init_busy) fail("phase 2: no host request open at the INIT write");
    if_wait_init_done("phase 2", free);
    if (free == 0 || free > IF_PARK_CHUNKS)
      fail($sformatf("phase 2: FREE_CHUNKS %0d after init of %0d chunks", free, IF_PARK_CHUNKS));
    if_wait_answered("phase 2", txns, stuck);
    foreach (txns[i])
      if (txns[i].done)
        $display("phase 2: parked write %0d of %010x answered %0d, %0d cycles after the INIT write",
                 i, txns[i].addr, txns[i].resp[0], txns[i].t_done - if_init_at);
    if (stuck) return;
    read_reg(REG_FREE_CHUNKS, free);
    $display("phase 2: FREE_CHUNKS %0d with every write answered", free);
    // The retried writes take at most one chunk each
    if (free + IF_PARKED < IF_PARK_CHUNKS || free > IF_PARK_CHUNKS)
      fail($sformatf("phase 2: FREE_CHUNKS %0d after the parked writes, init gave %0d", free,
                     IF_PARK_CHUNKS));
    // three segments of four lines, each line at most a burst, take at most
    // three chunks
    if_after_init("phase 2", 8, 3, 12);
  endtask
