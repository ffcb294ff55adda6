// ============================================================================
// mcc_tests_poison.svh : poison mask and ignore-mask decoding tests
// ============================================================================

  localparam bit [7:0] POISON_SYNDROME = 8'hEE;

  // ==========================================================================
  // Field arithmetic
  // ==========================================================================

  function automatic bit [7:0] gf_mul(bit [7:0] a, bit [7:0] b);
    bit [7:0] product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= a;
      a = a[7] ? ((a << 1) ^ 8'h1D) : (a << 1);
    end
    return product;
  endfunction

  function automatic bit [7:0] gf_inv(bit [7:0] a);
    for (int candidate = 1; candidate < 256; candidate++)
      if (gf_mul(a, 8'(candidate)) == 8'h01) return 8'(candidate);
    return '0;
  endfunction

  function automatic bit [7:0] locator(int device);
    bit [7:0] value = 8'h01;
    repeat (9 - device) value = gf_mul(value, 8'h02);
    return value;
  endfunction

  // Error on device f that turns a poisoned codeword's syndromes (0, P) into
  // those of a single error on device g: S1 / S0 = locator(g).
  function automatic bit [7:0] mimic_error(int device_f, int device_g);
    return gf_mul(POISON_SYNDROME, gf_inv(locator(device_f) ^ locator(device_g)));
  endfunction

  // Nibble pattern of one symbol error in codeword j
  function automatic bit [63:0] symbol_pattern(int codeword, bit [7:0] error);
    bit [63:0] pattern = '0;
    pattern[8*codeword+:4]   = error[3:0];
    pattern[8*codeword+4+:4] = error[7:4];
    return pattern;
  endfunction

  function automatic int global_device(bit [30:0] burst, int device);
    mcc_pkg::dram_loc_t loc = mcc_pkg::dram_decode({burst, 6'd0});
    return 20 * loc.subch + 10 * loc.rank + device;
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // Lines 0 to 3 of codes 1, 2, 2 and 3 fill one burst: line 0 takes granule
  // 0, line 1 granules 1-2, line 2 granules 3-4 and line 3 granules 5-7.
  localparam int POISON_LINE = 0;

  task automatic layout_poison_segment(bit [28:0] segment, output bit [511:0] data[4]);
    bit [1:0] resp;
    int       codes[4] = '{1, 2, 2, 3};
    for (int line = 0; line < 4; line++) begin
      data[line] = make_line(codes[line]);
      write_wait({segment, 5'(line), 6'd0}, data[line], '1, resp);
      if (resp != RESP_OKAY) fail($sformatf("set-up write of segment %0d line %0d answered %0d",
                                            segment, line, resp));
    end
  endtask

  // Two data devices with the same symbol error give S0 = 0 and S1 = 0x3F, so
  // granule 0 reads uncorrectable on every seed.
  task automatic fault_granule_zero(bit [30:0] burst);
    u_dram.add_burst_fault(burst, 1, 2, symbol_pattern(0, 8'h03), 1'b1, 0);
    u_dram.add_burst_fault(burst, 6, 2, symbol_pattern(0, 8'h03), 1'b1, 0);
  endtask

  // The partial write of line 1 stores its own bytes again, so the merged line
  // keeps its size and stays in the burst, which the burst writer then reads.
  function automatic bit [63:0] partial_strobes();
    return 64'h00ff_0000_ff00_00f0;
  endfunction

  // ==========================================================================
  // Poison mark
  // ==========================================================================

  // A partial write of line 1 beside an uncorrectable line 0 writes line 0
  // poisoned. Once the burst's DRAM write has been issued, device 2 gets the
  // error that makes granule 0 look like a correctable error of device 5, so
  // a read of line 0 that reaches DRAM after the write without the mark would
  // return OKAY with wrong data. The read of line 0 is issued a swept number
  // of cycles after the write's AW, and a second read after its B.
  task automatic t_err_poison_mark();
    localparam int RUNS = 10;
    bit [28:0]   segment;
    bit [30:0]   burst;
    bit [511:0]  data[4];
    bit [511:0]  line;
    bit [1:0]    resp;
    bit [31:0]   value;
    int          gran, code;
    int unsigned reads, writes;
    mcc_axi_txn  update, early;
    mcc_pkg::desc_t desc;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    for (int run = 0; run < RUNS; run++) begin
      segment = 29'(16 + run);
      layout_poison_segment(segment, data);
      flush_block();
      burst = image_burst({segment, 5'(POISON_LINE), 6'd0}, gran, code);
      if (code != 1 || gran != 0) begin
        fail($sformatf("run %0d: line 0 stored as code %0d at granule %0d", run, code, gran));
        continue;
      end

      fault_granule_zero(burst);
      writes = u_dram.writes_of(burst);
      update = write_line(8'd1, {segment, 5'd1, 6'd0}, data[1], partial_strobes());
      while (!update.addr_done) @(posedge clk);
      fork
        begin
          repeat (run * 6) @(posedge clk);
          early = read_line(8'd2, {segment, 5'(POISON_LINE), 6'd0});
        end
        begin
          while (u_dram.writes_of(burst) == writes && !update.done) @(posedge clk);
          u_dram.clear_faults();
          u_dram.add_burst_fault(burst, 2, 2, symbol_pattern(0, mimic_error(2, 5)), 1'b1, 0);
        end
      join
      u_host.wait_txn(update);
      if (update.resp[0] != RESP_OKAY)
        fail($sformatf("run %0d: partial write beside an uncorrectable line answered %0d", run,
                       update.resp[0]));
      u_host.wait_txn(early);
      if (early.resp[0] != RESP_SLVERR)
        fail($sformatf("run %0d: read of line 0 issued %0d cycles after the write answered %0d",
                       run, run * 6, early.resp[0]));

      // after the B the line is marked: SLVERR without a DRAM read
      reads = u_dram.reads_of(burst);
      read_wait({segment, 5'(POISON_LINE), 6'd0}, line, resp);
      if (resp != RESP_SLVERR) fail($sformatf("run %0d: read of the poisoned line answered %0d",
                                              run, resp));
      if (u_dram.reads_of(burst) != reads)
        fail($sformatf("run %0d: read of a marked line read DRAM", run));
      u_dram.clear_faults();

      flush_block();
      desc = image_desc(segment);
      if (!desc.poison[POISON_LINE]) fail($sformatf("run %0d: poison bit of line 0 not stored", run));
      if (desc.poison & ~(32'd1 << POISON_LINE))
        fail($sformatf("run %0d: poison mask %08x marks healthy lines", run, desc.poison));
    end

    // a partial write of the marked line fails and leaves it marked
    segment = 29'd16;
    write_wait({segment, 5'(POISON_LINE), 6'd0}, make_line(1), 64'h0000_0000_0000_00f0, resp);
    if (resp != RESP_SLVERR) fail($sformatf("partial write of a marked line answered %0d", resp));
    read_wait({segment, 5'(POISON_LINE), 6'd0}, line, resp);
    if (resp != RESP_SLVERR) fail($sformatf("marked line after a refused partial write answered %0d",
                                            resp));
    flush_block();
    if (!image_desc(segment).poison[POISON_LINE])
      fail("refused partial write cleared the poison bit");

    // a full write clears the mark
    line = make_line(1);
    write_wait({segment, 5'(POISON_LINE), 6'd0}, line, '1, resp);
    if (resp != RESP_OKAY) fail($sformatf("full write of a marked line answered %0d", resp));
    read_wait({segment, 5'(POISON_LINE), 6'd0}, data[0], resp);
    if (resp != RESP_OKAY || data[0] != line) fail("full write of a marked line does not read back");
    flush_block();
    if (image_desc(segment).poison[POISON_LINE]) fail("full write left the poison bit set");
    read_reg(REG_STAT_CORRECTIONS, value);
    $display("poison_mark: %0d runs, %0d corrected bursts", RUNS, value);
  endtask

  // ==========================================================================
  // Ignore mask
  // ==========================================================================

  // Reads of a segment whose line 0 is marked, with device f faulty on the
  // burst and granule 0's error chosen to look like device g:
  //   confined:  the error on granule 0 only, normal mode
  //   whole:     device f fails on every granule of the burst, normal mode
  //   erased:    the same after device f is marked failed
  task automatic check_marked_burst(string mode, bit [28:0] segment, bit [30:0] burst,
                                    bit [511:0] data[4], int device_g);
    bit [511:0]  line;
    bit [1:0]    resp;
    bit [31:0]   count_g_before, count_g_after;
    int unsigned reads = u_dram.reads_of(burst);
    read_reg(REG_DEV_CORR + 12'(4 * global_device(burst, device_g)), count_g_before);
    read_wait({segment, 5'(POISON_LINE), 6'd0}, line, resp);
    if (resp != RESP_SLVERR) fail($sformatf("%s: read of the marked line answered %0d", mode, resp));
    if (u_dram.reads_of(burst) != reads) fail($sformatf("%s: read of a marked line read DRAM", mode));
    for (int index = 1; index < 4; index++) begin
      read_wait({segment, 5'(index), 6'd0}, line, resp);
      if (resp != RESP_OKAY)
        fail($sformatf("%s: healthy line %0d beside the marked line answered %0d", mode, index,
                       resp));
      else if (line != data[index])
        fail($sformatf("%s: healthy line %0d beside the marked line returns wrong data", mode,
                       index));
    end

    // the marked codeword names no device, so device g gains no correction
    read_reg(REG_DEV_CORR + 12'(4 * global_device(burst, device_g)), count_g_after);
    if (count_g_after != count_g_before)
      fail($sformatf("%s: marked codeword counted %0d corrections on device %0d", mode,
                     count_g_after - count_g_before, device_g));
  endtask

  task automatic t_err_poison_ignore();
    localparam bit [28:0] SEGMENT = 29'd24;
    localparam int        DEVICE_F = 3;
    localparam int        DEVICE_G = 7;
    bit [30:0]  burst, spare;
    bit [511:0] data[4];
    bit [511:0] line;
    bit [63:0]  pattern;
    bit [31:0]  value;
    bit [1:0]   resp;
    int         gran, code, failed;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    layout_poison_segment(SEGMENT, data);

    // raw lines 4 and 5 take bursts 1 and 2, and burst 2 shares subchannel and
    // rank with burst 0, so line 5 can bring device f to its limit
    write_wait({SEGMENT, 5'd4, 6'd0}, make_line(7), '1, resp);
    write_wait({SEGMENT, 5'd5, 6'd0}, make_line(7), '1, resp);
    flush_block();
    burst = image_burst({SEGMENT, 5'(POISON_LINE), 6'd0}, gran, code);
    spare = image_burst({SEGMENT, 5'd5, 6'd0}, gran, code);
    if (global_device(spare, DEVICE_F) != global_device(burst, DEVICE_F))
      fail("line 5 lies on another subchannel or rank than line 0");

    // poison line 0 through a partial write of line 1
    fault_granule_zero(burst);
    write_wait({SEGMENT, 5'd1, 6'd0}, data[1], partial_strobes(), resp);
    u_dram.clear_faults();
    if (resp != RESP_OKAY) fail($sformatf("partial write beside an uncorrectable line answered %0d",
                                          resp));
    flush_block();
    if (!image_desc(SEGMENT).poison[POISON_LINE]) fail("poison bit of line 0 not stored");

    // confined to granule 0
    u_dram.add_burst_fault(burst, DEVICE_F, 2, symbol_pattern(0, mimic_error(DEVICE_F, DEVICE_G)),
                           1'b1, 0);
    check_marked_burst("confined", SEGMENT, burst, data, DEVICE_G);
    u_dram.clear_faults();

    // device f fails on the whole burst
    pattern = symbol_pattern(0, mimic_error(DEVICE_F, DEVICE_G));
    for (int codeword = 1; codeword < 8; codeword++)
      pattern |= symbol_pattern(codeword, 8'($urandom_range(255, 1)));
    u_dram.add_burst_fault(burst, DEVICE_F, 0, pattern, 1'b1, 0);
    check_marked_burst("whole", SEGMENT, burst, data, DEVICE_G);

    // mark device f failed with one more correction on line 5, then read in
    // erasure mode
    failed = global_device(burst, DEVICE_F);
    read_reg(REG_DEV_CORR + 12'(4 * failed), value);
    u_lite.wr(REG_CORR_LIMIT, value + 1);
    u_dram.add_burst_fault(spare, DEVICE_F, 0, 0, 1'b0, 1);
    read_wait({SEGMENT, 5'd5, 6'd0}, line, resp);
    read_reg(failed < 32 ? REG_FAILED_LO : REG_FAILED_HI, value);
    if (!value[failed % 32]) fail($sformatf("device %0d not marked failed", failed));
    check_marked_burst("erased", SEGMENT, burst, data, DEVICE_G);
    u_dram.clear_faults();
  endtask
