// ============================================================================
// mcc_tests_pf.svh : descriptor prefetch at the table's bounds
// ============================================================================

  localparam int PF_CAPACITY = 300;
  localparam int PF_LINES    = 8;
  localparam int PF_STEPS    = 40;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_pf_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "pf_table_bounds": t_pf_table_bounds();
      default:           found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Downstream reads of the descriptor area
  // ==========================================================================

  // The area from DESC_BASE to STACK_BASE holds the descriptor table of the
  // largest CAPACITY. Every read in it must name a segment below CAPACITY.
  bit pf_watch = 1'b0;
  int pf_desc_reads;
  int pf_outside_reads;

  always @(posedge clk) begin
    if (pf_watch && mem_arvalid && mem_arready && mem_araddr >= DESC_BASE
        && mem_araddr < STACK_BASE) begin
      if (((mem_araddr - DESC_BASE) >> 6) >= 37'(capacity_segments)) begin
        if (pf_outside_reads < 8)
          fail($sformatf("downstream read of %010x, descriptor of segment %0d, outside a table of %0d",
                         mem_araddr, (mem_araddr - DESC_BASE) >> 6, capacity_segments));
        pf_outside_reads++;
      end else begin
        pf_desc_reads++;
      end
    end
  end

  // ==========================================================================
  // Streams to segment 0 and to CAPACITY-1
  // ==========================================================================

  // Segments of the four streams in the order they are visited: stride -1
  // from 40 down to 0, stride -3 down to 1, stride +1 up to CAPACITY-1 and
  // stride +5 up to CAPACITY-2, one segment of each in turn
  function automatic void pf_stream_segments(ref int segments[$]);
    segments.delete();
    for (int k = PF_STEPS; k >= 0; k--) begin
      segments.push_back(k);
      segments.push_back(1 + 3 * k);
      segments.push_back(PF_CAPACITY - 1 - k);
      segments.push_back(PF_CAPACITY - 2 - 5 * k);
    end
  endfunction

  // Writes then reads the lines of descending streams that end at segment 0
  // and of ascending ones that end at the top of a small CAPACITY. No
  // downstream read may leave the descriptor table, no error record may be
  // logged and every read must return the data last written.
  task automatic t_pf_table_bounds();
    bit [511:0] expected[bit [39:0]];
    bit [511:0] data;
    bit [39:0]  addr;
    bit [31:0]  issued, status, irq;
    int         segments[$];
    int         wrong = 0;
    int         records;
    mcc_axi_txn reads[$];
    mcc_axi_txn txn;

    init_block(PF_CAPACITY, 1024);
    pf_desc_reads    = 0;
    pf_outside_reads = 0;
    pf_watch         = 1'b1;
    u_lite.wr(REG_STAT_CLEAR, 1);
    note($sformatf("STATCLEAR %0d", cycle));
    pf_stream_segments(segments);

    // write streams, cold descriptors
    foreach (segments[i])
      for (int line = 0; line < PF_LINES; line++) begin
        addr = {29'(segments[i]), 5'(line), 6'd0};
        data = random_line();
        expected[addr] = data;
        void'(write_line(8'(line), addr, data));
        while (u_host.outstanding() > 32) @(posedge clk);
      end
    wait_all();

    // read streams over the same segments
    foreach (segments[i])
      for (int line = 0; line < PF_LINES; line++) begin
        reads.push_back(read_line(8'(line), {29'(segments[i]), 5'(line), 6'd0}));
        while (u_host.outstanding() > 32) @(posedge clk);
      end
    wait_all();
    repeat (500) @(posedge clk);
    pf_watch = 1'b0;

    foreach (reads[i]) begin
      txn = reads[i];
      if (txn.resp[0] != 2'b00 || txn.data[0] != expected[txn.addr]) begin
        if (wrong < 8)
          fail($sformatf("read of %010x returned resp %0d and %s data", txn.addr, txn.resp[0],
                         txn.data[0] == expected[txn.addr] ? "right" : "wrong"));
        wrong++;
      end
    end

    read_reg(REG_STAT_PF_ISSUED, issued);
    u_lite.rd(REG_LOG_STATUS, status);
    u_lite.rd(REG_IRQ_STATUS, irq);
    $display("pf_table_bounds: %0d prefetch fills, %0d descriptor reads in the table, %0d outside, LOG_STATUS %08x, %0d wrong reads",
             issued, pf_desc_reads, pf_outside_reads, status, wrong);
    if (issued == 0) fail("no prefetch fill was issued, so the bounds were never met");
    if (status[4:0] != 0 || status[31] || irq[IRQ_STATUS_UNCORR_LSB]) begin
      fail($sformatf("error records logged: LOG_STATUS %08x, IRQ_STATUS %08x", status, irq));
      drain_error_log(records);
    end
    if (pf_outside_reads != 0)
      fail($sformatf("%0d downstream reads outside the descriptor table", pf_outside_reads));
  endtask
