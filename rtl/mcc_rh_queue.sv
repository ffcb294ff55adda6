// ============================================================================
// mcc_rh_queue.sv : neighbour-refresh request queue and row hold
// ============================================================================

module mcc_rh_queue #(
  parameter int BANK_W = 7,
  parameter int ROW_W  = 17,
  parameter int DEPTH  = 8,
  parameter int CHECKS = 9
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  input  logic                          i_push,
  input  logic [BANK_W-1:0]             i_push_bank,
  input  logic [ROW_W-1:0]              i_push_row,
  output logic [$clog2(DEPTH+1)-1:0]    o_count,

  output logic                          o_nrr_valid,
  input  logic                          i_nrr_ready,
  output logic [BANK_W-1:0]             o_nrr_bank,
  output logic [ROW_W-1:0]              o_nrr_row,

  // A row waiting for its refresh is held
  input  logic [CHECKS-1:0][BANK_W-1:0] i_chk_bank,
  input  logic [CHECKS-1:0][ROW_W-1:0]  i_chk_row,
  output logic [CHECKS-1:0]             o_chk_held
);

  localparam int PTR_W   = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0]              valid_r;
  logic [DEPTH-1:0][BANK_W-1:0]  bank_r;
  logic [DEPTH-1:0][ROW_W-1:0]   row_r;
  logic [PTR_W-1:0]              head_r;
  logic [PTR_W-1:0]              tail_r;
  logic [COUNT_W-1:0]            count_r;
  logic                          pop;

  assign o_nrr_valid = valid_r[head_r];
  assign o_nrr_bank  = bank_r[head_r];
  assign o_nrr_row   = row_r[head_r];
  assign o_count     = count_r;
  assign pop         = o_nrr_valid && i_nrr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        valid_r[tail_r] <= 1'b1;
        tail_r          <= (tail_r == PTR_W'(DEPTH - 1)) ? '0 : tail_r + 1'b1;
      end
      if (pop) begin
        valid_r[head_r] <= 1'b0;
        head_r          <= (head_r == PTR_W'(DEPTH - 1)) ? '0 : head_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      bank_r[tail_r] <= i_push_bank;
      row_r[tail_r]  <= i_push_row;
    end
  end

  // ==========================================================================
  // Row hold
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < CHECKS; c++) begin
      o_chk_held[c] = 1'b0;
      for (int e = 0; e < DEPTH; e++) begin
        if (valid_r[e] && bank_r[e] == i_chk_bank[c] && row_r[e] == i_chk_row[c]) begin
          o_chk_held[c] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> count_r != COUNT_W'(DEPTH));

  a_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == COUNT_W'($countones(valid_r)));

  a_nrr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_nrr_valid && !i_nrr_ready) |=> o_nrr_valid && $stable(o_nrr_bank) && $stable(o_nrr_row));
`endif

endmodule
