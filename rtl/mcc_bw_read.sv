// ============================================================================
// mcc_bw_read.sv : burst writer read queue and read stage
// ============================================================================

module mcc_bw_read
  import mcc_bw_pkg::*;
#(
  parameter  int TRACKERS = 128,
  localparam int GROUPS   = TRACKERS + 1,
  localparam int GIDX_W   = $clog2(GROUPS)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Accepted group that needs its burst read
  input  logic              i_grp_valid,
  input  logic [GIDX_W-1:0] i_grp_gidx,
  input  bw_rd_t            i_grp_rd,

  // Read stage, taken by the downstream issue
  output logic              o_valid,
  input  logic              i_take,
  output logic [GIDX_W-1:0] o_gidx,
  output bw_rd_t            o_data,

  // Groups held, for the assertions
  input  logic [GROUPS-1:0] i_busy
);

  logic              rq_pop;
  logic              rq_any;
  logic [GIDX_W-1:0] rq_gidx;
  logic [GROUPS-1:0] rd_pend_r;
  logic              rs_valid_r;
  logic [GIDX_W-1:0] rs_gidx_r;
  logic              rs_direct;
  logic              rs_direct_r;
  bw_rd_t            rs_direct_data_r;
  bw_rd_t            rs_rdata;

  // ==========================================================================
  // Read queue
  // ==========================================================================

  // A read that finds no other waiting and the stage free enters the stage
  // at once, from the group itself, because the state RAM is written in the
  // same cycle
  assign rs_direct = i_grp_valid && !rq_any && (!rs_valid_r || i_take);

  // Groups whose read waits for issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= '0;
    end else begin
      if (rq_pop) begin
        rd_pend_r[rq_gidx] <= 1'b0;
      end
      if (i_grp_valid && !rs_direct) begin
        rd_pend_r[i_grp_gidx] <= 1'b1;
      end
    end
  end

  mcc_bw_pick #(
    .N (GROUPS)
  ) u_rd_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (rd_pend_r),
    .i_take  (rq_pop),
    .o_valid (rq_any),
    .o_idx   (rq_gidx)
  );

  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    ($bits(bw_rd_t))
  ) u_rd_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (i_grp_valid),
    .i_waddr (i_grp_gidx),
    .i_wdata (i_grp_rd),
    .i_re    (rq_pop),
    .i_raddr (rq_gidx),
    .o_rdata (rs_rdata)
  );

  // ==========================================================================
  // Read stage
  // ==========================================================================

  // The state RAM output holds the request until the stage is taken
  assign rq_pop = rq_any && (!rs_valid_r || i_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_valid_r  <= 1'b0;
      rs_direct_r <= 1'b0;
    end else if (rq_pop || rs_direct) begin
      rs_valid_r  <= 1'b1;
      rs_direct_r <= rs_direct;
    end else if (i_take) begin
      rs_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rq_pop) begin
      rs_gidx_r <= rq_gidx;
    end else if (rs_direct) begin
      rs_gidx_r        <= i_grp_gidx;
      rs_direct_data_r <= i_grp_rd;
    end
  end

  assign o_valid = rs_valid_r;
  assign o_gidx  = rs_gidx_r;
  assign o_data  = rs_direct_r ? rs_direct_data_r : rs_rdata;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_read_direct : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rs_direct |-> !rq_pop && !rd_pend_r[i_grp_gidx]);

  a_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> rs_valid_r);

  a_pend_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_pend_r & ~i_busy) == '0);
`endif

endmodule
