// ============================================================================
// tb_top.sv : top-level testbench of the compression controller
// ============================================================================

`timescale 1ns / 1ps

`ifndef MCC_TRACKERS
`define MCC_TRACKERS 128
`endif
`ifndef MCC_DESC_ENTRIES
`define MCC_DESC_ENTRIES 2048
`endif
`ifndef MCC_OPTIONS
`define MCC_OPTIONS 1'b1
`endif

module tb_top;
  import mcc_tb_pkg::*;
  import mcc_reg_pkg::*;

  localparam int TRACKERS = `MCC_TRACKERS;

  // DRAM layout used by every test
  localparam bit [36:0] DESC_BASE   = 37'h01_0000_0000;
  localparam bit [36:0] STACK_BASE  = 37'h01_8000_0000;
  localparam bit [27:0] CHUNK_FIRST = 28'h100_0000;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Buses
  // ==========================================================================

  logic         host_awvalid, host_awready, host_wvalid, host_wready, host_wlast;
  logic         host_bvalid, host_bready, host_arvalid, host_arready;
  logic         host_rvalid, host_rready, host_rlast;
  logic [7:0]   host_awid, host_awlen, host_bid, host_arid, host_arlen, host_rid;
  logic [39:0]  host_awaddr, host_araddr;
  logic [2:0]   host_awsize, host_arsize;
  logic [1:0]   host_awburst, host_arburst, host_bresp, host_rresp;
  logic [511:0] host_wdata, host_rdata;
  logic [63:0]  host_wstrb;

  logic         lite_awvalid, lite_awready, lite_wvalid, lite_wready, lite_bvalid, lite_bready;
  logic         lite_arvalid, lite_arready, lite_rvalid, lite_rready;
  logic [11:0]  lite_awaddr, lite_araddr;
  logic [31:0]  lite_wdata, lite_rdata;
  logic [3:0]   lite_wstrb;
  logic [1:0]   lite_bresp, lite_rresp;

  logic         mem_awvalid, mem_awready, mem_wvalid, mem_wready, mem_wlast;
  logic         mem_bvalid, mem_bready, mem_arvalid, mem_arready;
  logic         mem_rvalid, mem_rready, mem_rlast;
  logic [7:0]   mem_awid, mem_awlen, mem_bid, mem_arid, mem_arlen, mem_rid;
  logic [36:0]  mem_awaddr, mem_araddr;
  logic [2:0]   mem_awsize, mem_arsize;
  logic [1:0]   mem_awburst, mem_arburst, mem_bresp, mem_rresp;
  logic [511:0] mem_wdata, mem_rdata;
  logic [63:0]  mem_wstrb;
  logic [127:0] mem_wuser, mem_ruser;

  logic         nrr_valid, nrr_ready, nrr_subch, nrr_rank;
  logic [4:0]   nrr_bank;
  logic [16:0]  nrr_row;
  logic         irq;

  // ==========================================================================
  // Design
  // ==========================================================================

  mcc_top #(
    .DESC_ENTRIES (`MCC_DESC_ENTRIES),
    .TRACKERS     (`MCC_TRACKERS),
    .PREFETCH_EN  (`MCC_OPTIONS),
    .ROWHAMMER_EN (`MCC_OPTIONS),
    .SCRUB_EN     (`MCC_OPTIONS)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_host_awvalid (host_awvalid),
    .o_host_awready (host_awready),
    .i_host_awid    (host_awid),
    .i_host_awaddr  (host_awaddr),
    .i_host_awlen   (host_awlen),
    .i_host_awsize  (host_awsize),
    .i_host_awburst (host_awburst),
    .i_host_wvalid  (host_wvalid),
    .o_host_wready  (host_wready),
    .i_host_wdata   (host_wdata),
    .i_host_wstrb   (host_wstrb),
    .i_host_wlast   (host_wlast),
    .o_host_bvalid  (host_bvalid),
    .i_host_bready  (host_bready),
    .o_host_bid     (host_bid),
    .o_host_bresp   (host_bresp),
    .i_host_arvalid (host_arvalid),
    .o_host_arready (host_arready),
    .i_host_arid    (host_arid),
    .i_host_araddr  (host_araddr),
    .i_host_arlen   (host_arlen),
    .i_host_arsize  (host_arsize),
    .i_host_arburst (host_arburst),
    .o_host_rvalid  (host_rvalid),
    .i_host_rready  (host_rready),
    .o_host_rid     (host_rid),
    .o_host_rdata   (host_rdata),
    .o_host_rresp   (host_rresp),
    .o_host_rlast   (host_rlast),
    .i_lite_awvalid (lite_awvalid),
    .o_lite_awready (lite_awready),
    .i_lite_awaddr  (lite_awaddr),
    .i_lite_wvalid  (lite_wvalid),
    .o_lite_wready  (lite_wready),
    .i_lite_wdata   (lite_wdata),
    .i_lite_wstrb   (lite_wstrb),
    .o_lite_bvalid  (lite_bvalid),
    .i_lite_bready  (lite_bready),
    .o_lite_bresp   (lite_bresp),
    .i_lite_arvalid (lite_arvalid),
    .o_lite_arready (lite_arready),
    .i_lite_araddr  (lite_araddr),
    .o_lite_rvalid  (lite_rvalid),
    .i_lite_rready  (lite_rready),
    .o_lite_rdata   (lite_rdata),
    .o_lite_rresp   (lite_rresp),
    .o_mem_awvalid  (mem_awvalid),
    .i_mem_awready  (mem_awready),
    .o_mem_awid     (mem_awid),
    .o_mem_awaddr   (mem_awaddr),
    .o_mem_awlen    (mem_awlen),
    .o_mem_awsize   (mem_awsize),
    .o_mem_awburst  (mem_awburst),
    .o_mem_wvalid   (mem_wvalid),
    .i_mem_wready   (mem_wready),
    .o_mem_wdata    (mem_wdata),
    .o_mem_wstrb    (mem_wstrb),
    .o_mem_wuser    (mem_wuser),
    .o_mem_wlast    (mem_wlast),
    .i_mem_bvalid   (mem_bvalid),
    .o_mem_bready   (mem_bready),
    .i_mem_bid      (mem_bid),
    .i_mem_bresp    (mem_bresp),
    .o_mem_arvalid  (mem_arvalid),
    .i_mem_arready  (mem_arready),
    .o_mem_arid     (mem_arid),
    .o_mem_araddr   (mem_araddr),
    .o_mem_arlen    (mem_arlen),
    .o_mem_arsize   (mem_arsize),
    .o_mem_arburst  (mem_arburst),
    .i_mem_rvalid   (mem_rvalid),
    .o_mem_rready   (mem_rready),
    .i_mem_rid      (mem_rid),
    .i_mem_rdata    (mem_rdata),
    .i_mem_ruser    (mem_ruser),
    .i_mem_rresp    (mem_rresp),
    .i_mem_rlast    (mem_rlast),
    .o_nrr_valid    (nrr_valid),
    .i_nrr_ready    (nrr_ready),
    .o_nrr_subch    (nrr_subch),
    .o_nrr_rank     (nrr_rank),
    .o_nrr_bank     (nrr_bank),
    .o_nrr_row      (nrr_row),
    .o_irq          (irq)
  );

  // ==========================================================================
  // Models
  // ==========================================================================

  mcc_host_axi u_host (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_awvalid (host_awvalid),
    .i_awready (host_awready),
    .o_awid    (host_awid),
    .o_awaddr  (host_awaddr),
    .o_awlen   (host_awlen),
    .o_awsize  (host_awsize),
    .o_awburst (host_awburst),
    .o_wvalid  (host_wvalid),
    .i_wready  (host_wready),
    .o_wdata   (host_wdata),
    .o_wstrb   (host_wstrb),
    .o_wlast   (host_wlast),
    .i_bvalid  (host_bvalid),
    .o_bready  (host_bready),
    .i_bid     (host_bid),
    .i_bresp   (host_bresp),
    .o_arvalid (host_arvalid),
    .i_arready (host_arready),
    .o_arid    (host_arid),
    .o_araddr  (host_araddr),
    .o_arlen   (host_arlen),
    .o_arsize  (host_arsize),
    .o_arburst (host_arburst),
    .i_rvalid  (host_rvalid),
    .o_rready  (host_rready),
    .i_rid     (host_rid),
    .i_rdata   (host_rdata),
    .i_rresp   (host_rresp),
    .i_rlast   (host_rlast)
  );

  mcc_lite_bfm u_lite (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_awvalid (lite_awvalid),
    .i_awready (lite_awready),
    .o_awaddr  (lite_awaddr),
    .o_wvalid  (lite_wvalid),
    .i_wready  (lite_wready),
    .o_wdata   (lite_wdata),
    .o_wstrb   (lite_wstrb),
    .i_bvalid  (lite_bvalid),
    .o_bready  (lite_bready),
    .i_bresp   (lite_bresp),
    .o_arvalid (lite_arvalid),
    .i_arready (lite_arready),
    .o_araddr  (lite_araddr),
    .i_rvalid  (lite_rvalid),
    .o_rready  (lite_rready),
    .i_rdata   (lite_rdata),
    .i_rresp   (lite_rresp),
    .i_irq     (irq)
  );

  mcc_ddr5_model u_dram (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_awvalid   (mem_awvalid),
    .o_awready   (mem_awready),
    .i_awid      (mem_awid),
    .i_awaddr    (mem_awaddr),
    .i_awlen     (mem_awlen),
    .i_awsize    (mem_awsize),
    .i_awburst   (mem_awburst),
    .i_wvalid    (mem_wvalid),
    .o_wready    (mem_wready),
    .i_wdata     (mem_wdata),
    .i_wstrb     (mem_wstrb),
    .i_wuser     (mem_wuser),
    .i_wlast     (mem_wlast),
    .o_bvalid    (mem_bvalid),
    .i_bready    (mem_bready),
    .o_bid       (mem_bid),
    .o_bresp     (mem_bresp),
    .i_arvalid   (mem_arvalid),
    .o_arready   (mem_arready),
    .i_arid      (mem_arid),
    .i_araddr    (mem_araddr),
    .i_arlen     (mem_arlen),
    .i_arsize    (mem_arsize),
    .i_arburst   (mem_arburst),
    .o_rvalid    (mem_rvalid),
    .i_rready    (mem_rready),
    .o_rid       (mem_rid),
    .o_rdata     (mem_rdata),
    .o_ruser     (mem_ruser),
    .o_rresp     (mem_rresp),
    .o_rlast     (mem_rlast),
    .i_nrr_valid (nrr_valid),
    .o_nrr_ready (nrr_ready),
    .i_nrr_subch (nrr_subch),
    .i_nrr_rank  (nrr_rank),
    .i_nrr_bank  (nrr_bank),
    .i_nrr_row   (nrr_row)
  );

  // ==========================================================================
  // Downstream port checks
  // ==========================================================================

  mcc_port_check u_port_check (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_lite_awvalid (lite_awvalid),
    .i_lite_awready (lite_awready),
    .i_lite_awaddr  (lite_awaddr),
    .i_lite_wvalid  (lite_wvalid),
    .i_lite_wready  (lite_wready),
    .i_lite_wdata   (lite_wdata),
    .i_lite_wstrb   (lite_wstrb),
    .i_mem_awvalid  (mem_awvalid),
    .i_mem_awready  (mem_awready),
    .i_mem_awid     (mem_awid),
    .i_mem_awaddr   (mem_awaddr),
    .i_mem_bvalid   (mem_bvalid),
    .i_mem_bready   (mem_bready),
    .i_mem_bid      (mem_bid),
    .i_mem_arvalid  (mem_arvalid),
    .i_mem_arready  (mem_arready),
    .i_mem_arid     (mem_arid),
    .i_mem_araddr   (mem_araddr),
    .i_mem_rvalid   (mem_rvalid),
    .i_mem_rready   (mem_rready),
    .i_mem_rid      (mem_rid),
    .i_mem_rlast    (mem_rlast)
  );

  // ==========================================================================
  // Slot progress
  // ==========================================================================

  // The check reads signals inside the tracker pool, which the synthesized
  // netlist does not keep, so the gate-level run leaves it out
