// ============================================================================
// mcc_tp_oldest.sv : allocation-order matrix and oldest select
// ============================================================================

module mcc_tp_oldest #(
    parameter  int ENTRIES = 128,
    parameter  int PORTS   = 2,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Every entry handed out is younger than all others
    input logic             i_alloc,
    input logic [IDX_W-1:0] i_alloc_idx,

    // Candidate sets, each gets its oldest member
    input  logic [PORTS-1:0][ENTRIES-1:0] i_cand,
    output logic [PORTS-1:0]              o_valid,
    output logic [PORTS-1:0][  IDX_W-1:0] o_idx,
    output logic [PORTS-1:0][ENTRIES-1:0] o_win     // the oldest, one-hot
);

  localparam int PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  // Only pairs i < j are stored, set when entry i was handed out before j
  logic [  PAIRS-1:0]              before_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] older;  // older[j][c]: j was handed out before c

  for (genvar i = 0; i < ENTRIES; i++) begin : g_row
    for (genvar j = 0; j < ENTRIES; j++) begin : g_col
      if (i < j) begin : g_stored
        localparam int PAIR = i * ENTRIES - i * (i + 1) / 2 + (j - i - 1);
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            before_r[PAIR] <= 1'b0;
          end else if (i_alloc && i_alloc_idx == IDX_W'(j)) begin
            before_r[PAIR] <= 1'b1;
          end else if (i_alloc && i_alloc_idx == IDX_W'(i)) begin
            before_r[PAIR] <= 1'b0;
          end
        end
        assign older[i][j] = before_r[PAIR];
        assign older[j][i] = !before_r[PAIR];
      end else if (i == j) begin : g_self
        assign older[i][j] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Select
  // --------------------------------------------------------------------------

  // The order is kept in these bits alone and no age is compared, so it
  // holds for any wait: a pair changes only when one of its entries is
  // handed out again.

  // older_col[c][j]: j was handed out before c, shared by every port
  logic [ENTRIES-1:0][ENTRIES-1:0] older_col;

  for (genvar c = 0; c < ENTRIES; c++) begin : g_col_t
    for (genvar j = 0; j < ENTRIES; j++) begin : g_bit
      assign older_col[c][j] = older[j][c];
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [ENTRIES-1:0] win;

    // A candidate wins when no other candidate is older
    for (genvar c = 0; c < ENTRIES; c++) begin : g_win
      assign win[c] = i_cand[p][c] && ((i_cand[p] & older_col[c]) == '0);
    end

    always_comb begin
      o_idx[p] = '0;
      for (int c = 0; c < ENTRIES; c++) begin
        if (win[c]) begin
          o_idx[p] = o_idx[p] | IDX_W'(c);
        end
      end
    end

    assign o_valid[p] = (win != '0);
    assign o_win[p]   = win;

`ifndef SYNTHESIS
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        win
    ) && (o_valid[p] == (i_cand[p] != '0)));
`endif
  end

`ifndef SYNTHESIS
  // An entry handed out is younger than every other entry
  logic             alloc_seen_r;
  logic [IDX_W-1:0] alloc_seen_idx_r;
  logic             alloc_youngest;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_seen_r     <= 1'b0;
      alloc_seen_idx_r <= '0;
    end else begin
      alloc_seen_r     <= i_alloc;
      alloc_seen_idx_r <= i_alloc_idx;
    end
  end

  always_comb begin
    alloc_youngest = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (IDX_W'(i) != alloc_seen_idx_r && !older[i][alloc_seen_idx_r]) begin
        alloc_youngest = 1'b0;
      end
    end
  end

  a_alloc_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_seen_r |-> alloc_youngest);
`endif

endmodule
