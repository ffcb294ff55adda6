// ============================================================================
// tb_gate_reset.sv : synthesized netlist from X through reset
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;

  import mcc_pkg::*;

  localparam int IDLE_CYCLES = 400;

  logic                     i_clk;
  logic                     i_rst_n;
  logic                     i_host_awvalid;
  logic                     o_host_awready;
  logic [HOST_ID_W-1:0]     i_host_awid;
  logic [HOST_ADDR_W-1:0]   i_host_awaddr;
  logic [7:0]               i_host_awlen;
  logic [2:0]               i_host_awsize;
  logic [1:0]               i_host_awburst;
  logic                     i_host_wvalid;
  logic                     o_host_wready;
  logic [HOST_DATA_W-1:0]   i_host_wdata;
  logic [HOST_STRB_W-1:0]   i_host_wstrb;
  logic                     i_host_wlast;
  logic                     o_host_bvalid;
  logic                     i_host_bready;
  logic [HOST_ID_W-1:0]     o_host_bid;
  logic [1:0]               o_host_bresp;
  logic                     i_host_arvalid;
  logic                     o_host_arready;
  logic [HOST_ID_W-1:0]     i_host_arid;
  logic [HOST_ADDR_W-1:0]   i_host_araddr;
  logic [7:0]               i_host_arlen;
  logic [2:0]               i_host_arsize;
  logic [1:0]               i_host_arburst;
  logic                     o_host_rvalid;
  logic                     i_host_rready;
  logic [HOST_ID_W-1:0]     o_host_rid;
  logic [HOST_DATA_W-1:0]   o_host_rdata;
  logic [1:0]               o_host_rresp;
  logic                     o_host_rlast;
  logic                     i_lite_awvalid;
  logic                     o_lite_awready;
  logic [LITE_ADDR_W-1:0]   i_lite_awaddr;
  logic                     i_lite_wvalid;
  logic                     o_lite_wready;
  logic [LITE_DATA_W-1:0]   i_lite_wdata;
  logic [LITE_DATA_W/8-1:0] i_lite_wstrb;
  logic                     o_lite_bvalid;
  logic                     i_lite_bready;
  logic [1:0]               o_lite_bresp;
  logic                     i_lite_arvalid;
  logic                     o_lite_arready;
  logic [LITE_ADDR_W-1:0]   i_lite_araddr;
  logic                     o_lite_rvalid;
  logic                     i_lite_rready;
  logic [LITE_DATA_W-1:0]   o_lite_rdata;
  logic [1:0]               o_lite_rresp;
  logic                     o_mem_awvalid;
  logic                     i_mem_awready;
  logic [DS_ID_W-1:0]       o_mem_awid;
  logic [DRAM_ADDR_W-1:0]   o_mem_awaddr;
  logic [7:0]               o_mem_awlen;
  logic [2:0]               o_mem_awsize;
  logic [1:0]               o_mem_awburst;
  logic                     o_mem_wvalid;
  logic                     i_mem_wready;
  logic [DS_DATA_W-1:0]     o_mem_wdata;
  logic [DS_DATA_W/8-1:0]   o_mem_wstrb;
  logic [DS_USER_W-1:0]     o_mem_wuser;
  logic                     o_mem_wlast;
  logic                     i_mem_bvalid;
  logic                     o_mem_bready;
  logic [DS_ID_W-1:0]       i_mem_bid;
  logic [1:0]               i_mem_bresp;
  logic                     o_mem_arvalid;
  logic                     i_mem_arready;
  logic [DS_ID_W-1:0]       o_mem_arid;
  logic [DRAM_ADDR_W-1:0]   o_mem_araddr;
  logic [7:0]               o_mem_arlen;
  logic [2:0]               o_mem_arsize;
  logic [1:0]               o_mem_arburst;
  logic                     i_mem_rvalid;
  logic                     o_mem_rready;
  logic [DS_ID_W-1:0]       i_mem_rid;
  logic [DS_DATA_W-1:0]     i_mem_rdata;
  logic [DS_USER_W-1:0]     i_mem_ruser;
  logic [1:0]               i_mem_rresp;
  logic                     i_mem_rlast;
  logic                     o_nrr_valid;
  logic                     i_nrr_ready;
  logic                     o_nrr_subch;
  logic                     o_nrr_rank;
  logic [MAP_BANK_W-1:0]    o_nrr_bank;
  logic [MAP_ROW_W-1:0]     o_nrr_row;
  logic                     o_irq;

  int reset_cycles;
  int errors;
  int reset_errors;
  bit checking;

  mcc_top u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_host_awvalid (i_host_awvalid),
    .o_host_awready (o_host_awready),
    .i_host_awid    (i_host_awid),
    .i_host_awaddr  (i_host_awaddr),
    .i_host_awlen   (i_host_awlen),
    .i_host_awsize  (i_host_awsize),
    .i_host_awburst (i_host_awburst),
    .i_host_wvalid  (i_host_wvalid),
    .o_host_wready  (o_host_wready),
    .i_host_wdata   (i_host_wdata),
    .i_host_wstrb   (i_host_wstrb),
    .i_host_wlast   (i_host_wlast),
    .o_host_bvalid  (o_host_bvalid),
    .i_host_bready  (i_host_bready),
    .o_host_bid     (o_host_bid),
    .o_host_bresp   (o_host_bresp),
    .i_host_arvalid (i_host_arvalid),
    .o_host_arready (o_host_arready),
    .i_host_arid    (i_host_arid),
    .i_host_araddr  (i_host_araddr),
    .i_host_arlen   (i_host_arlen),
    .i_host_arsize  (i_host_arsize),
    .i_host_arburst (i_host_arburst),
    .o_host_rvalid  (o_host_rvalid),
    .i_host_rready  (i_host_rready),
    .o_host_rid     (o_host_rid),
    .o_host_rdata   (o_host_rdata),
    .o_host_rresp   (o_host_rresp),
    .o_host_rlast   (o_host_rlast),
    .i_lite_awvalid (i_lite_awvalid),
    .o_lite_awready (o_lite_awready),
    .i_lite_awaddr  (i_lite_awaddr),
    .i_lite_wvalid  (i_lite_wvalid),
    .o_lite_wready  (o_lite_wready),
    .i_lite_wdata   (i_lite_wdata),
    .i_lite_wstrb   (i_lite_wstrb),
    .o_lite_bvalid  (o_lite_bvalid),
    .i_lite_bready  (i_lite_bready),
    .o_lite_bresp   (o_lite_bresp),
    .i_lite_arvalid (i_lite_arvalid),
    .o_lite_arready (o_lite_arready),
    .i_lite_araddr  (i_lite_araddr),
    .o_lite_rvalid  (o_lite_rvalid),
    .i_lite_rready  (i_lite_rready),
    .o_lite_rdata   (o_lite_rdata),
    .o_lite_rresp   (o_lite_rresp),
    .o_mem_awvalid  (o_mem_awvalid),
    .i_mem_awready  (i_mem_awready),
    .o_mem_awid     (o_mem_awid),
    .o_mem_awaddr   (o_mem_awaddr),
    .o_mem_awlen    (o_mem_awlen),
    .o_mem_awsize   (o_mem_awsize),
    .o_mem_awburst  (o_mem_awburst),
    .o_mem_wvalid   (o_mem_wvalid),
    .i_mem_wready   (i_mem_wready),
    .o_mem_wdata    (o_mem_wdata),
    .o_mem_wstrb    (o_mem_wstrb),
    .o_mem_wuser    (o_mem_wuser),
    .o_mem_wlast    (o_mem_wlast),
    .i_mem_bvalid   (i_mem_bvalid),
    .o_mem_bready   (o_mem_bready),
    .i_mem_bid      (i_mem_bid),
    .i_mem_bresp    (i_mem_bresp),
    .o_mem_arvalid  (o_mem_arvalid),
    .i_mem_arready  (i_mem_arready),
    .o_mem_arid     (o_mem_arid),
    .o_mem_araddr   (o_mem_araddr),
    .o_mem_arlen    (o_mem_arlen),
    .o_mem_arsize   (o_mem_arsize),
    .o_mem_arburst  (o_mem_arburst),
    .i_mem_rvalid   (i_mem_rvalid),
    .o_mem_rready   (o_mem_rready),
    .i_mem_rid      (i_mem_rid),
    .i_mem_rdata    (i_mem_rdata),
    .i_mem_ruser    (i_mem_ruser),
    .i_mem_rresp    (i_mem_rresp),
    .i_mem_rlast    (i_mem_rlast),
    .o_nrr_valid    (o_nrr_valid),
    .i_nrr_ready    (i_nrr_ready),
    .o_nrr_subch    (o_nrr_subch),
    .o_nrr_rank     (o_nrr_rank),
    .o_nrr_bank     (o_nrr_bank),
    .o_nrr_row      (o_nrr_row),
    .o_irq          (o_irq)
  );

  // --------------------------------------------------------------------------
  // Clock and idle inputs
  // --------------------------------------------------------------------------

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  initial begin
    i_host_awvalid = 1'b0;
    i_host_awid    = '0;
    i_host_awaddr  = '0;
    i_host_awlen   = '0;
    i_host_awsize  = 3'd6;
    i_host_awburst = 2'd1;
    i_host_wvalid  = 1'b0;
    i_host_wdata   = '0;
    i_host_wstrb   = '0;
    i_host_wlast   = 1'b0;
    i_host_bready  = 1'b1;
    i_host_arvalid = 1'b0;
    i_host_arid    = '0;
    i_host_araddr  = '0;
    i_host_arlen   = '0;
    i_host_arsize  = 3'd6;
    i_host_arburst = 2'd1;
    i_host_rready  = 1'b1;
    i_lite_awvalid = 1'b0;
    i_lite_awaddr  = '0;
    i_lite_wvalid  = 1'b0;
    i_lite_wdata   = '0;
    i_lite_wstrb   = '0;
    i_lite_bready  = 1'b1;
    i_lite_arvalid = 1'b0;
    i_lite_araddr  = '0;
    i_lite_rready  = 1'b1;
    i_mem_awready  = 1'b1;
    i_mem_wready   = 1'b1;
    i_mem_bvalid   = 1'b0;
    i_mem_bid      = '0;
    i_mem_bresp    = '0;
    i_mem_arready  = 1'b1;
    i_mem_rvalid   = 1'b0;
    i_mem_rid      = '0;
    i_mem_rdata    = '0;
    i_mem_ruser    = '0;
    i_mem_rresp    = '0;
    i_mem_rlast    = 1'b0;
    i_nrr_ready    = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  // Valid, ready and interrupt outputs
  function automatic logic [16:0] control_outputs();
    return {o_host_awready, o_host_wready, o_host_bvalid, o_host_arready,
             o_host_rvalid, o_lite_awready, o_lite_wready, o_lite_bvalid,
             o_lite_arready, o_lite_rvalid, o_mem_awvalid, o_mem_wvalid,
             o_mem_bready, o_mem_arvalid, o_mem_rready, o_nrr_valid,
             o_irq};
  endfunction

  // Payload that a raised valid offers
  function automatic bit payload_known();
    return !((o_host_bvalid === 1'b1 && $isunknown({o_host_bid, o_host_bresp}))
          || (o_host_rvalid === 1'b1 && $isunknown({o_host_rid, o_host_rresp, o_host_rlast}))
          || (o_lite_bvalid === 1'b1 && $isunknown(o_lite_bresp))
          || (o_lite_rvalid === 1'b1 && $isunknown({o_lite_rdata, o_lite_rresp}))
          || (o_mem_awvalid === 1'b1 && $isunknown({o_mem_awid, o_mem_awaddr, o_mem_awlen}))
          || (o_mem_wvalid === 1'b1 && $isunknown({o_mem_wstrb, o_mem_wlast}))
          || (o_mem_arvalid === 1'b1 && $isunknown({o_mem_arid, o_mem_araddr, o_mem_arlen}))
          || (o_nrr_valid === 1'b1 && $isunknown({o_nrr_subch, o_nrr_rank, o_nrr_bank, o_nrr_row})));
  endfunction

  always @(negedge i_clk) begin
    if (checking) begin
      if ($isunknown(control_outputs()) || !payload_known()) begin
        if (errors < 10) begin
          $error("tb_gate_reset: unknown control output at %0t: %b", $time, control_outputs());
        end
        errors++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    errors       = 0;
    reset_errors = 0;
    checking     = 1'b0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) begin
      reset_cycles = 1;
    end

    // Registers and macros start unknown; the reset is held for reset_cycles edges
    i_rst_n = 1'b0;
    repeat (reset_cycles) @(posedge i_clk);
    @(negedge i_clk);
    if (control_outputs() !== '0) begin
      $error("tb_gate_reset: valid, ready or interrupt not low in reset: %b", control_outputs());
      reset_errors++;
    end

    i_rst_n  = 1'b1;
    checking = 1'b1;
    repeat (IDLE_CYCLES) @(posedge i_clk);
    @(negedge i_clk);

    if (errors != 0 || reset_errors != 0) begin
      $fatal(1, "tb_gate_reset: %0d cycles with unknown control outputs, %0d outputs not low in reset",
             errors, reset_errors);
    end
    $display("tb_gate_reset: PASS after a reset of %0d cycles and %0d idle cycles", reset_cycles, IDLE_CYCLES);
    $finish;
  end

endmodule
