// ============================================================================
// mcc_tests_lend.svh : lent slots, group order and long waits
// ============================================================================

  // Interface specification, section 3.4: a read of a buffered or parked
  // line is taken at most 14 + 15n cycles after the cycle that follows its
  // slot allocation, n being the reads of such lines taken before it, and
  // its line reaches the host port at most 16 cycles after it is taken.
  localparam int LN_TAKE_BASE = 14;
  localparam int LN_TAKE_STEP = 15;
  localparam int LN_TO_HOST   = 16;
  // A host write's line is compressed within this many cycles of its slot
  // allocation: the compressor's three stages (Microarchitecture document,
  // section 2), and one cycle in which the merge may own the compressor.
  localparam int LN_COMPRESS  = 4;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_lend_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "lend_parked":           t_lend_parked();
      "lend_buffered":         t_lend_buffered();
      "group_handover":        t_group_handover();
      "age_hold_ar":           t_age_hold_ar();
      "age_hold_nrr":          t_age_hold_nrr();
      "scrub_promote_demand":  t_scrub_promote_demand();
      default:                 found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Tracker pool events, seen at its ports
  // ==========================================================================

  typedef struct {
    longint unsigned cycle;
    int unsigned     slot;
    bit              write;
    bit [33:0]       line;
  } ln_event_t;

  bit              ln_watch;
  ln_event_t       ln_allocs[$];
  ln_event_t       ln_wdones[$];
  ln_event_t       ln_rets[$];
  longint unsigned ln_cycles;
  longint unsigned ln_alloc_cycles;
  longint unsigned ln_rsp_cycles;

  always @(posedge clk) begin
    if (rst_n && ln_watch) begin
      ln_cycles++;
      if (u_dut.u_tracker_pool.alloc) begin
        ln_allocs.push_back('{cycle: cycle, slot: u_dut.u_tracker_pool.o_alloc_slot,
                              write: u_dut.u_tracker_pool.i_req.write,
                              line: u_dut.u_tracker_pool.i_req.line_addr});
        ln_alloc_cycles++;
      end
      if (u_dut.u_tracker_pool.o_wdone_valid)
        ln_wdones.push_back('{cycle: cycle, slot: u_dut.u_tracker_pool.o_wdone_slot, write: 1'b1,
                              line: '0});
      if (u_dut.u_tracker_pool.o_ret_valid)
        ln_rets.push_back('{cycle: cycle, slot: u_dut.u_tracker_pool.o_ret_slot, write: 1'b0,
                            line: '0});
      if (mem_rvalid && mem_rready) ln_rsp_cycles++;
    end
  end

  function automatic void ln_watch_start();
    ln_allocs.delete();
    ln_wdones.delete();
    ln_rets.delete();
    ln_cycles       = 0;
    ln_alloc_cycles = 0;
    ln_rsp_cycles   = 0;
    ln_watch        = 1'b1;
  endfunction

  // First allocation of a line after a cycle, -1 when none
  function automatic int ln_alloc_of(bit [39:0] addr, bit write, longint unsigned from);
    foreach (ln_allocs[i])
      if (ln_allocs[i].cycle >= from && ln_allocs[i].line == addr[39:6]
          && ln_allocs[i].write == write)
        return i;
    return -1;
  endfunction

  // First cycle after from in which a slot is allocated, 0 when never
  function automatic longint unsigned ln_next_alloc(int unsigned slot, longint unsigned from);
    foreach (ln_allocs[i]) if (ln_allocs[i].cycle > from && ln_allocs[i].slot == slot)
      return ln_allocs[i].cycle;
    return 0;
  endfunction

  function automatic longint unsigned ln_first(ln_event_t events[$], int unsigned slot,
                                               longint unsigned from);
    foreach (events[i]) if (events[i].cycle > from && events[i].slot == slot)
      return events[i].cycle;
    return 0;
  endfunction

  // ==========================================================================
  // Saturating host traffic
  // ==========================================================================

  // Read bursts of 8 lines over ln_read_segs, with ln_zero_share every
  // second one over segments never written (zero lines, which need no DRAM
  // access), and write bursts of 8 raw lines over ln_write_segs, each queued
  // as soon as the channel's queue in the host model is empty, so that other
  // reads wait behind at most one burst. A test read takes the AR channel's
  // turn with ln_next_read.
  localparam int LN_ZERO_SEG = 100;   // four segments never written

  bit         ln_traffic_on;
  bit         ln_zero_share;
  bit         ln_ar_turn;
  int         ln_read_segs[$];
  int         ln_write_segs[$];
  int         ln_bursts;

  task automatic ln_traffic();
    bit [511:0] beats[$];
    bit [63:0]  strobes[$];
    int         segment;
    int         first;
    while (ln_traffic_on) begin
      if (!ln_ar_turn && u_host.ar_queue.size() == 0 && u_host.reads_out < 48) begin
        // bursts of zero lines free their slots at once
        if (ln_zero_share && ln_bursts % 2 == 1) segment = LN_ZERO_SEG + $urandom_range(3);
        else segment = ln_read_segs[$urandom_range(ln_read_segs.size() - 1)];
        first   = 8 * $urandom_range(3);
        void'(u_host.read(8'($urandom_range(7)), {29'(segment), 5'(first), 6'd0}, 8'd7, 3'd6,
                          BURST_INCR));
        ln_bursts++;
      end
      if (ln_write_segs.size() != 0 && u_host.aw_queue.size() == 0 && u_host.writes_out < 12) begin
        segment = ln_write_segs[$urandom_range(ln_write_segs.size() - 1)];
        first   = 8 * $urandom_range(3);
        beats.delete();
        strobes.delete();
        for (int i = 0; i < 8; i++) begin
          beats.push_back(make_line(7));
          strobes.push_back('1);
        end
        void'(u_host.write(8'h20 + 8'($urandom_range(7)), {29'(segment), 5'(first), 6'd0}, 8'd7,
                           3'd6, BURST_INCR, beats, strobes));
        ln_bursts++;
      end
      @(posedge clk);
    end
  endtask

  task automatic ln_next_read(bit [7:0] id, bit [39:0] addr, output mcc_axi_txn txn);
    ln_ar_turn = 1'b1;
    while (u_host.ar_queue.size() != 0) @(posedge clk);
    txn        = read_line(id, addr);
    ln_ar_turn = 1'b0;
  endtask

  function automatic void ln_rates(string name);
    $display("%s: slot allocations in %0.1f%% and downstream read responses in %0.1f%% of %0d cycles",
             name, 100.0 * real'(ln_alloc_cycles) / real'(ln_cycles),
             100.0 * real'(ln_rsp_cycles) / real'(ln_cycles), ln_cycles);
  endfunction

  // Reads served from a buffered or parked write, by allocation index, with
  // their wait from host AR to the first R beat
  // and the cycle from which the write's line is surely compressed
  int              ln_lent[$];
  longint unsigned ln_lent_ar[$];
  longint unsigned ln_lent_ready[$];

  function automatic void ln_lent_add(int alloc, mcc_axi_txn txn, longint unsigned w_alloc);
    ln_lent.push_back(alloc);
    ln_lent_ar.push_back(txn.t_first - txn.t_addr);
    ln_lent_ready.push_back(w_alloc + LN_COMPRESS);
  endfunction

  // Each such read reaches the host port within 1 + 14 + 15n + 16 cycles of
  // its allocation, or of its write's compression when that is later. n is
  // taken as the reads of such lines allocated before it and not yet at the
  // host port when it was allocated, which counts every read of the
  // specification's n and maybe more, so the check never fails a read that
  // keeps the stated bound. The worst wait from host AR to R, which also
  // holds the host port's own waits, is printed.
  function automatic void ln_lent_check(string what);
    longint unsigned alloc, ret, other_ret, limit, wait_cycles, from;
    longint unsigned worst = 0, worst_ar = 0, worst_margin = 1 << 30;
    int              n, over = 0;
    foreach (ln_lent[i]) begin
      alloc = ln_allocs[ln_lent[i]].cycle;
      ret   = ln_first(ln_rets, ln_allocs[ln_lent[i]].slot, alloc);
      n     = 0;
      foreach (ln_lent[j]) begin
        if (j == i || ln_allocs[ln_lent[j]].cycle >= alloc) continue;
        other_ret = ln_first(ln_rets, ln_allocs[ln_lent[j]].slot, ln_allocs[ln_lent[j]].cycle);
        if (other_ret == 0 || other_ret > alloc) n++;
      end
      from  = ln_lent_ready[i] > alloc ? ln_lent_ready[i] : alloc;
      limit = (from - alloc) + 1 + LN_TAKE_BASE + LN_TAKE_STEP * n + LN_TO_HOST;
      if (ret == 0) begin
        fail($sformatf("%s allocated at %0d never reached the host port", what, alloc));
        continue;
      end
      wait_cycles = ret - alloc;
      if (wait_cycles > worst) worst = wait_cycles;
      if (ln_lent_ar[i] > worst_ar) worst_ar = ln_lent_ar[i];
      if (wait_cycles > limit) begin
        if (over < 4)
          fail($sformatf({"%s allocated at %0d in slot %0d (its write's line compressed by %0d)",
                          " reached the host port at %0d, over %0d cycles with n = %0d"}, what,
                         alloc, ln_allocs[ln_lent[i]].slot, ln_lent_ready[i], ret, limit, n));
        over++;
      end else if (limit - wait_cycles < worst_margin) begin
        worst_margin = limit - wait_cycles;
      end
    end
    if (ln_lent.size() == 0) begin
      fail($sformatf("no %s was seen, so its wait was not measured", what));
      return;
    end
    $display("%s", $sformatf({"FIGURE worst wait of a %s = %0d cycles from host AR to R, %0d cycles",
             " from allocation to the host port, %0d over the bound, least margin %0d cycles"}, what,
             worst_ar, worst, over, worst_margin));
    note($sformatf("FIGURE lendwait %0d %0d %0d", worst_ar, worst, over));
    figure($sformatf("reads over the bound of section 3.4, %s", what), real'(over), "reads", "0",
           over == 0);
  endfunction

  // ==========================================================================
  // Read served from a parked write whose retry completes
  // ==========================================================================

  // Parked writes on the stack, or -1 when none parked within the wait
  task automatic ln_wait_parked(output int parked);
    bit [31:0]       value;
    longint unsigned start = cycle;
    do begin
      read_reg(REG_OCCUPANCY, value);
      parked = value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W];
      if (parked == 0 && cycle - start > 5_000) begin
        parked = -1;
        return;
      end
    end while (parked == 0);
  endtask

  // One round: a growing write W of line P parks on the empty stack; reads
  // of P follow one every 3 cycles under saturating traffic while free_kind
  // returns chunks (0: deallocate of segment free_seg, 1: zero writes of all
  // its lines), until 300 cycles after W's B. Every read of P must return W's
  // data. Reads allocated before W's write-done took W's line from its slot,
  // and each must reach the host port within the bound.
  task automatic ln_parked_round(string name, bit [39:0] line_p, int free_kind, int free_seg,
                                 output int reached);
    bit [511:0]      data_p = make_line(7);
    bit [511:0]      zeros[$];
    bit [63:0]       strobes[$];
    mcc_axi_txn      write_p, read_p;
    mcc_axi_txn      reads[$];
    longint unsigned start, reuse, w_done, r_ret;
    int              parked, w_alloc, slot_w, bad = 0, k = 0;
    reached = 0;

    ln_watch_start();
    ln_lent.delete();
    ln_lent_ar.delete();
    ln_lent_ready.delete();
    write_p = write_line(8'h07, line_p, data_p);
    ln_wait_parked(parked);
    if (parked < 0) begin
      fail($sformatf("%s: write of %010x not parked on the empty stack", name, line_p));
      return;
    end
    ln_traffic_on = 1'b1;
    fork
      ln_traffic();
    join_none
    repeat (300) @(posedge clk);

    // reads of P until well after W completes
    fork
      begin
        while (!write_p.done || cycle < write_p.t_done + 300) begin
          ln_next_read(8'h10 + 8'(reads.size() % 4), line_p, read_p);
          reads.push_back(read_p);
          repeat (3) @(posedge clk);
          if (reads.size() > 4_000) break;
        end
      end
      begin
        repeat (200) @(posedge clk);
        if (free_kind == 0) begin
          dealloc_block(free_seg, 1);
        end else begin
          for (int i = 0; i < 32; i++) begin
            zeros.push_back('0);
            strobes.push_back('1);
          end
          void'(u_host.write(8'h30, {29'(free_seg), 11'd0}, 8'd31, 3'd6, BURST_INCR, zeros,
                             strobes));
        end
        start = cycle;
        while (!write_p.done && cycle - start < 20_000) @(posedge clk);
      end
    join
    ln_traffic_on = 1'b0;
    wait_all();
    ln_watch = 1'b0;
    if (!write_p.done || write_p.resp[0] != RESP_OKAY) begin
      fail($sformatf("%s: parked write of %010x did not complete OKAY", name, line_p));
      return;
    end

    // W's slot, its write-done and the cycle in which the slot was taken again
    w_alloc = ln_alloc_of(line_p, 1'b1, 0);
    if (w_alloc < 0) begin
      fail($sformatf("%s: no allocation of the write of %010x seen", name, line_p));
      return;
    end
    slot_w = ln_allocs[w_alloc].slot;
    w_done = ln_first(ln_wdones, slot_w, ln_allocs[w_alloc].cycle);
    reuse  = ln_next_alloc(slot_w, w_done);

    // reads of P are allocated in AR order, so the k-th read allocation of
    // P belongs to the k-th read
    foreach (ln_allocs[j]) begin
      if (ln_allocs[j].write || ln_allocs[j].line != line_p[39:6]) continue;
      if (k >= reads.size()) begin
        fail($sformatf("%s: more read allocations of P than reads", name));
        break;
      end
      if (w_done == 0 || ln_allocs[j].cycle < w_done) begin
        ln_lent_add(j, reads[k], ln_allocs[w_alloc].cycle);
        r_ret = ln_first(ln_rets, ln_allocs[j].slot, ln_allocs[j].cycle);
        if (reuse != 0 && ln_allocs[j].cycle < reuse && (r_ret == 0 || r_ret > reuse)) reached++;
      end
      k++;
    end
    foreach (reads[i])
      if (!reads[i].done || reads[i].resp[0] != RESP_OKAY || reads[i].data[0] != data_p) begin
        if (bad < 4)
          fail($sformatf("%s: read %0d of P accepted at %0d returned resp %0d and not W's data",
                         name, i, reads[i].t_addr, reads[i].done ? reads[i].resp[0] : 2'bxx));
        bad++;
      end
    $display("%s", $sformatf({"%s: %0d reads of P, %0d allocated before W's write-done at %0d;",
             " W in slot %0d, taken again at %0d with %0d of those reads not yet at the host port;",
             " %0d wrong"}, name, reads.size(), ln_lent.size(), w_done, slot_w, reuse, reached,
             bad));
    ln_rates(name);
    ln_lent_check("read served from a parked write");
    note($sformatf("LENDPARKED %0d %0d %0d", cycle, ln_lent.size(), reached));
  endtask

  // Finding of the design review on lent slots, parked case. Round A frees
  // chunks by a deallocate, during which AR and AW wait; the read bursts
  // already accepted keep the slots allocated. Round B frees chunks by zero
  // writes of a whole segment, with the host port open all along.
  task automatic t_lend_parked();
    int        reached_a, reached_b;
    bit [31:0] value;
    init_block(256, 64);
    exhaust_chunks(64);
    ln_read_segs  = '{0, 1, 4, 5, 6, 7, 8};
    ln_write_segs = '{9, 10, 11, 12, 13, 14, 15};

    ln_parked_round("lend_parked A", {29'd32, 5'd4, 6'd0}, 0, 2, reached_a);

    // the rest of segment 32 takes the chunks left by the deallocate
    for (int line = 0; line < 32; line++)
      if (line != 4) void'(write_line(8'(line), {29'd32, 5'(line), 6'd0}, make_line(7)));
    wait_all();
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("FREE_CHUNKS %0d before round B, not 0", value));

    ln_parked_round("lend_parked B", {29'd33, 5'd9, 6'd0}, 1, 3, reached_b);
    $display("lend_parked: reads waiting for their line when the parked write's slot was taken again: %0d",
             reached_a + reached_b);
  endtask

  // ==========================================================================
  // Read served from a buffered write
  // ==========================================================================

  // Finding of the design review on lent slots, buffered case. Segments 0 to
  // 15 hold raw lines. Under saturating reads of segments 0 to 13, whose
  // responses keep the decompressor busy, 64 times a full-line write W of a
  // line of segments 14 and 15 is followed by a read R of that line, whose AR
  // follows W's last W beat. For the first 32 pairs every second read burst
  // of the traffic is of zero lines, which free their slots at once, so that
  // a slot is allocated in nearly every cycle. Every second W writes a zero
  // line, which completes at its descriptor update with no DRAM write, so its
  // slot frees soonest. R must return W's data. A read allocated before W's
  // write-done took W's line from its buffer and must reach the host port
  // within the bound.
  task automatic t_lend_buffered();
    localparam int PAIRS = 64;
    bit [39:0]       addr;
    bit [511:0]      data[PAIRS];
    mcc_axi_txn      writes[PAIRS];
    mcc_axi_txn      reads[PAIRS];
    longint unsigned w_done, reuse, r_ret;
    int              reached = 0, bad = 0, w_alloc, r_alloc;

    init_block(256, 2048);
    exhaust_chunks(64);
    ln_read_segs  = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13};
    ln_write_segs.delete();
    ln_watch_start();
    ln_lent.delete();
    ln_lent_ar.delete();
    ln_lent_ready.delete();
    ln_traffic_on = 1'b1;
    fork
      ln_traffic();
    join_none
    repeat (300) @(posedge clk);
    for (int i = 0; i < PAIRS; i++) begin
      ln_zero_share = (i < PAIRS / 2);
      addr      = {29'(14 + i / 32), 5'((i * 7) % 32), 6'd0};
      data[i]   = (i % 2 == 1) ? '0 : make_line(7);
      writes[i] = write_line(8'h38 + 8'(i % 4), addr, data[i]);
      while (!(writes[i].addr_done && writes[i].w_sent == 1)) @(posedge clk);
      ln_next_read(8'h3c + 8'(i % 4), addr, reads[i]);
      repeat (12) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    ln_traffic_on = 1'b0;
    ln_zero_share = 1'b0;
    wait_all();
    ln_watch = 1'b0;

    for (int i = 0; i < PAIRS; i++) begin
      if (!reads[i].done || reads[i].resp[0] != RESP_OKAY || reads[i].data[0] != data[i]) begin
        if (bad < 4)
          fail($sformatf("read %0d of %010x returned resp %0d and not the data of the write before it",
                         i, reads[i].addr, reads[i].done ? reads[i].resp[0] : 2'bxx));
        bad++;
      end
      if (!writes[i].done || writes[i].resp[0] != RESP_OKAY)
        fail($sformatf("write %0d of %010x did not complete OKAY", i, writes[i].addr));
      w_alloc = ln_alloc_of(writes[i].addr, 1'b1, writes[i].t_addr);
      r_alloc = ln_alloc_of(reads[i].addr, 1'b0, reads[i].t_addr);
      if (w_alloc < 0 || r_alloc < 0) begin
        fail($sformatf("pair %0d: allocation of the write or the read not seen", i));
        continue;
      end
      w_done = ln_first(ln_wdones, ln_allocs[w_alloc].slot, ln_allocs[w_alloc].cycle);
      if (w_done == 0 || ln_allocs[r_alloc].cycle >= w_done) continue;
      ln_lent_add(r_alloc, reads[i], ln_allocs[w_alloc].cycle);
      reuse = ln_next_alloc(ln_allocs[w_alloc].slot, w_done);
      r_ret = ln_first(ln_rets, ln_allocs[r_alloc].slot, ln_allocs[r_alloc].cycle);
      if (reuse != 0 && (r_ret == 0 || reuse < r_ret)) reached++;
    end
    $display("%s", $sformatf({"lend_buffered: %0d pairs, %0d reads allocated before their",
             " write's done, %0d with the write's slot taken again before the read's line reached",
             " the host port; %0d wrong"}, PAIRS, ln_lent.size(), reached, bad));
    ln_rates("lend_buffered");
    ln_lent_check("read served from a buffered write");
    note($sformatf("LENDBUFFERED %0d %0d %0d", cycle, ln_lent.size(), reached));
  endtask

  // ==========================================================================
  // Burst handed to a sealed group ahead of an older group
  // ==========================================================================

  // Index in bw_group_log of the first group of a burst taken at or after a
  // cycle, -1 when none
  function automatic int ln_group_of(bit [30:0] burst, longint unsigned from);
    foreach (bw_group_log[i])
      if (bw_group_log[i].cycle >= from && bw_group_log[i].burst == burst) return i;
    return -1;
  endfunction

  // Line with one repeated 8-byte word (code 1, one granule)
  function automatic bit [511:0] ln_word_line(bit [63:0] word);
    return {8{word}};
  endfunction

  // Finding of the design review on the burst writer's group order. Segment
  // 40 holds 16 lines of one granule, lines 0 to 7 in burst X and 8 to 15 in
  // burst Y; segment 41 the same, lines 0 to 7 in burst X2. The DDR5 model
  // returns a chosen read late.
  //
  // Case 1 (the review's sequence, in burst X2): partial write P of line 0
  // reads its old line, which returns 300 cycles late, so P holds X2 as a
  // reader. Full write F of line 1 follows: its group waits at the burst check
  // and is sealed. When P's read returns, X2 passes to F's group, and P's
  // merged line forms a group that arrived later but was allocated earlier.
  //
  // Case 2 (burst X, with an older group G in front): read Ry of line 8 holds
  // Y for 700 cycles and full write G of line 9 waits for Y, sealed. P and F
  // then run as in case 1. When P's read returns, F's group holds X and P's
  // group waits for it, while G, the oldest, waits for Y. Strict allocation
  // order would send G, then P, which waits for F's group, and nothing more.
  //
  // Checks: every write completes OKAY and every read returns its data, no
  // watchdog; the burst writer takes F's group before P's in each case, and in
  // case 2 F's and P's before G's; each group holds its burst (bound check).
  task automatic t_group_handover();
    localparam int LATE_X = 300;
    localparam int LATE_Y = 700;
    bit [63:0]       words[bit [39:0]];
    bit [39:0]       addr;
    bit [30:0]       burst_x, burst_x2, burst_y;
    bit [63:0]       old_word, new_word;
    bit [63:0]       strobe;
    bit [511:0]      back;
    bit [1:0]        resp;
    mcc_axi_txn      p, f, g, ry;
    int              gran, code, f_grp, p_grp, g_grp;
    longint unsigned start;

    init_block(256, 1024);
    for (int segment = 40; segment < 42; segment++)
      for (int line = 0; line < 16; line++) begin
        addr        = {29'(segment), 5'(line), 6'd0};
        words[addr] = rand64();
        void'(write_line(8'(line), addr, ln_word_line(words[addr])));
      end
    wait_all();
    flush_block();
    burst_x  = image_burst({29'd40, 5'd0, 6'd0}, gran, code);
    burst_y  = image_burst({29'd40, 5'd8, 6'd0}, gran, code);
    burst_x2 = image_burst({29'd41, 5'd0, 6'd0}, gran, code);
    if (image_burst({29'd40, 5'd1, 6'd0}, gran, code) != burst_x || code != 1
        || image_burst({29'd40, 5'd9, 6'd0}, gran, code) != burst_y
        || image_burst({29'd41, 5'd1, 6'd0}, gran, code) != burst_x2 || burst_x == burst_y) begin
      fail("lines of one granule not stored eight to a burst as expected");
      return;
    end

    for (int round = 0; round < 2; round++) begin
      bit [30:0] bx = (round == 0) ? burst_x2 : burst_x;
      bit [28:0] sg = (round == 0) ? 29'd41 : 29'd40;
      start = cycle;
      if (round == 1) begin
        u_dram.delay_read(burst_y, LATE_Y);
        ry = read_line(8'h50, {29'd40, 5'd8, 6'd0});
        while (!ry.addr_done) @(posedge clk);
        repeat (40) @(posedge clk);
        addr        = {29'd40, 5'd9, 6'd0};
        words[addr] = rand64();
        g = write_line(8'h51, addr, ln_word_line(words[addr]));
        repeat (40) @(posedge clk);
      end

      // P: every byte but byte 0, whose value the new word keeps
      addr     = {sg, 5'd0, 6'd0};
      old_word = words[addr];
      new_word = {rand64()} & ~64'hff | {56'd0, old_word[7:0]};
      strobe   = ~64'h0101_0101_0101_0101;
      u_dram.delay_read(bx, LATE_X);
      p = write_line(8'h52, addr, ln_word_line(new_word), strobe);
      words[addr] = new_word;
      start = cycle;
      do @(posedge clk);
      while (!(mem_arvalid && mem_arready && mem_araddr[36:6] == bx) && cycle - start < 2_000);
      if (cycle - start >= 2_000) fail($sformatf("case %0d: no read of burst %08x for P", round + 1,
                                                 bx));
      repeat (40) @(posedge clk);
      addr        = {sg, 5'd1, 6'd0};
      words[addr] = rand64();
      f = write_line(8'h53, addr, ln_word_line(words[addr]));
      start = cycle;
      while (!(p.done && f.done && (round == 0 || (g.done && ry.done)))
             && cycle - start < 5_000) @(posedge clk);
      if (!p.done || !f.done || (round == 1 && (!g.done || !ry.done))) begin
        fail($sformatf("case %0d: writes still open %0d cycles after F (P %0d, F %0d)",
                       round + 1, cycle - start, p.done, f.done));
        return;
      end
      if (p.resp[0] != RESP_OKAY || f.resp[0] != RESP_OKAY
          || (round == 1 && (g.resp[0] != RESP_OKAY || ry.resp[0] != RESP_OKAY)))
        fail($sformatf("case %0d: a write or read did not complete OKAY", round + 1));
      if (round == 1 && ry.data[0] != ln_word_line(words[{29'd40, 5'd8, 6'd0}]))
        fail("case 2: read of line 8 returned other data");

      // groups taken by the burst writer
      f_grp = ln_group_of(bx, f.t_addr);
      p_grp = (f_grp < 0) ? -1 : ln_group_of(bx, bw_group_log[f_grp].cycle + 1);
      $display("group_handover: case %0d, P AW %0d B %0d, F AW %0d B %0d", round + 1, p.t_addr,
               p.t_done, f.t_addr, f.t_done);
      foreach (bw_group_log[i])
        if (bw_group_log[i].cycle >= start - 1_000)
          $display("group_handover:   group of burst %08x, slot %0d, %0d members, age %0d, taken at %0d",
                   bw_group_log[i].burst, bw_group_log[i].slot, bw_group_log[i].count,
                   bw_group_log[i].age, bw_group_log[i].cycle);
      if (f_grp < 0 || p_grp < 0) begin
        fail($sformatf("case %0d: burst writer took %0s group of burst %08x after F", round + 1,
                       f_grp < 0 ? "no" : "only one", bx));
        continue;
      end
      if (bw_group_log[p_grp].cycle < p.t_addr + LATE_X)
        fail($sformatf("case %0d: second group of burst %08x taken at %0d, before P's old line returned",
                       round + 1, bx, bw_group_log[p_grp].cycle));
      if (round == 1) begin
        g_grp = ln_group_of(burst_y, g.t_addr);
        if (g_grp < 0) fail("case 2: no group of burst Y taken");
        else if (bw_group_log[g_grp].cycle < bw_group_log[p_grp].cycle)
          fail($sformatf("case 2: G's group taken at %0d, before P's group at %0d",
                         bw_group_log[g_grp].cycle, bw_group_log[p_grp].cycle));
        else
          $display("group_handover: case 2, F's group at %0d, P's at %0d, G's at %0d",
                   bw_group_log[f_grp].cycle, bw_group_log[p_grp].cycle, bw_group_log[g_grp].cycle);
      end
    end

    foreach (words[a]) begin
      read_wait(a, back, resp);
      if (resp != RESP_OKAY || back != ln_word_line(words[a]))
        fail($sformatf("line %010x reads back %0d with other data than written", a, resp));
    end
  endtask

  // ==========================================================================
  // A read held 3,000 cycles at the downstream port
  // ==========================================================================

  // Downstream burst of a test read: the stored burst of a raw line, or the
  // descriptor fill of a line of a segment never written (a zero line)
  function automatic bit [30:0] ln_read_burst(bit [39:0] addr);
    int gran, code;
    if (rel_data.exists(addr)) return image_burst(addr, gran, code);
    return DESC_BASE[36:6] + 31'(addr[39:11]);
  endfunction

  // Reads issued at the port after a cycle out of the order in which they
  // were accepted, each counted once; reads of one burst are not compared
  function automatic int ln_inversions(mcc_axi_txn reads[$], string name);
    int issue_at[$];
    int index;
    int count = 0;
    foreach (reads[i]) begin
      index = rel_first_ar(ln_read_burst(reads[i].addr), 0);
      if (index < 0) fail($sformatf("no downstream AR for the read of %010x", reads[i].addr));
      issue_at.push_back(index < 0 ? rel_ar_cycle.size() : index);
    end
    foreach (reads[j])
      for (int i = 0; i < j; i++)
        if (ln_read_burst(reads[i].addr) != ln_read_burst(reads[j].addr)
            && issue_at[i] > issue_at[j]) begin
          count++;
          if (count <= 4)
            $display("%s: read of %010x accepted at %0d issued after the younger read of %010x accepted at %0d",
                     name, reads[i].addr, reads[i].t_addr, reads[j].addr, reads[j].t_addr);
          break;
        end
    return count;
  endfunction

  // The first ARs after a cycle, each with the acceptance of its read
  function automatic void ln_show_ars(string name, mcc_axi_txn reads[$], longint unsigned from,
                                      int count);
    int shown = 0;
    bit found;
    foreach (rel_ar_cycle[i]) begin
      if (rel_ar_cycle[i] < from || shown == count) continue;
      shown++;
      found = 1'b0;
      foreach (reads[j])
        if (!found && ln_read_burst(reads[j].addr) == rel_ar_burst[i]) begin
          $display("%s: AR %0d at %0d, burst %08x, read of %010x accepted at %0d", name, shown,
                   rel_ar_cycle[i], rel_ar_burst[i], reads[j].addr, reads[j].t_addr);
          found = 1'b1;
        end
      if (!found)
        $display("%s: AR %0d at %0d, burst %08x, row %06x, of no read listed", name, shown,
                 rel_ar_cycle[i], rel_ar_burst[i], rel_row_of(rel_ar_burst[i]));
    end
  endfunction

  // Architecture plan, section 3.9: the order never inverts, whatever the
  // wait. The DDR5 controller stops taking ARs; two filler reads take the AR
  // channel's two registers (the order after the stall with three and four
  // fillers shows two), and read A of a raw line follows 50 cycles later, so
  // that A is the line read offered at the port while it waits.
  // Younger reads arrive every 100 cycles and every 4 cycles from 960 to
  // 1,020 and from 1,980 to 2,040 cycles after A, so that their waits at the
  // release, taken modulo 1,024, exceed A's. Those of 1,000 and 2,000 cycles
  // after A are of segments never written, so the descriptor cache offers
  // their fills at their ages while the line reads queue behind A. The
  // controller takes ARs again 3,000 cycles after A. A's downstream AR must
  // come before that of every younger request. How many reads left out of
  // the order of acceptance is printed only: the Interface specification
  // (section 3.4) lets commands that reach the port after waiting 768 cycles
  // upstream go in the order of their units.
  task automatic t_age_hold_ar();
    localparam int SEGMENTS = 32;
    localparam int STALL    = 3_000;
    localparam int FILLERS  = 2;
    bit [39:0]       old_addr = {29'(SEGMENTS + 8), 5'd3, 6'd0};
    bit [39:0]       addr;
    mcc_axi_txn      old_read;
    mcc_axi_txn      younger[$];
    mcc_axi_txn      waited[$];
    bit [30:0]       young_bursts[$];
    int              empty_segs[$];
    longint unsigned release_cycle;
    int              old_index, before_old = 0, inversions, next = 0;
    bit [30:0]       old_burst;

    init_block(256, 2048);
    rel_fill_raw(0, SEGMENTS);
    rel_data[old_addr] = make_line(7);
    void'(write_line(8'h01, old_addr, rel_data[old_addr]));
    wait_all();
    flush_block();
    if (!rel_map_bursts()) return;
    old_burst = ln_read_burst(old_addr);
    rel_lines.delete();
    foreach (rel_data[a]) if (a != old_addr) rel_lines.push_back(a);
    rel_lines.shuffle();
    for (int segment = 64; segment < 256; segment++) empty_segs.push_back(segment);
    empty_segs.shuffle();

    // a stall this long is the case under test, so the progress watch allows it
    progress_slack = STALL + 1_000;
    rel_watch_start();
    u_dram.ar_stall_pct = 100;
    repeat (4) @(posedge clk);
    for (int i = 0; i < FILLERS; i++) begin
      waited.push_back(read_line(8'h70 + 8'(i), rel_lines[next++]));
      repeat (4) @(posedge clk);
    end
    repeat (50) @(posedge clk);
    old_read = read_line(8'h55, old_addr);
    while (!old_read.addr_done) @(posedge clk);
    waited.push_back(old_read);
    for (int d = 1; d < STALL - 50; d++) begin
      @(posedge clk);
      if (d % 100 == 0 || (d % 4 == 0 && ((d >= 960 && d <= 1_020) || (d >= 1_980 && d <= 2_040)))) begin
        if (d == 1_000 || d == 2_000) addr = {29'(empty_segs[d / 1_000]), 5'(d % 32), 6'd0};
        else addr = rel_lines[next++];
        younger.push_back(read_line(younger.size() % 8 == 7 ? 8'h55 : 8'(younger.size() % 8),
                                    addr));
        young_bursts.push_back(ln_read_burst(addr));
        waited.push_back(younger[$]);
      end
    end
    while (cycle < old_read.t_addr + STALL) @(posedge clk);
    release_cycle = cycle;
    u_dram.ar_stall_pct = 0;
    wait_all();
    rel_watch = 1'b0;
    progress_slack = 1_000;

    $display("age_hold_ar: read accepted at %0d, released at %0d, done at %0d, %0d younger reads",
             old_read.t_addr, release_cycle, old_read.t_done, younger.size());
    foreach (waited[i])
      if (!waited[i].done || waited[i].resp[0] != RESP_OKAY
          || waited[i].data[0] != (rel_data.exists(waited[i].addr) ? rel_data[waited[i].addr] : '0))
        fail($sformatf("read of %010x did not return its line OKAY", waited[i].addr));
    ln_show_ars("age_hold_ar", waited, release_cycle, 8);
    old_index = rel_first_ar(old_burst, 0);
    if (old_index < 0 || rel_ar_cycle[old_index] < release_cycle) begin
      fail("no downstream AR of the held read's burst after the release");
      return;
    end
    for (int i = 0; i < old_index; i++)
      if (rel_ar_burst[i] inside {young_bursts}) before_old++;
    $display("age_hold_ar: A's AR at %0d, %0d younger requests' ARs before it", rel_ar_cycle[old_index],
             before_old);
    figure("younger requests issued before a read held 3,000 cycles", real'(before_old),
           "requests", "0", before_old == 0);
    inversions = ln_inversions(waited, "age_hold_ar");
    $display("age_hold_ar: %0d reads waited at the release, %0d issued out of the order of acceptance",
             waited.size(), inversions);
    note($sformatf("AGEHOLDAR %0d %0d %0d", cycle, before_old, inversions));
  endtask

  // ==========================================================================
  // A row held 3,000 cycles behind the refresh port
  // ==========================================================================

  // Architecture plan, sections 3.8 and 3.9, Interface specification section
  // 7. Line X0's row reaches RH_THRESHOLD by repeated reads, and the refresh
  // port takes no request, so later accesses to the row are held aside. Read
  // A of line X1 of the same row is held from cycle t0, and younger reads of
  // other lines of the row follow every 250 cycles, held too; the one of
  // t0 + 2,000 has a wait that exceeds A's when both are taken modulo 1,024.
  // At t0 + 3,000 the refresh port takes the request, and all the held reads
  // can leave in the same cycle. No younger read of the bank may be issued
  // before A. How many of the held reads left out of the order of acceptance
  // is printed only, as in age_hold_ar.
  task automatic t_age_hold_nrr();
    localparam int THRESHOLD = 16;
    localparam int HOLD      = 3_000;
    localparam int STEP      = 250;
    bit [39:0]       row_lines[$];
    bit [23:0]       x_row, row;
    bit [30:0]       young_bursts[$];
    mcc_axi_txn      hammer[$];
    mcc_axi_txn      held[$];
    mcc_axi_txn      a;
    longint unsigned t0, release_cycle;
    int              inversions, before_a = 0, a_index;
    int              rows[bit [23:0]];

    init_block(64, 1024);
    rel_fill_raw(0, 32);
    flush_block();
    if (!rel_map_bursts()) return;

    // the row with the most raw lines
    foreach (rel_line_of[b]) begin
      row = rel_row_of(b);
      rows[row] = rows.exists(row) ? rows[row] + 1 : 1;
    end
    x_row = '0;
    foreach (rows[r]) if (!rows.exists(x_row) || rows[r] > rows[x_row]) x_row = r;
    foreach (rel_line_of[b]) if (rel_row_of(b) == x_row) row_lines.push_back(rel_line_of[b]);
    row_lines.shuffle();
    $display("age_hold_nrr: row %06x holds %0d raw lines", x_row, row_lines.size());
    if (row_lines.size() < 16) begin
      fail("too few raw lines in one row for the test");
      return;
    end

    u_lite.wr(REG_RH_THRESHOLD, THRESHOLD);
    u_lite.wr(REG_RH_CLEAR_INTERVAL, THRESHOLD * 65 * 26);
    u_dram.set_rh_threshold(THRESHOLD);
    u_dram.nrr_hold = 1'b1;
    for (int i = 0; i < THRESHOLD + 2; i++) hammer.push_back(read_line(8'(i % 4), row_lines[0]));
    start_wait_nrr();
    if (!nrr_valid) begin
      fail("no refresh request raised by the hammered row");
      return;
    end

    // a hold this long is the case under test, so the progress watch allows it
    progress_slack = HOLD + 1_000;
    rel_watch_start();
    t0 = cycle;
    a  = read_line(8'h60, row_lines[1]);
    held.push_back(a);
    for (int i = 2; i < 16; i++) begin
      repeat (STEP) @(posedge clk);
      if (cycle >= t0 + HOLD - 100) break;
      held.push_back(read_line(8'h60 + 8'(i % 8), row_lines[i]));
      young_bursts.push_back(ln_read_burst(row_lines[i]));
    end
    while (cycle < t0 + HOLD) @(posedge clk);
    release_cycle = cycle;
    u_dram.set_rh_threshold(0);
    u_dram.nrr_hold = 1'b0;
    wait_all();
    rel_watch = 1'b0;
    progress_slack = 1_000;

    foreach (held[i]) begin
      if (!held[i].done || held[i].resp[0] != RESP_OKAY || held[i].data[0] != rel_data[held[i].addr])
        fail($sformatf("read of %010x did not return its line OKAY", held[i].addr));
      if (held[i].t_first < release_cycle)
        fail($sformatf("held read of %010x returned at %0d, before the release", held[i].addr,
                       held[i].t_first));
    end
    ln_show_ars("age_hold_nrr", held, release_cycle, 8);
    a_index = rel_first_ar(ln_read_burst(a.addr), 0);
    if (a_index < 0 || rel_ar_cycle[a_index] < release_cycle) begin
      fail("no AR of read A after the release");
      return;
    end
    for (int i = 0; i < a_index; i++) if (rel_ar_burst[i] inside {young_bursts}) before_a++;
    inversions = ln_inversions(held, "age_hold_nrr");
    $display("age_hold_nrr: read A accepted at %0d, issued at %0d, %0d held reads, %0d younger ARs before A",
             a.t_addr, rel_ar_cycle[a_index], held.size(), before_a);
    figure("younger reads of the bank issued before a row held 3,000 cycles", real'(before_a),
           "reads", "0", before_a == 0);
    $display("age_hold_nrr: %0d held reads issued out of the order of acceptance", inversions);
    note($sformatf("AGEHOLDNRR %0d %0d %0d", cycle, before_a, inversions));
    u_lite.wr(REG_RH_THRESHOLD, 32'h1000);
    u_lite.wr(REG_RH_CLEAR_INTERVAL, 32'h0069_A000);
  endtask

  task automatic start_wait_nrr();
    longint unsigned start = cycle;
    while (!nrr_valid && cycle - start < 5_000) @(posedge clk);
    repeat (200) @(posedge clk);
  endtask

  // ==========================================================================
  // Scrub-rewrite promotion with demand served first
  // ==========================================================================

  // Scrub reads offered to the downstream arbiter, by burst, while watched
  bit [30:0] ln_scrub_offers[$];
  bit        ln_scrub_watch;

  always @(posedge clk) begin
    if (rst_n && ln_scrub_watch)
      for (int r = 0; r < $size(u_dut.ds_valid); r++)
        if (u_dut.ds_valid[r] && !u_dut.ds_req[r].write
            && u_dut.ds_req[r].tag.kind == mcc_pkg::TAG_SCRUB)
          ln_scrub_offers.push_back(u_dut.ds_req[r].burst);
  end

  // Known issues, section 5, scrub-rewrite promotion: every trial of
  // verif_release_scrub_promote had a background scrub read take the first
  // slot after the stall. Here the scrubber reads every 32 cycles until it
  // reads the faulty burst; the controller then stops taking ARs, a demand
  // read R0 of segments 1 to 8 is issued at once, before the rewrite exists,
  // and SCRUB_INTERVAL is raised to 20,000, which applies to the wait in
  // progress, so no scrub read is offered when the controller takes ARs
  // again. R0, the oldest command, leaves first, and a demand command has
  // then been served since the background command waited. Otherwise as
  // verif_release_scrub_promote: the rewrite's read must leave before every
  // younger host read, the host write completes OKAY and every line reads
  // back as written. A trial counts when the rewrite held the burst before the
  // write; at least one must also have R0 as the first AR after the stall.
  task automatic t_scrub_promote_demand();
    localparam int TRIALS  = 4;
    localparam int YOUNGER = 24;
    localparam int HOLD    = 300;
    localparam int LIMIT   = 40_000;
    bit [39:0]       addr;
    bit [30:0]       burst;
    bit [511:0]      new_data, data;
    bit [1:0]        resp;
    bit [39:0]       younger_lines[$];
    mcc_axi_txn      host_write;
    int unsigned     reads_before;
    longint unsigned start, release_cycle;
    int              reread, rewrite, ahead, others, first_ar, next = 0, reached = 0;
    int              demand_first = 0, gran, code;
    bit [30:0]       first_burst;
    bit              scrub_first;

    init_block(64, 1024);
    u_lite.wr(REG_CORR_LIMIT, 32'hffff);
    rel_fill_raw(0, 9);
    flush_block();
    if (!rel_map_bursts()) return;
    for (int segment = 1; segment < 9; segment++)
      for (int line = 0; line < 32; line++) younger_lines.push_back({29'(segment), 5'(line), 6'd0});
    younger_lines.shuffle();

    u_lite.wr(REG_SCRUB_INTERVAL, 32);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    for (int trial = 0; trial < TRIALS; trial++) begin
      addr  = {29'd0, 5'(2 * trial), 6'd0};
      burst = image_burst(addr, gran, code);
      reads_before = u_dram.reads_of(burst);
      u_dram.add_burst_fault(burst, 3, u_dram.FAULT_DEVICE, '0, 1'b1, 0);

      start = cycle;
      while (u_dram.reads_of(burst) == reads_before && cycle - start < LIMIT) @(posedge clk);
      if (u_dram.reads_of(burst) == reads_before) begin
        fail($sformatf("no scrub read of burst %08x within %0d cycles", burst, LIMIT));
        break;
      end
      u_dram.ar_stall_pct = 100;
      rel_watch_start();
      void'(read_line(8'h4f, younger_lines[next]));
      first_burst = image_burst(younger_lines[next], gran, code);
      next = (next + 1) % younger_lines.size();
      u_lite.wr(REG_SCRUB_INTERVAL, 20_000);
      ln_scrub_offers.delete();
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
      ln_scrub_watch = 1'b1;
      u_dram.ar_stall_pct = 0;
      u_host.wait_txn(host_write);
      wait_all();
      ln_scrub_watch = 1'b0;
      u_dram.clear_faults();
      rel_watch = 1'b0;
      u_lite.wr(REG_SCRUB_INTERVAL, 32);

      rewrite = -1;
      foreach (rel_aw_burst[i])
        if (rewrite < 0 && rel_aw_burst[i] == burst && rel_aw_cycle[i] > host_write.t_addr)
          rewrite = i;
      reread   = rel_first_ar(burst, release_cycle);
      first_ar = -1;
      foreach (rel_ar_cycle[i]) if (first_ar < 0 && rel_ar_cycle[i] >= release_cycle) first_ar = i;
      scrub_first = 1'b0;
      if (first_ar >= 0)
        foreach (ln_scrub_offers[i]) if (ln_scrub_offers[i] == rel_ar_burst[first_ar]) scrub_first = 1'b1;
      if (host_write.resp[0] != RESP_OKAY) fail($sformatf("trial %0d: write answered %0d", trial,
                                                           host_write.resp[0]));
      if (rewrite < 0 || reread < 0) begin
        fail($sformatf("trial %0d: no downstream write or read of burst %08x after the host write",
                       trial, burst));
        continue;
      end
      if (rel_w_data[rewrite] != rel_data[addr] || rel_ar_cycle[reread] > rel_aw_cycle[rewrite]) begin
        $display("scrub_promote_demand: trial %0d, the host write took burst %08x first", trial,
                 burst);
        rel_data[addr] = new_data;
        continue;
      end
      reached++;
      if (!scrub_first && first_ar >= 0 && rel_ar_burst[first_ar] == first_burst) demand_first++;

      ahead  = 0;
      others = 0;
      for (int i = 0; i < reread; i++)
        if (rel_ar_cycle[i] >= release_cycle) begin
          if (rel_line_of.exists(rel_ar_burst[i]) && rel_line_of[rel_ar_burst[i]][39:11] != 0
              && rel_ar_burst[i] != first_burst)
            ahead++;
          else
            others++;
        end
      $display("%s", $sformatf({"scrub_promote_demand: trial %0d, first AR after the stall %s %s,",
               " rewrite of burst %08x read again at %0d after %0d younger host reads and %0d",
               " other reads (R0 among them), %0d scrub reads offered"}, trial,
               scrub_first ? "a scrub read" : "no scrub read",
               (first_ar >= 0 && rel_ar_burst[first_ar] == first_burst) ? "and the older demand read R0"
                                                                      : "and not R0", burst, rel_ar_cycle[reread], ahead,
               others, ln_scrub_offers.size()));
      note($sformatf("SCRUBDEMAND %0d %0d %08x %0d %0d", cycle, trial, burst, ahead, scrub_first));
      if (ahead != 0)
        fail($sformatf({"trial %0d: %0d younger host reads issued before the rewrite that the",
                        " older write waits on"}, trial, ahead));
      rel_data[addr] = new_data;
    end

    set_ctrl(1 << CTRL_ENABLE_LSB);
    for (int trial = 0; trial < TRIALS; trial++) begin
      addr = {29'd0, 5'(2 * trial), 6'd0};
      read_wait(addr, data, resp);
      if (resp != RESP_OKAY || data != rel_data[addr])
        fail($sformatf("line %010x reads back %0d with other data than written", addr, resp));
    end
    $display("scrub_promote_demand: %0d of %0d trials had the write wait on the rewrite, %0d of them with R0 first",
             reached, TRIALS, demand_first);
    if (reached == 0) fail("no host write waited on a scrub rewrite of its burst");
    else if (demand_first == 0) fail("no trial had the demand read R0 first after the stall");
  endtask
