// ============================================================================
// mcc_tests_release2.svh : port check self-test and register meeting cases
// ============================================================================

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_release2_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "release2_port_check_fires": t_rel2_port_check_fires();
      "release2_irq_event_clear":  t_rel2_event_clear(1'b0);
      "release2_stat_clear_event": t_rel2_event_clear(1'b1);
      "release2_dev_corr_saturate": t_rel2_dev_corr_saturate();
      default:                     found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Port check self-test
  // ==========================================================================

  // The block cannot be made to break the port rules from the testbench, so
  // the faults are planted in the port check's own view, with the port idle
  // after real traffic. Eight planted faults must be reported and five legal
  // cases must stay quiet.
  task automatic t_rel2_port_check_fires();
    int found;
    init_block(64, 256);
    rel_fill_raw(0, 1);
    flush_block();
    wait_all();
    repeat (200) @(posedge clk);
    found = u_port_check.self_test();
    if (found != 8)
      fail($sformatf("port check self-test reported %0d of 8 planted faults (negative: a legal case fired)",
                     found));
  endtask

  // ==========================================================================
  // Event in the cycle of a clearing write
  // ==========================================================================

  // Port timestamps of one trial
  bit              rel2_watch;
  longint unsigned rel2_r_cycle;
  longint unsigned rel2_aw_cycle;
  longint unsigned rel2_w_cycle;
  int unsigned     rel2_irq_falls;
  int unsigned     rel2_irq_rises;
  longint unsigned rel2_fall_cycle;
  longint unsigned rel2_rise_cycle;
  bit              rel2_irq_last;

  always @(posedge clk) begin
    if (rel2_watch) begin
      if (mem_rvalid && mem_rready) rel2_r_cycle = cycle;
      if (lite_awvalid && lite_awready) rel2_aw_cycle = cycle;
      if (lite_wvalid && lite_wready) rel2_w_cycle = cycle;
      if (rel2_irq_last && !irq) begin
        rel2_irq_falls++;
        rel2_fall_cycle = cycle;
      end
      if (!rel2_irq_last && irq) begin
        rel2_irq_rises++;
        rel2_rise_cycle = cycle;
      end
    end
    rel2_irq_last = irq;
  end

  function automatic void rel2_start();
    rel2_r_cycle   = 0;
    rel2_aw_cycle  = 0;
    rel2_w_cycle   = 0;
    rel2_irq_falls = 0;
    rel2_irq_rises = 0;
    rel2_watch     = 1'b1;
  endfunction

  // A register write takes effect once both its AW and W are taken
  function automatic longint unsigned rel2_write_cycle();
    return rel2_aw_cycle > rel2_w_cycle ? rel2_aw_cycle : rel2_w_cycle;
  endfunction

  // One corrected read, with the clearing write started lead cycles after it
  task automatic rel2_trial(bit [39:0] addr, int lead, bit [11:0] reg_addr, bit [31:0] value);
    mcc_axi_txn txn;
    rel2_start();
    txn = read_line(8'h11, addr);
    repeat (lead) @(posedge clk);
    u_lite.wr(reg_addr, value);
    u_host.wait_txn(txn);
    if (txn.resp[0] != RESP_OKAY || txn.data[0] != rel_data[addr])
      fail($sformatf("corrected read of %010x answered %0d or with other data", addr,
                     txn.resp[0]));
    repeat (40) @(posedge clk);
    rel2_watch = 1'b0;
  endtask

  // Interface 5.1: an event that sets an IRQ_STATUS bit in the cycle of a
  // write that clears it leaves the bit set. Interface 5.6: an event in the
  // cycle of a STAT_CLEAR write is not counted. The events are CORRECTED
  // bursts from reads of a raw line with one failing device, and the cycles
  // are found from the ports. The event lands E cycles after the burst's R
  // beat, measured by o_irq rising with the bit clear, and a write acts C
  // cycles after it is taken, measured by o_irq falling on a clear with no
  // event near. Both are measured with o_irq one cycle late, which cancels.
  // The clearing write is then swept one cycle at a time across the read, so
  // that R - W takes every value around C - E, and each trial is checked
  // against the outcome for its distance. STAT_CORRECTIONS is taken to count
  // in the cycle that the IRQ_STATUS bit is set, and STAT_CLEAR to act in the
  // cycle that an IRQ_STATUS write acts, because the ports show neither.
  task automatic t_rel2_event_clear(bit stat);
    bit [39:0]       addr = {29'd0, 5'd3, 6'd0};
    bit [30:0]       burst;
    int              gran, code;
    int              lag_event, lag_clear, read_time, same, distance;
    int              reached_before, reached_same, reached_after;
    longint unsigned start;
    bit [31:0]       status, count;
    bit              want_set;
    init_block(64, 256);
    rel_fill_raw(0, 1);
    flush_block();
    if (!rel_map_bursts()) return;
    burst = image_burst(addr, gran, code);
    u_lite.wr(REG_CORR_LIMIT, 32'h0);
    u_lite.wr(REG_IRQ_ENABLE, 1 << IRQ_STATUS_CORRECTED_LSB);
    u_lite.wr(REG_IRQ_STATUS, 32'hffff_ffff);
    u_dram.add_burst_fault(burst, 6, u_dram.FAULT_DEVICE, '0, 1'b1, 0);
    repeat (20) @(posedge clk);

    // Event lag, and the read's time from its AR to its R beat
    rel2_start();
    start = cycle;
    rel_corrected_reads(addr, 1);
    repeat (20) @(posedge clk);
    rel2_watch = 1'b0;
    if (rel2_irq_rises != 1 || rel2_r_cycle == 0) begin
      fail($sformatf("calibration: %0d o_irq rises after a corrected read", rel2_irq_rises));
      return;
    end
    lag_event = int'(rel2_rise_cycle - rel2_r_cycle);
    read_time = int'(rel2_r_cycle - start);

    // Clear lag, with the bit set and no event near
    rel2_start();
    u_lite.wr(REG_IRQ_STATUS, 1 << IRQ_STATUS_CORRECTED_LSB);
    repeat (20) @(posedge clk);
    rel2_watch = 1'b0;
    if (rel2_irq_falls != 1) begin
      fail($sformatf("calibration: %0d o_irq falls after a clear", rel2_irq_falls));
      return;
    end
    lag_clear = int'(rel2_fall_cycle - rel2_write_cycle());
    same      = lag_clear - lag_event;
    $display("release2: event %0d and write %0d cycles after their handshakes, read %0d cycles",
             lag_event, lag_clear, read_time);
    note($sformatf("REL2LAGS %0d %0d %0d %0d", cycle, lag_event, lag_clear, read_time));

    for (int lead = read_time - same - 8; lead <= read_time - same + 8; lead++) begin
      if (lead < 0) continue;
      // The bit set before each trial, so a clear has something to clear
      read_reg(REG_IRQ_STATUS, status);
      if (!status[IRQ_STATUS_CORRECTED_LSB]) rel_corrected_reads(addr, 1);
      if (stat) begin
        u_lite.wr(REG_STAT_CLEAR, 0);
        rel2_trial(addr, lead, REG_STAT_CLEAR, 0);
      end else begin
        rel2_trial(addr, lead, REG_IRQ_STATUS, 1 << IRQ_STATUS_CORRECTED_LSB);
      end
      distance = int'(rel2_r_cycle) - int'(rel2_write_cycle());
      want_set = distance >= same + (stat ? 1 : 0);
      if (distance < same) reached_before++;
      else if (distance == same) reached_same++;
      else reached_after++;
      if (stat) begin
        read_reg(REG_STAT_CORRECTIONS, count);
        if (count != (want_set ? 1 : 0))
          fail($sformatf({"event %0d cycles after the STAT_CLEAR write (%0d is the same cycle):",
                          " STAT_CORRECTIONS reads %0d, expected %0d"}, distance, same, count,
                         want_set));
      end else begin
        read_reg(REG_IRQ_STATUS, status);
        if (status[IRQ_STATUS_CORRECTED_LSB] != want_set)
          fail($sformatf({"event %0d cycles after the IRQ_STATUS clear (%0d is the same cycle):",
                          " CORRECTED reads %0d, expected %0d"}, distance, same,
                         status[IRQ_STATUS_CORRECTED_LSB], want_set));
        // In the same cycle the bit never drops, so o_irq stays high
        if (distance == same && rel2_irq_falls != 0)
          fail($sformatf("event in the cycle of the clear: o_irq fell %0d times", rel2_irq_falls));
        if (distance > same && (rel2_irq_falls != 1 || rel2_irq_rises != 1))
          fail($sformatf("event %0d cycles after the clear: o_irq fell %0d and rose %0d times",
                         distance, rel2_irq_falls, rel2_irq_rises));
      end
      note($sformatf("REL2TRIAL %0d %0d %0d %0d %0d", cycle, lead, distance, rel2_irq_falls,
                     rel2_irq_rises));
    end
    $display("release2: %0d trials before, %0d in and %0d after the cycle of the write",
             reached_before, reached_same, reached_after);
    if (reached_same == 0 || reached_before == 0 || reached_after == 0)
      fail($sformatf("sweep missed a case: %0d before, %0d same, %0d after", reached_before,
                     reached_same, reached_after));
    u_dram.clear_faults();
    u_lite.wr(REG_IRQ_ENABLE, 32'hff);
  endtask

  // ==========================================================================
  // DEV_CORR saturation
  // ==========================================================================

  // Interface 5.6: DEV_CORR saturates at 65,535. Device 6 of subchannel 0,
  // rank 0 (global device 6) reads wrong on every burst, CORR_LIMIT 0 never
  // marks it, and reads of the raw lines on that subchannel and rank keep up
  // to 96 requests open until 65,600 corrected bursts have been read. The
  // count must read 65,535, STAT_CORRECTIONS must count every burst, and a
  // further 64 corrected bursts leave DEV_CORR at 65,535.
  localparam int REL2_DEVICE = 6;
  localparam int REL2_TARGET = 65_600;

  task automatic t_rel2_dev_corr_saturate();
    bit [39:0]  lines[$];
    bit [30:0]  burst;
    bit [31:0]  count, stat_count, failed_lo;
    int         issued;
    mcc_axi_txn txn;
    init_block(64, 256);
    rel_fill_raw(0, 8);
    flush_block();
    if (!rel_map_bursts()) return;
    foreach (rel_line_of[b]) begin
      burst = b;
      // Subchannel is address bit 6 and rank bit 19
      if (burst[0] == 1'b0 && burst[13] == 1'b0) lines.push_back(rel_line_of[b]);
    end
    if (lines.size() < 16) begin
      fail($sformatf("only %0d raw lines on subchannel 0, rank 0", lines.size()));
      return;
    end
    u_lite.wr(REG_CORR_LIMIT, 32'h0);
    u_lite.wr(REG_STAT_CLEAR, 0);
    u_dram.add_fault(1'b0, 1'b0, REL2_DEVICE, u_dram.FAULT_DEVICE, 1'b1, 0, 1'b1, '0);
    issued = 0;
    while (issued < REL2_TARGET) begin
      if (u_host.outstanding() < 96) begin
        txn = read_line(8'(issued), lines[issued % lines.size()]);
        issued++;
      end else begin
        @(posedge clk);
      end
    end
    wait_all(2_000_000);
    repeat (100) @(posedge clk);
    read_reg(12'(REG_DEV_CORR + 4 * REL2_DEVICE), count);
    read_reg(REG_STAT_CORRECTIONS, stat_count);
    read_reg(REG_FAILED_LO, failed_lo);
    $display("release2: %0d corrected reads, DEV_CORR[%0d] %0d, STAT_CORRECTIONS %0d", issued,
             REL2_DEVICE, count, stat_count);
    if (count != 65_535) fail($sformatf("DEV_CORR[%0d] reads %0d after %0d corrected bursts",
                                        REL2_DEVICE, count, issued));
    if (stat_count != issued) fail($sformatf("STAT_CORRECTIONS reads %0d after %0d corrected reads",
                                             stat_count, issued));
    if (failed_lo != 0) fail($sformatf("FAILED_LO %08x with CORR_LIMIT 0", failed_lo));
    for (int i = 0; i < 64; i++) txn = read_line(8'(i), lines[i % lines.size()]);
    wait_all();
    repeat (100) @(posedge clk);
    read_reg(12'(REG_DEV_CORR + 4 * REL2_DEVICE), count);
    if (count != 65_535) fail($sformatf("DEV_CORR[%0d] reads %0d after 64 more corrected bursts",
                                        REL2_DEVICE, count));
    u_dram.clear_faults();
  endtask
