// ============================================================================
// mcc_tests_error.svh : error response and device fault tests
// ============================================================================

  // Lines of a few segments with a mix of encodings, then a flush so that
  // their placement can be read from the DRAM image
  task automatic fill_segments(int first, int count, bit raw_only = 1'b0);
    for (int segment = first; segment < first + count; segment++)
      for (int line = 0; line < 32; line++)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0},
                         raw_only ? make_line(7) : make_line(1 + (line % 7))));
    wait_all();
    flush_block();
  endtask

  function automatic bit [63:0] granule_pattern(int first, int count);
    /*verilator no_inline_task*/
    bit [63:0] pattern = '0;
    for (int gran = first; gran < first + count; gran++)
      for (int beat = 2 * gran; beat < 2 * gran + 2; beat++)
        pattern[4*beat+:4] = 4'($urandom_range(15, 1));
    return pattern;
  endfunction

  // Whether errors on two devices leave every codeword of granules first to
  // first + count - 1 of a clean burst uncorrectable with no consistent device
  // (Interface specification, section 4.9): S0 = 0 with S1 other than poison,
  // or S1 / S0 no locator. A codeword with a consistent device would fail the
  // device check of the whole burst, which then reads its clean codewords
  // uncorrectable too.
  function automatic bit no_device_fits(int device_a, bit [63:0] pattern_a, int device_b,
                                        bit [63:0] pattern_b, int first, int count);
    /*verilator no_inline_task*/
    bit [7:0] error_a, error_b, s0, s1;
    for (int gran = first; gran < first + count; gran++) begin
      error_a = {pattern_a[4*(2*gran+1)+:4], pattern_a[4*(2*gran)+:4]};
      error_b = {pattern_b[4*(2*gran+1)+:4], pattern_b[4*(2*gran)+:4]};
      s0      = error_a ^ error_b;
      s1      = gf_mul(error_a, locator(device_a)) ^ gf_mul(error_b, locator(device_b));
      if (s0 == 0 && (s1 == 0 || s1 == POISON_SYNDROME)) return 1'b0;
      for (int device = 0; device < 10; device++)
        if (s0 != 0 && gf_mul(s0, locator(device)) == s1) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int pick_device(int other);
    /*verilator no_inline_task*/
    int device;
    do device = $urandom_range(9); while (device == other);
    return device;
  endfunction

  // ==========================================================================
  // Address and state errors
  // ==========================================================================

  task automatic t_err_decerr();
    bit [511:0] data;
    bit [1:0]   resp;
    mcc_axi_txn txn;
    init_block(256, 1024);
    write_wait({29'd256, 11'd0}, make_line(7), '1, resp);
    read_wait({29'd256, 11'd0}, data, resp);
    read_wait({29'h1fff_ffff, 5'd31, 6'd0}, data, resp);
    write_wait({29'd4096, 11'h40}, make_line(3), 64'h00ff, resp);

    // a burst across the capacity boundary answers per line
    txn = write_burst(8'd3, {29'd255, 5'd30, 6'd0}, 8'd3, 3'd6, BURST_INCR);
    u_host.wait_txn(txn);
    txn = u_host.read(8'd3, {29'd255, 5'd30, 6'd0}, 8'd3, 3'd6, BURST_INCR);
    u_host.wait_txn(txn);
    read_wait({29'd255, 5'd30, 6'd0}, data, resp);
  endtask

  task automatic t_err_before_init();
    bit [511:0] data;
    bit [1:0]   resp;
    configure(256, 1024);
    write_wait(40'h1000, make_line(7), '1, resp);
    read_wait(40'h1000, data, resp);
    void'(write_burst(8'd5, 40'h2000, 8'd7, 3'd6, BURST_INCR));
    void'(u_host.read(8'd5, 40'h2000, 8'd7, 3'd6, BURST_INCR));
    wait_all();
    init_block(256, 1024);
    read_wait(40'h1000, data, resp);
    write_wait(40'h1000, make_line(7), '1, resp);
    read_wait(40'h1000, data, resp);
  endtask

  // ==========================================================================
  // Downstream error responses
  // ==========================================================================

  task automatic t_err_downstream();
    bit [511:0] data;
    bit [1:0]   resp;
    bit [30:0]  burst;
    int         gran, code, records;
    init_block(256, 1024);
    fill_segments(4, 2, 1'b1);

    // read error on one line's burst
    burst = image_burst({29'd4, 5'd3, 6'd0}, gran, code);
    u_dram.add_bus_error(burst, 1'b0, RESP_SLVERR, 1);
    read_wait({29'd4, 5'd3, 6'd0}, data, resp);
    read_wait({29'd4, 5'd3, 6'd0}, data, resp);
    burst = image_burst({29'd4, 5'd4, 6'd0}, gran, code);
    u_dram.add_bus_error(burst, 1'b0, RESP_DECERR, 1);
    read_wait({29'd4, 5'd4, 6'd0}, data, resp);
    drain_error_log(records);
    if (records < 2) fail($sformatf("%0d error records for two downstream read errors", records));

    // write error on a rewrite in place
    burst = image_burst({29'd5, 5'd7, 6'd0}, gran, code);
    u_dram.add_bus_error(burst, 1'b1, RESP_SLVERR, 1);
    write_wait({29'd5, 5'd7, 6'd0}, make_line(7), '1, resp);
    drain_error_log(records);
    if (records < 1) fail("no error record for a downstream write error");
    write_wait({29'd5, 5'd7, 6'd0}, make_line(7), '1, resp);
    read_wait({29'd5, 5'd7, 6'd0}, data, resp);
  endtask

  // ==========================================================================
  // Uncorrectable data
  // ==========================================================================

  task automatic t_err_uncorrectable();
    bit [511:0] data;
    bit [1:0]   resp;
    bit [30:0]  burst;
    int         gran, code, first, records;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    fill_segments(6, 2);
    for (int line = 0; line < 16; line++) begin
      burst = image_burst({29'd6, 5'(line), 6'd0}, gran, code);
      if (code == 0) continue;
      first = pick_device(-1);
      u_dram.add_burst_fault(burst, first, 0, 0, 1'b0, 1);
      u_dram.add_burst_fault(burst, pick_device(first), 0, 0, 1'b0, 1);
      read_wait({29'd6, 5'(line), 6'd0}, data, resp);
      u_dram.clear_faults();
      read_wait({29'd6, 5'(line), 6'd0}, data, resp);
      drain_error_log(records);
    end
  endtask

  // Partial write to one line while its neighbour in the burst is uncorrectable.
  // Lines of two granules pack four to a burst, so lines 4k and 4k+1 share one.
  // The partial write moves word 5 of line 4k+1 from one above word 0 to two
  // above, so the line keeps code 2 and its place, and its burst is rewritten.
  // The two devices' errors are drawn again until no codeword of line 4k is
  // consistent with any device, so the old-line read of line 4k+1 finds its
  // own granules clean.
  task automatic t_err_poison_partial();
    bit [511:0] data;
    bit [511:0] lines[32];
    bit [511:0] partial;
    bit [1:0]   resp;
    bit [30:0]  burst_a, burst_b;
    bit [39:0]  addr_a, addr_b;
    bit [63:0]  pattern_first, pattern_second;
    int         gran_a, gran_b, code_a, code_b, records, first, second;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    for (int line = 0; line < 32; line++) begin
      lines[line] = make_line(2);
      write_wait({29'd9, 5'(line), 6'd0}, lines[line], '1, resp);
    end
    flush_block();
    for (int pair = 0; pair < 8; pair++) begin
      addr_a  = {29'd9, 5'(4 * pair), 6'd0};
      addr_b  = {29'd9, 5'(4 * pair + 1), 6'd0};
      burst_a = image_burst(addr_a, gran_a, code_a);
      burst_b = image_burst(addr_b, gran_b, code_b);
      if (code_a == 0 || burst_a != burst_b) begin
        fail($sformatf("lines %0d and %0d of segment 9 are not packed in one burst", 4 * pair,
                       4 * pair + 1));
        continue;
      end
      do begin
        first          = pick_device(-1);
        second         = pick_device(first);
        pattern_first  = granule_pattern(gran_a, 2);
        pattern_second = granule_pattern(gran_a, 2);
      end while (!no_device_fits(first, pattern_first, second, pattern_second, gran_a, 2));
      u_dram.add_burst_fault(burst_a, first, 2, pattern_first, 1'b1, 0);
      u_dram.add_burst_fault(burst_a, second, 2, pattern_second, 1'b1, 0);
      partial          = '0;
      partial[64*5+:64] = lines[4*pair+1][63:0] + 64'd2;
      write_wait(addr_b, partial, 64'h0000_ff00_0000_0000, resp);
      u_dram.clear_faults();
      flush_block();
      if (!image_desc(29'd9).poison[4*pair])
        fail($sformatf("line %0d is not marked after a partial write of line %0d beside it",
                       4 * pair, 4 * pair + 1));
      read_wait(addr_b, data, resp);
      read_wait(addr_a, data, resp);
      // a partial write to the poisoned line itself fails and leaves it poisoned
      write_wait(addr_a, make_line(2), 64'h0f, resp);
      read_wait(addr_a, data, resp);
      drain_error_log(records);
      // a full write heals it
      write_wait(addr_a, make_line(2), '1, resp);
      flush_block();
      read_wait(addr_a, data, resp);
    end
  endtask

  // An uncorrectable descriptor fill makes its segment answer SLVERR until a
  // deallocate. Segment 40 is never written, so the deallocate frees no chunk.
  // The same nibble on two data devices of one beat gives S0 = 0 and an S1
  // other than poison, so the fill is uncorrectable on every seed.
  task automatic t_err_bad_desc();
    localparam bit [28:0] SEGMENT = 29'd40;
    bit [30:0]  desc_burst = DESC_BASE[36:6] + 31'(SEGMENT);
    bit [511:0] data;
    bit [1:0]   resp;
    int         records;
    init_block(256, 1024);
    u_dram.add_burst_fault(desc_burst, 1, 2, 64'h3, 1'b0, 1);
    u_dram.add_burst_fault(desc_burst, 6, 2, 64'h3, 1'b0, 1);

    read_wait({SEGMENT, 5'd3, 6'd0}, data, resp);
    if (resp != RESP_SLVERR) fail($sformatf("read whose descriptor fill is uncorrectable answered %0d", resp));
    read_wait({SEGMENT, 5'd5, 6'd0}, data, resp);
    if (resp != RESP_SLVERR) fail($sformatf("read of a segment with a bad descriptor answered %0d", resp));
    write_wait({SEGMENT, 5'd5, 6'd0}, make_line(3), '1, resp);
    if (resp != RESP_SLVERR) fail($sformatf("write to a segment with a bad descriptor answered %0d", resp));
    u_dram.clear_faults();
    read_wait({SEGMENT, 5'd9, 6'd0}, data, resp);
    if (resp != RESP_SLVERR) fail("bad descriptor forgotten once the DRAM fault went");

    drain_error_log(records);
    if (!logged(4, 2, {SEGMENT, 11'd0}, {desc_burst, 6'd0}))
      fail($sformatf("no BAD_DESC record of the descriptor cache with host %010x, DRAM %010x",
                     {SEGMENT, 11'd0}, {desc_burst, 6'd0}));
    foreach (log_kinds[i])
      if (log_kinds[i][10:8] == 3'd2)
        $display("descriptor cache record: kind %0d host %010x DRAM %010x", log_kinds[i][3:0],
                 log_hosts[i], log_drams[i]);
    if (!logged(4, 1, {SEGMENT, 5'd5, 6'd0}, '0))
      fail("no BAD_DESC record of the tracker pool for a line answered SLVERR");

    // a deallocate gives the segment a zero descriptor again
    dealloc_block(SEGMENT, 1);
    read_wait({SEGMENT, 5'd3, 6'd0}, data, resp);
    if (resp != RESP_OKAY || data != '0) fail("deallocated segment does not read zero");
    write_wait({SEGMENT, 5'd5, 6'd0}, make_line(3), '1, resp);
    if (resp != RESP_OKAY) fail($sformatf("write after the deallocate answered %0d", resp));
    read_wait({SEGMENT, 5'd5, 6'd0}, data, resp);
    if (resp != RESP_OKAY) fail($sformatf("read after the deallocate answered %0d", resp));
  endtask

  // ==========================================================================
  // Device faults
  // ==========================================================================

  // Every single-device fault is corrected, on every device and pattern
  task automatic t_fault_single();
    bit [31:0] value;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    fill_segments(10, 4);
    for (int device = 0; device < 10; device++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int place = 0; place < 4; place++)
          u_dram.add_fault(place[1], place[0], device, kind, 1'b1, 0, 1'b1, '0);
        for (int segment = 10; segment < 14; segment++)
          void'(u_host.read(8'(segment), {29'(segment), 11'd0}, 8'd31, 3'd6, BURST_INCR));
        wait_all();
        u_dram.clear_faults();
      end
    end
    read_reg(REG_STAT_CORRECTIONS, value);
    if (value == 0) fail("no correction counted");
    // every line of this test lies on rank 0 of both subchannels
    for (int device = 0; device < 40; device++) begin
      read_reg(REG_DEV_CORR + 12'(4 * device), value);
      if ((device % 20) < 10 && value == 0)
        fail($sformatf("no correction counted on device %0d", device));
      if ((device % 20) >= 10 && value != 0)
        fail($sformatf("%0d corrections counted on device %0d of an idle rank", value, device));
    end
    read_reg(REG_FAILED_LO, value);
    if (value != 0) fail("a device was marked failed under the limit");
  endtask

  // Two-device faults: each picks two devices of one burst and gives each an
  // error drawn from whole-device (1/2), single-DQ (1/4) and single-beat (1/4).
  // Four faults on four different lines are read together, each line its own
  // burst, so every fault still meets exactly one read.
  task automatic t_fault_two_device();
    localparam int TOGETHER = 4;
    int         faults = 2000;
    int         detected, first, second, kind_first, kind_second;
    int         gran, code, records, count;
    bit [39:0]  addr[TOGETHER];
    bit [30:0]  burst;
    mcc_axi_txn reads[TOGETHER];
    void'($value$plusargs("faults=%d", faults));
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    fill_segments(20, 4, 1'b1);
    for (int done = 0; done < faults; done += count) begin
      count = (faults - done < TOGETHER) ? faults - done : TOGETHER;
      for (int i = 0; i < count; i++) begin
        bit repeated;
        do begin
          addr[i]  = {29'(20 + $urandom_range(3)), 5'($urandom_range(31)), 6'd0};
          repeated = 1'b0;
          for (int j = 0; j < i; j++) if (addr[j] == addr[i]) repeated = 1'b1;
        end while (repeated);
        burst = image_burst(addr[i], gran, code);
        first = pick_device(-1);
        second = pick_device(first);
        kind_first  = $urandom_range(3) < 2 ? 0 : $urandom_range(2, 1);
        kind_second = $urandom_range(3) < 2 ? 0 : $urandom_range(2, 1);
        u_dram.add_burst_fault(burst, first, kind_first, 0, 1'b0, 1);
        u_dram.add_burst_fault(burst, second, kind_second, 0, 1'b0, 1);
      end
      for (int i = 0; i < count; i++) reads[i] = read_line(8'(i), addr[i]);
      for (int i = 0; i < count; i++) begin
        u_host.wait_txn(reads[i]);
        if (reads[i].resp[0] == RESP_SLVERR) detected++;
      end
      u_dram.clear_faults();
      if ((done / TOGETHER) % 4 == 3) drain_error_log(records);
    end
    figure("two-device faults reported uncorrectable", 100.0 * detected / faults, "%", ">= 99",
           100.0 * detected / faults >= 99.0);
  endtask

  // A device reaches the correction limit while partial writes rewrite bursts
  task automatic t_fault_dev_failed();
    bit [31:0] value;
    int        device = 3;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 8);
    fill_segments(0, 8);
    u_dram.add_fault(1'b0, 1'b0, device, 0, 1'b1, 0, 1'b1, '0);
    u_dram.add_fault(1'b1, 1'b0, device, 0, 1'b1, 0, 1'b1, '0);
    u_dram.w_stall_pct = 30;
    fork
      random_traffic(800, 8, 60, 40);
    join
    wait_all();
    read_reg(REG_FAILED_LO, value);
    if (!value[device] || !value[20 + device])
      fail($sformatf("FAILED_LO %08x: device %0d not marked failed on rank 0", value, device));
    read_reg(REG_IRQ_STATUS, value);
    if (!value[IRQ_STATUS_DEV_FAILED_LSB]) fail("no device-failed interrupt");
    // erasure mode: the failed device is corrected everywhere
    for (int segment = 0; segment < 8; segment++)
      void'(u_host.read(8'(segment), {29'(segment), 11'd0}, 8'd31, 3'd6, BURST_INCR));
    wait_all();
    u_dram.clear_faults();
  endtask

  // ==========================================================================
  // Selection of the poison, space and log tests
  // ==========================================================================

  task automatic run_added_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "err_poison_mark":         t_err_poison_mark();
      "err_poison_ignore":       t_err_poison_ignore();
      "mark_rewrite":            t_mark_rewrite();
      "mark_moved":              t_mark_moved();
      "mark_dealloc":            t_mark_dealloc();
      "err_log_burst":           t_err_log_burst();
      "err_log_fields":          t_err_log_fields();
      "err_log_fail_order":      t_err_log_fail_order();
      "cmd_dealloc_complete":    t_cmd_dealloc_complete();
      "recomp_candidate_busy":   t_recomp_candidate_busy();
      "recomp_candidate_enable": t_recomp_candidate_enable();
      "recomp_grow_empty":       t_recomp_grow_empty();
      "recomp_grow_starve":      t_recomp_grow_starve();
      "retry_first":             t_retry_first();
      default:                   run_dc_test(name, found);
    endcase
  endtask
