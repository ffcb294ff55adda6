// ============================================================================
// mcc_regfile.sv : AXI4-Lite registers, error log and interrupt
// ============================================================================

module mcc_regfile
  import mcc_pkg::*;
  import mcc_reg_pkg::*;
#(
  parameter int ERR_SOURCES = 5
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // AXI4-Lite slave
  input  logic                          i_awvalid,
  output logic                          o_awready,
  input  logic [LITE_ADDR_W-1:0]        i_awaddr,
  input  logic                          i_wvalid,
  output logic                          o_wready,
  input  logic [LITE_DATA_W-1:0]        i_wdata,
  input  logic [LITE_DATA_W/8-1:0]      i_wstrb,
  output logic                          o_bvalid,
  input  logic                          i_bready,
  output logic [1:0]                    o_bresp,
  input  logic                          i_arvalid,
  output logic                          o_arready,
  input  logic [LITE_ADDR_W-1:0]        i_araddr,
  output logic                          o_rvalid,
  input  logic                          i_rready,
  output logic [LITE_DATA_W-1:0]        o_rdata,
  output logic [1:0]                    o_rresp,

  // Configuration and command pulses
  output cfg_t                          o_cfg,
  output cmd_t                          o_cmd,

  // Status, statistics and device counters
  input  status_t                       i_status,
  input  stat_ev_t                      i_stat_ev,
  input  logic [ALL_DEVICES-1:0][15:0]  i_dev_count,

  // Interrupt events, one-cycle pulses
  input  logic [IRQ_SOURCES-1:0]        i_irq_ev,

  // Error records; source 0 has priority and is never refused
  input  logic [ERR_SOURCES-1:0]        i_err_valid,
  output logic [ERR_SOURCES-1:0]        o_err_ready,
  input  err_rec_t [ERR_SOURCES-1:0]    i_err_rec,

  output logic                          o_irq
);

endmodule
