// ============================================================================
// mcc_rowhammer.sv : per-bank space-saving activation tables
// ============================================================================

module mcc_rowhammer #(
  parameter int BANK_W  = 7,
  parameter int ROW_W   = 17,
  parameter int ENTRIES = 64,
  parameter int COUNT_W = 16,
  parameter int QUEUE   = 8,
  parameter int CHECKS  = 9,
  localparam int TABLE_W = ENTRIES * (1 + ROW_W + COUNT_W) + COUNT_W
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Configuration
  input  logic [COUNT_W-1:0]            i_threshold,
  input  logic [31:0]                   i_clear_interval,
  input  logic [7:0]                    i_trc,

  // Candidate checks ahead of the issue choice
  input  logic [CHECKS-1:0][BANK_W-1:0] i_chk_bank,
  input  logic [CHECKS-1:0][ROW_W-1:0]  i_chk_row,
  output logic [CHECKS-1:0]             o_chk_held,
  output logic [CHECKS-1:0]             o_chk_wait,
  output logic                          o_issue_ok,

  // Issued access, counted as one activation
  input  logic                          i_issue_valid,
  input  logic [BANK_W-1:0]             i_issue_bank,
  input  logic [ROW_W-1:0]              i_issue_row,

  // Neighbour-refresh requests
  output logic                          o_nrr_valid,
  input  logic                          i_nrr_ready,
  output logic [BANK_W-1:0]             o_nrr_bank,
  output logic [ROW_W-1:0]              o_nrr_row,

  // Window start and table updates, for checkers
  output logic                          o_clear,
  output logic [COUNT_W-1:0]            o_threshold,
  output logic                          o_obs_valid,
  output logic [BANK_W-1:0]             o_obs_bank,
  output logic [ROW_W-1:0]              o_obs_row,
  output logic                          o_obs_request,
  output logic [COUNT_W:0]              o_obs_estimate,
  output logic [TABLE_W-1:0]            o_obs_table
);

  localparam int BANKS   = 1 << BANK_W;
  localparam int QCOUNT_W = $clog2(QUEUE + 1);
  localparam int LIMIT_W = COUNT_W + 7 + 8;
  localparam int CMP_W   = (LIMIT_W > 32) ? LIMIT_W : 32;

  // ==========================================================================
  // Window threshold and clear interval
  // ==========================================================================

  logic [COUNT_W-1:0]  threshold_r;
  logic [COUNT_W-1:0]  near_level_r;
  logic [COUNT_W+7:0]  limit_part_r;
  logic [LIMIT_W-1:0]  limit_r;
  logic [7:0]          trc_r;
  logic [31:0]         program_r;
  logic [31:0]         interval;
  logic [31:0]         interval_last_r;
  logic [31:0]         timer_r;
  logic                clear_pending_r;
  logic                clear;
  logic                threshold_change;
  logic                s1_valid;
  logic [BANK_W-1:0]   s1_bank;
  logic                s2_valid;
  logic [BANK_W-1:0]   s2_bank;
  logic                issue_any;

  function automatic logic [COUNT_W-1:0] at_least_one(input logic [COUNT_W-1:0] value);
    at_least_one = (value == '0) ? COUNT_W'(1) : value;
  endfunction

  // Registered copies of tRC and the programmed interval keep the ports off
  // the limit product and the interval select. A changed register reaches
  // the timer compare two cycles late (three for tRC), which a window of
  // many tRC does not notice.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trc_r     <= '1;
      program_r <= '0;
    end else begin
      trc_r     <= i_trc;
      program_r <= i_clear_interval;
    end
  end

  // The hardware limit is threshold x 65 x tRC, computed over two stages:
  // threshold x tRC, then x 65 by a shift and an add
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_part_r <= '1;
      limit_r      <= '1;
    end else begin
      limit_part_r <= (COUNT_W + 8)'(threshold_r) * (COUNT_W + 8)'(trc_r);
      limit_r      <= {limit_part_r, 6'b0} + LIMIT_W'(limit_part_r);
    end
  end

  always_comb begin
    logic [CMP_W-1:0] limit_wide;
    logic [CMP_W-1:0] program_wide;
    limit_wide   = CMP_W'(limit_r);
    program_wide = CMP_W'(program_r);
    interval     = (program_wide == '0 || limit_wide < program_wide) ? limit_wide[31:0]
                                                                      : program_r;
  end

  // Last timer value before a clear, registered so that the timer meets
  // only a flop. It is interval - 1, and zero for an interval of zero,
  // which clears at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_last_r <= '1;
    end else begin
      interval_last_r <= (interval == '0) ? '0 : interval - 1'b1;
    end
  end

  // A clear waits for the table pipeline to drain so that no update from
  // the old window is written into the new one
  assign clear = clear_pending_r && !s1_valid && !s2_valid;

  // Counts of the old window are not bounded by a lower threshold, so a
  // changed threshold clears the tables rather than waiting for the timer
  assign threshold_change = (at_least_one(i_threshold) != threshold_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r     <= at_least_one(i_threshold);
      near_level_r    <= at_least_one(i_threshold) - 1'b1;
      timer_r         <= '0;
      clear_pending_r <= 1'b0;
    end else if (clear) begin
      threshold_r     <= at_least_one(i_threshold);
      near_level_r    <= at_least_one(i_threshold) - 1'b1;
      timer_r         <= '0;
      clear_pending_r <= 1'b0;
    end else begin
      if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end
      if (timer_r >= interval_last_r || threshold_change) begin
        clear_pending_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================

  logic [BANKS-1:0]    near;
  logic                req_valid;
  logic [BANK_W-1:0]   req_bank;
  logic [ROW_W-1:0]    req_row;

  mcc_rh_table #(
    .BANK_W  (BANK_W),
    .ROW_W   (ROW_W),
    .ENTRIES (ENTRIES),
    .COUNT_W (COUNT_W)
  ) u_table (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_threshold    (threshold_r),
    .i_near_level   (near_level_r),
    .i_clear        (clear),
    .i_valid        (issue_any),
    .i_bank         (i_issue_bank),
    .i_row          (i_issue_row),
    .o_s1_valid     (s1_valid),
    .o_s1_bank      (s1_bank),
    .o_s2_valid     (s2_valid),
    .o_s2_bank      (s2_bank),
    .o_near         (near),
    .o_req_valid    (req_valid),
    .o_req_bank     (req_bank),
    .o_req_row      (req_row),
    .o_obs_valid    (o_obs_valid),
    .o_obs_bank     (o_obs_bank),
    .o_obs_row      (o_obs_row),
    .o_obs_estimate (o_obs_estimate),
    .o_obs_table    (o_obs_table)
  );

  assign issue_any     = i_issue_valid;
  assign o_obs_request = req_valid;
  assign o_clear       = clear;
  assign o_threshold   = threshold_r;

  // ==========================================================================
  // Request queue
  // ==========================================================================

  logic [QCOUNT_W-1:0] queue_count;

  mcc_rh_queue #(
    .BANK_W (BANK_W),
    .ROW_W  (ROW_W),
    .DEPTH  (QUEUE),
    .CHECKS (CHECKS)
  ) u_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (req_valid),
    .i_push_bank (req_bank),
    .i_push_row  (req_row),
    .o_count     (queue_count),
    .o_nrr_valid (o_nrr_valid),
    .i_nrr_ready (i_nrr_ready),
    .o_nrr_bank  (o_nrr_bank),
    .o_nrr_row   (o_nrr_row),
    .i_chk_bank  (i_chk_bank),
    .i_chk_row   (i_chk_row),
    .o_chk_held  (o_chk_held)
  );

  // ==========================================================================
  // Issue checks
  // ==========================================================================

  // With a threshold of one, a bank fresh from a clear is already one
  // access from it
  logic all_near_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_near_r <= 1'b1;
    end else begin
      all_near_r <= (near_level_r == '0);
    end
  end

  // Every access in flight may push one request, so issue stops while the
  // queue could not take all of them. While a bank may be one access from
  // its threshold it takes no access until the previous one is counted.
  assign o_issue_ok = !clear_pending_r
                   && ((QCOUNT_W+1)'(queue_count) + (QCOUNT_W+1)'(s1_valid) + (QCOUNT_W+1)'(s2_valid)
                       < (QCOUNT_W+1)'(QUEUE));

  // The near flag is read at the counting stage's bank, which a candidate of
  // another bank does not need, so no candidate's bank selects among the
  // flags
  logic s2_near;

  assign s2_near = s2_valid && (near[s2_bank] || all_near_r);

  always_comb begin
    for (int c = 0; c < CHECKS; c++) begin
      o_chk_wait[c] = (s1_valid && s1_bank == i_chk_bank[c])
                   || (s2_near && s2_bank == i_chk_bank[c]);
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Every count and spill value of a table stays below the window threshold,
  // and a bank one access from it is marked near. Simulation checks each
  // table as it is written; the proofs check every stored table, because
  // induction starts from any state.
`ifndef SYNTHESIS
  `define MCC_ROWHAMMER_INVARIANTS
`endif
`ifdef FORMAL
  `define MCC_ROWHAMMER_INVARIANTS
`endif

`ifdef MCC_ROWHAMMER_INVARIANTS
  localparam int ENTRY_W = 1 + ROW_W + COUNT_W;

  function automatic logic table_below(input logic [TABLE_W-1:0] bank_table,
                                       input logic [COUNT_W-1:0] limit);
    table_below = (bank_table[COUNT_W-1:0] < limit);
    for (int k = 0; k < ENTRIES; k++) begin
      if (bank_table[COUNT_W + ENTRY_W*k + ENTRY_W - 1]
          && bank_table[COUNT_W + ENTRY_W*k +: COUNT_W] >= limit) begin
        table_below = 1'b0;
      end
    end
  endfunction

  function automatic logic table_near(input logic [TABLE_W-1:0] bank_table,
                                      input logic [COUNT_W-1:0] level);
    table_near = (bank_table[COUNT_W-1:0] >= level);
    for (int k = 0; k < ENTRIES; k++) begin
      if (bank_table[COUNT_W + ENTRY_W*k + ENTRY_W - 1]
          && bank_table[COUNT_W + ENTRY_W*k +: COUNT_W] >= level) begin
        table_near = 1'b1;
      end
    end
  endfunction

  logic threshold_ok;
  logic queue_room_ok;

  assign threshold_ok  = (threshold_r != '0) && (near_level_r == threshold_r - 1'b1)
                         && (!(s1_valid || s2_valid) || all_near_r == (near_level_r == '0));
  assign queue_room_ok = ((QCOUNT_W+2)'(queue_count) + (QCOUNT_W+2)'(s1_valid)
                          + (QCOUNT_W+2)'(s2_valid) <= (QCOUNT_W+2)'(QUEUE));
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_issue_allowed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> o_issue_ok);

  a_interval_clamped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    interval <= program_r || program_r == '0);

  a_threshold_set : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    threshold_ok);

  a_queue_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_room_ok);

  a_table_below : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_obs_valid |-> table_below(o_obs_table, threshold_r));

  a_near_marked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_obs_valid && near_level_r != '0 && table_near(o_obs_table, near_level_r)
    |=> near[$past(o_obs_bank)]);
`endif

`ifdef FORMAL
`ifndef MCC_RAM_MACROS
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (threshold_ok);
      assert (queue_room_ok);
      for (int b = 0; b < BANKS; b++) begin
        if (u_table.bank_live_r[b]) begin
          assert (table_below(u_table.u_ram.g_flops.mem[b], threshold_r));
          assert (near_level_r == '0 || near[b]
                  || !table_near(u_table.u_ram.g_flops.mem[b], near_level_r));
        end
      end
    end
  end
`endif
`endif
`undef MCC_ROWHAMMER_INVARIANTS

endmodule
