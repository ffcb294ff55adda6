// ============================================================================
// mcc_top_gate.sv : synthesized netlist in the place of mcc_top
// ============================================================================

// The testbench keeps its own mcc_top instance. The make target renames the
// top module of the netlist to mcc_top_netlist, and this shell checks that the
// testbench asks for the sizes the netlist was built with.

`ifndef MCC_NETLIST_DESC_ENTRIES
`define MCC_NETLIST_DESC_ENTRIES 512
`endif
`ifndef MCC_NETLIST_TRACKERS
`define MCC_NETLIST_TRACKERS 32
`endif

module mcc_top
  import mcc_pkg::*;
#(
  parameter int DESC_ENTRIES = 2048,
  parameter int TRACKERS     = 128,
  parameter bit PREFETCH_EN  = 1'b1,
  parameter bit ROWHAMMER_EN = 1'b1,
  parameter bit SCRUB_EN     = 1'b1
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Host AXI4 slave
  input  logic                        i_host_awvalid,
  output logic                        o_host_awready,
  input  logic [HOST_ID_W-1:0]        i_host_awid,
  input  logic [HOST_ADDR_W-1:0]      i_host_awaddr,
  input  logic [7:0]                  i_host_awlen,
  input  logic [2:0]                  i_host_awsize,
  input  logic [1:0]                  i_host_awburst,
  input  logic                        i_host_wvalid,
  output logic                        o_host_wready,
  input  logic [HOST_DATA_W-1:0]      i_host_wdata,
  input  logic [HOST_STRB_W-1:0]      i_host_wstrb,
  input  logic                        i_host_wlast,
  output logic                        o_host_bvalid,
  input  logic                        i_host_bready,
  output logic [HOST_ID_W-1:0]        o_host_bid,
  output logic [1:0]                  o_host_bresp,
  input  logic                        i_host_arvalid,
  output logic                        o_host_arready,
  input  logic [HOST_ID_W-1:0]        i_host_arid,
  input  logic [HOST_ADDR_W-1:0]      i_host_araddr,
  input  logic [7:0]                  i_host_arlen,
  input  logic [2:0]                  i_host_arsize,
  input  logic [1:0]                  i_host_arburst,
  output logic                        o_host_rvalid,
  input  logic                        i_host_rready,
  output logic [HOST_ID_W-1:0]        o_host_rid,
  output logic [HOST_DATA_W-1:0]      o_host_rdata,
  output logic [1:0]                  o_host_rresp,
  output logic                        o_host_rlast,

  // AXI4-Lite register slave
  input  logic                        i_lite_awvalid,
  output logic                        o_lite_awready,
  input  logic [LITE_ADDR_W-1:0]      i_lite_awaddr,
  input  logic                        i_lite_wvalid,
  output logic                        o_lite_wready,
  input  logic [LITE_DATA_W-1:0]      i_lite_wdata,
  input  logic [LITE_DATA_W/8-1:0]    i_lite_wstrb,
  output logic                        o_lite_bvalid,
  input  logic                        i_lite_bready,
  output logic [1:0]                  o_lite_bresp,
  input  logic                        i_lite_arvalid,
  output logic                        o_lite_arready,
  input  logic [LITE_ADDR_W-1:0]      i_lite_araddr,
  output logic                        o_lite_rvalid,
  input  logic                        i_lite_rready,
  output logic [LITE_DATA_W-1:0]      o_lite_rdata,
  output logic [1:0]                  o_lite_rresp,

  // Downstream AXI4 master
  output logic                        o_mem_awvalid,
  input  logic                        i_mem_awready,
  output logic [DS_ID_W-1:0]          o_mem_awid,
  output logic [DRAM_ADDR_W-1:0]      o_mem_awaddr,
  output logic [7:0]                  o_mem_awlen,
  output logic [2:0]                  o_mem_awsize,
  output logic [1:0]                  o_mem_awburst,
  output logic                        o_mem_wvalid,
  input  logic                        i_mem_wready,
  output logic [DS_DATA_W-1:0]        o_mem_wdata,
  output logic [DS_DATA_W/8-1:0]      o_mem_wstrb,
  output logic [DS_USER_W-1:0]        o_mem_wuser,
  output logic                        o_mem_wlast,
  input  logic                        i_mem_bvalid,
  output logic                        o_mem_bready,
  input  logic [DS_ID_W-1:0]          i_mem_bid,
  input  logic [1:0]                  i_mem_bresp,
  output logic                        o_mem_arvalid,
  input  logic                        i_mem_arready,
  output logic [DS_ID_W-1:0]          o_mem_arid,
  output logic [DRAM_ADDR_W-1:0]      o_mem_araddr,
  output logic [7:0]                  o_mem_arlen,
  output logic [2:0]                  o_mem_arsize,
  output logic [1:0]                  o_mem_arburst,
  input  logic                        i_mem_rvalid,
  output logic                        o_mem_rready,
  input  logic [DS_ID_W-1:0]          i_mem_rid,
  input  logic [DS_DATA_W-1:0]        i_mem_rdata,
  input  logic [DS_USER_W-1:0]        i_mem_ruser,
  input  logic [1:0]                  i_mem_rresp,
  input  logic                        i_mem_rlast,

  // Neighbour-refresh requests
  output logic                        o_nrr_valid,
  input  logic                        i_nrr_ready,
  output logic                        o_nrr_subch,
  output logic                        o_nrr_rank,
  output logic [MAP_BANK_W-1:0]       o_nrr_bank,
  output logic [MAP_ROW_W-1:0]        o_nrr_row,

  output logic                        o_irq
);

  initial begin
    if (DESC_ENTRIES != `MCC_NETLIST_DESC_ENTRIES || TRACKERS != `MCC_NETLIST_TRACKERS
        || !PREFETCH_EN || !ROWHAMMER_EN || !SCRUB_EN) begin
      $fatal(1, "mcc_top_gate: testbench asks for DESC_ENTRIES %0d TRACKERS %0d, netlist has %0d and %0d with every option",
             DESC_ENTRIES, TRACKERS, `MCC_NETLIST_DESC_ENTRIES, `MCC_NETLIST_TRACKERS);
    end
  end

  mcc_top_netlist u_netlist (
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

endmodule
