// ============================================================================
// mcc_scrubber.sv : patrol scrub over descriptors and live bursts
// ============================================================================

module mcc_scrubber
  import mcc_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [AGE_W-1:0]        i_now,
  input  cfg_t                    i_cfg,
  input  logic                    i_pause,        // flush, init or deallocate
  input  logic                    i_init_done,

  // Downstream reads (TAG_SCRUB)
  output logic                    o_ds_valid,
  input  logic                    i_ds_ready,
  output ds_req_t                 o_ds_req,
  input  logic                    i_rsp_valid,
  input  ds_rsp_t                 i_rsp,
  input  logic [DS_DATA_W-1:0]    i_rsp_data,

  // Scrub rewrites and descriptor fixes through the descriptor pipeline
  output logic                    o_bg_valid,
  input  logic                    i_bg_ready,
  output pipe_req_t               o_bg_req,

  output logic                    o_err_valid,
  input  logic                    i_err_ready,
  output err_rec_t                o_err_rec
);

endmodule
