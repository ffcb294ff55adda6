// ============================================================================
// mcc_tests_hole_rule.svh : holes left out of the device check
// ============================================================================

  localparam int RULE_READS       = 10;
  localparam int RULE_FIT_READS   = 6;
  localparam int RULE_FIT_LIMIT   = 4;
  localparam int RULE_DRAW_LIMIT  = 10_000;
  localparam int RULE_KIND_FAILED = 9;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_hole_rule_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "hole_one_live":   t_hole_one_live();
      "hole_clean_live": t_hole_clean_live();
      "hole_two_fit":    t_hole_two_fit();
      default:           found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Codewords and patterns
  // ==========================================================================

  // Syndromes of a codeword with errors: neither clean nor poisoned
  function automatic bit rule_erring(bit [15:0] syndromes);
    return syndromes != 16'h0000 && syndromes != {8'h00, POISON_SYNDROME};
  endfunction

  // A whole-device error pattern with a non-zero symbol in every codeword
  function automatic bit [63:0] rule_device_pattern();
    bit [63:0] pattern = '0;
    for (int j = 0; j < 8; j++) pattern |= symbol_pattern(j, 8'($urandom_range(255, 1)));
    return pattern;
  endfunction

  // ==========================================================================
  // Registers and records
  // ==========================================================================

  task automatic rule_counts(output bit [31:0] counts[mcc_pkg::ALL_DEVICES],
                             output bit [39:0] failed);
    bit [31:0] low, high;
    for (int n = 0; n < mcc_pkg::ALL_DEVICES; n++) read_reg(REG_DEV_CORR + 12'(4 * n), counts[n]);
    read_reg(REG_FAILED_LO, low);
    read_reg(REG_FAILED_HI, high);
    failed = {high[7:0], low};
  endtask

  // Devices whose DEV_CORR differs from the expected counts, as text
  function automatic string rule_count_faults(bit [31:0] counts[mcc_pkg::ALL_DEVICES],
                                              bit [31:0] expected[mcc_pkg::ALL_DEVICES]);
    string text = "";
    for (int n = 0; n < mcc_pkg::ALL_DEVICES; n++)
      if (counts[n] != expected[n])
        text = {text, $sformatf(" DEV_CORR[%0d] %0d, expected %0d;", n, counts[n], expected[n])};
    return text;
  endfunction

  // Records popped since index first: CORRECTED records of source 0 for the
  // burst naming the global device with the syndromes given (hits), other
  // CORRECTED records naming that device (elsewhere), CORRECTED records of
  // any other device (wrong), UNCORRECTABLE records, DEV_FAILED records of
  // the device and of others, and records of any other kind
  function automatic void rule_records(int first, bit [30:0] burst, int device,
                                       bit [15:0] syndromes, output int hits,
                                       output int elsewhere, output int wrong,
                                       output int uncorrectable, output int failed,
                                       output int failed_other, output int other);
    hits          = 0;
    elsewhere     = 0;
    wrong         = 0;
    uncorrectable = 0;
    failed        = 0;
    failed_other  = 0;
    other         = 0;
    for (int i = first; i < log_kinds.size(); i++) begin
      case (int'(log_kinds[i][3:0]))
        1: begin
          if (log_kinds[i][21:16] != 6'(device)) wrong++;
          else if (log_kinds[i][10:8] == 3'd0 && log_drams[i] == {burst, 6'd0}
                   && log_syndromes[i] == syndromes) hits++;
          else elsewhere++;
        end
        2: uncorrectable++;
        RULE_KIND_FAILED: begin
          if (log_kinds[i][21:16] == 6'(device)) failed++;
          else failed_other++;
        end
        default: other++;
      endcase
    end
  endfunction

  // ==========================================================================
  // Layouts
  // ==========================================================================

  // Lines of the given codes from line 0 of the segment, written and
  // flushed; each of the first lines must lie in the segment's first burst
  // at the granule given
  task automatic rule_layout(bit [28:0] segment, int codes[], int grans[],
                             ref bit [511:0] shadow[bit [33:0]], output bit [30:0] burst,
                             output bit ok);
    bit [33:0]  line;
    int         gran, code;
    mcc_axi_txn txns[$];
    ok = 1'b1;
    foreach (codes[index]) begin
      line         = {segment, 5'(index)};
      shadow[line] = make_line(codes[index]);
      txns.push_back(write_line(8'(index), {line, 6'd0}, shadow[line]));
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY) begin
        fail($sformatf("set-up write %010x answered %0d", txns[n].addr, txns[n].resp[0]));
        ok = 1'b0;
      end
    flush_block();
    burst = image_burst({segment, 11'd0}, gran, code);
    foreach (grans[index])
      if (image_burst({segment, 5'(index), 6'd0}, gran, code) != burst
          || gran != grans[index] || code != codes[index]) begin
        fail($sformatf("set-up: segment %0d line %0d stored at granule %0d code %0d", segment,
                       index, gran, code));
        ok = 1'b0;
      end
  endtask

  // ==========================================================================
  // One live codeword beside stale and clean holes
  // ==========================================================================

  // Segment 2 holds line 0 (code 1, granule 0), line 1 (code 2, granules 1
  // and 2) and line 2 (code 4, granules 3 to 7) in its first burst.
  // Codewords 1 and 2 get two-device errors that fit no device, also as a
  // hole, and lines 1 and 2 are zeroed with no read of the burst: one live
  // codeword (0), stale holes 1 and 2 and clean holes 3 to 7. Ten reads of
  // line 0, each with a whole-device fault of one random device d that errs
  // in every codeword: the live codeword names d and so do the clean holes,
  // and the stale holes that miss d are left out. Each read must answer OKAY
  // with the written data and log one CORRECTED record naming d with the
  // syndromes of codeword 0, count once in DEV_CORR of d and nowhere else,
  // and raise CORRECTED and not UNCORR.
  task automatic t_hole_one_live();
    bit [511:0] shadow[bit [33:0]];
    int         codes[3] = '{1, 2, 4};
    int         grans[3] = '{0, 1, 3};
    bit [28:0]  segment = 29'd2;
    bit [63:0]  stale[10];
    bit [63:0]  errors[10];
    bit [63:0]  pattern;
    bit [31:0]  counts[mcc_pkg::ALL_DEVICES];
    bit [31:0]  expected[mcc_pkg::ALL_DEVICES];
    bit [39:0]  failed;
    bit [30:0]  burst;
    bit [33:0]  line;
    bit [15:0]  syndromes;
    bit [9:0]   common;
    bit [7:0]   hole, live, left_out, found_stale;
    bit [511:0] data;
    bit [1:0]   resp;
    bit [31:0]  irq, stat_before, stat_after;
    bit         ok;
    int         gran, code, device, dev_global, first, records, reads_before, stale_out;
    int         hits, elsewhere, wrong, uncorrectable, dev_failed, failed_other, other;
    int         okay, logged_ok;
    string      faults;
    mcc_axi_txn txns[$];
    init_block(16, 64);
    u_lite.wr(REG_CORR_LIMIT, 0);
    rule_layout(segment, codes, grans, shadow, burst, ok);
    if (!ok) return;

    // Two-device errors in codewords 1 and 2 that fit no device
    foreach (stale[k]) stale[k] = '0;
    if (!stale_draw(burst, 1, stale) || !stale_draw(burst, 2, stale)) begin
      fail("no stale error drawn");
      return;
    end
    stale_inject(burst, stale);

    // Lines 1 and 2 zeroed; nothing reads the burst
    reads_before = u_dram.reads_of(burst);
    for (int index = 1; index < 3; index++) begin
      line         = {segment, 5'(index)};
      shadow[line] = '0;
      txns.push_back(write_line(8'(index), {line, 6'd0}, '0));
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("zero write %010x answered %0d", txns[n].addr, txns[n].resp[0]));
    flush_block();
    if (u_dram.reads_of(burst) != reads_before)
      fail($sformatf("burst %08x read %0d times while lines 1 and 2 were zeroed", burst,
                     u_dram.reads_of(burst) - reads_before));
    for (int index = 1; index < 3; index++)
      if (image_burst({segment, 5'(index), 6'd0}, gran, code) != '0 || code != 0)
        fail($sformatf("line %0d stored as code %0d after the zero write", index, code));
    if (image_burst({segment, 11'd0}, gran, code) != burst || gran != 0 || code != 1) begin
      fail($sformatf("line 0 stored at granule %0d code %0d after the zero writes", gran, code));
      return;
    end
    live = stale_live(segment, int'(image_desc(segment).offset[0]) / 8);
    hole = ~live;
    if (live != 8'b0000_0001) begin
      fail($sformatf("burst %08x holds live granules %08b, expected granule 0", burst, live));
      return;
    end
    drain_error_log(records);
    rule_counts(counts, failed);
    if (failed != '0) fail($sformatf("FAILED %010x before the faults", failed));

    okay      = 0;
    logged_ok = 0;
    stale_out = 0;
    for (int trial = 0; trial < RULE_READS; trial++) begin
      device  = $urandom_range(9);
      dev_global  = global_device(burst, device);
      pattern = rule_device_pattern();
      errors  = stale;
      errors[device] ^= pattern;
      if (!stale_rule(burst, hole, errors, found_stale, left_out, common)
          || common != 10'(1 << device)) begin
        fail($sformatf("trial %0d: device %0d: the rule gives intersection %010b, holes %08b out",
                       trial, device, common, left_out));
        continue;
      end
      stale_out += $countones(left_out & 8'b0000_0110);
      syndromes = hole_syndromes(burst, 0, errors);
      u_dram.clear_faults();
      stale_inject(burst, stale);
      u_dram.add_burst_fault(burst, device, FAULT_KIND_DEVICE, pattern, 1'b1, 0);
      expected = counts;
      expected[dev_global]++;
      u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
      read_reg(REG_STAT_CORRECTIONS, stat_before);
      line = {segment, 5'd0};
      read_wait({line, 6'd0}, data, resp);
      read_reg(REG_STAT_CORRECTIONS, stat_after);
      read_reg(REG_IRQ_STATUS, irq);
      first = log_kinds.size();
      drain_error_log(records);
      rule_records(first, burst, dev_global, syndromes, hits, elsewhere, wrong, uncorrectable,
                   dev_failed, failed_other, other);
      rule_counts(counts, failed);
      faults = rule_count_faults(counts, expected);
      if (resp != RESP_OKAY || data != shadow[line])
        fail($sformatf({"trial %0d: line 0 beside stale holes 1 and 2 and clean holes 3 to 7,",
                        " device %0d fault in every codeword: answered %0d with %s data"}, trial,
                       device, resp, data == shadow[line] ? "its own" : "wrong"));
      else okay++;
      if (hits != 1 || elsewhere != 0 || wrong != 0 || uncorrectable != 0 || dev_failed != 0
          || failed_other != 0 || other != 0 || faults != "" || failed != '0
          || stat_after != stat_before + 1 || !irq[IRQ_STATUS_CORRECTED_LSB]
          || irq[IRQ_STATUS_UNCORR_LSB])
        fail($sformatf({"trial %0d: device %0d (global %0d): %0d CORRECTED records of the",
                        " device with the syndromes of codeword 0, %0d other of the device, %0d",
                        " of other devices, %0d UNCORRECTABLE, %0d DEV_FAILED, %0d other",
                        " records;%s FAILED %010x, STAT_CORRECTIONS %0d to %0d, interrupts",
                        " CORRECTED %0d UNCORR %0d"}, trial, device, dev_global, hits, elsewhere,
                       wrong, uncorrectable, dev_failed + failed_other, other, faults, failed,
                       stat_before, stat_after, irq[IRQ_STATUS_CORRECTED_LSB],
                       irq[IRQ_STATUS_UNCORR_LSB]));
      else logged_ok++;
    end
    u_dram.clear_faults();
    $display("%s", $sformatf({"hole_one_live: %0d of %0d reads OKAY with their data, %0d with",
                              " one CORRECTED record of the faulty device, one DEV_CORR count",
                              " and no other record; %0d stale holes left out"}, okay, RULE_READS,
                             logged_ok, stale_out));
  endtask

  // ==========================================================================
  // Clean live codewords beside holes with errors
  // ==========================================================================

  // Segment 4 holds lines 0 to 5 of codes 3, 2, 1, 1, 2 and 7; its first
  // burst holds lines 0 (granules 0 to 2), 1 (3 and 4), 2 (5) and 3 (6), and
  // granule 7 is a clean hole. Codewords 3 and 4 get two-device errors that
  // fit no device, and line 1 is rewritten with incompressible data, so it
  // moves to the tail with no read of the burst: live codewords 0, 1, 2, 5
  // and 6, stale holes 3 and 4, clean hole 7. Ten reads of line 0, 2 or 3,
  // each with a fault of one device d in codewords 3 and 7 only: in
  // codeword 3 an error that makes it fit another device k, in codeword 7
  // any error whose set has no device in common with codeword 3's. Every
  // live codeword is clean, so every hole is left out: each read must answer
  // OKAY with the written data, log no record, count in no DEV_CORR and in
  // no STAT_CORRECTIONS, and raise neither CORRECTED nor UNCORR.
  task automatic t_hole_clean_live();
    bit [511:0] shadow[bit [33:0]];
    int         codes[6] = '{3, 2, 1, 1, 2, 7};
    int         grans[4] = '{0, 3, 5, 6};
    int         reads_line[3] = '{0, 2, 3};
    bit [28:0]  segment = 29'd4;
    bit [63:0]  stale[10];
    bit [63:0]  errors[10];
    bit [63:0]  pattern;
    bit [31:0]  counts[mcc_pkg::ALL_DEVICES];
    bit [31:0]  expected[mcc_pkg::ALL_DEVICES];
    bit [39:0]  failed;
    bit [30:0]  burst;
    bit [33:0]  line;
    bit [15:0]  syndromes;
    bit [9:0]   common, set3, set7, plain;
    bit [7:0]   hole, live, left_out, found_stale, s0, s1, e3, e7;
    bit [511:0] data;
    bit [1:0]   resp;
    bit [31:0]  irq, stat_before, stat_after;
    bit         ok;
    int         gran, code, device, other_device, draws, first, records, reads_before;
    int         hits, elsewhere, wrong, uncorrectable, dev_failed, failed_other, other;
    int         okay, logged_ok;
    string      faults;
    init_block(16, 64);
    u_lite.wr(REG_CORR_LIMIT, 0);
    rule_layout(segment, codes, grans, shadow, burst, ok);
    if (!ok) return;

    // Two-device errors in codewords 3 and 4 that fit no device
    foreach (stale[k]) stale[k] = '0;
    if (!stale_draw(burst, 3, stale) || !stale_draw(burst, 4, stale)) begin
      fail("no stale error drawn");
      return;
    end
    stale_inject(burst, stale);

    // Line 1 moves to the tail; nothing reads the burst
    reads_before = u_dram.reads_of(burst);
    line         = {segment, 5'd1};
    shadow[line] = make_line(7);
    write_wait({line, 6'd0}, shadow[line], '1, resp);
    if (resp != RESP_OKAY) fail($sformatf("raw write of line 1 answered %0d", resp));
    flush_block();
    if (image_burst({line, 6'd0}, gran, code) == burst || code != 7)
      fail($sformatf("line 1 stored as code %0d in burst %08x after the raw write", code,
                     image_burst({line, 6'd0}, gran, code)));
    if (u_dram.reads_of(burst) != reads_before)
      fail($sformatf("burst %08x read %0d times while line 1 moved", burst,
                     u_dram.reads_of(burst) - reads_before));
    live = stale_live(segment, int'(image_desc(segment).offset[0]) / 8);
    hole = ~live;
    if (live != 8'b0110_0111) begin
      fail($sformatf("burst %08x holds live granules %08b, expected 0 to 2, 5 and 6", burst,
                     live));
      return;
    end
    drain_error_log(records);
    rule_counts(counts, failed);
    if (failed != '0) fail($sformatf("FAILED %010x before the faults", failed));

    okay      = 0;
    logged_ok = 0;
    for (int trial = 0; trial < RULE_READS; trial++) begin
      device = $urandom_range(9);
      // Codeword 3 made to fit device k: e (X_d + X_k) = S1 + S0 X_k
      draws = 0;
      do begin
        do other_device = $urandom_range(9); while (other_device == device);
        s0 = hole_syndromes(burst, 3, stale) >> 8;
        s1 = hole_syndromes(burst, 3, stale);
        e3 = gf_mul(s1 ^ gf_mul(s0, locator(other_device)),
                    gf_inv(locator(device) ^ locator(other_device)));
        e7 = 8'($urandom_range(255, 1));
        pattern = symbol_pattern(3, e3) | symbol_pattern(7, e7);
        errors  = stale;
        errors[device] ^= pattern;
        set3 = hole_device_set(hole_syndromes(burst, 3, errors), 1'b1, plain);
        set7 = hole_device_set(hole_syndromes(burst, 7, errors), 1'b1, plain);
        draws++;
      end while ((e3 == 0 || s0 == e3 || !set3[other_device] || (set3 & set7) != '0)
                 && draws < RULE_DRAW_LIMIT);
      if (draws == RULE_DRAW_LIMIT) begin
        fail($sformatf("trial %0d: no fault of device %0d drawn", trial, device));
        continue;
      end
      if (!stale_rule(burst, hole, errors, found_stale, left_out, common) || common != '1
          || left_out != 8'b1001_1000) begin
        fail($sformatf("trial %0d: device %0d: the rule gives intersection %010b, holes %08b out",
                       trial, device, common, left_out));
        continue;
      end
      u_dram.clear_faults();
      stale_inject(burst, stale);
      u_dram.add_burst_fault(burst, device, FAULT_KIND_BEAT, pattern, 1'b1, 0);
      expected = counts;
      u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
      read_reg(REG_STAT_CORRECTIONS, stat_before);
      line = {segment, 5'(reads_line[trial % 3])};
      read_wait({line, 6'd0}, data, resp);
      read_reg(REG_STAT_CORRECTIONS, stat_after);
      read_reg(REG_IRQ_STATUS, irq);
      first = log_kinds.size();
      drain_error_log(records);
      rule_records(first, burst, global_device(burst, device), '0, hits, elsewhere, wrong,
                   uncorrectable, dev_failed, failed_other, other);
      rule_counts(counts, failed);
      faults = rule_count_faults(counts, expected);
      if (resp != RESP_OKAY || data != shadow[line])
        fail($sformatf({"trial %0d: line %0d beside stale holes 3 and 4 and clean hole 7, device",
                        " %0d fault in codewords 3 (fits device %0d) and 7: answered %0d with %s",
                        " data"}, trial, line[4:0], device, other_device, resp,
                       data == shadow[line] ? "its own" : "wrong"));
      else okay++;
      if (log_kinds.size() != first || faults != "" || failed != '0 || stat_after != stat_before
          || irq[IRQ_STATUS_CORRECTED_LSB] || irq[IRQ_STATUS_UNCORR_LSB])
        fail($sformatf({"trial %0d: device %0d: %0d CORRECTED records, %0d UNCORRECTABLE, %0d",
                        " DEV_FAILED, %0d other records;%s FAILED %010x, STAT_CORRECTIONS %0d to",
                        " %0d, interrupts CORRECTED %0d UNCORR %0d"}, trial, device,
                       hits + elsewhere + wrong, uncorrectable, dev_failed + failed_other, other,
                       faults, failed, stat_before, stat_after, irq[IRQ_STATUS_CORRECTED_LSB],
                       irq[IRQ_STATUS_UNCORR_LSB]));
      else logged_ok++;
    end
    u_dram.clear_faults();
    $display("%s", $sformatf({"hole_clean_live: %0d of %0d reads OKAY with their data, %0d with",
                              " no record, no DEV_CORR count and no interrupt"}, okay, RULE_READS,
                             logged_ok));
  endtask

  // ==========================================================================
  // A hole that fits two devices
  // ==========================================================================

  // CORR_LIMIT 4. Segment 4 holds lines 0 to 5 of codes 3, 2, 1, 1, 2 and 7:
  // live codewords 0 to 6 and a clean hole in granule 7 of its first burst.
  // Device 8 errs in codeword 7 only, with e = 0xEE / (X_8 + X_7), so the
  // hole fits device 8 as a plain error and device 7 as a poisoned codeword
  // with an error. Six reads of line 0 must answer OKAY with their data and
  // correct, count and log nothing: the live codewords are clean. Device 8
  // then fails whole on that subchannel and rank, and lines 0, 2 and 3 are
  // read six times each: every read must answer OKAY with its data and log
  // one CORRECTED record of the burst naming device 8 with the syndromes of
  // codeword 0. DEV_CORR of device 8 counts every CORRECTED record naming it,
  // the device is marked failed (FAILED, one DEV_FAILED record right after
  // the CORRECTED record that took the count to 4, the interrupt) when the
  // count reaches 4, and reads are corrected in erasure mode after that.
  // No other device is ever counted or marked failed, device 7 above all.
  task automatic t_hole_two_fit();
    bit [511:0] shadow[bit [33:0]];
    int         codes[6] = '{3, 2, 1, 1, 2, 7};
    int         grans[4] = '{0, 3, 5, 6};
    int         reads_line[3] = '{0, 2, 3};
    bit [28:0]  segment = 29'd4;
    bit [63:0]  errors[10];
    bit [63:0]  hole_pattern, pattern;
    bit [31:0]  counts[mcc_pkg::ALL_DEVICES];
    bit [31:0]  expected[mcc_pkg::ALL_DEVICES];
    bit [39:0]  failed, failed_expected;
    bit [30:0]  burst;
    bit [33:0]  line;
    bit [15:0]  syndromes;
    bit [9:0]   common, plain;
    bit [7:0]   hole, live, left_out, found_stale, error;
    bit [511:0] data;
    bit [1:0]   resp;
    bit [31:0]  irq, stat_before, stat_after;
    bit         ok, failed_irq;
    int         gran, code, device8, device7, first, records, failed_at, marked;
    int         hits, elsewhere, wrong, uncorrectable, dev_failed, failed_other, other;
    int         okay, logged_ok, corrected8;
    string      faults;
    mcc_pkg::dram_loc_t loc;
    init_block(16, 64);
    u_lite.wr(REG_CORR_LIMIT, RULE_FIT_LIMIT);
    rule_layout(segment, codes, grans, shadow, burst, ok);
    if (!ok) return;
    live = stale_live(segment, int'(image_desc(segment).offset[0]) / 8);
    hole = ~live;
    if (live != 8'b0111_1111) begin
      fail($sformatf("burst %08x holds live granules %08b, expected 0 to 6", burst, live));
      return;
    end
    device8 = global_device(burst, 8);
    device7 = global_device(burst, 7);
    loc     = mcc_pkg::dram_decode({burst, 6'd0});

    // The hole fits devices 7 and 8
    error        = gf_mul(POISON_SYNDROME, gf_inv(locator(8) ^ locator(7)));
    hole_pattern = symbol_pattern(7, error);
    foreach (errors[k]) errors[k] = '0;
    errors[8] = hole_pattern;
    if (hole_device_set(hole_syndromes(burst, 7, errors), 1'b1, plain) != 10'b01_1000_0000) begin
      fail($sformatf("error %02x on device 8 makes the hole fit devices %010b", error,
                     hole_device_set(hole_syndromes(burst, 7, errors), 1'b1, plain)));
      return;
    end
    if (!stale_rule(burst, hole, errors, found_stale, left_out, common)
        || left_out != 8'b1000_0000 || common != '1) begin
      fail($sformatf("the rule gives intersection %010b, holes %08b out", common, left_out));
      return;
    end
    u_dram.add_burst_fault(burst, 8, FAULT_KIND_BEAT, hole_pattern, 1'b1, 0);
    drain_error_log(records);
    rule_counts(counts, failed);
    if (failed != '0) fail($sformatf("FAILED %010x before the faults", failed));

    // The hole alone errs: nothing is corrected or counted
    okay      = 0;
    logged_ok = 0;
    for (int trial = 0; trial < RULE_FIT_READS; trial++) begin
      expected = counts;
      u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
      read_reg(REG_STAT_CORRECTIONS, stat_before);
      line = {segment, 5'd0};
      read_wait({line, 6'd0}, data, resp);
      read_reg(REG_STAT_CORRECTIONS, stat_after);
      read_reg(REG_IRQ_STATUS, irq);
      first = log_kinds.size();
      drain_error_log(records);
      rule_records(first, burst, device8, '0, hits, elsewhere, wrong, uncorrectable, dev_failed,
                   failed_other, other);
      rule_counts(counts, failed);
      faults = rule_count_faults(counts, expected);
      if (resp != RESP_OKAY || data != shadow[line])
        fail($sformatf({"hole read %0d: line 0 beside a hole that fits devices 7 and 8:",
                        " answered %0d with %s data"}, trial, resp,
                       data == shadow[line] ? "its own" : "wrong"));
      else okay++;
      if (log_kinds.size() != first || faults != "" || failed != '0 || stat_after != stat_before
          || irq[IRQ_STATUS_CORRECTED_LSB] || irq[IRQ_STATUS_UNCORR_LSB]
          || irq[IRQ_STATUS_DEV_FAILED_LSB])
        fail($sformatf({"hole read %0d: %0d CORRECTED records of device 8, %0d of other",
                        " devices, %0d UNCORRECTABLE, %0d DEV_FAILED of device 8, %0d of others,",
                        " %0d other records;%s FAILED %010x, STAT_CORRECTIONS %0d to %0d,",
                        " interrupts CORRECTED %0d UNCORR %0d DEV_FAILED %0d"}, trial,
                       hits + elsewhere, wrong, uncorrectable, dev_failed, failed_other, other,
                       faults, failed, stat_before, stat_after, irq[IRQ_STATUS_CORRECTED_LSB],
                       irq[IRQ_STATUS_UNCORR_LSB], irq[IRQ_STATUS_DEV_FAILED_LSB]));
      else logged_ok++;
    end
    $display("%s", $sformatf({"hole_two_fit: %0d of %0d reads beside the hole OKAY with their",
                              " data, %0d with no record, no count and no interrupt"}, okay,
                             RULE_FIT_READS, logged_ok));

    // Device 8 fails whole: an error in every codeword of every burst of its
    // subchannel and rank, the hole's error still there
    foreach (errors[k]) errors[k] = '0;
    do begin
      pattern   = rule_device_pattern();
      errors[8] = pattern ^ hole_pattern;
    end while (!rule_erring(hole_syndromes(burst, 7, errors)));
    u_dram.add_fault_pattern(loc.subch, loc.rank, 8, FAULT_KIND_DEVICE, pattern, 1'b1, 0, 1'b1,
                             '0);
    if (!stale_rule(burst, hole, errors, found_stale, left_out, common)
        || common != 10'(1 << 8)) begin
      fail($sformatf("device 8 failed: the rule gives intersection %010b, holes %08b out",
                     common, left_out));
      return;
    end
    syndromes  = hole_syndromes(burst, 0, errors);
    okay       = 0;
    logged_ok  = 0;
    corrected8 = 0;
    marked     = 0;
    failed_at  = -1;
    for (int trial = 0; trial < 3 * RULE_FIT_READS; trial++) begin
      u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
      read_reg(REG_STAT_CORRECTIONS, stat_before);
      line = {segment, 5'(reads_line[trial % 3])};
      read_wait({line, 6'd0}, data, resp);
      read_reg(REG_STAT_CORRECTIONS, stat_after);
      read_reg(REG_IRQ_STATUS, irq);
      first = log_kinds.size();
      drain_error_log(records);
      rule_records(first, burst, device8, syndromes, hits, elsewhere, wrong, uncorrectable,
                   dev_failed, failed_other, other);
      // The DEV_FAILED record follows the CORRECTED record that reached the limit
      for (int i = first; i < log_kinds.size(); i++) begin
        if (log_kinds[i][3:0] == 4'(RULE_KIND_FAILED) && log_kinds[i][21:16] == 6'(device8)) begin
          if (i == 0 || log_kinds[i-1][3:0] != 4'd1 || log_kinds[i-1][21:16] != 6'(device8)
              || log_drams[i-1] != log_drams[i] || log_syndromes[i-1] != log_syndromes[i]
              || corrected8 + hits + elsewhere < RULE_FIT_LIMIT)
            fail($sformatf({"device-8 read %0d: the DEV_FAILED record of device 8 does not",
                            " follow the CORRECTED record of the burst that took the count to",
                            " %0d"}, trial, RULE_FIT_LIMIT));
        end
      end
      corrected8 += hits + elsewhere;
      marked     += dev_failed;
      if (failed_at < 0 && corrected8 >= RULE_FIT_LIMIT) failed_at = trial;
      rule_counts(counts, failed);
      foreach (expected[n]) expected[n] = '0;
      expected[device8] = 32'(corrected8);
      faults = rule_count_faults(counts, expected);
      failed_expected = '0;
      if (corrected8 >= RULE_FIT_LIMIT) failed_expected[device8] = 1'b1;
      failed_irq = trial == failed_at;
      if (resp != RESP_OKAY || data != shadow[line])
        fail($sformatf({"device-8 read %0d: line %0d with device 8 failed whole%s: answered %0d",
                        " with %s data"}, trial, line[4:0],
                       failed[device8] ? " and marked" : "", resp,
                       data == shadow[line] ? "its own" : "wrong"));
      else okay++;
      if (hits != 1 || wrong != 0 || uncorrectable != 0 || dev_failed != (failed_irq ? 1 : 0)
          || failed_other != 0 || other != 0 || faults != "" || failed != failed_expected
          || stat_after - stat_before != 32'(hits + elsewhere) || !irq[IRQ_STATUS_CORRECTED_LSB]
          || irq[IRQ_STATUS_UNCORR_LSB] || irq[IRQ_STATUS_DEV_FAILED_LSB] != failed_irq)
        fail($sformatf({"device-8 read %0d: %0d CORRECTED records of the burst naming device 8",
                        " with the syndromes of codeword 0, %0d other of device 8, %0d of other",
                        " devices, %0d UNCORRECTABLE, %0d DEV_FAILED of device 8, %0d of others,",
                        " %0d other records;%s FAILED %010x (expected %010x), STAT_CORRECTIONS",
                        " %0d to %0d, interrupts CORRECTED %0d UNCORR %0d DEV_FAILED %0d"},
                       trial, hits, elsewhere, wrong, uncorrectable, dev_failed, failed_other,
                       other, faults, failed, failed_expected, stat_before, stat_after,
                       irq[IRQ_STATUS_CORRECTED_LSB], irq[IRQ_STATUS_UNCORR_LSB],
                       irq[IRQ_STATUS_DEV_FAILED_LSB]));
      else logged_ok++;
    end
    u_dram.clear_faults();
    $display("%s", $sformatf({"hole_two_fit: %0d of %0d reads with device 8 failed whole OKAY",
                              " with their data, %0d with one CORRECTED record of the burst",
                              " naming device 8 and the counts and marks expected; DEV_CORR of",
                              " device 8 %0d, of device 7 %0d, device 8 marked failed at read",
                              " %0d, device 7 %s"}, okay, 3 * RULE_FIT_READS, logged_ok,
                             counts[device8], counts[device7], failed_at,
                             failed[device7] ? "marked failed" : "not marked"));
    if (marked != 1) fail($sformatf("%0d DEV_FAILED records of device 8", marked));
  endtask
