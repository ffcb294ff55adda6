// ============================================================================
// mcc_tb_util.svh : testbench sequences shared by the tests
// ============================================================================

  bit [31:0]       ctrl_shadow;
  bit              block_ready;
  int unsigned     capacity_segments;
  int unsigned     chunk_count;

  // ==========================================================================
  // Reset and registers
  // ==========================================================================

  task automatic reset_block(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    note($sformatf("RESET %0d", cycle));
    // Handshakes at this edge still count, so the models drop their state one edge later.
    @(posedge clk);
    u_host.drop_all();
    u_lite.abort();
    block_ready = 1'b0;
    repeat (cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
    note($sformatf("RESETEND %0d", cycle));
  endtask

  task automatic set_ctrl(bit [31:0] value);
    ctrl_shadow = value & ((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB)
                           | (1 << CTRL_RECOMP_EN_LSB));
    u_lite.wr(REG_CTRL, value);
  endtask

  task automatic configure(int unsigned segments, int unsigned chunks);
    capacity_segments = segments;
    chunk_count       = chunks;
    u_lite.wr(REG_CAPACITY, segments);
    u_lite.wr(REG_DESC_BASE_LO, DESC_BASE[31:0]);
    u_lite.wr(REG_DESC_BASE_HI, 32'(DESC_BASE[36:32]));
    u_lite.wr(REG_STACK_BASE_LO, STACK_BASE[31:0]);
    u_lite.wr(REG_STACK_BASE_HI, 32'(STACK_BASE[36:32]));
    u_lite.wr(REG_CHUNK_FIRST, 32'(CHUNK_FIRST));
    u_lite.wr(REG_CHUNK_LAST, 32'(CHUNK_FIRST + chunks - 1));
    u_lite.wr(REG_IRQ_ENABLE, 32'hff);
    note($sformatf("CFG %0d %0d %010x %010x %07x %07x", cycle, segments, DESC_BASE, STACK_BASE,
                   CHUNK_FIRST, CHUNK_FIRST + chunks - 1));
  endtask

  // Init takes one descriptor write per segment and one stack write per 16 chunks.
  task automatic init_block(int unsigned segments = 1024, int unsigned chunks = 4096,
                            bit [31:0] extra_ctrl = 0);
    bit [31:0] value;
    configure(segments, chunks);
    note($sformatf("INIT %0d", cycle));
    set_ctrl(1 << CTRL_INIT_LSB);
    u_lite.poll(REG_STATUS, 1 << STATUS_INIT_DONE_LSB, 1 << STATUS_INIT_DONE_LSB,
                4 * (segments + chunks / 16) + 20_000, value);
    note($sformatf("INITDONE %0d", cycle));
    block_ready = (value & (1 << STATUS_INIT_DONE_LSB)) != 0;
    u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
    set_ctrl((1 << CTRL_ENABLE_LSB) | extra_ctrl);
    repeat (8) @(posedge clk);
  endtask

  // Command with a done interrupt: clear its status bit, issue, poll for it
  task automatic command(int ctrl_lsb, int irq_lsb, string name, int limit);
    bit [31:0] value;
    u_lite.wr(REG_IRQ_STATUS, 1 << irq_lsb);
    note($sformatf("%s %0d", name, cycle));
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << ctrl_lsb));
    u_lite.poll(REG_IRQ_STATUS, 1 << irq_lsb, 1 << irq_lsb, limit, value);
    u_lite.wr(REG_IRQ_STATUS, 1 << irq_lsb);
    note($sformatf("%sDONE %0d", name, cycle));
  endtask

  task automatic flush_block(int limit = 200_000);
    command(CTRL_FLUSH_LSB, IRQ_STATUS_FLUSH_DONE_LSB, "FLUSH", limit);
  endtask

  task automatic dealloc_block(int unsigned first, int unsigned count, int limit = 200_000);
    u_lite.wr(REG_DEALLOC_FIRST, first);
    u_lite.wr(REG_DEALLOC_COUNT, count);
    note($sformatf("DEALLOCRANGE %0d %0d %0d", cycle, first, count));
    command(CTRL_DEALLOC_LSB, IRQ_STATUS_DEALLOC_DONE_LSB, "DEALLOC", limit);
  endtask

  task automatic read_reg(bit [11:0] addr, output bit [31:0] value);
    u_lite.rd(addr, value);
  endtask

  // Records popped by drain_error_log, for tests that look for one
  bit [31:0] log_kinds[$];
  bit [39:0] log_hosts[$];
  bit [36:0] log_drams[$];
  bit [15:0] log_syndromes[$];

  function automatic bit logged(int kind, int source, bit [39:0] host, bit [36:0] dram);
    foreach (log_kinds[i])
      if (log_kinds[i][3:0] == 4'(kind) && log_kinds[i][10:8] == 3'(source)
          && log_hosts[i] == host && log_drams[i] == dram)
        return 1'b1;
    return 1'b0;
  endfunction

  // Pop every error record; each goes to the log for the model
  task automatic drain_error_log(output int count);
    bit [31:0] status, kind, host_lo, host_hi, dram_lo, dram_hi, syndrome;
    count = 0;
    note($sformatf("LOGDRAIN %0d", cycle));
    forever begin
      u_lite.rd(REG_LOG_STATUS, status);
      if (status[4:0] == 0) break;
      u_lite.rd(REG_LOG_TYPE, kind);
      u_lite.rd(REG_LOG_HOST_LO, host_lo);
      u_lite.rd(REG_LOG_HOST_HI, host_hi);
      u_lite.rd(REG_LOG_DRAM_LO, dram_lo);
      u_lite.rd(REG_LOG_DRAM_HI, dram_hi);
      u_lite.rd(REG_LOG_SYNDROME, syndrome);
      note($sformatf("ELOG %0d %08x %02x%08x %02x%08x %08x %0d", cycle, kind, host_hi[7:0],
                     host_lo, dram_hi[4:0], dram_lo, syndrome, status[31]));
      log_kinds.push_back(kind);
      log_hosts.push_back({host_hi[7:0], host_lo});
      log_drams.push_back({dram_hi[4:0], dram_lo});
      log_syndromes.push_back(syndrome[15:0]);
      u_lite.wr(REG_LOG_POP, 0);
      count++;
      if (count > 64) begin
        fail("error log does not empty");
        break;
      end
    end
  endtask

  function automatic void figure(string name, real value, string unit, string limit, bit met);
    $display("FIGURE %s = %0.2f %s (target %s) %s", name, value, unit, limit,
             met ? "met" : "MISSED");
    note($sformatf("FIGURE %s %0.2f %s %s", name, value, limit, met ? "met" : "missed"));
    if (!met) fail($sformatf("target missed: %s = %0.2f %s, target %s", name, value, unit, limit));
  endfunction

  // ==========================================================================
  // Line data
  // ==========================================================================

  function automatic bit [63:0] rand64();
    /*verilator no_inline_task*/
    return {$urandom(), $urandom()};
  endfunction

  function automatic int signed rand_signed(int bits);
    /*verilator no_inline_task*/
    return int'($urandom_range((1 << bits) - 1)) - (1 << (bits - 1));
  endfunction

  // A random line whose smallest encoding is the given code
  function automatic bit [511:0] make_line(int code);
    /*verilator no_inline_task*/
    bit [511:0] line = '0;
    bit [63:0]  base = rand64();
    bit [31:0]  base4 = $urandom();
    int signed  delta;
    case (code)
      0: line = '0;
      1: begin
        while (base == 0) base = rand64();
        line = {8{base}};
      end
      2, 3, 4: begin
        for (int i = 0; i < 8; i++) begin
          delta = (i == 0) ? 0 : rand_signed(code == 2 ? 8 : code == 3 ? 16 : 31);
          line[64*i+:64] = base + 64'(signed'(delta));
        end
        // one delta just past the next smaller width
        delta = (code == 2) ? 1 : (code == 3) ? 200 : 40000;
        line[64*5+:64] = base + 64'(signed'(delta));
      end
      5, 6: begin
        for (int i = 0; i < 16; i++) begin
          delta = (i == 0) ? 0 : rand_signed(code == 5 ? 8 : 16);
          line[32*i+:32] = base4 + 32'(signed'(delta));
        end
        // words 1 and 3 differ, so no 8-byte base fits
        line[32*1+:32] = base4 + 32'(signed'(-3));
        line[32*3+:32] = base4 + 32'(signed'(5));
        if (code == 6) line[32*7+:32] = base4 + 32'(signed'(1000));
      end
      default: begin
        for (int i = 0; i < 16; i++) line[32*i+:32] = $urandom();
      end
    endcase
    return line;
  endfunction

  function automatic bit [511:0] random_line();
    /*verilator no_inline_task*/
    int pick = $urandom_range(15);
    return make_line(pick < 8 ? pick : (pick < 12 ? 7 : $urandom_range(6, 1)));
  endfunction

  // ==========================================================================
  // Host accesses
  // ==========================================================================

  function automatic mcc_axi_txn write_line(bit [7:0] id, bit [39:0] addr, bit [511:0] data,
                                            bit [63:0] strb = '1);
    bit [511:0] beats[$];
    bit [63:0]  strobes[$];
    beats.push_back(data);
    strobes.push_back(strb);
    return u_host.write(id, {addr[39:6], 6'd0}, 0, 3'd6, BURST_INCR, beats, strobes);
  endfunction

  function automatic mcc_axi_txn read_line(bit [7:0] id, bit [39:0] addr);
    return u_host.read(id, {addr[39:6], 6'd0}, 0, 3'd6, BURST_INCR);
  endfunction

  // Write lines of full beats over a burst of any type
  function automatic mcc_axi_txn write_burst(bit [7:0] id, bit [39:0] addr, bit [7:0] len,
                                             bit [2:0] size, bit [1:0] burst,
                                             bit strobe_random = 1'b0);
    bit [511:0] beats[$];
    bit [63:0]  strobes[$];
    bit [63:0]  lanes;
    for (int beat = 0; beat <= len; beat++) begin
      lanes = beat_lanes(addr, len, size, burst, beat);
      beats.push_back(random_line());
      strobes.push_back(strobe_random ? (lanes & rand64()) : lanes);
    end
    return u_host.write(id, addr, len, size, burst, beats, strobes);
  endfunction

  task automatic wait_all(int limit = 500_000);
    longint unsigned start = cycle;
    while (u_host.outstanding() != 0 || u_host.w_queue.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%0d host requests still open after %0d cycles", u_host.outstanding(),
                       limit));
        return;
      end
    end
  endtask

  task automatic write_wait(bit [39:0] addr, bit [511:0] data, bit [63:0] strb = '1,
                            output bit [1:0] resp);
    mcc_axi_txn txn = write_line(8'($urandom()), addr, data, strb);
    u_host.wait_txn(txn);
    resp = txn.resp[0];
  endtask

  task automatic read_wait(bit [39:0] addr, output bit [511:0] data, output bit [1:0] resp);
    mcc_axi_txn txn = read_line(8'($urandom()), addr);
    u_host.wait_txn(txn);
    data = txn.data[0];
    resp = txn.resp[0];
  endtask

  // ==========================================================================
  // Placement, read from the DRAM image after a flush
  // ==========================================================================

  function automatic mcc_pkg::desc_t image_desc(bit [28:0] segment);
    return mcc_pkg::desc_t'(u_dram.peek_data(DESC_BASE[36:6] + 31'(segment)));
  endfunction

  // Burst and first granule of a line, or 0 when it is a zero line
  function automatic bit [30:0] image_burst(bit [39:0] addr, output int gran, output int code);
    mcc_pkg::desc_t desc = image_desc(addr[39:11]);
    bit [7:0]       offset = desc.offset[addr[10:6]];
    code = desc.code[addr[10:6]];
    gran = offset[2:0];
    if (code == 0) return '0;
    return {desc.chunk[offset[7:6]], offset[5:3]};
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================

  task automatic end_test();
    bit [31:0] free;
    int        status;
    int        records;
    wait_all();
    if (block_ready && image_check) begin
      drain_error_log(records);
      flush_block();
      read_reg(REG_FREE_CHUNKS, free);
      note($sformatf("FREE %0d %0d", cycle, free));
      u_dram.dump({out_dir, "/dram.txt"});
    end
    note($sformatf("END %0d %0d", cycle, errors));
    $fclose(log_fd);
    log_fd = 0;
    $display("testbench: %0d errors, %0d host read beats, %0d write beats, %0d DRAM reads, %0d writes",
             errors, u_host.beats_r, u_host.beats_w, u_dram.reads, u_dram.writes);
    status = $system($sformatf("python3 dv/model/mcc_model.py %s", out_dir));
    if (status != 0) begin
      errors++;
      $display("reference model reports a mismatch (exit %0d)", status);
    end
    sample_model_cover({out_dir, "/cover.txt"});
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endtask
