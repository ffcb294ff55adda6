// ============================================================================
// mcc_tests_soak.svh : long mixed soak runs of the whole block
// ============================================================================

  // Statistics offsets (Interface section 5.2)
  localparam bit [11:0] SOAK_REG_STAT_READS  = 12'h100;
  localparam bit [11:0] SOAK_REG_STAT_WRITES = 12'h104;
  localparam int        SOAK_SETS            = `MCC_DESC_ENTRIES / 8;
  localparam int        SOAK_PHASES          = 5;
  localparam int        SOAK_COUNT_LINES     = 24;
  localparam int        SOAK_QUIET_LIMIT     = 400_000;
  localparam int        SOAK_READBACK        = 128;

  typedef struct {
    string       name;
    int unsigned work;         // segments of the working set
    int unsigned capacity;     // CAPACITY, above the working set
    int unsigned chunks;       // chunks of the range
    int unsigned ops;          // host requests per phase
    int unsigned hot;          // segments that take half of the writes
    int unsigned grow_pct;     // writes that grow a line
    int unsigned max_open;     // host requests open at once
    bit          slow;         // slow and held DRAM responses in every phase
  } soak_cfg_t;

  // Shadow of one line: valid when the test knows its content
  typedef struct {
    bit         valid;
    bit         marked;
    bit [511:0] data;
  } soak_line_t;

  // Open host request and the shadow it was issued against
  typedef struct {
    mcc_axi_txn txn;
    bit         checked;
    bit [33:0]  lines[$];
    int unsigned gens[$];
    soak_line_t wants[$];
  } soak_open_t;

  // Deallocate command taken by the register port
  typedef struct {
    int unsigned     first;
    int unsigned     count;
    longint unsigned at;
  } soak_dealloc_t;

  soak_cfg_t   soak_cfg;
  soak_line_t  soak_shadow[bit [33:0]];
  int unsigned soak_pending[bit [33:0]];
  int unsigned soak_gen[bit [33:0]];
  bit          soak_dirty[bit [33:0]];
  longint unsigned soak_last_done[bit [33:0]];
  bit          soak_touched[int unsigned];
  soak_open_t  soak_open[$];
  bit          soak_stop;
  bit          soak_faults_on;   // faults of one device: SLVERR allowed, OKAY data checked
  bit          soak_multi;       // faults of two devices: only the reference model checks data
  bit          soak_doubt;       // lines may be marked or segments bad after soak_multi
  bit          soak_devices_hit[10];
  int unsigned soak_failed_device;
  int unsigned soak_checked_reads;
  int unsigned soak_checked_writes;
  int unsigned soak_mismatches;
  int unsigned soak_flushes;
  int unsigned soak_deallocs;
  int unsigned soak_planted;
  int unsigned soak_poison_reads;
  int unsigned soak_reg_reads;
  int unsigned soak_dealloc_zero_reads;
  soak_dealloc_t soak_dealloc_cmds[$];
  soak_dealloc_t soak_dealloc_next;
  bit          soak_dealloc_armed;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_soak_test(string name, output bit found);
    soak_cfg_t cfg;
    found = 1'b1;
    cfg.work = 0;
    cfg.name     = name;
    cfg.hot      = 16;
    cfg.max_open = 160;
    cfg.slow     = 1'b0;
    case (name)
      "soak_fit": begin
        cfg.work = 192;  cfg.capacity = 256;  cfg.chunks = 768;  cfg.ops = 500;
        cfg.grow_pct = 40;
      end
      "soak_overflow": begin
        cfg.work = 6 * SOAK_SETS * 2; cfg.capacity = 6 * SOAK_SETS * 2 + 64;
        cfg.chunks = 4096; cfg.ops = 500; cfg.grow_pct = 40;
      end
      "soak_space": begin
        cfg.work = 96;   cfg.capacity = 128;  cfg.chunks = 150;  cfg.ops = 500;
        cfg.grow_pct = 60; cfg.hot = 24;
      end
      "soak_slow": begin
        cfg.work = 256;  cfg.capacity = 320;  cfg.chunks = 1024; cfg.ops = 350;
        cfg.grow_pct = 40; cfg.slow = 1'b1; cfg.max_open = 200;
      end
      "soak_hole_poison":   t_soak_hole_poison();
      "soak_count_forward": t_soak_count_forward();
      default: found = 1'b0;
    endcase
    if (found && cfg.work != 0) t_soak(cfg);
  endtask

  // ==========================================================================
  // Shadow
  // ==========================================================================

  function automatic soak_line_t soak_get(bit [33:0] line);
    soak_line_t entry;
    if (soak_shadow.exists(line)) return soak_shadow[line];
    entry.valid  = 1'b1;
    entry.marked = 1'b0;
    entry.data   = '0;
    return entry;
  endfunction

  function automatic int unsigned soak_pending_of(bit [33:0] line);
    return soak_pending.exists(line) ? soak_pending[line] : 0;
  endfunction

  function automatic int unsigned soak_gen_of(bit [33:0] line);
    return soak_gen.exists(line) ? soak_gen[line] : 0;
  endfunction

  function automatic bit soak_in_range(bit [33:0] line);
    return (line >> 5) < soak_cfg.capacity;
  endfunction

  // Line requests of a burst in beat order, each a run of consecutive beats
  function automatic void soak_runs(mcc_axi_txn txn, ref bit [33:0] lines[$], ref int firsts[$],
                                    ref int lasts[$]);
    bit [33:0] line;
    for (int beat = 0; beat <= txn.len; beat++) begin
      line = 34'(txn.beat_addr(beat) >> 6);
      if (lines.size() != 0 && (txn.burst == BURST_FIXED || lines[$] == line)) begin
        lasts[$] = beat;
      end else begin
        lines.push_back(line);
        firsts.push_back(beat);
        lasts.push_back(beat);
      end
    end
  endfunction

  function automatic void soak_track(mcc_axi_txn txn);
    soak_open_t entry;
    bit [33:0]  lines[$];
    int         firsts[$], lasts[$];
    soak_line_t now;
    soak_runs(txn, lines, firsts, lasts);
    entry.txn = txn;
    foreach (lines[i]) begin
      if (soak_in_range(lines[i])) soak_touched[int'(lines[i] >> 5)] = 1'b1;
      if (txn.write) begin
        soak_gen[lines[i]] = soak_gen_of(lines[i]) + 1;
        soak_pending[lines[i]] = soak_pending_of(lines[i]) + 1;
        if (soak_pending[lines[i]] > 1) soak_dirty[lines[i]] = 1'b1;
      end
      now = soak_get(lines[i]);
      entry.lines.push_back(lines[i]);
      entry.gens.push_back(soak_gen_of(lines[i]));
      now.valid = now.valid && (soak_pending_of(lines[i]) == (txn.write ? 1 : 0))
                  && !soak_dirty.exists(lines[i]);
      entry.wants.push_back(now);
    end
    soak_open.push_back(entry);
  endfunction

  function automatic bit [511:0] soak_merge(bit [511:0] old, bit [511:0] data, bit [63:0] strb);
    for (int index = 0; index < 64; index++)
      if (strb[index]) old[8*index+:8] = data[8*index+:8];
    return old;
  endfunction

  // A write completes: its lines take their new content when nothing else was
  // open on them, and its BRESP is the worst of its lines (Interface 3.2)
  function automatic void soak_write_done(soak_open_t entry);
    bit [33:0]  lines[$];
    int         firsts[$], lasts[$];
    mcc_axi_txn txn = entry.txn;
    bit [1:0]   resp = txn.resp[0];
    bit [1:0]   want = RESP_OKAY;
    bit         known = !soak_faults_on && !soak_doubt;
    soak_line_t line;
    bit [63:0]  masks[$];
    bit [63:0]  mask;
    soak_runs(txn, lines, firsts, lasts);
    foreach (lines[i]) begin
      mask = '0;
      for (int beat = firsts[i]; beat <= lasts[i]; beat++) mask |= txn.strb[beat];
      masks.push_back(mask);
      if (!soak_in_range(lines[i])) want = RESP_DECERR;
      else if (!entry.wants[i].valid) known = 1'b0;
      else if (entry.wants[i].marked && mask != '1 && want == RESP_OKAY) want = RESP_SLVERR;
    end
    if ((known || want == RESP_DECERR) && resp != want)
      fail($sformatf("%s: write %0d (%010x len %0d size %0d burst %0d) answered %0d, expected %0d",
                     soak_cfg.name, txn.number, txn.addr, txn.len, txn.size, txn.burst, resp, want));
    if (known) soak_checked_writes++;
    foreach (lines[i]) begin
      if (!soak_in_range(lines[i])) continue;
      line = entry.wants[i];
      // another write or a deallocate since this one was issued leaves the order open
      if (soak_gen_of(lines[i]) != entry.gens[i] || soak_dirty.exists(lines[i])) line.valid = 1'b0;
      soak_pending[lines[i]]   = soak_pending_of(lines[i]) - 1;
      soak_last_done[lines[i]] = cycle;
      if (line.valid && resp == RESP_OKAY) begin
        for (int beat = firsts[i]; beat <= lasts[i]; beat++)
          line.data = soak_merge(line.data, txn.data[beat], txn.strb[beat]);
        if (masks[i] == '1) line.marked = 1'b0;
      end else if (!(line.valid && line.marked && masks[i] != '1 && resp == RESP_SLVERR
                     && !soak_doubt)) begin
        // a failed write leaves its line unspecified, a refused partial write leaves it marked
        line.valid = 1'b0;
      end
      if (soak_pending[lines[i]] == 0) soak_dirty.delete(lines[i]);
      soak_shadow[lines[i]] = line;
    end
  endfunction

  // A read completes: every line known at its issue must come back as it was
  function automatic void soak_read_done(soak_open_t entry);
    bit [33:0]  lines[$];
    int         firsts[$], lasts[$];
    mcc_axi_txn txn = entry.txn;
    soak_line_t want;
    bit [1:0]   resp;
    bit [511:0] data;
    soak_runs(txn, lines, firsts, lasts);
    foreach (lines[i]) begin
      want = entry.wants[i];
      resp = txn.resp[firsts[i]];
      data = txn.data[firsts[i]];
      if (!soak_in_range(lines[i])) begin
        if (resp != RESP_DECERR)
          fail($sformatf("%s: read %0d of line %010x at or above CAPACITY answered %0d",
                         soak_cfg.name, txn.number, {lines[i], 6'd0}, resp));
        continue;
      end
      if (!want.valid || soak_gen_of(lines[i]) != entry.gens[i] || soak_multi) continue;
      soak_checked_reads++;
      // A read accepted before a deallocate of its line returns the earlier
      // data or zero (Interface 6.3)
      if (resp == RESP_OKAY && !want.marked && data == '0
          && soak_dealloc_met(lines[i], txn.t_addr)) begin
        soak_dealloc_zero_reads++;
        continue;
      end
      if (want.marked && !soak_doubt) begin
        if (resp != RESP_SLVERR)
          fail($sformatf("%s: read %0d of marked line %010x answered %0d, expected SLVERR",
                         soak_cfg.name, txn.number, {lines[i], 6'd0}, resp));
      end else if (resp == RESP_OKAY && !want.marked) begin
        if (data != want.data) begin
          soak_mismatches++;
          fail($sformatf("%s: read %0d of line %010x (AR at %0d, first R at %0d) returned %s, expected %s",
                         soak_cfg.name, txn.number, {lines[i], 6'd0}, txn.t_addr, txn.t_first,
                         hex512(data), hex512(want.data)));
        end
      end else if (!soak_faults_on && !soak_doubt && resp != RESP_OKAY) begin
        fail($sformatf("%s: read %0d of line %010x answered %0d with no fault injected",
                       soak_cfg.name, txn.number, {lines[i], 6'd0}, resp));
      end
    end
  endfunction

  // A deallocate of the line was taken after the read's AR and before now
  function automatic bit soak_dealloc_met(bit [33:0] line, longint unsigned accepted);
    foreach (soak_dealloc_cmds[i])
      if (soak_dealloc_cmds[i].at > accepted && soak_dealloc_cmds[i].at <= cycle
          && (line >> 5) >= soak_dealloc_cmds[i].first
          && (line >> 5) < soak_dealloc_cmds[i].first + soak_dealloc_cmds[i].count)
        return 1'b1;
    return 1'b0;
  endfunction

  // The register write of CTRL with DEALLOC set is the boundary: the cycle
  // that completes both its address and data handshakes
  task automatic soak_dealloc_watch();
    bit aw_seen = 1'b0;
    bit w_seen  = 1'b0;
    forever begin
      @(posedge clk);
      if (lite_awvalid && lite_awready) aw_seen = lite_awaddr == REG_CTRL;
      if (lite_wvalid && lite_wready) w_seen = lite_wdata[CTRL_DEALLOC_LSB];
      if (aw_seen && w_seen && soak_dealloc_armed) begin
        soak_dealloc_next.at = cycle;
        soak_dealloc_cmds.push_back(soak_dealloc_next);
        soak_dealloc_armed = 1'b0;
      end
      if (lite_bvalid && lite_bready) begin
        aw_seen = 1'b0;
        w_seen  = 1'b0;
      end
    end
  endtask

  // Completions are taken from the open list every cycle
  task automatic soak_watch();
    forever begin
      @(posedge clk);
      for (int i = 0; i < soak_open.size(); i++) begin
        if (!soak_open[i].txn.done) continue;
        if (soak_open[i].txn.write) soak_write_done(soak_open[i]);
        else soak_read_done(soak_open[i]);
        soak_open.delete(i);
        i--;
      end
    end
  endtask

  // A deallocate zeroes every line of its range that no write met
  function automatic void soak_deallocated(int unsigned first, int unsigned count,
                                           longint unsigned start);
    bit [33:0]  line;
    soak_line_t entry;
    for (int unsigned segment = first; segment < first + count; segment++) begin
      for (int index = 0; index < 32; index++) begin
        line = {30'(segment), 5'(index)};
        soak_gen[line] = soak_gen_of(line) + 1;
        entry.valid  = soak_pending_of(line) == 0
                       && !(soak_last_done.exists(line) && soak_last_done[line] >= start);
        entry.marked = 1'b0;
        entry.data   = '0;
        soak_shadow[line] = entry;
      end
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic int unsigned soak_segment();
    if ($urandom_range(1)) return $urandom_range(soak_cfg.hot - 1);
    return $urandom_range(soak_cfg.work - 1);
  endfunction

  function automatic bit [511:0] soak_data();
    if ($urandom_range(99) < soak_cfg.grow_pct)
      return make_line($urandom_range(3) == 0 ? $urandom_range(6, 4) : 7);
    return make_line($urandom_range(3));
  endfunction

  // One host request: reads, full and partial line writes, bursts of every
  // type and, rarely, a request at or above CAPACITY
  task automatic soak_request();
    bit [39:0]  addr;
    bit [7:0]   len;
    int         size, burst, pick;
    mcc_axi_txn txn;
    bit [511:0] beats[$];
    bit [63:0]  strobes[$];
    pick = $urandom_range(99);
    addr = {29'(soak_segment()), 5'($urandom_range(31)), 6'd0};
    if (pick < 3) addr[39:11] = 29'(soak_cfg.capacity + $urandom_range(15));
    if (pick < 40) begin
      txn = read_line(8'($urandom()), addr);
    end else if (pick < 66) begin
      txn = write_line(8'($urandom()), addr, soak_data());
    end else if (pick < 78) begin
      txn = write_line(8'($urandom()), addr, soak_data(), rand64() & rand64());
    end else if (pick < 84) begin
      // a line rewritten with its own data and a few strobes keeps its size
      txn = write_line(8'($urandom()), addr, soak_get(34'(addr >> 6)).data, rand64());
    end else begin
      addr[5:0] = 6'($urandom_range(63));
      burst = $urandom_range(9) < 7 ? BURST_INCR : ($urandom_range(1) ? BURST_WRAP : BURST_FIXED);
      size  = $urandom_range(9) < 6 ? 6 : $urandom_range(5);
      len   = $urandom_range(9) < 5 ? $urandom_range(1) : $urandom_range(7);
      if (burst == BURST_WRAP) begin
        len  = (len < 2) ? 1 : (len < 4) ? 3 : 7;
        addr = (addr >> size) << size;
      end
      if (burst == BURST_INCR && ((addr & 40'hfff) + (len + 1) * (1 << size)) > 40'h1000)
        addr = addr & ~40'hfff;
      if ($urandom_range(1)) begin
        txn = u_host.read(8'($urandom()), addr, len, 3'(size), 2'(burst));
      end else begin
        for (int beat = 0; beat <= len; beat++) begin
          beats.push_back(soak_data());
          strobes.push_back(beat_lanes(addr, len, 3'(size), 2'(burst), beat)
                            & ($urandom_range(3) == 0 ? rand64() : '1));
        end
        txn = u_host.write(8'($urandom()), addr, len, 3'(size), 2'(burst), beats, strobes);
      end
    end
    soak_track(txn);
  endtask

  task automatic soak_traffic(int count);
    for (int i = 0; i < count; i++) begin
      soak_request();
      while (u_host.outstanding() > soak_cfg.max_open) @(posedge clk);
    end
  endtask

  // Random DRAM and host back-pressure of one phase
  task automatic soak_pressure(int phase);
    int unsigned level = (phase % 2 == 1 || soak_cfg.slow) ? 40 : 15;
    u_host.aw_gap_pct   = $urandom_range(level / 2);
    u_host.w_gap_pct    = $urandom_range(level / 2);
    u_host.ar_gap_pct   = $urandom_range(level / 2);
    u_host.r_stall_pct  = $urandom_range(level);
    u_host.b_stall_pct  = $urandom_range(level);
    u_dram.aw_stall_pct = $urandom_range(level);
    u_dram.w_stall_pct  = $urandom_range(level);
    u_dram.ar_stall_pct = $urandom_range(level);
    u_dram.r_gap_pct    = $urandom_range(level);
    u_dram.b_gap_pct    = $urandom_range(level);
    u_dram.nrr_stall_pct = $urandom_range(60);
    u_dram.rd_latency_min = 20;
    u_dram.rd_latency_max = soak_cfg.slow ? 400 : (phase % 2 == 1 ? 200 : 80);
    u_dram.slow_writes(soak_cfg.slow && phase % 2 == 0 ? 300 : 20);
  endtask

  // Slow single reads of random bursts of the chunk range
  function automatic void soak_delays(int count);
    bit [30:0] burst;
    for (int i = 0; i < count; i++) begin
      burst = {CHUNK_FIRST + 28'($urandom_range(soak_cfg.chunks - 1)), 3'($urandom_range(7))};
      u_dram.delay_read(burst, $urandom_range(900, 400));
    end
  endfunction

  // ==========================================================================
  // Commands and registers during traffic
  // ==========================================================================

  function automatic int unsigned soak_parked(bit [31:0] value);
    return value[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W];
  endfunction

  task automatic soak_dealloc(int unsigned first, int unsigned count);
    longint unsigned start = cycle;
    soak_dealloc_next.first = first;
    soak_dealloc_next.count = count;
    soak_dealloc_next.at    = 0;
    soak_dealloc_armed      = 1'b1;
    dealloc_block(first, count);
    if (soak_dealloc_armed)
      fail($sformatf("%s: register write of the deallocate of segments %0d to %0d not seen",
                     soak_cfg.name, first, first + count - 1));
    soak_dealloc_armed = 1'b0;
    soak_deallocated(first, count, start);
    soak_deallocs++;
  endtask

  // FLUSH and DEALLOC in turn while traffic runs, the first a few hundred
  // cycles into the phase; parked writes get room from a deallocate
  task automatic soak_commands();
    bit [31:0]   value;
    int unsigned turn = $urandom_range(1);
    while (!soak_stop) begin
      repeat ($urandom_range(1_500, 300)) begin
        @(posedge clk);
        if (soak_stop) break;
      end
      if (soak_stop) break;
      read_reg(REG_OCCUPANCY, value);
      if (soak_parked(value) != 0 || turn % 2 == 0) begin
        soak_dealloc($urandom_range(soak_cfg.work - 4), $urandom_range(4, 1));
      end else begin
        flush_block();
        soak_flushes++;
      end
      turn++;
    end
  endtask

  // Counters do not go back, FAILED bits stay set, and fields stay in range
  task automatic soak_registers();
    bit [31:0]   value;
    bit [31:0]   last[bit [11:0]];
    bit [11:0]   addr;
    bit [11:0]   counters[$] = '{SOAK_REG_STAT_READS, SOAK_REG_STAT_WRITES, REG_STAT_DESC_HITS,
                                   REG_STAT_DESC_MISSES, REG_STAT_CORRECTIONS, REG_FAILED_LO,
                                   REG_FAILED_HI};
    while (!soak_stop) begin
      repeat ($urandom_range(1_200, 200)) begin
        @(posedge clk);
        if (soak_stop) break;
      end
      if (soak_stop) break;
      soak_reg_reads++;
      case ($urandom_range(4))
        0: begin
          read_reg(REG_FREE_CHUNKS, value);
          if (value > soak_cfg.chunks)
            fail($sformatf("%s: FREE_CHUNKS %0d above the %0d chunks of the range",
                           soak_cfg.name, value, soak_cfg.chunks));
        end
        1: begin
          read_reg(REG_OCCUPANCY, value);
          if (value[22:16] > 64)
            fail($sformatf("%s: OCCUPANCY.STACK_DEPTH %0d above 64", soak_cfg.name, value[22:16]));
        end
        2: begin
          read_reg(REG_STATUS, value);
          if (!value[STATUS_INIT_DONE_LSB] || value[STATUS_INIT_BUSY_LSB])
            fail($sformatf("%s: STATUS %08x during traffic", soak_cfg.name, value));
        end
        3: begin
          read_reg(REG_LOG_STATUS, value);
          if (value[4:0] > 16)
            fail($sformatf("%s: LOG_STATUS.COUNT %0d above 16", soak_cfg.name, value[4:0]));
        end
        default: begin
          addr = counters[$urandom_range(counters.size() - 1)];
          read_reg(addr, value);
          if (last.exists(addr)) begin
            if (addr == REG_FAILED_LO || addr == REG_FAILED_HI) begin
              if ((value & last[addr]) != last[addr])
                fail($sformatf("%s: register %03x went from %08x to %08x", soak_cfg.name, addr,
                               last[addr], value));
            end else if (value < last[addr]) begin
              fail($sformatf("%s: counter %03x went back from %0d to %0d", soak_cfg.name, addr,
                             last[addr], value));
            end
          end
          last[addr] = value;
        end
      endcase
    end
  endtask

  // ==========================================================================
  // Quiet points
  // ==========================================================================

  // Every host request done; writes parked for long get room from a deallocate
  task automatic soak_drain(string label);
    bit [31:0]       value;
    longint unsigned start = cycle;
    longint unsigned parked_at = cycle;
    while (u_host.outstanding() != 0 || u_host.w_queue.size() != 0) begin
      repeat (64) @(posedge clk);
      if (cycle - start > SOAK_QUIET_LIMIT) begin
        fail($sformatf("%s %s: %0d host requests still open after %0d cycles", soak_cfg.name,
                       label, u_host.outstanding(), SOAK_QUIET_LIMIT));
        return;
      end
      read_reg(REG_OCCUPANCY, value);
      if (soak_parked(value) == 0) parked_at = cycle;
      else if (cycle - parked_at > 4_000) begin
        soak_dealloc($urandom_range(soak_cfg.work - 4), 4);
        parked_at = cycle;
      end
    end
    while (soak_open.size() != 0) @(posedge clk);
  endtask

  // No host request, no parked write and no background work, then a flush,
  // the chunk audit, the error log and an exact count of host lines
  task automatic soak_quiet(string label);
    bit [31:0]   value, free, reads, writes, hits, misses;
    int unsigned used, buffered;
    int          records;
    bit [39:0]   addr;
    mcc_axi_txn  count_reads[$], count_writes[$];
    set_ctrl(1 << CTRL_ENABLE_LSB);
    soak_drain(label);
    u_lite.poll(REG_STATUS, (1 << STATUS_IDLE_LSB) | (1 << STATUS_RECOMP_BUSY_LSB),
                1 << STATUS_IDLE_LSB, 50_000, value);
    read_reg(REG_OCCUPANCY, value);
    if (soak_parked(value) != 0)
      fail($sformatf("%s %s: %0d writes parked with no host request open", soak_cfg.name, label,
                     soak_parked(value)));
    flush_block();
    soak_flushes++;
    audit_chunks({soak_cfg.name, " ", label}, used);
    read_reg(REG_FREE_CHUNKS, free);
    read_reg(REG_STATUS, value);
    if (value[STATUS_STACK_EMPTY_LSB] != (free == 0))
      fail($sformatf("%s %s: STATUS.STACK_EMPTY %0d with FREE_CHUNKS %0d", soak_cfg.name, label,
                     value[STATUS_STACK_EMPTY_LSB], free));
    drain_error_log(records);

    // Interface 5.6: one count per line request, one lookup per read or full
    // write, none for a read answered from the write buffer (sections 3.3 and
    // 5.6). That is a read that enters behind a write to its line before the
    // write's B is queued, a cycle or more before the B handshake, and a read
    // enters no earlier than its AR. So only a read that returned the written
    // zeros with its AR two cycles or more before that write's B may have made
    // no lookup. Host back-pressure on R and B leaves these bounds as they are.
    u_lite.wr(REG_STAT_CLEAR, 1);
    repeat (4) @(posedge clk);
    count_reads.delete();
    count_writes.delete();
    for (int i = 0; i < SOAK_COUNT_LINES; i++) begin
      addr = {29'(soak_segment()), 5'($urandom_range(31)), 6'd0};
      count_reads.push_back(read_line(8'(i), addr));
      soak_track(count_reads[$]);
      count_writes.push_back(write_line(8'(i), {29'(soak_segment()), 5'($urandom_range(31)),
                                                6'd0}, '0));
      soak_track(count_writes[$]);
    end
    wait_all();
    while (soak_open.size() != 0) @(posedge clk);
    buffered = 0;
    foreach (count_reads[i]) begin
      for (int k = 0; k < i; k++) begin
        if (count_writes[k].addr == count_reads[i].addr && count_reads[i].data[0] == '0
            && count_reads[i].t_addr + 2 <= count_writes[k].t_done) begin
          buffered++;
          break;
        end
      end
    end
    read_reg(SOAK_REG_STAT_READS, reads);
    read_reg(SOAK_REG_STAT_WRITES, writes);
    read_reg(REG_STAT_DESC_HITS, hits);
    read_reg(REG_STAT_DESC_MISSES, misses);
    if (reads != SOAK_COUNT_LINES || writes != SOAK_COUNT_LINES
        || hits + misses > 2 * SOAK_COUNT_LINES || hits + misses < 2 * SOAK_COUNT_LINES - buffered)
      fail($sformatf({"%s %s: %0d reads and %0d zero writes counted as %0d reads, %0d writes,",
                      " %0d hits and %0d misses, expected %0d to %0d lookups"}, soak_cfg.name,
                     label, SOAK_COUNT_LINES, SOAK_COUNT_LINES, reads, writes, hits, misses,
                     2 * SOAK_COUNT_LINES - buffered, 2 * SOAK_COUNT_LINES));
    $display("%s", $sformatf({"%s %s at %0d: %0d free chunks, %0d held, %0d records, %0d",
                              " lookups, %0d reads that may have made none"}, soak_cfg.name,
                             label, cycle, free, used, records, hits + misses, buffered));
  endtask

  // Two lines of one burst: the first granule of A is made uncorrectable and
  // B is partly rewritten with its own bytes, so the rewrite of the burst
  // writes A poisoned and sets its mark (Interface 4.8). B reads back and the
  // stored descriptor shows the mark of A after a flush. A read of A and a
  // partial write of it answer SLVERR, and A stays marked. A full write of A
  // then clears the mark, which the next flush shows. With keep set, the last
  // line is left marked for the traffic that follows. Called at a quiet point.
  task automatic soak_plant_poison(int count, bit keep = 1'b0);
    mcc_pkg::desc_t desc;
    bit [30:0]      burst;
    bit [30:0]      desc_burst;
    bit [33:0]      line_a, line_b;
    int unsigned    segment;
    int             first, second;
    bit [1:0]       resp;
    bit [511:0]     data;
    soak_line_t     entry;
    int             planted = 0;
    flush_block();
    for (int attempt = 0; attempt < 400 && planted < count; attempt++) begin
      segment = soak_segment();
      desc = image_desc(29'(segment));
      first = -1;
      second = -1;
      for (int a = 0; a < 32 && second < 0; a++) begin
        if (desc.code[a] == 0 || !soak_get({30'(segment), 5'(a)}).valid
            || soak_get({30'(segment), 5'(a)}).marked)
          continue;
        for (int b = 0; b < 32; b++) begin
          if (b == a || desc.code[b] == 0 || desc.offset[a][7:3] != desc.offset[b][7:3]) continue;
          if (!soak_get({30'(segment), 5'(b)}).valid || soak_get({30'(segment), 5'(b)}).marked)
            continue;
          first = a;
          second = b;
          break;
        end
      end
      if (second < 0) continue;
      line_a     = {30'(segment), 5'(first)};
      line_b     = {30'(segment), 5'(second)};
      burst      = {desc.chunk[desc.offset[first][7:6]], desc.offset[first][5:3]};
      desc_burst = DESC_BASE[36:6] + 31'(segment);
      u_dram.add_burst_fault(burst, 1, 2, symbol_pattern(desc.offset[first][2:0], 8'h03), 1'b1, 0);
      u_dram.add_burst_fault(burst, 6, 2, symbol_pattern(desc.offset[first][2:0], 8'h03), 1'b1, 0);
      write_wait({line_b, 6'd0}, soak_get(line_b).data, rand64() | 64'h1, resp);
      if (resp != RESP_OKAY)
        fail($sformatf("%s: rewrite of line %010x beside uncorrectable line %010x answered %0d",
                       soak_cfg.name, {line_b, 6'd0}, {line_a, 6'd0}, resp));
      u_dram.clear_faults();
      flush_block();
      if (!u_dram.peek_data(desc_burst)[473 + first])
        fail($sformatf("%s: line %010x not marked poisoned after the rewrite of burst %08x",
                       soak_cfg.name, {line_a, 6'd0}, burst));
      read_wait({line_b, 6'd0}, data, resp);
      if (resp != RESP_OKAY || data != soak_get(line_b).data)
        fail($sformatf("%s: line %010x beside poisoned line %010x answered %0d or changed",
                       soak_cfg.name, {line_b, 6'd0}, {line_a, 6'd0}, resp));
      read_wait({line_a, 6'd0}, data, resp);
      if (resp != RESP_SLVERR)
        fail($sformatf("%s: read of poisoned line %010x answered %0d, expected SLVERR",
                       soak_cfg.name, {line_a, 6'd0}, resp));
      if (resp == RESP_SLVERR) soak_poison_reads++;
      write_wait({line_a, 6'd0}, soak_data(), rand64() & ~64'h1, resp);
      if (resp != RESP_SLVERR)
        fail($sformatf("%s: partial write of poisoned line %010x answered %0d, expected SLVERR",
                       soak_cfg.name, {line_a, 6'd0}, resp));
      note($sformatf("SOAKPOISON %0d %010x %010x %08x", cycle, {line_a, 6'd0}, {line_b, 6'd0},
                     burst));
      planted++;
      soak_planted++;
      if (keep && planted == count) begin
        entry.valid  = 1'b1;
        entry.marked = 1'b1;
        entry.data   = '0;
        soak_shadow[line_a] = entry;
        soak_gen[line_a] = soak_gen_of(line_a) + 1;
        flush_block();
        if (!u_dram.peek_data(desc_burst)[473 + first])
          fail($sformatf("%s: line %010x lost its mark after a refused partial write",
                         soak_cfg.name, {line_a, 6'd0}));
        break;
      end
      entry.valid  = 1'b1;
      entry.marked = 1'b0;
      entry.data   = soak_data();
      write_wait({line_a, 6'd0}, entry.data, '1, resp);
      if (resp != RESP_OKAY)
        fail($sformatf("%s: full write of poisoned line %010x answered %0d", soak_cfg.name,
                       {line_a, 6'd0}, resp));
      soak_shadow[line_a] = entry;
      soak_gen[line_a] = soak_gen_of(line_a) + 1;
      flush_block();
      if (u_dram.peek_data(desc_burst)[473 + first])
        fail($sformatf("%s: line %010x still marked poisoned after a full write", soak_cfg.name,
                       {line_a, 6'd0}));
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic soak_run(int count);
    soak_stop = 1'b0;
    fork
      soak_commands();
      soak_registers();
      begin
        // commands and register reads go on until the last response
        soak_traffic(count);
        while (u_host.outstanding() != 0 || u_host.w_queue.size() != 0) @(posedge clk);
        soak_stop = 1'b1;
      end
    join
  endtask

  // Phase 0: plain traffic with recompaction. 1: scrub and recompaction with
  // heavy back-pressure, then poison. 2: faults of one device under a CORR_LIMIT
  // that is never reached. 3: one device reaches CORR_LIMIT, then a second one
  // errs in erasure mode, then init runs again. 4: slow reads
  // with recompaction and scrub, then poison in erasure mode.
  task automatic t_soak(soak_cfg_t cfg);
    bit [31:0] value, failed_lo, failed_hi;
    soak_cfg = cfg;
    init_block(cfg.capacity, cfg.chunks);
    fork
      soak_watch();
      soak_dealloc_watch();
    join_none
    for (int phase = 0; phase < SOAK_PHASES; phase++) begin
      note($sformatf("SOAKPHASE %0d %0d", cycle, phase));
      $display("%s: phase %0d at cycle %0d", cfg.name, phase, cycle);
      u_lite.wr(REG_RECOMP_THRESHOLD, $urandom_range(24, 4));
      u_lite.wr(REG_SCRUB_INTERVAL, $urandom_range(256, 16));
      if (phase == 2)
        set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
      else if (phase == 0)
        set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_RECOMP_EN_LSB));
      else
        set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));
      soak_pressure(phase);
      if (phase >= 1) soak_delays(cfg.slow || phase == 4 ? 40 : 10);
      if (phase == 2) begin
        u_lite.wr(REG_CORR_LIMIT, 16'hffff);
        soak_failed_device = $urandom_range(9);
        soak_devices_hit[soak_failed_device] = 1'b1;
        for (int place = 0; place < 4; place++)
          u_dram.add_fault(1'(place / 2), 1'(place % 2), soak_failed_device, $urandom_range(2),
                           1'b1, 0, 1'b1, '0);
        soak_faults_on = 1'b1;
      end
      if (phase == 3) begin
        soak_failed_device = 3;
        soak_devices_hit[3] = 1'b1;
        u_lite.wr(REG_CORR_LIMIT, 12);
        for (int place = 0; place < 4; place++)
          u_dram.add_fault(1'(place / 2), 1'(place % 2), 3, 0, 1'b1, 0, 1'b1, '0);
        soak_faults_on = 1'b1;
      end
      soak_run(cfg.ops);
      soak_quiet($sformatf("after phase %0d", phase));
      if (phase == 2) begin
        u_dram.clear_faults();
        soak_faults_on = 1'b0;
        read_reg(REG_FAILED_LO, failed_lo);
        read_reg(REG_FAILED_HI, failed_hi);
        if (failed_lo != 0 || failed_hi != 0)
          fail($sformatf("%s: FAILED %02x%08x under a CORR_LIMIT of 65535", cfg.name,
                         failed_hi[7:0], failed_lo));
      end
      if (phase == 3) begin
        // a second device in erasure mode is detected, never corrected
        for (int place = 0; place < 4; place++)
          u_dram.add_fault(1'(place / 2), 1'(place % 2), 7, 2, 1'b0, 20, 1'b1, '0);
        soak_devices_hit[7] = 1'b1;
        soak_multi = 1'b1;
        soak_doubt = 1'b1;
        set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB) | (1 << CTRL_RECOMP_EN_LSB));
        soak_run(cfg.ops / 4);
        set_ctrl(1 << CTRL_ENABLE_LSB);
        u_dram.clear_faults();
        soak_faults_on = 1'b0;
        soak_multi = 1'b0;
        // bad descriptors and marks of that part end with a new init
        soak_quiet("after the second device");
        init_block(cfg.capacity, cfg.chunks);
        soak_shadow.delete();
        soak_touched.delete();
        soak_doubt = 1'b0;
      end
      if (phase == 1 || phase == 4) soak_plant_poison(3, phase == 1);
    end

    // the only failed device is the one that reached the limit
    read_reg(REG_FAILED_LO, failed_lo);
    read_reg(REG_FAILED_HI, failed_hi);
    for (int device = 0; device < 40; device++) begin
      value = device < 32 ? 32'(failed_lo[device]) : 32'(failed_hi[device - 32]);
      if (value[0] && device % 10 != 3)
        fail($sformatf("%s: device %0d marked failed with no fault", cfg.name, device));
      read_reg(REG_DEV_CORR + 12'(4 * device), value);
      // a device without a fault counts nothing (Interface specification,
      // section 4.9: only a live codeword's error names the device counted)
      if (value != 0 && !soak_devices_hit[device % 10])
        fail($sformatf("%s: %0d corrections counted on device %0d, which had no fault", cfg.name,
                       value, device));
    end
    if (failed_lo == 0 && failed_hi == 0)
      fail($sformatf("%s: no device reached a CORR_LIMIT of 12", cfg.name));

    // every segment touched is read back whole
    set_ctrl((1 << CTRL_ENABLE_LSB) | (1 << CTRL_SCRUB_EN_LSB));
    begin
      int unsigned segments[$];
      foreach (soak_touched[segment]) segments.push_back(segment);
      segments.shuffle();
      foreach (segments[i]) begin
        if (i == SOAK_READBACK) break;
        soak_track(u_host.read(8'(i), {29'(segments[i]), 11'd0}, 8'd31, 3'd6, BURST_INCR));
        while (u_host.outstanding() > cfg.max_open) @(posedge clk);
      end
    end
    soak_quiet("at the end");
    $display("%s", $sformatf({"%s: %0d read lines and %0d writes checked against the shadow,",
                              " %0d mismatches, %0d flushes, %0d deallocates, %0d lines",
                              " poisoned and %0d read SLVERR, %0d register samples"}, cfg.name,
                             soak_checked_reads, soak_checked_writes, soak_mismatches,
                             soak_flushes, soak_deallocs, soak_planted, soak_poison_reads,
                             soak_reg_reads));
    $display("%s: %0d deallocates taken, %0d reads across one answered zero", cfg.name,
             soak_dealloc_cmds.size(), soak_dealloc_zero_reads);
    note($sformatf("SOAK %0d %0d %0d %0d %0d %0d %0d", cycle, soak_checked_reads,
                   soak_checked_writes, soak_mismatches, soak_flushes, soak_deallocs,
                   soak_planted));
    if (soak_checked_reads == 0) fail($sformatf("%s: no read was checked", cfg.name));
    if (soak_planted == 0) fail($sformatf("%s: no line was poisoned", cfg.name));
    if (soak_poison_reads == 0) fail($sformatf("%s: no poisoned line was read", cfg.name));
  endtask

  // ==========================================================================
  // Short cases found by the soak runs
  // ==========================================================================

  // A poisoned line that is rewritten whole moves to the tail and leaves its
  // poisoned codeword in its old burst. A single-device fault on that burst
  // must still be corrected for the line beside it (requirement: every
  // single-device fault is corrected). Recompaction stays off, so the
  // reference model follows every placement.
  task automatic t_soak_hole_poison();
    bit [511:0] line_a, line_b, data;
    bit [1:0]   resp;
    bit [30:0]  burst_a, burst_b, burst_moved;
    int         gran_a, gran_b, code;
    soak_cfg.name = "soak_hole_poison";
    init_block(16, 64);
    u_lite.wr(REG_CORR_LIMIT, 16'hffff);
    line_a = make_line(2);
    line_b = make_line(4);
    write_wait(40'h800, line_a, '1, resp);
    write_wait(40'h840, line_b, '1, resp);
    flush_block();
    burst_a = image_burst(40'h800, gran_a, code);
    burst_b = image_burst(40'h840, gran_b, code);
    if (burst_a != burst_b) begin
      fail($sformatf("set-up: lines 0 and 1 of segment 1 in bursts %08x and %08x", burst_a,
                     burst_b));
      return;
    end
    // line 0 written poisoned by the rewrite of line 1
    u_dram.add_burst_fault(burst_a, 1, 2, symbol_pattern(gran_a, 8'h03), 1'b1, 0);
    u_dram.add_burst_fault(burst_a, 6, 2, symbol_pattern(gran_a, 8'h03), 1'b1, 0);
    write_wait(40'h840, line_b, 64'h0000_0000_0000_00f0, resp);
    if (resp != RESP_OKAY) fail($sformatf("rewrite of line 1 answered %0d", resp));
    u_dram.clear_faults();
    flush_block();
    if (!u_dram.peek_data(DESC_BASE[36:6] + 31'd1)[473])
      fail("line 0 not marked poisoned after the rewrite of its burst");
    // a raw line 0 goes to the tail, its old granule stays poisoned
    line_a = make_line(7);
    write_wait(40'h800, line_a, '1, resp);
    if (resp != RESP_OKAY) fail($sformatf("full write of line 0 answered %0d", resp));
    flush_block();
    burst_moved = image_burst(40'h800, gran_a, code);
    if (burst_moved == burst_b) fail("line 0 did not move out of the burst of line 1");
    note($sformatf("HOLEPOISON %0d %08x %08x", cycle, burst_b, burst_moved));
    // one device of the burst of line 1 fails for every read
    u_dram.add_burst_fault(burst_b, 2, 0, 64'h0123_4567_89ab_cdef, 1'b1, 0);
    read_wait(40'h840, data, resp);
    if (resp != RESP_OKAY || data != line_b)
      fail($sformatf({"line 1 beside a poisoned hole answered %0d with a single-device fault,",
                      " expected OKAY and its data"}, resp));
    read_wait(40'h800, data, resp);
    if (resp != RESP_OKAY || data != line_a) fail($sformatf("line 0 answered %0d", resp));
    u_dram.clear_faults();
    read_wait(40'h840, data, resp);
    if (resp != RESP_OKAY || data != line_b)
      fail($sformatf("line 1 answered %0d once the fault was cleared", resp));
  endtask

  // Interface 5.6: each read and each full-line write is one host operation
  // and makes one first descriptor lookup, which counts as a hit or a miss,
  // except a read that takes its line from the write buffer (sections 3.3,
  // 3.4 and 5.6). That is a read that enters behind a write to its line
  // before the write's B is queued, also once the write has completed. The
  // line first holds a raw line unlike the write's, so the read's data tells
  // whether it entered before or after the write. The ports bound the rest.
  // The read enters no earlier than its AR and before its first R. The B is
  // queued a cycle or more before its handshake, and after the write has
  // completed, so for a raw line after the downstream B of its storage burst.
  // The host applies no back-pressure here. The outcomes allowed are listed
  // in the following table, and each trial must count one of them.
  //
  //   read's data      port cycles                            lookups in all
  //   earlier line     any                                    2
  //   written line     raw line, first R <= first DRAM B + 1  1
  //   written line     AR + 1 >= write's B                    2
  //   written line     otherwise                              1 or 2
  //
  // The sweep covers raw and zero lines with the DRAM write slow, and a read
  // issued first is the control. Reads behind a write with and without a
  // lookup, and trials of both fixed outcomes behind a write, must be
  // reached.
  task automatic t_soak_count_forward();
    bit [31:0]       reads, writes, hits, misses;
    bit [39:0]       addr;
    bit [511:0]      earlier, written;
    bit [1:0]        resp;
    bit              zero, write_first, entered_after;
    int              gap, trial, low, high, from_buffer, looked_up, must_buffer, must_look;
    longint unsigned stored;
    string           rule;
    mcc_axi_txn      write, read;
    soak_cfg.name = "soak_count_forward";
    init_block(16, 64);
    u_dram.slow_writes(200);
    u_dram.track_returns = 1'b1;
    for (trial = 0; trial < 48; trial++) begin
      addr        = {29'(trial % 4), 5'(trial % 32), 6'd0};
      write_first = trial % 3 != 2;
      zero        = trial % 3 == 1;
      gap         = trial / 3;
      earlier     = make_line(7);
      written     = zero ? '0 : make_line(7);
      write_wait(addr, earlier, '1, resp);
      if (resp != RESP_OKAY || earlier == written)
        fail($sformatf("trial %0d: set-up write answered %0d or equals the trial's", trial, resp));
      u_lite.wr(REG_STAT_CLEAR, 1);
      repeat (4) @(posedge clk);
      u_dram.acks.delete();
      if (write_first) begin
        write = write_line(8'h1, addr, written);
        repeat (gap) @(posedge clk);
        read  = read_line(8'h2, addr);
      end else begin
        read  = read_line(8'h2, addr);
        repeat (gap) @(posedge clk);
        write = write_line(8'h1, addr, written);
      end
      wait_all();
      read_reg(SOAK_REG_STAT_READS, reads);
      read_reg(SOAK_REG_STAT_WRITES, writes);
      read_reg(REG_STAT_DESC_HITS, hits);
      read_reg(REG_STAT_DESC_MISSES, misses);
      // earliest downstream B of the trial, no later than the storage burst's
      stored = '1;
      foreach (u_dram.acks[burst])
        foreach (u_dram.acks[burst][i])
          if (u_dram.acks[burst][i] < stored) stored = u_dram.acks[burst][i];
      if (read.resp[0] != RESP_OKAY || (read.data[0] != earlier && read.data[0] != written))
        fail($sformatf("trial %0d: read answered %0d with data of neither write", trial,
                       read.resp[0]));
      entered_after = read.data[0] == written;
      if (!entered_after) begin
        rule = "entered before the write";
        low  = 2;
        high = 2;
      end else if (!zero && read.t_first <= stored + 1) begin
        rule = "entered before the write completed";
        low  = 1;
        high = 1;
        must_buffer++;
      end else if (read.t_addr + 1 >= write.t_done) begin
        rule = "entered after the B was queued";
        low  = 2;
        high = 2;
        must_look++;
      end else begin
        rule = "entered near the B, either outcome";
        low  = 1;
        high = 2;
      end
      $display("%s", $sformatf({"soak_count_forward: trial %0d (%s first, %s line, gap %0d): read",
                                " AR %0d first R %0d, write AW %0d B %0d, first downstream B %s:",
                                " %0d reads, %0d writes, %0d hits, %0d misses, read %s"}, trial,
                               write_first ? "write" : "read", zero ? "zero" : "raw", gap,
                               read.t_addr, read.t_first, write.t_addr, write.t_done,
                               stored == '1 ? "none" : $sformatf("%0d", stored), reads, writes,
                               hits, misses, rule));
      if (entered_after && hits + misses == 1) from_buffer++;
      if (entered_after && hits + misses == 2) looked_up++;
      if (reads != 1 || writes != 1 || hits + misses < low || hits + misses > high)
        fail($sformatf({"trial %0d, %s first, %s line %010x, gap %0d: %0d reads, %0d writes, %0d",
                        " hits and %0d misses counted, expected 1, 1 and %0d to %0d lookups",
                        " (read %s)"}, trial, write_first ? "write" : "read",
                       zero ? "zero" : "raw", addr, gap, reads, writes, hits, misses, low, high,
                       rule));
    end
    u_dram.track_returns = 1'b0;
    u_dram.slow_writes(20);
    $display("%s", $sformatf({"soak_count_forward: reads behind a write, %0d with no lookup and",
                              " %0d with one; %0d bound to none and %0d bound to one"},
                             from_buffer, looked_up, must_buffer, must_look));
    if (from_buffer == 0 || looked_up == 0 || must_buffer == 0 || must_look == 0)
      fail($sformatf({"reach: reads behind a write, %0d with no lookup, %0d with one, %0d bound",
                      " to none and %0d bound to one"}, from_buffer, looked_up, must_buffer,
                     must_look));
  endtask
