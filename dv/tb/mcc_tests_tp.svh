// ============================================================================
// mcc_tests_tp.svh : tracker pool tests under full allocation
// ============================================================================

  localparam int TP_TARGETS    = 24;
  localparam int TP_WR_LATENCY = 400;
  localparam int TP_LOAD_IDS   = 4;
  localparam int TP_LOAD_SEGS  = 4;
  // Allocation in cycle a, candidate in a + 1, pick in a + 2, take in a + 3
  // (Microarchitecture document, section 6.4)
  localparam int TP_TAKE_BOUND = 3;
  localparam int TP_MARGIN     = 16;
  localparam int TP_GROUP      = 8;
  localparam int TP_GROUPS     = 4;
  localparam int TP_WAIT       = 20_000;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_tp_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "tp_buffered_read_load": t_tp_buffered_read_load();
      default:                 found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Reads of buffered lines under full allocation
  // ==========================================================================

  // Waits for a transaction with a limit, and fails when it is still open
  task automatic tp_wait(mcc_axi_txn txn, string what);
    longint unsigned start = cycle;
    while (!txn.done && cycle - start < TP_WAIT) @(posedge clk);
    if (!txn.done) fail($sformatf("%s still open after %0d cycles", what, TP_WAIT));
  endtask

  // Zero-line read bursts of cached segments keep the host port splitting a
  // line in every cycle. While they run, a full-line write W of line L is
  // followed by a read R of L once W's line is buffered. R must take W's line
  // from the write buffer within TP_TAKE_BOUND cycles of its allocation, with
  // a slot allocated in every cycle around it, return W's data with OKAY and
  // finish before W's response, which the slow DRAM writes hold back. Then
  // TP_GROUP lines of one segment are written and read in one burst, so
  // their reads are candidates together, and each must be taken within
  // 2 + 3n + w cycles of becoming a candidate, n counting the reads taken or
  // dropped before it in that time and w the cycles in which the held line
  // waited for the return path.
  task automatic t_tp_buffered_read_load();
    bit [39:0]       line_addr;
    bit [511:0]      new_line;
    bit [511:0]      written[TP_TARGETS];
    bit              load_on = 1'b0;
    bit              load_done = 1'b0;
    bit [33:0]       target = '1;
    longint unsigned w_alloc, r_alloc, r_take;
    int              w_slot, r_slot;
    bit              w_seen, r_seen, r_taken, w_open_at_r;
    longint unsigned load_cycles = 0;
    longint unsigned alloc_cycles = 0;
    longint unsigned gaps[$];
    int              worst_take = 0;
    int              worst_gap_near = 0;
    longint unsigned worst_latency = 0;
    int              checked = 0;
    int              bursts = 0;
    mcc_axi_txn      w_txn;
    mcc_axi_txn      r_txn;
    mcc_axi_txn      back;
    bit [33:0]       group_first = '1;
    bit              g_on[128];
    bit              g_cand[128];
    bit              g_taken[128];
    longint unsigned g_alloc[128], g_cand_at[128], g_take_at[128];
    int              g_n[128], g_w[128];
    int              g_slots[$];
    int              g_worst_slack = 1 << 30;
    int              g_checked = 0;
    int              g_queued_max = 0;

    init_block(256, 1024);
    // descriptors of the load segments cached
    for (int segment = 0; segment < TP_LOAD_SEGS; segment++)
      void'(read_line(8'(segment), {29'(segment), 11'd0}));
    wait_all();
    u_dram.wr_latency_min = TP_WR_LATENCY;
    u_dram.wr_latency_max = TP_WR_LATENCY;

    // allocations, and the target's write, read and take
    fork
      forever begin
        @(posedge clk);
        if (load_on) begin
          load_cycles++;
          if (u_dut.u_tracker_pool.alloc) alloc_cycles++;
          else gaps.push_back(cycle);
        end
        if (u_dut.u_tracker_pool.alloc
            && u_dut.u_tracker_pool.i_req.line_addr == target) begin
          if (u_dut.u_tracker_pool.i_req.write) begin
            w_seen  = 1'b1;
            w_alloc = cycle;
            w_slot  = int'(u_dut.u_tracker_pool.free_slot);
          end else begin
            r_seen      = 1'b1;
            r_alloc     = cycle;
            r_slot      = int'(u_dut.u_tracker_pool.free_slot);
            w_open_at_r = w_seen && u_dut.u_tracker_pool.in_check[w_slot];
          end
        end
        if (r_seen && !r_taken && u_dut.u_tracker_pool.pr_take
            && int'(u_dut.u_tracker_pool.pr_take_slot) == r_slot) begin
          r_taken = 1'b1;
          r_take  = cycle;
        end
        // reads of the group: candidate, take, and the takes, drops and
        // held-line waits in between
        for (int s = 0; s < 128; s++) begin
          if (!g_on[s] || g_taken[s]) continue;
          if (!g_cand[s] && u_dut.u_tracker_pool.pr_cand[s]) begin
            g_cand[s]    = 1'b1;
            g_cand_at[s] = cycle;
          end
          if (!g_cand[s]) continue;
          if (u_dut.u_tracker_pool.pr_take && int'(u_dut.u_tracker_pool.pr_take_slot) == s) begin
            g_taken[s]   = 1'b1;
            g_take_at[s] = cycle;
          end else begin
            if (u_dut.u_tracker_pool.pr_take) g_n[s]++;
            if (u_dut.u_tracker_pool.u_park_read.src_drop) g_n[s]++;
            if (u_dut.u_tracker_pool.u_park_read.hold_valid_r && !u_dut.u_tracker_pool.pr_ready)
              g_w[s]++;
          end
        end
        if (u_dut.u_tracker_pool.alloc && !u_dut.u_tracker_pool.i_req.write
            && u_dut.u_tracker_pool.i_req.line_addr[33:5] == group_first[33:5]) begin
          automatic int s = int'(u_dut.u_tracker_pool.free_slot);
          g_on[s]    = 1'b1;
          g_cand[s]  = 1'b0;
          g_taken[s] = 1'b0;
          g_alloc[s] = cycle;
          g_n[s]     = 0;
          g_w[s]     = 0;
          g_slots.push_back(s);
        end
      end
    join_none

    // the load: one queued read burst of 32 zero lines at most, so a new
    // address waits behind one burst only
    fork
      begin
        while (!load_done) begin
          if (u_host.ar_queue.size() == 0 && u_host.reads_out < 8) begin
            void'(u_host.read(8'(8'h40 + bursts % TP_LOAD_IDS),
                              {29'(bursts % TP_LOAD_SEGS), 11'd0}, 8'd31, 3'd6, BURST_INCR));
            bursts++;
          end
          @(posedge clk);
        end
      end
    join_none
    repeat (200) @(posedge clk);
    load_on = 1'b1;

    for (int k = 0; k < TP_TARGETS; k++) begin
      line_addr = {29'(100 + k), 5'((7 * k) % 32), 6'd0};
      new_line  = make_line(1 + k % 7);
      written[k] = new_line;
      target    = line_addr[39:6];
      w_seen    = 1'b0;
      r_seen    = 1'b0;
      r_taken   = 1'b0;

      // W, then R once W's compressed line is buffered
      w_txn = write_line(8'h10, line_addr, new_line);
      while (!w_seen) @(posedge clk);
      while (!u_dut.u_tracker_pool.wbuf_ok[w_slot]) @(posedge clk);
      r_txn = read_line(8'h20, line_addr);
      tp_wait(r_txn, $sformatf("read R of target %0d", k));
      tp_wait(w_txn, $sformatf("write W of target %0d", k));

      if (!r_seen) begin
        fail($sformatf("target %0d: read R was never allocated", k));
        continue;
      end
      if (!w_open_at_r)
        fail($sformatf("target %0d: W had left the line check when R was allocated", k));
      if (r_txn.resp[0] != 2'b00 || w_txn.resp[0] != 2'b00)
        fail($sformatf("target %0d: read resp %0d, write resp %0d", k, r_txn.resp[0],
                       w_txn.resp[0]));
      else if (r_txn.data[0] != new_line)
        fail($sformatf("target %0d: read did not return W's data", k));
      if (r_txn.t_done >= w_txn.t_done)
        fail($sformatf("target %0d: read finished at %0d, after W's response at %0d", k,
                       r_txn.t_done, w_txn.t_done));

      // the bound, with a slot allocated in every cycle around the read
      if (!r_taken) begin
        fail($sformatf("target %0d: read was not taken from the write buffer", k));
      end else begin
        int near = 0;
        if (int'(r_take - r_alloc) > worst_take) worst_take = int'(r_take - r_alloc);
        if (r_take - r_alloc > TP_TAKE_BOUND)
          fail($sformatf("target %0d: read taken %0d cycles after its allocation, bound %0d", k,
                         r_take - r_alloc, TP_TAKE_BOUND));
        foreach (gaps[i])
          if (gaps[i] + TP_MARGIN >= r_alloc && gaps[i] <= r_take + TP_MARGIN) near++;
        if (near > worst_gap_near) worst_gap_near = near;
      end
      if (r_txn.t_done - r_txn.t_addr > worst_latency) worst_latency = r_txn.t_done - r_txn.t_addr;
      checked++;
    end

    // groups of reads that are candidates together
    for (int g = 0; g < TP_GROUPS; g++) begin
      bit [511:0]  group_line[TP_GROUP];
      mcc_axi_txn  group_w[TP_GROUP];
      mcc_axi_txn  group_r;
      int          queued;
      group_first = {29'(200 + g), 5'd0};
      target      = '1;
      g_slots.delete();
      for (int i = 0; i < TP_GROUP; i++) begin
        group_line[i] = make_line(1 + (g + i) % 7);
        group_w[i]    = write_line(8'h11, {29'(200 + g), 5'(i), 6'd0}, group_line[i]);
      end
      // every write allocated and buffered before the burst read
      do begin
        @(posedge clk);
        queued = 0;
        for (int s = 0; s < 128; s++)
          if (u_dut.u_tracker_pool.is_write[s] && u_dut.u_tracker_pool.wbuf_ok[s]
              && u_dut.u_tracker_pool.in_check[s]
              && u_dut.u_tracker_pool.line_addr_r[s][33:5] == group_first[33:5])
            queued++;
      end while (queued < TP_GROUP);
      group_r = u_host.read(8'h22, {29'(200 + g), 11'd0}, 8'(TP_GROUP - 1), 3'd6, BURST_INCR);
      tp_wait(group_r, $sformatf("burst read of group %0d", g));
      foreach (group_w[i]) tp_wait(group_w[i], $sformatf("write %0d of group %0d", i, g));
      for (int i = 0; i < TP_GROUP; i++) begin
        if (group_r.resp[i] != 2'b00 || group_r.data[i] != group_line[i])
          fail($sformatf("group %0d line %0d: resp %0d or data not the write's", g, i,
                         group_r.resp[i]));
        if (group_r.t_done >= group_w[i].t_done)
          fail($sformatf("group %0d: burst read finished after the response of write %0d", g, i));
      end
      if (g_slots.size() != TP_GROUP)
        fail($sformatf("group %0d: %0d reads allocated, expected %0d", g, g_slots.size(),
                       TP_GROUP));
      queued = 0;
      foreach (g_slots[i]) begin
        automatic int s = g_slots[i];
        automatic int bound;
        g_on[s] = 1'b0;
        if (!g_cand[s] || !g_taken[s]) begin
          fail($sformatf("group %0d read in slot %0d: candidate %0d, taken %0d", g, s, g_cand[s],
                         g_taken[s]));
          continue;
        end
        if (g_cand_at[s] != g_alloc[s] + 1)
          fail($sformatf("group %0d read in slot %0d: candidate %0d cycles after allocation", g,
                         s, g_cand_at[s] - g_alloc[s]));
        bound = 2 + 3 * g_n[s] + g_w[s];
        if (int'(g_take_at[s] - g_cand_at[s]) > bound)
          fail($sformatf("group %0d read in slot %0d: taken %0d cycles after becoming a candidate, bound %0d (n %0d, w %0d)",
                         g, s, g_take_at[s] - g_cand_at[s], bound, g_n[s], g_w[s]));
        if (bound - int'(g_take_at[s] - g_cand_at[s]) < g_worst_slack)
          g_worst_slack = bound - int'(g_take_at[s] - g_cand_at[s]);
        if (g_n[s] > g_queued_max) g_queued_max = g_n[s];
        g_checked++;
      end
    end
    group_first = '1;

    load_on   = 1'b0;
    load_done = 1'b1;
    wait_all();

    // the lines read back after the writes are durable
    for (int k = 0; k < TP_TARGETS; k++) begin
      line_addr = {29'(100 + k), 5'((7 * k) % 32), 6'd0};
      back = read_line(8'h21, line_addr);
      tp_wait(back, $sformatf("read back of target %0d", k));
      if (back.resp[0] != 2'b00 || back.data[0] != written[k])
        fail($sformatf("target %0d: line read back with resp %0d and other data", k,
                       back.resp[0]));
    end

    $display("tp: %0d reads checked, %0d load bursts, %0d of %0d load cycles allocated a slot",
             checked, bursts, alloc_cycles, load_cycles);
    $display("tp: cycles without allocation within %0d cycles of a read's allocation and take: %0d",
             TP_MARGIN, worst_gap_near);
    if (worst_gap_near != 0)
      fail($sformatf("the host did not allocate in every cycle around a read (%0d cycles without)",
                     worst_gap_near));
    figure("read of a buffered line, allocation to take under full allocation", real'(worst_take),
           "cycles", $sformatf("<= %0d", TP_TAKE_BOUND), worst_take <= TP_TAKE_BOUND);
    $display("tp: worst host latency of those reads %0d cycles", worst_latency);
    $display("tp: %0d group reads checked against 2 + 3n + w, least slack %0d cycles, most reads taken before one %0d",
             g_checked, g_worst_slack, g_queued_max);
    if (g_checked != TP_GROUPS * TP_GROUP)
      fail($sformatf("%0d group reads checked, expected %0d", g_checked, TP_GROUPS * TP_GROUP));
  endtask
