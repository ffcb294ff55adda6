// ============================================================================
// mcc_tracker_pool.sv : slots, hazard checks, line buffers and return path
// ============================================================================

module mcc_tracker_pool
  import mcc_pkg::*;
#(
  parameter int TRACKERS = 128,
  localparam int HSLOT_W   = $clog2(TRACKERS),
  localparam int WRITE_CAP = TRACKERS * 3 / 4
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [AGE_W-1:0]        i_now,

  // Line requests from the host port
  input  logic                    i_req_valid,
  output logic                    o_req_ready,
  input  host_req_t               i_req,
  input  logic [HOST_DATA_W-1:0]  i_req_wdata,
  input  logic [HOST_STRB_W-1:0]  i_req_wstrb,
  output logic [HSLOT_W-1:0]      o_alloc_slot,

  // Descriptor pipeline requests
  output logic                    o_pipe_valid,
  input  logic                    i_pipe_ready,
  output pipe_req_t               o_pipe_req,

  // Descriptor pipeline results, in arrival order at the burst check
  input  logic                    i_bop_valid,
  output logic                    o_bop_ready,
  input  burst_op_t               i_bop,

  // Granted line reads towards the downstream arbiter
  output logic                    o_ds_valid,
  input  logic                    i_ds_ready,
  output ds_req_t                 o_ds_req,

  // Decoded downstream responses (TAG_LINE taken here)
  input  logic                    i_rsp_valid,
  input  ds_rsp_t                 i_rsp,
  input  logic [DS_DATA_W-1:0]    i_rsp_data,

  // Decompressed read lines to the host port
  output logic                    o_ret_valid,
  output logic [HSLOT_W-1:0]      o_ret_slot,
  output logic [HOST_DATA_W-1:0]  o_ret_data,
  output logic [1:0]              o_ret_resp,
  output logic                    o_ret_to_host,

  // Sealed write groups and scrub rewrites to the burst writer
  output logic                    o_grp_valid,
  input  logic                    i_grp_ready,
  output group_t                  o_grp,

  // Write line buffer read port for the burst writer, data one cycle later
  input  logic                    i_wbuf_re,
  input  logic [HSLOT_W-1:0]      i_wbuf_slot,
  output logic [HOST_DATA_W-1:0]  o_wbuf_data,
  output logic [HOST_STRB_W-1:0]  o_wbuf_strb,

  // Burst writer completions, one slot per cycle
  input  logic                    i_bw_done_valid,
  output logic                    o_bw_done_ready,
  input  logic [SLOT_W-1:0]       i_bw_done_slot,
  input  logic [1:0]              i_bw_done_resp,
  input  logic                    i_bw_brel_valid,
  input  logic [SLOT_W-1:0]       i_bw_brel_slot,

  // Partial-write merge: oldest slot with its old line captured
  output logic                    o_mrg_pend_valid,
  output logic [HSLOT_W-1:0]      o_mrg_pend_slot,
  input  logic                    i_mrg_take,
  input  logic                    i_mrg_valid,
  output logic                    o_mrg_ready,
  input  logic [HSLOT_W-1:0]      i_mrg_slot,
  input  logic [HOST_DATA_W-1:0]  i_mrg_data,

  // Host port bookkeeping
  input  logic                    i_rsent_valid,
  input  logic [HSLOT_W-1:0]      i_rsent_slot,
  output logic                    o_wdone_valid,
  output logic [HSLOT_W-1:0]      o_wdone_slot,
  output logic [1:0]              o_wdone_resp,

  // Space manager
  input  logic                    i_unpark,
  output logic [7:0]              o_parked,
  input  logic [SEG_W-1:0]        i_seg_query,
  output logic                    o_seg_busy,

  // Flush support
  output logic                    o_idle,
  output logic                    o_quiesced,

  // Errors and statistics
  output logic                    o_err_valid,
  input  logic                    i_err_ready,
  output err_rec_t                o_err_rec,
  output logic                    o_stat_read,
  output logic                    o_stat_write
);

endmodule
