// ============================================================================
// mcc_tests_hangs.svh : growing writes whose repack only lowers the tail
// ============================================================================

  // A growing write that passes granule 256, or needs a chunk while the free
  // stack is empty, parks and has its segment recompacted with its line last,
  // where its new size stays in one burst, and is retried after the repack
  // (Interface specification, sections 4.3, 4.4 and 6.4). The cases below
  // make a repack that moves no line and only lowers the tail.
  //
  // Bound on one such write at idle with the DRAM model at 20 cycles: the
  // lookup, a descriptor fill when the entry is not cached and the write's
  // own DRAM write take one round trip each, a repack about two round trips
  // and a cycle per burst (Interface specification, section 3.4), at most 72
  // cycles for 32 bursts, and the pipeline of the block some tens of cycles
  // at each step. That is under 300 cycles for one repack; GT_BOUND allows
  // five times that. A write that is never retried stays parked past it.
  localparam int GT_LATENCY = 20;
  localparam int GT_BOUND   = 1_500;

  bit [511:0] gt_shadow[bit [33:0]];

  function automatic bit [511:0] gt_line(bit [28:0] segment, int line);
    bit [33:0] key = {segment, 5'(line)};
    return gt_shadow.exists(key) ? gt_shadow[key] : '0;
  endfunction

  task automatic gt_setup(int segments, int chunks);
    init_block(segments, chunks);
    u_dram.rd_latency_min = GT_LATENCY;
    u_dram.rd_latency_max = GT_LATENCY;
    u_dram.wr_latency_min = GT_LATENCY;
    u_dram.wr_latency_max = GT_LATENCY;
    gt_shadow.delete();
  endtask

  // One write of the given code, waited for with its response checked
  task automatic gt_write(bit [28:0] segment, int line, int code, string label);
    bit [511:0] data = make_line(code);
    bit [1:0]   resp;
    write_wait({segment, 5'(line), 6'd0}, data, '1, resp);
    if (resp != RESP_OKAY)
      fail($sformatf("%s: set-up write of segment %0d line %0d answered %0d", label, segment,
                     line, resp));
    gt_shadow[{segment, 5'(line)}] = data;
  endtask

  function automatic mcc_axi_txn gt_issue(bit [28:0] segment, int line, int code);
    bit [511:0] data = make_line(code);
    gt_shadow[{segment, 5'(line)}] = data;
    return write_line(8'(100 + line), {segment, 5'(line), 6'd0}, data);
  endfunction

  // Waits for the growing writes up to GT_BOUND cycles from START. Returns 0
  // when one of them is still open, after printing what the block reports.
  task automatic gt_await(string label, mcc_axi_txn txns[$], longint unsigned start,
                          output bit done);
    bit [31:0] occupancy, free;
    done = 1'b0;
    while (!done && cycle - start <= GT_BOUND) begin
      done = 1'b1;
      foreach (txns[index]) if (!txns[index].done) done = 1'b0;
      if (!done) @(posedge clk);
    end
    if (done) begin
      foreach (txns[index]) begin
        if (txns[index].resp[0] != RESP_OKAY)
          fail($sformatf("%s: growing write of %010x answered %0d", label, txns[index].addr,
                         txns[index].resp[0]));
        $display("%s: growing write of %010x done after %0d cycles", label, txns[index].addr,
                 txns[index].t_done - start);
      end
      note($sformatf("GROWTAIL %0d %s done %0d", cycle, label, cycle - start));
      return;
    end
    read_reg(REG_OCCUPANCY, occupancy);
    read_reg(REG_FREE_CHUNKS, free);
    fail($sformatf("%s: growing write without its B %0d cycles after its AW was queued (PARKED %0d, FREE_CHUNKS %0d)",
                   label, GT_BOUND, occupancy[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W], free));
    note($sformatf("GROWTAIL %0d %s open", cycle, label));
  endtask

  // Every written line of the segment reads back OKAY with its data
  task automatic gt_read_back(string label, bit [28:0] segment, int lines);
    bit [511:0] data;
    bit [1:0]   resp;
    for (int line = 0; line < lines; line++) begin
      read_wait({segment, 5'(line), 6'd0}, data, resp);
      if (resp != RESP_OKAY)
        fail($sformatf("%s: read of segment %0d line %0d answered %0d", label, segment, line,
                       resp));
      else if (data != gt_line(segment, line))
        fail($sformatf("%s: segment %0d line %0d does not read back", label, segment, line));
    end
  endtask

  // Granules of a code, from the table of the Interface specification, section 4.2
  function automatic int gt_granules(int code);
    int sizes[8] = '{0, 1, 2, 3, 5, 3, 5, 8};
    return sizes[code];
  endfunction

  // The stored descriptor after a flush: the codes the shadow gives, every
  // live line in one burst below the tail and no two lines on one granule
  function automatic void gt_check_layout(string label, bit [28:0] segment,
                                          mcc_pkg::desc_t desc, int chunks);
    bit [255:0] used = '0;
    int         held = 0;
    for (int index = 0; index < 4; index++) if (desc.chunk[index] != 0) held++;
    if (held != chunks)
      fail($sformatf("%s: segment %0d holds %0d chunks, expected %0d", label, segment, held,
                     chunks));
    for (int line = 0; line < 32; line++) begin
      bit [511:0] data = gt_line(segment, line);
      int         first = desc.offset[line];
      int         size = gt_granules(desc.code[line]);
      if ((data == '0) != (desc.code[line] == 0))
        fail($sformatf("%s: segment %0d line %0d stored with code %0d", label, segment, line,
                       desc.code[line]));
      if (size == 0) continue;
      if (first / 8 != (first + size - 1) / 8 || first + size > desc.tail
          || desc.chunk[first / 64] == 0)
        fail($sformatf("%s: segment %0d line %0d at granule %0d, %0d granules, tail %0d", label,
                       segment, line, first, size, desc.tail));
      for (int g = first; g < first + size && g < 256; g++) begin
        if (used[g])
          fail($sformatf("%s: segment %0d granule %0d held twice", label, segment, g));
        used[g] = 1'b1;
      end
    end
  endfunction

  // Line LINE grown in place: raw at OFFSET, ending at the tail
  function automatic void gt_check_grown(string label, bit [28:0] segment, int line,
                                         int offset, mcc_pkg::desc_t desc);
    if (desc.code[line] != 7 || desc.offset[line] != 8'(offset) || desc.tail != 9'(offset + 8))
      fail($sformatf("%s: segment %0d line %0d stored with code %0d at granule %0d, tail %0d; expected raw at %0d, tail %0d",
                     label, segment, line, desc.code[line], desc.offset[line], desc.tail, offset,
                     offset + 8));
  endfunction

  // ==========================================================================
  // Tail of a full segment lowered
  // ==========================================================================

  // Lines 0 to 31 of segment 0 raw fill its four chunks, and line 31 lies at
  // granules 248 to 255. SHRINK lists lines rewritten to one granule in
  // place before the growing writes, and GROW the lines then written raw
  // again, back to back. Every shrunk line keeps its offset, and the lines
  // after it are raw and need a burst of their own, so with line 31 alone
  // growing the repack moves no line and only lowers the tail. CHECK_LINE,
  // when not -1, is the line that must end raw at granule 248, where the
  // repack placed it last.
  task automatic gt_full_case(string label, int shrink[$], int grow[$], bit flush_first,
                              int check_line, output bit done);
    mcc_axi_txn      txns[$];
    mcc_pkg::desc_t  desc;
    longint unsigned start;
    int              code31 = 7;
    foreach (shrink[index]) if (shrink[index] == 31) code31 = 1;
    gt_setup(16, 64);
    for (int line = 0; line < 32; line++) gt_write(29'd0, line, 7, label);
    foreach (shrink[index]) gt_write(29'd0, shrink[index], 1, label);
    if (flush_first) begin
      flush_block();
      desc = image_desc(29'd0);
      if (desc.tail != 256 || desc.code[31] != 3'(code31) || desc.offset[31] != 248)
        fail($sformatf("%s: before the growing write line 31 has code %0d at granule %0d, tail %0d",
                       label, desc.code[31], desc.offset[31], desc.tail));
    end
    start = cycle;
    foreach (grow[index]) txns.push_back(gt_issue(29'd0, grow[index], 7));
    gt_await(label, txns, start, done);
    if (!done) return;
    gt_read_back(label, 29'd0, 32);
    flush_block();
    desc = image_desc(29'd0);
    gt_check_layout(label, 29'd0, desc, 4);
    if (check_line >= 0) gt_check_grown(label, 29'd0, check_line, 248, desc);
    grow_expect_parked(0, {label, ": after the writes"});
  endtask

  // After a write that stays open, the block is reset and initialised
  // again, so that the next case and the end of the test start clean
  task automatic gt_next(bit done);
    if (!done) begin
      reset_block(8);
      gt_setup(16, 64);
    end
  endtask

  task automatic t_grow_tail_lowered();
    bit done;
    // control: line 30 grows, and its repack moves line 31 down
    gt_full_case("line 30 grows, line 31 moves", '{30}, '{30}, 1'b0, 30, done);
    gt_next(done);
    gt_full_case("line 31 grows", '{31}, '{31}, 1'b0, 31, done);
    gt_next(done);
    gt_full_case("line 31 grows, descriptor flushed first", '{31}, '{31}, 1'b1, 31, done);
    gt_next(done);
    gt_full_case("line 31 grows, lines 3, 12 and 20 shrunk in place", '{3, 12, 20, 31}, '{31},
                 1'b0, 31, done);
    gt_next(done);
    // Three growing writes, line 31 last and first. Their repack moves the
    // lines above 4 down; the order of the three in the last bursts is not
    // specified.
    gt_full_case("lines 4, 17 and 31 grow", '{4, 17, 31}, '{4, 17, 31}, 1'b0, -1, done);
    gt_next(done);
    gt_full_case("lines 31, 4 and 17 grow", '{4, 17, 31}, '{31, 4, 17}, 1'b0, -1, done);
    gt_next(done);
  endtask

  // ==========================================================================
  // Tail lowered in a segment with the free stack empty
  // ==========================================================================

  // Segment 0 holds lines 0 to 7 raw in one chunk (tail 64). Line 7 shrinks
  // to one granule in place and is written raw again, which needs a second
  // chunk while the stack is empty, so the write parks. The repack moves no
  // line and lowers the tail to 57, after which line 7 grows in place. With
  // OTHER set, segment 1 holds the only other chunk, which is freed only
  // after the bound, so the write must complete without a chunk returning.
  task automatic gt_empty_case(string label, bit other, output bit done);
    mcc_axi_txn      txns[$];
    mcc_pkg::desc_t  desc;
    longint unsigned start;
    bit [31:0]       value;
    int unsigned     used;
    gt_setup(16, other ? 2 : 1);
    for (int line = 0; line < 8; line++) gt_write(29'd0, line, 7, label);
    if (other) gt_write(29'd1, 0, 7, label);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("%s: set-up leaves %0d free chunks, expected none", label, value));
    gt_write(29'd0, 7, 1, label);
    start = cycle;
    txns.push_back(gt_issue(29'd0, 7, 7));
    gt_await(label, txns, start, done);
    if (!done) begin
      if (!other) return;
      // a chunk returns from segment 1; the write may take it, which the
      // audit below allows, only to let the case end
      gt_write(29'd1, 0, 0, label);
      u_host.wait_txn(txns[0]);
      if (txns[0].resp[0] != RESP_OKAY)
        fail($sformatf("%s: growing write answered %0d after a chunk returned", label,
                       txns[0].resp[0]));
      note($sformatf("GROWTAIL %0d %s done after a chunk returned %0d", cycle, label,
                     cycle - start));
      $display("%s: growing write done %0d cycles after its AW was queued, after segment 1 freed its chunk",
               label, cycle - start);
    end
    gt_read_back(label, 29'd0, 8);
    if (other) gt_read_back(label, 29'd1, 1);
    flush_block();
    desc = image_desc(29'd0);
    if (done) begin
      gt_check_layout(label, 29'd0, desc, 1);
      gt_check_grown(label, 29'd0, 7, 56, desc);
    end else begin
      $display("%s: segment 0 holds %0d chunks after the late retry", label, chunks_held(29'd0));
      gt_check_layout(label, 29'd0, desc, chunks_held(29'd0));
    end
    grow_expect_parked(0, {label, ": after the write"});
    audit_chunks(label, used);
    done = 1'b1;
  endtask

  task automatic t_grow_tail_lowered_empty();
    bit done;
    gt_empty_case("line 7 grows, segment 0 holds the only chunk", 1'b0, done);
    gt_next(done);
    gt_empty_case("line 7 grows, segment 1 holds the other chunk", 1'b1, done);
    gt_next(done);
  endtask

  // ==========================================================================
  // Last line zeroed, then written again
  // ==========================================================================

  // A zero line has no offset to keep, so a write that makes the last line of
  // a full segment live again goes to the tail, which the zero write left
  // at 256. The write parks and the repack, which places no line of it, moves
  // no line: it only lowers the tail to the end of the line before. The retry
  // then places the line at the new tail. SHRINK lists lines rewritten to one
  // granule in place first, in the middle of the segment, which leave holes
  // that no line can move into. CODE is the code of the new line.
  task automatic gt_zero_case(string label, int shrink[$], int code, output bit done);
    mcc_axi_txn      txns[$];
    mcc_pkg::desc_t  desc;
    longint unsigned start;
    gt_setup(16, 64);
    for (int line = 0; line < 32; line++) gt_write(29'd0, line, 7, label);
    foreach (shrink[index]) gt_write(29'd0, shrink[index], 1, label);
    gt_write(29'd0, 31, 0, label);
    start = cycle;
    txns.push_back(gt_issue(29'd0, 31, code));
    gt_await(label, txns, start, done);
    if (!done) return;
    gt_read_back(label, 29'd0, 32);
    flush_block();
    desc = image_desc(29'd0);
    gt_check_layout(label, 29'd0, desc, 4);
    if (desc.code[31] != 3'(code) || desc.offset[31] != 248
        || desc.tail != 9'(248 + gt_granules(code)))
      fail($sformatf("%s: line 31 stored with code %0d at granule %0d, tail %0d; expected code %0d at 248, tail %0d",
                     label, desc.code[31], desc.offset[31], desc.tail, code,
                     248 + gt_granules(code)));
    grow_expect_parked(0, {label, ": after the write"});
  endtask

  // The same in a segment of one chunk with the free stack empty: of eight
  // raw lines, line 3 shrinks in place and line 7 is zeroed and written raw
  // again, which needs a second chunk, and the repack lowers the tail from
  // 64 to 56
  task automatic gt_zero_empty_case(string label, output bit done);
    mcc_axi_txn      txns[$];
    mcc_pkg::desc_t  desc;
    longint unsigned start;
    bit [31:0]       value;
    int unsigned     used;
    gt_setup(16, 1);
    for (int line = 0; line < 8; line++) gt_write(29'd0, line, 7, label);
    gt_write(29'd0, 3, 1, label);
    gt_write(29'd0, 7, 0, label);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("%s: set-up leaves %0d free chunks, expected none", label, value));
    start = cycle;
    txns.push_back(gt_issue(29'd0, 7, 7));
    gt_await(label, txns, start, done);
    if (!done) return;
    gt_read_back(label, 29'd0, 8);
    flush_block();
    desc = image_desc(29'd0);
    gt_check_layout(label, 29'd0, desc, 1);
    gt_check_grown(label, 29'd0, 7, 56, desc);
    grow_expect_parked(0, {label, ": after the write"});
    audit_chunks(label, used);
  endtask

  task automatic t_grow_tail_lowered_zero();
    bit done;
    gt_zero_case("line 31 zeroed, then raw", '{}, 7, done);
    gt_next(done);
    gt_zero_case("line 15 shrunk in place, line 31 zeroed, then raw", '{15}, 7, done);
    gt_next(done);
    gt_zero_case("line 31 zeroed, then one granule", '{}, 1, done);
    gt_next(done);
    gt_zero_empty_case("line 7 zeroed, then raw, free stack empty", done);
    gt_next(done);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_hangs_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "grow_tail_lowered":       t_grow_tail_lowered();
      "grow_tail_lowered_empty": t_grow_tail_lowered_empty();
      "grow_tail_lowered_zero":  t_grow_tail_lowered_zero();
      default:                   found = 1'b0;
    endcase
  endtask
