// ============================================================================
// mcc_tests_early.svh : downstream responses at the earliest cycle AXI4 allows
// ============================================================================

  // The DDR5 model's shortest latency. A latency of 1 makes an R due one
  // cycle after its AR handshake and a B one cycle after its W handshake.
  // The model's response process presents it from the cycle right after the
  // handshake when the process that takes the handshake has run before it in
  // that edge, and a cycle later otherwise; the monitor below measures which.
  localparam int EARLY_LATENCY  = 1;
  localparam int EARLY_SEGMENTS = 64;
  localparam int EARLY_OPEN     = 192;
  localparam int EARLY_DEVICE   = 5;
  localparam int EARLY_FAULT_GROUPS = 64;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_early_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "early_response": t_early_response();
      default:          found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Response timing at the downstream port
  // ==========================================================================

  // From the port signals alone. An AR handshake at edge e allows RVALID from
  // the cycle after it, first seen at edge e + 1; a B is allowed from the
  // cycle after both its AW and its W handshakes. A response seen earlier
  // breaks AXI4 and fails; one seen exactly then counts as earliest. An ID
  // counts as reused when a command takes it again after the R or B that
  // ended its previous command.
  bit              early_track;   // follows every command from the test's start
  bit              early_on;      // counts and checks the responses
  longint unsigned early_ar_edge[int];
  longint unsigned early_wr_edge[int];
  int              early_aw_id[$];
  longint unsigned early_aw_edge[$];
  longint unsigned early_w_edge[$];
  longint unsigned early_free_edge[int];
  bit              early_r_open;
  bit              early_b_open;
  int              early_r;
  int              early_b;
  int              early_r_count;
  int              early_b_count;
  int              early_reuse;
  longint          early_gap_min;
  int              early_open_peak;

  task automatic early_start();
    early_r         = 0;
    early_b         = 0;
    early_r_count   = 0;
    early_b_count   = 0;
    early_reuse     = 0;
    early_gap_min   = -1;
    early_open_peak = 0;
    early_on        = 1'b1;
  endtask

  function automatic void early_command(int id);
    longint gap;
    if (early_free_edge.exists(id)) begin
      gap = longint'(cycle - early_free_edge[id]);
      early_reuse++;
      if (early_gap_min < 0 || gap < early_gap_min) early_gap_min = gap;
    end
  endfunction

  // The monitor runs as a thread of this test alone, started by it, so that
  // the test adds no static process to tb_top and leaves the random streams
  // of the other tests as they were
  task automatic early_monitor();
    int              id;
    longint unsigned aw_edge;
    longint unsigned w_edge;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        early_ar_edge.delete();
        early_wr_edge.delete();
        early_aw_id.delete();
        early_aw_edge.delete();
        early_w_edge.delete();
        early_free_edge.delete();
        early_r_open = 1'b0;
        early_b_open = 1'b0;
      end else if (early_track) begin
        // responses first: none may lean on a handshake of this edge
        if (mem_rvalid && !early_r_open && early_on) begin
          early_r_count++;
          if (!early_ar_edge.exists(int'(mem_rid)))
            fail($sformatf("memory RVALID for ID %0d before its AR handshake", mem_rid));
          else if (cycle == early_ar_edge[int'(mem_rid)] + 1)
            early_r++;
        end
        if (mem_bvalid && !early_b_open && early_on) begin
          early_b_count++;
          if (!early_wr_edge.exists(int'(mem_bid)))
            fail($sformatf("memory BVALID for ID %0d before its AW and W handshakes", mem_bid));
          else if (cycle == early_wr_edge[int'(mem_bid)] + 1)
            early_b++;
        end
        early_r_open = mem_rvalid && !mem_rready;
        early_b_open = mem_bvalid && !mem_bready;
        if (mem_rvalid && mem_rready) begin
          early_ar_edge.delete(int'(mem_rid));
          early_free_edge[int'(mem_rid)] = cycle;
        end
        if (mem_bvalid && mem_bready) begin
          early_wr_edge.delete(int'(mem_bid));
          early_free_edge[int'(mem_bid)] = cycle;
        end
        // then the commands of this edge; W beats keep the order of their AWs
        if (mem_arvalid && mem_arready) begin
          if (early_on) early_command(int'(mem_arid));
          early_ar_edge[int'(mem_arid)] = cycle;
        end
        if (mem_awvalid && mem_awready) begin
          if (early_on) early_command(int'(mem_awid));
          early_aw_id.push_back(int'(mem_awid));
          early_aw_edge.push_back(cycle);
        end
        if (mem_wvalid && mem_wready) early_w_edge.push_back(cycle);
        while (early_aw_id.size() != 0 && early_w_edge.size() != 0) begin
          id      = early_aw_id.pop_front();
          aw_edge = early_aw_edge.pop_front();
          w_edge  = early_w_edge.pop_front();
          early_wr_edge[id] = aw_edge > w_edge ? aw_edge : w_edge;
        end
        if (early_on
            && early_ar_edge.size() + early_wr_edge.size() + early_aw_id.size() > early_open_peak)
          early_open_peak = early_ar_edge.size() + early_wr_edge.size() + early_aw_id.size();
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // Full writes, each followed at once by a read of its line, then partial
  // writes over the written lines (read-modify-write), each also read back at
  // once, then random traffic of every burst type, all beside scrub and
  // recompaction. Groups of 6 reads then run under a single-device fault on
  // every rank, and reads and writes meet downstream bus errors. The
  // reference model checks every host response, the error log and the DRAM
  // image. With +fault_in_background the groups run before background work
  // stops, each read beside a host write, with scrub and recompaction on.
  task automatic early_line_pairs(int count, bit partial);
    bit [39:0] addr;
    for (int i = 0; i < count; i++) begin
      addr = {29'($urandom_range(EARLY_SEGMENTS - 1)), 5'($urandom_range(31)), 6'd0};
      void'(write_line(8'($urandom()), addr, random_line(), partial ? rand64() : '1));
      void'(read_line(8'($urandom()), addr));
      while (u_host.outstanding() > EARLY_OPEN) @(posedge clk);
    end
  endtask

  // The single-device fault on every subchannel and rank, over groups of 6
  // reads; with writes set, each read goes beside a full or partial write of
  // another line. Scrub under the fault puts records into the error log
  // faster than a drain pops them, so with writes set each group's drain runs
  // with the fault taken off, and the fault goes on again for the next group.
  task automatic early_fault_on();
    for (int place = 0; place < 4; place++)
      u_dram.add_fault(1'(place / 2), 1'(place % 2), EARLY_DEVICE, u_dram.FAULT_DEVICE, 1'b1, 0,
                       1'b1, '0);
  endtask

  task automatic early_fault_groups(bit writes);
    bit [31:0] value;
    int        records;
    early_fault_on();
    for (int group = 0; group < EARLY_FAULT_GROUPS; group++) begin
      if (writes && group > 0) early_fault_on();
      for (int i = 0; i < 6; i++) begin
        if (writes)
          void'(write_line(8'($urandom()), {29'($urandom_range(EARLY_SEGMENTS - 1)),
                                            5'($urandom_range(31)), 6'd0}, random_line(),
                           $urandom_range(1) ? rand64() : '1));
        void'(read_line(8'($urandom()), {29'($urandom_range(EARLY_SEGMENTS - 1)),
                                         5'($urandom_range(31)), 6'd0}));
      end
      wait_all();
      if (writes) u_dram.clear_faults();
      drain_error_log(records);
    end
    u_dram.clear_faults();
    read_reg(REG_STAT_CORRECTIONS, value);
    if (value == 0) fail("no correction counted under the single-device fault");
  endtask

  task automatic t_early_response();
    bit         fault_bg;
    bit [511:0] data;
    bit [1:0]   resp;
    bit [39:0]  addr;
    bit [30:0]  burst;
    int         gran, code, records;
    bit [31:0]  value;
    early_track = 1'b1;
    fork
      early_monitor();
    join_none
    init_block(512, 2048, (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));
    u_lite.wr(REG_SCRUB_INTERVAL, 64);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    u_dram.rd_latency_min = EARLY_LATENCY;
    u_dram.rd_latency_max = EARLY_LATENCY;
    u_dram.wr_latency_min = EARLY_LATENCY;
    u_dram.wr_latency_max = EARLY_LATENCY;
    early_start();

    early_line_pairs(1024, 1'b0);
    early_line_pairs(1024, 1'b1);
    random_traffic(2000, EARLY_SEGMENTS, 40, 40);
    wait_all();

    // +fault_in_background: the fault groups run here, among host writes,
    // with scrub and recompaction moving lines
    fault_bg = $test$plusargs("fault_in_background");
    if (fault_bg) begin
      drain_error_log(records);
      early_fault_groups(1'b1);
    end

    // A single-device fault on every subchannel and rank: every read is
    // corrected. The layout stays as flushed, without scrub, recompaction or
    // writes, so that the reference model knows each burst's hole mask.
    // Each group's records fit the 16 places of the error log: background
    // work has ended, the descriptors are read in before the fault, and a
    // group reads 6 lines, each in one or two bursts.
    set_ctrl(1 << CTRL_ENABLE_LSB);
    u_lite.poll(REG_STATUS, 1 << STATUS_IDLE_LSB, 1 << STATUS_IDLE_LSB, 20_000, value);
    flush_block();
    for (int segment = 0; segment < EARLY_SEGMENTS; segment++)
      void'(read_line(8'($urandom()), {29'(segment), 5'($urandom_range(31)), 6'd0}));
    wait_all();
    u_lite.poll(REG_STATUS, 1 << STATUS_IDLE_LSB, 1 << STATUS_IDLE_LSB, 20_000, value);
    drain_error_log(records);
    if (!fault_bg) early_fault_groups(1'b0);

    // downstream bus errors on reads and on a rewrite, found in the flushed image
    for (int line = 0; line < 32; line++) begin
      addr  = {29'(line % 8), 5'(line), 6'd0};
      write_wait(addr, make_line(7), '1, resp);
    end
    flush_block();
    for (int line = 0; line < 32; line++) begin
      addr  = {29'(line % 8), 5'(line), 6'd0};
      burst = image_burst(addr, gran, code);
      if (code == 0) continue;
      if (line % 2 == 0) begin
        u_dram.add_bus_error(burst, 1'b0, line % 4 == 0 ? RESP_SLVERR : RESP_DECERR, 1);
        void'(read_line(8'($urandom()), addr));
        void'(read_line(8'($urandom()), addr));
      end else begin
        u_dram.add_bus_error(burst, 1'b1, RESP_SLVERR, 1);
        void'(write_line(8'($urandom()), addr, make_line(7)));
        void'(read_line(8'($urandom()), addr));
      end
      if (line % 4 == 3) begin
        wait_all();
        drain_error_log(records);
      end
    end
    wait_all();
    drain_error_log(records);
    early_on = 1'b0;

    $display("FIGURE earliest downstream responses: R %0d of %0d, B %0d of %0d in the cycle after their handshakes (latency %0d)",
             early_r, early_r_count, early_b, early_b_count, EARLY_LATENCY);
    $display("FIGURE downstream ID reuse: %0d commands took an ID again, the soonest %0d cycles after its last R or B, at most %0d IDs open",
             early_reuse, early_gap_min, early_open_peak);
    figure("R in the cycle after the AR handshake", real'(early_r), "responses", "> 0", early_r > 0);
    figure("B in the cycle after the AW and W handshakes", real'(early_b), "responses", "> 0",
           early_b > 0);
    if (early_reuse == 0) fail("no downstream ID was taken again");
  endtask
