// ============================================================================
// mcc_tests_grow.svh : several growing writes served by one repack
// ============================================================================

  localparam int GROW_LIMIT = 20_000;

  // ==========================================================================
  // Repack probe
  // ==========================================================================

  // Counts the repacks of one segment that read its bursts, and keeps the
  // descriptor that the last of them installed.
  int             grow_repacks;
  mcc_pkg::desc_t grow_installed;
  bit             grow_probe_on;
  bit [28:0]      grow_probe_seg;

  always @(posedge clk) begin
    if (grow_probe_on) begin
      if (u_dut.u_space_mgr.u_recomp.rank_start
          && u_dut.u_space_mgr.u_recomp.seg_r == mcc_pkg::SEG_W'(grow_probe_seg))
        grow_repacks++;
      if (u_dut.u_space_mgr.u_recomp.o_bg_valid && u_dut.u_space_mgr.u_recomp.o_bg_done
          && u_dut.u_space_mgr.u_recomp.i_bg_ready && !u_dut.u_space_mgr.u_recomp.skip_r
          && u_dut.u_space_mgr.u_recomp.o_bg_seg == mcc_pkg::SEG_W'(grow_probe_seg))
        grow_installed = u_dut.u_space_mgr.u_recomp.o_bg_desc;
    end
  end

  task automatic grow_probe(bit [28:0] segment);
    grow_repacks   = 0;
    grow_installed = '0;
    grow_probe_seg = segment;
    grow_probe_on  = 1'b1;
  endtask

  // Every growing line lies above every other live line of the installed
  // descriptor, so the lines that do not change kept their order at the front
  function automatic void grow_check_last(string label, bit [31:0] growing);
    mcc_pkg::desc_t desc = grow_installed;
    for (int g = 0; g < 32; g++) begin
      if (!growing[g]) continue;
      for (int k = 0; k < 32; k++) begin
        if (growing[k] || desc.code[k] == 0) continue;
        if (desc.offset[g] <= desc.offset[k])
          fail($sformatf("%s: growing line %0d at granule %0d, below line %0d at %0d", label, g,
                         desc.offset[g], k, desc.offset[k]));
      end
    end
  endfunction

  task automatic grow_expect_parked(int expected, string what);
    bit [31:0] value;
    read_reg(REG_OCCUPANCY, value);
    if (value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W] != expected)
      fail($sformatf("%0d writes parked %s, expected %0d",
                     value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W], what, expected));
  endtask

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // Segments 0 to LAST hold raw lines 0 to 7 in one chunk each, so the stack
  // is empty. Lines 0 to 4 of segment 0 then shrink to one granule and stay
  // in place, which leaves 35 granules of holes. A growing write of segment
  // 0 finds its chunk full and parks.
  task automatic grow_setup(int last);
    bit [1:0]  resp;
    bit [31:0] value;
    init_block(64, last + 1);
    for (int segment = 0; segment <= last; segment++)
      write_codes(29'(segment), '{7, 7, 7, 7, 7, 7, 7, 7});
    for (int index = 0; index < 5; index++)
      write_wait({29'd0, 5'(index), 6'd0}, make_line(1), '1, resp);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != 0) fail($sformatf("set-up leaves %0d free chunks, expected none", value));
  endtask

  // Segment SEG loses line 0 and then grows line 8 to raw, so its write parks
  // and its repack moves seven lines, which holds the engine for two DRAM
  // round trips and more.
  function automatic mcc_axi_txn grow_busy_write(int segment, bit [511:0] data);
    return write_line(8'(40 + segment), {29'(segment), 5'd8, 6'd0}, data);
  endfunction

  task automatic grow_hole(int segment);
    bit [1:0] resp;
    write_wait({29'(segment), 5'd0, 6'd0}, '0, '1, resp);
  endtask

  // Growing writes of lines 0 to COUNT - 1 of segment 0, from one to three
  // granules, back to back
  task automatic grow_issue(int count, ref bit [511:0] data[3], ref mcc_axi_txn txns[3]);
    for (int index = 0; index < count; index++) begin
      data[index] = make_line(3);
      txns[index] = write_line(8'(index + 1), {29'd0, 5'(index), 6'd0}, data[index]);
    end
  endtask

  // Every write done with one repack of segment 0, its lines placed last, and
  // every line of the segment reads back
  task automatic grow_finish(string label, int count, ref bit [511:0] data[3],
                             ref mcc_axi_txn txns[3], input longint unsigned start);
    grow_finish_some(label, count, data, txns, start, 1'b1);
  endtask

  // The same, with the placement checked only when every line was in the set
  task automatic grow_finish_some(string label, int count, ref bit [511:0] data[3],
                                  ref mcc_axi_txn txns[3], input longint unsigned start,
                                  input bit all_last);
    bit [511:0]  line;
    bit [1:0]    resp;
    bit [31:0]   growing;
    for (int index = 0; index < count; index++) begin
      while (!txns[index].done && cycle - start < GROW_LIMIT) @(posedge clk);
      if (!txns[index].done)
        fail($sformatf("%s: growing write of line %0d not done after %0d cycles", label, index,
                       GROW_LIMIT));
      expect_okay(txns[index], $sformatf("%s: growing write of line %0d", label, index));
    end
    note($sformatf("GROWSET %0d %s: %0d writes done after %0d cycles with %0d repacks", cycle,
                   label, count, cycle - start, grow_repacks));
    if (grow_repacks != 1)
      fail($sformatf("%s: %0d repacks of segment 0 for %0d growing writes, expected one", label,
                     grow_repacks, count));
    growing = (32'd1 << count) - 1;
    if (all_last) grow_check_last(label, growing);
    grow_expect_parked(0, {label, ": after the writes"});
    for (int index = 0; index < 8; index++) begin
      read_wait({29'd0, 5'(index), 6'd0}, line, resp);
      if (resp != RESP_OKAY) fail($sformatf("%s: line %0d answered %0d", label, index, resp));
      if (index < count && line != data[index])
        fail($sformatf("%s: line %0d does not read back", label, index));
    end
    grow_probe_on = 1'b0;
  endtask

  task automatic grow_audit(string label);
    int unsigned used;
    flush_block();
    audit_chunks(label, used);
  endtask

  // ==========================================================================
  // Two or three growing writes parked on one segment
  // ==========================================================================

  // Segment 1's repack holds the engine while the growing writes of segment
  // 0 park, so their candidates meet in one entry of the write queue. The
  // repack of segment 0 then places all of their lines last. The retries
  // take the room at the end in their own order.
  task automatic grow_parked(int count);
    bit [511:0]      data[3];
    bit [511:0]      busy_data;
    mcc_axi_txn      txns[3];
    mcc_axi_txn      busy;
    longint unsigned start;
    string           label = $sformatf("%0d growing writes", count);
    grow_setup(1);
    grow_hole(1);
    grow_probe(29'd0);
    busy_data = make_line(7);
    busy      = grow_busy_write(1, busy_data);
    start     = cycle;
    while (!(u_dut.u_space_mgr.u_recomp.o_busy && u_dut.u_space_mgr.u_recomp.seg_r == mcc_pkg::SEG_W'(1))
           && cycle - start < GROW_LIMIT)
      @(posedge clk);
    if (!u_dut.u_space_mgr.u_recomp.o_busy)
      fail($sformatf("%s: no recompaction of segment 1", label));
    grow_issue(count, data, txns);
    grow_finish(label, count, data, txns, start);
    expect_okay(busy, {label, ": growing write of segment 1"});
    grow_audit(label);
  endtask

  task automatic t_grow_two_parked();
    grow_parked(2);
  endtask

  task automatic t_grow_three_parked();
    grow_parked(3);
  endtask

  // ==========================================================================
  // Growing writes behind a full write queue
  // ==========================================================================

  // Segments 1 to 5 each lose line 0 and grow line 8, so the engine holds
  // segment 1 and the write queue holds 2 to 5. The three growing writes of
  // segment 0 then wait in the descriptor cache's candidate queue. The first
  // enters the write queue when it moves, and the lines of the other two
  // join its entry from the full queue.
  task automatic t_grow_queue_full();
    localparam int BUSY = 5;
    bit [511:0]      data[3];
    bit [511:0]      busy_data[BUSY];
    mcc_axi_txn      txns[3];
    mcc_axi_txn      busy[BUSY];
    longint unsigned start;
    int              full_joins;
    bit              stop;
    string           label = "three growing writes behind a full write queue";
    grow_setup(BUSY);
    for (int segment = 1; segment <= BUSY; segment++) grow_hole(segment);
    grow_probe(29'd0);
    foreach (busy[index]) begin
      busy_data[index] = make_line(7);
      busy[index]      = grow_busy_write(index + 1, busy_data[index]);
    end
    start = cycle;
    while (!u_dut.u_space_mgr.u_cand.wq_full && cycle - start < GROW_LIMIT) @(posedge clk);
    if (!u_dut.u_space_mgr.u_cand.wq_full) fail($sformatf("%s: write queue never full", label));

    full_joins = 0;
    stop       = 1'b0;
    fork
      while (!stop) begin
        @(posedge clk);
        if (u_dut.u_space_mgr.u_cand.wq_full && u_dut.u_space_mgr.u_cand.i_rc_valid
            && u_dut.u_space_mgr.u_cand.i_rc_write && u_dut.u_space_mgr.u_cand.o_rc_ready
            && u_dut.u_space_mgr.u_cand.i_rc_seg == '0)
          full_joins++;
      end
    join_none
    grow_issue(3, data, txns);
    grow_finish(label, 3, data, txns, start);
    stop = 1'b1;
    note($sformatf("GROWFULL %0d %0d lines joined segment 0 in a full write queue", cycle,
                   full_joins));
    if (full_joins == 0) fail($sformatf("%s: no line joined an entry of the full queue", label));
    foreach (busy[index]) begin
      bit [511:0] line;
      bit [1:0]   resp;
      expect_okay(busy[index], $sformatf("%s: growing write of segment %0d", label, index + 1));
      read_wait({29'(index + 1), 5'd8, 6'd0}, line, resp);
      if (resp != RESP_OKAY || line != busy_data[index])
        fail($sformatf("%s: line 8 of segment %0d does not read back", label, index + 1));
    end
    grow_audit(label);
  endtask

  // ==========================================================================
  // A growing line that joins the engine's set
  // ==========================================================================

  // The engine is idle, so the first growing write's candidate is taken at
  // once and the segment locked. The second write follows after a swept
  // delay. When it parks before the lock and its candidate reaches the engine
  // before the ranking, its line joins the engine's set and goes last too.
  // Otherwise it merges into the lock or retries after the repack. Every
  // delay needs one repack, and some delay must take the join.
  task automatic t_grow_engine_join();
    int delays[8] = '{0, 2, 4, 6, 8, 12, 16, 24};
    int joins_all = 0;
    foreach (delays[run]) begin
      bit [511:0]      data[3];
      mcc_axi_txn      txns[3];
      longint unsigned start;
      int              joins = 0;
      bit              stop = 1'b0;
      string           label = $sformatf("second growing write after %0d cycles", delays[run]);
      grow_setup(0);
      grow_probe(29'd0);
      fork
        while (!stop) begin
          @(posedge clk);
          if (u_dut.u_space_mgr.u_recomp.merge_take) joins++;
        end
      join_none
      start   = cycle;
      data[0] = make_line(3);
      txns[0] = write_line(8'd1, {29'd0, 5'd0, 6'd0}, data[0]);
      repeat (delays[run]) @(posedge clk);
      data[1] = make_line(3);
      txns[1] = write_line(8'd2, {29'd0, 5'd1, 6'd0}, data[1]);
      grow_finish_some(label, 2, data, txns, start, 1'b0);
      stop = 1'b1;
      if (joins != 0) grow_check_last(label, 32'b11);
      note($sformatf("GROWJOIN %0d %s: %0d lines joined the engine's set", cycle, label, joins));
      joins_all += joins;
      grow_audit(label);
    end
    if (joins_all == 0) fail("no growing line joined the engine's set at any delay");
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_grow_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "grow_two_parked":   t_grow_two_parked();
      "grow_three_parked": t_grow_three_parked();
      "grow_queue_full":   t_grow_queue_full();
      "grow_engine_join":  t_grow_engine_join();
      default:             found = 1'b0;
    endcase
  endtask
