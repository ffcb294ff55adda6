// ============================================================================
// mcc_tb_probe.sv : error log offer probe for reach checks
// ============================================================================

package mcc_tb_probe_pkg;

  longint unsigned log_offers[$];

endpackage

module mcc_tb_log_probe (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_codec_valid
);

  always @(posedge i_clk) begin
    if (i_rst_n && i_codec_valid) mcc_tb_probe_pkg::log_offers.push_back(mcc_tb_pkg::cycle);
  end

endmodule

// Read only: the cycles in which the codec offers a record to the log
bind mcc_regfile mcc_tb_log_probe u_log_probe (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_codec_valid (i_err_valid[0])
);
