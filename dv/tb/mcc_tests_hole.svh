// ============================================================================
// mcc_tests_hole.svh : device check of bursts with holes
// ============================================================================

  localparam int HOLE_RATE_SEGMENTS = 40;
  localparam int HOLE_TWO_SEGMENTS  = 8;
  localparam int HOLE_TWO_TRIALS    = 3;
  localparam int HOLE_DRAW_LIMIT    = 20_000;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_hole_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "hole_poison_rate": t_hole_poison_rate();
      "hole_two_device":  t_hole_two_device();
      "hole_unmarked":    t_hole_unmarked();
      default:            found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Codewords in the DRAM image
  // ==========================================================================

  // Symbol of device k in codeword j, with a device error pattern XORed in
  function automatic bit [7:0] hole_symbol(bit [511:0] data, bit [127:0] user, int codeword,
                                           int device);
    if (device < 8)
      return {data[32*(2*codeword+1)+4*device+:4], data[32*(2*codeword)+4*device+:4]};
    return {user[8*(2*codeword+1)+4*(device-8)+:4], user[8*(2*codeword)+4*(device-8)+:4]};
  endfunction

  // Syndromes of codeword j of a burst as stored, with errors[k] on device k
  function automatic bit [15:0] hole_syndromes(bit [30:0] burst, int codeword,
                                               bit [63:0] errors[10]);
    bit [511:0] data = u_dram.peek_data(burst);
    bit [127:0] user = u_dram.peek_user(burst);
    bit [7:0]   s0 = '0;
    bit [7:0]   s1 = '0;
    bit [7:0]   symbol;
    for (int device = 0; device < 10; device++) begin
      symbol = hole_symbol(data, user, codeword, device) ^ errors[device][8*codeword+:8];
      s0 ^= symbol;
      s1 ^= gf_mul(symbol, locator(device));
    end
    return {s0, s1};
  endfunction

  // Stored state of each codeword: 0 clean, 1 poisoned, 2 neither
  function automatic int hole_stored(bit [30:0] burst, int codeword);
    bit [63:0] none[10];
    bit [15:0] syndromes;
    foreach (none[k]) none[k] = '0;
    syndromes = hole_syndromes(burst, codeword, none);
    if (syndromes == 16'h0000) return 0;
    if (syndromes == {8'h00, POISON_SYNDROME}) return 1;
    return 2;
  endfunction

  function automatic bit hole_image_is(bit [30:0] burst, bit [7:0] poisoned, string what);
    int state;
    for (int j = 0; j < 8; j++) begin
      state = hole_stored(burst, j);
      if (state != (poisoned[j] ? 1 : 0)) begin
        fail($sformatf("%s: codeword %0d of burst %08x stored %s, expected %s", what, j, burst,
                       state == 0 ? "clean" : state == 1 ? "poisoned" : "neither clean nor poisoned",
                       poisoned[j] ? "poisoned" : "clean"));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Device check by the rule
  // ==========================================================================

  // Devices a codeword is consistent with: a plain single-symbol error names
  // one device, and a hole codeword also names the device of one error on a
  // poisoned codeword. Clean and poisoned codewords fit every device.
  function automatic bit [9:0] hole_device_set(bit [15:0] syndromes, bit hole,
                                               output bit [9:0] plain);
    bit [7:0] s0 = syndromes[15:8];
    bit [7:0] s1 = syndromes[7:0];
    bit [9:0] set = '0;
    plain = '0;
    if (s0 == 0) return (s1 == 0 || s1 == POISON_SYNDROME) ? '1 : '0;
    for (int device = 0; device < 10; device++) begin
      plain[device] = gf_mul(s0, locator(device)) == s1;
      set[device]   = plain[device]
                      || (hole && gf_mul(s0, locator(device)) == (s1 ^ POISON_SYNDROME));
    end
    return set;
  endfunction

  // Intersection of the codewords that the rule leaves in the check
  // (stale_rule), and the device that the live codewords alone would name
  function automatic bit [9:0] hole_intersection(bit [30:0] burst, bit [7:0] hole,
                                                 bit [63:0] errors[10], output bit [9:0] alone);
    bit [9:0] common, plain;
    bit [7:0] stale, left_out;
    alone = '1;
    for (int j = 0; j < 8; j++)
      if (!hole[j]) alone &= hole_device_set(hole_syndromes(burst, j, errors), 1'b0, plain);
    void'(stale_rule(burst, hole, errors, stale, left_out, common));
    return common;
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // Lines 0 to 3 of codes 1, 2, 2 and 3 in burst 0 of each segment, at full rate
  task automatic hole_layout(int first, int count, ref bit [511:0] shadow[bit [33:0]],
                             ref bit [30:0] bursts[int]);
    int         codes[4] = '{1, 2, 2, 3};
    int         grans[4] = '{0, 1, 3, 5};
    int         gran, code;
    bit [33:0]  line;
    mcc_axi_txn txns[$];
    for (int segment = first; segment < first + count; segment++) begin
      for (int index = 0; index < 4; index++) begin
        line         = {29'(segment), 5'(index)};
        shadow[line] = make_line(codes[index]);
        txns.push_back(write_line(8'(txns.size()), {line, 6'd0}, shadow[line]));
      end
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("set-up write %010x answered %0d", txns[n].addr, txns[n].resp[0]));
    flush_block();
    for (int segment = first; segment < first + count; segment++) begin
      bursts[segment] = image_burst({29'(segment), 11'd0}, gran, code);
      for (int index = 0; index < 4; index++) begin
        if (image_burst({29'(segment), 5'(index), 6'd0}, gran, code) != bursts[segment]
            || gran != grans[index] || code != codes[index])
          fail($sformatf("set-up: segment %0d line %0d stored at granule %0d code %0d", segment,
                         index, gran, code));
      end
    end
  endtask

  // Two data devices with one symbol error give S0 = 0 and S1 = 0x3F in each
  // chosen codeword, so those granules read uncorrectable. A partial write of
  // the line at keep_line then writes the lines of those granules poisoned.
  task automatic hole_poison_lines(int first, int count, bit [7:0] granules, int keep_line,
                                   bit [63:0] strobes, ref bit [511:0] shadow[bit [33:0]],
                                   ref bit [30:0] bursts[int]);
    bit [63:0]  pattern = '0;
    bit [33:0]  line;
    mcc_axi_txn txns[$];
    for (int j = 0; j < 8; j++) if (granules[j]) pattern |= symbol_pattern(j, 8'h03);
    for (int segment = first; segment < first + count; segment++) begin
      u_dram.add_burst_fault(bursts[segment], 1, 2, pattern, 1'b1, 0);
      u_dram.add_burst_fault(bursts[segment], 6, 2, pattern, 1'b1, 0);
    end
    for (int segment = first; segment < first + count; segment++) begin
      line = {29'(segment), 5'(keep_line)};
      txns.push_back(write_line(8'(segment), {line, 6'd0}, shadow[line], strobes));
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("partial write %010x beside uncorrectable lines answered %0d",
                       txns[n].addr, txns[n].resp[0]));
    u_dram.clear_faults();
    flush_block();
  endtask

  function automatic void hole_check_marks(int first, int count, bit [31:0] expected,
                                           string what);
    mcc_pkg::desc_t desc;
    for (int segment = first; segment < first + count; segment++) begin
      desc = image_desc(29'(segment));
      if (desc.poison != expected)
        fail($sformatf("%s: segment %0d poison mask %08x, expected %08x", what, segment,
                       desc.poison, expected));
    end
  endfunction

  // ==========================================================================
  // Zeroed and moved poisoned lines at full rate (design review, finding 17)
  // ==========================================================================

  // Lines 0 and 2 of every segment are written poisoned (every granule of
  // both uncorrectable), then line 0 is zeroed
  // and line 2 rewritten raw, so it moves to the tail; all these writes go out
  // back to back. The old bursts keep poisoned codewords in granules 0, 3 and 4
  // beside live lines 1 and 3. A single-device fault on each old burst, on
  // every device in turn, must then be corrected for every neighbour.
  task automatic t_hole_poison_rate();
    bit [511:0] shadow[bit [33:0]];
    bit [30:0]  bursts[int];
    bit [33:0]  line;
    bit [30:0]  burst;
    int         gran, code, device, kind, records;
    int         okay, corrected_reads;
    bit [31:0]  value;
    longint unsigned start;
    mcc_axi_txn txns[$];
    mcc_axi_txn reads[$];
    init_block(64, 512);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    hole_layout(0, HOLE_RATE_SEGMENTS, shadow, bursts);
    hole_poison_lines(0, HOLE_RATE_SEGMENTS, 8'b0001_1001, 1, partial_strobes(), shadow, bursts);
    hole_check_marks(0, HOLE_RATE_SEGMENTS, 32'h0000_0005, "after the partial writes");
    for (int segment = 0; segment < HOLE_RATE_SEGMENTS; segment++)
      if (!hole_image_is(bursts[segment], 8'b0001_1001, "after the partial writes")) return;

    // Zero line 0 and move line 2 of every segment, back to back
    start = cycle;
    for (int segment = 0; segment < HOLE_RATE_SEGMENTS; segment++) begin
      line = {29'(segment), 5'd0};
      shadow[line] = '0;
      txns.push_back(write_line(8'(2 * segment), {line, 6'd0}, shadow[line]));
      line = {29'(segment), 5'd2};
      shadow[line] = make_line(7);
      txns.push_back(write_line(8'(2 * segment + 1), {line, 6'd0}, shadow[line]));
    end
    wait_all();
    $display("hole_poison_rate: %0d zero and raw writes of poisoned lines done in %0d cycles",
             txns.size(), cycle - start);
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("full write %010x of a poisoned line answered %0d", txns[n].addr,
                       txns[n].resp[0]));
    flush_block();
    hole_check_marks(0, HOLE_RATE_SEGMENTS, 32'h0, "after the zero and raw writes");
    for (int segment = 0; segment < HOLE_RATE_SEGMENTS; segment++) begin
      burst = image_burst({29'(segment), 5'd0, 6'd0}, gran, code);
      if (code != 0) fail($sformatf("segment %0d: zeroed line 0 stored as code %0d", segment, code));
      burst = image_burst({29'(segment), 5'd2, 6'd0}, gran, code);
      if (burst == bursts[segment] || code != 7)
        fail($sformatf("segment %0d: raw line 2 stored as code %0d in burst %08x", segment, code,
                       burst));
      // Nothing cleans the holes
      if (!hole_image_is(bursts[segment], 8'b0001_1001, "after the zero and raw writes")) return;
    end

    // One device of each old burst fails for every read
    for (int segment = 0; segment < HOLE_RATE_SEGMENTS; segment++) begin
      device = segment % 10;
      kind   = (segment / 10) % 3;
      u_dram.add_burst_fault(bursts[segment], device, kind, 0, 1'b1, 0);
    end
    read_reg(REG_STAT_CORRECTIONS, value);
    corrected_reads = int'(value);
    for (int segment = 0; segment < HOLE_RATE_SEGMENTS; segment++)
      for (int index = 0; index < 4; index++)
        reads.push_back(read_line(8'(reads.size()), {29'(segment), 5'(index), 6'd0}));
    wait_all();
    okay = 0;
    foreach (reads[n]) begin
      line = 34'(reads[n].addr >> 6);
      if (reads[n].resp[0] != RESP_OKAY || reads[n].data[0] != shadow[line])
        fail($sformatf({"segment %0d line %0d beside poisoned holes, single-device fault on",
                        " device %0d: %s"}, line[33:5], line[4:0], line[33:5] % 10,
                       reads[n].resp[0] != RESP_OKAY
                       ? $sformatf("answered %0d", reads[n].resp[0]) : "wrong data"));
      else okay++;
    end
    read_reg(REG_STAT_CORRECTIONS, value);
    corrected_reads = int'(value) - corrected_reads;
    $display("hole_poison_rate: %0d of %0d reads OKAY with their data, %0d corrected bursts",
             okay, reads.size(), corrected_reads);
    if (corrected_reads == 0) fail("no burst was corrected");

    // A whole-device fault always reaches the live codewords
    for (int segment = 0; segment < HOLE_RATE_SEGMENTS; segment++) begin
      if ((segment / 10) % 3 != 0) continue;
      read_reg(REG_DEV_CORR + 12'(4 * global_device(bursts[segment], segment % 10)), value);
      if (value == 0)
        fail($sformatf("segment %0d: no correction counted on device %0d", segment,
                       segment % 10));
    end

    // Scrub walks the faulty bursts while every line is read again
    drain_error_log(records);
    u_lite.wr(REG_SCRUB_INTERVAL, 4);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    for (int round = 0; round < 4; round++) begin
      reads.delete();
      for (int segment = 0; segment < HOLE_RATE_SEGMENTS; segment++)
        for (int index = 0; index < 4; index++)
          reads.push_back(read_line(8'(reads.size()), {29'(segment), 5'(index), 6'd0}));
      wait_all();
      foreach (reads[n]) begin
        line = 34'(reads[n].addr >> 6);
        if (reads[n].resp[0] != RESP_OKAY || reads[n].data[0] != shadow[line])
          fail($sformatf("round %0d with scrub: segment %0d line %0d answered %0d with %s data",
                         round, line[33:5], line[4:0], reads[n].resp[0],
                         reads[n].data[0] == shadow[line] ? "its own" : "wrong"));
      end
      repeat (5_000) @(posedge clk);
      drain_error_log(records);
    end
    set_ctrl(1 << CTRL_ENABLE_LSB);
    u_dram.clear_faults();
  endtask

  // ==========================================================================
  // Two-device faults on sparse bursts (design review, finding 18)
  // ==========================================================================

  // Burst 0 of each segment holds line 0 in granule 0 and holes in granules 1
  // to 7: clean holes left by zeroed lines in segments 0 to 7, poisoned holes
  // in segments 8 to 15. Each trial puts two whole-device faults on one burst.
  // Half of the trials are drawn so that the live codeword alone fits a plain
  // single-symbol error, which a check without the holes would miscorrect.
  // Every trial's faults leave an empty intersection once the rule has left
  // its holes out, so line 0 must answer SLVERR.
  task automatic t_hole_two_device();
    bit [511:0] shadow[bit [33:0]];
    bit [30:0]  bursts[int];
    bit [63:0]  errors[10];
    bit [33:0]  line;
    bit [9:0]   common, alone;
    bit [7:0]   hole = 8'hfe;
    bit [511:0] data;
    bit [1:0]   resp;
    bit         sharp;
    int         first, second, draws, nonempty, records, segment, sharp_trials;
    int         slverr[2];
    mcc_axi_txn txns[$];
    init_block(64, 512);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    hole_layout(0, 2 * HOLE_TWO_SEGMENTS, shadow, bursts);

    // Poisoned holes: lines 1 to 3 written poisoned beside line 0
    hole_poison_lines(HOLE_TWO_SEGMENTS, HOLE_TWO_SEGMENTS, 8'hfe, 0, 64'h0000_0000_0000_00ff,
                      shadow, bursts);
    hole_check_marks(HOLE_TWO_SEGMENTS, HOLE_TWO_SEGMENTS, 32'h0000_000e,
                     "after the partial writes");

    // Lines 1 to 3 zeroed everywhere, back to back
    for (segment = 0; segment < 2 * HOLE_TWO_SEGMENTS; segment++) begin
      for (int index = 1; index < 4; index++) begin
        line = {29'(segment), 5'(index)};
        shadow[line] = '0;
        txns.push_back(write_line(8'(txns.size()), {line, 6'd0}, '0));
      end
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("zero write %010x answered %0d", txns[n].addr, txns[n].resp[0]));
    flush_block();
    hole_check_marks(0, 2 * HOLE_TWO_SEGMENTS, 32'h0, "after the zero writes");
    for (segment = 0; segment < 2 * HOLE_TWO_SEGMENTS; segment++)
      if (!hole_image_is(bursts[segment], segment < HOLE_TWO_SEGMENTS ? 8'h00 : 8'hfe,
                         "after the zero writes")) return;

    slverr       = '{0, 0};
    nonempty     = 0;
    sharp_trials = 0;
    for (int trial = 0; trial < 2 * HOLE_TWO_SEGMENTS * HOLE_TWO_TRIALS; trial++) begin
      segment = trial % (2 * HOLE_TWO_SEGMENTS);
      sharp   = (trial / (2 * HOLE_TWO_SEGMENTS)) % 2 == 0;
      draws   = 0;
      do begin
        first  = $urandom_range(9);
        do second = $urandom_range(9); while (second == first);
        foreach (errors[k]) errors[k] = '0;
        errors[first]  = u_dram.make_pattern(0);
        errors[second] = u_dram.make_pattern(0);
        common = hole_intersection(bursts[segment], hole, errors, alone);
        if (common != '0) nonempty++;
        draws++;
      end while ((common != '0 || (sharp && $countones(alone) != 1)) && draws < HOLE_DRAW_LIMIT);
      if (draws == HOLE_DRAW_LIMIT) begin
        fail($sformatf("trial %0d: no fault drawn in %0d draws", trial, draws));
        continue;
      end
      if ($countones(alone) == 1) sharp_trials++;
      u_dram.add_burst_fault(bursts[segment], first, 0, errors[first], 1'b1, 0);
      u_dram.add_burst_fault(bursts[segment], second, 0, errors[second], 1'b1, 0);
      line = {29'(segment), 5'd0};
      read_wait({line, 6'd0}, data, resp);
      if (resp == RESP_SLVERR) slverr[segment >= HOLE_TWO_SEGMENTS]++;
      else
        fail($sformatf({"trial %0d: line 0 beside %s holes, whole-device faults on devices %0d",
                        " and %0d%s: answered %0d with %s data"}, trial,
                       segment < HOLE_TWO_SEGMENTS ? "clean" : "poisoned", first, second,
                       alone != '0 ? $sformatf(" (the live codeword alone fits device set %03x)",
                                               alone) : "",
                       resp, data == shadow[line] ? "its own" : "wrong"));
      u_dram.clear_faults();
      if (trial % 4 == 3) drain_error_log(records);
    end
    $display("%s", $sformatf({"hole_two_device: SLVERR on %0d of %0d reads beside clean holes",
                              " and %0d of %0d beside poisoned holes; %0d trials whose live",
                              " codeword alone fits one device; %0d drawn faults with a",
                              " non-empty intersection redrawn"}, slverr[0],
                             HOLE_TWO_SEGMENTS * HOLE_TWO_TRIALS, slverr[1],
                             HOLE_TWO_SEGMENTS * HOLE_TWO_TRIALS, sharp_trials, nonempty));
    if (sharp_trials < HOLE_TWO_SEGMENTS * HOLE_TWO_TRIALS)
      fail($sformatf("only %0d trials with a live codeword that fits one device", sharp_trials));
  endtask

  // ==========================================================================
  // Hole of an uncorrectable line that was never marked
  // ==========================================================================

  // Granule 0 of burst 0 of segments 0 to 9 keeps a two-device error on every
  // read (S0 = 0, a codeword that fits no device). Line 0 is zeroed without a
  // read of its burst, so it is never marked and its granule becomes a hole
  // that fits no device. A whole-device fault on device s of segment s must
  // then still be corrected for lines 1 to 3 (requirement: every single-device
  // fault is corrected): the seven live codewords name device s, and the
  // hole, which fits no device of theirs, is left out of the check
  // (Interface specification, section 4.9).
  task automatic t_hole_unmarked();
    bit [511:0] shadow[bit [33:0]];
    bit [30:0]  bursts[int];
    bit [33:0]  line;
    int         okay;
    mcc_axi_txn txns[$];
    mcc_axi_txn reads[$];
    init_block(64, 512);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    hole_layout(0, 10, shadow, bursts);
    for (int segment = 0; segment < 10; segment++) begin
      u_dram.add_burst_fault(bursts[segment], 1, 2, symbol_pattern(0, 8'h03), 1'b1, 0);
      u_dram.add_burst_fault(bursts[segment], 6, 2, symbol_pattern(0, 8'h03), 1'b1, 0);
      line = {29'(segment), 5'd0};
      shadow[line] = '0;
      txns.push_back(write_line(8'(segment), {line, 6'd0}, '0));
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("zero write %010x answered %0d", txns[n].addr, txns[n].resp[0]));
    flush_block();
    hole_check_marks(0, 10, 32'h0, "after the zero writes");
    for (int segment = 0; segment < 10; segment++)
      u_dram.add_burst_fault(bursts[segment], segment, 0, 0, 1'b1, 0);
    for (int segment = 0; segment < 10; segment++)
      for (int index = 1; index < 4; index++)
        reads.push_back(read_line(8'(reads.size()), {29'(segment), 5'(index), 6'd0}));
    wait_all();
    okay = 0;
    foreach (reads[n]) begin
      line = 34'(reads[n].addr >> 6);
      if (reads[n].resp[0] != RESP_OKAY || reads[n].data[0] != shadow[line])
        fail($sformatf({"segment %0d line %0d beside an unmarked uncorrectable hole, whole-device",
                        " fault on device %0d: answered %0d with %s data"}, line[33:5], line[4:0],
                       line[33:5], reads[n].resp[0],
                       reads[n].data[0] == shadow[line] ? "its own" : "wrong"));
      else okay++;
    end
    $display("hole_unmarked: %0d of %0d reads OKAY with their data", okay, reads.size());
    u_dram.clear_faults();
  endtask