`ifndef MCC_NETLIST_TRACKERS
  mcc_tb_progress #(
    .TRACKERS (TRACKERS)
  ) u_progress (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_phase        (u_dut.u_tracker_pool.phase),
    .i_line_blocked (u_dut.u_tracker_pool.line_blocked),
    .i_line_addr    (u_dut.u_tracker_pool.line_addr_r),
    .i_stack_top    (u_dut.stk_valid),
    .i_awvalid      (mem_awvalid),
    .i_awready      (mem_awready),
    .i_wvalid       (mem_wvalid),
    .i_bvalid       (mem_bvalid),
    .i_bready       (mem_bready),
    .i_arvalid      (mem_arvalid),
    .i_arready      (mem_arready),
    .i_rvalid       (mem_rvalid),
    .i_rready       (mem_rready),
    .i_rlast        (mem_rlast),
    .i_nrr_valid    (nrr_valid)
  );
`endif

  // ==========================================================================
  // Downstream data writes
  // ==========================================================================

  // Every write other than a descriptor write-back or a stack transfer must
  // land in a chunk of the range given at the last init. The check reads the
  // requests inside the design, so the gate-level run leaves it out.
`ifndef MCC_NETLIST_TRACKERS
  bit [27:0] data_chunk_first;
  bit [27:0] data_chunk_last;
  bit        data_range_set;

  always @(posedge clk) begin
    mcc_pkg::ds_req_t request;
    bit [27:0]        chunk;
    if (!rst_n) begin
      data_range_set = 1'b0;
    end else begin
      if (u_dut.cmd.init) begin
        data_chunk_first = u_dut.cfg.chunk_first;
        data_chunk_last  = u_dut.cfg.chunk_last;
        data_range_set   = 1'b1;
      end
      for (int r = 0; r < $size(u_dut.ds_valid); r++) begin
        request = u_dut.ds_req[r];
        chunk   = request.burst[30:3];
        if (data_range_set && u_dut.ds_valid[r] && u_dut.ds_ready[r] && request.write
            && request.tag.kind != mcc_pkg::TAG_DESC && request.tag.kind != mcc_pkg::TAG_STACK
            && (chunk < data_chunk_first || chunk > data_chunk_last))
          fail($sformatf("downstream write of burst %08x (tag %s) outside chunks %07x to %07x",
                         request.burst, request.tag.kind.name(), data_chunk_first,
                         data_chunk_last));
      end
    end
  end
`endif

  // ==========================================================================
  // Reset checks
  // ==========================================================================

  // From the first edge with reset sampled low, every valid and ready output is low.
  // The flag starts low, because before that edge the outputs hold their start values.
  logic rst_seen_r = 1'b0;

  always @(posedge clk) begin
    rst_seen_r <= !rst_n;
    if (!rst_n && rst_seen_r) begin
      if ({host_awready, host_wready, host_arready, host_bvalid, host_rvalid, lite_awready,
           lite_wready, lite_arready, lite_bvalid, lite_rvalid, mem_awvalid, mem_wvalid,
           mem_arvalid, mem_bready, mem_rready, nrr_valid, irq} !== '0)
        fail($sformatf({"not low during reset (host aw w ar b r, lite aw w ar b r, mem aw w ar b r,",
                        " nrr, irq): %b"}, {host_awready, host_wready, host_arready, host_bvalid,
                        host_rvalid, lite_awready, lite_wready, lite_arready, lite_bvalid,
                        lite_rvalid, mem_awvalid, mem_wvalid, mem_arvalid, mem_bready,
                        mem_rready, nrr_valid, irq}));
    end
    if (rst_n && !rst_seen_r) begin
      if ($isunknown({host_awready, host_wready, host_arready, host_bvalid, host_rvalid,
                      lite_awready, lite_wready, lite_arready, lite_bvalid, lite_rvalid,
                      mem_awvalid, mem_wvalid, mem_arvalid, mem_bready, mem_rready,
                      nrr_valid, irq}))
        fail($sformatf("control output unknown out of reset: %b", {host_awready, host_wready,
                       host_arready, host_bvalid, host_rvalid, lite_awready, lite_wready,
                       lite_arready, lite_bvalid, lite_rvalid, mem_awvalid, mem_wvalid,
                       mem_arvalid, mem_bready, mem_rready, nrr_valid, irq}));
    end
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  longint unsigned max_cycles  = 2_000_000;
  longint unsigned stall_limit = 20_000;

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      fail($sformatf("cycle watchdog: test still running after %0d cycles", max_cycles));
      finish_run();
    end
    if (rst_n && u_host.outstanding() != 0 && cycle - u_host.last_progress > stall_limit) begin
      fail($sformatf("cycle watchdog: no host handshake for %0d cycles with %0d requests open",
                     stall_limit, u_host.outstanding()));
      finish_run();
    end
  end

  // ==========================================================================
  // Run control
  // ==========================================================================

  string test_name;
  bit    image_check = 1'b1;
  bit    finishing;

  // Slack of the progress watch below, which a test of a long stall raises
  longint unsigned progress_slack = 1_000;

  `include "mcc_tb_util.svh"
  `include "mcc_tb_cover.svh"
`ifdef MCC_NETLIST_TRACKERS
  // The synthesized netlist keeps no inner names, so its run takes only the
  // tests that watch the ports
  `include "mcc_tests_gate.svh"

  task automatic run_test(string name);
    bit found;
    run_gate_test(name, found);
    if (!found) fail($sformatf("no gate-level test named %s", name));
  endtask
`else
  `include "mcc_tests_basic.svh"
  `include "mcc_tests_error.svh"
  `include "mcc_tests_perf.svh"
  `include "mcc_tests_review.svh"
  `include "mcc_tests_protocol.svh"
  `include "mcc_tests_poison.svh"
  `include "mcc_tests_remark.svh"
  `include "mcc_tests_space.svh"
  `include "mcc_tests_retry.svh"
  `include "mcc_tests_log.svh"
  `include "mcc_tests_mark.svh"
  `include "mcc_tests_parked.svh"
  `include "mcc_tests_log2.svh"
  `include "mcc_tests_dc.svh"
  `include "mcc_tests_scrub_release.svh"
  `include "mcc_tests_init_flight.svh"
  `include "mcc_tests_early.svh"
  // The Verilator rows build with the tests above only (MCC_TB_CORE). Each
  // task is inlined at every call into one test-body function there, whose
  // compile time and memory grow with every test compiled in.
`ifndef MCC_TB_CORE
  `include "mcc_tests_live.svh"
  `include "mcc_tests_sm.svh"
  `include "mcc_tests_sm2.svh"
  `include "mcc_tests_gaps.svh"
  `include "mcc_tests_queued_read.svh"
  `include "mcc_tests_candidate.svh"
  `include "mcc_tests_bgclass.svh"
  `include "mcc_tests_redesign.svh"
  `include "mcc_tests_release.svh"
  `include "mcc_tests_pf.svh"
  `include "mcc_tests_release2.svh"
  `include "mcc_tests_gate.svh"
  `include "mcc_tests_tp.svh"
  `include "mcc_tests_forward.svh"
  `include "mcc_tests_meet.svh"
  `include "mcc_tests_grow.svh"
  `include "mcc_tests_dcport.svh"
  `include "mcc_tests_ifc.svh"
  `include "mcc_tests_race.svh"
  `include "mcc_tests_scrubrc.svh"
  `include "mcc_tests_soak.svh"
  `include "mcc_tests_lend.svh"
  `include "mcc_tests_hole.svh"
  `include "mcc_tests_perf_dirty.svh"
  `include "mcc_tests_hangs.svh"
  `include "mcc_tests_stale.svh"
  `include "mcc_tests_hole_rule.svh"
`endif
`endif

  function automatic void finish_run();
    if (finishing) return;
    finishing = 1'b1;
    if (log_fd != 0) begin
      $fdisplay(log_fd, "ABORT %0d", cycle);
      $fclose(log_fd);
      log_fd = 0;
    end
    $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endfunction

  // ==========================================================================
  // Progress
  // ==========================================================================

  // With a host request open, a host response or a downstream transfer must
  // follow within progress_slack cycles plus the DRAM model's longest latency.
  // Parked writes and a refresh request held on its port are legal waits, so
  // OCCUPANCY.PARKED is read once the bound runs out before a stall is failed.
  longint unsigned last_transfer;
  longint unsigned parked_seen;

  always @(posedge clk) begin
    if (!rst_n || u_host.outstanding() == 0 || (host_rvalid && host_rready)
        || (host_bvalid && host_bready) || (mem_arvalid && mem_arready)
        || (mem_awvalid && mem_awready) || (mem_wvalid && mem_wready)
        || (mem_rvalid && mem_rready) || (mem_bvalid && mem_bready)
        || (nrr_valid && !nrr_ready))
      last_transfer <= cycle;
  end

  function automatic longint unsigned progress_bound();
    int unsigned latency = u_dram.rd_latency_max > u_dram.wr_latency_max
                           ? u_dram.rd_latency_max : u_dram.wr_latency_max;
    if (u_dram.read_delay_max > latency) latency = u_dram.read_delay_max;
    return progress_slack + latency;
  endfunction

  function automatic longint unsigned since_progress();
    return cycle - (parked_seen > last_transfer ? parked_seen : last_transfer);
  endfunction

  initial begin : progress_watch
    bit [31:0] occupancy;
    forever begin
      @(posedge clk);
      if (rst_n && !finishing && since_progress() > progress_bound()) begin
        u_lite.rd(REG_OCCUPANCY, occupancy);
        if (occupancy[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W] != 0) begin
          parked_seen = cycle;
        end else if (rst_n && since_progress() > progress_bound()) begin
          fail($sformatf({"progress watchdog: no host response or downstream transfer for",
                          " %0d cycles with %0d requests open and none parked"},
                         since_progress(), u_host.outstanding()));
          finish_run();
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "bringup_line";
    void'($value$plusargs("outdir=%s", out_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($system($sformatf("mkdir -p %s", out_dir)));
    log_fd = $fopen({out_dir, "/txn.log"}, "w");
    if (log_fd == 0) begin
      $display("cannot open %s/txn.log", out_dir);
      $display("TEST FAILED");
      $finish;
    end
    $fdisplay(log_fd, "TEST %s %0d", test_name, TRACKERS);
    $display("test %s, %0d trackers, log in %s", test_name, TRACKERS, out_dir);

    reset_block(8);
    run_test(test_name);
    end_test();
  end

endmodule
