// ============================================================================
// mcc_desc_cache.sv : descriptor cache, MSHRs and placement pipeline
// ============================================================================

module mcc_desc_cache
  import mcc_pkg::*;
#(
  parameter int DESC_ENTRIES = 2048,
  parameter int TRACKERS     = 128,
  parameter bit PREFETCH_EN  = 1'b1,
  localparam int BG_PORTS    = 2
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic [AGE_W-1:0]           i_now,
  input  cfg_t                       i_cfg,

  // Init invalidates every entry; flush writes back every dirty entry
  input  logic                       i_init,
  input  logic                       i_flush,
  input  logic                       i_quiesced,
  output logic                       o_flush_busy,
  output logic                       o_flush_done,
  output logic                       o_hold,

  // Requests from the tracker pool
  input  logic                       i_req_valid,
  output logic                       o_req_ready,
  input  pipe_req_t                  i_req,

  // Background requests: 0 space manager, 1 scrubber
  input  logic [BG_PORTS-1:0]        i_bg_valid,
  output logic [BG_PORTS-1:0]        o_bg_ready,
  input  pipe_req_t [BG_PORTS-1:0]   i_bg_req,
  input  desc_t                      i_bg_desc,

  // Results towards the burst check
  output logic                       o_bop_valid,
  input  logic                       i_bop_ready,
  output burst_op_t                  o_bop,

  // Recompaction lock grant with the segment's descriptor
  output logic                       o_lock_valid,
  output logic [SEG_W-1:0]           o_lock_seg,
  output desc_t                      o_lock_desc,

  // Recompaction candidates
  output logic                       o_rc_valid,
  input  logic                       i_rc_ready,
  output logic [SEG_W-1:0]           o_rc_seg,
  output logic                       o_rc_write,

  // Free stack top and chunk release
  input  logic                       i_stk_valid,
  input  logic [CHUNK_W-1:0]         i_stk_chunk,
  output logic                       o_stk_pop,
  output logic                       o_free_valid,
  input  logic                       i_free_ready,
  output logic [CHUNK_W-1:0]         o_free_chunk,

  // Descriptor fills and write-backs
  output logic                       o_ds_valid,
  input  logic                       i_ds_ready,
  output ds_req_t                    o_ds_req,
  output logic [DS_DATA_W-1:0]       o_ds_wdata,
  input  logic                       i_rsp_valid,
  input  ds_rsp_t                    i_rsp,
  input  logic [DS_DATA_W-1:0]       i_rsp_data,

  // Prefetcher
  output logic                       o_demand_valid,
  output logic [SEG_W-1:0]           o_demand_seg,
  input  logic                       i_pf_valid,
  output logic                       o_pf_ready,
  input  logic [SEG_W-1:0]           i_pf_seg,
  output logic                       o_pf_late,

  // Errors and statistics
  output logic                       o_err_valid,
  input  logic                       i_err_ready,
  output err_rec_t                   o_err_rec,
  output logic                       o_stat_hit,
  output logic                       o_stat_miss,
  output logic                       o_stat_pf_issued,
  output logic                       o_stat_pf_useful
);

endmodule
