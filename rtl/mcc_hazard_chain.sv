// ============================================================================
// mcc_hazard_chain.sv : wait-for matrix for ordered hazard checks
// ============================================================================

module mcc_hazard_chain #(
    parameter  int ENTRIES = 128,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Arrival: the entry waits for every entry flagged in i_arrive_match
    input logic               i_arrive,
    input logic [  IDX_W-1:0] i_arrive_idx,
    input logic [ENTRIES-1:0] i_arrive_match,

    // Entries leaving the check
    input logic [ENTRIES-1:0] i_leave,

    // Entry that stops waiting but stays in the check
    input logic             i_clear,
    input logic [IDX_W-1:0] i_clear_idx,

    output logic [ENTRIES-1:0] o_blocked,
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_wait
);

  // Row e holds the entries that e still waits for. An arrival only ever
  // waits for entries already present, so the matrix never forms a cycle.
  logic [ENTRIES-1:0] wait_r[ENTRIES];

  for (genvar e = 0; e < ENTRIES; e++) begin : g_row
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait_r[e] <= '0;
      end else if (i_arrive && i_arrive_idx == IDX_W'(e)) begin
        wait_r[e] <= i_arrive_match & ~i_leave;
      end else if (i_leave[e] || (i_clear && i_clear_idx == IDX_W'(e))) begin
        wait_r[e] <= '0;
      end else begin
        wait_r[e] <= wait_r[e] & ~i_leave;
      end
    end

    assign o_blocked[e] = |wait_r[e];
    assign o_wait[e]    = wait_r[e];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_self_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arrive |-> !i_arrive_match[i_arrive_idx]);
  a_clear_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear && i_arrive |-> i_clear_idx != i_arrive_idx);
  a_leave_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_leave & o_blocked) == '0);
`endif

endmodule
