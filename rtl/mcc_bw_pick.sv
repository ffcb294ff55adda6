// ============================================================================
// mcc_bw_pick.sv : round-robin pick of one group index
// ============================================================================

module mcc_bw_pick
  import mcc_tp_pkg::first_one;
  import mcc_tp_pkg::FIRST_W;
  import mcc_tp_pkg::FIRST_IDX;
#(
  parameter  int N     = 129,
  localparam int IDX_W = $clog2(N)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [N-1:0]     i_req,
  input  logic             i_take,   // the pick is taken this cycle
  output logic             o_valid,
  output logic [IDX_W-1:0] o_idx
);

  logic [IDX_W-1:0] ptr_r;
  logic [N-1:0]     upper;

  // Upper index bits are zero for vectors narrower than the encoder
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIRST_IDX:0] first_all;
  logic [FIRST_IDX:0] first_upper;
  /* verilator lint_on UNUSEDSIGNAL */

  assign upper       = i_req & ({N{1'b1}} << ptr_r);
  assign first_all   = first_one(FIRST_W'(i_req));
  assign first_upper = first_one(FIRST_W'(upper));
  assign o_valid     = first_all[FIRST_IDX];
  assign o_idx       = first_upper[FIRST_IDX] ? IDX_W'(first_upper[FIRST_IDX-1:0])
                                              : IDX_W'(first_all[FIRST_IDX-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (i_take && o_valid) begin
      ptr_r <= (o_idx == IDX_W'(N - 1)) ? '0 : o_idx + 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (N <= FIRST_W)
    else $error("mcc_bw_pick: N above the encoder width");
  end

  a_pick_requested : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> i_req[o_idx]);

  a_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_valid);
`endif

endmodule
