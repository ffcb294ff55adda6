// ============================================================================
// tb_host_port.sv : host port burst split and response order testbench
// ============================================================================

module tb_host_port;
  import mcc_pkg::*;

  localparam int TRACKERS = 8;
  localparam int HSLOT_W = $clog2(TRACKERS);
  localparam int BURSTS = 400;
  localparam int IDS_USED = 4;
  localparam int CAPACITY = 6;  // segments, while the traffic reaches segment 7
  localparam int PRE_INIT = 12;  // bursts issued before init completes
  localparam int WATCHDOG = 200000;
  localparam int WRITE_CAP = TRACKERS / 2;  // below the pool's 3/4, so reads meet held writes

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                        awvalid;
  logic                        awready;
  logic      [  HOST_ID_W-1:0] awid;
  logic      [HOST_ADDR_W-1:0] awaddr;
  logic      [            7:0] awlen;
  logic      [            2:0] awsize;
  logic      [            1:0] awburst;
  logic                        wvalid;
  logic                        wready;
  logic      [HOST_DATA_W-1:0] wdata;
  logic      [HOST_STRB_W-1:0] wstrb;
  logic                        wlast;
  logic                        bvalid;
  logic                        bready;
  logic      [  HOST_ID_W-1:0] bid;
  logic      [            1:0] bresp;
  logic                        arvalid;
  logic                        arready;
  logic      [  HOST_ID_W-1:0] arid;
  logic      [HOST_ADDR_W-1:0] araddr;
  logic      [            7:0] arlen;
  logic      [            2:0] arsize;
  logic      [            1:0] arburst;
  logic                        rvalid;
  logic                        rready;
  logic      [  HOST_ID_W-1:0] rid;
  logic      [HOST_DATA_W-1:0] rdata;
  logic      [            1:0] rresp;
  logic                        rlast;

  logic                        req_valid;
  logic                        req_ready;
  host_req_t                   req;
  logic      [HOST_DATA_W-1:0] req_wdata;
  logic      [HOST_STRB_W-1:0] req_wstrb;
  logic      [    HSLOT_W-1:0] alloc_slot;
  logic                        write_ok;
  logic                        ready_base;
  logic                        ret_valid;
  logic      [    HSLOT_W-1:0] ret_slot;
  logic      [HOST_DATA_W-1:0] ret_data;
  logic      [            1:0] ret_resp;
  logic                        ret_to_host;
  logic                        mrg_rd_valid;
  logic                        mrg_rd_ready;
  logic      [    HSLOT_W-1:0] mrg_rd_slot;
  logic                        mrg_rd_data_valid;
  logic      [HOST_DATA_W-1:0] mrg_rd_data;
  logic                        wdone_valid;
  logic      [    HSLOT_W-1:0] wdone_slot;
  logic      [            1:0] wdone_resp;
  logic                        rsent_valid;
  logic      [    HSLOT_W-1:0] rsent_slot;
  logic                        hold;
  logic                        init_done;

  mcc_host_port #(
      .TRACKERS(TRACKERS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_awvalid          (awvalid),
      .o_awready          (awready),
      .i_awid             (awid),
      .i_awaddr           (awaddr),
      .i_awlen            (awlen),
      .i_awsize           (awsize),
      .i_awburst          (awburst),
      .i_wvalid           (wvalid),
      .o_wready           (wready),
      .i_wdata            (wdata),
      .i_wstrb            (wstrb),
      .i_wlast            (wlast),
      .o_bvalid           (bvalid),
      .i_bready           (bready),
      .o_bid              (bid),
      .o_bresp            (bresp),
      .i_arvalid          (arvalid),
      .o_arready          (arready),
      .i_arid             (arid),
      .i_araddr           (araddr),
      .i_arlen            (arlen),
      .i_arsize           (arsize),
      .i_arburst          (arburst),
      .o_rvalid           (rvalid),
      .i_rready           (rready),
      .o_rid              (rid),
      .o_rdata            (rdata),
      .o_rresp            (rresp),
      .o_rlast            (rlast),
      .o_req_valid        (req_valid),
      .i_read_ready       (req_ready),
      .i_write_ready      (req_ready),
      .o_req              (req),
      .o_req_wdata        (req_wdata),
      .o_req_wstrb        (req_wstrb),
      .i_alloc_slot       (alloc_slot),
      .i_write_ok         (write_ok),
      .i_ret_valid        (ret_valid),
      .i_ret_slot         (ret_slot),
      .i_ret_data         (ret_data),
      .i_ret_resp         (ret_resp),
      .i_ret_to_host      (ret_to_host),
      .i_land_valid       (1'b0),
      .i_land_slot        ('0),
      .i_land_data        ('0),
      .i_mrg_rd_valid     (mrg_rd_valid),
      .o_mrg_rd_ready     (mrg_rd_ready),
      .i_mrg_rd_slot      (mrg_rd_slot),
      .o_mrg_rd_data_valid(mrg_rd_data_valid),
      .o_mrg_rd_data      (mrg_rd_data),
      .i_wdone_valid      (wdone_valid),
      .i_wdone_slot       (wdone_slot),
      .i_wdone_resp       (wdone_resp),
      .o_rsent_valid      (rsent_valid),
      .o_rsent_slot       (rsent_slot),
      .i_hold             (hold),
      .i_init_done        (init_done),
      .i_capacity         (SEG_W'(CAPACITY))
  );

  // ==========================================================================
  // Reference: AXI beat addresses grouped into lines
  // ==========================================================================

  typedef struct {
    logic                   write;
    logic [HOST_ID_W-1:0]   id;
    logic [HOST_ADDR_W-1:0] addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
    int                     lines;
  } burst_t;

  typedef struct {
    logic [LINE_ADDR_W-1:0] line_addr;
    int                     beats;
    logic                   last;
    logic [HOST_DATA_W-1:0] data;       // writes: merged bytes
    logic [HOST_STRB_W-1:0] strb;
    int                     burst_idx;
  } line_t;

  burst_t                   bursts      [BURSTS];
  logic   [HOST_DATA_W-1:0] beat_data   [BURSTS] [$];
  logic   [HOST_STRB_W-1:0] beat_strb   [BURSTS] [$];
  line_t                    exp_rd_lines[     $];
  line_t                    exp_wr_lines[     $];

  // Address of beat n as the AXI specification defines it
  function automatic logic [HOST_ADDR_W-1:0] beat_addr(input burst_t b, input int n);
    longint bytes;
    longint aligned;
    longint container;
    longint low;
    longint a;
    bytes   = longint'(1) << b.size;
    aligned = (longint'(b.addr) / bytes) * bytes;
    case (b.burst)
      2'b00: a = b.addr;
      2'b01: a = (n == 0) ? longint'(b.addr) : aligned + n * bytes;
      default: begin
        container = bytes * (longint'(b.len) + 1);
        low       = (longint'(b.addr) / container) * container;
        a         = longint'(b.addr) + n * bytes;
        if (a >= low + container) begin
          a = a - container;
        end
      end
    endcase
    return HOST_ADDR_W'(a);
  endfunction

  // Byte lanes a beat may drive
  function automatic logic [HOST_STRB_W-1:0] beat_lanes(input burst_t b, input int n);
    logic [HOST_ADDR_W-1:0] a;
    int                     bytes;
    int                     first;
    int                     start;
    logic [HOST_STRB_W-1:0] lanes;
    a     = beat_addr(b, n);
    bytes = 1 << b.size;
    start = (int'(a[5:0]) / bytes) * bytes;
    first = int'(a[5:0]);
    lanes = '0;
    for (int i = start; i < start + bytes; i++) begin
      if (i >= first) begin
        lanes[i] = 1'b1;
      end
    end
    return lanes;
  endfunction

  function automatic logic [HOST_DATA_W-1:0] random_line();
    logic [HOST_DATA_W-1:0] v;
    for (int i = 0; i < HOST_DATA_W / 32; i++) begin
      v[32*i+:32] = $urandom;
    end
    return v;
  endfunction

  task automatic build_lines(input int idx);
    burst_t                   b;
    line_t                    cur;
    logic   [HOST_ADDR_W-1:0] a;
    int                       count;
    b     = bursts[idx];
    count = 0;
    cur   = '{line_addr: '0, beats: 0, last: 1'b0, data: '0, strb: '0, burst_idx: idx};
    for (int n = 0; n <= int'(b.len); n++) begin
      a = beat_addr(b, n);
      if (cur.beats != 0 && a[HOST_ADDR_W-1:6] != cur.line_addr) begin
        if (b.write) exp_wr_lines.push_back(cur);
        else exp_rd_lines.push_back(cur);
        count++;
        cur = '{line_addr: '0, beats: 0, last: 1'b0, data: '0, strb: '0, burst_idx: idx};
      end
      cur.line_addr = a[HOST_ADDR_W-1:6];
      cur.beats++;
      if (b.write) begin
        for (int i = 0; i < HOST_STRB_W; i++) begin
          if (beat_strb[idx][n][i]) begin
            cur.data[8*i+:8] = beat_data[idx][n][8*i+:8];
          end
        end
        cur.strb = cur.strb | beat_strb[idx][n];
      end
    end
    cur.last = 1'b1;
    if (b.write) exp_wr_lines.push_back(cur);
    else exp_rd_lines.push_back(cur);
    bursts[idx].lines = count + 1;
  endtask

  // Random legal bursts over eight segments, with few IDs to force ordering
  task automatic make_bursts();
    burst_t b;
    int     kind;
    int     bytes;
    longint base;
    for (int k = 0; k < BURSTS; k++) begin
      b.write = ($urandom % 2) == 1;
      b.id    = HOST_ID_W'($urandom % IDS_USED);
      kind    = $urandom % 10;
      base    = longint'($urandom % (8 * 2048));
      if (kind < 3) begin
        b.burst = 2'b01;
        b.size  = 3'd6;
        b.len   = 8'($urandom % 6);
        b.addr  = HOST_ADDR_W'(base & ~longint'(63));
      end else if (kind < 6) begin
        b.burst = 2'b01;
        b.size  = 3'($urandom % 7);
        bytes   = 1 << b.size;
        b.len   = 8'($urandom % 24);
        b.addr  = HOST_ADDR_W'(base);
        // Keep the burst inside its 4 KiB page
        if ((base % 4096) + (longint'(b.len) + 1) * bytes > 4096) begin
          b.addr = HOST_ADDR_W'(base - (base % 4096));
        end
      end else if (kind < 8) begin
        b.burst = 2'b10;
        b.size  = 3'($urandom % 7);
        bytes   = 1 << b.size;
        case ($urandom % 4)
          0: b.len = 8'd1;
          1: b.len = 8'd3;
          2: b.len = 8'd7;
          default: b.len = 8'd15;
        endcase
        b.addr = HOST_ADDR_W'((base / bytes) * bytes);
      end else if (kind < 9) begin
        b.burst = 2'b00;
        b.size  = 3'($urandom % 7);
        b.len   = 8'($urandom % 4);
        b.addr  = HOST_ADDR_W'(base);
      end else begin
        // Long burst of full lines
        b.burst = 2'b01;
        b.size  = 3'd6;
        b.len   = 8'(40 + $urandom % 30);
        b.addr  = HOST_ADDR_W'(base & ~longint'(4095));
      end
      bursts[k] = b;
      if (b.write) begin
        for (int n = 0; n <= int'(b.len); n++) begin
          logic [HOST_STRB_W-1:0] lanes;
          lanes = beat_lanes(b, n);
          beat_data[k].push_back(random_line());
          if ($urandom % 3 == 0) begin
            beat_strb[k].push_back(lanes & random_line() [HOST_STRB_W-1:0]);
          end else begin
            beat_strb[k].push_back(lanes);
          end
        end
      end
      build_lines(k);
    end
  endtask

  // ==========================================================================
  // Expected responses
  // ==========================================================================

  typedef struct {
    logic [HOST_DATA_W-1:0] data;
    logic [1:0]             resp;
    int                     beats;
    logic                   last;
  } rline_t;

  rline_t       r_queue            [IDS_USED] [$];
  int           b_queue            [IDS_USED] [$];
  int           lines_done         [  BURSTS];
  logic   [1:0] worst              [  BURSTS];

  // ==========================================================================
  // Host AXI master
  // ==========================================================================

  int           ar_next = 0;
  int           aw_next = 0;
  int           w_burst = 0;
  int           w_beat = 0;
  int           hold_seen_take = 0;

  function automatic int r_pending();
    int count;
    count = 0;
    for (int id = 0; id < IDS_USED; id++) begin
      count += r_queue[id].size();
    end
    return count;
  endfunction

  function automatic int pending_after(input int first);
    int count;
    count = 0;
    for (int k = first; k < BURSTS; k++) begin
      count += bursts[k].lines;
    end
    return count;
  endfunction

  function automatic int next_of(input int from, input logic write);
    for (int k = from; k < BURSTS; k++) begin
      if (bursts[k].write == write) return k;
    end
    return BURSTS;
  endfunction

  logic ar_fire = 1'b0;
  logic mrg_fire = 1'b0;
  logic aw_fire = 1'b0;
  logic w_fire = 1'b0;

  always @(posedge clk) begin
    ar_fire  = rst_n && arvalid && arready;
    aw_fire  = rst_n && awvalid && awready;
    w_fire   = rst_n && wvalid && wready;
    mrg_fire = rst_n && mrg_rd_valid && mrg_rd_ready;
    if (rst_n) begin
      if ((arvalid && arready || awvalid && awready) && hold) begin
        fail("address accepted while held");
      end
      if (arvalid && arready) begin
        ar_next = next_of(ar_next + 1, 1'b0);
      end
      if (awvalid && awready) begin
        // Expected B order follows AW acceptance
        b_queue[int'(awid)].push_back(aw_next);
        lines_done[aw_next] = 0;
        worst[aw_next]      = RESP_OKAY;
        aw_next             = next_of(aw_next + 1, 1'b1);
      end
      if (wvalid && wready) begin
        if (w_beat == int'(bursts[w_burst].len)) begin
          w_burst = next_of(w_burst + 1, 1'b1);
          w_beat  = 0;
        end else begin
          w_beat++;
        end
      end
    end
  end

  // Drive at the falling edge from the current pointers
  always @(negedge clk) begin
    burst_t b;
    if (!rst_n) begin
      arvalid = 1'b0;
      awvalid = 1'b0;
      wvalid  = 1'b0;
    end else begin
      if (!arvalid || ar_fire) begin
        arvalid = (ar_next < BURSTS) && (init_done || ar_next < PRE_INIT) && ($urandom % 4 != 0);
      end
      if (ar_next < BURSTS) begin
        b       = bursts[ar_next];
        arid    = b.id;
        araddr  = b.addr;
        arlen   = b.len;
        arsize  = b.size;
        arburst = b.burst;
      end
      if (!awvalid || aw_fire) begin
        awvalid = (aw_next < BURSTS) && (init_done || aw_next < PRE_INIT) && ($urandom % 4 != 0);
      end
      if (aw_next < BURSTS) begin
        b       = bursts[aw_next];
        awid    = b.id;
        awaddr  = b.addr;
        awlen   = b.len;
        awsize  = b.size;
        awburst = b.burst;
      end
      if (!wvalid || w_fire) begin
        wvalid = (w_burst < BURSTS) && ($urandom % 5 != 0);
      end
      if (w_burst < BURSTS) begin
        wdata = beat_data[w_burst][w_beat];
        wstrb = beat_strb[w_burst][w_beat];
        wlast = (w_beat == int'(bursts[w_burst].len));
      end
      rready = ($urandom % 4 != 0);
      bready = ($urandom % 4 != 0);
    end
  end

  // ==========================================================================
  // Tracker pool model
  // ==========================================================================

  typedef enum int {
    FREE,
    READ_WAIT,
    READ_BACK,
    WRITE_OLD,
    WRITE_MERGE,
    WRITE_WAIT
  } slot_state_e;

  typedef struct {
    slot_state_e            state;
    int                     due;
    logic [HOST_DATA_W-1:0] data;
    logic [1:0]             resp;
    int                     burst_idx;
  } slot_t;

  slot_t               slots              [TRACKERS];
  logic  [HSLOT_W-1:0] next_slot;
  logic                next_any;

  int                  reads_done = 0;
  int                  writes_done = 0;
  int                  merges_checked = 0;

  function automatic logic [1:0] expect_err(input logic [LINE_ADDR_W-1:0] line_addr,
                                            input int burst_idx);
    if (burst_idx < PRE_INIT) return RESP_SLVERR;
    if (line_addr[LINE_ADDR_W-1:LINE_IDX_W] >= SEG_W'(CAPACITY)) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  int cap_cycles = 0;
  int cap_reads = 0;

  // Random free slot offered on every cycle, writes refused at the write cap
  always @(negedge clk) begin
    int free_list[$];
    int writes;
    free_list.delete();
    writes = 0;
    for (int s = 0; s < TRACKERS; s++) begin
      if (slots[s].state == FREE) free_list.push_back(s);
      if (slots[s].state inside {WRITE_OLD, WRITE_MERGE, WRITE_WAIT}) writes++;
    end
    next_any   = free_list.size() != 0;
    next_slot  = next_any ? HSLOT_W'(free_list[$urandom%free_list.size()]) : '0;
    ready_base = rst_n && next_any && ($urandom % 5 != 0);
    write_ok   = writes < WRITE_CAP;
    alloc_slot = next_slot;
  end

  assign req_ready = ready_base && (!req.write || write_ok);

  // Reads taken while a finished write line waits at the cap
  always @(posedge clk) begin
    if (rst_n && req_valid && req.write && !write_ok) begin
      fail($sformatf("write line %h offered at the write cap", req.line_addr));
    end
    if (rst_n && !write_ok && u_dut.wline_valid_r) begin
      cap_cycles++;
      if (req_valid && !req.write && req_ready) cap_reads++;
    end
  end

  // Accept and check line requests
  always @(posedge clk) begin
    line_t exp;
    int    s;
    if (rst_n && req_valid && req_ready) begin
      s = int'(alloc_slot);
      if (req.write) begin
        if (exp_wr_lines.size() == 0) begin
          fail("unexpected write line");
        end else begin
          exp = exp_wr_lines.pop_front();
          if (req.line_addr != exp.line_addr || int'(req.beats) != exp.beats
              || req.last != exp.last || req.id != bursts[exp.burst_idx].id) begin
            fail($sformatf(
                 "write line %h beats %0d last %0b, expected %h %0d %0b",
                 req.line_addr,
                 req.beats,
                 req.last,
                 exp.line_addr,
                 exp.beats,
                 exp.last
                 ));
          end
          if (req_wstrb != exp.strb || req.partial != (exp.strb != '1)) begin
            fail($sformatf("write strobes of line %h", exp.line_addr));
          end
          for (int i = 0; i < HOST_STRB_W; i++) begin
            if (exp.strb[i] && req_wdata[8*i+:8] != exp.data[8*i+:8]) begin
              fail($sformatf("write data byte %0d of line %h", i, exp.line_addr));
              break;
            end
          end
          if (req.err != expect_err(exp.line_addr, exp.burst_idx)) begin
            fail($sformatf("write line %h err %0d", exp.line_addr, req.err));
          end
          slots[s].burst_idx = exp.burst_idx;
          slots[s].resp      = (req.err != RESP_OKAY) ? req.err
                             : (($urandom % 8 == 0) ? RESP_SLVERR : RESP_OKAY);
          slots[s].due = cycle + 2 + $urandom % 30;
          slots[s].data = random_line();
          slots[s].state = (req.partial && req.err == RESP_OKAY) ? WRITE_OLD : WRITE_WAIT;
        end
      end else begin
        if (exp_rd_lines.size() == 0) begin
          fail("unexpected read line");
        end else begin
          exp = exp_rd_lines.pop_front();
          if (req.line_addr != exp.line_addr || int'(req.beats) != exp.beats
              || req.last != exp.last || req.id != bursts[exp.burst_idx].id || req.partial) begin
            fail($sformatf(
                 "read line %h beats %0d last %0b, expected %h %0d %0b",
                 req.line_addr,
                 req.beats,
                 req.last,
                 exp.line_addr,
                 exp.beats,
                 exp.last
                 ));
          end
          if (req.err != expect_err(exp.line_addr, exp.burst_idx)) begin
            fail($sformatf("read line %h err %0d", exp.line_addr, req.err));
          end
          slots[s].burst_idx = exp.burst_idx;
          slots[s].resp      = (req.err != RESP_OKAY) ? req.err
                             : (($urandom % 8 == 0) ? RESP_SLVERR : RESP_OKAY);
          slots[s].data = (req.err != RESP_OKAY) ? '0 : random_line();
          slots[s].due = cycle + 2 + $urandom % 40;
          slots[s].state = READ_WAIT;
          r_queue[int'(req.id)].push_back('{data: slots[s].data, resp: slots[s].resp,
                                          beats: exp.beats, last: exp.last});
        end
      end
    end
  end

  // Returns, old lines, merge reads and write completions
  logic [HSLOT_W-1:0] mrg_expect_slot;
  logic               mrg_wait;

  always @(negedge clk) begin
    int pick;
    ret_valid   = 1'b0;
    wdone_valid = 1'b0;
    pick        = -1;
    if (rst_n) begin
      for (int k = 0; k < TRACKERS; k++) begin
        int s;
        s = (k + cycle) % TRACKERS;
        if (pick < 0 && (slots[s].state == READ_WAIT || slots[s].state == WRITE_OLD)
            && cycle >= slots[s].due && ($urandom % 2 == 0)) begin
          pick = s;
        end
      end
      if (pick >= 0) begin
        ret_valid   = 1'b1;
        ret_slot    = HSLOT_W'(pick);
        ret_data    = slots[pick].data;
        ret_resp    = (slots[pick].state == WRITE_OLD) ? RESP_OKAY : slots[pick].resp;
        ret_to_host = (slots[pick].state == READ_WAIT);
      end
      pick = -1;
      for (int k = 0; k < TRACKERS; k++) begin
        int s;
        s = (k + 3 * cycle) % TRACKERS;
        if (pick < 0 && slots[s].state == WRITE_WAIT && cycle >= slots[s].due
            && ($urandom % 2 == 0)) begin
          pick = s;
        end
      end
      if (pick >= 0) begin
        wdone_valid = 1'b1;
        wdone_slot  = HSLOT_W'(pick);
        wdone_resp  = slots[pick].resp;
      end
      if (!mrg_rd_valid || mrg_fire) begin
        mrg_rd_valid = 1'b0;
        for (int s = 0; s < TRACKERS; s++) begin
          if (!mrg_rd_valid && !mrg_wait && slots[s].state == WRITE_MERGE) begin
            mrg_rd_valid = 1'b1;
            mrg_rd_slot  = HSLOT_W'(s);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ret_valid) begin
        if (slots[int'(ret_slot)].state == READ_WAIT) begin
          slots[int'(ret_slot)].state = READ_BACK;
        end else begin
          slots[int'(ret_slot)].state = WRITE_MERGE;
        end
      end
      if (mrg_rd_valid && mrg_rd_ready) begin
        mrg_wait        <= 1'b1;
        mrg_expect_slot <= mrg_rd_slot;
        slots[int'(mrg_rd_slot)].state = WRITE_WAIT;
        slots[int'(mrg_rd_slot)].due   = cycle + 2 + $urandom % 10;
      end
      if (mrg_rd_data_valid) begin
        mrg_wait <= 1'b0;
        if (mrg_rd_data != slots[int'(mrg_expect_slot)].data) begin
          fail($sformatf("merge read of slot %0d", mrg_expect_slot));
        end
        merges_checked++;
      end else if (mrg_wait) begin
        fail("merge read data did not follow the read");
      end
      if (wdone_valid) begin
        int k;
        k = slots[int'(wdone_slot)].burst_idx;
        lines_done[k]++;
        if (wdone_resp > worst[k]) worst[k] = wdone_resp;
        slots[int'(wdone_slot)].state = FREE;
        writes_done++;
      end
      if (rsent_valid) begin
        if (slots[int'(rsent_slot)].state != READ_BACK) begin
          fail($sformatf("rsent for slot %0d before its line returned", rsent_slot));
        end
        slots[int'(rsent_slot)].state = FREE;
        reads_done++;
      end
    end
  end

  // ==========================================================================
  // R and B checks
  // ==========================================================================

  int r_line_left = 0;
  int r_line_id = 0;
  int b_count = 0;

  always @(posedge clk) begin
    rline_t head;
    int     id;
    int     k;
    if (rst_n && rvalid && rready) begin
      id = int'(rid);
      if (r_line_left != 0 && id != r_line_id) begin
        fail("R beats of another ID inside a line");
      end
      if (id >= IDS_USED || r_queue[id].size() == 0) begin
        fail($sformatf("unexpected R for ID %0d", id));
      end else begin
        head = r_queue[id][0];
        if (r_line_left == 0) begin
          r_line_left = head.beats;
          r_line_id   = id;
        end
        if (rdata != head.data || rresp != head.resp) begin
          fail($sformatf("R data or response for ID %0d", id));
        end
        if (rlast != (r_line_left == 1 && head.last)) begin
          fail($sformatf("RLAST for ID %0d", id));
        end
        r_line_left--;
        if (r_line_left == 0) begin
          void'(r_queue[id].pop_front());
        end
      end
    end
    if (rst_n && bvalid && bready) begin
      id = int'(bid);
      if (id >= IDS_USED || b_queue[id].size() == 0) begin
        fail($sformatf("unexpected B for ID %0d", id));
      end else begin
        k = b_queue[id].pop_front();
        if (lines_done[k] != bursts[k].lines) begin
          fail($sformatf("B for burst %0d after %0d of %0d lines", k, lines_done[k], bursts[k].lines
               ));
        end
        if (bresp != worst[k]) begin
          fail($sformatf("BRESP %0d for burst %0d, expected %0d", bresp, k, worst[k]));
        end
        b_count++;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int writes_total;

  initial begin
    for (int s = 0; s < TRACKERS; s++) begin
      slots[s].state = FREE;
    end
    arvalid      = 1'b0;
    awvalid      = 1'b0;
    wvalid       = 1'b0;
    rready       = 1'b0;
    bready       = 1'b0;
    hold         = 1'b0;
    init_done    = 1'b0;
    mrg_rd_valid = 1'b0;
    mrg_wait     = 1'b0;
    ret_valid    = 1'b0;
    wdone_valid  = 1'b0;
    make_bursts();
    ar_next = next_of(0, 1'b0);
    aw_next = next_of(0, 1'b1);
    w_burst = aw_next;
    writes_total = 0;
    for (int k = 0; k < BURSTS; k++) begin
      if (bursts[k].write) writes_total++;
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Hold in stretches while traffic runs
    fork
      begin
        // Init completes once every line of the early bursts has been handed over
        while (!(ar_next >= PRE_INIT && aw_next >= PRE_INIT && w_burst >= PRE_INIT
                 && exp_rd_lines.size() + exp_wr_lines.size() == pending_after(
            PRE_INIT
        ))) begin
          @(posedge clk);
        end
        @(negedge clk);
        init_done = 1'b1;
      end
      begin
        repeat (20) begin
          repeat (100 + $urandom % 200) @(posedge clk);
          @(negedge clk);
          hold = 1'b1;
          repeat (10 + $urandom % 40) @(posedge clk);
          @(negedge clk);
          hold = 1'b0;
        end
      end
    join_none

    while (!(ar_next >= BURSTS && w_burst >= BURSTS && b_count == writes_total
             && exp_rd_lines.size() == 0 && r_pending() == 0)) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    for (int id = 0; id < IDS_USED; id++) begin
      if (r_queue[id].size() != 0) begin
        fail($sformatf("%0d R lines of ID %0d never sent", r_queue[id].size(), id));
      end
    end
    $display("host port: %0d bursts, %0d read lines, %0d write lines, %0d merge reads", BURSTS,
             reads_done, writes_done, merges_checked);
    $display("host port: %0d cycles with a write line held at the cap, %0d reads taken in them",
             cap_cycles, cap_reads);
    if (merges_checked == 0) begin
      fail("no merge read was exercised");
    end
    if (cap_reads == 0) begin
      fail("no read passed a write line held at the cap");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog: ar %0d aw %0d w %0d b %0d/%0d)", ar_next, aw_next, w_burst,
             b_count, writes_total);
    $fatal(1, "watchdog expired");
  end

endmodule
