// ============================================================================
// mcc_tests_log.svh : error log record tests
// ============================================================================

  localparam int SRC_CODEC   = 0;
  localparam int SRC_TRACKER = 1;
  localparam int SRC_DESC    = 2;
  localparam int SRC_SPACE   = 3;
  localparam int SRC_SCRUB   = 4;

  localparam int KIND_CORRECTED   = 1;
  localparam int KIND_UNCORR      = 2;
  localparam int KIND_POISON_READ = 3;
  localparam int KIND_BAD_DESC    = 4;
  localparam int KIND_DS_RESP     = 5;
  localparam int KIND_DECODE      = 6;
  localparam int KIND_NOT_INIT    = 7;
  localparam int KIND_STACK_EMPTY = 8;
  localparam int KIND_DEV_FAILED  = 9;
  localparam int KIND_SCRUB       = 10;

  // Index of the first record of the current case
  int log_mark;

  task automatic drain_case();
    int records;
    drain_error_log(records);
  endtask

  // A record of the current case with every field as given; DEVICE and
  // SYNDROME are compared only when the kind fills them.
  function automatic bit find_record(int kind, int source, bit [39:0] host, bit [36:0] dram,
                                     int device, bit [15:0] syndrome);
    for (int i = log_mark; i < log_kinds.size(); i++)
      if (log_kinds[i][3:0] == 4'(kind) && log_kinds[i][10:8] == 3'(source)
          && log_kinds[i][21:16] == 6'(device) && log_hosts[i] == host && log_drams[i] == dram
          && log_syndromes[i] == syndrome)
        return 1'b1;
    return 1'b0;
  endfunction

  task automatic expect_record(string what, int kind, int source, bit [39:0] host,
                               bit [36:0] dram, int device = 0, bit [15:0] syndrome = '0);
    if (!find_record(kind, source, host, dram, device, syndrome)) begin
      fail($sformatf("%s: no record kind %0d source %0d host %010x DRAM %010x device %0d syndrome %04x",
                     what, kind, source, host, dram, device, syndrome));
      for (int i = log_mark; i < log_kinds.size(); i++)
        $display("  seen: kind %0d source %0d device %0d host %010x DRAM %010x syndrome %04x",
                 log_kinds[i][3:0], log_kinds[i][10:8], log_kinds[i][21:16], log_hosts[i],
                 log_drams[i], log_syndromes[i]);
    end
  endtask

  function automatic int records_of(int source);
    int count = 0;
    for (int i = log_mark; i < log_kinds.size(); i++) if (log_kinds[i][10:8] == 3'(source)) count++;
    return count;
  endfunction

  function automatic void next_case();
    log_mark = log_kinds.size();
  endfunction

  // {S0, S1} of a single symbol error on one device
  function automatic bit [15:0] single_syndrome(int device, bit [7:0] error);
    return {error, gf_mul(error, locator(device))};
  endfunction

  // ==========================================================================
  // Back-to-back records
  // ==========================================================================

  // Uncorrectable reads whose R beats are held in the DDR5 model and then let
  // go together with the erroneous B of a raw write, so source 0 reports in
  // consecutive cycles and once in the same cycle as the B. Every line of
  // segment 4 is raw and alone in its burst.
  task automatic error_burst(int reads, int first_line, output int held);
    bit [30:0]  burst;
    bit [30:0]  write_burst;
    int         gran, code;
    mcc_axi_txn txns[$];
    mcc_axi_txn write;
    int         offered, taken;
    for (int i = 0; i < reads; i++) begin
      burst = image_burst({29'd4, 5'(first_line + i), 6'd0}, gran, code);
      fault_granule_zero(burst);
    end
    write_burst = image_burst({29'd5, 5'(first_line), 6'd0}, gran, code);
    u_dram.add_bus_error(write_burst, 1'b1, RESP_SLVERR, 1);

    u_dram.hold_r = 1'b1;
    u_dram.hold_b = 1'b1;
    for (int i = 0; i < reads; i++) txns.push_back(read_line(8'(i), {29'd4, 5'(first_line + i), 6'd0}));
    write = write_line(8'd40, {29'd5, 5'(first_line), 6'd0}, make_line(7));
    foreach (txns[i]) while (!txns[i].addr_done) @(posedge clk);
    // every held response is due before they are let go
    while (u_dram.rd_pending.size() < reads || u_dram.wr_pending.size() < 1) @(posedge clk);
    repeat (u_dram.rd_latency_max + u_dram.wr_latency_max + 10) @(posedge clk);
    held = u_dram.rd_pending.size();
    u_dram.hold_r = 1'b0;
    u_dram.hold_b = 1'b0;
    // Sampled mid-cycle, where the flopped handshake signals are settled. The
    // model offers R and B together; the block may take them in either order.
    offered = 0;
    taken = 0;
    repeat (8) begin
      @(negedge clk);
      if (mem_rvalid && mem_bvalid) offered++;
      if (mem_rvalid && mem_rready && mem_bvalid && mem_bready) taken++;
    end
    if (offered == 0) fail("the DDR5 model did not offer the held R and B in one cycle");
    $display("log_burst: R and B offered together in %0d cycles, taken together in %0d",
             offered, taken);
    wait_all();
    u_dram.clear_faults();
    foreach (txns[i])
      if (txns[i].resp[0] != RESP_SLVERR)
        fail($sformatf("uncorrectable read %0d answered %0d", i, txns[i].resp[0]));
    if (write.resp[0] != RESP_SLVERR)
      fail($sformatf("write with an erroneous B answered %0d", write.resp[0]));
  endtask

  task automatic t_err_log_burst();
    bit [31:0] status;
    bit [30:0] burst;
    int        gran, code, held;
    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    fill_segments(4, 2, 1'b1);
    next_case();

    // four reads and a write: ten records fit the log
    error_burst(4, 0, held);
    u_lite.rd(REG_LOG_STATUS, status);
    if (status[31]) fail("log overflow with ten records");
    drain_case();
    if (log_kinds.size() - log_mark != 10)
      fail($sformatf("%0d records for four uncorrectable reads and one write error, expected 10",
                     log_kinds.size() - log_mark));
    for (int i = 0; i < 4; i++) begin
      burst = image_burst({29'd4, 5'(i), 6'd0}, gran, code);
      expect_record($sformatf("held read %0d", i), KIND_UNCORR, SRC_CODEC, '0, {burst, 6'd0}, 0,
                    {8'h00, 8'h3F});
      expect_record($sformatf("held read %0d", i), KIND_UNCORR, SRC_TRACKER,
                    {29'd4, 5'(i), 6'd0}, {burst, 6'd0});
    end
    burst = image_burst({29'd5, 5'd0, 6'd0}, gran, code);
    expect_record("write B error", KIND_DS_RESP, SRC_CODEC, '0, {burst, 6'd0});
    expect_record("write B error", KIND_DS_RESP, SRC_TRACKER, {29'd5, 5'd0, 6'd0}, {burst, 6'd0});
    $display("log_burst: %0d reads held and let go together", held);

    // twelve reads and a write: 26 records, so the log must overflow
    next_case();
    error_burst(12, 8, held);
    u_lite.rd(REG_LOG_STATUS, status);
    if (!status[31]) fail($sformatf("no overflow with 26 records, LOG_STATUS %08x", status));
    if (status[4:0] != 16) fail($sformatf("log holds %0d records after 26 were reported", status[4:0]));
    u_lite.rd(REG_IRQ_STATUS, status);
    if (!status[IRQ_STATUS_LOG_OVERFLOW_LSB]) fail("no LOG_OVERFLOW interrupt");
    drain_case();
    u_lite.rd(REG_LOG_STATUS, status);
    if (status[31]) fail("LOG_STATUS.OVERFLOW still set after the log was popped");
  endtask

  // ==========================================================================
  // Record fields
  // ==========================================================================

  // One case per record kind, each drained on its own and checked field by
  // field; the model checks every record again from the log.
  task automatic t_err_log_fields();
    localparam bit [28:0] SEG_RAW  = 29'd4;
    localparam bit [28:0] SEG_BAD  = 29'd40;
    localparam int        DEVICE_C = 4;
    bit [30:0]  burst, desc;
    bit [511:0] data[4];
    bit [511:0] line;
    bit [39:0]  host;
    bit [31:0]  value;
    bit [1:0]   resp;
    bit [15:0]  syndrome;
    int         gran, code, device_global, limit;

    // before init
    configure(64, 1024);
    next_case();
    read_wait({29'd3, 5'd2, 6'd0}, line, resp);
    drain_case();
    expect_record("read before init", KIND_NOT_INIT, SRC_TRACKER, {29'd3, 5'd2, 6'd0}, '0);

    init_block(64, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    fill_segments(SEG_RAW, 1, 1'b1);

    // above capacity
    next_case();
    read_wait({29'd64, 5'd1, 6'd0}, line, resp);
    drain_case();
    expect_record("read above capacity", KIND_DECODE, SRC_TRACKER, {29'd64, 5'd1, 6'd0}, '0);

    // corrected: one symbol on device 4 in granule 2
    next_case();
    host  = {SEG_RAW, 5'd1, 6'd0};
    burst = image_burst(host, gran, code);
    u_dram.add_burst_fault(burst, DEVICE_C, 2, symbol_pattern(2, 8'h21), 1'b0, 1);
    read_wait(host, line, resp);
    drain_case();
    expect_record("corrected read", KIND_CORRECTED, SRC_CODEC, '0, {burst, 6'd0},
                  global_device(burst, DEVICE_C), single_syndrome(DEVICE_C, 8'h21));
    if (records_of(SRC_TRACKER) != 0) fail("corrected read logged by the tracker pool");

    // uncorrectable granule 0
    next_case();
    host  = {SEG_RAW, 5'd2, 6'd0};
    burst = image_burst(host, gran, code);
    fault_granule_zero(burst);
    read_wait(host, line, resp);
    u_dram.clear_faults();
    drain_case();
    expect_record("uncorrectable read", KIND_UNCORR, SRC_CODEC, '0, {burst, 6'd0}, 0,
                  {8'h00, 8'h3F});
    expect_record("uncorrectable read", KIND_UNCORR, SRC_TRACKER, host, {burst, 6'd0});

    // downstream errors on a read and on a write
    next_case();
    host  = {SEG_RAW, 5'd3, 6'd0};
    burst = image_burst(host, gran, code);
    u_dram.add_bus_error(burst, 1'b0, RESP_DECERR, 1);
    read_wait(host, line, resp);
    drain_case();
    expect_record("read bus error", KIND_DS_RESP, SRC_CODEC, '0, {burst, 6'd0});
    expect_record("read bus error", KIND_DS_RESP, SRC_TRACKER, host, {burst, 6'd0});

    next_case();
    host  = {SEG_RAW, 5'd5, 6'd0};
    burst = image_burst(host, gran, code);
    u_dram.add_bus_error(burst, 1'b1, RESP_SLVERR, 1);
    write_wait(host, make_line(7), '1, resp);
    drain_case();
    expect_record("write bus error", KIND_DS_RESP, SRC_CODEC, '0, {burst, 6'd0});
    expect_record("write bus error", KIND_DS_RESP, SRC_TRACKER, host, {burst, 6'd0});
    write_wait(host, make_line(7), '1, resp);

    // poison: the write beside the uncorrectable line, then the marked line
    layout_poison_segment(29'd8, data);
    flush_block();
    burst = image_burst({29'd8, 5'd0, 6'd0}, gran, code);
    next_case();
    fault_granule_zero(burst);
    write_wait({29'd8, 5'd1, 6'd0}, data[1], partial_strobes(), resp);
    u_dram.clear_faults();
    drain_case();
    expect_record("write beside an uncorrectable line", KIND_UNCORR, SRC_CODEC, '0,
                  {burst, 6'd0}, 0, {8'h00, 8'h3F});
    if (records_of(SRC_TRACKER) != 0) fail("write beside an uncorrectable line logged as failed");

    next_case();
    read_wait({29'd8, 5'd0, 6'd0}, line, resp);
    write_wait({29'd8, 5'd0, 6'd0}, make_line(1), 64'hf0, resp);
    drain_case();
    if (records_of(SRC_CODEC) != 0) fail("marked line read from DRAM");
    expect_record("read of a marked line", KIND_POISON_READ, SRC_TRACKER, {29'd8, 5'd0, 6'd0}, '0);
    if (records_of(SRC_TRACKER) != 2)
      fail($sformatf("%0d tracker records for a read and a partial write of a marked line",
                     records_of(SRC_TRACKER)));

    // bad descriptor
    next_case();
    desc = DESC_BASE[36:6] + 31'(SEG_BAD);
    u_dram.add_burst_fault(desc, 1, 2, 64'h3, 1'b0, 1);
    u_dram.add_burst_fault(desc, 6, 2, 64'h3, 1'b0, 1);
    read_wait({SEG_BAD, 5'd7, 6'd0}, line, resp);
    drain_case();
    expect_record("bad descriptor", KIND_BAD_DESC, SRC_DESC, {SEG_BAD, 11'd0}, {desc, 6'd0});
    expect_record("bad descriptor", KIND_UNCORR, SRC_CODEC, '0, {desc, 6'd0}, 0,
                  {8'h00, gf_mul(8'h03, locator(1) ^ locator(6))});
    expect_record("bad descriptor", KIND_BAD_DESC, SRC_TRACKER, {SEG_BAD, 5'd7, 6'd0}, '0);
    dealloc_block(SEG_BAD, 1);

    // scrub finds an uncorrectable burst
    next_case();
    host  = {SEG_RAW, 5'd9, 6'd0};
    burst = image_burst(host, gran, code);
    fault_granule_zero(burst);
    value = u_dram.reads_of(burst);
    u_lite.wr(REG_SCRUB_INTERVAL, 1);
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    while (u_dram.reads_of(burst) == value) @(posedge clk);
    set_ctrl(1 << CTRL_ENABLE_LSB);
    u_dram.clear_faults();
    repeat (200) @(posedge clk);
    drain_case();
    expect_record("scrub", KIND_SCRUB, SRC_SCRUB, {SEG_RAW, 11'd0}, {burst, 6'd0});
    expect_record("scrub", KIND_UNCORR, SRC_CODEC, '0, {burst, 6'd0}, 0, {8'h00, 8'h3F});

    // device failure: the third correction on device 4 reaches the limit
    next_case();
    limit = 3;
    host  = {SEG_RAW, 5'd11, 6'd0};
    burst = image_burst(host, gran, code);
    device_global = global_device(burst, DEVICE_C);
    read_reg(REG_DEV_CORR + 12'(4 * device_global), value);
    u_lite.wr(REG_CORR_LIMIT, value + limit);
    u_dram.add_burst_fault(burst, DEVICE_C, 2, symbol_pattern(1, 8'h5C), 1'b1, 0);
    for (int i = 0; i < limit; i++) read_wait(host, line, resp);
    u_dram.clear_faults();
    drain_case();
    syndrome = single_syndrome(DEVICE_C, 8'h5C);
    expect_record("device failure", KIND_DEV_FAILED, SRC_CODEC, '0, {burst, 6'd0}, device_global,
                  syndrome);
    expect_record("device failure", KIND_CORRECTED, SRC_CODEC, '0, {burst, 6'd0}, device_global,
                  syndrome);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);

    // the last chunk taken empties the stack
    init_block(64, 2);
    next_case();
    write_wait({29'd1, 5'd0, 6'd0}, make_line(7), '1, resp);
    write_wait({29'd2, 5'd0, 6'd0}, make_line(7), '1, resp);
    repeat (100) @(posedge clk);
    drain_case();
    expect_record("stack empty", KIND_STACK_EMPTY, SRC_SPACE, '0, '0);
  endtask
