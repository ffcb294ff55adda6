// ============================================================================
// mcc_tests_bgclass.svh : reads waiting on another segment's recompaction
// ============================================================================

  // ==========================================================================
  // Read behind a write whose recompaction waits for the buffer
  // ==========================================================================

  // Segment S1 is recompacted for its holes. As it starts reading, a growing
  // write of segment S2 finds no room in S2's four chunks and parks, and its
  // recompaction waits for the buffer that S1 holds. A read of the same line
  // of S2 then waits behind the parked write, so it waits on S1's
  // recompaction, S2's recompaction and the write.
  //
  // S2 holds lines 0 and 1 at one granule each in burst 0, so line 0 cannot
  // grow in place, and raw lines 2 to 31. Line 2 is zeroed and written again,
  // so it leaves a hole of one burst and the tail reaches the end of the
  // fourth chunk.
  task automatic t_perf_recomp_read_buffer();
    localparam int BACKGROUND = 256;
    localparam int HELD       = 1024;
    localparam int WAITING    = 1100;
    localparam int TRIALS     = 6;
    localparam int LIMIT      = 20_000;
    mcc_pkg::desc_t  desc;
    bit [511:0]      stored[32];
    bit [511:0]      waiting_stored[32];
    bit [511:0]      grown;
    int unsigned     reads_seen[32];
    bit [30:0]       bursts[32];
    bit [30:0]       waiting_bursts[32];
    mcc_axi_txn      txn;
    mcc_axi_txn      grow;
    longint unsigned start, latency, worst = 0;
    int              held_moved, waiting_moved, met = 0;
    bit              seen;
    init_block(2048, 8192);
    u_lite.wr(REG_RECOMP_THRESHOLD, 64);
    u_lite.wr(REG_SCRUB_INTERVAL, 16);

    // background lines, and raw segments of four full chunks
    for (int segment = 0; segment < BACKGROUND; segment++)
      for (int line = 0; line < 4; line++)
        void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, make_line(4)));
    for (int trial = 0; trial < TRIALS; trial++) begin
      for (int line = 0; line < 32; line++)
        void'(write_line(8'(line), {29'(HELD + trial), 5'(line), 6'd0}, make_line(7)));
      for (int line = 0; line < 2; line++)
        void'(write_line(8'(32 + line), {29'(WAITING + trial), 5'(line), 6'd0}, make_line(1)));
    end
    wait_all();
    for (int trial = 0; trial < TRIALS; trial++)
      for (int line = 2; line < 32; line++)
        void'(write_line(8'(32 + line), {29'(WAITING + trial), 5'(line), 6'd0}, make_line(7)));
    wait_all();
    for (int trial = 0; trial < TRIALS; trial++)
      void'(write_line(8'(64), {29'(WAITING + trial), 5'd2, 6'd0}, make_line(0)));
    wait_all();
    for (int trial = 0; trial < TRIALS; trial++)
      void'(write_line(8'(64), {29'(WAITING + trial), 5'd2, 6'd0}, make_line(7)));
    wait_all();
    flush_block();
    for (int trial = 0; trial < TRIALS; trial++) begin
      desc = image_desc(29'(WAITING + trial));
      if (desc.tail != 9'd256 || desc.offset[0] != 8'd0 || desc.offset[1] != 8'd1)
        fail($sformatf("segment %0d laid out with tail %0d and lines 0 and 1 at %0d and %0d",
                       WAITING + trial, desc.tail, desc.offset[0], desc.offset[1]));
    end

    u_dram.rd_latency_min = 80;
    u_dram.rd_latency_max = 80;
    u_dram.wr_latency_min = 80;
    u_dram.wr_latency_max = 80;
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    background_on = 1'b1;
    fork
      background_reads(BACKGROUND);
    join_none

    for (int trial = 0; trial < TRIALS; trial++) begin
      desc = image_desc(29'(HELD + trial));
      for (int line = 0; line < 32; line++)
        bursts[line] = {desc.chunk[desc.offset[line][7:6]], desc.offset[line][5:3]};
      desc = image_desc(29'(WAITING + trial));
      for (int line = 0; line < 32; line++)
        waiting_bursts[line] = {desc.chunk[desc.offset[line][7:6]], desc.offset[line][5:3]};

      // ten lines of S1 shrink from 8 granules to 1, 70 holes against 64
      for (int line = 0; line < 10; line++) begin
        txn = write_line(8'(200 + line), {29'(HELD + trial), 5'(line), 6'd0}, make_line(1));
        u_host.wait_txn(txn);
      end
      foreach (bursts[line]) reads_seen[line] = u_dram.reads_of(bursts[line]);

      start = cycle;
      seen  = 1'b0;
      while (!seen && cycle - start < LIMIT) begin
        @(posedge clk);
        foreach (bursts[line])
          if (u_dram.reads_of(bursts[line]) != reads_seen[line]) seen = 1'b1;
      end
      if (!seen) begin
        fail($sformatf("no recompaction of segment %0d within %0d cycles", HELD + trial, LIMIT));
        continue;
      end

      // S1 holds the buffer: line 0 of S2 grows past S2's last chunk and parks
      foreach (bursts[line]) stored[line] = u_dram.peek_data(bursts[line]);
      foreach (waiting_bursts[line]) waiting_stored[line] = u_dram.peek_data(waiting_bursts[line]);
      grown = make_line(7);
      grow  = write_line(8'(220), {29'(WAITING + trial), 5'd0, 6'd0}, grown);
      // the read enters after the write and its data, so it is ordered behind it
      while (grow.t_addr == 0) @(posedge clk);
      repeat (16) @(posedge clk);
      txn   = read_line(8'(250), {29'(WAITING + trial), 5'd0, 6'd0});
      u_host.wait_txn(txn);
      u_host.wait_txn(grow);
      latency = txn.t_done - txn.t_addr;
      if (latency > worst) worst = latency;
      if (txn.data.size() != 1 || txn.data[0] != grown)
        fail($sformatf("line 0 of segment %0d does not read back the grown line", WAITING + trial));

      // both recompactions rewrote bursts after the read arrived
      held_moved    = 0;
      waiting_moved = 0;
      foreach (bursts[line])
        if (u_dram.peek_data(bursts[line]) != stored[line]) held_moved++;
      foreach (waiting_bursts[line])
        if (u_dram.peek_data(waiting_bursts[line]) != waiting_stored[line]) waiting_moved++;
      // S2's repack moves lines 3 to 31 down by a burst
      if (held_moved != 0 && waiting_moved >= 16) met++;
      $display("segment %0d held the buffer: read of segment %0d took %0d cycles, %0d and %0d bursts rewritten meanwhile",
               HELD + trial, WAITING + trial, latency, held_moved, waiting_moved);
    end
    background_on = 1'b0;
    wait_all();

    if (met == 0) fail("no read waited on a recompaction holding the buffer for another segment");
    figure("read waiting on a recompaction holding the buffer", real'(worst), "cycles", "<= 400",
           worst <= 400);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_bgclass_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_recomp_read_buffer": t_perf_recomp_read_buffer();
      default:                   found = 1'b0;
    endcase
  endtask
