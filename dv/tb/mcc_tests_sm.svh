// ============================================================================
// mcc_tests_sm.svh : parked writes on full segments and busy candidate sets
// ============================================================================

  // ==========================================================================
  // Parked write on a segment without holes
  // ==========================================================================

  // Segment 0 holds raw lines 0 to 15 in the range's only two chunks, so it
  // has no holes and the stack is empty. RECOMP_EN stays clear. Line 16 at
  // five granules needs a third chunk and parks, and its recompaction finds
  // no holes. A zero write of line 0 then frees burst 0, and the repack that
  // follows moves lines 1 to 15 down one burst, which leaves room for line 16.
  task automatic t_sm_full_free();
    bit [511:0]     lines[16];
    bit [511:0]     data;
    bit [511:0]     line;
    bit [1:0]       resp;
    bit [31:0]      value;
    int unsigned    used;
    mcc_axi_txn     grow;
    mcc_pkg::desc_t desc;
    init_block(16, 2);
    foreach (lines[index]) begin
      lines[index] = make_line(7);
      write_wait({29'd0, 5'(index), 6'd0}, lines[index], '1, resp);
    end
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("set-up leaves %0d free chunks, expected none", value));

    data = make_line(4);
    grow = write_line(8'd3, {29'd0, 5'd16, 6'd0}, data);
    repeat (2_000) @(posedge clk);
    read_reg(REG_OCCUPANCY, value);
    if (grow.done || value[7:0] != 1)
      fail($sformatf("growing write done %0d with PARKED %0d, expected parked", grow.done,
                     value[7:0]));

    write_wait({29'd0, 5'd0, 6'd0}, '0, '1, resp);
    if (resp != RESP_OKAY) fail($sformatf("zero write of line 0 answered %0d", resp));
    for (int waited = 0; waited < 5_000 && !grow.done; waited++) @(posedge clk);
    if (!grow.done) begin
      fail("parked write not retried after a zero write freed granules of its segment");

      // Emptying the segment returns its chunks, so the test can end
      for (int index = 1; index < 16; index++) begin
        write_wait({29'd0, 5'(index), 6'd0}, '0, '1, resp);
        lines[index] = '0;
      end
    end
    expect_okay(grow, "growing write");
    lines[0] = '0;

    read_wait({29'd0, 5'd16, 6'd0}, line, resp);
    if (resp != RESP_OKAY || line != data) fail("line 16 does not read back");
    foreach (lines[index]) begin
      read_wait({29'd0, 5'(index), 6'd0}, line, resp);
      if (resp != RESP_OKAY || line != lines[index])
        fail($sformatf("line %0d does not read back", index));
    end
    read_reg(REG_OCCUPANCY, value);
    if (value[7:0] != 0) fail($sformatf("%0d writes still parked", value[7:0]));
    flush_block();
    desc = image_desc(29'd0);
    if (grow.done && (desc.offset[16] != 120 || desc.tail != 125))
      fail($sformatf("line 16 at granule %0d with tail %0d, expected 120 and 125", desc.offset[16],
                     desc.tail));
    audit_chunks("after the retried write", used);
  endtask

  // ==========================================================================
  // Candidate set held by busy segments
  // ==========================================================================

  int unsigned sm_readers;
  bit          sm_readers_stop;

  // Reads of lines 0 and 2 on four IDs, one every 60 cycles, so with a read
  // latency of 400 several are always in flight on the segment
  task automatic sm_reader(bit [28:0] segment);
    mcc_axi_txn reads[$];
    for (int count = 0; !sm_readers_stop; count++) begin
      reads.push_back(read_line(8'(4 * segment + count % 4), {segment, 5'(2 * (count % 2)), 6'd0}));
      if (reads.size() == 8) u_host.wait_txn(reads.pop_front());
      repeat (60) @(posedge clk);
    end
    while (reads.size() != 0) u_host.wait_txn(reads.pop_front());
    sm_readers--;
  endtask

  // Segments 1 to 16 reach the threshold while RECOMP_EN is clear and fill
  // the candidate set, and segment 17 then finds it full. The 16 segments are
  // kept busy by slow reads before RECOMP_EN is set, so each entry is handed
  // back at its turn. Segment 17 must still be recompacted through the sweep
  // while the reads go on.
  task automatic t_sm_sweep_busy_set();
    bit [1:0] resp;
    init_block(64, 256);
    u_lite.wr(REG_RECOMP_THRESHOLD, CANDIDATE_THRESHOLD);
    for (int segment = 1; segment <= 17; segment++) layout_candidate(29'(segment));
    for (int segment = 1; segment <= 17; segment++) begin
      write_wait({29'(segment), 5'd1, 6'd0}, '0, '1, resp);
      if (resp != RESP_OKAY) fail($sformatf("zero write of segment %0d answered %0d", segment, resp));
    end

    u_dram.rd_latency_min = 400;
    u_dram.rd_latency_max = 400;
    sm_readers_stop = 1'b0;
    sm_readers      = 16;
    for (int segment = 1; segment <= 16; segment++) begin
      automatic bit [28:0] reader_segment = 29'(segment);
      fork
        sm_reader(reader_segment);
      join_none
    end
    repeat (1_000) @(posedge clk);

    set_ctrl(ctrl_with_recomp());
    repeat (30_000) @(posedge clk);
    flush_block();
    if (!repacked(29'd17))
      fail($sformatf("segment 17 not recompacted behind a set of busy segments (tail %0d)",
                     image_desc(29'd17).tail));

    // A repack of a busy segment would mean that the reads left it idle
    for (int segment = 1; segment <= 16; segment++)
      if (repacked(29'(segment))) fail($sformatf("busy segment %0d was recompacted", segment));

    sm_readers_stop = 1'b1;
    wait (sm_readers == 0);
    u_dram.rd_latency_min = 40;
    u_dram.rd_latency_max = 40;
    wait_all();
  endtask

  // ==========================================================================
  // Parked writes beyond the candidate queues
  // ==========================================================================

  // Segments 1 to 20 each hold raw lines 0 to 7 in one chunk of a range of
  // 20, so the stack is empty. Segment 10 then loses line 0, so its repack
  // makes room for one raw line. Growing writes of line 8 of segments 1 to 10
  // are issued back to back with RECOMP_EN clear. Segments 1 to 9 have no
  // holes, and their write candidates fill the space manager's queue and the
  // descriptor cache's candidate queue ahead of segment 10's. Segment 10 must
  // still be recompacted, and its write must complete.
  task automatic t_sm_dropped_candidate();
    bit [511:0]  data;
    bit [511:0]  line;
    bit [1:0]    resp;
    bit [31:0]   value;
    mcc_axi_txn  grows[10];
    init_block(32, 20);
    for (int segment = 1; segment <= 20; segment++)
      write_codes(29'(segment), '{7, 7, 7, 7, 7, 7, 7, 7});
    write_wait({29'd10, 5'd0, 6'd0}, '0, '1, resp);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("set-up leaves %0d free chunks, expected none", value));

    data = make_line(7);
    for (int segment = 1; segment <= 10; segment++)
      grows[segment - 1] = write_line(8'(segment), {29'(segment), 5'd8, 6'd0},
                                      (segment == 10) ? data : make_line(7));
    for (int waited = 0; waited < 5_000 && !grows[9].done; waited++) @(posedge clk);
    if (!grows[9].done)
      fail("write of segment 10 still parked 5,000 cycles after the growing writes");
    read_reg(REG_OCCUPANCY, value);
    note($sformatf("SMDROP %0d parked %0d", cycle, value[7:0]));

    // A deallocate of segments 11 to 20 frees a chunk for every write
    dealloc_block(11, 10);
    foreach (grows[index]) expect_okay(grows[index], $sformatf("growing write of segment %0d", index + 1));
    read_wait({29'd10, 5'd8, 6'd0}, line, resp);
    if (resp != RESP_OKAY || line != data) fail("line 8 of segment 10 does not read back");
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_sm_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "sm_full_free":       t_sm_full_free();
      "sm_sweep_busy_set":  t_sm_sweep_busy_set();
      "sm_dropped_candidate": t_sm_dropped_candidate();
      default:              found = 1'b0;
    endcase
  endtask
