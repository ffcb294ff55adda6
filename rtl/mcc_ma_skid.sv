// ============================================================================
// mcc_ma_skid.sv : channel queue whose head is the output register
// ============================================================================

module mcc_ma_skid #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 2
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  // Space for one more push, counted from registers alone. A push that was
  // granted a cycle earlier and is made in this cycle is reserved against it.
  output logic             o_space,
  input  logic             i_reserve,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,

  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [CNT_W-1:0]            count_r;
  logic [CNT_W-1:0]            fill;
  logic                        pop;

  assign o_valid = (count_r != '0);
  assign o_data  = entry_r[0];
  assign o_space = ({1'b0, count_r} + (CNT_W + 1)'(i_reserve)) < (CNT_W + 1)'(DEPTH);
  assign pop     = o_valid && i_ready;

  // First entry that is free once this cycle's pop has moved the queue
  assign fill    = count_r - CNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(pop);
    end
  end

  // The head is the output register; later entries fill only under
  // backpressure. The entries move on the count and the pop alone: the first
  // free entry takes the input in every cycle, pushed or not, so the choice
  // that forms a push drives the data pins and the count, and never the
  // enable of the entries.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (fill == CNT_W'(k)) begin
        entry_r[k] <= i_data;
      end else if (pop && k < DEPTH - 1) begin
        entry_r[k] <= entry_r[k+1];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_push_space : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> count_r != CNT_W'(DEPTH) || pop);

  // Without a reservation a push needs the space that was offered
  a_push_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push && !i_reserve) |-> o_space);

  a_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_data)));

  // A push lands in the first free entry once the pop has moved the queue
  a_push_lands : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |=> entry_r[$past(fill)] == $past(i_data));
`endif

endmodule
