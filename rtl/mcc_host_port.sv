// ============================================================================
// mcc_host_port.sv : AXI4 host slave, line splitter and response order
// ============================================================================

module mcc_host_port
  import mcc_pkg::*;
#(
  parameter int TRACKERS = 128,
  localparam int HSLOT_W = $clog2(TRACKERS)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Host AXI4 write address
  input  logic                    i_awvalid,
  output logic                    o_awready,
  input  logic [HOST_ID_W-1:0]    i_awid,
  input  logic [HOST_ADDR_W-1:0]  i_awaddr,
  input  logic [7:0]              i_awlen,
  input  logic [2:0]              i_awsize,
  input  logic [1:0]              i_awburst,

  // Host AXI4 write data
  input  logic                    i_wvalid,
  output logic                    o_wready,
  input  logic [HOST_DATA_W-1:0]  i_wdata,
  input  logic [HOST_STRB_W-1:0]  i_wstrb,
  input  logic                    i_wlast,

  // Host AXI4 write response
  output logic                    o_bvalid,
  input  logic                    i_bready,
  output logic [HOST_ID_W-1:0]    o_bid,
  output logic [1:0]              o_bresp,

  // Host AXI4 read address
  input  logic                    i_arvalid,
  output logic                    o_arready,
  input  logic [HOST_ID_W-1:0]    i_arid,
  input  logic [HOST_ADDR_W-1:0]  i_araddr,
  input  logic [7:0]              i_arlen,
  input  logic [2:0]              i_arsize,
  input  logic [1:0]              i_arburst,

  // Host AXI4 read data
  output logic                    o_rvalid,
  input  logic                    i_rready,
  output logic [HOST_ID_W-1:0]    o_rid,
  output logic [HOST_DATA_W-1:0]  o_rdata,
  output logic [1:0]              o_rresp,
  output logic                    o_rlast,

  // Line requests to the tracker pool
  output logic                    o_req_valid,
  input  logic                    i_req_ready,
  output host_req_t               o_req,
  output logic [HOST_DATA_W-1:0]  o_req_wdata,
  output logic [HOST_STRB_W-1:0]  o_req_wstrb,
  input  logic [HSLOT_W-1:0]      i_alloc_slot,

  // Read line data from the return path, never back-pressured
  input  logic                    i_ret_valid,
  input  logic [HSLOT_W-1:0]      i_ret_slot,
  input  logic [HOST_DATA_W-1:0]  i_ret_data,
  input  logic [1:0]              i_ret_resp,
  input  logic                    i_ret_to_host,   // clear for a partial write's old line

  // Old-line reads for the partial-write merge
  input  logic                    i_mrg_rd_valid,
  output logic                    o_mrg_rd_ready,
  input  logic [HSLOT_W-1:0]      i_mrg_rd_slot,
  output logic                    o_mrg_rd_data_valid,
  output logic [HOST_DATA_W-1:0]  o_mrg_rd_data,

  // Write lines done (durable, zero, error); one per cycle
  input  logic                    i_wdone_valid,
  input  logic [HSLOT_W-1:0]      i_wdone_slot,
  input  logic [1:0]              i_wdone_resp,

  // Read slot whose last R beat was sent
  output logic                    o_rsent_valid,
  output logic [HSLOT_W-1:0]      o_rsent_slot,

  // Admission control
  input  logic                    i_hold,          // flush or deallocate in progress
  input  logic                    i_init_done,
  input  logic [SEG_W-1:0]        i_capacity
);

endmodule
