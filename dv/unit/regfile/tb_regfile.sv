// ============================================================================
// tb_regfile.sv : register file, error log and interrupt testbench
// ============================================================================

module tb_regfile;
  import mcc_pkg::*;

  localparam int ERR_SOURCES = 5;
  localparam int WATCHDOG = 50000;

  // Offsets and reset values as the register map gives them
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_OCCUPANCY = 12'h00C;
  localparam logic [11:0] A_FREE_CHUNKS = 12'h010;
  localparam logic [11:0] A_CAPACITY = 12'h014;
  localparam logic [11:0] A_DESC_BASE_LO = 12'h018;
  localparam logic [11:0] A_DESC_BASE_HI = 12'h01C;
  localparam logic [11:0] A_STACK_BASE_LO = 12'h020;
  localparam logic [11:0] A_STACK_BASE_HI = 12'h024;
  localparam logic [11:0] A_CHUNK_FIRST = 12'h028;
  localparam logic [11:0] A_CHUNK_LAST = 12'h02C;
  localparam logic [11:0] A_DEALLOC_FIRST = 12'h030;
  localparam logic [11:0] A_DEALLOC_COUNT = 12'h034;
  localparam logic [11:0] A_SCRUB_INTERVAL = 12'h038;
  localparam logic [11:0] A_RECOMP_THRESHOLD = 12'h03C;
  localparam logic [11:0] A_RH_THRESHOLD = 12'h040;
  localparam logic [11:0] A_RH_CLEAR = 12'h044;
  localparam logic [11:0] A_TRC = 12'h048;
  localparam logic [11:0] A_CORR_LIMIT = 12'h04C;
  localparam logic [11:0] A_FAILED_LO = 12'h050;
  localparam logic [11:0] A_FAILED_HI = 12'h054;
  localparam logic [11:0] A_IRQ_STATUS = 12'h060;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h064;
  localparam logic [11:0] A_LOG_STATUS = 12'h070;
  localparam logic [11:0] A_LOG_TYPE = 12'h074;
  localparam logic [11:0] A_LOG_HOST_LO = 12'h078;
  localparam logic [11:0] A_LOG_HOST_HI = 12'h07C;
  localparam logic [11:0] A_LOG_DRAM_LO = 12'h080;
  localparam logic [11:0] A_LOG_DRAM_HI = 12'h084;
  localparam logic [11:0] A_LOG_SYNDROME = 12'h088;
  localparam logic [11:0] A_LOG_POP = 12'h08C;
  localparam logic [11:0] A_STAT_READS = 12'h100;
  localparam logic [11:0] A_STAT_CLEAR = 12'h13C;
  localparam logic [11:0] A_DEV_CORR = 12'h200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                               awvalid;
  logic                               awready;
  logic     [  LITE_ADDR_W-1:0]       awaddr;
  logic                               wvalid;
  logic                               wready;
  logic     [  LITE_DATA_W-1:0]       wdata;
  logic     [LITE_DATA_W/8-1:0]       wstrb;
  logic                               bvalid;
  logic                               bready;
  logic     [              1:0]       bresp;
  logic                               arvalid;
  logic                               arready;
  logic     [  LITE_ADDR_W-1:0]       araddr;
  logic                               rvalid;
  logic                               rready;
  logic     [  LITE_DATA_W-1:0]       rdata;
  logic     [              1:0]       rresp;
  cfg_t                               cfg;
  cmd_t                               cmd;
  status_t                            status;
  stat_ev_t                           stat_ev;
  logic     [  ALL_DEVICES-1:0][15:0] dev_count;
  logic     [  IRQ_SOURCES-1:0]       irq_ev;
  logic                               cmd_refused;
  logic     [  ERR_SOURCES-1:0]       err_valid;
  logic     [  ERR_SOURCES-1:0]       err_ready;
  err_rec_t [  ERR_SOURCES-1:0]       err_rec;
  logic     [  ERR_SOURCES-1:0]       err_lost;
  logic                               fail_valid;
  err_rec_t                           fail_rec;
  logic                               irq;

  mcc_regfile #(
      .ERR_SOURCES(ERR_SOURCES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_awvalid    (awvalid),
      .o_awready    (awready),
      .i_awaddr     (awaddr),
      .i_wvalid     (wvalid),
      .o_wready     (wready),
      .i_wdata      (wdata),
      .i_wstrb      (wstrb),
      .o_bvalid     (bvalid),
      .i_bready     (bready),
      .o_bresp      (bresp),
      .i_arvalid    (arvalid),
      .o_arready    (arready),
      .i_araddr     (araddr),
      .o_rvalid     (rvalid),
      .i_rready     (rready),
      .o_rdata      (rdata),
      .o_rresp      (rresp),
      .o_cfg        (cfg),
      .o_cmd        (cmd),
      .i_status     (status),
      .i_stat_ev    (stat_ev),
      .i_dev_count  (dev_count),
      .i_irq_ev     (irq_ev),
      .i_cmd_refused(cmd_refused),
      .i_err_valid  (err_valid),
      .o_err_ready  (err_ready),
      .i_err_rec    (err_rec),
      .i_err_lost   (err_lost),
      .i_fail_valid (fail_valid),
      .i_fail_rec   (fail_rec),
      .o_irq        (irq)
  );

  // ==========================================================================
  // AXI4-Lite accesses
  // ==========================================================================

  cmd_t cmd_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_seen <= '0;
    end else begin
      cmd_seen <= cmd_seen | cmd;
    end
  end

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    bready  = 1'b0;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    repeat ($urandom % 3) @(negedge clk);
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    if (bresp != RESP_OKAY) fail($sformatf("write of %h answered %0d", addr, bresp));
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    rready  = 1'b0;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom % 3) @(negedge clk);
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    if (rresp != RESP_OKAY) fail($sformatf("read of %h answered %0d", addr, rresp));
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== value) begin
      fail($sformatf("%s: register %h reads %h, expected %h", what, addr, data, value));
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] bits;
  } rw_t;

  rw_t rw_regs[$];

  task automatic setup_map();
    rw_regs.push_back('{A_CTRL, 32'h0000_0000, 32'h0000_0031});
    rw_regs.push_back('{A_CAPACITY, 32'h0000_0000, 32'h1FFF_FFFF});
    rw_regs.push_back('{A_DESC_BASE_LO, 32'h0000_0000, 32'hFFFF_FFC0});
    rw_regs.push_back('{A_DESC_BASE_HI, 32'h0000_0000, 32'h0000_001F});
    rw_regs.push_back('{A_STACK_BASE_LO, 32'h0000_0000, 32'hFFFF_FFC0});
    rw_regs.push_back('{A_STACK_BASE_HI, 32'h0000_0000, 32'h0000_001F});
    rw_regs.push_back('{A_CHUNK_FIRST, 32'h0000_0000, 32'h0FFF_FFFF});
    rw_regs.push_back('{A_CHUNK_LAST, 32'h0000_0000, 32'h0FFF_FFFF});
    rw_regs.push_back('{A_DEALLOC_FIRST, 32'h0000_0000, 32'h1FFF_FFFF});
    rw_regs.push_back('{A_DEALLOC_COUNT, 32'h0000_0000, 32'h1FFF_FFFF});
    rw_regs.push_back('{A_SCRUB_INTERVAL, 32'h0000_0000, 32'h00FF_FFFF});
    rw_regs.push_back('{A_RECOMP_THRESHOLD, 32'd16, 32'h0000_00FF});
    rw_regs.push_back('{A_RH_THRESHOLD, 32'd4096, 32'h0000_FFFF});
    rw_regs.push_back('{A_RH_CLEAR, 32'd6922240, 32'hFFFF_FFFF});
    rw_regs.push_back('{A_TRC, 32'd26, 32'h0000_00FF});
    rw_regs.push_back('{A_CORR_LIMIT, 32'd256, 32'h0000_FFFF});
    rw_regs.push_back('{A_IRQ_ENABLE, 32'h0000_0000, 32'h0000_01FF});
  endtask

  task automatic test_rw();
    logic [31:0] value;
    expect_reg(A_ID, 32'h4D43_0100, "identifier");
    foreach (rw_regs[i]) begin
      expect_reg(rw_regs[i].addr, rw_regs[i].reset, "reset value");
    end
    foreach (rw_regs[i]) begin
      value = $urandom;
      write_reg(rw_regs[i].addr, value);
      expect_reg(rw_regs[i].addr, value & rw_regs[i].bits, "written value");
    end

    // Byte strobes
    write_reg(A_RH_CLEAR, 32'h1122_3344);
    write_reg(A_RH_CLEAR, 32'hAABB_CCDD, 4'b0101);
    expect_reg(A_RH_CLEAR, 32'h11BB_33DD, "byte strobes");

    // Configuration fields
    write_reg(A_CAPACITY, 32'h0000_1234);
    write_reg(A_DESC_BASE_LO, 32'hABCD_EF40);
    write_reg(A_DESC_BASE_HI, 32'h0000_0015);
    write_reg(A_CHUNK_LAST, 32'h0765_4321);
    write_reg(A_CTRL, 32'h0000_0011);
    if (cfg.capacity != SEG_W'(32'h1234) || cfg.desc_base != {5'h15, 26'(32'hABCD_EF40 >> 6)}
        || cfg.chunk_last != 28'h765_4321 || !cfg.enable || !cfg.scrub_en || cfg.recomp_en
        || cfg.rh_clear_interval != 32'h11BB_33DD) begin
      fail("configuration outputs");
    end

    // Addresses outside the map read as zero and take writes harmlessly
    write_reg(12'h0F0, 32'hFFFF_FFFF);
    expect_reg(12'h0F0, 32'h0, "undefined address");
    expect_reg(12'h3FC, 32'h0, "undefined address");
  endtask

  task automatic test_commands();
    cmd_seen = '0;
    write_reg(A_CTRL, 32'h0000_0003);
    repeat (2) @(posedge clk);
    if (cmd_seen != 3'b100) fail($sformatf("commands after INIT: %b", cmd_seen));
    if (cmd != '0) fail("command longer than one cycle");
    expect_reg(A_CTRL, 32'h0000_0001, "command bits read as zero");
    cmd_seen = '0;
    write_reg(A_CTRL, 32'h0000_000D);
    repeat (2) @(posedge clk);
    if (cmd_seen != 3'b011) fail($sformatf("commands after FLUSH and DEALLOC: %b", cmd_seen));
  endtask

  task automatic test_status();
    status             = '0;
    status.init_done   = 1'b1;
    status.recomp_busy = 1'b1;
    status.idle        = 1'b1;
    status.parked      = 8'd77;
    status.stack_depth = 7'd64;
    status.free_chunks = 28'h0AB_CDEF;
    status.failed      = 40'hA5_0000_0003;
    expect_reg(A_STATUS, 32'h0000_0051, "status");
    expect_reg(A_OCCUPANCY, 32'h0040_004D, "occupancy");
    expect_reg(A_FREE_CHUNKS, 32'h00AB_CDEF, "free chunks");
    expect_reg(A_FAILED_LO, 32'h0000_0003, "failed devices low");
    expect_reg(A_FAILED_HI, 32'h0000_00A5, "failed devices high");
    for (int d = 0; d < ALL_DEVICES; d++) begin
      dev_count[d] = 16'(d * 1000 + 7);
    end
    for (int d = 0; d < ALL_DEVICES; d += 7) begin
      expect_reg(A_DEV_CORR + 12'(4 * d), 32'(d * 1000 + 7), "device counter");
    end
    expect_reg(A_DEV_CORR + 12'(4 * ALL_DEVICES), 32'h0, "past the device counters");
  endtask

  task automatic pulse_irq(input int source);
    @(negedge clk);
    irq_ev[source] = 1'b1;
    @(negedge clk);
    irq_ev = '0;
  endtask

  task automatic test_irq();
    write_reg(A_IRQ_ENABLE, 32'h0000_0000);
    pulse_irq(IRQ_FLUSH_DONE);
    pulse_irq(IRQ_UNCORR);
    expect_reg(A_IRQ_STATUS, 32'h0000_0022, "interrupt status");
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt while disabled");
    write_reg(A_IRQ_ENABLE, 32'h0000_0020);
    repeat (2) @(posedge clk);
    if (!irq) fail("enabled interrupt not raised");
    write_reg(A_IRQ_STATUS, 32'h0000_0020);
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt after clear");
    expect_reg(A_IRQ_STATUS, 32'h0000_0002, "status after clear");

    // An event in the clearing cycle stays set
    @(negedge clk);
    irq_ev[IRQ_FLUSH_DONE] = 1'b1;
    write_reg(A_IRQ_STATUS, 32'h0000_0002);
    @(negedge clk);
    irq_ev = '0;
    expect_reg(A_IRQ_STATUS, 32'h0000_0002, "event during clear");
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    expect_reg(A_IRQ_STATUS, 32'h0, "all cleared");
  endtask

  // Refused command: bit 8, its enable and its clear
  localparam logic [31:0] CMD_REFUSED = 32'h0000_0100;

  task automatic pulse_refused();
    @(negedge clk);
    cmd_refused = 1'b1;
    @(negedge clk);
    cmd_refused = 1'b0;
  endtask

  task automatic test_cmd_refused();
    write_reg(A_IRQ_ENABLE, 32'h0000_0000);
    expect_reg(A_IRQ_STATUS, 32'h0, "no refusal yet");
    pulse_refused();
    expect_reg(A_IRQ_STATUS, CMD_REFUSED, "refused command");
    repeat (2) @(posedge clk);
    if (irq) fail("refusal interrupt while disabled");
    write_reg(A_IRQ_ENABLE, 32'h0000_00FF);
    repeat (2) @(posedge clk);
    if (irq) fail("refusal interrupt under the other enables");
    write_reg(A_IRQ_ENABLE, CMD_REFUSED);
    repeat (2) @(posedge clk);
    if (!irq) fail("enabled refusal interrupt not raised");

    // Sticky: the other bits' clear and later cycles leave it set
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    repeat (8) @(posedge clk);
    expect_reg(A_IRQ_STATUS, CMD_REFUSED, "refusal after clearing the other bits");
    if (!irq) fail("refusal interrupt lost");
    write_reg(A_IRQ_STATUS, CMD_REFUSED, 4'b1101);
    expect_reg(A_IRQ_STATUS, CMD_REFUSED, "clear without the strobe of byte 1");
    write_reg(A_IRQ_STATUS, CMD_REFUSED);
    repeat (2) @(posedge clk);
    if (irq) fail("refusal interrupt after clear");
    expect_reg(A_IRQ_STATUS, 32'h0, "refusal cleared");

    // A refusal in the clearing cycle stays set, with the pulse in the
    // handshake cycle alone
    pulse_refused();
    @(negedge clk);
    awvalid     = 1'b1;
    awaddr      = A_IRQ_STATUS;
    wvalid      = 1'b1;
    wdata       = CMD_REFUSED;
    wstrb       = 4'hF;
    cmd_refused = 1'b1;
    @(posedge clk);
    if (!awready) fail("clearing write not taken at once");
    @(negedge clk);
    awvalid     = 1'b0;
    wvalid      = 1'b0;
    cmd_refused = 1'b0;
    bready      = 1'b1;
    do @(posedge clk); while (!bvalid);
    @(negedge clk);
    bready = 1'b0;
    expect_reg(A_IRQ_STATUS, CMD_REFUSED, "refusal during clear");
    write_reg(A_IRQ_STATUS, CMD_REFUSED);
    expect_reg(A_IRQ_STATUS, 32'h0, "refusal cleared again");
    write_reg(A_IRQ_ENABLE, 32'h0000_0000);
  endtask

  function automatic err_rec_t make_rec(input int n);
    err_rec_t r;
    r           = '0;
    r.kind      = err_type_e'(4'(1 + n % 10));
    r.host_addr = HOST_ADDR_W'(40'hAB_0000_0000 + n * 64);
    r.dram_addr = DRAM_ADDR_W'(37'h1F_0000_0000 + n * 64);
    r.device    = ALL_DEV_W'(n % 40);
    r.syndrome  = 16'(n * 257 + 1);
    return r;
  endfunction

  task automatic expect_head(input int n, input int source, input string what);
    err_rec_t r;
    r = make_rec(n);
    expect_reg(A_LOG_TYPE, {10'b0, 6'(r.device), 5'b0, 3'(source), 4'b0, 4'(r.kind)}, what);
    expect_reg(A_LOG_HOST_LO, r.host_addr[31:0], what);
    expect_reg(A_LOG_HOST_HI, 32'(r.host_addr[39:32]), what);
    expect_reg(A_LOG_DRAM_LO, r.dram_addr[31:0], what);
    expect_reg(A_LOG_DRAM_HI, 32'(r.dram_addr[36:32]), what);
    expect_reg(A_LOG_SYNDROME, 32'(r.syndrome), what);
  endtask

  task automatic test_log();
    int order[$];
    int expected_order[$];
    // Source 0 goes first, the others take turns
    @(negedge clk);
    for (int s = 0; s < ERR_SOURCES; s++) begin
      err_rec[s]   = make_rec(s);
      err_valid[s] = 1'b1;
    end
    while (err_valid != '0) begin
      @(posedge clk);
      for (int s = 0; s < ERR_SOURCES; s++) begin
        if (err_valid[s] && err_ready[s]) order.push_back(s);
      end
      @(negedge clk);
      for (int s = 0; s < ERR_SOURCES; s++) begin
        if (order.size() != 0 && order[order.size()-1] == s) err_valid[s] = 1'b0;
      end
    end
    expected_order = '{0, 1, 2, 3, 4};
    if (order != expected_order) fail($sformatf("log order %p", order));
    expect_reg(A_LOG_STATUS, 32'd5, "log count");
    for (int s = 0; s < ERR_SOURCES; s++) begin
      expect_head(s, s, "log head");
      write_reg(A_LOG_POP, 32'h0);
    end
    expect_reg(A_LOG_STATUS, 32'd0, "log empty");
    expect_reg(A_LOG_TYPE, 32'd0, "empty log head");

    // Seventeen records into sixteen places
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    for (int n = 0; n < 17; n++) begin
      @(negedge clk);
      err_rec[2]   = make_rec(100 + n);
      err_valid[2] = 1'b1;
      @(negedge clk);
      err_valid[2] = 1'b0;
    end
    expect_reg(A_LOG_STATUS, 32'h8000_0010, "full log with overflow");
    expect_reg(A_IRQ_STATUS, 32'h0000_0080, "overflow interrupt");
    expect_head(100, 2, "oldest record kept");
    write_reg(A_LOG_POP, 32'h0);
    expect_reg(A_LOG_STATUS, 32'h0000_000F, "pop clears overflow");
    for (int n = 1; n < 16; n++) begin
      write_reg(A_LOG_POP, 32'h0);
    end
    expect_reg(A_LOG_STATUS, 32'h0, "log drained");

    // A record dropped inside its source, with the log empty
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    expect_reg(A_IRQ_STATUS, 32'h0, "interrupts cleared");
    @(negedge clk);
    err_lost[1] = 1'b1;
    @(negedge clk);
    err_lost[1] = 1'b0;
    expect_reg(A_LOG_STATUS, 32'h8000_0000, "overflow from a source");
    expect_reg(A_IRQ_STATUS, 32'h0000_0080, "overflow interrupt from a source");
    write_reg(A_LOG_POP, 32'h0);
    expect_reg(A_LOG_STATUS, 32'h0, "pop clears overflow from a source");
  endtask

  // Records of source 2, one every other cycle
  task automatic fill_log(input int count, input int first);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      err_rec[2]   = make_rec(first + n);
      err_valid[2] = 1'b1;
      @(negedge clk);
      err_valid[2] = 1'b0;
    end
  endtask

  // Offer a record of one source and a failure record for exactly one
  // cycle, with LOG_POP taken in that cycle when pop is set and a drop
  // inside source 1 when lost is set
  task automatic offer(input int source, input int n, input bit failure, input int fail_n,
                       input bit pop, input bit lost = 1'b0);
    @(negedge clk);
    err_lost[1] = lost;
    if (pop) begin
      awvalid = 1'b1;
      awaddr  = A_LOG_POP;
      wvalid  = 1'b1;
      wdata   = '0;
      wstrb   = 4'hF;
      bready  = 1'b0;
    end
    if (source >= 0) begin
      err_rec[source]   = make_rec(n);
      err_valid[source] = 1'b1;
    end
    fail_rec   = make_rec(fail_n);
    fail_valid = failure;
    @(posedge clk);
    if (pop && !(awready && wready)) fail("LOG_POP not taken in the cycle of the records");
    if (source >= 0 && !err_ready[source]) fail("record not taken in the cycle offered");
    @(negedge clk);
    awvalid    = 1'b0;
    wvalid     = 1'b0;
    err_valid  = '0;
    err_lost   = '0;
    fail_valid = 1'b0;
    if (pop) begin
      bready = 1'b1;
      do @(posedge clk); while (!bvalid);
      @(negedge clk);
      bready = 1'b0;
    end
  endtask

  task automatic pop_heads(input int first, input int count, input int source, input string what);
    for (int n = first; n < first + count; n++) begin
      expect_head(n, source, what);
      write_reg(A_LOG_POP, 32'h0);
    end
  endtask

  task automatic test_log_same_cycle();
    // A pop frees its place before the record of the same cycle is taken
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    fill_log(16, 200);
    expect_reg(A_LOG_STATUS, 32'h0000_0010, "full log");
    offer(1, 300, 1'b0, 0, 1'b1);
    expect_reg(A_LOG_STATUS, 32'h0000_0010, "record beside a pop into a full log");
    expect_reg(A_IRQ_STATUS, 32'h0, "no overflow interrupt for a record beside a pop");
    pop_heads(201, 15, 2, "records behind the popped one");
    pop_heads(300, 1, 1, "record taken beside the pop");
    expect_reg(A_LOG_STATUS, 32'h0, "log drained after the pop case");

    // A drop inside a source in the cycle of a pop stays flagged
    fill_log(2, 900);
    offer(-1, 0, 1'b0, 0, 1'b1, 1'b1);
    expect_reg(A_LOG_STATUS, 32'h8000_0001, "drop in the cycle of a pop");
    pop_heads(901, 1, 2, "record after a pop beside a drop");
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);

    // A failure record goes in ahead of the record of the same cycle
    offer(0, 400, 1'b1, 401, 1'b0);
    expect_reg(A_LOG_STATUS, 32'h0000_0002, "failure and record in one cycle");
    pop_heads(401, 1, 0, "failure first");
    pop_heads(400, 1, 0, "record after the failure");

    // With one place left, the failure is kept and the record is dropped
    fill_log(15, 500);
    offer(0, 600, 1'b1, 601, 1'b0);
    expect_reg(A_LOG_STATUS, 32'h8000_0010, "failure into the last place");
    expect_reg(A_IRQ_STATUS, 32'h0000_0080, "overflow interrupt for the dropped record");
    pop_heads(500, 15, 2, "records ahead of the failure");
    pop_heads(601, 1, 0, "failure in the last place");
    expect_reg(A_LOG_STATUS, 32'h0, "log drained after the last-place case");

    // A full log and a pop: the failure takes the freed place
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    fill_log(16, 700);
    offer(0, 800, 1'b1, 801, 1'b1);
    expect_reg(A_LOG_STATUS, 32'h8000_0010, "failure beside a pop into a full log");
    expect_reg(A_IRQ_STATUS, 32'h0000_0080, "overflow interrupt beside a pop");
    pop_heads(701, 15, 2, "records behind the popped one");
    pop_heads(801, 1, 0, "failure in the freed place");
    expect_reg(A_LOG_STATUS, 32'h0, "log drained");
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
  endtask

  task automatic test_stats();
    int counts[10];
    write_reg(A_STAT_CLEAR, 32'h0);
    for (int i = 0; i < 10; i++) counts[i] = 0;
    for (int c = 0; c < 300; c++) begin
      @(negedge clk);
      stat_ev = stat_ev_t'($urandom);
      // Field order of the event word, read_line first
      for (int i = 0; i < 10; i++) begin
        if (stat_ev[9-i]) counts[i]++;
      end
    end
    @(negedge clk);
    stat_ev = '0;
    for (int i = 0; i < 10; i++) begin
      expect_reg(A_STAT_READS + 12'(4 * i), 32'(counts[i]), "statistics counter");
    end
    write_reg(A_STAT_CLEAR, 32'h0);
    expect_reg(A_STAT_READS, 32'h0, "statistics cleared");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    awvalid   = 1'b0;
    wvalid    = 1'b0;
    bready    = 1'b0;
    arvalid   = 1'b1;
    araddr    = A_ID;
    rready    = 1'b0;
    status    = '0;
    stat_ev   = '0;
    dev_count = '0;
    irq_ev    = '0;
    cmd_refused = 1'b0;
    err_valid = '0;
    err_rec   = '0;
    err_lost  = '0;
    fail_valid = 1'b0;
    fail_rec   = '0;
    setup_map();

    // Nothing is accepted in reset
    repeat (4) begin
      @(posedge clk);
      if (arready || awready) fail("transfer accepted in reset");
    end
    @(negedge clk);
    arvalid = 1'b0;
    rst_n   = 1'b1;

    test_rw();
    test_commands();
    test_status();
    test_irq();
    test_cmd_refused();
    test_log();
    test_log_same_cycle();
    test_stats();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog expired");
  end

endmodule
