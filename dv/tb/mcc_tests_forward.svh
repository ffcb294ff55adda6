// ============================================================================
// mcc_tests_forward.svh : reads of a line behind its pending write
// ============================================================================

  localparam int FW_STEPS      = 21;
  localparam int FW_STEP       = 10;
  localparam int FW_WR_LATENCY = 300;
  localparam int FW_YOUNG_GAP  = 8;
  localparam int FW_WAIT       = 20_000;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_forward_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "review_read_behind_write": t_review_read_behind_write();
      default:                    found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Reads behind a write of their line
  // ==========================================================================

  // Old line with the strobed bytes of the new one
  function automatic bit [511:0] fw_merge(bit [511:0] old_line, bit [511:0] new_line,
                                          bit [63:0] strb);
    bit [511:0] line = old_line;
    for (int b = 0; b < 64; b++) if (strb[b]) line[8*b+:8] = new_line[8*b+:8];
    return line;
  endfunction

  // Waits for a transaction with a limit, and fails when it is still open
  task automatic fw_wait(mcc_axi_txn txn, string what);
    longint unsigned start = cycle;
    while (!txn.done && cycle - start < FW_WAIT) @(posedge clk);
    if (!txn.done) fail($sformatf("%s still open after %0d cycles", what, FW_WAIT));
  endtask

  // With DRAM writes slowed, a write W of line L is followed after 0 to 200
  // cycles by a read R of L, and once R is accepted by a younger write Y of
  // L. R must return W's data (merged with the old line for a partial W)
  // with OKAY, never Y's, and a read issued while W is open must finish
  // before W's response. L then reads back with Y's data.
  task automatic t_review_read_behind_write();
    bit [39:0]  line_addr;
    bit [511:0] old_line;
    bit [511:0] new_line;
    bit [511:0] young_line;
    bit [511:0] expect_line;
    bit [511:0] back;
    bit [63:0]  strb;
    bit [1:0]   resp;
    bit         partial;
    bit         open_at_read;
    int         delay;
    int         checked = 0;
    int         early = 0;
    int         open_reads = 0;
    mcc_axi_txn w_txn;
    mcc_axi_txn r_txn;
    mcc_axi_txn y_txn;
    init_block(256, 1024);

    // old lines, written before the DRAM writes are slowed
    for (int pass = 0; pass < 2; pass++) begin
      for (int step = 0; step < FW_STEPS; step++) begin
        line_addr = {29'(8 + 32 * pass + step), 5'(step % 32), 6'd0};
        void'(write_line(8'(step), line_addr, make_line(2 + step % 3)));
      end
    end
    wait_all();
    u_dram.wr_latency_min = FW_WR_LATENCY;
    u_dram.wr_latency_max = FW_WR_LATENCY;

    for (int pass = 0; pass < 2; pass++) begin
      partial = (pass == 1);
      for (int step = 0; step < FW_STEPS; step++) begin
        delay     = FW_STEP * step;
        line_addr = {29'(8 + 32 * pass + step), 5'(step % 32), 6'd0};
        read_wait(line_addr, old_line, resp);
        if (resp != 2'b00) fail($sformatf("old line %010x read with resp %0d", line_addr, resp));

        // W, then R after the delay, then Y once R is accepted
        new_line = make_line(1 + step % 7);
        strb     = partial ? (rand64() & 64'h00ff_ff00_f0f0_0ff0) | 64'h1 : '1;
        expect_line = partial ? fw_merge(old_line, new_line, strb) : new_line;
        w_txn = write_line(8'd1, line_addr, new_line, strb);
        while (!(w_txn.addr_done && w_txn.w_sent == 1)) @(posedge clk);
        repeat (delay) @(posedge clk);
        open_at_read = !w_txn.done;
        r_txn = read_line(8'd2, line_addr);
        while (!r_txn.addr_done) @(posedge clk);
        repeat (FW_YOUNG_GAP) @(posedge clk);
        young_line = make_line(7);
        y_txn = write_line(8'd3, line_addr, young_line);

        fw_wait(w_txn, $sformatf("write W of step %0d", step));
        fw_wait(r_txn, $sformatf("read R of step %0d", step));
        fw_wait(y_txn, $sformatf("write Y of step %0d", step));
        if (w_txn.resp[0] != 2'b00 || y_txn.resp[0] != 2'b00)
          fail($sformatf("%s step %0d: writes returned resp %0d and %0d",
                         partial ? "partial" : "full", step, w_txn.resp[0], y_txn.resp[0]));
        if (r_txn.resp[0] != 2'b00)
          fail($sformatf("%s step %0d: read returned resp %0d", partial ? "partial" : "full",
                         step, r_txn.resp[0]));
        else if (r_txn.data[0] == young_line)
          fail($sformatf("%s step %0d: read returned the younger write's data",
                         partial ? "partial" : "full", step));
        else if (r_txn.data[0] != expect_line)
          fail($sformatf("%s step %0d: read after %0d cycles returned neither W's data",
                         partial ? "partial" : "full", step, delay));
        checked++;
        if (open_at_read) begin
          open_reads++;
          if (r_txn.t_done < w_txn.t_done) early++;
          else
            fail($sformatf("%s step %0d: read after %0d cycles finished at %0d, after W's B at %0d",
                           partial ? "partial" : "full", step, delay, r_txn.t_done - w_txn.t_addr,
                           w_txn.t_done - w_txn.t_addr));
        end

        // Y is the newest data of the line
        read_wait(line_addr, back, resp);
        if (resp != 2'b00 || back != young_line)
          fail($sformatf("%s step %0d: line read back with resp %0d and not Y's data",
                         partial ? "partial" : "full", step, resp));
      end
    end
    $display("reads checked: %0d, issued with W open: %0d, finished before W's response: %0d",
             checked, open_reads, early);
    if (open_reads == 0) fail("no read was issued while its write was open");
  endtask
