// ============================================================================
// mcc_ma_idpool.sv : free pool of downstream transaction IDs
// ============================================================================

module mcc_ma_idpool
  import mcc_pkg::*;
#(
  parameter int IDS = 1 << DS_ID_W
) (
  input  logic               i_clk,
  input  logic               i_rst_n,

  output logic               o_avail,
  output logic [DS_ID_W-1:0] o_id,
  input  logic               i_alloc,

  input  logic               i_release,
  input  logic [DS_ID_W-1:0] i_release_id,

  output logic [IDS-1:0]     o_busy
);

  // The next ID is chosen a cycle ahead from the busy map, leaving out the
  // one on offer, so that the choice never waits for the grant
  logic [IDS-1:0]         busy_r;
  logic                   next_valid_r;
  logic [DS_ID_W-1:0]     next_id_r;
  logic [IDS-1:0]         taken;
  logic                   cand_valid;
  logic [DS_ID_W-1:0]     cand_id;

  assign o_avail = next_valid_r;
  assign o_id    = next_id_r;
  assign o_busy  = busy_r;

  always_comb begin
    taken = busy_r;
    if (next_valid_r) begin
      taken[next_id_r] = 1'b1;
    end
    cand_valid = 1'b0;
    cand_id    = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (!taken[i]) begin
        cand_valid = 1'b1;
        cand_id    = DS_ID_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b1;
      next_id_r    <= '0;
    end else if (i_alloc || !next_valid_r) begin
      next_valid_r <= cand_valid;
      next_id_r    <= cand_id;
    end
  end

  // ==========================================================================
  // Busy map
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (i_alloc && o_id == DS_ID_W'(i)) begin
          busy_r[i] <= 1'b1;
        end else if (i_release && i_release_id == DS_ID_W'(i)) begin
          busy_r[i] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_alloc_avail : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_avail);

  a_alloc_free_id : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !busy_r[o_id]);

  a_release_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> busy_r[i_release_id]);

  a_offer_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_valid_r |-> !busy_r[next_id_r]);
`endif

endmodule
