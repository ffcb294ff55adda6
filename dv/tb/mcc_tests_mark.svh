// ============================================================================
// mcc_tests_mark.svh : poison marks racing writes, fills, prefetches and reads
// ============================================================================

  localparam int MARK_RUNS = 3;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_mark_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "poison_mark_rewrite":  t_poison_mark_rewrite();
      "poison_mark_grow":     t_poison_mark_grow();
      "poison_mark_fill":     t_poison_mark_fill();
      "poison_mark_prefetch": t_poison_mark_prefetch();
      "poison_read_unmarked": t_poison_read_unmarked();
      "poison_decode":        t_poison_decode();
      default:                found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Codewords
  // ==========================================================================

  // S0 in bits [15:8] and S1 in bits [7:0] of codeword j of a stored burst
  function automatic bit [15:0] codeword_syndromes(bit [511:0] data, bit [127:0] user,
                                                   int codeword);
    bit [7:0] symbol;
    bit [7:0] s0 = '0;
    bit [7:0] s1 = '0;
    for (int position = 0; position < 10; position++) begin
      if (position < 8)
        symbol = {data[32*(2*codeword+1)+4*position+:4], data[32*(2*codeword)+4*position+:4]};
      else
        symbol = {user[8*(2*codeword+1)+4*(position-8)+:4],
                  user[8*(2*codeword)+4*(position-8)+:4]};
      s0 ^= symbol;
      s1 ^= gf_mul(symbol, locator(position));
    end
    return {s0, s1};
  endfunction

  function automatic bit granules_poisoned(bit [511:0] data, bit [127:0] user, int first,
                                           int count);
    for (int codeword = first; codeword < first + count; codeword++)
      if (codeword_syndromes(data, user, codeword) != {8'h00, POISON_SYNDROME}) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit granules_clean(bit [511:0] data, bit [127:0] user, int first, int count);
    for (int codeword = first; codeword < first + count; codeword++)
      if (codeword_syndromes(data, user, codeword) != 16'h0000) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Faults
  // ==========================================================================

  // The same symbol error on data devices 1 and 6 gives S0 = 0 and S1 = 0x3F,
  // so the codewords decode uncorrectable and never as poison.
  function automatic void break_granules(bit [30:0] burst, int first, int count, bit permanent);
    bit [63:0] pattern = '0;
    for (int codeword = first; codeword < first + count; codeword++)
      pattern |= symbol_pattern(codeword, 8'h03);
    u_dram.add_burst_fault(burst, 1, 2, pattern, permanent, 1);
    u_dram.add_burst_fault(burst, 6, 2, pattern, permanent, 1);
  endfunction

  // Smallest symbol error on a device that a poisoned codeword cannot take
  // for a correction of any other device, so that it stays uncorrectable
  function automatic bit [7:0] plain_error(int device);
    bit taken;
    for (int error = 1; error < 256; error++) begin
      taken = 1'b0;
      for (int other = 0; other < 10; other++)
        if (other != device && 8'(error) == mimic_error(device, other)) taken = 1'b1;
      if (!taken) return 8'(error);
    end
    return 8'h01;
  endfunction

  // One device wrong in codewords first to first + count - 1 of the next read
  function automatic void device_error(bit [30:0] burst, int device, int first, int count);
    bit [63:0] pattern = '0;
    for (int codeword = first; codeword < first + count; codeword++)
      pattern |= symbol_pattern(codeword, plain_error(device));
    u_dram.add_burst_fault(burst, device, 0, pattern, 1'b0, 1);
  endfunction

  // ==========================================================================
  // DRAM traffic
  // ==========================================================================

  task automatic wait_read_issue(bit [30:0] burst, longint unsigned after, string what,
                                 output longint unsigned issued);
    longint unsigned start = cycle;
    issued = 0;
    forever begin
      if (u_dram.issues.exists(burst))
        for (int index = 0; index < u_dram.issues[burst].size(); index++)
          if (u_dram.issues[burst][index] >= after) begin
            issued = u_dram.issues[burst][index];
            return;
          end
      if (cycle - start > 5_000) begin
        fail($sformatf("%s: no read of burst %08x within 5000 cycles", what, burst));
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_read_return(bit [30:0] burst, longint unsigned after, string what,
                                  output longint unsigned returned);
    longint unsigned start = cycle;
    returned = 0;
    forever begin
      returned = read_return(burst, after);
      if (returned != 0) return;
      if (cycle - start > 5_000) begin
        fail($sformatf("%s: no read of burst %08x returned within 5000 cycles", what, burst));
        return;
      end
      @(posedge clk);
    end
  endtask

  function automatic longint unsigned read_return(bit [30:0] burst, longint unsigned after);
    if (u_dram.returns.exists(burst))
      for (int index = 0; index < u_dram.returns[burst].size(); index++)
        if (u_dram.returns[burst][index] >= after) return u_dram.returns[burst][index];
    return 0;
  endfunction

  function automatic int burst_write(bit [30:0] burst, longint unsigned after);
    if (u_dram.written.exists(burst))
      for (int index = 0; index < u_dram.written[burst].size(); index++)
        if (u_dram.written[burst][index].cycle >= after) return index;
    return -1;
  endfunction

  // ==========================================================================
  // Set-up and checks
  // ==========================================================================

  task automatic place_lines(bit [28:0] segment, int first, int codes[], output bit [511:0] data[]);
    bit [1:0] resp;
    data = new[codes.size()];
    foreach (codes[index]) begin
      data[index] = make_line(codes[index]);
      write_wait({segment, 5'(first + index), 6'd0}, data[index], '1, resp);
      if (resp != RESP_OKAY)
        fail($sformatf("set-up write of segment %0d line %0d answered %0d", segment,
                       first + index, resp));
    end
  endtask

  // Burst of a line after a flush; fails unless it holds the expected place
  function automatic bit [30:0] placed(bit [28:0] segment, int line, int code, int gran,
                                       string what);
    int        stored_gran, stored_code;
    bit [30:0] burst = image_burst({segment, 5'(line), 6'd0}, stored_gran, stored_code);
    if (stored_code != code || stored_gran != gran)
      fail($sformatf("%s: line %0d stored as code %0d at granule %0d, expected code %0d at %0d",
                     what, line, stored_code, stored_gran, code, gran));
    return burst;
  endfunction

  task automatic expect_line(bit [28:0] segment, int line, bit [511:0] expected, string what);
    bit [511:0] data;
    bit [1:0]   resp;
    read_wait({segment, 5'(line), 6'd0}, data, resp);
    if (resp != RESP_OKAY)
      fail($sformatf("%s: read of line %0d answered %0d, expected OKAY", what, line, resp));
    else if (data != expected)
      fail($sformatf("%s: read of line %0d returns other data than its last write", what, line));
  endtask

  // A marked line answers SLVERR without reading its burst
  task automatic expect_marked(bit [28:0] segment, int line, bit [30:0] burst, string what);
    bit [511:0]  data;
    bit [1:0]    resp;
    int unsigned reads = u_dram.reads_of(burst);
    read_wait({segment, 5'(line), 6'd0}, data, resp);
    if (resp != RESP_SLVERR)
      fail($sformatf("%s: read of poisoned line %0d answered %0d, expected SLVERR", what, line,
                     resp));
    if (u_dram.reads_of(burst) != reads)
      fail($sformatf("%s: read of poisoned line %0d read DRAM, so the line is not marked", what,
                     line));
  endtask

  function automatic void expect_poison_mask(bit [28:0] segment, bit [31:0] expected,
                                             string what);
    bit [31:0] stored = image_desc(segment).poison;
    if (stored != expected)
      fail($sformatf("%s: stored poison mask of segment %0d is %08x, expected %08x", what, segment,
                     stored, expected));
  endfunction

  // An updated descriptor stays in the write buffer, where it cannot be a
  // victim, until updates of other segments push it out, and a miss takes a
  // clean way before a dirty one. Writes to 20 other segments, spaced with
  // steps that never repeat so that they form no stream, and then writes to
  // 12 set-mates leave every way of the set dirty and push the descriptor
  // out of the cache.
  task automatic evict_descriptor(bit [28:0] segment, string what);
    mcc_axi_txn others[$];
    mcc_axi_txn mates[$];
    bit [28:0]  other;
    for (int index = 0; index < 20; index++) begin
      other = segment + 29'(1000 + 7 * index * index);
      others.push_back(write_line(8'(64 + index), {other, 5'd31, 6'd0}, make_line(1)));
    end
    foreach (others[index]) expect_okay(others[index], $sformatf("%s: write of segment %0d", what,
                                                                 segment + 1000 + 7 * index * index));
    for (int mate = 1; mate <= 12; mate++)
      mates.push_back(write_line(8'(32 + mate), {segment + 29'(SETS * mate), 5'd0, 6'd0},
                                 make_line(1)));
    foreach (mates[index]) expect_okay(mates[index], $sformatf("%s: write of set-mate %0d", what,
                                                               index + 1));
  endtask

  // ==========================================================================
  // Full write of the marked line during the group's read
  // ==========================================================================

  // Lines 0 to 3 of codes 1, 2, 2 and 3 fill one burst. A write of line 3 (L)
  // forms a group whose read is slowed and finds line 1 (N) uncorrectable.
  // While that read is out, N is written whole at its old size, so it keeps
  // its place and its group waits for the burst. The mark of N's granules
  // comes after N's write, which must still read back as written.
  task automatic t_poison_mark_rewrite();
    localparam int GROUP_LATENCY = 400;
    int              delays[MARK_RUNS] = '{20, 150, 250};
    bit [28:0]       segment;
    bit [30:0]       burst;
    bit [511:0]      data[4];
    mcc_axi_txn      group, rewrite;
    longint unsigned start, group_ar, group_r;
    int              poisoned, healed, reached;
    string           what;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;

    for (int run = 0; run < MARK_RUNS; run++) begin
      what    = $sformatf("run %0d", run);
      segment = 29'(5 + run);
      layout_poison_segment(segment, data);
      flush_block();
      burst = placed(segment, 0, 1, 0, what);
      if (placed(segment, 1, 2, 1, what) != burst || placed(segment, 3, 3, 5, what) != burst)
        fail($sformatf("%s: lines 0, 1 and 3 are not stored in one burst", what));

      // group of L with a slow read that finds N uncorrectable
      break_granules(burst, 1, 2, 1'b0);
      u_dram.delay_read(burst, GROUP_LATENCY);
      start   = cycle;
      data[3] = make_line(3);
      group   = write_line(8'd1, {segment, 5'd3, 6'd0}, data[3]);
      wait_read_issue(burst, start, what, group_ar);

      // N written whole while the read is out
      repeat (delays[run]) @(posedge clk);
      data[1] = make_line(2);
      rewrite = write_line(8'd2, {segment, 5'd1, 6'd0}, data[1]);
      expect_okay(group, $sformatf("%s: write of L beside an uncorrectable N", what));
      expect_okay(rewrite, $sformatf("%s: full write of N", what));

      // Reach: N's write was in the block long before the group's read
      // landed, the group then wrote N's granules poisoned, and N's own group
      // wrote them clean after it.
      group_r  = read_return(burst, group_ar + 1);
      poisoned = burst_write(burst, group_r);
      healed   = poisoned < 0 ? -1 : burst_write(burst, u_dram.written[burst][poisoned].cycle + 1);
      if (group_r == 0 || !rewrite.addr_done || rewrite.t_addr + 100 > group_r)
        fail($sformatf("%s: race not reached, N's AW at %0d and the group's read back at %0d",
                       what, rewrite.t_addr, group_r));
      else if (poisoned < 0 || !granules_poisoned(u_dram.written[burst][poisoned].data,
                                                  u_dram.written[burst][poisoned].user, 1, 2))
        fail($sformatf("%s: race not reached, the group did not write N poisoned", what));
      else if (healed < 0 || !granules_clean(u_dram.written[burst][healed].data,
                                             u_dram.written[burst][healed].user, 1, 2))
        fail($sformatf("%s: N's own group did not write N clean after the poisoned write", what));
      else
        reached++;

      // every line reads back as last written
      for (int line = 0; line < 4; line++) expect_line(segment, line, data[line], what);
      flush_block();
      expect_poison_mask(segment, '0, what);
    end
    $display("poison_mark_rewrite: race reached in %0d of %0d runs", reached, MARK_RUNS);
  endtask

  // ==========================================================================
  // Granules of the marked line taken by a growing neighbour
  // ==========================================================================

  // Raw lines 0 and 1 take bursts 0 and 1, and burst 2 holds K (line 2, code
  // 2, granules 0 and 1), N (line 3, code 3, granules 2 to 4) and L (line 4,
  // code 3, granules 5 to 7). A write of L forms a group whose slowed read
  // finds N uncorrectable. While the read is out, N is written raw and moves
  // to the tail, and K grows to code 4. K does not end at the tail, so it
  // moves there too and never takes N's old granules. The mark of granules 2
  // to 4 must mark neither. The last runs deallocate the segment instead, and
  // the mark must not mark the line placed next in the freed burst.
  task automatic t_poison_mark_grow();
    localparam int GROUP_LATENCY   = 500;
    localparam int DEALLOC_LATENCY = 1500;
    int              delays[MARK_RUNS] = '{20, 120, 240};
    bit [28:0]       segment;
    bit [30:0]       burst, moved;
    bit [511:0]      data[];
    mcc_axi_txn      group, move, grow;
    longint unsigned start, group_ar, group_r, freed;
    int              gran, code, poisoned, healed, reached;
    bit [511:0]      line_x;
    bit [1:0]        resp;
    string           what;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;

    for (int run = 0; run < MARK_RUNS; run++) begin
      what    = $sformatf("run %0d", run);
      segment = 29'(5 + run);
      place_lines(segment, 0, '{7, 7, 2, 3, 3}, data);
      flush_block();
      burst = placed(segment, 2, 2, 0, what);
      if (placed(segment, 3, 3, 2, what) != burst || placed(segment, 4, 3, 5, what) != burst)
        fail($sformatf("%s: lines 2, 3 and 4 are not stored in one burst", what));

      // group of L with a slow read that finds N uncorrectable
      break_granules(burst, 2, 3, 1'b0);
      u_dram.delay_read(burst, GROUP_LATENCY);
      start   = cycle;
      data[4] = make_line(3);
      group   = write_line(8'd1, {segment, 5'd4, 6'd0}, data[4]);
      wait_read_issue(burst, start, what, group_ar);

      // N moves to the tail, then K grows into N's old granules
      repeat (delays[run]) @(posedge clk);
      data[3] = make_line(7);
      move    = write_line(8'd2, {segment, 5'd3, 6'd0}, data[3]);
      expect_okay(move, $sformatf("%s: raw write of N", what));
      data[2] = make_line(4);
      grow    = write_line(8'd3, {segment, 5'd2, 6'd0}, data[2]);
      expect_okay(group, $sformatf("%s: write of L beside an uncorrectable N", what));
      expect_okay(grow, $sformatf("%s: growing write of K", what));

      // Reach: N had moved and K's write was in the block long before the
      // group's read landed, and the group wrote granules 2 to 4 poisoned.
      // K's own group writes the burst at the tail, so nothing heals them.
      group_r  = read_return(burst, group_ar + 1);
      poisoned = burst_write(burst, group_r);
      if (group_r == 0 || move.t_done > group_r || !grow.addr_done || grow.t_addr + 100 > group_r)
        fail($sformatf({"%s: race not reached, N's B at %0d, K's AW at %0d and the group's read",
                        " back at %0d"}, what, move.t_done, grow.t_addr, group_r));
      else if (poisoned < 0 || !granules_poisoned(u_dram.written[burst][poisoned].data,
                                                  u_dram.written[burst][poisoned].user, 2, 3))
        fail($sformatf("%s: race not reached, the group did not write granules 2 to 4 poisoned",
                       what));
      else
        reached++;

      for (int line = 0; line < 5; line++) expect_line(segment, line, data[line], what);
      flush_block();
      if (placed(segment, 2, 4, 0, what) == burst)
        fail($sformatf("%s: K did not move to the tail", what));
      moved = image_burst({segment, 5'd3, 6'd0}, gran, code);
      if (code != 7 || moved == burst) fail($sformatf("%s: N did not move to another burst", what));
      expect_poison_mask(segment, '0, what);
    end
    $display("poison_mark_grow: race reached in %0d of %0d runs", reached, MARK_RUNS);

    // Deallocate: the same layout, then the segment is deallocated while the
    // group's read is out, two empty segments take the chunks on offer above
    // the freed one, raw lines 0 and 1 and a code-3 line X are written to it
    // again, and X lands in granules 0 to 2 of the freed burst 2.
    for (int run = 0; run < 2; run++) begin
      what    = $sformatf("deallocate run %0d", run);
      segment = 29'(12 + run);
      place_lines(segment, 0, '{7, 7, 2, 3, 3}, data);
      flush_block();
      burst = placed(segment, 2, 2, 0, what);
      if (placed(segment, 3, 3, 2, what) != burst || placed(segment, 4, 3, 5, what) != burst)
        fail($sformatf("%s: lines 2, 3 and 4 are not stored in one burst", what));

      // group of L with a slow read that finds N uncorrectable
      break_granules(burst, 2, 3, 1'b0);
      u_dram.delay_read(burst, DEALLOC_LATENCY);
      start = cycle;
      group = write_line(8'd1, {segment, 5'd4, 6'd0}, make_line(3));
      wait_read_issue(burst, start, what, group_ar);

      // deallocate, then new lines placed from granule 0 of a free chunk
      repeat (20 + 100 * run) @(posedge clk);
      dealloc_block(32'(segment), 1);
      freed = cycle;
      // two empty segments take the two chunks on offer above the freed one
      for (int k = 0; k < 2; k++)
        write_wait({29'(200 + 2 * run + k), 5'd0, 6'd0}, make_line(7), '1, resp);
      for (int line = 0; line < 2; line++) begin
        data[line] = make_line(7);
        write_wait({segment, 5'(line), 6'd0}, data[line], '1, resp);
        if (resp != RESP_OKAY)
          fail($sformatf("%s: raw write of line %0d after the deallocate answered %0d", what, line,
                         resp));
      end
      line_x  = make_line(3);
      grow    = write_line(8'd3, {segment, 5'd5, 6'd0}, line_x);
      expect_okay(grow, $sformatf("%s: write of X", what));
      u_host.wait_txn(group);

      // Reach: the deallocate ended and X's write was in the block long
      // before the group's read landed, the group wrote granules 2 to 4
      // poisoned, and X's group then wrote granules 0 to 2 of the same burst
      // clean.
      group_r  = read_return(burst, group_ar + 1);
      poisoned = burst_write(burst, group_r);
      healed   = poisoned < 0 ? -1 : burst_write(burst, u_dram.written[burst][poisoned].cycle + 1);
      if (group_r == 0 || freed > group_r || !grow.addr_done || grow.t_addr + 100 > group_r)
        fail($sformatf({"%s: race not reached, deallocate done at %0d, X's AW at %0d and the",
                        " group's read back at %0d"}, what, freed, grow.t_addr, group_r));
      else if (poisoned < 0 || !granules_poisoned(u_dram.written[burst][poisoned].data,
                                                  u_dram.written[burst][poisoned].user, 2, 3))
        fail($sformatf("%s: race not reached, the group did not write granules 2 to 4 poisoned",
                       what));
      else if (healed < 0 || !granules_clean(u_dram.written[burst][healed].data,
                                             u_dram.written[burst][healed].user, 0, 3))
        fail($sformatf("%s: race not reached, X was not written to the freed burst", what));

      // X and the rewritten lines read back, the others are zero
      expect_line(segment, 5, line_x, what);
      for (int line = 0; line < 2; line++) expect_line(segment, line, data[line], what);
      for (int line = 2; line < 4; line++) expect_line(segment, line, '0, what);
      flush_block();
      if (placed(segment, 5, 3, 0, what) != burst)
        fail($sformatf("%s: race not reached, X is not stored in the freed burst", what));
      expect_poison_mask(segment, '0, what);
    end
  endtask

  // ==========================================================================
  // Two marks on one fill
  // ==========================================================================

  // Bursts 0 to 3 of segment A each hold M (code 3, granules 0 to 2), N
  // (code 3, granules 3 to 5) and L (code 2, granules 6 and 7). Writes of
  // every L form four groups whose slowed reads find every N uncorrectable.
  // Set-mates push A's descriptor out while the reads are out, and a read of
  // A starts a fill timed to land after all four reads, so every mark finds
  // the fill under way. Every N must end marked.
  task automatic t_poison_mark_fill();
    localparam int        GROUPS        = 4;
    localparam int        GROUP_LATENCY = 900;
    localparam bit [28:0] SEGMENT       = 29'd7;
    localparam int        DEVICE        = 4;
    bit [30:0]       burst[GROUPS];
    bit [511:0]      data[];
    bit [31:0]       marks;
    mcc_axi_txn      group[GROUPS], probe;
    longint unsigned start, evicted, group_ar[GROUPS], group_r[GROUPS], fill_ar, fill_r;
    longint unsigned last_group;
    int              poisoned;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;

    place_lines(SEGMENT, 0, '{3, 3, 2, 3, 3, 2, 3, 3, 2, 3, 3, 2}, data);
    flush_block();
    marks = '0;
    for (int index = 0; index < GROUPS; index++) begin
      burst[index] = placed(SEGMENT, 3 * index, 3, 0, "set-up");
      if (placed(SEGMENT, 3 * index + 1, 3, 3, "set-up") != burst[index]
          || placed(SEGMENT, 3 * index + 2, 2, 6, "set-up") != burst[index])
        fail($sformatf("set-up: lines %0d to %0d are not stored in one burst", 3 * index,
                       3 * index + 2));
      for (int other = 0; other < index; other++)
        if (burst[other] == burst[index])
          fail($sformatf("set-up: groups %0d and %0d of lines share one burst", other, index));
      marks[3*index+1] = 1'b1;
    end

    // four groups with slow reads that find N uncorrectable
    start = cycle;
    for (int index = 0; index < GROUPS; index++) begin
      break_granules(burst[index], 3, 3, 1'b0);
      u_dram.delay_read(burst[index], GROUP_LATENCY);
      data[3*index+2] = make_line(2);
      group[index] = write_line(8'(1 + index), {SEGMENT, 5'(3 * index + 2), 6'd0},
                                data[3*index+2]);
    end
    last_group = 0;
    for (int index = 0; index < GROUPS; index++) begin
      wait_read_issue(burst[index], start, $sformatf("group %0d", index), group_ar[index]);
      if (group_ar[index] + GROUP_LATENCY > last_group) last_group = group_ar[index] + GROUP_LATENCY;
    end

    // A leaves the cache, then a fill of A lands after every group read
    evicted = cycle;
    evict_descriptor(SEGMENT, "eviction");
    if (cycle + 100 > last_group) fail("eviction took until the group reads were due");
    u_dram.delay_read(desc_burst(SEGMENT), int'(last_group + 150 - cycle));
    start = cycle;
    probe = read_line(8'd7, {SEGMENT, 5'd20, 6'd0});
    wait_read_issue(desc_burst(SEGMENT), start, "fill of A", fill_ar);
    expect_okay(probe, "read of A that starts the fill");
    for (int index = 0; index < GROUPS; index++)
      expect_okay(group[index], $sformatf("write of L in burst %0d", index));

    // Reach: every group read landed while the one fill of A was out, and
    // every group then wrote its N poisoned.
    fill_r = read_return(desc_burst(SEGMENT), fill_ar + 1);
    for (int index = 0; index < GROUPS; index++) begin
      group_r[index] = read_return(burst[index], group_ar[index] + 1);
      poisoned = burst_write(burst[index], group_r[index]);
      if (group_r[index] == 0 || fill_ar > group_r[index] || fill_r < group_r[index])
        fail($sformatf("race not reached: group %0d read back at %0d, fill of A out from %0d to %0d",
                       index, group_r[index], fill_ar, fill_r));
      else if (poisoned < 0
               || !granules_poisoned(u_dram.written[burst[index]][poisoned].data,
                                     u_dram.written[burst[index]][poisoned].user, 3, 3))
        fail($sformatf("race not reached: group %0d did not write its N poisoned", index));
    end
    for (int index = 0; index < u_dram.issues[desc_burst(SEGMENT)].size(); index++)
      if (u_dram.issues[desc_burst(SEGMENT)][index] >= evicted
          && u_dram.issues[desc_burst(SEGMENT)][index] != fill_ar
          && u_dram.issues[desc_burst(SEGMENT)][index] <= fill_r)
        fail($sformatf("race not reached: A's descriptor also read at %0d while the fill was out",
                       u_dram.issues[desc_burst(SEGMENT)][index]));

    // every N marked, and a device fault leaves the good lines correctable
    for (int index = 0; index < GROUPS; index++)
      expect_marked(SEGMENT, 3 * index + 1, burst[index], $sformatf("burst %0d", index));
    for (int index = 0; index < GROUPS; index++) begin
      device_error(burst[index], DEVICE, 0, 8);
      expect_line(SEGMENT, 3 * index, data[3*index], $sformatf("burst %0d, device %0d faulty",
                                                               index, DEVICE));
      device_error(burst[index], DEVICE, 0, 8);
      expect_line(SEGMENT, 3 * index + 2, data[3*index+2],
                  $sformatf("burst %0d, device %0d faulty", index, DEVICE));
    end
    u_dram.clear_faults();
    flush_block();
    expect_poison_mask(SEGMENT, marks, "after every mark");
  endtask

  // ==========================================================================
  // Prefetch fill beside a mark's own descriptor read
  // ==========================================================================

  // Burst 0 of A holds M (code 3), N (code 3) and L (code 2). A write of L
  // forms a group whose slowed read finds N uncorrectable, and set-mates push
  // A's descriptor out meanwhile, so the mark reads the descriptor with a tag
  // of its own. Demand reads of A - 3 and A - 2 train a stream, and a read of
  // A - 1 at a swept offset from the landing of the group's read confirms it
  // and probes A. The first read of A's descriptor after that is held in
  // DRAM longer than the second, so that in some runs a prefetch read of A
  // issued before the group's read landed is still out when the mark's own
  // read lands. A later write makes A's entry dirty, and its write-back must
  // keep N marked.
  //
  // The port does not name the purpose of a read, because the block chooses
  // its IDs (Interface 2.5), so each read of A is placed by its cause. The
  // mark is made from the group read's response, so a read of A issued no
  // later than that response is a prefetch fill, the only other reader of A
  // here. The mark's own read is the one read of A issued after the group
  // read landed and before the marked copy was written back. A run with two
  // such reads counts as undecided, not as reached.
  task automatic t_poison_mark_prefetch();
    localparam int GROUP_LATENCY = 1000;
    localparam int FIRST_LATENCY = 200;
    localparam int NEXT_LATENCY  = 120;
    localparam int DEVICE        = 4;
    localparam int RUNS          = 24;
    bit [28:0]       segment;
    bit [30:0]       burst, descriptor;
    bit [511:0]      data[];
    bit [511:0]      extra;
    bit [31:0]       prefetches, prefetches_after;
    mcc_axi_txn      group, trigger;
    longint unsigned start, armed, group_ar, group_r, mark_ar, mark_r, fill_ar, fill_r;
    longint unsigned issued, landed, copy_at;
    int              offset, marked_copy, taken, reached, after_group, before_group;
    mcc_pkg::desc_t  written;
    bit [1:0]        resp;
    string           what;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;

    reached = 0;
    for (int run = 0; run < RUNS; run++) begin
      offset     = run - 20;
      what       = $sformatf("offset %0d", offset);
      segment    = 29'(40 + 8 * run);
      descriptor = desc_burst(segment);
      place_lines(segment, 0, '{3, 3, 2}, data);
      flush_block();
      burst = placed(segment, 0, 3, 0, what);
      if (placed(segment, 1, 3, 3, what) != burst || placed(segment, 2, 2, 6, what) != burst)
        fail($sformatf("%s: lines 0 to 2 are not stored in one burst", what));

      // group of L with a slow read that finds N uncorrectable
      break_granules(burst, 3, 3, 1'b0);
      u_dram.delay_read(burst, GROUP_LATENCY);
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
      if (cycle + 100 > group_ar + GROUP_LATENCY)
        fail($sformatf("%s: set-up took until the group read was due", what));

      // the stream's step onto A - 1 near the mark's read of A
      read_reg(REG_STAT_PF_ISSUED, prefetches);
      armed = cycle;
      u_dram.delay_read(descriptor, FIRST_LATENCY);
      u_dram.delay_read(descriptor, NEXT_LATENCY);
      while (longint'(cycle) < longint'(group_ar) + GROUP_LATENCY + offset) @(posedge clk);
      trigger = read_line(8'd2, {segment - 29'd1, 5'd0, 6'd0});
      expect_okay(trigger, $sformatf("%s: read of A - 1", what));
      expect_okay(group, $sformatf("%s: write of L beside an uncorrectable N", what));
      wait_all();
      repeat (FIRST_LATENCY) @(posedge clk);
      read_reg(REG_STAT_PF_ISSUED, prefetches_after);

      // Reach: a prefetch read of A issued before the group's read landed
      // and still out when the mark's own read of A landed, both before the
      // marked copy was written back
      group_r     = read_return(burst, group_ar + 1);
      marked_copy = -1;
      copy_at     = 0;
      if (u_dram.written.exists(descriptor))
        for (int index = 0; index < u_dram.written[descriptor].size(); index++) begin
          written = mcc_pkg::desc_t'(u_dram.written[descriptor][index].data);
          if (marked_copy < 0 && u_dram.written[descriptor][index].cycle > group_r
              && written.poison[1]) begin
            marked_copy = index;
            copy_at     = u_dram.written[descriptor][index].cycle;
          end
        end
      mark_ar      = 0;
      mark_r       = 0;
      fill_ar      = 0;
      fill_r       = 0;
      taken        = 0;
      after_group  = 0;
      before_group = 0;
      if (marked_copy >= 0 && u_dram.issues.exists(descriptor))
        for (int index = 0; index < u_dram.issues[descriptor].size(); index++) begin
          issued = u_dram.issues[descriptor][index];
          if (issued < armed) continue;
          landed = read_return(descriptor, issued + (taken == 0 ? FIRST_LATENCY : taken == 1
                                                     ? NEXT_LATENCY : u_dram.rd_latency_min) - 1);
          taken++;
          if (issued > copy_at) continue;
          if (issued <= group_r) begin
            before_group++;
            fill_ar = issued;
            fill_r  = landed;
          end else begin
            after_group++;
            mark_ar = issued;
            mark_r  = landed;
          end
        end
      $display("%s", $sformatf({"%s: group read back at %0d, prefetch read %0d to %0d, mark's",
                                " read %0d to %0d, marked write-back at %0d, %0d reads of A",
                                " after the group read, %0d prefetches"}, what, group_r, fill_ar,
                               fill_r, mark_ar, mark_r, copy_at, after_group,
                               prefetches_after - prefetches));
      if (marked_copy < 0)
        fail($sformatf("%s: no write-back of A carries the mark of N", what));
      if (fill_r != 0 && copy_at != 0 && copy_at <= fill_r)
        fail($sformatf("%s: write-back of A at %0d before its prefetch read landed at %0d", what,
                       copy_at, fill_r));
      if (after_group > 1)
        $display("%s: undecided, %0d reads of A after the group read", what, after_group);
      else if (before_group == 1 && after_group == 1 && fill_r > mark_r && mark_r != 0
               && prefetches_after != prefetches)
        reached++;

      // N stays marked while A is cached and after its write-back
      expect_marked(segment, 1, burst, what);
      device_error(burst, DEVICE, 0, 8);
      expect_line(segment, 0, data[0], $sformatf("%s, device %0d faulty", what, DEVICE));
      device_error(burst, DEVICE, 0, 8);
      expect_line(segment, 2, data[2], $sformatf("%s, device %0d faulty", what, DEVICE));
      u_dram.clear_faults();
      extra = make_line(1);
      write_wait({segment, 5'd9, 6'd0}, extra, '1, resp);
      if (resp != RESP_OKAY) fail($sformatf("%s: write of A line 9 answered %0d", what, resp));
      flush_block();
      expect_poison_mask(segment, 32'h2, $sformatf("%s, after the write-back", what));
      expect_marked(segment, 1, burst, $sformatf("%s, after the write-back", what));
      expect_line(segment, 9, extra, $sformatf("%s, after the write-back", what));

      // N stays marked after a new fill of A
      evict_descriptor(segment, $sformatf("%s, second eviction", what));
      expect_marked(segment, 1, burst, $sformatf("%s, after a fill", what));
      device_error(burst, DEVICE, 0, 8);
      expect_line(segment, 0, data[0], $sformatf("%s, after a fill, device %0d faulty", what,
                                                 DEVICE));
      u_dram.clear_faults();
    end
    $display("poison_mark_prefetch: prefetch read of A out across the mark in %0d of %0d runs",
             reached, RUNS);
    if (reached == 0) fail("race not reached: no prefetch read of A was out across the mark");
  endtask

  // ==========================================================================
  // Read of a neighbour looked up before the mark
  // ==========================================================================

  // Burst 0 holds M (code 3, granules 0 to 2), N (code 3, 3 to 5) and L (code
  // 2, 6 and 7), and N is uncorrectable until the group of a write of L has
  // read it. A read of M is issued close to the landing of that read, at a
  // swept offset, once with the downstream AR channel free and once with it
  // mostly stalled, so that in some runs M is looked up before the mark and
  // read from DRAM after the group's write. Once the group's read has landed,
  // device 2 gets an error in every codeword of the next read, which M must
  // survive: its own codewords are corrected and N's are poison.
  task automatic t_poison_read_unmarked();
    localparam int GROUP_LATENCY = 300;
    localparam int DEVICE        = 2;
    localparam int OFFSETS       = 13;
    bit [28:0]       segment;
    bit [30:0]       burst;
    bit [511:0]      data[];
    mcc_axi_txn      group, neighbour;
    longint unsigned start, group_ar, group_r, served;
    int              offset, poisoned, reached, runs;
    bit              stall;
    string           what;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;

    for (int run = 0; run < 2 * OFFSETS; run++) begin
      stall   = run >= OFFSETS;
      offset  = 2 * (run % OFFSETS) - 20;
      what    = $sformatf("offset %0d%s", offset, stall ? ", AR stalled" : "");
      segment = 29'(10 + run);
      place_lines(segment, 0, '{3, 3, 2}, data);
      flush_block();
      burst = placed(segment, 0, 3, 0, what);
      if (placed(segment, 1, 3, 3, what) != burst || placed(segment, 2, 2, 6, what) != burst)
        fail($sformatf("%s: lines 0 to 2 are not stored in one burst", what));

      // group of L with a slow read, M read near its landing
      break_granules(burst, 3, 3, 1'b1);
      u_dram.delay_read(burst, GROUP_LATENCY);
      start   = cycle;
      data[2] = make_line(2);
      group   = write_line(8'd1, {segment, 5'd2, 6'd0}, data[2]);
      wait_read_issue(burst, start, what, group_ar);
      while (longint'(cycle) < longint'(group_ar) + GROUP_LATENCY + offset) @(posedge clk);
      if (stall) u_dram.ar_stall_pct = 90;
      neighbour = read_line(8'd2, {segment, 5'd0, 6'd0});

      // device 2 faulty from the group's read on
      wait_read_return(burst, group_ar + GROUP_LATENCY - 2, what, group_r);
      u_dram.clear_faults();
      device_error(burst, DEVICE, 0, 8);
      expect_okay(group, $sformatf("%s: write of L beside an uncorrectable N", what));
      u_host.wait_txn(neighbour);
      u_dram.ar_stall_pct = 0;
      if (neighbour.resp[0] != RESP_OKAY)
        fail($sformatf("%s: read of M answered %0d, expected OKAY", what, neighbour.resp[0]));
      else if (neighbour.data[0] != data[0])
        fail($sformatf("%s: read of M returns other data than its last write", what));
      u_dram.clear_faults();

      // Reach: M's AR came no later than the group's read landed, and the
      // next read of the burst to land, which served M, landed after the
      // group wrote N poisoned.
      poisoned = burst_write(burst, group_r);
      served   = read_return(burst, group_r + 1);
      if (neighbour.t_addr <= group_r && poisoned >= 0 && served != 0
          && served > u_dram.written[burst][poisoned].cycle && served < neighbour.t_done
          && granules_poisoned(u_dram.written[burst][poisoned].data,
                               u_dram.written[burst][poisoned].user, 3, 3))
        reached++;
      runs++;

      expect_marked(segment, 1, burst, what);
      expect_line(segment, 2, data[2], what);
    end
    $display("poison_read_unmarked: M read from DRAM after the poisoned write in %0d of %0d runs",
             reached, runs);
    if (reached == 0) fail("race not reached: M was never read from DRAM after the group's write");
  endtask

  // ==========================================================================
  // Poisoned codewords decoded beside a device fault
  // ==========================================================================

  // N is written poisoned and marked beside M and L. Reads of M and of L with
  // a device error confined to their own codewords bring N's poisoned
  // codewords back from DRAM, and both lines are corrected.
  task automatic t_poison_decode();
    localparam bit [28:0] SEGMENT = 29'd12;
    bit [30:0]   burst;
    bit [511:0]  data[];
    bit [1:0]    resp;
    int unsigned reads;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);

    place_lines(SEGMENT, 0, '{3, 3, 2}, data);
    flush_block();
    burst = placed(SEGMENT, 0, 3, 0, "set-up");
    if (placed(SEGMENT, 1, 3, 3, "set-up") != burst || placed(SEGMENT, 2, 2, 6, "set-up") != burst)
      fail("set-up: lines 0 to 2 are not stored in one burst");
    break_granules(burst, 3, 3, 1'b0);
    data[2] = make_line(2);
    write_wait({SEGMENT, 5'd2, 6'd0}, data[2], '1, resp);
    if (resp != RESP_OKAY) fail($sformatf("write of L beside an uncorrectable N answered %0d", resp));
    u_dram.clear_faults();
    flush_block();
    expect_poison_mask(SEGMENT, 32'h2, "after the write of L");
    if (!granules_poisoned(u_dram.peek_data(burst), u_dram.peek_user(burst), 3, 3))
      fail("N is not stored poisoned");

    for (int device = 0; device < 10; device++) begin
      reads = u_dram.reads_of(burst);
      device_error(burst, device, 0, 3);
      expect_line(SEGMENT, 0, data[0], $sformatf("device %0d wrong in M", device));
      device_error(burst, device, 6, 2);
      expect_line(SEGMENT, 2, data[2], $sformatf("device %0d wrong in L", device));
      if (u_dram.reads_of(burst) != reads + 2)
        fail($sformatf("device %0d: reads of M and L did not both read the burst", device));
      u_dram.clear_faults();
    end
    expect_marked(SEGMENT, 1, burst, "after the faulty reads");
  endtask
