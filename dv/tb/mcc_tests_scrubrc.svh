// ============================================================================
// mcc_tests_scrubrc.svh : scrub rewrites against recompactions
// ============================================================================

  localparam int SCRUBRC_SEGMENTS = 8;
  localparam int SCRUBRC_LINES    = 32;
  localparam int SCRUBRC_ROUNDS   = 12;
  localparam int SCRUBRC_WAIT     = 3_000;

  task automatic run_scrubrc_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "scrubrc_recomp": t_scrubrc_recomp();
      default:          found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Probe
  // ==========================================================================

  // The scrub entry's segment is taken from its bop. A lock is counted when
  // the recompaction takes it while the scrub entry holds a burst of its
  // segment, and a drain when its reads start in that state.
  bit          scrubrc_on;
  bit [28:0]   scrubrc_scrub_seg;
  int unsigned scrubrc_fixes;
  int unsigned scrubrc_repacks;
  int unsigned scrubrc_locks;
  int unsigned scrubrc_drains;

`ifndef MCC_NETLIST_TRACKERS
  always @(posedge clk) begin
    if (rst_n && scrubrc_on) begin
      if (u_dut.u_tracker_pool.i_bop_valid
          && u_dut.u_tracker_pool.i_bop.slot == mcc_pkg::SLOT_W'(TRACKERS + mcc_pkg::RSV_SCRUB)) begin
        scrubrc_scrub_seg = 29'(u_dut.u_tracker_pool.i_bop.seg);
        scrubrc_fixes++;
      end
      if (u_dut.u_space_mgr.u_recomp.rank_start) scrubrc_repacks++;
      if (u_dut.u_tracker_pool.bt_hold[TRACKERS+mcc_pkg::RSV_SCRUB]
          && u_dut.u_space_mgr.u_recomp.seg_r == mcc_pkg::SEG_W'(scrubrc_scrub_seg)) begin
        if (u_dut.u_space_mgr.u_recomp.lock_take) scrubrc_locks++;
        if (u_dut.u_space_mgr.u_recomp.rank_start) scrubrc_drains++;
      end
    end
  end
`endif

  // ==========================================================================
  // Test
  // ==========================================================================

  // Every DRAM read is corrected on one device, so every scrubbed burst is
  // rewritten, and scrub runs at an interval of 4. The host writes
  // incompressible lines into eight segments, then rewrites random lines
  // smaller, so threshold recompactions repack the segments that scrub walks,
  // and rewrites others incompressible again, so growing writes park and
  // start write recompactions. Scrub walks the descriptors stored by the
  // flush after each round. Read latencies vary from 20 to 300 cycles.
  // The reference model checks every read, also the final read of every line
  // after the faults are cleared, and the port check watches every burst.
  // The test fails when no recompaction locked a segment while a scrub
  // rewrite held one of its bursts, and when a recompaction started its reads
  // in that state.
  task automatic t_scrubrc_recomp();
    bit [39:0] addr;
    int        pick;
    init_block(SCRUBRC_SEGMENTS, 512);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.rd_latency_min = 20;
    u_dram.rd_latency_max = 300;
    for (int place = 0; place < 4; place++)
      u_dram.add_fault(1'(place / 2), 1'(place % 2), 3, u_dram.FAULT_DEVICE, 1'b1, 0, 1'b1, '0);

    for (int segment = 0; segment < SCRUBRC_SEGMENTS; segment++)
      for (int line = 0; line < SCRUBRC_LINES; line++)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(7)));
    wait_all();
    flush_block();

    scrubrc_on = 1'b1;
    u_lite.wr(REG_SCRUB_INTERVAL, 4);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));

    for (int round = 0; round < SCRUBRC_ROUNDS; round++) begin
      for (int segment = 0; segment < SCRUBRC_SEGMENTS; segment++) begin
        for (int n = 0; n < 12; n++) begin
          addr = {29'(segment), 5'($urandom_range(SCRUBRC_LINES - 1)), 6'd0};
          pick = $urandom_range(9);
          if (pick < 5) void'(write_line(8'(n), addr, make_line($urandom_range(3))));
          else if (pick < 7) void'(write_line(8'(n), addr, make_line(7)));
          else void'(read_line(8'(n), addr));
        end
      end
      repeat (SCRUBRC_WAIT) @(posedge clk);
      wait_all();
      flush_block();
    end

    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    repeat (2_000) @(posedge clk);
    wait_all();
    u_dram.clear_faults();
    for (int segment = 0; segment < SCRUBRC_SEGMENTS; segment++)
      for (int line = 0; line < SCRUBRC_LINES; line++)
        void'(read_line(8'(line), {29'(segment), 5'(line), 6'd0}));
    wait_all();
    scrubrc_on = 1'b0;

    $display("scrubrc_recomp: %0d scrub rewrites, %0d repacks, %0d locks and %0d drains with a scrub rewrite of the segment held",
             scrubrc_fixes, scrubrc_repacks, scrubrc_locks, scrubrc_drains);
    note($sformatf("SCRUBRC %0d %0d %0d %0d %0d", cycle, scrubrc_fixes, scrubrc_repacks,
                   scrubrc_locks, scrubrc_drains));
    if (scrubrc_locks == 0)
      fail("no recompaction locked a segment while a scrub rewrite held one of its bursts");
    if (scrubrc_drains != 0)
      fail($sformatf("%0d recompactions read their segment while a scrub rewrite held one of its bursts",
                     scrubrc_drains));
  endtask
