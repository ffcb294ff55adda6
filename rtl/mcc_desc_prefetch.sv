// ============================================================================
// mcc_desc_prefetch.sv : stream detector for descriptor prefetch
// ============================================================================

module mcc_desc_prefetch
  import mcc_pkg::*;
#(
  parameter int STREAMS = 16
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  cfg_t                    i_cfg,

  // Demand segments seen by the descriptor pipeline
  input  logic                    i_demand_valid,
  input  logic [SEG_W-1:0]        i_demand_seg,

  // Demand miss that merged into a prefetch still in flight
  input  logic                    i_late,

  // Prefetch probes
  output logic                    o_pf_valid,
  input  logic                    i_pf_ready,
  output logic [SEG_W-1:0]        o_pf_seg
);

endmodule
