// ============================================================================
// mcc_tests_sm2.svh : recompaction lock order and bounded threshold wait
// ============================================================================

  // ==========================================================================
  // Shared set-up
  // ==========================================================================

  // Segment WAITING is laid out with tail 256 in its four chunks: lines 0 and
  // 1 at one granule in burst 0, burst 1 a hole, and lines 2 to 31 raw. A
  // growing line 0 then needs a fifth chunk, so it parks and starts a write
  // recompaction, which places it last.
  task automatic sm2_full_segment(int unsigned segment, ref bit [511:0] lines[32]);
    mcc_axi_txn txn;
    for (int line = 0; line < 2; line++) begin
      lines[line] = make_line(1);
      void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, lines[line]));
    end
    wait_all();
    for (int line = 2; line < 32; line++) begin
      lines[line] = make_line(7);
      void'(write_line(8'(line), {29'(segment), 5'(line), 6'd0}, lines[line]));
    end
    wait_all();
    txn = write_line(8'd2, {29'(segment), 5'd2, 6'd0}, '0);
    u_host.wait_txn(txn);
    lines[2] = make_line(7);
    txn = write_line(8'd2, {29'(segment), 5'd2, 6'd0}, lines[2]);
    u_host.wait_txn(txn);
  endtask

  function automatic void sm2_bursts(int unsigned segment, ref bit [30:0] bursts[32]);
    mcc_pkg::desc_t desc = image_desc(29'(segment));
    for (int line = 0; line < 32; line++)
      bursts[line] = {desc.chunk[desc.offset[line][7:6]], desc.offset[line][5:3]};
  endfunction

  // ==========================================================================
  // Write recompaction behind the buffer
  // ==========================================================================

  // A threshold recompaction of segment HELD holds the buffer. A growing
  // write to line 0 of segment WAITING parks and queues its write
  // recompaction behind it. Reads of WAITING's other lines, on two IDs, must
  // return their data in request order on each ID, and the parked write must
  // complete once WAITING has been repacked with its line last.
  task automatic t_sm2_write_lock_buffer();
    localparam int HELD    = 8;
    localparam int WAITING = 16;
    localparam int LIMIT   = 20_000;
    bit [511:0]      held_lines[32];
    bit [511:0]      lines[32];
    bit [30:0]       held_bursts[32];
    bit [30:0]       bursts[32];
    int unsigned     held_reads[32];
    int unsigned     writes_seen[32];
    mcc_axi_txn      reads[$];
    mcc_axi_txn      grow;
    mcc_axi_txn      txn;
    mcc_pkg::desc_t  desc;
    bit [511:0]      data;
    bit [1:0]        resp;
    bit              seen;
    bit              queued_behind;
    longint unsigned start;
    longint unsigned last_done[2];
    int              before_repack;
    int              moved;

    init_block(64, 1024);
    u_lite.wr(REG_RECOMP_THRESHOLD, 64);
    for (int line = 0; line < 32; line++) begin
      held_lines[line] = make_line(7);
      void'(write_line(8'(line), {29'(HELD), 5'(line), 6'd0}, held_lines[line]));
    end
    wait_all();
    sm2_full_segment(WAITING, lines);
    flush_block();
    sm2_bursts(HELD, held_bursts);
    sm2_bursts(WAITING, bursts);
    desc = image_desc(29'(WAITING));
    if (desc.tail != 9'd256 || desc.offset[0] != 8'd0 || desc.offset[1] != 8'd1)
      fail($sformatf("segment %0d laid out with tail %0d", WAITING, desc.tail));

    u_dram.rd_latency_min = 80;
    u_dram.rd_latency_max = 80;
    u_dram.wr_latency_min = 80;
    u_dram.wr_latency_max = 80;
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));

    // Ten lines of HELD shrink to one granule: 70 holes against 64
    foreach (held_reads[line]) held_reads[line] = u_dram.reads_of(held_bursts[line]);
    for (int line = 0; line < 10; line++) begin
      held_lines[line] = make_line(1);
      txn = write_line(8'(100 + line), {29'(HELD), 5'(line), 6'd0}, held_lines[line]);
      u_host.wait_txn(txn);
    end
    start = cycle;
    seen  = 1'b0;
    while (!seen && cycle - start < LIMIT) begin
      @(posedge clk);
      foreach (held_bursts[line])
        if (u_dram.reads_of(held_bursts[line]) != held_reads[line]) seen = 1'b1;
    end
    if (!seen) begin
      fail($sformatf("no recompaction of segment %0d within %0d cycles", HELD, LIMIT));
      return;
    end

    // HELD holds the buffer: line 0 of WAITING grows past its last chunk
    foreach (writes_seen[line]) writes_seen[line] = u_dram.writes_of(bursts[line]);
    lines[0] = make_line(7);
    grow = write_line(8'd120, {29'(WAITING), 5'd0, 6'd0}, lines[0]);
    queued_behind = 1'b0;
    start = cycle;
    while (!queued_behind && cycle - start < 2_000) begin
      @(posedge clk);
      if (u_dut.u_space_mgr.u_cand.wq_valid_r[0]
          && u_dut.u_space_mgr.u_cand.wq_seg_r[0] == mcc_pkg::SEG_W'(WAITING)
          && u_dut.u_space_mgr.o_recomp_busy
          && u_dut.u_space_mgr.o_seg_query == mcc_pkg::SEG_W'(HELD))
        queued_behind = 1'b1;
    end
    if (!queued_behind)
      fail($sformatf("write recompaction of segment %0d never waited behind segment %0d",
                     WAITING, HELD));

    // Other lines of WAITING on two IDs
    for (int line = 1; line < 32; line++) begin
      reads.push_back(read_line(8'(130 + (line % 2)), {29'(WAITING), 5'(line), 6'd0}));
    end
    foreach (reads[index]) u_host.wait_txn(reads[index]);

    before_repack = 0;
    last_done     = '{0, 0};
    foreach (reads[index]) begin
      int line = index + 1;
      int lane = reads[index].id - 130;
      if (reads[index].resp[0] != RESP_OKAY || reads[index].data[0] != lines[line])
        fail($sformatf("line %0d of segment %0d does not read back", line, WAITING));
      if (reads[index].t_done < last_done[lane])
        fail($sformatf("read of line %0d on ID %0d left before an earlier read of its ID", line,
                       reads[index].id));
      last_done[lane] = reads[index].t_done;
    end
    moved = 0;
    foreach (bursts[line])
      if (u_dram.writes_of(bursts[line]) != writes_seen[line]) moved++;
    before_repack = (moved == 0) ? reads.size() : 0;

    // The parked write completes after WAITING's repack
    expect_okay(grow, "growing write");
    moved = 0;
    foreach (bursts[line])
      if (u_dram.writes_of(bursts[line]) != writes_seen[line]) moved++;
    if (moved < 16)
      fail($sformatf("segment %0d rewrote %0d bursts, expected its repack", WAITING, moved));
    foreach (lines[line]) begin
      read_wait({29'(WAITING), 5'(line), 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != lines[line])
        fail($sformatf("line %0d of segment %0d does not read back after the repack", line,
                       WAITING));
    end
    foreach (held_lines[line]) begin
      read_wait({29'(HELD), 5'(line), 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != held_lines[line])
        fail($sformatf("line %0d of segment %0d does not read back", line, HELD));
    end
    $display("segment %0d queued behind segment %0d: %0d of %0d reads of its other lines done before its repack",
             WAITING, HELD, before_repack, reads.size());
  endtask

  // ==========================================================================
  // Threshold recompaction under read demand
  // ==========================================================================

  // Segment HOT holds 32 raw lines and ten of them shrink to one granule
  // while RECOMP_EN is clear, so its threshold candidate waits in the set.
  // Reads of every line of HOT then flow on eight IDs with 32 in flight, so
  // the segment is never quiet. Once RECOMP_EN is set, the candidate must be
  // handed back after each of its first TRIES whole queries and lock at its
  // next take, within the bound that the Microarchitecture document states
  // (Space Manager, Recompaction). Every read must return its line.
  task automatic t_sm2_threshold_read_demand();
    localparam int HOT      = 5;
    localparam int TRIES    = 2;
    localparam int BOUND    = 1_034;  // TRIES x 515 + 4 cycles from the take
    localparam int IN_FLIGHT = 32;
    localparam int LIMIT    = 20_000;
    bit [511:0]      lines[32];
    bit [30:0]       bursts[32];
    int unsigned     writes_seen[32];
    mcc_axi_txn      open_reads[$];
    mcc_axi_txn      txn;
    mcc_pkg::desc_t  desc;
    longint unsigned enabled;
    longint unsigned taken;
    longint unsigned lock_at;
    longint unsigned repacked;
    longint unsigned worst;
    int              handbacks;
    int              reads_done;
    int              moved;
    int              line;
    bit              stop;

    init_block(64, 1024);
    u_lite.wr(REG_RECOMP_THRESHOLD, 64);
    for (int index = 0; index < 32; index++) begin
      lines[index] = make_line(7);
      void'(write_line(8'(index), {29'(HOT), 5'(index), 6'd0}, lines[index]));
    end
    wait_all();
    flush_block();
    sm2_bursts(HOT, bursts);
    for (int index = 0; index < 10; index++) begin
      lines[index] = make_line(1);
      txn = write_line(8'(40 + index), {29'(HOT), 5'(index), 6'd0}, lines[index]);
      u_host.wait_txn(txn);
    end
    u_dram.rd_latency_min = 80;
    u_dram.rd_latency_max = 80;
    u_dram.wr_latency_min = 80;
    u_dram.wr_latency_max = 80;
    foreach (writes_seen[index]) writes_seen[index] = u_dram.writes_of(bursts[index]);

    // Reads keep HOT busy before RECOMP_EN is set, and from then on
    handbacks  = 0;
    reads_done = 0;
    worst      = 0;
    taken      = 0;
    lock_at    = 0;
    repacked   = 0;
    stop       = 1'b0;
    enabled    = 0;
    line       = 0;
    fork
      begin
        repeat (400) @(posedge clk);
        set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
        enabled = cycle;
      end
      begin
        while (!stop) begin
          @(posedge clk);
          if (enabled != 0 && taken == 0 && u_dut.u_space_mgr.o_recomp_busy
              && u_dut.u_space_mgr.o_seg_query == mcc_pkg::SEG_W'(HOT))
            taken = cycle - 1;
          if (u_dut.u_space_mgr.rc_retry && u_dut.u_space_mgr.rc_seg == mcc_pkg::SEG_W'(HOT))
            handbacks++;
          if (lock_at == 0 && u_dut.u_space_mgr.u_recomp.o_bg_valid
              && !u_dut.u_space_mgr.u_recomp.o_bg_done
              && u_dut.u_space_mgr.o_seg_query == mcc_pkg::SEG_W'(HOT))
            lock_at = cycle;
          if (repacked == 0)
            foreach (bursts[index])
              if (u_dram.writes_of(bursts[index]) != writes_seen[index]) repacked = cycle;
          if (repacked != 0 && cycle > repacked + 2_000) stop = 1'b1;
          if (enabled != 0 && cycle > enabled + LIMIT) stop = 1'b1;
        end
      end
      begin
        while (!stop) begin
          while (open_reads.size() != 0 && open_reads[0].done) begin
            txn = open_reads.pop_front();
            reads_done++;
            if (txn.t_done - txn.t_addr > worst) worst = txn.t_done - txn.t_addr;
            if (txn.resp[0] != RESP_OKAY || txn.data[0] != lines[txn.addr[10:6]])
              fail($sformatf("read of line %0d of segment %0d at cycle %0d returned wrong data",
                             txn.addr[10:6], HOT, txn.t_done));
          end
          if (open_reads.size() < IN_FLIGHT) begin
            open_reads.push_back(read_line(8'(60 + line % 8), {29'(HOT), 5'(line), 6'd0}));
            line = (line + 1) % 32;
          end else begin
            @(posedge clk);
          end
        end
      end
    join
    foreach (open_reads[index]) begin
      u_host.wait_txn(open_reads[index]);
      reads_done++;
      if (open_reads[index].resp[0] != RESP_OKAY
          || open_reads[index].data[0] != lines[open_reads[index].addr[10:6]])
        fail($sformatf("read of line %0d of segment %0d returned wrong data",
                       open_reads[index].addr[10:6], HOT));
    end

    if (taken == 0 || lock_at == 0 || repacked == 0) begin
      fail($sformatf("segment %0d taken at %0d, locked at %0d, repacked at %0d after RECOMP_EN at %0d",
                     HOT, taken, lock_at, repacked, enabled));
      return;
    end
    // The demand must have kept the segment busy through every whole query
    if (handbacks != TRIES)
      fail($sformatf("candidate handed back %0d times under read demand, expected %0d", handbacks,
                     TRIES));
    moved = 0;
    foreach (bursts[index])
      if (u_dram.writes_of(bursts[index]) != writes_seen[index]) moved++;
    flush_block();
    desc = image_desc(29'(HOT));
    if (desc.tail >= 9'd256)
      fail($sformatf("segment %0d keeps tail %0d after its recompaction", HOT, desc.tail));
    $display("segment %0d: taken %0d cycles after RECOMP_EN, %0d handbacks, lock requested %0d cycles after the first take, bursts rewritten %0d, tail %0d, %0d reads, worst %0d cycles",
             HOT, taken - enabled, handbacks, lock_at - taken, moved, desc.tail, reads_done, worst);
    figure("threshold recompaction under read demand, first take to lock request", real'(lock_at - taken),
           "cycles", $sformatf("<= %0d", BOUND), lock_at - taken <= BOUND);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_sm2_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "sm2_write_lock_buffer": t_sm2_write_lock_buffer();
      "sm2_threshold_read_demand": t_sm2_threshold_read_demand();
      default:                 found = 1'b0;
    endcase
  endtask
