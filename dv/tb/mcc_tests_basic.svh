// ============================================================================
// mcc_tests_basic.svh : bring-up, burst, ordering and command tests
// ============================================================================

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_test(string name);
    case (name)
      "bringup_init":       t_bringup_init();
      "bringup_line":       t_bringup_line();
      "bringup_encodings":  t_bringup_encodings();
      "bringup_partial":    t_bringup_partial();
      "bursts":             t_bursts();
      "many_ids":           t_many_ids();
      "ordering":           t_ordering();
      "backpressure":       t_backpressure();
      "random":             t_random();
      "reset_traffic":      t_reset_traffic();
      "cmd_flush":          t_cmd_flush();
      "cmd_init":           t_cmd_init();
      "cmd_dealloc":        t_cmd_dealloc();
      "err_decerr":         t_err_decerr();
      "err_before_init":    t_err_before_init();
      "err_downstream":     t_err_downstream();
      "err_uncorrectable":  t_err_uncorrectable();
      "err_poison_partial": t_err_poison_partial();
      "err_bad_desc":       t_err_bad_desc();
      "fault_single":       t_fault_single();
      "fault_two_device":   t_fault_two_device();
      "fault_dev_failed":   t_fault_dev_failed();
      "perf_latency":       t_perf_latency();
      "perf_throughput":    t_perf_throughput();
      "perf_worst_read":    t_perf_worst_read();
      "perf_streams":       t_perf_streams();
      "perf_write_streams": t_perf_write_streams();
      "perf_nonblocking":   t_perf_nonblocking();
      "perf_recomp_read":   t_perf_recomp_read();
      "review_grow":        t_review_grow();
      "review_stack_empty": t_review_stack_empty();
      "review_flush_parked": t_review_flush_parked();
      "review_flush_parked_line": t_review_flush_parked_line();
      "review_desc_scrub":  t_review_desc_scrub();
      "scrub_release_walk": t_scrub_release_walk();
      "review_second_pass": t_review_second_pass();
      "review_rmw_loop":    t_review_rmw_loop();
      "review_write_cap":   t_review_write_cap();
      "review_long_write":  t_review_long_write();
      "review_prefetch_promote": t_review_prefetch_promote();
      "corner_grow_recomp": t_corner_grow_recomp();
      "corner_rh_writeback": t_corner_rh_writeback();
      "corner_flush_traffic": t_corner_flush_traffic();
      "protocol_park_unpark_race":   t_protocol_park_unpark_race();
      "protocol_flush_recomp_lock":  t_protocol_flush_recomp_lock();
      "protocol_recomp_grant_order": t_protocol_recomp_grant_order();
      "protocol_desc_victim_update": t_protocol_desc_victim_update();
      "protocol_desc_stale_hit":     t_protocol_desc_stale_hit();
      default: begin
        bit found;
        run_added_test(name, found);
        if (!found) run_mark_test(name, found);
        if (!found) run_parked_test(name, found);
        if (!found) run_init_flight_test(name, found);
        if (!found) run_early_test(name, found);
