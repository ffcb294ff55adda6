// ============================================================================
// mcc_tests_release.svh : release checks where requests meet
// ============================================================================

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_release_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "release_read_age_stall": t_release_read_age(1'b0);
      "release_read_age_order": t_release_read_age(1'b1);
      "release_read_age_flow":  t_release_read_age_flow();
      "release_scrub_promote":  t_release_scrub_promote();
      "release_corr_limit_low": t_release_corr_limit_low();
      "release_scrub_interval": t_release_scrub_interval();
      "release_init_requests":  t_release_init_requests();
      "release_recomp_en_clear": t_release_recomp_en_clear();
      "release_recomp_threshold": t_release_recomp_threshold();
      "release_write_fail_read": t_release_write_fail_read();
      "release_nrr_hold":       t_release_nrr_hold();
      "release_irq_clear":      t_release_irq_clear();
      "release_rh_threshold":   t_release_rh_threshold();
      "release_scrub_stale_desc": t_release_scrub_stale_desc();
      "release_enable_clear":   t_release_enable_clear();
      default:                  found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Downstream commands at the port
  // ==========================================================================

  // AW and its W beat leave together (Interface 2.5), so W data pairs with
  // the AW queue in order.
  bit              rel_watch;
  longint unsigned rel_ar_cycle[$];
  bit [30:0]       rel_ar_burst[$];
  longint unsigned rel_aw_cycle[$];
  bit [30:0]       rel_aw_burst[$];
  bit [511:0]      rel_w_data[$];
  longint unsigned rel_r_cycle[$];
  bit [30:0]       rel_r_burst[$];
  int              rel_ar_id[256][$];

  always @(posedge clk) begin
    if (rst_n && rel_watch) begin
      if (mem_arvalid && mem_arready) begin
        rel_ar_cycle.push_back(cycle);
        rel_ar_burst.push_back(mem_araddr[36:6]);
        rel_ar_id[mem_arid].push_back(rel_ar_burst.size() - 1);
      end
      if (mem_awvalid && mem_awready) begin
        rel_aw_cycle.push_back(cycle);
        rel_aw_burst.push_back(mem_awaddr[36:6]);
      end
      if (mem_wvalid && mem_wready) rel_w_data.push_back(mem_wdata);
      if (mem_rvalid && mem_rready && rel_ar_id[mem_rid].size() != 0) begin
        rel_r_cycle.push_back(cycle);
        rel_r_burst.push_back(rel_ar_burst[rel_ar_id[mem_rid].pop_front()]);
      end
    end
  end

  function automatic void rel_watch_start();
    rel_ar_cycle.delete();
    rel_ar_burst.delete();
    rel_aw_cycle.delete();
    rel_aw_burst.delete();
    rel_w_data.delete();
    rel_r_cycle.delete();
    rel_r_burst.delete();
    foreach (rel_ar_id[id]) rel_ar_id[id].delete();
    rel_watch = 1'b1;
  endfunction

  // First AR of a burst at or after a cycle, -1 when none
  function automatic int rel_first_ar(bit [30:0] burst, longint unsigned from);
    foreach (rel_ar_burst[i])
      if (rel_ar_cycle[i] >= from && rel_ar_burst[i] == burst) return i;
    return -1;
  endfunction

  // ==========================================================================
  // Lines stored raw, one per burst
  // ==========================================================================

  bit [511:0] rel_data[bit [39:0]];
  bit [39:0]  rel_line_of[bit [30:0]];

  task automatic rel_fill_raw(int first_segment, int segments);
    bit [39:0] addr;
    for (int segment = first_segment; segment < first_segment + segments; segment++)
      for (int line = 0; line < 32; line++) begin
        addr           = {29'(segment), 5'(line), 6'd0};
        rel_data[addr] = make_line(7);
        void'(write_line(8'(line), addr, rel_data[addr]));
      end
    wait_all();
  endtask

  // Bursts of the raw lines from the DRAM image, which needs a flush first
  function automatic bit rel_map_bursts();
    int        gran, code;
    bit [30:0] burst;
    rel_line_of.delete();
    foreach (rel_data[addr]) begin
      burst = image_burst(addr, gran, code);
      if (code != 7 || gran != 0 || rel_line_of.exists(burst)) begin
        fail($sformatf("line %010x stored with code %0d at granule %0d of burst %08x", addr, code,
                       gran, burst));
        return 1'b0;
      end
      rel_line_of[burst] = addr;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // A read older than 512 cycles against sustained younger traffic
  // ==========================================================================

  bit         rel_traffic_on;
  bit [39:0]  rel_lines[$];
  mcc_axi_txn rel_issued[$];

  // Reads of rel_lines in turn, one every gap cycles, while rel_traffic_on.
  // A line comes round again only after every other line, so it never has two
  // reads open.
  task automatic rel_traffic(int gap, bit [7:0] shared_id);
    int next = 0;
    while (rel_traffic_on) begin
      if (u_host.reads_out + u_host.ar_queue.size() < TRACKERS + 32) begin
        rel_issued.push_back(read_line(rel_issued.size() % 16 == 15 ? shared_id
                                       : 8'(rel_issued.size() % 8), rel_lines[next]));
        next = (next + 1) % rel_lines.size();
      end
      repeat (gap) @(posedge clk);
    end
  endtask

  // Interface 3.4 serves demand oldest first, and 3.2 returns bursts of one ID
  // in AR order. Read A of a raw line is accepted while the DDR5 controller
  // takes no AR, and younger reads of other raw lines keep arriving, one
  // every 6 cycles, also after the controller takes ARs again 800 cycles
  // later. Every sixteenth younger read has A's ID. A write of A's line
  // follows 100 cycles after A, and a read of that line 50 cycles later.
  //
  // Checks: A completes OKAY with the line as it was before the write and
  // waits more than 512 cycles. Its downstream AR is the first AR of a host
  // read after the controller takes ARs again, and every younger read of A's
  // ID returns after A. The later read returns the written line. With
  // order_all (release_read_age_order) the reads that waited at the release
  // must also be issued in the order in which they were accepted.
  task automatic t_release_read_age(bit order_all);
    localparam int SEGMENTS = 32;
    localparam int STALL    = 800;
    localparam int AFTER    = 600;
    localparam int GAP      = 6;
    localparam int SETTLED  = 100;
    localparam bit [7:0] OLD_ID = 8'h55;
    bit [39:0]       old_addr = {29'(SEGMENTS + 8), 5'd3, 6'd0};
    bit [511:0]      new_data = make_line(7);
    mcc_axi_txn      waited[$];
    mcc_axi_txn      old_read, later_write, later_read;
    longint unsigned release_cycle, wait_cycles;
    int              old_index, index, before_old = 0, inversions = 0;
    int              issue_at[$];
    int              gran, code;
    bit [30:0]       old_burst;

    init_block(256, 2048);
    rel_fill_raw(0, SEGMENTS);
    rel_data[old_addr] = make_line(7);
    void'(write_line(8'h01, old_addr, rel_data[old_addr]));
    wait_all();
    flush_block();
    if (!rel_map_bursts()) return;
    old_burst = image_burst(old_addr, gran, code);
    rel_lines.delete();
    rel_issued.delete();
    foreach (rel_data[addr]) if (addr != old_addr) rel_lines.push_back(addr);
    rel_lines.shuffle();

    // the controller takes no AR while A and the younger reads arrive
    rel_watch_start();
    u_dram.ar_stall_pct = 100;
    repeat (4) @(posedge clk);
    old_read = read_line(OLD_ID, old_addr);
    while (!old_read.addr_done) @(posedge clk);
    rel_traffic_on = 1'b1;
    fork
      rel_traffic(GAP, OLD_ID);
    join_none
    repeat (100) @(posedge clk);
    later_write = write_line(8'h77, old_addr, new_data);
    repeat (50) @(posedge clk);
    later_read = read_line(8'h78, old_addr);
    repeat (STALL - 150) @(posedge clk);
    release_cycle = cycle;
    u_dram.ar_stall_pct = 0;
    repeat (AFTER) @(posedge clk);
    rel_traffic_on = 1'b0;
    wait_all();

    // A itself
    wait_cycles = old_read.t_done - old_read.t_addr;
    $display("release_read_age: read accepted at %0d waited %0d cycles, %0d younger reads",
             old_read.t_addr, wait_cycles, rel_issued.size());
    note($sformatf("RELEASEAGE %0d %0d %0d", cycle, wait_cycles, rel_issued.size()));
    if (!old_read.done || old_read.resp[0] != RESP_OKAY)
      fail("the old read did not complete OKAY");
    else if (old_read.data[0] != rel_data[old_addr])
      fail("the old read returned other data than the line before the later write");
    if (wait_cycles <= 512) fail($sformatf("the old read waited only %0d cycles", wait_cycles));
    if (later_read.done && later_read.data[0] != new_data)
      fail("the read after the write of the old line did not return the written line");

    // A's AR comes before the AR of every younger read
    old_index = rel_first_ar(old_burst, release_cycle);
    if (old_index < 0) begin
      fail("no downstream AR of the old read's burst after the controller took ARs again");
      return;
    end
    for (int i = 0; i < old_index; i++)
      if (rel_ar_cycle[i] >= release_cycle && rel_line_of.exists(rel_ar_burst[i])) before_old++;
    figure("younger host reads issued downstream before a read 800 cycles older",
           real'(before_old), "reads", "0", before_old == 0);

    // reads that waited at the release leave in the order they were accepted
    foreach (rel_issued[i])
      if (rel_issued[i].addr_done && rel_issued[i].t_addr + SETTLED < release_cycle)
        waited.push_back(rel_issued[i]);
    foreach (waited[i]) begin
      bit [30:0] burst = image_burst(waited[i].addr, gran, code);
      index = rel_first_ar(burst, release_cycle);
      if (index < 0) fail($sformatf("no downstream AR for the read of %010x", waited[i].addr));
      issue_at.push_back(index < 0 ? rel_ar_cycle.size() : index);
    end
    foreach (waited[j])
      for (int i = 0; i < j; i++)
        if (issue_at[i] > issue_at[j]) begin
          inversions++;
          $display("%s", $sformatf({"release_read_age: read %0d of %010x accepted at %0d issued",
                   " at %0d, before read %0d accepted at %0d and issued at %0d"}, waited[j].number,
                   waited[j].addr, waited[j].t_addr, rel_ar_cycle[issue_at[j]], waited[i].number,
                   waited[i].t_addr, rel_ar_cycle[issue_at[i]]));
          break;
        end
    $display("release_read_age: %0d reads waited at the release, %0d issued out of age order",
             waited.size(), inversions);
    if (waited.size() < 64) fail($sformatf("only %0d reads waited at the release", waited.size()));
    if (order_all)
      figure("waiting reads issued out of age order", real'(inversions), "reads", "0",
             inversions == 0);

    // younger reads of A's ID return after A
    foreach (rel_issued[i])
      if (rel_issued[i].id == OLD_ID && rel_issued[i].done && rel_issued[i].t_first <= old_read.t_done)
        fail($sformatf("read %0d of ID %02x returned at %0d, before the older read's end at %0d",
                       rel_issued[i].number, OLD_ID, rel_issued[i].t_first, old_read.t_done));
    rel_watch = 1'b0;
  endtask

  // Interface 3.4 serves demand oldest first. Read A of a raw line misses the
  // descriptor cache, and the DDR5 model returns its descriptor fill 1,600
  // cycles late, while younger reads of cached raw lines keep 128 slots busy
  // and the controller takes only about one AR in two, so demand commands
  // queue at the port all the time and several hundred younger requests
  // come and go while A waits. Every sixteenth younger read has A's ID.
  //
  // Checks: A completes OKAY with its line after more than 512 cycles and
  // more than 512 younger reads. Once its fill has returned and 64 cycles
  // have passed for the replay, no younger read is issued downstream before
  // A's data read, and younger reads of A's ID return after A.
  task automatic t_release_read_age_flow();
    localparam int SETS     = `MCC_DESC_ENTRIES / 8;
    localparam int SEGMENTS = 32;
    localparam int OLD_SEG  = SEGMENTS + 8;
    localparam int DELAY    = 1_600;
    localparam int REPLAY   = 64;
    localparam bit [7:0] OLD_ID = 8'h55;
    bit [39:0]       old_addr = {29'(OLD_SEG), 5'd3, 6'd0};
    bit [30:0]       old_burst;
    bit [30:0]       desc_burst = DESC_BASE[36:6] + 31'(OLD_SEG);
    mcc_axi_txn      old_read;
    longint unsigned fill_cycle = 0, wait_cycles;
    int              old_index, ahead = 0, passed_by = 0, queued = 0, gran, code;

    init_block(SETS * 9 + OLD_SEG + 1, 2048);
    rel_fill_raw(0, SEGMENTS);
    rel_data[old_addr] = make_line(7);
    void'(write_line(8'h01, old_addr, rel_data[old_addr]));
    wait_all();
    flush_block();
    if (!rel_map_bursts()) return;
    old_burst = image_burst(old_addr, gran, code);

    // eight set-mates push A's descriptor out of the cache
    for (int mate = 1; mate <= 8; mate++)
      void'(read_line(8'(mate), {29'(OLD_SEG + SETS * mate), 5'd0, 6'd0}));
    wait_all();

    rel_lines.delete();
    rel_issued.delete();
    foreach (rel_data[addr]) if (addr != old_addr) rel_lines.push_back(addr);
    rel_lines.shuffle();
    rel_watch_start();
    u_dram.delay_read(desc_burst, DELAY);
    u_dram.ar_stall_pct = 50;
    rel_traffic_on = 1'b1;
    fork
      rel_traffic(1, OLD_ID);
    join_none
    repeat (300) @(posedge clk);
    old_read = read_line(OLD_ID, old_addr);
    u_host.wait_txn(old_read);
    repeat (300) @(posedge clk);
    rel_traffic_on = 1'b0;
    wait_all();
    u_dram.ar_stall_pct = 0;
    rel_watch = 1'b0;

    wait_cycles = old_read.t_done - old_read.t_addr;
    foreach (rel_issued[i])
      if (rel_issued[i].addr_done && rel_issued[i].t_addr > old_read.t_addr
          && rel_issued[i].t_addr < old_read.t_done)
        passed_by++;
    foreach (rel_r_burst[i])
      if (fill_cycle == 0 && rel_r_burst[i] == desc_burst && rel_r_cycle[i] > old_read.t_addr)
        fill_cycle = rel_r_cycle[i];
    old_index = rel_first_ar(old_burst, old_read.t_addr);
    $display("%s", $sformatf({"release_read_age_flow: read waited %0d cycles while %0d younger",
             " reads were accepted, fill back at %0d, data read issued at %0d"}, wait_cycles,
             passed_by, fill_cycle, old_index < 0 ? 0 : rel_ar_cycle[old_index]));
    note($sformatf("RELEASEFLOW %0d %0d %0d", cycle, wait_cycles, passed_by));
    if (!old_read.done || old_read.resp[0] != RESP_OKAY || old_read.data[0] != rel_data[old_addr])
      fail("the old read did not return its line OKAY");
    if (wait_cycles <= 512 || passed_by <= 512)
      fail($sformatf("the old read waited %0d cycles and %0d younger reads, not over 512 of each",
                     wait_cycles, passed_by));
    if (fill_cycle == 0 || old_index < 0) begin
      fail("no late descriptor fill or no data read of the old read's burst after it");
      return;
    end
    for (int i = 0; i < old_index; i++)
      if (rel_ar_cycle[i] > fill_cycle + REPLAY && rel_line_of.exists(rel_ar_burst[i])) ahead++;
    // younger reads accepted before A's data read and issued after it
    foreach (rel_issued[i])
      if (rel_issued[i].addr_done && rel_issued[i].t_addr > old_read.t_addr
          && rel_issued[i].t_addr < rel_ar_cycle[old_index]
          && rel_first_ar(image_burst(rel_issued[i].addr, gran, code), rel_issued[i].t_addr)
             > old_index)
        queued++;
    $display("release_read_age_flow: %0d younger reads waited to be issued when A's data read left",
             queued);
    if (queued < 8) fail($sformatf("only %0d younger reads waited with the old read", queued));
    figure("younger host reads issued after the replay time and before a read older than 512 cycles",
           real'(ahead), "reads", "0", ahead == 0);
    foreach (rel_issued[i])
      if (rel_issued[i].id == OLD_ID && rel_issued[i].done && rel_issued[i].t_addr > old_read.t_addr
          && rel_issued[i].t_first <= old_read.t_done)
        fail($sformatf("read %0d of ID %02x returned at %0d, before the older read's end at %0d",
                       rel_issued[i].number, OLD_ID, rel_issued[i].t_first, old_read.t_done));
  endtask

  // ==========================================================================
  // A host write that waits on a scrub rewrite of its burst
  // ==========================================================================

  // Interface 3.4 issues a scrub rewrite of a burst that a request writes as
  // demand traffic at the request's age, commands already queued included,
  // and 3.3 leaves the order of the request and the rewrite free. Segment 0
  // holds raw lines 0 to 7, one per burst, and segments 1 to 8 raw lines for
  // younger reads. In each trial one device of line t's burst reads wrong, so
  // the scrubber's read of it is corrected and asks for a rewrite. As that
  // read returns, the DDR5 controller stops taking ARs. A full-line write of
  // line t follows 20 to 80 cycles later, then 24 younger reads of segments
  // 1 to 8, and 300 cycles after the write the controller takes ARs again.
  //
  // The trial reaches the case when the rewrite holds the burst before the
  // write: the first downstream write of the burst after the host write's AW
  // carries the old line unchanged, after a read of the burst. In such a
  // trial that read is issued before every younger host read, the host write
  // completes OKAY and the line reads back as written. Promotion is what puts
  // it first: as background work it would get one slot in eight and follow
  // seven younger reads.
  task automatic t_release_scrub_promote();
    localparam int TRIALS  = 4;
    localparam int YOUNGER = 24;
    localparam int HOLD    = 300;
    localparam int LIMIT   = 20_000;
    bit [39:0]       addr;
    bit [30:0]       burst;
    bit [511:0]      new_data, data;
    bit [1:0]        resp;
    bit [39:0]       younger_lines[$];
    mcc_axi_txn      host_write;
    int unsigned     reads_before;
    longint unsigned start, release_cycle;
    int              reread, rewrite, ahead, others, next = 0, reached = 0, gran, code;

    init_block(64, 1024);
    u_lite.wr(REG_CORR_LIMIT, 32'hffff);
    rel_fill_raw(0, 9);
    flush_block();
    if (!rel_map_bursts()) return;
    for (int segment = 1; segment < 9; segment++)
      for (int line = 0; line < 32; line++) younger_lines.push_back({29'(segment), 5'(line), 6'd0});
    younger_lines.shuffle();

    u_lite.wr(REG_SCRUB_INTERVAL, 8);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    for (int trial = 0; trial < TRIALS; trial++) begin
      addr  = {29'd0, 5'(trial), 6'd0};
      burst = image_burst(addr, gran, code);
      reads_before = u_dram.reads_of(burst);
      u_dram.add_burst_fault(burst, 3, u_dram.FAULT_DEVICE, '0, 1'b1, 0);

      // the scrubber's corrected read of the burst
      start = cycle;
      while (u_dram.reads_of(burst) == reads_before && cycle - start < LIMIT) @(posedge clk);
      if (u_dram.reads_of(burst) == reads_before) begin
        fail($sformatf("no scrub read of burst %08x within %0d cycles", burst, LIMIT));
        break;
      end
      u_dram.ar_stall_pct = 100;
      rel_watch_start();
      repeat (20 * (trial + 1)) @(posedge clk);
      new_data   = make_line(7);
      host_write = write_line(8'h40 + 8'(trial), addr, new_data);
      while (!host_write.addr_done) @(posedge clk);
      repeat (16) @(posedge clk);
      for (int i = 0; i < YOUNGER; i++) begin
        void'(read_line(8'(i % 8), younger_lines[next]));
        next = (next + 1) % younger_lines.size();
        repeat (4) @(posedge clk);
      end
      while (cycle < host_write.t_addr + HOLD) @(posedge clk);
      release_cycle = cycle;
      u_dram.ar_stall_pct = 0;
      u_host.wait_txn(host_write);
      wait_all();
      u_dram.clear_faults();
      rel_watch = 1'b0;

      // the first write of the burst after the AW, and the read of the burst before it
      rewrite = -1;
      foreach (rel_aw_burst[i])
        if (rewrite < 0 && rel_aw_burst[i] == burst && rel_aw_cycle[i] > host_write.t_addr)
          rewrite = i;
      reread = rel_first_ar(burst, release_cycle);
      if (host_write.resp[0] != RESP_OKAY) fail($sformatf("trial %0d: write answered %0d", trial,
                                                           host_write.resp[0]));
      if (rewrite < 0 || reread < 0) begin
        fail($sformatf("trial %0d: no downstream write or read of burst %08x after the host write",
                       trial, burst));
        continue;
      end
      if (rel_w_data[rewrite] != rel_data[addr] || rel_ar_cycle[reread] > rel_aw_cycle[rewrite]) begin
        $display("release_scrub_promote: trial %0d, the host write took burst %08x first", trial,
                 burst);
        rel_data[addr] = new_data;
        continue;
      end
      reached++;
      ahead = 0;
      others = 0;
      for (int i = 0; i < reread; i++)
        if (rel_ar_cycle[i] >= release_cycle) begin
          if (rel_line_of.exists(rel_ar_burst[i]) && rel_line_of[rel_ar_burst[i]][39:11] != 0)
            ahead++;
          else
            others++;
        end
      $display("%s", $sformatf({"release_scrub_promote: trial %0d, rewrite of burst %08x read",
               " again at %0d, after %0d younger host reads and %0d other reads, host write done",
               " %0d cycles after its AW"}, trial, burst, rel_ar_cycle[reread], ahead, others,
               host_write.t_done - host_write.t_addr));
      note($sformatf("RELEASESCRUB %0d %0d %08x %0d", cycle, trial, burst, ahead));
      if (ahead != 0)
        fail($sformatf({"trial %0d: %0d younger host reads issued before the rewrite that the",
                        " older write waits on"}, trial, ahead));
      rel_data[addr] = new_data;
    end

    set_ctrl(1 << CTRL_ENABLE_LSB);
    for (int trial = 0; trial < TRIALS; trial++) begin
      addr = {29'd0, 5'(trial), 6'd0};
      read_wait(addr, data, resp);
      if (resp != RESP_OKAY || data != rel_data[addr])
        fail($sformatf("line %010x reads back %0d with other data than written", addr, resp));
    end
    $display("release_scrub_promote: %0d of %0d trials had the write wait on the rewrite",
             reached, TRIALS);
    if (reached == 0) fail("no host write waited on a scrub rewrite of its burst");
  endtask

  // ==========================================================================
  // CORR_LIMIT written at or below a device's count
  // ==========================================================================

  // Corrected reads of one burst with a failing device, then CORR_LIMIT at or
  // below the device's count
  task automatic rel_corrected_reads(bit [39:0] addr, int count);
    bit [511:0] data;
    bit [1:0]   resp;
    for (int i = 0; i < count; i++) begin
      read_wait(addr, data, resp);
      if (resp != RESP_OKAY || data != rel_data[addr])
        fail($sformatf("corrected read of %010x answered %0d or with other data", addr, resp));
    end
  endtask

  task automatic rel_check_failed(int device, bit want, int want_count, string when);
    bit [31:0] failed_lo, failed_hi, status, count;
    read_reg(REG_FAILED_LO, failed_lo);
    read_reg(REG_FAILED_HI, failed_hi);
    read_reg(REG_IRQ_STATUS, status);
    read_reg(12'(REG_DEV_CORR + 4 * device), count);
    if ({failed_hi[7:0], failed_lo}[device] != want)
      fail($sformatf("%s: device %0d %s failed (FAILED %02x%08x)", when, device,
                     want ? "not marked" : "marked", failed_hi[7:0], failed_lo));
    if (status[IRQ_STATUS_DEV_FAILED_LSB] != want)
      fail($sformatf("%s: DEV_FAILED interrupt status %0d", when,
                     status[IRQ_STATUS_DEV_FAILED_LSB]));
    if (count != want_count)
      fail($sformatf("%s: DEV_CORR[%0d] reads %0d, expected %0d", when, device, count,
                     want_count));
  endtask

  // Interface 5.3: CORR_LIMIT written at or below a device's count marks the
  // device failed at its next corrected burst. Device 3 of line 0's burst
  // reads wrong, and six reads correct it. CORR_LIMIT is then written to 4,
  // below the count: the device stays unmarked, with DEV_CORR at 6 and no
  // DEV_FAILED interrupt, 200 cycles later, and the next corrected read marks
  // it. Device 5 of line 1's burst, on the other subchannel, is corrected
  // three times under a limit of 10, and CORR_LIMIT is written to 3, equal
  // to its count, with the same checks. Every read returns its line OKAY,
  // and the log holds a DEV_FAILED record for each device directly after
  // the CORRECTED record of the burst that marked it.
  task automatic t_release_corr_limit_low();
    bit [39:0]          addr_a = {29'd0, 5'd0, 6'd0};
    bit [39:0]          addr_b = {29'd0, 5'd1, 6'd0};
    bit [30:0]          burst_a, burst_b;
    mcc_pkg::dram_loc_t loc_a, loc_b;
    int                 device_a, device_b, records, gran, code, found;
    init_block(64, 256);
    rel_fill_raw(0, 1);
    flush_block();
    if (!rel_map_bursts()) return;
    burst_a  = image_burst(addr_a, gran, code);
    burst_b  = image_burst(addr_b, gran, code);
    loc_a    = mcc_pkg::dram_decode({burst_a, 6'd0});
    loc_b    = mcc_pkg::dram_decode({burst_b, 6'd0});
    device_a = 20 * loc_a.subch + 10 * loc_a.rank + 3;
    device_b = 20 * loc_b.subch + 10 * loc_b.rank + 5;
    if (loc_a.subch == loc_b.subch) fail("lines 0 and 1 share a subchannel");
    u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
    log_kinds.delete();
    log_drams.delete();

    // below the count
    u_dram.add_burst_fault(burst_a, 3, u_dram.FAULT_DEVICE, '0, 1'b1, 0);
    rel_corrected_reads(addr_a, 6);
    rel_check_failed(device_a, 1'b0, 6, "six corrections under the reset limit");
    u_lite.wr(REG_CORR_LIMIT, 4);
    repeat (200) @(posedge clk);
    rel_check_failed(device_a, 1'b0, 6, "limit written to 4 below a count of 6");
    rel_corrected_reads(addr_a, 1);
    rel_check_failed(device_a, 1'b1, 7, "next corrected burst after the limit of 4");
    u_dram.clear_faults();

    // equal to the count
    u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
    u_lite.wr(REG_CORR_LIMIT, 10);
    u_dram.add_burst_fault(burst_b, 5, u_dram.FAULT_DEVICE, '0, 1'b1, 0);
    rel_corrected_reads(addr_b, 3);
    rel_check_failed(device_b, 1'b0, 3, "three corrections under a limit of 10");
    u_lite.wr(REG_CORR_LIMIT, 3);
    repeat (200) @(posedge clk);
    rel_check_failed(device_b, 1'b0, 3, "limit written to 3, equal to the count");
    rel_corrected_reads(addr_b, 1);
    rel_check_failed(device_b, 1'b1, 4, "next corrected burst after the limit of 3");
    u_dram.clear_faults();

    // a DEV_FAILED record directly after the CORRECTED record of the marking burst
    drain_error_log(records);
    found = 0;
    foreach (log_kinds[i])
      if (log_kinds[i][3:0] == 4'd9) begin
        if (i == 0 || log_kinds[i - 1][3:0] != 4'd1 || log_kinds[i - 1][10:8] != 3'd0
            || log_drams[i - 1] != log_drams[i]
            || log_kinds[i][21:16] != log_kinds[i - 1][21:16])
          fail($sformatf("DEV_FAILED record %0d does not follow the CORRECTED record of its burst",
                         i));
        if (log_kinds[i][21:16] == 6'(device_a) && log_drams[i] == {burst_a, 6'd0}) found++;
        if (log_kinds[i][21:16] == 6'(device_b) && log_drams[i] == {burst_b, 6'd0}) found++;
      end
    if (found != 2) fail($sformatf("%0d of 2 DEV_FAILED records name the device and burst", found));
    $display("release_corr_limit_low: devices %0d and %0d marked at the next corrected burst, %0d records",
             device_a, device_b, records);
  endtask

  // ==========================================================================
  // SCRUB_INTERVAL changed during a wait
  // ==========================================================================

  // Next downstream AR after a cycle, with a bound; 0 when none
  task automatic rel_next_ar(longint unsigned after, int limit, output longint unsigned at);
    longint unsigned start = cycle;
    at = 0;
    while (at == 0 && cycle - start < limit) begin
      @(posedge clk);
      foreach (rel_ar_cycle[i])
        if (rel_ar_cycle[i] > after) begin
          at = rel_ar_cycle[i];
          break;
        end
    end
  endtask

  // Interface 5.3: a new SCRUB_INTERVAL applies to the wait in progress,
  // counted from the last scrub read, and 6.5 allows at most one read every
  // SCRUB_INTERVAL cycles. With no host traffic every downstream AR is a
  // scrub read. The test takes the spacing s of two reads at an interval of
  // 3,000 and expects s - 3,000 extra cycles after every interval below.
  // A shorter value written 200 cycles into a wait of 3,000 gives the next
  // read at 600 from the last. A value of 200 written 400 cycles into a wait
  // of 600 gives the next read at once, within 8 cycles of the write's
  // response, and not before 200. A longer value of 5,000 written 100
  // cycles into a wait of 200 holds the next read to 5,000.
  task automatic t_release_scrub_interval();
    localparam int SLACK = 8;
    longint unsigned t0, t1, t2, t3, written;
    int              extra;
    init_block(16, 256);
    rel_fill_raw(0, 2);
    flush_block();
    u_lite.wr(REG_SCRUB_INTERVAL, 3_000);
    rel_watch_start();
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    rel_next_ar(cycle, 10_000, t0);
    rel_next_ar(t0, 10_000, t1);
    extra = int'(t1 - t0) - 3_000;
    $display("release_scrub_interval: reads %0d cycles apart at an interval of 3,000", t1 - t0);
    if (t0 == 0 || t1 == 0 || extra < 0 || extra > SLACK) begin
      fail($sformatf("scrub reads %0d cycles apart at an interval of 3,000", t1 - t0));
      return;
    end

    // shorter, before it has passed
    while (cycle < t1 + 200) @(posedge clk);
    u_lite.wr(REG_SCRUB_INTERVAL, 600);
    rel_next_ar(t1, 4_000, t2);
    $display("release_scrub_interval: 600 written 200 cycles in, next read after %0d", t2 - t1);
    if (t2 == 0 || t2 - t1 != 600 + extra)
      fail($sformatf("next read %0d cycles after the last with 600 written 200 cycles in, expected %0d",
                     t2 - t1, 600 + extra));

    // shorter, after it has passed
    while (cycle < t2 + 400) @(posedge clk);
    u_lite.wr(REG_SCRUB_INTERVAL, 200);
    written = cycle;
    rel_next_ar(t2, 2_000, t3);
    $display("release_scrub_interval: 200 written 400 cycles in, next read %0d cycles after the last, %0d after the write",
             t3 - t2, longint'(t3) - longint'(written));
    if (t3 == 0 || t3 - t2 < 200 || t3 > written + SLACK)
      fail($sformatf("next read %0d cycles after the last and at %0d with 200 written at %0d",
                     t3 - t2, t3, written));

    // longer, before the old one has passed
    rel_next_ar(t3, 1_000, t0);
    if (t0 == 0 || t0 - t3 != 200 + extra) fail($sformatf("reads %0d cycles apart at 200", t0 - t3));
    while (cycle < t0 + 100) @(posedge clk);
    u_lite.wr(REG_SCRUB_INTERVAL, 5_000);
    rel_next_ar(t0, 8_000, t1);
    $display("release_scrub_interval: 5,000 written 100 cycles into 200, next read after %0d",
             t1 - t0);
    if (t1 == 0 || t1 - t0 != 5_000 + extra)
      fail($sformatf("next read %0d cycles after the last with 5,000 written, expected %0d",
                     t1 - t0, 5_000 + extra));
    set_ctrl(1 << CTRL_ENABLE_LSB);
    rel_watch = 1'b0;
  endtask

  // ==========================================================================
  // Requests during init
  // ==========================================================================

  // Interface 3.3 and 8: a request during init is accepted and answered
  // SLVERR without a DRAM access. After lines of segments 0 to 3 are written,
  // init runs again over 2,048 segments. While STATUS shows INIT_BUSY, a
  // read and a write of those lines are issued at a time, and each pair
  // whose responses come back before a STATUS read that still shows
  // INIT_BUSY must be SLVERR. No downstream command of the init run may touch
  // the chunk range, and after init the lines read zero.
  task automatic t_release_init_requests();
    bit [31:0]       status, value;
    bit [39:0]       addr;
    bit [511:0]      data;
    bit [1:0]        resp;
    bit [27:0]       chunk;
    mcc_axi_txn      reads[$];
    mcc_axi_txn      writes[$];
    mcc_axi_txn      read_txn, write_txn;
    int              checked = 0, touched = 0;
    init_block(64, 256);
    rel_fill_raw(0, 4);
    u_lite.poll(REG_STATUS, 1 << STATUS_IDLE_LSB, 1 << STATUS_IDLE_LSB, 10_000, value);

    configure(2048, 256);
    rel_watch_start();
    note($sformatf("INIT %0d", cycle));
    set_ctrl(1 << CTRL_INIT_LSB);
    read_reg(REG_STATUS, status);
    while (status[STATUS_INIT_BUSY_LSB]) begin
      addr      = {29'($urandom_range(3)), 5'($urandom_range(31)), 6'd0};
      read_txn  = read_line(8'($urandom_range(15)), addr);
      write_txn = write_line(8'($urandom_range(15)), addr, make_line(7));
      u_host.wait_txn(read_txn);
      u_host.wait_txn(write_txn);
      read_reg(REG_STATUS, status);
      if (status[STATUS_INIT_BUSY_LSB]) begin
        checked++;
        if (read_txn.resp[0] != RESP_SLVERR || write_txn.resp[0] != RESP_SLVERR)
          fail($sformatf("read and write of %010x during init answered %0d and %0d", addr,
                         read_txn.resp[0], write_txn.resp[0]));
      end
    end
    note($sformatf("INITDONE %0d", cycle));
    block_ready = status[STATUS_INIT_DONE_LSB];
    if (!block_ready) fail("init did not complete");
    rel_watch = 1'b0;
    foreach (rel_ar_burst[i]) begin
      chunk = rel_ar_burst[i][30:3];
      if (chunk >= CHUNK_FIRST && chunk < CHUNK_FIRST + 256) touched++;
    end
    foreach (rel_aw_burst[i]) begin
      chunk = rel_aw_burst[i][30:3];
      if (chunk >= CHUNK_FIRST && chunk < CHUNK_FIRST + 256) touched++;
    end
    $display("release_init_requests: %0d read and write pairs answered during init, %0d chunk accesses",
             checked, touched);
    if (checked < 4) fail($sformatf("only %0d request pairs were answered during init", checked));
    if (touched != 0) fail($sformatf("%0d downstream commands of the chunk range during init", touched));
    u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
    set_ctrl(1 << CTRL_ENABLE_LSB);
    for (int segment = 0; segment < 4; segment++) begin
      read_wait({29'(segment), 5'd7, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != '0)
        fail($sformatf("line 7 of segment %0d reads %0d and not zero after init", segment, resp));
    end
  endtask

  // ==========================================================================
  // Threshold recompaction against register writes
  // ==========================================================================

  localparam int REL_RECOMP_SEG = 2;

  // Segment 2 holds raw lines 0 to 5 at granules 0 to 47, and zero writes of
  // lines 1 to 3 leave 24 holes below its tail of 48, so it becomes a
  // candidate at the reset threshold of 16 while RECOMP_EN is clear.
  task automatic rel_recomp_setup(output bit [30:0] bursts[6]);
    bit [39:0] addr;
    int        gran, code;
    init_block(64, 256);
    rel_data.delete();
    for (int line = 0; line < 6; line++) begin
      addr           = {29'(REL_RECOMP_SEG), 5'(line), 6'd0};
      rel_data[addr] = make_line(7);
      void'(write_line(8'(line), addr, rel_data[addr]));
    end
    wait_all();
    flush_block();
    if (!rel_map_bursts()) return;
    for (int line = 0; line < 6; line++)
      bursts[line] = image_burst({29'(REL_RECOMP_SEG), 5'(line), 6'd0}, gran, code);
    for (int line = 1; line <= 3; line++) begin
      addr           = {29'(REL_RECOMP_SEG), 5'(line), 6'd0};
      rel_data[addr] = '0;
      void'(write_line(8'(line), addr, '0));
    end
    wait_all();
  endtask

  function automatic int unsigned rel_burst_writes(bit [30:0] bursts[6]);
    int unsigned total = 0;
    foreach (bursts[i]) total += u_dram.writes_of(bursts[i]);
    return total;
  endfunction

  // Wait for a repack of segment 2 to write its bursts, or give up
  task automatic rel_wait_repack(bit [30:0] bursts[6], int unsigned writes_before, int limit,
                                 output bit seen);
    longint unsigned start = cycle;
    seen = 1'b0;
    while (!seen && cycle - start < limit) begin
      @(posedge clk);
      seen = rel_burst_writes(bursts) != writes_before;
    end
  endtask

  task automatic rel_check_segment(int tail, string when);
    bit [511:0] data;
    bit [1:0]   resp;
    bit [39:0]  addr;
    flush_block();
    if (image_desc(29'(REL_RECOMP_SEG)).tail != 9'(tail))
      fail($sformatf("%s: segment 2 stored with tail %0d, expected %0d", when,
                     image_desc(29'(REL_RECOMP_SEG)).tail, tail));
    foreach (rel_data[a]) begin
      addr = a;
      if (addr[39:11] != REL_RECOMP_SEG) continue;
      read_wait(addr, data, resp);
      if (resp != RESP_OKAY || data != rel_data[addr])
        fail($sformatf("%s: line %010x reads %0d with other data", when, addr, resp));
    end
  endtask

  // Interface 5.3: clearing RECOMP_EN lets a threshold recompaction that
  // holds its segment run to its end, and sends one that still waits for its
  // segment back to the held candidates. 4.4 recompacts a candidate only
  // when no host request is in flight on it. Segment 2, with raw lines 0,
  // 4 and 5 and 24 holes below a tail of 48, is a candidate. A read of line 0
  // whose data the DDR5 model returns 3,000 cycles late keeps a request in
  // flight on it while RECOMP_EN is set and cleared 500 cycles later. No
  // burst of the segment is written until 3,000 cycles after the read has
  // completed, and the stored tail is still 48. RECOMP_EN set again repacks
  // it within 10,000 cycles to a tail of 24, and every line reads back.
  task automatic t_release_recomp_en_clear();
    bit [30:0]   bursts[6];
    int unsigned writes_before;
    mcc_axi_txn  busy;
    bit          seen;
    longint unsigned cleared;
    rel_recomp_setup(bursts);
    rel_check_segment(48, "candidate before RECOMP_EN");
    writes_before = rel_burst_writes(bursts);

    u_dram.delay_read(bursts[0], 3_000);
    busy = read_line(8'h20, {29'(REL_RECOMP_SEG), 5'd0, 6'd0});
    while (!busy.addr_done) @(posedge clk);
    repeat (100) @(posedge clk);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    repeat (500) @(posedge clk);
    set_ctrl(1 << CTRL_ENABLE_LSB);
    cleared = cycle;
    if (busy.done) fail("the read of segment 2 completed before RECOMP_EN was cleared");
    u_host.wait_txn(busy);
    rel_wait_repack(bursts, writes_before, 3_000, seen);
    $display("release_recomp_en_clear: RECOMP_EN cleared at %0d, read done at %0d, repack %s",
             cleared, busy.t_done, seen ? "seen" : "not seen");
    if (seen) fail("segment 2 was repacked after RECOMP_EN had been cleared");
    rel_check_segment(48, "after RECOMP_EN was cleared");

    writes_before = rel_burst_writes(bursts);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    rel_wait_repack(bursts, writes_before, 10_000, seen);
    if (!seen) fail("the held candidate was not repacked once RECOMP_EN was set again");
    repeat (1_000) @(posedge clk);
    set_ctrl(1 << CTRL_ENABLE_LSB);
    rel_check_segment(24, "after RECOMP_EN was set again");
  endtask

  // Interface 5.3: a new RECOMP_THRESHOLD applies to later descriptor updates
  // and to every threshold recompaction that has not yet read its segment,
  // which leaves a segment whose holes are below the new value as it is.
  // Segment 2 is a candidate with 24 holes at the threshold of 16, and
  // RECOMP_THRESHOLD is raised to 32 before RECOMP_EN is set: no burst of the
  // segment is written in 5,000 cycles and the stored tail stays 48. The
  // threshold is then lowered to 8 with no update of the segment, which
  // again leaves it as it is for 5,000 cycles. A zero write of line 5, an
  // update that leaves 32 holes, then gets it repacked within 10,000 cycles to
  // a tail of 16, and every line reads back.
  task automatic t_release_recomp_threshold();
    bit [30:0]   bursts[6];
    int unsigned writes_before;
    bit          seen;
    bit [39:0]   addr = {29'(REL_RECOMP_SEG), 5'd5, 6'd0};
    rel_recomp_setup(bursts);
    rel_check_segment(48, "candidate at the reset threshold");
    writes_before = rel_burst_writes(bursts);

    u_lite.wr(REG_RECOMP_THRESHOLD, 32);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    rel_wait_repack(bursts, writes_before, 5_000, seen);
    if (seen) fail("segment 2 was repacked with 24 holes after the threshold was raised to 32");
    rel_check_segment(48, "after the threshold was raised to 32");

    writes_before = rel_burst_writes(bursts);
    u_lite.wr(REG_RECOMP_THRESHOLD, 8);
    rel_wait_repack(bursts, writes_before, 5_000, seen);
    if (seen) fail("segment 2 was repacked after the threshold was lowered, with no update");
    rel_check_segment(48, "after the threshold was lowered to 8");

    writes_before = rel_burst_writes(bursts);
    rel_data[addr] = '0;
    void'(write_line(8'h05, addr, '0));
    wait_all();
    rel_wait_repack(bursts, writes_before, 10_000, seen);
    $display("release_recomp_threshold: repack after the zero write of line 5 %s",
             seen ? "seen" : "not seen");
    if (!seen) fail("segment 2 was not repacked after an update left 32 holes against 8");
    repeat (1_000) @(posedge clk);
    set_ctrl(1 << CTRL_ENABLE_LSB);
    rel_check_segment(16, "after the update at a threshold of 8");
  endtask

  // ==========================================================================
  // A write that fails after a read took its data
  // ==========================================================================

  // Interface 3.3: when a write fails after a read took its data, the read
  // has returned the written data with OKAY and the write's B is SLVERR.
  // Section 8 gives SLVERR for a write whose downstream B is an error, with
  // DS_RESP records of sources 0 and 1. In each of four trials a raw line is
  // written again at the same size, so it keeps its burst, while the DDR5
  // model answers writes after 300 cycles and the burst's next write with
  // SLVERR. A read of the line follows 20 cycles after the write's AW. The
  // read must return the new line OKAY before the write's B, the write must
  // get SLVERR, and the log must hold both DS_RESP records of the burst.
  task automatic t_release_write_fail_read();
    localparam int TRIALS = 4;
    bit [39:0]   addr;
    bit [30:0]   burst;
    bit [511:0]  new_data;
    mcc_axi_txn  write_txn, read_txn;
    int          gran, code, records, reached = 0;
    init_block(64, 256);
    rel_fill_raw(0, 1);
    flush_block();
    if (!rel_map_bursts()) return;
    u_dram.slow_writes(300);
    for (int trial = 0; trial < TRIALS; trial++) begin
      addr     = {29'd0, 5'(4 * trial + 1), 6'd0};
      burst    = image_burst(addr, gran, code);
      new_data = make_line(7);
      u_dram.add_bus_error(burst, 1'b1, RESP_SLVERR, 1);
      write_txn = write_line(8'h30, addr, new_data);
      while (!write_txn.addr_done) @(posedge clk);
      repeat (20) @(posedge clk);
      read_txn = read_line(8'h31, addr);
      u_host.wait_txn(read_txn);
      u_host.wait_txn(write_txn);
      if (read_txn.resp[0] != RESP_OKAY || read_txn.data[0] != new_data)
        fail($sformatf("trial %0d: read answered %0d, %s the written line", trial,
                       read_txn.resp[0], read_txn.data[0] == new_data ? "with" : "without"));
      if (write_txn.resp[0] != RESP_SLVERR)
        fail($sformatf("trial %0d: write with a failing downstream B answered %0d", trial,
                       write_txn.resp[0]));
      if (read_txn.t_done < write_txn.t_done) reached++;
      else fail($sformatf("trial %0d: the read returned at %0d, after the write's B at %0d", trial,
                          read_txn.t_done, write_txn.t_done));
      drain_error_log(records);
      if (!logged(5, 0, '0, {burst, 6'd0}) || !logged(5, 1, addr, {burst, 6'd0}))
        fail($sformatf("trial %0d: no DS_RESP records of sources 0 and 1 for burst %08x", trial,
                       burst));
      log_kinds.delete();
      log_hosts.delete();
      log_drams.delete();
      log_syndromes.delete();
      // the line's content is not specified now, so it is written again
      rel_data[addr] = make_line(7);
      void'(write_line(8'h32, addr, rel_data[addr]));
      wait_all();
    end
    u_dram.slow_writes(20);
    $display("release_write_fail_read: %0d of %0d reads returned before the failing write's B",
             reached, TRIALS);
    if (reached == 0) fail("no read took the data of a write before the write's B");
  endtask

  // ==========================================================================
  // Neighbour-refresh requests held on their port
  // ==========================================================================

  bit        rel_nrr_watch;
  bit        rel_nrr_waiting;
  bit [23:0] rel_nrr_fields;

  // Section 7: o_nrr_valid stays high with its fields unchanged until accepted
  always @(posedge clk) begin
    if (!rst_n || !rel_nrr_watch) begin
      rel_nrr_waiting <= 1'b0;
    end else begin
      if (rel_nrr_waiting && (!nrr_valid || {nrr_subch, nrr_rank, nrr_bank, nrr_row} != rel_nrr_fields))
        fail($sformatf("refresh request %06x withdrawn or changed before it was accepted",
                       rel_nrr_fields));
      rel_nrr_waiting <= nrr_valid && !nrr_ready;
      rel_nrr_fields  <= {nrr_subch, nrr_rank, nrr_bank, nrr_row};
    end
  end

  function automatic bit [23:0] rel_row_of(bit [30:0] burst);
    mcc_pkg::dram_loc_t loc = mcc_pkg::dram_decode({burst, 6'd0});
    return {loc.subch, loc.rank, loc.bank, loc.row};
  endfunction

  // Section 7: when a command brings its row to RH_THRESHOLD, a request is
  // raised and later commands to that row are held until it is accepted,
  // while commands to other rows pass them, and requests raised before a
  // window clear stay queued with their rows held. RH_THRESHOLD is 16 in a
  // window of the longest length, and the DDR5 model holds its ready low.
  // Eighteen reads of raw line X, two more than the threshold, and forty
  // reads of other raw lines, at most eight in any row and none in X's row,
  // are issued together. The held commands stay below any queue depth that
  // could hold every command (the Interface specification gives none). Every
  // other read completes while at least one read of X still waits, and
  // o_nrr_valid is high with X's row. RH_CLEAR_INTERVAL is
  // then cut to 1,000, so the running window ends and two more pass: the
  // request stays on the port unchanged and the waiting reads of X stay
  // waiting. Once the model takes the request every read completes with its
  // line, and STAT_RH_REQUESTS counts what the port accepted. The DDR5 model
  // fails the test on any command to a row while its request waits, and on a
  // row that takes more than 16 commands in its count.
  task automatic t_release_nrr_hold();
    localparam int THRESHOLD = 16;
    localparam int READS     = 40;
    localparam int HAMMER    = THRESHOLD + 2;
    bit [39:0]   x_addr = {29'd0, 5'd0, 6'd0};
    bit [39:0]   y_lines[$];
    int          per_row[bit [23:0]];
    bit [30:0]   x_burst;
    bit [23:0]   x_row;
    mcc_axi_txn  x_reads[$];
    mcc_axi_txn  y_reads[$];
    bit [31:0]   value;
    int          gran, code, x_waiting, y_open;
    longint unsigned start;
    init_block(64, 256);
    rel_fill_raw(0, 32);
    flush_block();
    if (!rel_map_bursts()) return;
    x_burst = image_burst(x_addr, gran, code);
    x_row   = rel_row_of(x_burst);
    foreach (rel_line_of[burst]) begin
      bit [23:0] row = rel_row_of(burst);
      if (row == x_row || y_lines.size() == READS) continue;
      if (!per_row.exists(row)) per_row[row] = 0;
      if (per_row[row] == 8) continue;
      per_row[row]++;
      y_lines.push_back(rel_line_of[burst]);
    end
    if (y_lines.size() != READS) begin
      fail($sformatf("only %0d raw lines found outside line X's row", y_lines.size()));
      return;
    end
    u_lite.wr(REG_RH_THRESHOLD, THRESHOLD);
    u_lite.wr(REG_RH_CLEAR_INTERVAL, THRESHOLD * 65 * 26);
    u_dram.set_rh_threshold(THRESHOLD);
    u_lite.wr(REG_STAT_CLEAR, 0);
    rel_nrr_watch  = 1'b1;
    u_dram.nrr_hold = 1'b1;

    for (int i = 0; i < READS; i++) begin
      if (i < HAMMER) x_reads.push_back(read_line(8'(i % 4), x_addr));
      y_reads.push_back(read_line(8'(4 + i % 4), y_lines[i]));
    end
    start = cycle;
    do begin
      @(posedge clk);
      y_open = 0;
      foreach (y_reads[i]) if (!y_reads[i].done) y_open++;
    end while (y_open != 0 && cycle - start < 20_000);
    x_waiting = 0;
    foreach (x_reads[i]) if (!x_reads[i].done) x_waiting++;
    $display("release_nrr_hold: other reads done at %0d in %0d rows with %0d reads of X waiting, request %s",
             cycle, per_row.num(), x_waiting, nrr_valid ? "on the port" : "not raised");
    if (y_open != 0) fail($sformatf("%0d reads of other rows still open behind a held request",
                                    y_open));
    if (x_waiting == 0) fail("no read of the hammered row waited for its refresh request");
    if (!nrr_valid || {nrr_subch, nrr_rank, nrr_bank, nrr_row} != x_row)
      fail($sformatf("port shows %0d %06x, not the request of row %06x", nrr_valid,
                     {nrr_subch, nrr_rank, nrr_bank, nrr_row}, x_row));

    // windows end while the request waits
    u_dram.set_rh_threshold(0);
    u_lite.wr(REG_RH_CLEAR_INTERVAL, 1_000);
    repeat (2_500) @(posedge clk);
    foreach (x_reads[i]) if (!x_reads[i].done) x_waiting--;
    if (x_waiting != 0) fail($sformatf("%0d held reads of row %06x went on across window clears",
                                       x_waiting, x_row));
    if (!nrr_valid) fail("the held request left the port across window clears");
    u_dram.nrr_hold = 1'b0;
    wait_all();
    rel_nrr_watch = 1'b0;
    foreach (x_reads[i])
      if (x_reads[i].resp[0] != RESP_OKAY || x_reads[i].data[0] != rel_data[x_addr])
        fail($sformatf("read %0d of line X answered %0d or with other data", i, x_reads[i].resp[0]));
    foreach (y_reads[i])
      if (y_reads[i].resp[0] != RESP_OKAY || y_reads[i].data[0] != rel_data[y_lines[i]])
        fail($sformatf("read of line %010x answered %0d or with other data", y_lines[i],
                       y_reads[i].resp[0]));
    read_reg(REG_STAT_RH_REQUESTS, value);
    $display("release_nrr_hold: %0d requests taken by the port, STAT_RH_REQUESTS %0d",
             u_dram.nrr_count, value);
    if (value != u_dram.nrr_count || value == 0)
      fail($sformatf("STAT_RH_REQUESTS %0d against %0d requests taken", value, u_dram.nrr_count));
    u_lite.wr(REG_RH_THRESHOLD, 32'h1000);
    u_lite.wr(REG_RH_CLEAR_INTERVAL, 32'h0069_A000);
  endtask

  // ==========================================================================
  // Interrupt status, enable and clear
  // ==========================================================================

  task automatic rel_check_irq(bit want_status, bit want_line, string when);
    bit [31:0] status;
    repeat (4) @(posedge clk);
    read_reg(REG_IRQ_STATUS, status);
    if (status[IRQ_STATUS_CORRECTED_LSB] != want_status)
      fail($sformatf("%s: IRQ_STATUS.CORRECTED reads %0d", when, status[IRQ_STATUS_CORRECTED_LSB]));
    if (irq !== want_line) fail($sformatf("%s: o_irq is %b", when, irq));
  endtask

  // Interface 5.1 and 5.4: an event sets its IRQ_STATUS bit whether or not it
  // is enabled, o_irq is high while a bit is set in both IRQ_STATUS and
  // IRQ_ENABLE, a w1c write of 0 leaves the bit, a write of 1 clears it, and
  // a later event sets it again. Corrected reads of a raw line with one
  // failing device give the CORRECTED events, and no other source is enabled
  // or pending.
  task automatic t_release_irq_clear();
    bit [39:0]  addr = {29'd0, 5'd2, 6'd0};
    bit [30:0]  burst;
    int         gran, code, records;
    init_block(64, 256);
    rel_fill_raw(0, 1);
    flush_block();
    if (!rel_map_bursts()) return;
    burst = image_burst(addr, gran, code);
    u_lite.wr(REG_CORR_LIMIT, 32'hffff);
    u_lite.wr(REG_IRQ_ENABLE, 32'h0);
    u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
    rel_check_irq(1'b0, 1'b0, "after the clear of every bit");

    u_dram.add_burst_fault(burst, 6, u_dram.FAULT_DEVICE, '0, 1'b1, 0);
    rel_corrected_reads(addr, 1);
    rel_check_irq(1'b1, 1'b0, "corrected burst with the source disabled");
    u_lite.wr(REG_IRQ_ENABLE, 1 << IRQ_STATUS_CORRECTED_LSB);
    rel_check_irq(1'b1, 1'b1, "source enabled with its bit set");
    u_lite.wr(REG_IRQ_STATUS, ~(32'd1 << IRQ_STATUS_CORRECTED_LSB) & 32'h0000_00ff & ~32'h1);
    rel_check_irq(1'b1, 1'b1, "w1c write of 0 to the bit");
    u_lite.wr(REG_IRQ_ENABLE, 32'h0);
    rel_check_irq(1'b1, 1'b0, "source disabled again with its bit set");
    u_lite.wr(REG_IRQ_ENABLE, 1 << IRQ_STATUS_CORRECTED_LSB);
    u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_CORRECTED_LSB);
    rel_check_irq(1'b0, 1'b0, "w1c write of 1 to the bit");
    rel_corrected_reads(addr, 1);
    rel_check_irq(1'b1, 1'b1, "corrected burst after the clear");
    u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_CORRECTED_LSB);
    rel_check_irq(1'b0, 1'b0, "second clear");
    u_dram.clear_faults();
    u_lite.wr(REG_IRQ_ENABLE, 32'hff);
  endtask

  // ==========================================================================
  // RH_THRESHOLD written during a window
  // ==========================================================================

  // Reads of one line, each waited for, and the refresh requests they raise
  task automatic rel_hammer(bit [39:0] addr, int count, output int unsigned raised);
    int unsigned taken = u_dram.nrr_count;
    bit [511:0]  data;
    bit [1:0]    resp;
    for (int i = 0; i < count; i++) begin
      read_wait(addr, data, resp);
      if (resp != RESP_OKAY || data != rel_data[addr])
        fail($sformatf("read of %010x answered %0d or with other data", addr, resp));
    end
    repeat (20) @(posedge clk);
    raised = u_dram.nrr_count - taken;
  endtask

  // Section 7: a write that changes RH_THRESHOLD ends the running window
  // within a few cycles, and the next window counts against the new value.
  // The refresh port takes every request at once. RH_THRESHOLD 32 starts a
  // window, and 20 reads of one raw line raise no request. RH_THRESHOLD 24
  // then ends that window: 23 more reads raise none, where a window still
  // counting the first 20 would have raised one at the fourth, and the 24th
  // raises exactly one. Each window lasts at least 24 x 65 x TRC cycles,
  // far longer than the test.
  task automatic t_release_rh_threshold();
    bit [39:0]   addr = {29'd0, 5'd9, 6'd0};
    int unsigned raised;
    init_block(64, 256);
    rel_fill_raw(0, 1);
    flush_block();
    u_lite.wr(REG_RH_THRESHOLD, 32);
    repeat (20) @(posedge clk);
    rel_hammer(addr, 20, raised);
    if (raised != 0) fail($sformatf("%0d requests after 20 reads at a threshold of 32", raised));
    u_lite.wr(REG_RH_THRESHOLD, 24);
    repeat (20) @(posedge clk);
    rel_hammer(addr, 23, raised);
    if (raised != 0)
      fail($sformatf("%0d requests after 23 reads in the window that the threshold write began",
                     raised));
    rel_hammer(addr, 1, raised);
    $display("release_rh_threshold: %0d request at the 24th read of the new window", raised);
    if (raised != 1) fail($sformatf("%0d requests at the 24th read against a threshold of 24",
                                    raised));
    u_lite.wr(REG_RH_THRESHOLD, 32'h1000);
  endtask

  // ==========================================================================
  // Scrub of a segment whose cached descriptor is newer
  // ==========================================================================

  // Section 6.5: scrub reads the descriptor as stored in DRAM, and a
  // correctable burst is rewritten in the chunk that the segment's current
  // descriptor gives for it, and not at all when the segment no longer holds
  // a chunk there. Segments 1 and 2 each hold one raw line and are flushed.
  // Segment 1's line is then written zero, so its cached descriptor is empty
  // and its chunk is back on the stack, while DRAM still holds the old
  // descriptor. One device of both bursts reads wrong. Once the scrubber has
  // read both bursts and 2,000 cycles have passed, segment 2's burst has
  // been rewritten and segment 1's has not, and both lines read back.
  task automatic t_release_scrub_stale_desc();
    bit [39:0]   gone_addr = {29'd1, 5'd0, 6'd0};
    bit [39:0]   kept_addr = {29'd2, 5'd0, 6'd0};
    bit [30:0]   gone, kept;
    int unsigned gone_reads, kept_reads, gone_writes, kept_writes;
    bit [511:0]  data;
    bit [1:0]    resp;
    int          gran, code;
    longint unsigned start;
    init_block(16, 256);
    u_lite.wr(REG_CORR_LIMIT, 32'hffff);
    rel_data[gone_addr] = make_line(7);
    rel_data[kept_addr] = make_line(7);
    void'(write_line(8'h01, gone_addr, rel_data[gone_addr]));
    void'(write_line(8'h02, kept_addr, rel_data[kept_addr]));
    wait_all();
    flush_block();
    gone = image_burst(gone_addr, gran, code);
    kept = image_burst(kept_addr, gran, code);
    rel_data[gone_addr] = '0;
    void'(write_line(8'h01, gone_addr, '0));
    wait_all();

    u_dram.add_burst_fault(gone, 4, u_dram.FAULT_DEVICE, '0, 1'b1, 0);
    u_dram.add_burst_fault(kept, 4, u_dram.FAULT_DEVICE, '0, 1'b1, 0);
    gone_reads  = u_dram.reads_of(gone);
    kept_reads  = u_dram.reads_of(kept);
    gone_writes = u_dram.writes_of(gone);
    kept_writes = u_dram.writes_of(kept);
    u_lite.wr(REG_SCRUB_INTERVAL, 4);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    start = cycle;
    while ((u_dram.reads_of(gone) == gone_reads || u_dram.reads_of(kept) == kept_reads)
           && cycle - start < 20_000) @(posedge clk);
    repeat (2_000) @(posedge clk);
    set_ctrl(1 << CTRL_ENABLE_LSB);
    repeat (200) @(posedge clk);
    u_dram.clear_faults();
    $display("%s", $sformatf({"release_scrub_stale_desc: freed burst read %0d and written %0d",
             " times, kept burst read %0d and written %0d times"},
             u_dram.reads_of(gone) - gone_reads, u_dram.writes_of(gone) - gone_writes,
             u_dram.reads_of(kept) - kept_reads, u_dram.writes_of(kept) - kept_writes));
    if (u_dram.reads_of(gone) == gone_reads || u_dram.reads_of(kept) == kept_reads)
      fail("the scrubber did not read both bursts within 20,000 cycles");
    if (u_dram.writes_of(kept) == kept_writes)
      fail("the corrected burst of the segment that still holds it was not rewritten");
    if (u_dram.writes_of(gone) != gone_writes)
      fail("a burst was rewritten in a chunk that its segment no longer holds");
    read_wait(gone_addr, data, resp);
    if (resp != RESP_OKAY || data != '0) fail("the zeroed line does not read zero");
    read_wait(kept_addr, data, resp);
    if (resp != RESP_OKAY || data != rel_data[kept_addr]) fail("the kept line does not read back");
  endtask

  // ==========================================================================
  // CTRL.ENABLE cleared while bursts are cut into lines
  // ==========================================================================

  // Interface 5.3: lines formed before ENABLE is cleared are carried out
  // normally, and later lines get SLVERR, also those of a burst accepted
  // before the write. A read burst of 256 lines over raw segments 0 to 7 and
  // a write burst of 256 raw lines over empty segments 8 to 15 are issued
  // together, and ENABLE is cleared once 64 read beats have returned. The
  // read's lines must be OKAY with their data up to some line and SLVERR from
  // there on, with both kinds present. After ENABLE is set again, the write's
  // lines must read back written up to some line and zero from there on,
  // with both kinds present, and its B must be SLVERR.
  task automatic t_release_enable_clear();
    bit [511:0] beats[$];
    bit [63:0]  strobes[$];
    bit [39:0]  addr;
    bit [511:0] data;
    bit [1:0]   resp;
    mcc_axi_txn read_txn, write_txn;
    int         first_error = -1, first_zero = -1, order_faults = 0;
    init_block(64, 512);
    rel_fill_raw(0, 8);
    for (int line = 0; line < 256; line++) begin
      beats.push_back(make_line(7));
      strobes.push_back('1);
    end
    read_txn  = u_host.read(8'h10, 40'd0, 8'd255, 3'd6, BURST_INCR);
    write_txn = u_host.write(8'h11, {29'd8, 11'd0}, 8'd255, 3'd6, BURST_INCR, beats, strobes);
    while (read_txn.data.size() < 64 && !read_txn.done) @(posedge clk);
    set_ctrl(0);
    u_host.wait_txn(read_txn);
    u_host.wait_txn(write_txn);
    set_ctrl(1 << CTRL_ENABLE_LSB);

    for (int line = 0; line < 256; line++) begin
      addr = {29'(line / 32), 5'(line % 32), 6'd0};
      if (read_txn.resp[line] == RESP_OKAY) begin
        if (first_error >= 0) order_faults++;
        if (read_txn.data[line] != rel_data[addr])
          fail($sformatf("line %0d of the read burst OKAY with other data", line));
      end else begin
        if (read_txn.resp[line] != RESP_SLVERR)
          fail($sformatf("line %0d of the read burst answered %0d", line, read_txn.resp[line]));
        if (first_error < 0) first_error = line;
      end
    end
    for (int line = 0; line < 256; line++) begin
      addr = {29'(8 + line / 32), 5'(line % 32), 6'd0};
      read_wait(addr, data, resp);
      if (resp != RESP_OKAY) fail($sformatf("line %0d of the write burst reads %0d", line, resp));
      if (data == beats[line]) begin
        if (first_zero >= 0) order_faults++;
      end else if (data == '0) begin
        if (first_zero < 0) first_zero = line;
      end else begin
        fail($sformatf("line %0d of the write burst reads neither its data nor zero", line));
      end
    end
    $display("%s", $sformatf({"release_enable_clear: read lines OKAY up to %0d, write lines",
             " written up to %0d, write answered %0d, %0d lines out of order"}, first_error,
             first_zero, write_txn.resp[0], order_faults));
    if (order_faults != 0)
      fail($sformatf("%0d lines carried out after a line that got SLVERR or was left", order_faults));
    if (first_error <= 0) fail("the read burst has no OKAY line before its first SLVERR, or none");
    if (first_zero <= 0) fail("the write burst has no written line before its first zero, or none");
    if (first_zero > 0 && write_txn.resp[0] != RESP_SLVERR)
      fail($sformatf("write burst with lines left unwritten answered %0d", write_txn.resp[0]));
  endtask
