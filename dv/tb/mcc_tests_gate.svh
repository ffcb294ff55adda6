// ============================================================================
// mcc_tests_gate.svh : every unit at work, seen at the ports
// ============================================================================

  // ==========================================================================
  // Every unit at work
  // ==========================================================================

  // A line written and read back, as in bringup_line, then demand reads of a stride of segments that
  // trains the prefetcher, then a scrub pass with the host idle. Prefetch
  // fills and scrub reads are counted at the DRAM port, because the
  // synthesized netlist, which this test also runs on, keeps no inner names.
  task automatic t_gate_units();
    localparam int        STREAM_FIRST = 100;
    localparam int        TRAIN        = 6;
    localparam int        AHEAD        = 4;
    localparam int        SEGMENTS     = 256;
    localparam int        SCRUB_DESC   = 16;
    localparam int        SCRUB_CYCLES = 4_000;
    localparam bit [39:0] LINE_ADDR    = 40'h0000_1040;
    bit [511:0]  data, line;
    bit [1:0]    resp;
    bit [30:0]   line_burst;
    int          gran, code;
    int unsigned fills, line_reads, reads_before, scrub_reads, desc_scrubbed;
    int unsigned desc_reads[SEGMENTS];

    init_block(256, 1024);
    write_wait(LINE_ADDR, make_line(7), '1, resp);
    read_wait(LINE_ADDR, data, resp);
    read_wait(LINE_ADDR + 40'h40, data, resp);
    read_wait(LINE_ADDR, data, resp);

    // demand reads, one segment apart, each missing the descriptor cache
    for (int step = 0; step < TRAIN; step++) begin
      read_wait({29'(STREAM_FIRST + step), 5'd0, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != '0)
        fail($sformatf("stream segment %0d reads %0d, %0s zero", STREAM_FIRST + step, resp,
                       data == '0 ? "" : "not"));
    end
    repeat (200) @(posedge clk);

    // descriptors past the last demand, which only a prefetch reads
    fills = 0;
    for (int ahead = 0; ahead < AHEAD; ahead++)
      if (u_dram.reads_of(DESC_BASE[36:6] + 31'(STREAM_FIRST + TRAIN + ahead)) != 0) fills++;
    $display("gate_units: %0d of the %0d descriptors ahead of the stream filled by prefetch",
             fills, AHEAD);
    if (fills == 0) fail("no prefetch fill at the DRAM port after a stream of demand reads");

    // scrub pass with the descriptors in the image
    read_wait(LINE_ADDR, line, resp);
    flush_block();
    line_burst = image_burst(LINE_ADDR, gran, code);
    if (code == 0) fail("the written line has no burst in the image");
    line_reads   = u_dram.reads_of(line_burst);
    foreach (desc_reads[segment])
      desc_reads[segment] = u_dram.reads_of(DESC_BASE[36:6] + 31'(segment));
    reads_before = u_dram.reads;
    u_lite.wr(REG_SCRUB_INTERVAL, 4);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    repeat (SCRUB_CYCLES) @(posedge clk);
    set_ctrl(1 << CTRL_ENABLE_LSB);
    repeat (200) @(posedge clk);

    // with the host idle, every read of the window is a scrub read
    scrub_reads   = u_dram.reads - reads_before;
    desc_scrubbed = 0;
    foreach (desc_reads[segment])
      if (u_dram.reads_of(DESC_BASE[36:6] + 31'(segment)) != desc_reads[segment]) desc_scrubbed++;
    $display("gate_units: %0d scrub reads in %0d cycles, %0d descriptors, line burst read %0d times",
             scrub_reads, SCRUB_CYCLES, desc_scrubbed, u_dram.reads_of(line_burst) - line_reads);
    if (desc_scrubbed < SCRUB_DESC)
      fail($sformatf("scrub read %0d descriptors, fewer than %0d", desc_scrubbed, SCRUB_DESC));
    if (u_dram.reads_of(line_burst) == line_reads)
      fail($sformatf("scrub never read the live burst %08x", line_burst));

    // the line survives the scrub
    read_wait(LINE_ADDR, data, resp);
    if (resp != RESP_OKAY || data != line)
      fail($sformatf("line after the scrub reads %0d, %0s its data", resp,
                     data == line ? "with" : "without"));
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_gate_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "gate_units": t_gate_units();
      default:      found = 1'b0;
    endcase
  endtask
