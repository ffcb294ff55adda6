// ============================================================================
// mcc_tests_log2.svh : device failure order in the error log
// ============================================================================

  // Device 3 of one subchannel and rank fails as a whole, so every read of
  // that rank is corrected. Four reads of the rank are held in the DDR5 model
  // and let go together, and the second one takes the device count to
  // CORR_LIMIT. Its DEV_FAILED record must directly follow its CORRECTED
  // record, ahead of the records of the two reads behind it.
  task automatic t_err_log_fail_order();
    localparam int DEVICE   = 3;
    localparam int READS    = 4;
    localparam int LIMIT_AT = 2;
    bit [39:0]          hosts[$];
    bit [39:0]          host;
    bit [30:0]          burst;
    bit [511:0]         line;
    bit [1:0]           resp;
    bit [31:0]          value;
    mcc_pkg::dram_loc_t loc;
    mcc_pkg::dram_loc_t rank_loc;
    mcc_axi_txn         txns[$];
    longint unsigned    taken[$];
    int                 codec[$];
    int                 gran, code, device_global, failure, at;

    init_block(256, 1024);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    fill_segments(4, 2, 1'b1);

    // Raw lines, one a burst, on the rank of the first line
    for (int index = 0; index < 64 && hosts.size() < READS; index++) begin
      host  = {29'(4 + index / 32), 5'(index % 32), 6'd0};
      burst = image_burst(host, gran, code);
      loc   = mcc_pkg::dram_decode({burst, 6'd0});
      if (hosts.size() == 0) rank_loc = loc;
      if (loc.subch == rank_loc.subch && loc.rank == rank_loc.rank) hosts.push_back(host);
    end
    if (hosts.size() != READS) begin
      fail($sformatf("only %0d lines of segments 4 and 5 on one rank", hosts.size()));
      return;
    end

    // Descriptors cached before the fault, so only the held reads decode
    foreach (hosts[i]) read_wait(hosts[i], line, resp);
    next_case();
    device_global = 20 * rank_loc.subch + 10 * rank_loc.rank + DEVICE;
    u_dram.add_fault(rank_loc.subch, rank_loc.rank, DEVICE, u_dram.FAULT_DEVICE, 1'b1, 0, 1'b1,
                     '0);

    u_dram.hold_r = 1'b1;
    foreach (hosts[i]) txns.push_back(read_line(8'(i), hosts[i]));
    foreach (txns[i]) while (!txns[i].addr_done) @(posedge clk);
    while (u_dram.rd_pending.size() < READS) @(posedge clk);
    repeat (u_dram.rd_latency_max + 10) @(posedge clk);
    if (u_dram.rd_pending.size() != READS)
      fail($sformatf("%0d reads held, expected %0d", u_dram.rd_pending.size(), READS));
    read_reg(REG_DEV_CORR + 12'(4 * device_global), value);
    u_lite.wr(REG_CORR_LIMIT, value + LIMIT_AT);

    // Sampled mid-cycle, where the flopped handshake signals are settled
    u_dram.hold_r = 1'b0;
    while (taken.size() < READS) begin
      @(negedge clk);
      if (mem_rvalid && mem_rready) taken.push_back(cycle);
    end
    for (int i = 1; i < READS; i++)
      if (taken[i] != taken[i-1] + 1)
        fail($sformatf("held reads taken in cycles %p, not back to back", taken));
    wait_all();
    u_dram.clear_faults();
    foreach (txns[i])
      if (txns[i].resp[0] != RESP_OKAY)
        fail($sformatf("corrected read %0d answered %0d", i, txns[i].resp[0]));
    read_reg(REG_FAILED_LO + 12'(4 * (device_global / 32)), value);
    if (!value[device_global%32]) fail($sformatf("device %0d not marked failed", device_global));
    drain_case();

    // Log order of the codec's records
    for (int i = log_mark; i < log_kinds.size(); i++) begin
      $display("err_log_fail_order: record %0d kind %0d source %0d device %0d DRAM %010x",
               i - log_mark, log_kinds[i][3:0], log_kinds[i][10:8], log_kinds[i][21:16],
               log_drams[i]);
      if (log_kinds[i][10:8] == 3'(SRC_CODEC)) codec.push_back(i);
    end
    if (codec.size() != READS + 1)
      fail($sformatf("%0d codec records for %0d corrected reads and one failure", codec.size(),
                     READS));
    failure = -1;
    foreach (codec[i])
      if (log_kinds[codec[i]][3:0] == 4'(KIND_DEV_FAILED)) failure = i;
    if (failure < 0) begin
      fail("no DEV_FAILED record");
      return;
    end
    if (failure != LIMIT_AT)
      fail($sformatf("DEV_FAILED after %0d CORRECTED records, expected right after record %0d",
                     failure, LIMIT_AT));
    at = codec[failure];
    if (log_kinds[at][21:16] != 6'(device_global))
      fail($sformatf("DEV_FAILED names device %0d, expected %0d", log_kinds[at][21:16],
                     device_global));
    if (at == log_mark || log_kinds[at-1][3:0] != 4'(KIND_CORRECTED)
        || log_kinds[at-1][10:8] != 3'(SRC_CODEC) || log_drams[at-1] != log_drams[at]
        || log_kinds[at-1][21:16] != log_kinds[at][21:16]
        || log_syndromes[at-1] != log_syndromes[at])
      fail("the record before DEV_FAILED is not the CORRECTED record of the same burst");
  endtask
