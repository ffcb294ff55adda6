// ============================================================================
// mcc_mem_arbiter.sv : downstream AXI4 master, arbitration and ECC
// ============================================================================

module mcc_mem_arbiter
  import mcc_pkg::*;
#(
  parameter bit  ROWHAMMER_EN = 1'b1,
  parameter int  REQUESTERS   = 5
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic [AGE_W-1:0]                   i_now,
  input  cfg_t                               i_cfg,

  // Requesters: 0 line reads, 1 burst writer, 2 descriptor cache,
  // 3 space manager, 4 scrubber
  input  logic [REQUESTERS-1:0]              i_req_valid,
  output logic [REQUESTERS-1:0]              o_req_ready,
  input  ds_req_t [REQUESTERS-1:0]           i_req,
  input  logic [REQUESTERS-1:0][DS_DATA_W-1:0] i_req_wdata,

  // Decoded responses, broadcast, never back-pressured
  output logic                               o_rsp_valid,
  output ds_rsp_t                            o_rsp,
  output logic [DS_DATA_W-1:0]               o_rsp_data,

  // Downstream AXI4 master
  output logic                               o_awvalid,
  input  logic                               i_awready,
  output logic [DS_ID_W-1:0]                 o_awid,
  output logic [DRAM_ADDR_W-1:0]             o_awaddr,
  output logic [7:0]                         o_awlen,
  output logic [2:0]                         o_awsize,
  output logic [1:0]                         o_awburst,
  output logic                               o_wvalid,
  input  logic                               i_wready,
  output logic [DS_DATA_W-1:0]               o_wdata,
  output logic [DS_DATA_W/8-1:0]             o_wstrb,
  output logic [DS_USER_W-1:0]               o_wuser,
  output logic                               o_wlast,
  input  logic                               i_bvalid,
  output logic                               o_bready,
  input  logic [DS_ID_W-1:0]                 i_bid,
  input  logic [1:0]                         i_bresp,
  output logic                               o_arvalid,
  input  logic                               i_arready,
  output logic [DS_ID_W-1:0]                 o_arid,
  output logic [DRAM_ADDR_W-1:0]             o_araddr,
  output logic [7:0]                         o_arlen,
  output logic [2:0]                         o_arsize,
  output logic [1:0]                         o_arburst,
  input  logic                               i_rvalid,
  output logic                               o_rready,
  input  logic [DS_ID_W-1:0]                 i_rid,
  input  logic [DS_DATA_W-1:0]               i_rdata,
  input  logic [DS_USER_W-1:0]               i_ruser,
  input  logic [1:0]                         i_rresp,
  input  logic                               i_rlast,

  // Neighbour-refresh requests
  output logic                               o_nrr_valid,
  input  logic                               i_nrr_ready,
  output logic                               o_nrr_subch,
  output logic                               o_nrr_rank,
  output logic [MAP_BANK_W-1:0]              o_nrr_bank,
  output logic [MAP_ROW_W-1:0]               o_nrr_row,

  // Codec state for the registers
  output logic [ALL_DEVICES-1:0][15:0]       o_dev_count,
  output logic [ALL_DEVICES-1:0]             o_failed,
  output logic                               o_ev_dev_failed,
  output logic                               o_ev_corrected,
  output logic                               o_ev_uncorr,

  output logic                               o_err_valid,
  output err_rec_t                           o_err_rec,
  output logic                               o_stat_bg_slot,
  output logic                               o_stat_rh_request
);

endmodule
