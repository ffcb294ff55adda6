// ============================================================================
// mcc_tp_errors.sv : tracker pool error record queues and statistics
// ============================================================================

module mcc_tp_errors
  import mcc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Records of failed reads and writes, as they complete
    input logic     i_ret_err,
    input err_rec_t i_ret_rec,
    input logic     i_done_err,
    input err_rec_t i_done_rec,

    // Requests allocated, for the statistics
    input logic i_alloc,
    input logic i_alloc_write,

    // Errors and statistics
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_rec_t o_err_rec,
    output logic     o_err_lost,
    output logic     o_stat_read,
    output logic     o_stat_write
);

  localparam int ERR_FIFO = 4;

  err_rec_t                          ret_head;
  err_rec_t                          done_head;
  logic                              ret_empty;
  logic                              done_empty;
  logic                              ret_pop;
  logic                              done_pop;
  logic                              err_turn_r;
  logic                              ret_full;
  logic                              done_full;
  logic                              err_lost_r;

  // Occupancy is only watched by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(ERR_FIFO+1)-1:0] ret_count;
  logic     [$clog2(ERR_FIFO+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Queues
  // ==========================================================================

  // A record that meets a full queue is dropped, and the host still sees
  // the error response
  mcc_fifo #(
      .WIDTH($bits(err_rec_t)),
      .DEPTH(ERR_FIFO)
  ) u_ret_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ret_err && (!ret_full || ret_pop)),
      .i_data (i_ret_rec),
      .o_full (ret_full),
      .i_pop  (ret_pop),
      .o_data (ret_head),
      .o_empty(ret_empty),
      .o_count(ret_count)
  );

  mcc_fifo #(
      .WIDTH($bits(err_rec_t)),
      .DEPTH(ERR_FIFO)
  ) u_done_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_done_err && (!done_full || done_pop)),
      .i_data (i_done_rec),
      .o_full (done_full),
      .i_pop  (done_pop),
      .o_data (done_head),
      .o_empty(done_empty),
      .o_count(done_count)
  );

  // ==========================================================================
  // Offer
  // ==========================================================================

  logic err_take_done;
  logic err_held_r;
  logic err_held_done_r;

  // An offered record stays offered until taken, also when the other queue
  // fills in the meantime
  assign err_take_done = err_held_r ? err_held_done_r : (!done_empty && (ret_empty || err_turn_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_held_r      <= 1'b0;
      err_held_done_r <= 1'b0;
    end else begin
      err_held_r      <= o_err_valid && !i_err_ready;
      err_held_done_r <= err_take_done;
    end
  end
  assign o_err_valid = !ret_empty || !done_empty;
  assign o_err_lost  = err_lost_r;
  assign o_err_rec   = err_take_done ? done_head : ret_head;
  assign ret_pop     = i_err_ready && o_err_valid && !err_take_done;
  assign done_pop    = i_err_ready && o_err_valid && err_take_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_turn_r   <= 1'b0;
      err_lost_r   <= 1'b0;
      o_stat_read  <= 1'b0;
      o_stat_write <= 1'b0;
    end else begin
      if (ret_pop) begin
        err_turn_r <= 1'b1;
      end else if (done_pop) begin
        err_turn_r <= 1'b0;
      end
      err_lost_r   <= (i_ret_err && ret_full && !ret_pop) || (i_done_err && done_full && !done_pop);
      o_stat_read  <= i_alloc && !i_alloc_write;
      o_stat_write <= i_alloc && i_alloc_write;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_rec
  ));
  c_err_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_lost_r);
  a_err_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(ret_count) + int'(done_count) <= 2 * ERR_FIFO);
`endif

endmodule
