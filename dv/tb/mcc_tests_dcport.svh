// ============================================================================
// mcc_tests_dcport.svh : descriptor commands against their own burst
// ============================================================================

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_dcport_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "dcport_mark_prefetch_order": t_dcport_mark_prefetch_order();
      default:                      found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Descriptor commands at the cache's request port
  // ==========================================================================

  // Each descriptor command of the watched burst, by tag, from its request
  // handshake to its response. The mark's own read carries the tag index
  // after the last list entry.
  typedef struct {
    bit              write;
    bit              pf;
    bit              own;
    longint unsigned issued;
    longint unsigned returned;
  } dcport_cmd_t;

  bit [30:0]   dcport_burst;
  bit          dcport_watch;
  dcport_cmd_t dcport_cmds[$];
  int          dcport_faults;

  // Started by the test itself, so that other tests keep their random
  // streams
  task automatic dcport_monitor();
    mcc_pkg::ds_req_t request;
    mcc_pkg::ds_rsp_t response;
    bit               kind_desc, kind_pf;
    forever begin
      @(posedge clk);
      if (!(rst_n && dcport_watch)) continue;
      response  = u_dut.u_desc_cache.i_rsp;
      kind_desc = (response.tag.kind == mcc_pkg::TAG_DESC);
      kind_pf   = (response.tag.kind == mcc_pkg::TAG_PF);
      if (u_dut.u_desc_cache.i_rsp_valid && (kind_desc || kind_pf)
          && response.burst == dcport_burst)
        foreach (dcport_cmds[index])
          if (dcport_cmds[index].returned == 0 && dcport_cmds[index].write == response.write
              && dcport_cmds[index].pf == kind_pf) begin
            dcport_cmds[index].returned = cycle;
            break;
          end
      request = u_dut.u_desc_cache.o_ds_req;
      if (u_dut.u_desc_cache.o_ds_valid && u_dut.u_desc_cache.i_ds_ready
          && request.burst == dcport_burst) begin
        // Interface 2.5: a write meets no other command, a read no write
        foreach (dcport_cmds[index])
          if (dcport_cmds[index].returned == 0 && (request.write || dcport_cmds[index].write)) begin
            dcport_faults++;
            fail($sformatf("descriptor %s of burst %08x issued while a %s issued at %0d is outstanding",
                           request.write ? "write" : "read", dcport_burst,
                           dcport_cmds[index].write ? "write" : "read", dcport_cmds[index].issued));
          end
        dcport_cmds.push_back('{write:    request.write,
                                pf:       request.tag.kind == mcc_pkg::TAG_PF,
                                own:      request.tag.kind == mcc_pkg::TAG_DESC && !request.write
                                          && int'(request.tag.index)
                                             == int'(u_dut.u_desc_cache.u_dsreq.MARK_ID),
                                issued:   cycle,
                                returned: 0});
      end
    end
  endtask

  // ==========================================================================
  // Mark over an outstanding prefetch fill of the descriptor
  // ==========================================================================

  // The set-up of the prefetch and bus-error mark race: burst 0 of segment A
  // holds M (code 3, granules 0 to 2), N (code 3, 3 to 5) and L (code 2, 6
  // and 7). A write of L forms a group whose slow read is answered SLVERR, so
  // M and N are marked. A leaves the cache meanwhile, and a stream on A - 3,
  // A - 2 and A - 1 makes the prefetcher probe A near the mark, at a swept
  // offset, with the first two reads of A slowed. The test watches the
  // descriptor commands of A by tag. Where a prefetch read of A is still out
  // when the mark's own read returns, the marked copy's write-back must wait
  // for it, and the dropped prefetch fill must not replace the marked copy:
  // M and N answer SLVERR without a DRAM read, before and after a refill.
  localparam int DCPORT_RUNS       = 8;
  localparam int DCPORT_FIRST      = -12;
  localparam int DCPORT_GROUP_READ = 1000;
  localparam int DCPORT_SLOW_FIRST = 200;
  localparam int DCPORT_SLOW_NEXT  = 120;

  task automatic t_dcport_mark_prefetch_order();
    bit [28:0]       segment;
    bit [30:0]       burst;
    bit [511:0]      data[];
    bit [511:0]      extra;
    bit [1:0]        resp;
    mcc_axi_txn      group, trigger;
    longint unsigned start, group_ar, own_r, pf_r, write_at;
    int              offset, races;
    string           what;
    init_block(SETS * 16, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.track_returns = 1'b1;
    races         = 0;
    dcport_faults = 0;
    fork
      dcport_monitor();
    join_none

    for (int run = 0; run < DCPORT_RUNS; run++) begin
      offset  = DCPORT_FIRST + run;
      what    = $sformatf("offset %0d", offset);
      segment = 29'(40 + 8 * run);
      place_lines(segment, 0, '{3, 3, 2}, data);
      flush_block();
      burst = placed(segment, 0, 3, 0, what);
      if (placed(segment, 1, 3, 3, what) != burst || placed(segment, 2, 2, 6, what) != burst)
        fail($sformatf("%s: lines 0 to 2 are not stored in one burst", what));

      u_dram.add_bus_error(burst, 1'b0, RESP_SLVERR, 1);
      u_dram.delay_read(burst, DCPORT_GROUP_READ);
      start   = cycle;
      data[2] = make_line(2);
      group   = write_line(8'd1, {segment, 5'd2, 6'd0}, data[2]);
      wait_read_issue(burst, start, what, group_ar);

      evict_descriptor(segment, what);
      for (int step = 3; step >= 2; step--) begin
        read_wait({segment - 29'(step), 5'd0, 6'd0}, extra, resp);
        if (resp != RESP_OKAY) fail($sformatf("%s: read of A - %0d answered %0d", what, step, resp));
      end
      if (cycle + 100 > group_ar + DCPORT_GROUP_READ)
        fail($sformatf("%s: set-up took until the group read was due", what));

      // watch A's descriptor commands from here
      dcport_burst = desc_burst(segment);
      dcport_cmds.delete();
      dcport_watch = 1'b1;
      u_dram.delay_read(dcport_burst, DCPORT_SLOW_FIRST);
      u_dram.delay_read(dcport_burst, DCPORT_SLOW_NEXT);
      while (longint'(cycle) < longint'(group_ar) + DCPORT_GROUP_READ + offset) @(posedge clk);
      trigger = read_line(8'd2, {segment - 29'd1, 5'd0, 6'd0});
      expect_okay(trigger, $sformatf("%s: read of A - 1", what));
      expect_okay(group, $sformatf("%s: write of L whose group read got a bus error", what));
      wait_all();
      repeat (DCPORT_SLOW_FIRST) @(posedge clk);
      flush_block();
      dcport_watch = 1'b0;

      // the mark's own read, a prefetch read still out when it returned, and
      // the first write-back after it
      own_r    = 0;
      pf_r     = 0;
      write_at = 0;
      foreach (dcport_cmds[index])
        if (dcport_cmds[index].own && own_r == 0) own_r = dcport_cmds[index].returned;
      foreach (dcport_cmds[index]) begin
        if (dcport_cmds[index].pf && own_r != 0 && dcport_cmds[index].issued < own_r
            && dcport_cmds[index].returned > own_r)
          pf_r = dcport_cmds[index].returned;
        if (dcport_cmds[index].write && own_r != 0 && dcport_cmds[index].issued > own_r
            && write_at == 0)
          write_at = dcport_cmds[index].issued;
      end
      $display("dcport_mark_prefetch_order: %s: mark's read back at %0d, prefetch read back at %0d, write-back at %0d, %0d commands",
               what, own_r, pf_r, write_at, dcport_cmds.size());
      if (own_r == 0) fail($sformatf("%s: the mark read no descriptor of A", what));
      if (write_at == 0) fail($sformatf("%s: no write-back of A after the mark's read", what));
      if (pf_r != 0) begin
        races++;
        if (write_at <= pf_r)
          fail($sformatf("%s: write-back of A at %0d before its prefetch read returned at %0d",
                         what, write_at, pf_r));
      end

      // M and N stay marked in the cache, and after a write-back and a refill
      expect_marked(segment, 0, burst, what);
      expect_marked(segment, 1, burst, what);
      expect_poison_mask(segment, 32'h3, $sformatf("%s, after the write-back", what));
      evict_descriptor(segment, $sformatf("%s, eviction", what));
      expect_marked(segment, 0, burst, $sformatf("%s, after a fill", what));
      expect_marked(segment, 1, burst, $sformatf("%s, after a fill", what));
      expect_line(segment, 2, data[2], $sformatf("%s, after a fill", what));
    end
    $display("dcport_mark_prefetch_order: prefetch read out past the mark's read in %0d of %0d runs, %0d order faults",
             races, DCPORT_RUNS, dcport_faults);
    if (races == 0)
      fail("race not reached: no prefetch read of A was out when the mark's own read returned");
  endtask
