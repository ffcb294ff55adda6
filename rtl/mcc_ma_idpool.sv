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

  localparam int COUNT_W = $clog2(IDS + 1);

  // IDs never handed out since reset come from a counter, so the free list
  // needs no reset of its storage
  logic [COUNT_W-1:0]     fresh_r;
  logic                   fresh_left;

  logic [DS_ID_W-1:0]     list_mem [IDS];
  logic [DS_ID_W-1:0]     rd_ptr_r;
  logic [DS_ID_W-1:0]     wr_ptr_r;
  logic [COUNT_W-1:0]     count_r;
  logic                   pop;

  logic [IDS-1:0]         busy_r;

  assign fresh_left = (fresh_r != COUNT_W'(IDS));
  assign o_avail    = fresh_left || (count_r != '0);
  assign o_id       = fresh_left ? fresh_r[DS_ID_W-1:0] : list_mem[rd_ptr_r];
  assign pop        = i_alloc && !fresh_left;
  assign o_busy     = busy_r;

  // ==========================================================================
  // Free list
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (i_release) begin
      list_mem[wr_ptr_r] <= i_release_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r  <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_alloc && fresh_left) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (i_release) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_release) - COUNT_W'(pop);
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

  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= COUNT_W'(IDS));
`endif

endmodule
