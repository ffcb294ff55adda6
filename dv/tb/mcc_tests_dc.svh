// ============================================================================
// mcc_tests_dc.svh : descriptor list tests
// ============================================================================

  // ==========================================================================
  // Deallocate beside full lists
  // ==========================================================================

  // Every host slot holds a read or write of its own fresh segment, which
  // misses, and a deallocate of uncached segments starts while they wait for
  // their fills. The steps between the host segments grow by one, so the
  // prefetcher never sees two equal strides and fills none of them early.
  task automatic t_dc_dealloc_lists();
    localparam int        RANGE       = 16;
    localparam int        LATENCY     = 300;
    localparam int        LIST_COUNT  = TRACKERS + mcc_pkg::RESERVED_SLOTS + 2;
    localparam bit [28:0] HOST_FIRST  = 29'(9 * SETS);
    bit [31:0]       free_before, free_after;
    bit [28:0]       segment;
    bit [28:0]       host_segments[TRACKERS];
    bit [511:0]      lines[TRACKERS];
    mcc_axi_txn      host[TRACKERS];
    bit [511:0]      data;
    bit [1:0]        resp;
    int unsigned     used;
    int unsigned     fills_before;
    int              peak;
    bit              watching;
    init_block(HOST_FIRST + TRACKERS * (TRACKERS + 1) / 2 + 1, 1024);

    // two chunks in each segment of the range, then set-mates push them out
    for (int index = 0; index < RANGE; index++)
      void'(u_host.write(8'(index), {29'(index), 11'd0}, 8'd8, 3'd6, BURST_INCR, raw_beats(9),
                         full_strobes(9)));
    wait_all();
    flush_block();
    for (int mate = 1; mate <= 8; mate++)
      for (int index = 0; index < RANGE; index++)
        void'(read_line(8'(index), {29'(index + SETS * mate), 5'd3, 6'd0}));
    wait_all();
    audit_chunks("before the deallocate", used);
    read_reg(REG_FREE_CHUNKS, free_before);
    fills_before = range_fills(RANGE);

    // every slot misses on a segment of its own
    u_dram.rd_latency_min = LATENCY;
    u_dram.rd_latency_max = LATENCY;
    segment = HOST_FIRST;
    for (int slot = 0; slot < TRACKERS; slot++) begin
      segment = segment + 29'(slot + 1);
      host_segments[slot] = segment;
      lines[slot] = make_line(slot % 8);
      if (slot % 2 == 0) host[slot] = read_line(8'(slot), {segment, 5'd2, 6'd0});
      else host[slot] = write_line(8'(slot), {segment, 5'd2, 6'd0}, lines[slot]);
    end
    foreach (host[slot]) while (!host[slot].addr_done) @(posedge clk);

    // list occupancy while the deallocate runs
    peak     = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        @(posedge clk);
        if (u_dut.dealloc_busy
            && LIST_COUNT - int'(u_dut.u_desc_cache.mshr_free_count) > peak)
          peak = LIST_COUNT - int'(u_dut.u_desc_cache.mshr_free_count);
      end
    join_none
    dealloc_block(0, RANGE, 20_000);
    watching = 1'b0;
    wait_all();
    read_reg(REG_FREE_CHUNKS, free_after);
    u_dram.rd_latency_min = 40;
    u_dram.rd_latency_max = 40;

    $display("dc_dealloc_lists: %0d of %0d list entries held during the deallocate, %0d fills",
             peak, LIST_COUNT, range_fills(RANGE) - fills_before);
    if (peak <= TRACKERS)
      fail($sformatf("the lists held %0d entries at most during the deallocate, so no deallocate operation waited beside %0d host slots",
                     peak, TRACKERS));
    if (range_fills(RANGE) - fills_before < RANGE / 2)
      fail($sformatf("%0d of %0d descriptors filled for the deallocate, so most hit",
                     range_fills(RANGE) - fills_before, RANGE));
    if (free_after != free_before + 2 * RANGE - TRACKERS / 2)
      fail($sformatf("deallocate of %0d two-chunk segments and %0d one-chunk writes: FREE_CHUNKS %0d, then %0d",
                     RANGE, TRACKERS / 2, free_before, free_after));
    foreach (host[slot])
      expect_okay(host[slot], $sformatf("slot %0d beside the deallocate", slot));

    // host data after the deallocate
    for (int slot = 0; slot < TRACKERS; slot++) begin
      read_wait({host_segments[slot], 5'd2, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != (slot % 2 == 0 ? '0 : lines[slot]))
        fail($sformatf("slot %0d: line answered %0d, %0s its data", slot, resp,
                       data == (slot % 2 == 0 ? '0 : lines[slot]) ? "with" : "without"));
    end
    for (int index = 0; index < RANGE; index++) begin
      read_wait({29'(index), 5'd3, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != '0)
        fail($sformatf("deallocated segment %0d reads %0d, %0s zero", index, resp,
                       data == '0 ? "" : "not"));
    end
    flush_block();
    audit_chunks("after the deallocate", used);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_dc_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "dc_dealloc_lists": t_dc_dealloc_lists();
      default:            found = 1'b0;
    endcase
  endtask
