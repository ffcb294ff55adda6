// ============================================================================
// mcc_tests_stale.svh : single-device faults beside stale holes
// ============================================================================

  localparam int STALE_SINGLE_READS  = 8;
  localparam int STALE_SINGLE_TURNED = 4;
  localparam int STALE_RATE_SEGMENTS = 40;
  localparam int STALE_RATE_ROUNDS   = 3;
  localparam int STALE_DRAW_LIMIT    = 10_000;
  localparam int FAULT_KIND_DEVICE   = 0;
  localparam int FAULT_KIND_BEAT     = 2;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_stale_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "hole_stale_single": t_hole_stale_single();
      "hole_stale_rate":   t_hole_stale_rate();
      default:             found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Layout and the rule
  // ==========================================================================

  // Granules of each encoding (Interface specification, section 4.2)
  function automatic int stale_size(int code);
    case (code)
      0:       return 0;
      1:       return 1;
      2:       return 2;
      3:       return 3;
      4:       return 5;
      5:       return 3;
      6:       return 5;
      default: return 8;
    endcase
  endfunction

  // Granules of burst burst_index of the segment that hold live lines, from
  // the flushed image
  function automatic bit [7:0] stale_live(bit [28:0] segment, int burst_index);
    mcc_pkg::desc_t desc = image_desc(segment);
    bit [7:0]       live = '0;
    int             first, size;
    for (int line = 0; line < 32; line++) begin
      size  = stale_size(desc.code[line]);
      first = int'(desc.offset[line]);
      for (int gran = first; gran < first + size; gran++)
        if (gran / 8 == burst_index) live[gran%8] = 1'b1;
    end
    return live;
  endfunction

  // Outcome of a normal-mode read of the burst with no ignore mask by the
  // rule of the Interface specification, section 4.9, with errors[k] on
  // device k: 1 when the device check passes. A hole with errors is left
  // out when no live codeword has errors, when it fits no device, when at
  // least two live codewords exist and its set has no device in common with
  // the intersection of their sets, or when one live codeword exists, the
  // hole's set has none in common with that codeword's and another hole with
  // errors names a device of it. The check fails when its intersection is
  // empty and a codeword with errors has a consistent device. stale gives
  // the holes with errors that fit no device, common the intersection of the
  // codewords left in.
  function automatic bit stale_rule(bit [30:0] burst, bit [7:0] hole, bit [63:0] errors[10],
                                    output bit [7:0] stale, output bit [7:0] left_out,
                                    output bit [9:0] common);
    bit [9:0]  sets[8];
    bit [9:0]  plain;
    bit [9:0]  live_common = '1;
    bit [7:0]  erring;
    bit [15:0] syndromes;
    bit        live_errors = 1'b0;
    bit        named = 1'b0;
    bit        corroborated;
    int        live = 0;
    stale    = '0;
    left_out = '0;
    common   = '1;
    for (int j = 0; j < 8; j++) begin
      syndromes = hole_syndromes(burst, j, errors);
      erring[j] = syndromes != 16'h0000 && syndromes != {8'h00, POISON_SYNDROME};
      sets[j]   = hole_device_set(syndromes, hole[j], plain);
      stale[j]  = hole[j] && sets[j] == '0;
      if (!hole[j]) begin
        live++;
        live_common &= sets[j];
        if (erring[j]) live_errors = 1'b1;
      end
    end
    for (int j = 0; j < 8; j++) begin
      if (!hole[j] || !erring[j]) continue;
      corroborated = 1'b0;
      for (int i = 0; i < 8; i++)
        if (i != j && hole[i] && erring[i] && (sets[i] & live_common) != '0) corroborated = 1'b1;
      left_out[j] = !live_errors || sets[j] == '0
                    || (live >= 2 && (sets[j] & live_common) == '0)
                    || (live == 1 && (sets[j] & live_common) == '0 && corroborated);
    end
    for (int j = 0; j < 8; j++) begin
      if (left_out[j]) continue;
      common &= sets[j];
      if (erring[j] && sets[j] != '0) named = 1'b1;
    end
    return common != '0 || !named;
  endfunction

  // Lowest codeword that a record names: errors, and not left out
  function automatic int stale_named(bit [30:0] burst, bit [7:0] left_out, bit [63:0] errors[10]);
    bit [15:0] syndromes;
    for (int j = 0; j < 8; j++) begin
      if (left_out[j]) continue;
      syndromes = hole_syndromes(burst, j, errors);
      if (syndromes != 16'h0000 && syndromes != {8'h00, POISON_SYNDROME}) return j;
    end
    return -1;
  endfunction

  // Two symbol errors on two devices in codeword j, drawn over the errors
  // already there until the codeword fits no device as a hole
  function automatic bit stale_draw(bit [30:0] burst, int codeword, ref bit [63:0] errors[10]);
    bit [63:0] trial[10];
    bit [9:0]  plain;
    int        first, second;
    for (int draw = 0; draw < STALE_DRAW_LIMIT; draw++) begin
      trial  = errors;
      first  = $urandom_range(9);
      do second = $urandom_range(9); while (second == first);
      trial[first]  ^= symbol_pattern(codeword, 8'($urandom_range(255, 1)));
      trial[second] ^= symbol_pattern(codeword, 8'($urandom_range(255, 1)));
      if (hole_device_set(hole_syndromes(burst, codeword, trial), 1'b1, plain) == '0) begin
        errors = trial;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Stale errors stay in DRAM: one permanent fault of the burst per device
  function automatic void stale_inject(bit [30:0] burst, bit [63:0] errors[10]);
    foreach (errors[k])
      if (errors[k] != '0) u_dram.add_burst_fault(burst, k, FAULT_KIND_BEAT, errors[k], 1'b1, 0);
  endfunction

  // Records popped since index first: CORRECTED of source 0 for the burst
  // naming the global device with the syndromes given, and UNCORRECTABLE
  // records for the burst (source 0 or 1)
  function automatic void stale_records(int first, bit [30:0] burst, int device,
                                        bit [15:0] syndromes, output int corrected,
                                        output int uncorrectable, output int other_device);
    corrected     = 0;
    uncorrectable = 0;
    other_device  = 0;
    for (int i = first; i < log_kinds.size(); i++) begin
      if (log_drams[i] != {burst, 6'd0}) continue;
      if (log_kinds[i][3:0] == 4'd2) uncorrectable++;
      if (log_kinds[i][3:0] == 4'd1 && log_kinds[i][10:8] == 3'd0) begin
        if (log_kinds[i][21:16] == 6'(device) && log_syndromes[i] == syndromes) corrected++;
        else other_device++;
      end
    end
  endfunction

  // ==========================================================================
  // The filed case
  // ==========================================================================

  // Lines 0 to 5 of codes 3, 2, 1, 1, 2 and 7: the first burst holds lines 0
  // (granules 0 to 2), 1 (3 and 4), 2 (5) and 3 (6). Codewords 3 and 4 get
  // errors on two devices that fit no device, and line 1 is rewritten raw, so
  // it moves to the tail without a read of the burst and leaves them as
  // stale holes. Reads of lines 0, 2 and 3 with a single-device fault on the
  // burst, an error in every codeword and then in one live codeword, must
  // each answer OKAY with the written data and log a CORRECTED record of
  // the fault's device and no UNCORRECTABLE record, with no UNCORR interrupt.
  // The faults are drawn apart from the stale errors, so the fault's error
  // can make a stale hole fit another device; the live codewords decide, and
  // such faults are corrected too. The last trials are drawn until a stale
  // hole fits another device.
  task automatic t_hole_stale_single();
    bit [511:0] shadow[bit [33:0]];
    int         codes[6] = '{3, 2, 1, 1, 2, 7};
    int         grans[4] = '{0, 3, 5, 6};
    int         reads_line[3] = '{0, 2, 3};
    int         live_words[5] = '{0, 1, 2, 5, 6};
    bit [63:0]  stale[10];
    bit [63:0]  errors[10];
    bit [30:0]  burst;
    bit [33:0]  line;
    bit [9:0]   common;
    bit [7:0]   hole, live, found_stale, left_out;
    bit [511:0] data;
    bit [1:0]   resp;
    bit [31:0]  value, count_before, irq;
    int         gran, code, device, target, named, first, records, reads_before;
    int         corrected, uncorrectable, other_device, draws;
    int         okay, logged_ok, turned;
    mcc_axi_txn txns[$];
    init_block(64, 512);
    u_lite.wr(REG_CORR_LIMIT, 0);
    for (int index = 0; index < 6; index++) begin
      line         = {29'd0, 5'(index)};
      shadow[line] = make_line(codes[index]);
      txns.push_back(write_line(8'(index), {line, 6'd0}, shadow[line]));
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("set-up write %010x answered %0d", txns[n].addr, txns[n].resp[0]));
    flush_block();
    burst = image_burst(40'd0, gran, code);
    for (int index = 0; index < 4; index++)
      if (image_burst({29'd0, 5'(index), 6'd0}, gran, code) != burst || gran != grans[index]
          || code != codes[index]) begin
        fail($sformatf("set-up: line %0d stored at granule %0d code %0d", index, gran, code));
        return;
      end

    // Two-device errors in line 1's granules, consistent with no device
    foreach (stale[k]) stale[k] = '0;
    if (!stale_draw(burst, 3, stale) || !stale_draw(burst, 4, stale)) begin
      fail("no stale error drawn");
      return;
    end
    stale_inject(burst, stale);

    // Line 1 moves to the tail; nothing reads the burst
    reads_before = u_dram.reads_of(burst);
    line         = {29'd0, 5'd1};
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
    live = stale_live(29'd0, int'(image_desc(29'd0).offset[0]) / 8);
    hole = ~live;
    if (live[4:0] != 5'b00111 || live[6:5] != 2'b11) begin
      fail($sformatf("burst %08x holds live granules %08b, expected 0 to 2, 5 and 6", burst,
                     live));
      return;
    end
    drain_error_log(records);

    okay      = 0;
    logged_ok = 0;
    turned    = 0;
    for (int trial = 0; trial < 2 * STALE_SINGLE_READS + STALE_SINGLE_TURNED; trial++) begin
      device = $urandom_range(9);
      target = trial < STALE_SINGLE_READS || trial >= 2 * STALE_SINGLE_READS ? -1
               : live_words[trial%5];
      // One device's fault, redrawn in the last trials until the error makes
      // a stale hole fit another device
      draws = 0;
      do begin
        errors = stale;
        if (target < 0) begin
          for (int j = 0; j < 8; j++)
            errors[device] ^= symbol_pattern(j, 8'($urandom_range(255, 1)));
        end else begin
          errors[device] ^= symbol_pattern(target, 8'($urandom_range(255, 1)));
        end
        void'(stale_rule(burst, hole, errors, found_stale, left_out, common));
        draws++;
      end while (trial >= 2 * STALE_SINGLE_READS && found_stale[4:3] == 2'b11
                 && draws < STALE_DRAW_LIMIT);
      if (found_stale[4:3] != 2'b11) turned++;
      if (left_out != 8'b0001_1000 || common[device] != 1'b1) begin
        fail($sformatf("trial %0d: device %0d: holes %08b stale, %08b out of the check",
                       trial, device, found_stale, left_out));
        continue;
      end
      named = stale_named(burst, left_out, errors);
      u_dram.clear_faults();
      stale_inject(burst, stale);
      u_dram.add_burst_fault(burst, device, target < 0 ? FAULT_KIND_DEVICE : FAULT_KIND_BEAT,
                             errors[device] ^ stale[device], 1'b1, 0);
      u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
      read_reg(REG_DEV_CORR + 12'(4 * global_device(burst, device)), count_before);
      line = {29'd0, 5'(reads_line[trial % 3])};
      read_wait({line, 6'd0}, data, resp);
      read_reg(REG_DEV_CORR + 12'(4 * global_device(burst, device)), value);
      read_reg(REG_IRQ_STATUS, irq);
      first = log_kinds.size();
      drain_error_log(records);
      stale_records(first, burst, global_device(burst, device),
                    hole_syndromes(burst, named, errors), corrected, uncorrectable,
                    other_device);
      if (resp != RESP_OKAY || data != shadow[line])
        fail($sformatf({"trial %0d: line %0d beside stale holes 3 and 4, device %0d fault in %s:",
                        " answered %0d with %s data"}, trial, line[4:0], device,
                       target < 0 ? "every codeword" : $sformatf("codeword %0d", target), resp,
                       data == shadow[line] ? "its own" : "wrong"));
      else okay++;
      if (corrected != 1 || uncorrectable != 0 || other_device != 0 || value != count_before + 1
          || irq[IRQ_STATUS_UNCORR_LSB] || !irq[IRQ_STATUS_CORRECTED_LSB])
        fail($sformatf({"trial %0d: device %0d: %0d CORRECTED records of the device with the",
                        " syndromes of codeword %0d, %0d other CORRECTED, %0d UNCORRECTABLE,",
                        " DEV_CORR %0d to %0d, interrupts CORRECTED %0d UNCORR %0d"}, trial,
                       device, corrected, named, other_device, uncorrectable, count_before, value,
                       irq[IRQ_STATUS_CORRECTED_LSB], irq[IRQ_STATUS_UNCORR_LSB]));
      else logged_ok++;
    end
    u_dram.clear_faults();
    $display("%s", $sformatf({"hole_stale_single: %0d of %0d reads OKAY with their data, %0d",
                              " with one CORRECTED record, one DEV_CORR count and no",
                              " UNCORRECTABLE record; in %0d of them the fault made a stale",
                              " hole fit another device"}, okay,
                             2 * STALE_SINGLE_READS + STALE_SINGLE_TURNED, logged_ok, turned));
    if (turned < STALE_SINGLE_TURNED)
      fail($sformatf("a stale hole fits another device in only %0d trials", turned));
  endtask

  // ==========================================================================
  // Stale holes at rate
  // ==========================================================================

  // Each segment holds lines 0 to 4 of codes 1 to 3 and a raw line 5, so its
  // first burst holds several lines and the tail lies past it. In the first
  // burst of every segment one or two lines get two-device errors that fit no
  // device in all their granules, and each of them is then zeroed or
  // rewritten raw (moved to the tail), all writes back to back, with no read
  // of the burst: stale holes as the Interface specification, section 4.9,
  // allows them. In each of three rounds every burst then gets a
  // single-device fault of any pattern, drawn apart from the stale errors,
  // and every live line of the burst is read. Every burst with at least two
  // live codewords and an error of the fault in one of them must be
  // corrected: each read OKAY with its data, a corrected burst counted and no
  // UNCORRECTABLE record. The other bursts (at most one live codeword, or
  // the fault in holes only) are counted apart; each of their reads must
  // answer as the rule gives, OKAY with its data or SLVERR, and a burst with
  // the fault in holes only must be corrected, counted and logged nowhere.
  // The reference model checks every read and record.
  task automatic t_hole_stale_rate();
    bit [511:0] shadow[bit [33:0]];
    bit [30:0]  bursts[int];
    bit [63:0]  stale[int][10];
    bit [7:0]   stale_lines[int];
    bit [7:0]   stale_granules[int];
    bit [7:0]   holes[int];
    int         first_burst[int];
    bit [63:0]  errors[10];
    bit [63:0]  pattern;
    bit [33:0]  line;
    bit [9:0]   common;
    bit [7:0]   live, found_stale, left_out, granules;
    bit [31:0]  value, count_before;
    int         gran, code, device, kind, first, records, pick, count;
    int         corrected, uncorrectable, other_device;
    int         reads_before[int];
    int         reads_pass, okay_pass, reads_fail, slverr_fail, bursts_pass, bursts_fail;
    int         turned, left_bursts, corrected_bursts, live_count;
    int         bursts_main, bursts_rest, rest_one_live, rest_holes_only, rest_fail;
    bit         pass, live_error;
    mcc_axi_txn txns[$];
    mcc_axi_txn reads[$];
    init_block(64, 512);
    u_lite.wr(REG_CORR_LIMIT, 0);

    // Lines 0 to 4 of random small codes and a raw line 5 in every segment
    for (int segment = 0; segment < STALE_RATE_SEGMENTS; segment++) begin
      for (int index = 0; index < 6; index++) begin
        line         = {29'(segment), 5'(index)};
        shadow[line] = make_line(index == 5 ? 7 : $urandom_range(3, 1));
        txns.push_back(write_line(8'(txns.size()), {line, 6'd0}, shadow[line]));
      end
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("set-up write %010x answered %0d", txns[n].addr, txns[n].resp[0]));
    flush_block();

    // One or two lines of the first burst get errors that fit no device
    for (int segment = 0; segment < STALE_RATE_SEGMENTS; segment++) begin
      bursts[segment]      = image_burst({29'(segment), 11'd0}, gran, code);
      first_burst[segment] = int'(image_desc(29'(segment)).offset[0]) / 8;
      stale_lines[segment] = '0;
      count = 0;
      for (int index = 0; index < 5; index++)
        if (image_burst({29'(segment), 5'(index), 6'd0}, gran, code) == bursts[segment]) count++;
      if (count < 2
          || image_burst({29'(segment), 5'd5, 6'd0}, gran, code) == bursts[segment]) begin
        fail($sformatf("set-up: segment %0d holds %0d small lines in its first burst", segment,
                       count));
        return;
      end
      pick = $urandom_range(count - 1);
      stale_lines[segment][pick] = 1'b1;
      if (count > 3 && $urandom_range(1)) stale_lines[segment][(pick + 1) % count] = 1'b1;
      foreach (errors[k]) errors[k] = '0;
      for (int index = 0; index < 5; index++) begin
        if (!stale_lines[segment][index]) continue;
        void'(image_burst({29'(segment), 5'(index), 6'd0}, gran, code));
        if (gran + stale_size(code) > 8) begin
          fail($sformatf("set-up: segment %0d line %0d crosses its burst", segment, index));
          return;
        end
        for (int j = gran; j < gran + stale_size(code); j++)
          if (!stale_draw(bursts[segment], j, errors)) begin
            fail($sformatf("segment %0d: no stale error drawn", segment));
            return;
          end
      end
      stale[segment] = errors;
      stale_granules[segment] = '0;
      for (int index = 0; index < 5; index++) begin
        if (!stale_lines[segment][index]) continue;
        void'(image_burst({29'(segment), 5'(index), 6'd0}, gran, code));
        for (int j = gran; j < gran + stale_size(code); j++) stale_granules[segment][j] = 1'b1;
      end
      stale_inject(bursts[segment], errors);
      reads_before[segment] = u_dram.reads_of(bursts[segment]);
    end

    // The lines are zeroed or moved, back to back
    txns.delete();
    for (int segment = 0; segment < STALE_RATE_SEGMENTS; segment++) begin
      for (int index = 0; index < 5; index++) begin
        if (!stale_lines[segment][index]) continue;
        line         = {29'(segment), 5'(index)};
        shadow[line] = $urandom_range(1) ? '0 : make_line(7);
        txns.push_back(write_line(8'(txns.size()), {line, 6'd0}, shadow[line]));
      end
    end
    wait_all();
    foreach (txns[n])
      if (txns[n].resp[0] != RESP_OKAY)
        fail($sformatf("zero or raw write %010x answered %0d", txns[n].addr, txns[n].resp[0]));
    flush_block();
    for (int segment = 0; segment < STALE_RATE_SEGMENTS; segment++) begin
      if (u_dram.reads_of(bursts[segment]) != reads_before[segment])
        fail($sformatf("segment %0d: burst %08x read while its lines were zeroed or moved",
                       segment, bursts[segment]));
      for (int index = 0; index < 5; index++)
        if (stale_lines[segment][index]
            && image_burst({29'(segment), 5'(index), 6'd0}, gran, code) == bursts[segment]
            && code != 0)
          fail($sformatf("segment %0d: line %0d still in the first burst", segment, index));
      live = stale_live(29'(segment), first_burst[segment]);
      holes[segment] = ~live;
      if ((stale_granules[segment] & ~holes[segment]) != '0)
        fail($sformatf("segment %0d: stale granules %08b are not all holes (%08b)", segment,
                       stale_granules[segment], holes[segment]));
    end
    drain_error_log(records);

    reads_pass       = 0;
    okay_pass        = 0;
    reads_fail       = 0;
    slverr_fail      = 0;
    bursts_pass      = 0;
    bursts_fail      = 0;
    turned           = 0;
    left_bursts      = 0;
    corrected_bursts = 0;
    bursts_main      = 0;
    bursts_rest      = 0;
    rest_one_live    = 0;
    rest_holes_only  = 0;
    rest_fail        = 0;
    for (int round = 0; round < STALE_RATE_ROUNDS; round++) begin
      for (int segment = 0; segment < STALE_RATE_SEGMENTS; segment++) begin
        device  = (segment + 3 * round) % 10;
        kind    = (segment / 10 + round) % 3;
        pattern = u_dram.make_pattern(kind);
        errors  = stale[segment];
        errors[device] ^= pattern;
        u_dram.clear_faults();
        stale_inject(bursts[segment], stale[segment]);
        u_dram.add_burst_fault(bursts[segment], device, kind, pattern, 1'b1, 0);
        // The stale holes as they were made, and the rule's outcome now
        void'(stale_rule(bursts[segment], holes[segment], stale[segment], granules, left_out,
                         common));
        pass = stale_rule(bursts[segment], holes[segment], errors, found_stale, left_out,
                          common);
        if (pass) bursts_pass++;
        else bursts_fail++;
        if ((granules & ~found_stale) != '0) turned++;
        if (left_out != '0) left_bursts++;
        // At least two live codewords and the fault's error in one of them
        live_count = $countones(~holes[segment]);
        live_error = 1'b0;
        for (int j = 0; j < 8; j++)
          if (!holes[segment][j] && pattern[8*j+:8] != '0) live_error = 1'b1;
        if (live_count >= 2 && live_error) begin
          bursts_main++;
          if (!pass)
            fail($sformatf({"round %0d segment %0d: the rule as evaluated fails a burst with",
                            " %0d live codewords and the fault in one (stale holes %08b)"},
                           round, segment, live_count, found_stale));
        end else begin
          bursts_rest++;
          if (live_count < 2) rest_one_live++;
          else rest_holes_only++;
          if (!pass) rest_fail++;
        end
        read_reg(REG_STAT_CORRECTIONS, count_before);
        reads.delete();
        for (int index = 0; index < 5; index++) begin
          line = {29'(segment), 5'(index)};
          if (!stale_lines[segment][index]
              && image_burst({line, 6'd0}, gran, code) == bursts[segment])
            reads.push_back(read_line(8'(reads.size()), {line, 6'd0}));
        end
        wait_all();
        read_reg(REG_STAT_CORRECTIONS, value);
        corrected_bursts += int'(value - count_before);
        first = log_kinds.size();
        drain_error_log(records);
        stale_records(first, bursts[segment], global_device(bursts[segment], device), '0,
                      corrected, uncorrectable, other_device);
        foreach (reads[n]) begin
          line = 34'(reads[n].addr >> 6);
          if (pass) begin
            reads_pass++;
            if (reads[n].resp[0] == RESP_OKAY && reads[n].data[0] == shadow[line]) okay_pass++;
            else
              fail($sformatf({"round %0d segment %0d line %0d beside stale holes %08b (holes",
                              " %08b), %s fault on device %0d: answered %0d with %s data"}, round,
                             segment, line[4:0], found_stale, holes[segment],
                             kind == 0 ? "whole-device" : kind == 1 ? "single-DQ" : "single-beat",
                             device, reads[n].resp[0],
                             reads[n].data[0] == shadow[line] ? "its own" : "wrong"));
          end else begin
            reads_fail++;
            if (reads[n].resp[0] == RESP_SLVERR) slverr_fail++;
            else
              fail($sformatf({"round %0d segment %0d line %0d: the rule fails the burst",
                              " (stale holes %08b, intersection %010b), answered %0d"}, round,
                             segment, line[4:0], found_stale, common, reads[n].resp[0]));
          end
        end
        if (pass && uncorrectable != 0)
          fail($sformatf("round %0d segment %0d: %0d UNCORRECTABLE records beside stale holes",
                         round, segment, uncorrectable));
        if (live_count >= 2 && live_error && value == count_before)
          fail($sformatf("round %0d segment %0d: no corrected burst counted", round, segment));
        if (!live_error && (value != count_before || corrected + other_device != 0))
          fail($sformatf({"round %0d segment %0d: fault in holes only, %0d corrected bursts",
                          " counted and %0d CORRECTED records"}, round, segment,
                         value - count_before, corrected + other_device));
      end
    end
    u_dram.clear_faults();
    $display("%s", $sformatf({"hole_stale_rate: %0d bursts with stale holes and a single-device",
                              " fault, holes left out in %0d, a stale hole with the fault's",
                              " error fits a device in %0d; the rule corrects %0d and fails %0d"},
                             bursts_pass + bursts_fail, left_bursts, turned, bursts_pass,
                             bursts_fail));
    $display("%s", $sformatf({"hole_stale_rate: %0d bursts with two live codewords or more and",
                              " the fault in one, all to be corrected; %0d other bursts (%0d",
                              " with at most one live codeword, %0d with the fault in holes",
                              " only), of which the rule fails %0d"}, bursts_main, bursts_rest,
                             rest_one_live, rest_holes_only, rest_fail));
    $display("%s", $sformatf({"hole_stale_rate: %0d of %0d reads of corrected bursts OKAY with",
                              " their data, %0d of %0d reads of failed bursts SLVERR, %0d",
                              " corrected bursts counted"}, okay_pass, reads_pass, slverr_fail,
                             reads_fail, corrected_bursts));
    if (left_bursts < STALE_RATE_SEGMENTS * STALE_RATE_ROUNDS / 2)
      fail($sformatf("holes left out in only %0d bursts", left_bursts));
    if (bursts_main < STALE_RATE_SEGMENTS * STALE_RATE_ROUNDS / 2)
      fail($sformatf("only %0d bursts with two live codewords and the fault in one",
                     bursts_main));
    if (turned == 0) fail("no fault made a stale hole fit a device");
    if (corrected_bursts == 0) fail("no burst was corrected");
  endtask
