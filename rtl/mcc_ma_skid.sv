// ============================================================================
// mcc_ma_skid.sv : two-entry channel register with registered space
// ============================================================================

module mcc_ma_skid #(
  parameter int WIDTH = 64
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  output logic             o_space,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,

  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  logic [1:0][WIDTH-1:0] entry_r;
  logic [1:0]            count_r;
  logic                  pop;

  assign o_valid = (count_r != 2'd0);
  assign o_data  = entry_r[0];
  assign o_space = (count_r != 2'd2);
  assign pop     = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= 2'd0;
    end else begin
      count_r <= count_r + 2'(i_push) - 2'(pop);
    end
  end

  // Head is the output register; the second entry only fills under backpressure
  always_ff @(posedge i_clk) begin
    if (pop) begin
      entry_r[0] <= (count_r == 2'd2) ? entry_r[1] : i_data;
      if (count_r == 2'd2 && i_push) begin
        entry_r[1] <= i_data;
      end
    end else if (i_push) begin
      if (count_r == 2'd0) begin
        entry_r[0] <= i_data;
      end else begin
        entry_r[1] <= i_data;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_push_space : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> o_space);

  a_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_data)));
`endif

endmodule
