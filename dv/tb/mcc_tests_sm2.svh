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
  // Selection
  // ==========================================================================

  task automatic run_sm2_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "sm2_write_lock_buffer": t_sm2_write_lock_buffer();
      default:                 found = 1'b0;
    endcase
  endtask
