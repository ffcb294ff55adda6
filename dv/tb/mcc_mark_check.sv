// ============================================================================
// mcc_mark_check.sv : poison marks never hit a line placed again
// ============================================================================

module mcc_mark_check
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
  parameter int TRACKERS = 128
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,

  // Poison bits a mark sets in this cycle, on a cached copy, a fill or its own read
  input  logic                                    i_cmp_valid,
  input  logic [SEG_W-1:0]                        i_cmp_seg,
  input  logic [LINES_PER_SEG-1:0]                i_cmp_before,
  input  logic [LINES_PER_SEG-1:0]                i_cmp_after,
  input  logic                                    i_fill_valid,
  input  logic [SEG_W-1:0]                        i_fill_seg,
  input  logic [LINES_PER_SEG-1:0]                i_fill_before,
  input  logic [LINES_PER_SEG-1:0]                i_fill_after,
  input  logic                                    i_own_valid,
  input  logic [SEG_W-1:0]                        i_own_seg,
  input  logic [LINES_PER_SEG-1:0]                i_own_before,
  input  logic [LINES_PER_SEG-1:0]                i_own_after,

  // Tracker pool slots
  input  slot_phase_e [TRACKERS-1:0]              i_phase,
  input  logic [TRACKERS-1:0][LINE_ADDR_W-1:0]    i_line_addr
);

  // Lines of a segment whose write is placed and waits in a group
  function automatic logic [LINES_PER_SEG-1:0] grouped(input logic [SEG_W-1:0] seg);
    grouped = '0;
    for (int s = 0; s < TRACKERS; s++) begin
      if (i_phase[s] == PH_GROUP && i_line_addr[s][LINE_ADDR_W-1:LINE_IDX_W] == seg) begin
        grouped[i_line_addr[s][LINE_IDX_W-1:0]] = 1'b1;
      end
    end
  endfunction

  a_cmp_spares_grouped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_valid |-> ((i_cmp_after & ~i_cmp_before) & grouped(i_cmp_seg)) == '0);
  a_fill_spares_grouped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> ((i_fill_after & ~i_fill_before) & grouped(i_fill_seg)) == '0);
  a_own_spares_grouped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_own_valid |-> ((i_own_after & ~i_own_before) & grouped(i_own_seg)) == '0);

endmodule
