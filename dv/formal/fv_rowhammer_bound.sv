// ============================================================================
// fv_rowhammer_bound.sv : activation bound harness for the row-hammer tracker
// ============================================================================

module fv_rowhammer_bound #(
  parameter int BANK_W  = 1,
  parameter int ROW_W   = 2,
  parameter int ENTRIES = 2,
  parameter int COUNT_W = 3,
  parameter int QUEUE   = 2
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [COUNT_W-1:0] i_threshold,
  input  logic [31:0]        i_clear_interval,
  input  logic               i_want,
  input  logic [BANK_W-1:0]  i_bank,
  input  logic [ROW_W-1:0]   i_row,
  input  logic               i_nrr_ready,
  output logic               o_bound_ok
);

  localparam int BANKS   = 1 << BANK_W;
  localparam int ROWS    = 1 << ROW_W;
  localparam int ENTRY_W = 1 + ROW_W + COUNT_W;
  localparam int TABLE_W = ENTRIES * ENTRY_W + COUNT_W;
  localparam int TRUE_W  = COUNT_W + 2;

  // tRC of one cycle keeps the interval limit at threshold x 65; windows
  // that end inside the proof depth come from short programmed intervals
  localparam logic [7:0] TRC = 8'd1;

  // ==========================================================================
  // Tracker with one candidate, issued whenever it may go
  // ==========================================================================

  logic               held;
  logic               bank_wait;
  logic               issue_ok;
  logic               issue;
  logic               nrr_valid;
  logic [BANK_W-1:0]  nrr_bank;
  logic [ROW_W-1:0]   nrr_row;
  logic               clear;
  logic [COUNT_W-1:0] threshold;
  logic               obs_valid;
  logic [BANK_W-1:0]  obs_bank;
  logic [ROW_W-1:0]   obs_row;
  logic               obs_request;
  logic [COUNT_W:0]   obs_estimate;
  logic [TABLE_W-1:0] obs_table;

  mcc_rowhammer #(
    .BANK_W  (BANK_W),
    .ROW_W   (ROW_W),
    .ENTRIES (ENTRIES),
    .COUNT_W (COUNT_W),
    .QUEUE   (QUEUE),
    .CHECKS  (1)
  ) dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_threshold      (i_threshold),
    .i_clear_interval (i_clear_interval),
    .i_trc            (TRC),
    .i_chk_bank       (i_bank),
    .i_chk_row        (i_row),
    .o_chk_held       (held),
    .o_chk_wait       (bank_wait),
    .o_issue_ok       (issue_ok),
    .i_issue_valid    (issue),
    .i_issue_bank     (i_bank),
    .i_issue_row      (i_row),
    .o_nrr_valid      (nrr_valid),
    .i_nrr_ready      (i_nrr_ready),
    .o_nrr_bank       (nrr_bank),
    .o_nrr_row        (nrr_row),
    .o_clear          (clear),
    .o_threshold      (threshold),
    .o_obs_valid      (obs_valid),
    .o_obs_bank       (obs_bank),
    .o_obs_row        (obs_row),
    .o_obs_request    (obs_request),
    .o_obs_estimate   (obs_estimate),
    .o_obs_table      (obs_table)
  );

  assign issue = i_want && !held && !bank_wait && issue_ok;

  // ==========================================================================
  // True counts and the estimate seen through the table updates
  // ==========================================================================

  // issued: accesses sent since the row's last refresh or the window start
  // counted: the same, once the tracker has processed them
  logic [BANKS-1:0][ROWS-1:0][TRUE_W-1:0] issued_r;
  logic [BANKS-1:0][ROWS-1:0][TRUE_W-1:0] counted_r;
  logic [BANKS-1:0][ROWS-1:0]             pending_r;
  logic [BANKS-1:0][TABLE_W-1:0]          table_r;
  logic [COUNT_W-1:0]                     window_threshold_r;
  logic                                   started_r;

  function automatic logic [COUNT_W-1:0] at_least_one(input logic [COUNT_W-1:0] value);
    at_least_one = (value == '0) ? COUNT_W'(1) : value;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r           <= '0;
      counted_r          <= '0;
      pending_r          <= '0;
      table_r            <= '0;
      window_threshold_r <= at_least_one(i_threshold);
      started_r          <= 1'b1;
    end else if (clear) begin
      issued_r           <= '0;
      counted_r          <= '0;
      table_r            <= '0;
      window_threshold_r <= at_least_one(i_threshold);
      if (nrr_valid && i_nrr_ready) begin
        pending_r[nrr_bank][nrr_row] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int r = 0; r < ROWS; r++) begin
          logic mitigated;
          mitigated = nrr_valid && i_nrr_ready && nrr_bank == BANK_W'(b) && nrr_row == ROW_W'(r);
          if (mitigated) begin
            issued_r[b][r]  <= '0;
            counted_r[b][r] <= '0;
            pending_r[b][r] <= 1'b0;
          end else begin
            if (issue && i_bank == BANK_W'(b) && i_row == ROW_W'(r) && issued_r[b][r] != '1) begin
              issued_r[b][r] <= issued_r[b][r] + 1'b1;
            end
            if (obs_valid && obs_bank == BANK_W'(b) && obs_row == ROW_W'(r)) begin
              if (counted_r[b][r] != '1) begin
                counted_r[b][r] <= counted_r[b][r] + 1'b1;
              end
              if (obs_request) begin
                pending_r[b][r] <= 1'b1;
              end
            end
          end
        end
        if (obs_valid && obs_bank == BANK_W'(b)) begin
          table_r[b] <= obs_table;
        end
      end
    end
  end

  // Estimate of a row: the threshold while its refresh is pending, else its
  // entry, else the bank's spill value
  function automatic logic [TRUE_W-1:0] estimate_of(input logic [TABLE_W-1:0] bank_table,
                                                    input logic [ROW_W-1:0] row,
                                                    input logic pending,
                                                    input logic [COUNT_W-1:0] limit);
    logic [TRUE_W-1:0] value;
    value = TRUE_W'(bank_table[COUNT_W-1:0]);
    for (int k = 0; k < ENTRIES; k++) begin
      logic [ENTRY_W-1:0] entry;
      entry = bank_table[COUNT_W + ENTRY_W*k +: ENTRY_W];
      if (entry[ENTRY_W-1] && entry[COUNT_W +: ROW_W] == row) begin
        value = TRUE_W'(entry[COUNT_W-1:0]);
      end
    end
    if (pending) begin
      value = TRUE_W'(limit);
    end
    estimate_of = value;
  endfunction

  always_comb begin
    o_bound_ok = (threshold == window_threshold_r);
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic [TRUE_W-1:0] estimate;
        estimate = estimate_of(table_r[b], ROW_W'(r), pending_r[b][r], window_threshold_r);
        if (issued_r[b][r] > TRUE_W'(window_threshold_r)) o_bound_ok = 1'b0;
        if (counted_r[b][r] > estimate) o_bound_ok = 1'b0;
        if (estimate > TRUE_W'(window_threshold_r)) o_bound_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

  localparam int PTR_W = (QUEUE > 1) ? $clog2(QUEUE) : 1;

  typedef logic [TABLE_W-1:0] table_word_t;

  function automatic logic [TRUE_W-1:0] in_flight(input logic [BANK_W-1:0] bank,
                                                  input logic [ROW_W-1:0] row);
    in_flight = TRUE_W'(dut.u_table.s1_valid_r && dut.u_table.s1_bank_r == bank
                        && dut.u_table.s1_row_r == row)
              + TRUE_W'(dut.u_table.s2_valid_r && dut.u_table.s2_bank_r == bank
                        && dut.u_table.s2_row_r == row);
  endfunction

  // Stored table of every bank matches the copy built from the updates
  logic tables_ok;

  always_comb begin
    tables_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (dut.u_table.bank_live_r[b]) begin
        if (table_word_t'(dut.u_table.u_ram.g_flops.mem[b]) != table_r[b]) tables_ok = 1'b0;
      end else if (table_r[b] != '0) begin
        tables_ok = 1'b0;
      end
    end
  end

  // Issued is counted plus in flight, and a pending row has nothing in flight
  logic counts_ok;

  always_comb begin
    counts_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic [TRUE_W-1:0] flight;
        flight = in_flight(BANK_W'(b), ROW_W'(r));
        if (issued_r[b][r] != counted_r[b][r] + flight) counts_ok = 1'b0;
        if (pending_r[b][r] && flight != '0) counts_ok = 1'b0;
      end
    end
  end

  // The request queue is a ring that holds exactly the pending rows, once
  // each, with room for every access in flight
  logic queue_ok;

  always_comb begin
    logic [PTR_W:0] filled;
    queue_ok = (32'(dut.u_queue.count_r) + 32'(dut.u_table.s1_valid_r)
                + 32'(dut.u_table.s2_valid_r) <= QUEUE)
            && (32'(dut.u_queue.tail_r) == (32'(dut.u_queue.head_r) + 32'(dut.u_queue.count_r)) % QUEUE);
    filled = '0;
    for (int e = 0; e < QUEUE; e++) begin
      int offset;
      offset = (e >= 32'(dut.u_queue.head_r)) ? e - 32'(dut.u_queue.head_r)
                                               : e + QUEUE - 32'(dut.u_queue.head_r);
      filled += (PTR_W+1)'(dut.u_queue.valid_r[e]);
      if (dut.u_queue.valid_r[e] != (offset < 32'(dut.u_queue.count_r))) queue_ok = 1'b0;
      if (dut.u_queue.valid_r[e]) begin
        if (!pending_r[dut.u_queue.bank_r[e]][dut.u_queue.row_r[e]]) queue_ok = 1'b0;
        for (int f = e + 1; f < QUEUE; f++) begin
          if (dut.u_queue.valid_r[f] && dut.u_queue.bank_r[f] == dut.u_queue.bank_r[e]
              && dut.u_queue.row_r[f] == dut.u_queue.row_r[e]) begin
            queue_ok = 1'b0;
          end
        end
      end
    end
    if (32'(filled) != 32'(dut.u_queue.count_r)) queue_ok = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic queued;
        queued = 1'b0;
        for (int e = 0; e < QUEUE; e++) begin
          if (dut.u_queue.valid_r[e] && dut.u_queue.bank_r[e] == BANK_W'(b)
              && dut.u_queue.row_r[e] == ROW_W'(r)) begin
            queued = 1'b1;
          end
        end
        if (pending_r[b][r] != queued) queue_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  // Reset in the first cycle, then any configuration and traffic
  logic first_r = 1'b1;

  always @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always @(*) begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // The unit's own assertions hold from its first reset on
  always @(posedge i_clk) begin
    assert (started_r || !i_rst_n);
    if (i_rst_n && started_r) begin
      assert (o_bound_ok);
      assert (tables_ok);
      assert (counts_ok);
      assert (queue_ok);
    end
  end

  // Reachability: a full request queue stops issue, a row is refreshed by
  // spill pressure alone, a clear lands while a refresh is still pending
  always @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      cover (nrr_valid && !issue_ok && !clear);
      cover (obs_valid && obs_request && obs_estimate == {1'b0, window_threshold_r}
             && table_r[obs_bank][COUNT_W-1:0] == window_threshold_r - 1'b1);
      cover (clear && nrr_valid);
    end
  end
`else
  a_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r) o_bound_ok);
`endif

endmodule
