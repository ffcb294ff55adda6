// ============================================================================
// mcc_addr_map.sv : DRAM address fields and row-hammer gate
// ============================================================================

module mcc_addr_map
  import mcc_pkg::*;
#(
  parameter bit ROWHAMMER_EN = 1'b1,
  parameter int CHECKS       = 9
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                                 i_cfg,  // row-hammer fields only
  /* verilator lint_on UNUSEDSIGNAL */

  // Candidates ahead of the issue choice
  input  logic [CHECKS-1:0][BURST_ADDR_W-1:0]  i_chk_burst,
  output logic [CHECKS-1:0]                    o_chk_held,
  output logic [CHECKS-1:0]                    o_chk_wait,
  output logic                                 o_issue_ok,

  // Chosen command, counted as one activation
  input  logic                                 i_issue_valid,
  input  logic [BURST_ADDR_W-1:0]              i_issue_burst,
  output logic [DRAM_ADDR_W-1:0]               o_issue_addr,

  // Neighbour-refresh requests
  output logic                                 o_nrr_valid,
  input  logic                                 i_nrr_ready,
  output logic                                 o_nrr_subch,
  output logic                                 o_nrr_rank,
  output logic [MAP_BANK_W-1:0]                o_nrr_bank,
  output logic [MAP_ROW_W-1:0]                 o_nrr_row,
  output logic                                 o_stat_rh_request
);

  // Burst number bits of the map fields
  localparam int SUBCH_BIT = MAP_SUBCH_BIT - 6;
  localparam int BANK_LSB  = MAP_BANK_LSB - 6;
  localparam int RANK_BIT  = MAP_RANK_BIT - 6;
  localparam int ROW_LSB   = MAP_ROW_LSB - 6;

  assign o_issue_addr = {i_issue_burst, 6'b0};

  if (ROWHAMMER_EN) begin : g_tracker

    // ========================================================================
    // Row-hammer tracker
    // ========================================================================

    logic [CHECKS-1:0][BANK_IDX_W-1:0] chk_bank;
    logic [CHECKS-1:0][MAP_ROW_W-1:0]  chk_row;
    logic [BANK_IDX_W-1:0]             nrr_bank;
    logic [BANK_IDX_W-1:0]             issue_bank;
    logic [MAP_ROW_W-1:0]              issue_row;

    assign issue_bank = {i_issue_burst[SUBCH_BIT], i_issue_burst[RANK_BIT],
                         i_issue_burst[BANK_LSB+:MAP_BANK_W]};
    assign issue_row  = i_issue_burst[ROW_LSB+:MAP_ROW_W];

    always_comb begin
      for (int c = 0; c < CHECKS; c++) begin
        chk_bank[c] = {i_chk_burst[c][SUBCH_BIT], i_chk_burst[c][RANK_BIT],
                       i_chk_burst[c][BANK_LSB+:MAP_BANK_W]};
        chk_row[c]  = i_chk_burst[c][ROW_LSB+:MAP_ROW_W];
      end
    end

    // Observation ports serve the formal harness and unit tests only
    /* verilator lint_off UNUSEDSIGNAL */
    logic                                   obs_clear;
    logic [15:0]                            obs_threshold;
    logic                                   obs_valid;
    logic [BANK_IDX_W-1:0]                  obs_bank;
    logic [MAP_ROW_W-1:0]                   obs_row;
    logic                                   obs_request;
    logic [16:0]                            obs_estimate;
    logic [64*(1+MAP_ROW_W+16)+16-1:0]      obs_table;
    /* verilator lint_on UNUSEDSIGNAL */

    mcc_rowhammer #(
      .BANK_W  (BANK_IDX_W),
      .ROW_W   (MAP_ROW_W),
      .ENTRIES (64),
      .COUNT_W (16),
      .QUEUE   (8),
      .CHECKS  (CHECKS)
    ) u_rowhammer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_threshold      (i_cfg.rh_threshold),
      .i_clear_interval (i_cfg.rh_clear_interval),
      .i_trc            (i_cfg.trc),
      .i_chk_bank       (chk_bank),
      .i_chk_row        (chk_row),
      .o_chk_held       (o_chk_held),
      .o_chk_wait       (o_chk_wait),
      .o_issue_ok       (o_issue_ok),
      .i_issue_valid    (i_issue_valid),
      .i_issue_bank     (issue_bank),
      .i_issue_row      (issue_row),
      .o_nrr_valid      (o_nrr_valid),
      .i_nrr_ready      (i_nrr_ready),
      .o_nrr_bank       (nrr_bank),
      .o_nrr_row        (o_nrr_row),
      .o_clear          (obs_clear),
      .o_threshold      (obs_threshold),
      .o_obs_valid      (obs_valid),
      .o_obs_bank       (obs_bank),
      .o_obs_row        (obs_row),
      .o_obs_request    (obs_request),
      .o_obs_estimate   (obs_estimate),
      .o_obs_table      (obs_table)
    );

    assign o_nrr_subch       = nrr_bank[BANK_IDX_W-1];
    assign o_nrr_rank        = nrr_bank[BANK_IDX_W-2];
    assign o_nrr_bank        = nrr_bank[MAP_BANK_W-1:0];
    assign o_stat_rh_request = o_nrr_valid && i_nrr_ready;

  end else begin : g_no_tracker

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = ^{i_clk, i_rst_n, i_chk_burst, i_issue_valid, i_nrr_ready};
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_chk_held        = '0;
    assign o_chk_wait        = '0;
    assign o_issue_ok        = 1'b1;
    assign o_nrr_valid       = 1'b0;
    assign o_nrr_subch       = 1'b0;
    assign o_nrr_rank        = 1'b0;
    assign o_nrr_bank        = '0;
    assign o_nrr_row         = '0;
    assign o_stat_rh_request = 1'b0;

  end

endmodule