`ifndef MCC_TB_CORE
        if (!found) run_live_test(name, found);
        if (!found) run_sm_test(name, found);
        if (!found) run_gaps_test(name, found);
        if (!found) run_queued_read_test(name, found);
        if (!found) run_candidate_test(name, found);
        if (!found) run_bgclass_test(name, found);
        if (!found) run_redesign_test(name, found);
        if (!found) run_gate_test(name, found);
        if (!found) run_forward_test(name, found);
        if (!found) run_release_test(name, found);
        if (!found) run_tp_test(name, found);
        if (!found) run_pf_test(name, found);
        if (!found) run_sm2_test(name, found);
        if (!found) run_release2_test(name, found);
        if (!found) run_meet_test(name, found);
        if (!found) run_grow_test(name, found);
        if (!found) run_dcport_test(name, found);
        if (!found) run_ifc_test(name, found);
        if (!found) run_race_test(name, found);
        if (!found) run_scrubrc_test(name, found);
        if (!found) run_soak_test(name, found);
        if (!found) run_lend_test(name, found);
        if (!found) run_hole_test(name, found);
        if (!found) run_perf_dirty_test(name, found);
        if (!found) run_hangs_test(name, found);
        if (!found) run_stale_test(name, found);
        if (!found) run_hole_rule_test(name, found);
`endif
        if (!found) fail($sformatf("no test named %s", name));
      end
    endcase
  endtask

  // ==========================================================================
  // Bring-up
  // ==========================================================================

  task automatic t_bringup_init();
    bit [31:0] value;
    read_reg(REG_ID, value);
    if (value != REG_ID_RESET) fail($sformatf("ID reads %08x", value));
    read_reg(REG_STATUS, value);
    if (value[STATUS_INIT_DONE_LSB]) fail("INIT_DONE set before init");
    configure(256, 1024);
    note($sformatf("INIT %0d", cycle));
    set_ctrl(1 << CTRL_INIT_LSB);
    read_reg(REG_CTRL, value);
    if (value[CTRL_INIT_LSB]) fail("CTRL.INIT does not read as zero");
    read_reg(REG_STATUS, value);
    if (!value[STATUS_INIT_BUSY_LSB] && !value[STATUS_INIT_DONE_LSB]) fail("init neither busy nor done");
    u_lite.poll(REG_STATUS, 1 << STATUS_INIT_DONE_LSB, 1 << STATUS_INIT_DONE_LSB, 50_000, value);
    note($sformatf("INITDONE %0d", cycle));
    block_ready = value[STATUS_INIT_DONE_LSB];
    if (value[STATUS_INIT_BUSY_LSB]) fail("INIT_BUSY still set with INIT_DONE");
    read_reg(REG_IRQ_STATUS, value);
    if (!value[IRQ_STATUS_INIT_DONE_LSB]) fail("no init-done interrupt status");
    if (irq !== 1'b1) fail("interrupt line low with an enabled source pending");
    u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_INIT_DONE_LSB);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("interrupt line stays high after the status is cleared");
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 1024) fail($sformatf("FREE_CHUNKS %0d after init of 1024", value));
    set_ctrl(1 << CTRL_ENABLE_LSB);
    for (int segment = 0; segment < 256; segment++)
      if (!u_dram.stored(DESC_BASE[36:6] + segment) || u_dram.peek_data(DESC_BASE[36:6] + segment) != '0
          || u_dram.peek_user(DESC_BASE[36:6] + segment) != '0)
        fail($sformatf("descriptor %0d not zeroed by init", segment));
  endtask

  task automatic t_bringup_line();
    bit [511:0] data, line;
    bit [1:0]   resp;
    init_block(256, 1024);
    line = make_line(7);
    write_wait(40'h0000_1040, line, '1, resp);
    read_wait(40'h0000_1040, data, resp);
    read_wait(40'h0000_1080, data, resp);
    read_wait(40'h0000_1040, data, resp);
  endtask

  task automatic t_bringup_encodings();
    bit [511:0] data;
    bit [1:0]   resp;
    init_block(256, 1024);
    for (int round = 0; round < 4; round++)
      for (int code = 0; code < 8; code++)
        write_wait({29'(round + 1), 5'(code), 6'd0}, make_line(code), '1, resp);
    for (int round = 0; round < 4; round++)
      for (int code = 0; code < 8; code++)
        read_wait({29'(round + 1), 5'(code), 6'd0}, data, resp);
    flush_block();
    for (int code = 0; code < 8; code++) read_wait({29'd1, 5'(code), 6'd0}, data, resp);
  endtask

  task automatic t_bringup_partial();
    bit [511:0] data;
    bit [1:0]   resp;
    init_block(256, 1024);
    write_wait(40'h2000, make_line(7), '1, resp);
    write_wait(40'h2000, make_line(7), 64'h0000_0000_ffff_0000, resp);
    read_wait(40'h2000, data, resp);
    write_wait(40'h2040, make_line(2), 64'h8000_0000_0000_0001, resp);
    read_wait(40'h2040, data, resp);
    write_wait(40'h2080, make_line(1), '1, resp);
    write_wait(40'h2080, make_line(7), 64'h0f0f_0f0f_0f0f_0f0f, resp);
    read_wait(40'h2080, data, resp);
    write_wait(40'h20c0, make_line(4), '1, resp);
    write_wait(40'h20c0, make_line(7), rand64(), resp);
    write_wait(40'h20c0, '0, rand64(), resp);
    read_wait(40'h20c0, data, resp);
    for (int i = 0; i < 32; i++) begin
      void'(write_line(8'(i), {29'd5, 5'(i), 6'd0}, random_line(), rand64()));
      void'(read_line(8'(i + 1), {29'd5, 5'(i), 6'd0}));
    end
    wait_all();
  endtask

  // ==========================================================================
  // Bursts and IDs
  // ==========================================================================

  task automatic t_bursts();
    bit [39:0]  addr;
    bit [7:0]   len;
    bit [7:0]   lens[$] = '{0, 1, 3, 7, 15};
    mcc_axi_txn txn;
    init_block(512, 2048);
    for (int burst = 0; burst < 3; burst++) begin
      for (int size = 0; size <= 6; size++) begin
        foreach (lens[i]) begin
          len  = lens[i];
          addr = {29'(16 + burst * 64 + size * 8 + i), 11'd0};
          if (burst == BURST_WRAP && len == 0) continue;
          // INCR may start unaligned; WRAP must be aligned to the size
          if (burst == BURST_INCR) addr += $urandom_range(63);
          else if (burst == BURST_WRAP) addr += ($urandom_range(63) >> size) << size;
          else addr += $urandom_range(63);
          txn = write_burst(8'(burst * 16 + size), addr, len, 3'(size), 2'(burst), i % 2);
          u_host.wait_txn(txn);
          txn = u_host.read(8'(burst * 16 + size), addr, len, 3'(size), 2'(burst));
          u_host.wait_txn(txn);
        end
      end
    end

    // long INCR bursts of full lines, up to 4 KiB
    for (int i = 0; i < 4; i++) begin
      addr = {29'(300 + 2 * i), 11'd0};
      len  = (i == 3) ? 63 : 8'($urandom_range(62, 16));
      txn  = write_burst(8'(i), addr, len, 3'd6, BURST_INCR);
      void'(u_host.read(8'(i + 4), addr, len, 3'd6, BURST_INCR));
      u_host.wait_txn(txn);
      void'(u_host.read(8'(i + 8), addr, len, 3'd6, BURST_INCR));
    end
    wait_all();
  endtask

  task automatic t_many_ids();
    bit [39:0] addr;
    init_block(512, 2048);
    u_host.r_stall_pct = 20;
    u_host.b_stall_pct = 20;
    for (int i = 0; i < 512; i++) begin
      addr = {29'($urandom_range(63)), 5'($urandom_range(31)), 6'd0};
      if ($urandom_range(1)) void'(write_line(8'($urandom()), addr, random_line()));
      else void'(u_host.read(8'($urandom()), addr, 8'($urandom_range(3)), 3'd6, BURST_INCR));
    end
    wait_all();
    for (int id = 0; id < 256; id++)
      void'(u_host.read(8'(id), {29'($urandom_range(63)), 11'd0}, 8'($urandom_range(7)), 3'd6,
                        BURST_INCR));
    wait_all();
  endtask

  // Same-line and same-burst requests, in flight together
  task automatic t_ordering();
    bit [39:0] addr;
    init_block(256, 1024);
    for (int round = 0; round < 64; round++) begin
      addr = {29'(8 + round % 4), 5'($urandom_range(7)), 6'd0};
      void'(write_line(8'd1, addr, random_line()));
      void'(read_line(8'd1, addr));
      void'(write_line(8'd2, addr, random_line(), rand64()));
      void'(read_line(8'd3, addr));
      void'(write_line(8'd1, addr, make_line(1)));
      void'(read_line(8'd1, addr));
      // neighbours packed into the same burst
      for (int line = 0; line < 8; line++)
        void'(write_line(8'(line), {addr[39:11], 5'(line), 6'd0}, make_line(1 + line % 2)));
      void'(u_host.read(8'd9, {addr[39:11], 11'd0}, 8'd7, 3'd6, BURST_INCR));
      if (round % 8 == 7) wait_all();
    end
    wait_all();
  endtask

  task automatic random_traffic(int count, int segments, int partial_pct, int read_pct);
    bit [39:0] addr;
    bit [7:0]  len;
    int        size;
    int        burst;
    for (int i = 0; i < count; i++) begin
      addr  = {29'($urandom_range(segments - 1)), 5'($urandom_range(31)), 6'($urandom_range(63))};
      burst = $urandom_range(9) < 7 ? BURST_INCR : ($urandom_range(1) ? BURST_WRAP : BURST_FIXED);
      size  = $urandom_range(9) < 6 ? 6 : $urandom_range(5);
      len   = $urandom_range(9) < 5 ? 0 : $urandom_range(7);
      if (burst == BURST_WRAP) begin
        len  = (len < 2) ? 1 : (len < 4) ? 3 : 7;
        addr = (addr >> size) << size;
      end
      if (burst == BURST_INCR && ((addr & 40'hfff) + (len + 1) * (1 << size)) > 40'h1000)
        addr = addr & ~40'hfff;
      if ($urandom_range(99) < read_pct)
        void'(u_host.read(8'($urandom()), addr, len, 3'(size), 2'(burst)));
      else if ($urandom_range(99) < partial_pct)
        void'(write_burst(8'($urandom()), addr, len, 3'(size), 2'(burst), 1'b1));
      else
        void'(write_burst(8'($urandom()), addr, len, 3'(size), 2'(burst)));
      while (u_host.outstanding() > 192) @(posedge clk);
    end
  endtask

  task automatic t_backpressure();
    init_block(512, 2048);
    u_host.aw_gap_pct  = 30;
    u_host.w_gap_pct   = 30;
    u_host.ar_gap_pct  = 30;
    u_host.r_stall_pct = 50;
    u_host.b_stall_pct = 50;
    u_dram.aw_stall_pct = 40;
    u_dram.w_stall_pct  = 40;
    u_dram.ar_stall_pct = 40;
    u_dram.r_gap_pct    = 40;
    u_dram.b_gap_pct    = 40;
    u_dram.nrr_stall_pct = 60;
    u_dram.rd_latency_min = 20;
    u_dram.rd_latency_max = 200;
    random_traffic(1500, 64, 20, 50);
    wait_all();
  endtask

  task automatic t_random();
    init_block(1024, 4096, (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    u_lite.wr(REG_SCRUB_INTERVAL, 64);
    u_dram.rd_latency_min = 30;
    u_dram.rd_latency_max = 120;
    for (int phase = 0; phase < 4; phase++) begin
      u_host.r_stall_pct  = $urandom_range(40);
      u_host.b_stall_pct  = $urandom_range(40);
      u_dram.ar_stall_pct = $urandom_range(30);
      u_dram.aw_stall_pct = $urandom_range(30);
      random_traffic(1500, 256, 25, 50);
    end
    wait_all();
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset in mid-traffic, then a request in the first cycle after reset ends
  task automatic t_reset_traffic();
    mcc_axi_txn first_read, first_write;
    init_block(256, 1024);
    u_dram.rd_latency_min = 20;
    u_dram.rd_latency_max = 90;
    fork
      random_traffic(600, 64, 20, 50);
    join_none
    repeat (1500) @(posedge clk);
    disable fork;
    reset_block(4);
    u_dram.rd_latency_min = 40;
    u_dram.rd_latency_max = 40;

    // request valid in the first cycle out of reset; the block is not initialised
    first_read  = read_line(8'h11, 40'h4000);
    first_write = write_line(8'h12, 40'h4040, make_line(7));
    u_host.wait_txn(first_read);
    u_host.wait_txn(first_write);
    if (first_read.resp[0] != RESP_SLVERR || first_write.resp[0] != RESP_SLVERR)
      fail("request in the first cycle after reset is not answered SLVERR before init");

    // the register port must also answer at once
    begin
      bit [31:0] value;
      read_reg(REG_ID, value);
      if (value != REG_ID_RESET) fail("ID register wrong right after reset");
    end

    init_block(256, 1024);
    random_traffic(600, 64, 20, 50);
    wait_all();

    // a second reset with the register port busy
    fork
      begin
        bit [31:0] value;
        read_reg(REG_STATUS, value);
      end
    join_none
    repeat (1) @(posedge clk);
    disable fork;
    reset_block(2);
    init_block(256, 1024);
    random_traffic(200, 64, 20, 50);
    wait_all();
  endtask

  // ==========================================================================
  // Commands
  // ==========================================================================

  task automatic t_cmd_flush();
    init_block(512, 2048);
    random_traffic(600, 128, 10, 30);
    wait_all();
    flush_block();
    random_traffic(300, 128, 10, 50);
    wait_all();
    flush_block();
    flush_block();
  endtask

  // A second init empties the whole space
  task automatic t_cmd_init();
    bit [31:0] value;
    init_block(256, 1024);
    random_traffic(400, 64, 10, 20);
    wait_all();
    init_block(256, 1024);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 1024) fail($sformatf("FREE_CHUNKS %0d after re-init", value));
    for (int segment = 0; segment < 64; segment++)
      void'(u_host.read(8'(segment), {29'(segment), 11'd0}, 8'd31, 3'd6, BURST_INCR));
    wait_all();
  endtask

  task automatic t_cmd_dealloc();
    bit [31:0] free_before, free_after;
    init_block(256, 1024);
    for (int segment = 0; segment < 32; segment++)
      for (int line = 0; line < 32; line++)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(7)));
    wait_all();
    read_reg(REG_FREE_CHUNKS, free_before);
    dealloc_block(8, 16);
    read_reg(REG_FREE_CHUNKS, free_after);
    if (free_after != free_before + 16 * 4)
      fail($sformatf("deallocating 16 full segments freed %0d chunks", free_after - free_before));
    for (int segment = 0; segment < 32; segment++)
      void'(u_host.read(8'(segment), {29'(segment), 11'd0}, 8'd31, 3'd6, BURST_INCR));
    wait_all();
    random_traffic(300, 32, 10, 30);
    wait_all();
  endtask
