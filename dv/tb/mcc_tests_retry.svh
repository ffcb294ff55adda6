// ============================================================================
// mcc_tests_retry.svh : retry of a write that starts a recompaction
// ============================================================================

  // ==========================================================================
  // Retry ahead of the writes merged into the lock
  // ==========================================================================

  localparam int FIRST_RETRY_BOUND = 400;

  function automatic int unsigned chunk_reads(bit [27:0] chunk);
    int unsigned count = 0;
    for (int index = 0; index < 8; index++) count += u_dram.reads_of({chunk, 3'(index)});
    return count;
  endfunction

  // Segment 0 holds lines 0 to 3 at two granules in burst 0 and lines 4 to 7
  // raw, so its repack leaves no holes and room for three raw lines. Line 8
  // grows on the empty stack and starts the repack. Lines 9 to 11 grow too
  // and are sent once the repack reads the chunk, so they merge into its
  // lock. Line 8 must take the room first. Of the other three, one finds no
  // room and waits for the chunk that the deallocate of segment 7 frees.
  task automatic t_retry_first();
    bit [1:0]        resp;
    bit [31:0]       value;
    bit [511:0]      line;
    bit [511:0]      data    [4];
    bit [27:0]       chunk;
    int unsigned     reads;
    int unsigned     used;
    int              open;
    longint unsigned start;
    longint unsigned took;
    mcc_axi_txn      grow    [4];

    fill_one_chunk_each();
    for (int index = 0; index < 4; index++)
      write_wait({29'd0, 5'(index), 6'd0}, make_line(2), '1, resp);
    flush_block();
    chunk = image_desc(29'd0).chunk[0];
    foreach (data[n]) data[n] = make_line(7);

    reads   = chunk_reads(chunk);
    grow[0] = write_line(8'd1, {29'd0, 5'd8, 6'd0}, data[0]);
    start   = cycle;
    while (chunk_reads(chunk) == reads) begin
      @(posedge clk);
      if (cycle - start > 5_000) begin
        fail("the growing write of line 8 started no recompaction");
        return;
      end
    end
    for (int n = 1; n < 4; n++)
      grow[n] = write_line(8'(n + 1), {29'd0, 5'(8 + n), 6'd0}, data[n]);

    // Line 8 completes within the bound
    while (!grow[0].done && cycle - start < FIRST_RETRY_BOUND) @(posedge clk);
    took = cycle - start;
    if (!grow[0].done)
      fail($sformatf("write of line 8 still open %0d cycles after it was sent", took));
    else if (grow[0].resp[0] != RESP_OKAY)
      fail($sformatf("write of line 8 answered %0d", grow[0].resp[0]));
    else
      $display("retry_first: write of line 8 done after %0d cycles", took);

    // One of lines 9 to 11 stays parked until a chunk is freed
    repeat (3_000) @(posedge clk);
    open = 0;
    for (int n = 1; n < 4; n++) open += !grow[n].done;
    read_reg(REG_OCCUPANCY, value);
    if (open != 1 || value[7:0] != 1)
      fail($sformatf("%0d of the merged writes open and PARKED %0d, expected one of each", open,
                     value[7:0]));
    dealloc_block(7, 1);
    for (int n = 0; n < 4; n++)
      expect_okay(grow[n], $sformatf("growing write of line %0d", 8 + n));

    for (int n = 0; n < 4; n++) begin
      read_wait({29'd0, 5'(8 + n), 6'd0}, line, resp);
      if (resp != RESP_OKAY || line != data[n])
        fail($sformatf("line %0d does not read back", 8 + n));
    end
    flush_block();
    if (image_desc(29'd0).offset[8] != 40)
      fail($sformatf("line 8 placed at granule %0d, expected 40", image_desc(29'd0).offset[8]));
    audit_chunks("after the retried write", used);
  endtask
