// ============================================================================
// mcc_space_mgr.sv : free-chunk stack, init, deallocate and recompaction
// ============================================================================

module mcc_space_mgr
  import mcc_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [AGE_W-1:0]        i_now,
  input  cfg_t                    i_cfg,
  input  logic                    i_init,
  input  logic                    i_dealloc,
  input  logic                    i_pause,          // flush in progress

  // Stack top to the descriptor pipeline
  output logic                    o_stk_valid,
  output logic [CHUNK_W-1:0]      o_stk_chunk,
  input  logic                    i_stk_pop,

  // Chunks released by the descriptor pipeline
  input  logic                    i_free_valid,
  output logic                    o_free_ready,
  input  logic [CHUNK_W-1:0]      i_free_chunk,

  // Background descriptor-pipeline requests
  output logic                    o_bg_valid,
  input  logic                    i_bg_ready,
  output pipe_req_t               o_bg_req,
  output desc_t                   o_bg_desc,

  // Recompaction
  input  logic                    i_lock_valid,
  input  logic [SEG_W-1:0]        i_lock_seg,
  input  desc_t                   i_lock_desc,
  input  logic                    i_rc_valid,
  output logic                    o_rc_ready,
  input  logic [SEG_W-1:0]        i_rc_seg,
  input  logic                    i_rc_write,
  output logic [SEG_W-1:0]        o_seg_query,
  input  logic                    i_seg_busy,
  output logic                    o_unpark,

  // Downstream (TAG_STACK and TAG_RECOMP)
  output logic                    o_ds_valid,
  input  logic                    i_ds_ready,
  output ds_req_t                 o_ds_req,
  output logic [DS_DATA_W-1:0]    o_ds_wdata,
  input  logic                    i_rsp_valid,
  input  ds_rsp_t                 i_rsp,
  input  logic [DS_DATA_W-1:0]    i_rsp_data,

  // Status and events
  output logic                    o_init_done,
  output logic                    o_init_busy,
  output logic                    o_dealloc_busy,
  output logic                    o_recomp_busy,
  output logic                    o_stack_empty,
  output logic [6:0]              o_stack_depth,
  output logic [CHUNK_W-1:0]      o_free_chunks,
  output logic                    o_ev_init_done,
  output logic                    o_ev_dealloc_done,
  output logic                    o_ev_stack_empty,

  output logic                    o_err_valid,
  input  logic                    i_err_ready,
  output err_rec_t                o_err_rec
);

endmodule
