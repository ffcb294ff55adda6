// ============================================================================
// mcc_rh_bound_check.sv : activation bound checker for the row-hammer tracker
// ============================================================================

module mcc_rh_bound_check #(
  parameter int  BANK_W  = 7,
  parameter int  ROW_W   = 17,
  parameter int  ENTRIES = 64,
  parameter int  COUNT_W = 16,
  localparam int ENTRY_W = 1 + ROW_W + COUNT_W,
  localparam int TABLE_W = ENTRIES * ENTRY_W + COUNT_W
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [COUNT_W-1:0] i_threshold,
  input  logic               i_issue_valid,
  input  logic [BANK_W-1:0]  i_issue_bank,
  input  logic [ROW_W-1:0]   i_issue_row,
  input  logic               i_nrr_valid,
  input  logic               i_nrr_ready,
  input  logic [BANK_W-1:0]  i_nrr_bank,
  input  logic [ROW_W-1:0]   i_nrr_row,
  input  logic               i_clear,
  input  logic [COUNT_W-1:0] i_window_threshold,
  input  logic               i_obs_valid,
  input  logic [BANK_W-1:0]  i_obs_bank,
  input  logic [ROW_W-1:0]   i_obs_row,
  input  logic               i_obs_request,
  input  logic [TABLE_W-1:0] i_obs_table
);

  localparam int BANKS = 1 << BANK_W;

  typedef logic [BANK_W+ROW_W-1:0] row_key_t;

  // ==========================================================================
  // Counts since the last refresh or window start
  // ==========================================================================

  // issued: accesses sent; counted: accesses the tables have taken
  int unsigned        issued_q  [row_key_t];
  int unsigned        counted_q [row_key_t];
  bit                 pending_q [row_key_t];
  logic [TABLE_W-1:0] table_q   [BANKS];
  logic [COUNT_W-1:0] window_r;
  logic               bound_ok_r;

  function automatic logic [COUNT_W-1:0] at_least_one(input logic [COUNT_W-1:0] value);
    at_least_one = (value == '0) ? COUNT_W'(1) : value;
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_of(input logic [TABLE_W-1:0] bank_table,
                                                  input int k);
    entry_of = bank_table[COUNT_W + ENTRY_W*k +: ENTRY_W];
  endfunction

  // Estimate of a row: the threshold while its refresh is pending, else its
  // entry, else the bank's spill value
  function automatic int unsigned estimate_of(input logic [TABLE_W-1:0] bank_table,
                                              input logic [ROW_W-1:0] row,
                                              input bit pending,
                                              input logic [COUNT_W-1:0] limit);
    estimate_of = int'(bank_table[COUNT_W-1:0]);
    for (int k = 0; k < ENTRIES; k++) begin
      logic [ENTRY_W-1:0] entry;
      entry = entry_of(bank_table, k);
      if (entry[ENTRY_W-1] && entry[COUNT_W +: ROW_W] == row) begin
        estimate_of = int'(entry[COUNT_W-1:0]);
      end
    end
    if (pending) begin
      estimate_of = int'(limit);
    end
  endfunction

  function automatic int unsigned count_of(ref int unsigned counts [row_key_t], input row_key_t key);
    count_of = counts.exists(key) ? counts[key] : 0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_q.delete();
      counted_q.delete();
      pending_q.delete();
      for (int b = 0; b < BANKS; b++) begin
        table_q[b] = '0;
      end
      window_r   <= at_least_one(i_threshold);
      bound_ok_r <= 1'b1;
    end else begin
      logic ok;
      ok = (i_window_threshold == window_r);

      // Refresh accepted
      if (i_nrr_valid && i_nrr_ready) begin
        row_key_t key;
        key = {i_nrr_bank, i_nrr_row};
        issued_q.delete(key);
        counted_q.delete(key);
        pending_q.delete(key);
      end

      if (i_clear) begin
        issued_q.delete();
        counted_q.delete();
        for (int b = 0; b < BANKS; b++) begin
          table_q[b] = '0;
        end
        window_r <= at_least_one(i_threshold);
      end else begin
        // Access issued
        if (i_issue_valid && !(i_nrr_valid && i_nrr_ready
                               && {i_nrr_bank, i_nrr_row} == {i_issue_bank, i_issue_row})) begin
          row_key_t key;
          key           = {i_issue_bank, i_issue_row};
          issued_q[key] = count_of(issued_q, key) + 1;
          if (issued_q[key] > int'(window_r)) ok = 1'b0;
        end

        // Access taken by the table: check its row and the row it evicted
        if (i_obs_valid && !(i_nrr_valid && i_nrr_ready
                             && {i_nrr_bank, i_nrr_row} == {i_obs_bank, i_obs_row})) begin
          row_key_t           key;
          logic [TABLE_W-1:0] old_table;
          key            = {i_obs_bank, i_obs_row};
          counted_q[key] = count_of(counted_q, key) + 1;
          if (i_obs_request) begin
            pending_q[key] = 1'b1;
          end
          old_table              = table_q[i_obs_bank];
          table_q[i_obs_bank]    = i_obs_table;
          if (counted_q[key] > estimate_of(i_obs_table, i_obs_row, pending_q.exists(key), window_r)
              || estimate_of(i_obs_table, i_obs_row, pending_q.exists(key), window_r)
                 > int'(window_r)) begin
            ok = 1'b0;
          end
          for (int k = 0; k < ENTRIES; k++) begin
            logic [ENTRY_W-1:0] old_entry;
            logic [ENTRY_W-1:0] new_entry;
            old_entry = entry_of(old_table, k);
            new_entry = entry_of(i_obs_table, k);
            if (old_entry[ENTRY_W-1] && old_entry[COUNT_W +: ROW_W] != new_entry[COUNT_W +: ROW_W]) begin
              row_key_t evicted;
              evicted = {i_obs_bank, old_entry[COUNT_W +: ROW_W]};
              if (count_of(counted_q, evicted)
                  > estimate_of(i_obs_table, old_entry[COUNT_W +: ROW_W],
                                pending_q.exists(evicted), window_r)) begin
                ok = 1'b0;
              end
            end
          end
        end
      end

      bound_ok_r <= ok;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bound_ok_r)
  else $error("mcc_rh_bound_check: a row went past its estimate or the threshold");

endmodule
