// ============================================================================
// mcc_tp_line_check.sv : host line hazard check at allocation
// ============================================================================

module mcc_tp_line_check
  import mcc_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slots holding their line
    input logic [TRACKERS-1:0]                  i_in_check,
    input logic [TRACKERS-1:0]                  i_write,
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] i_line_addr,

    // New slot
    input logic                   i_alloc,
    input logic [    HSLOT_W-1:0] i_alloc_slot,
    input logic                   i_alloc_write,
    input logic [LINE_ADDR_W-1:0] i_alloc_line,

    input logic [TRACKERS-1:0] i_leave,

    output logic                              o_conflict,  // the new slot must wait
    output logic [TRACKERS-1:0]               o_blocked,
    output logic [TRACKERS-1:0][TRACKERS-1:0] o_wait
);

  logic [TRACKERS-1:0] match;

  // A slot leaving in the allocation cycle no longer counts
  for (genvar s = 0; s < TRACKERS; s++) begin : g_match
    assign match[s] = i_in_check[s] && !i_leave[s] && (i_line_addr[s] == i_alloc_line)
                   && (i_write[s] || i_alloc_write);
  end

  assign o_conflict = (match != '0);

  mcc_hazard_chain #(
      .ENTRIES(TRACKERS)
  ) u_chain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arrive      (i_alloc),
      .i_arrive_idx  (i_alloc_slot),
      .i_arrive_match(match),
      .i_leave       (i_leave),
      .o_blocked     (o_blocked),
      .o_wait        (o_wait)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [TRACKERS-1:0] writer_overlap;

  // Two slots of one line never both proceed while either writes
  for (genvar s = 0; s < TRACKERS; s++) begin : g_excl
    always_comb begin
      writer_overlap[s] = 1'b0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (t != s && i_in_check[s] && i_in_check[t] && !o_blocked[s] && !o_blocked[t]
            && i_line_addr[s] == i_line_addr[t] && (i_write[s] || i_write[t])) begin
          writer_overlap[s] = 1'b1;
        end
      end
    end
  end

  a_line_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writer_overlap == '0);
  a_alloc_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !i_in_check[i_alloc_slot]);
`endif

endmodule
