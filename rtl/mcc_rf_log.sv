// ============================================================================
// mcc_rf_log.sv : error record arbiter and log FIFO
// ============================================================================

module mcc_rf_log
  import mcc_pkg::*;
#(
    parameter  int SOURCES = 5,
    parameter  int DEPTH   = 16,
    localparam int SRC_W   = 3,
    localparam int CNT_W   = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     [SOURCES-1:0] i_err_valid,
    output logic     [SOURCES-1:0] o_err_ready,
    input  err_rec_t [SOURCES-1:0] i_err_rec,
    input  logic     [SOURCES-1:0] i_err_lost,   // a source dropped a record of its own

    input  logic                 i_pop,          // also clears the overflow flag
    output logic                 o_empty,
    output logic     [CNT_W-1:0] o_count,
    output logic                 o_overflow,
    output logic                 o_lost,         // one-cycle pulse per lost record
    output logic     [SRC_W-1:0] o_head_source,
    output err_rec_t             o_head
);

  localparam int REC_W = SRC_W + $bits(err_rec_t);

  logic [SOURCES-1:0] grant;
  logic [SOURCES-1:0] rr_mask_r;
  logic [SOURCES-1:0] others;
  logic [SOURCES-1:0] others_masked;
  logic [  SRC_W-1:0] grant_idx;
  logic               push;
  logic               full;
  logic               overflow_r;
  logic               lost_r;
  logic [  REC_W-1:0] push_data;
  logic [  REC_W-1:0] head_data;

  // --------------------------------------------------------------------------
  // Arbiter: source 0 first, the others in turn
  // --------------------------------------------------------------------------

  assign others        = {i_err_valid[SOURCES-1:1], 1'b0};
  assign others_masked = others & rr_mask_r;

  always_comb begin
    grant     = '0;
    grant_idx = '0;
    if (i_err_valid[0]) begin
      grant[0] = 1'b1;
    end else if (others_masked != '0) begin
      for (int s = SOURCES - 1; s >= 1; s--) begin
        if (others_masked[s]) begin
          grant     = '0;
          grant[s]  = 1'b1;
          grant_idx = SRC_W'(s);
        end
      end
    end else begin
      for (int s = SOURCES - 1; s >= 1; s--) begin
        if (others[s]) begin
          grant     = '0;
          grant[s]  = 1'b1;
          grant_idx = SRC_W'(s);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '1;
    end else if (grant_idx != '0) begin
      rr_mask_r <= {SOURCES{1'b1}} << (grant_idx + 1'b1);
    end
  end

  // A record that meets a full log is taken and dropped, and the loss is flagged
  assign o_err_ready = i_rst_n ? grant : '0;
  assign push        = (grant != '0) && i_rst_n;
  err_rec_t granted_rec;

  always_comb begin
    granted_rec = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        granted_rec = i_err_rec[s];
      end
    end
  end

  assign push_data = {grant_idx, granted_rec};

  mcc_fifo #(
      .WIDTH(REC_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push && (!full || (i_pop && !o_empty))),
      .i_data (push_data),
      .o_full (full),
      .i_pop  (i_pop && !o_empty),
      .o_data (head_data),
      .o_empty(o_empty),
      .o_count(o_count)
  );

  logic lost;

  assign lost = (push && full && !(i_pop && !o_empty)) || (i_err_lost != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
      lost_r     <= 1'b0;
    end else begin
      lost_r <= lost;
      if (lost) begin
        overflow_r <= 1'b1;
      end else if (i_pop) begin
        overflow_r <= 1'b0;
      end
    end
  end

  assign o_overflow    = overflow_r;
  assign o_lost        = lost_r;
  assign o_head_source = head_data[REC_W-1:$bits(err_rec_t)];
  assign o_head        = o_empty ? '0 : err_rec_t'(head_data[$bits(err_rec_t)-1:0]);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_source0_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid[0] |-> o_err_ready[0]);
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_err_valid) == '0);
`endif

endmodule
