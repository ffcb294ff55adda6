// ============================================================================
// mcc_burst_writer.sv : write groups, read-modify-write and partial merge
// ============================================================================

module mcc_burst_writer
  import mcc_pkg::*;
#(
  parameter int TRACKERS = 128,
  parameter int CONTEXTS = 8,
  localparam int HSLOT_W = $clog2(TRACKERS)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Sealed groups and scrub rewrites
  input  logic                    i_grp_valid,
  output logic                    o_grp_ready,
  input  group_t                  i_grp,

  // Write line buffer, data one cycle after o_wbuf_re
  output logic                    o_wbuf_re,
  output logic [HSLOT_W-1:0]      o_wbuf_slot,
  input  logic [HOST_DATA_W-1:0]  i_wbuf_data,
  input  logic [HOST_STRB_W-1:0]  i_wbuf_strb,

  // Downstream reads and writes (TAG_RMW)
  output logic                    o_ds_valid,
  input  logic                    i_ds_ready,
  output ds_req_t                 o_ds_req,
  output logic [DS_DATA_W-1:0]    o_ds_wdata,
  input  logic                    i_rsp_valid,
  input  ds_rsp_t                 i_rsp,
  input  logic [DS_DATA_W-1:0]    i_rsp_data,

  // Member completions, one per cycle, and burst release by group leader
  output logic                    o_done_valid,
  input  logic                    i_done_ready,
  output logic [SLOT_W-1:0]       o_done_slot,
  output logic [1:0]              o_done_resp,
  output logic                    o_brel_valid,
  output logic [SLOT_W-1:0]       o_brel_slot,

  // Partial-write merge
  input  logic                    i_mrg_pend_valid,
  input  logic [HSLOT_W-1:0]      i_mrg_pend_slot,
  output logic                    o_mrg_take,
  output logic                    o_rb_valid,
  input  logic                    i_rb_ready,
  output logic [HSLOT_W-1:0]      o_rb_slot,
  input  logic                    i_rb_data_valid,
  input  logic [HOST_DATA_W-1:0]  i_rb_data,
  output logic                    o_mrg_valid,
  input  logic                    i_mrg_ready,
  output logic [HSLOT_W-1:0]      o_mrg_slot,
  output logic [HOST_DATA_W-1:0]  o_mrg_data
);

endmodule
