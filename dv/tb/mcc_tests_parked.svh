// ============================================================================
// mcc_tests_parked.svh : reads of a line whose write is parked
// ============================================================================

  localparam int PR_READS     = 200;
  localparam int PR_LATE      = 40;
  localparam int PR_IDS       = 4;
  localparam int PR_OTHERS    = 8;
  localparam int PR_OPEN      = 64;
  localparam int PR_PARK_WAIT = 5_000;
  localparam int PR_READ_WAIT = 10_000;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_parked_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "review_parked_reads": t_review_parked_reads();
      default:               found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Reads beside a parked write
  // ==========================================================================

  // Parked writes on the stack, or -1 when none parked within the wait
  task automatic pr_wait_parked(output int parked);
    bit [31:0]       value;
    longint unsigned start = cycle;
    do begin
      read_reg(REG_OCCUPANCY, value);
      parked = value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W];
      if (parked == 0 && cycle - start > PR_PARK_WAIT) begin
        parked = -1;
        return;
      end
    end while (parked == 0);
  endtask

  // Every read returns its line's data with OKAY
  function automatic int pr_check(mcc_axi_txn reads[$], bit [511:0] expect_data[$], string what);
    int bad = 0;
    foreach (reads[i]) begin
      if (!reads[i].done) continue;
      if (reads[i].resp[0] != 2'b00 || reads[i].data[0] != expect_data[i]) begin
        if (bad < 4)
          fail($sformatf("%s read %0d of %010x returned resp %0d and not its line's data", what, i,
                         reads[i].addr, reads[i].resp[0]));
        bad++;
      end
    end
    return bad;
  endfunction

  // The stack is empty and a growing write to line P parks. Reads of P and
  // of other lines on the same IDs then run, and every one must complete
  // with P's parked data or its own line's data while the write stays parked.
  // A deallocate then completes the write, while more reads of P are open.
  task automatic t_review_parked_reads();
    bit [39:0]       line_p = {29'd32, 5'd4, 6'd0};
    bit [511:0]      data_p = make_line(7);
    bit [39:0]       other_addr[PR_OTHERS];
    bit [511:0]      other_data[PR_OTHERS];
    bit [511:0]      expect_data[$];
    bit [31:0]       value;
    bit [1:0]        resp;
    int              parked;
    int              done;
    int              bad;
    mcc_axi_txn      write_p;
    mcc_axi_txn      reads[$];
    mcc_axi_txn      late[$];
    bit [511:0]      late_expect[$];
    bit [511:0]      back;
    longint unsigned start;
    int              takes;
    int              drops;
    init_block(256, 64);
    exhaust_chunks(64);

    // reads taken from the parked line, and picks dropped by an unpark
    fork
      forever begin
        @(posedge clk);
        takes += int'(u_dut.u_tracker_pool.pr_take);
        drops += int'(u_dut.u_tracker_pool.u_park_read.src_drop);
      end
    join_none

    // other lines keep their raw size, so they need no chunk
    for (int i = 0; i < PR_OTHERS; i++) begin
      other_addr[i] = {29'(i), 5'(3 * i + 1), 6'd0};
      other_data[i] = make_line(7);
      write_wait(other_addr[i], other_data[i], '1, resp);
      if (resp != 2'b00) fail($sformatf("write of other line %0d returned resp %0d", i, resp));
    end

    // park the growing write to line P
    write_p = write_line(8'd7, line_p, data_p);
    pr_wait_parked(parked);
    if (parked < 0) fail("write to line P not parked on the empty stack");
    $display("parked writes before the reads: %0d", parked);

    // reads of P and of other lines on the same IDs, with the write parked
    start = cycle;
    for (int i = 0; i < PR_READS; i++) begin
      bit [7:0] id = 8'(8 + i % PR_IDS);
      if (i % 2 == 0) begin
        reads.push_back(read_line(id, line_p));
        expect_data.push_back(data_p);
      end else begin
        reads.push_back(read_line(id, other_addr[(i / 2) % PR_OTHERS]));
        expect_data.push_back(other_data[(i / 2) % PR_OTHERS]);
      end
      while (u_host.reads_out > PR_OPEN && cycle - start < PR_READ_WAIT) @(posedge clk);
    end
    do begin
      @(posedge clk);
      done = 0;
      foreach (reads[i]) done += int'(reads[i].done);
    end while (done < PR_READS && cycle - start < PR_READ_WAIT);
    $display("reads completed with the write parked: %0d of %0d in %0d cycles", done, PR_READS,
             cycle - start);
    if (done < PR_READS)
      fail($sformatf("%0d of %0d reads still open after %0d cycles beside a parked write",
                     PR_READS - done, PR_READS, PR_READ_WAIT));
    if (write_p.done) fail("write to line P completed with no free chunk");
    read_reg(REG_OCCUPANCY, value);
    if (value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W] == 0)
      fail("write to line P no longer parked after the reads");
    bad = pr_check(reads, expect_data, "parked-line");
    $display("reads with wrong data or response: %0d", bad);

    // more reads of P are open while a deallocate of segment 2 returns the
    // chunks that unpark the write
    for (int i = 0; i < PR_LATE; i++) begin
      late.push_back(read_line(8'(8 + i % PR_IDS), line_p));
      late_expect.push_back(data_p);
    end
    dealloc_block(2, 1);
    start = cycle;
    while (!write_p.done && cycle - start < PR_PARK_WAIT) @(posedge clk);
    if (!write_p.done) fail("parked write to line P not completed after the deallocate");
    else if (write_p.resp[0] != 2'b00) fail($sformatf("write to line P returned resp %0d",
                                                      write_p.resp[0]));
    wait_all();
    bad = pr_check(late, late_expect, "unpark-race");
    foreach (late[i]) if (!late[i].done) fail($sformatf("read %0d of P open after the write", i));
    $display("reads taken from the parked line: %0d, picks dropped at the unpark: %0d", takes, drops);

    // P reads back from DRAM with the written data
    read_wait(line_p, back, resp);
    if (resp != 2'b00 || back != data_p)
      fail($sformatf("line P read back with resp %0d and not the written data", resp));
  endtask
