// ============================================================================
// mcc_tests_race.svh : poison marks against descriptor reads and write-backs
// ============================================================================

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_race_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "race_mark_stream":    t_race_mark_stream();
      "race_mark_demand":    t_race_mark_demand();
      "race_mark_writeback": t_race_mark_writeback();
      "race_mark_flush":     t_race_mark_flush();
      "race_fill_writeback": t_race_fill_writeback();
      default:               found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Segment layout and marks
  // ==========================================================================

  // Segment A holds M (line 0, code 3, granules 0 to 2), N (line 1, code 3,
  // granules 3 to 5) and L (line 2, code 2, granules 6 and 7) in burst 0 of
  // its chunk, R (line 3, raw) in burst 1 and Z (line 4, code 1) in burst 2.
  // A write of L forms a group whose read of burst 0 is held 1,600 cycles,
  // which leaves time to push A's descriptor out of the cache first.
  // A bus error on that read marks M and N, an uncorrectable N marks N alone.
  localparam int RACE_RUNS       = 8;
  localparam int RACE_GROUP_READ = 1600;
  localparam int RACE_FAULTY     = 4;
  localparam int RACE_BUS_ERROR  = 0;
  localparam int RACE_UNCORR     = 1;
  localparam int RACE_EXTRA_LINE = 9;

  bit [511:0] race_data[];
  bit [31:0]  race_written;
  int         race_reached;

  function automatic int race_delay();
    return int'($urandom_range(400, 100));
  endfunction

  function automatic bit [31:0] race_mask(int cause);
    return cause == RACE_BUS_ERROR ? 32'h3 : 32'h2;
  endfunction

  task automatic race_layout(bit [28:0] segment, string what, output bit [30:0] burst);
    bit [511:0] placed_data[];
    place_lines(segment, 0, '{3, 3, 2, 7, 1}, placed_data);
    race_data = new[32];
    foreach (placed_data[line]) race_data[line] = placed_data[line];
    race_written = 32'h1f;
    flush_block();
    burst = placed(segment, 0, 3, 0, what);
    if (placed(segment, 1, 3, 3, what) != burst || placed(segment, 2, 2, 6, what) != burst)
      fail($sformatf("%s: lines 0 to 2 are not stored in one burst", what));
    if (placed(segment, 3, 7, 0, what) != burst + 31'd1)
      fail($sformatf("%s: line 3 is not stored in the next burst", what));
    if (placed(segment, 4, 1, 0, what) != burst + 31'd2)
      fail($sformatf("%s: line 4 is not stored two bursts on", what));
  endtask

  // Write of L whose slowed group read causes the mark
  task automatic race_arm(bit [28:0] segment, bit [30:0] burst, int cause, string what,
                          output mcc_axi_txn group, output longint unsigned group_ar);
    longint unsigned start;
    if (cause == RACE_BUS_ERROR) u_dram.add_bus_error(burst, 1'b0, RESP_SLVERR, 1);
    else break_granules(burst, 3, 3, 1'b0);
    u_dram.delay_read(burst, RACE_GROUP_READ);
    start        = cycle;
    race_data[2] = make_line(2);
    group        = write_line(8'd1, {segment, 5'd2, 6'd0}, race_data[2]);
    wait_read_issue(burst, start, what, group_ar);
  endtask

  // A new line of A, which makes its cached descriptor dirty
  task automatic race_dirty(bit [28:0] segment, string what);
    bit [1:0] resp;
    race_data[RACE_EXTRA_LINE] = make_line(1);
    write_wait({segment, 5'(RACE_EXTRA_LINE), 6'd0}, race_data[RACE_EXTRA_LINE], '1, resp);
    if (resp != RESP_OKAY) fail($sformatf("%s: write of A line %0d answered %0d", what,
                                          RACE_EXTRA_LINE, resp));
    race_written[RACE_EXTRA_LINE] = 1'b1;
  endtask

  // Marked lines answer SLVERR without a DRAM read, the others their data,
  // and L reads back with device 4 wrong in every codeword of its burst,
  // which fails the device check unless the marked codewords are left out.
  task automatic race_check(bit [28:0] segment, bit [30:0] burst, bit [31:0] mask, string what);
    for (int line = 0; line < 32; line++) begin
      if (mask[line]) expect_marked(segment, line, burst, what);
      else if (race_written[line]) expect_line(segment, line, race_data[line], what);
    end
    device_error(burst, RACE_FAULTY, 0, 8);
    expect_line(segment, 2, race_data[2], $sformatf("%s, device %0d faulty", what, RACE_FAULTY));
    u_dram.clear_faults();
  endtask

  // The same checks while A is cached, after a flush and after a fill
  task automatic race_after(bit [28:0] segment, bit [30:0] burst, bit [31:0] mask, string what);
    int unsigned fills;
    race_check(segment, burst, mask, $sformatf("%s, cached", what));
    flush_block();
    expect_poison_mask(segment, mask, $sformatf("%s, after a flush", what));
    race_check(segment, burst, mask, $sformatf("%s, after a flush", what));
    evict_descriptor(segment, $sformatf("%s, eviction", what));
    fills = u_dram.reads_of(desc_burst(segment));
    race_check(segment, burst, mask, $sformatf("%s, after a fill", what));
    if (u_dram.reads_of(desc_burst(segment)) == fills)
      fail($sformatf("%s: A's descriptor was not read again after the eviction", what));
    flush_block();
    expect_poison_mask(segment, mask, $sformatf("%s, after the last flush", what));
  endtask

  // ==========================================================================
  // Downstream traffic of a burst
  // ==========================================================================

  function automatic int race_within(longint unsigned cycles[$], longint unsigned first,
                                     longint unsigned last);
    race_within = 0;
    foreach (cycles[index]) if (cycles[index] >= first && cycles[index] <= last) race_within++;
  endfunction

  // ARs, Rs and Bs of a burst between two cycles
  function automatic int issued_between(bit [30:0] burst, longint unsigned first,
                                        longint unsigned last);
    return u_dram.issues.exists(burst) ? race_within(u_dram.issues[burst], first, last) : 0;
  endfunction

  function automatic int returned_between(bit [30:0] burst, longint unsigned first,
                                          longint unsigned last);
    return u_dram.returns.exists(burst) ? race_within(u_dram.returns[burst], first, last) : 0;
  endfunction

  function automatic int acked_between(bit [30:0] burst, longint unsigned first,
                                       longint unsigned last);
    return u_dram.acks.exists(burst) ? race_within(u_dram.acks[burst], first, last) : 0;
  endfunction

  // A read of the burst is outstanding at the cycle
  function automatic bit read_open(bit [30:0] burst, longint unsigned at);
    return issued_between(burst, 0, at) > returned_between(burst, 0, at);
  endfunction

  // A write of the burst whose B the DDR5 model held at least 100 cycles is
  // outstanding at the cycle, from its W to its B. Writes of one burst never
  // overlap (port check), so the n-th B answers the n-th W.
  function automatic bit write_open(bit [30:0] burst, longint unsigned at);
    longint unsigned acked;
    if (!u_dram.written.exists(burst)) return 1'b0;
    for (int index = 0; index < u_dram.written[burst].size(); index++) begin
      acked = (u_dram.acks.exists(burst) && index < u_dram.acks[burst].size())
              ? u_dram.acks[burst][index] : 64'hffff_ffff_ffff_ffff;
      if (u_dram.written[burst][index].cycle <= at && acked > at
          && acked >= u_dram.written[burst][index].cycle + 100)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit write_open_within(bit [30:0] burst, longint unsigned first,
                                           longint unsigned last);
    for (longint unsigned at = first; at <= last; at++) if (write_open(burst, at)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit read_open_within(bit [30:0] burst, longint unsigned first,
                                          longint unsigned last);
    for (longint unsigned at = first; at <= last; at++) if (read_open(burst, at)) return 1'b1;
    return 1'b0;
  endfunction

  // Every AR, R, W and B of a burst from a cycle on, for the run's report
  function automatic string race_traffic(bit [30:0] burst, longint unsigned first);
    string          text = $sformatf("burst %08x:", burst);
    mcc_pkg::desc_t stored;
    if (u_dram.issues.exists(burst))
      foreach (u_dram.issues[burst][index])
        if (u_dram.issues[burst][index] >= first)
          text = {text, $sformatf(" AR %0d", u_dram.issues[burst][index])};
    if (u_dram.returns.exists(burst))
      foreach (u_dram.returns[burst][index])
        if (u_dram.returns[burst][index] >= first)
          text = {text, $sformatf(" R %0d", u_dram.returns[burst][index])};
    if (u_dram.written.exists(burst))
      for (int index = 0; index < u_dram.written[burst].size(); index++)
        if (u_dram.written[burst][index].cycle >= first) begin
          stored = mcc_pkg::desc_t'(u_dram.written[burst][index].data);
          text   = {text, $sformatf(" W %0d poison %08x", u_dram.written[burst][index].cycle,
                                    stored.poison)};
        end
    if (u_dram.acks.exists(burst))
      foreach (u_dram.acks[burst][index])
        if (u_dram.acks[burst][index] >= first)
          text = {text, $sformatf(" B %0d", u_dram.acks[burst][index])};
    return text;
  endfunction

  task automatic race_settle(mcc_axi_txn group, string what);
    expect_okay(group, $sformatf("%s: write of L", what));
    wait_all();
    repeat (400) @(posedge clk);
  endtask

  function automatic void race_summary(string name);
    $display("%s: race reached in %0d of %0d runs", name, race_reached, RACE_RUNS);
    if (race_reached == 0) fail($sformatf("%s: race not reached in any run", name));
  endfunction

  // ==========================================================================
  // Prefetch stream over the marked segment
  // ==========================================================================

  // A leaves the cache and a stream on A - 3, A - 2 and A - 1 makes the
  // prefetcher probe A near the landing of the group read. The stream then
  // steps onto A and past it. The first two reads of A's descriptor after the
  // probe is armed are held 100 to 400 cycles each.
  task automatic t_race_mark_stream();
    bit [28:0]       segment;
    bit [30:0]       burst, descriptor;
    bit [511:0]      extra;
    bit [31:0]       prefetches, prefetches_after;
    bit [1:0]        resp;
    mcc_axi_txn      group, trigger;
    longint unsigned group_ar, group_r, armed;
    int              offset, first_delay, next_delay;
    string           what;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;
    u_dram.read_at_issue = 1'b1;
    race_reached = 0;
    for (int run = 0; run < RACE_RUNS; run++) begin
      offset      = -150 + 50 * run;
      first_delay = race_delay();
      next_delay  = race_delay();
      segment     = 29'(40 + 8 * run);
      descriptor  = desc_burst(segment);
      what        = $sformatf("stream run %0d, offset %0d, reads %0d and %0d", run, offset,
                              first_delay, next_delay);
      race_layout(segment, what, burst);
      race_arm(segment, burst, RACE_BUS_ERROR, what, group, group_ar);
      evict_descriptor(segment, what);
      for (int step = 3; step >= 2; step--) begin
        read_wait({segment - 29'(step), 5'd0, 6'd0}, extra, resp);
        if (resp != RESP_OKAY) fail($sformatf("%s: read of A - %0d answered %0d", what, step, resp));
      end
      if (cycle + 450 > group_ar + RACE_GROUP_READ)
        fail($sformatf("%s: set-up took until the group read was due", what));
      read_reg(REG_STAT_PF_ISSUED, prefetches);
      armed = cycle;
      u_dram.delay_read(descriptor, first_delay);
      u_dram.delay_read(descriptor, next_delay);
      while (longint'(cycle) < longint'(group_ar) + RACE_GROUP_READ + offset) @(posedge clk);
      trigger = read_line(8'd2, {segment - 29'd1, 5'd0, 6'd0});
      expect_okay(trigger, $sformatf("%s: read of A - 1", what));
      expect_line(segment, 3, race_data[3], $sformatf("%s, stream onto A", what));
      read_wait({segment + 29'd1, 5'd0, 6'd0}, extra, resp);
      if (resp != RESP_OKAY || extra != '0)
        fail($sformatf("%s: read of empty A + 1 answered %0d", what, resp));
      race_settle(group, what);
      read_reg(REG_STAT_PF_ISSUED, prefetches_after);
      group_r = read_return(burst, group_ar + 1);
      $display("race_mark_stream: %s: group read %0d to %0d, %0d descriptor reads of A since arming, read open at the landing %0d, %0d prefetches",
               what, group_ar, group_r, issued_between(descriptor, armed, cycle),
               read_open_within(descriptor, group_r, group_r + 20), prefetches_after - prefetches);
      $display("  %s", race_traffic(descriptor, group_ar));
      if (read_open_within(descriptor, group_r, group_r + 20) && prefetches_after != prefetches
          && issued_between(descriptor, armed, cycle) >= 2)
        race_reached++;
      race_after(segment, burst, race_mask(RACE_BUS_ERROR), what);
    end
    race_summary("race_mark_stream");
  endtask

  // ==========================================================================
  // Demand miss of the marked segment
  // ==========================================================================

  // A leaves the cache, and a read of R misses at a swept offset from the
  // landing of the group read. Its fill is held 100 to 400 cycles, so the
  // mark, which finds N uncorrectable, meets the outstanding fill.
  task automatic t_race_mark_demand();
    bit [28:0]       segment;
    bit [30:0]       burst, descriptor;
    mcc_axi_txn      group, demand;
    longint unsigned group_ar, group_r, armed;
    int              offset, fill_delay;
    string           what;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;
    u_dram.read_at_issue = 1'b1;
    race_reached = 0;
    for (int run = 0; run < RACE_RUNS; run++) begin
      fill_delay = race_delay();
      offset     = -fill_delay + (fill_delay + 40) * run / RACE_RUNS - 20;
      segment    = 29'(40 + 8 * run);
      descriptor = desc_burst(segment);
      what       = $sformatf("demand run %0d, offset %0d, fill %0d", run, offset, fill_delay);
      race_layout(segment, what, burst);
      race_arm(segment, burst, RACE_UNCORR, what, group, group_ar);
      evict_descriptor(segment, what);
      if (cycle + 450 > group_ar + RACE_GROUP_READ)
        fail($sformatf("%s: set-up took until the group read was due", what));
      armed = cycle;
      u_dram.delay_read(descriptor, fill_delay);
      u_dram.delay_read(descriptor, race_delay());
      while (longint'(cycle) < longint'(group_ar) + RACE_GROUP_READ + offset) @(posedge clk);
      demand = read_line(8'd3, {segment, 5'd3, 6'd0});
      u_host.wait_txn(demand);
      if (demand.resp[0] != RESP_OKAY || demand.data[0] != race_data[3])
        fail($sformatf("%s: demand read of R answered %0d or other data", what, demand.resp[0]));
      race_settle(group, what);
      group_r = read_return(burst, group_ar + 1);
      $display("race_mark_demand: %s: group read %0d to %0d, %0d descriptor reads of A since arming, read open at the landing %0d",
               what, group_ar, group_r, issued_between(descriptor, armed, cycle),
               read_open_within(descriptor, group_r, group_r + 20));
      $display("  %s", race_traffic(descriptor, group_ar));
      if (read_open_within(descriptor, group_r, group_r + 20)) race_reached++;
      race_after(segment, burst, race_mask(RACE_UNCORR), what);
    end
    race_summary("race_mark_demand");
  endtask

  // ==========================================================================
  // Write-back of A's dirty descriptor at the mark
  // ==========================================================================

  // A is cached and dirty from a write of line 9 when the group forms. Its
  // descriptor writes are answered 100 to 400 cycles late, and eviction
  // pressure starts at a swept offset from the landing of the group read, so
  // that the write-back of A is outstanding when the mark needs A's
  // descriptor. Neither the mark's read nor a fill may be issued to the burst
  // before the write-back's B (port check).
  task automatic t_race_mark_writeback();
    bit [28:0]       segment;
    bit [30:0]       burst, descriptor;
    mcc_axi_txn      group;
    longint unsigned group_ar, group_r;
    int              offset, write_delay;
    string           what;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;
    u_dram.read_at_issue = 1'b1;
    race_reached = 0;
    for (int run = 0; run < RACE_RUNS; run++) begin
      write_delay = race_delay();
      offset      = -900 + 110 * run;
      segment     = 29'(40 + 8 * run);
      descriptor  = desc_burst(segment);
      what        = $sformatf("write-back run %0d, offset %0d, write %0d", run, offset,
                              write_delay);
      race_layout(segment, what, burst);
      race_arm(segment, burst, RACE_BUS_ERROR, what, group, group_ar);
      race_dirty(segment, what);
      u_dram.slow_burst_writes(descriptor, write_delay);
      while (longint'(cycle) < longint'(group_ar) + RACE_GROUP_READ + offset) @(posedge clk);
      evict_descriptor(segment, what);
      race_settle(group, what);
      group_r = read_return(burst, group_ar + 1);
      $display("race_mark_writeback: %s: group read %0d to %0d, %0d descriptor writes of A since, write open near the landing %0d",
               what, group_ar, group_r, acked_between(descriptor, group_ar, cycle),
               write_open_within(descriptor, group_r, group_r + 50));
      $display("  %s", race_traffic(descriptor, group_ar));
      if (write_open_within(descriptor, group_r, group_r + 50)) race_reached++;
      race_after(segment, burst, race_mask(RACE_BUS_ERROR), what);
      u_dram.clear_burst_writes();
    end
    race_summary("race_mark_writeback");
  endtask

  // ==========================================================================
  // Flush at the mark
  // ==========================================================================

  // A is cached and dirty, its descriptor writes are answered 100 to 400
  // cycles late, and a flush starts at a swept offset from the landing of
  // the group read. The flush waits for L's slot, and L's burst is rewritten
  // with N poisoned before the slot frees, so the flush must store N's mark
  // (Interface specification, sections 4.8 and 6.2).
  task automatic t_race_mark_flush();
    bit [28:0]       segment;
    bit [30:0]       burst, descriptor;
    mcc_axi_txn      group;
    longint unsigned group_ar, group_r, flush_start;
    int              offset, write_delay;
    string           what;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;
    u_dram.read_at_issue = 1'b1;
    race_reached = 0;
    for (int run = 0; run < RACE_RUNS; run++) begin
      write_delay = race_delay();
      offset      = -420 + 60 * run;
      segment     = 29'(40 + 8 * run);
      descriptor  = desc_burst(segment);
      what        = $sformatf("flush run %0d, offset %0d, write %0d", run, offset, write_delay);
      race_layout(segment, what, burst);
      race_arm(segment, burst, RACE_UNCORR, what, group, group_ar);
      race_dirty(segment, what);
      u_dram.slow_burst_writes(descriptor, write_delay);
      while (longint'(cycle) < longint'(group_ar) + RACE_GROUP_READ + offset) @(posedge clk);
      flush_start = cycle;
      flush_block();
      expect_poison_mask(segment, race_mask(RACE_UNCORR), $sformatf("%s, the racing flush", what));
      race_settle(group, what);
      group_r = read_return(burst, group_ar + 1);
      $display("race_mark_flush: %s: group read %0d to %0d, flush from %0d, write open near the landing %0d",
               what, group_ar, group_r, flush_start,
               write_open_within(descriptor, group_r, group_r + 50));
      $display("  %s", race_traffic(descriptor, group_ar));
      if (flush_start < group_r && write_open_within(descriptor, flush_start, group_r + 50))
        race_reached++;
      race_after(segment, burst, race_mask(RACE_UNCORR), what);
      u_dram.clear_burst_writes();
    end
    race_summary("race_mark_flush");
  endtask

  // ==========================================================================
  // Fill of the marked descriptor against its write-back
  // ==========================================================================

  // After the mark, A is dirty and its descriptor writes are answered 100 to
  // 400 cycles late. Eviction pressure pushes A out while reads of M and R
  // keep coming, so a fill of A is wanted while the write-back that carries
  // the marks is outstanding. The fill may only be issued after the B (port
  // check), and every read of M must answer SLVERR without a DRAM read.
  task automatic t_race_fill_writeback();
    bit [28:0]       segment;
    bit [30:0]       burst, descriptor;
    mcc_axi_txn      group;
    longint unsigned group_ar, evict_start;
    longint unsigned host_reads[$];
    int              write_delay;
    bit              evicting;
    int              reads_during;
    string           what;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;
    u_dram.read_at_issue = 1'b1;
    race_reached = 0;
    for (int run = 0; run < RACE_RUNS; run++) begin
      write_delay = race_delay();
      segment     = 29'(40 + 8 * run);
      descriptor  = desc_burst(segment);
      what        = $sformatf("fill run %0d, write %0d", run, write_delay);
      race_layout(segment, what, burst);
      race_arm(segment, burst, RACE_BUS_ERROR, what, group, group_ar);
      race_settle(group, what);
      race_dirty(segment, what);
      u_dram.slow_burst_writes(descriptor, write_delay);
      u_dram.delay_read(descriptor, race_delay());
      evict_start = cycle;
      evicting    = 1'b1;
      host_reads.delete();
      fork
        begin
          evict_descriptor(segment, what);
          evicting = 1'b0;
        end
        while (evicting) begin
          host_reads.push_back(cycle);
          expect_marked(segment, 0, burst, $sformatf("%s, during eviction", what));
          host_reads.push_back(cycle);
          expect_line(segment, 3, race_data[3], $sformatf("%s, during eviction", what));
        end
      join
      wait_all();
      repeat (400) @(posedge clk);
      reads_during = 0;
      foreach (host_reads[index])
        if (write_open(descriptor, host_reads[index])) reads_during++;
      $display("race_fill_writeback: %s: %0d host reads of A, %0d while a write-back of A was open, %0d descriptor reads of A since",
               what, host_reads.size(), reads_during,
               issued_between(descriptor, evict_start, cycle));
      $display("  %s", race_traffic(descriptor, evict_start));
      if (reads_during != 0 && issued_between(descriptor, evict_start, cycle) != 0)
        race_reached++;
      race_after(segment, burst, race_mask(RACE_BUS_ERROR), what);
      u_dram.clear_burst_writes();
    end
    race_summary("race_fill_writeback");
  endtask
