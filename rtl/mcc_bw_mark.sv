// ============================================================================
// mcc_bw_mark.sv : burst writer poison marks of failed neighbours
// ============================================================================

module mcc_bw_mark
  import mcc_pkg::*;
  import mcc_bw_pkg::*;
#(
  parameter  int TRACKERS = 128,
  localparam int HSLOT_W  = $clog2(TRACKERS),
  localparam int GROUPS   = TRACKERS + 1,
  localparam int GIDX_W   = $clog2(GROUPS)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Accepted group: mark fields and live granules of lines not yet poisoned
  input  logic                    i_grp_valid,
  input  logic [GIDX_W-1:0]       i_grp_gidx,
  input  bw_mark_t                i_grp_mark,
  input  logic [GRANULES-1:0]     i_grp_scope,

  // Read response, and its bad granules one cycle later
  input  logic                    i_rsp_valid,
  input  logic [GIDX_W-1:0]       i_rsp_gidx,
  input  logic                    i_land_valid,
  input  logic [GIDX_W-1:0]       i_land_gidx,
  input  logic [GRANULES-1:0]     i_land_bad,

  // Poison marks, done pulses in request order
  output logic                    o_mark_valid,
  input  logic                    i_mark_ready,
  output logic [SEG_W-1:0]        o_mark_seg,
  output logic [SBURST_W-1:0]     o_mark_sburst,
  output logic [GRANULES-1:0]     o_mark_gran,
  output logic [BURST_ADDR_W-1:0] o_mark_burst,
  input  logic                    i_mark_done,

  // Groups whose mark is not yet done
  output logic [GROUPS-1:0]       o_busy,

  // Groups held, for the assertions
  input  logic [GROUPS-1:0]       i_busy
);

  // Lines of live neighbours written poisoned are marked in the descriptor
  // before the burst is released. The mark is requested when the read
  // lands, so it is normally done before the B returns.
  logic                ls_re;
  logic [GIDX_W-1:0]   ls_raddr;
  logic [GRANULES-1:0] ls_rdata;
  logic                ms_re;
  logic [GIDX_W-1:0]   ms_raddr;
  bw_mark_t            ms_rdata;

  logic [GRANULES-1:0] mark_new;
  logic                mark_push;
  logic                mark_fire;
  logic [GROUPS-1:0]   mk_pend_r;
  logic                mk_any;
  logic                mk_load;
  logic [GIDX_W-1:0]   mk_pick_gidx;
  logic                mk_valid_r;
  logic [GIDX_W-1:0]   mk_gidx_r;
  logic [GRANULES-1:0] mk_gran;
  logic [GIDX_W-1:0]   mdq_gidx;
  logic                mdq_empty;
  logic                mdq_full;
  logic [HSLOT_W:0]    mdq_count;
  logic                mdq_room;
  logic [GROUPS-1:0]   mark_busy_r;

  // ==========================================================================
  // Mark state by group
  // ==========================================================================

  assign ls_re    = i_rsp_valid;
  assign ls_raddr = i_rsp_gidx;

  // Mark scope: live granules of lines not yet poisoned
  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    (GRANULES)
  ) u_scope_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (i_grp_valid),
    .i_waddr (i_grp_gidx),
    .i_wdata (i_grp_scope),
    .i_re    (ls_re),
    .i_raddr (ls_raddr),
    .o_rdata (ls_rdata)
  );

  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    ($bits(bw_mark_t))
  ) u_mark_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (i_grp_valid),
    .i_waddr (i_grp_gidx),
    .i_wdata (i_grp_mark),
    .i_re    (ms_re),
    .i_raddr (ms_raddr),
    .o_rdata (ms_rdata)
  );

  assign mark_new  = i_land_bad & ls_rdata;
  assign mark_push = i_land_valid && (mark_new != '0);

  // Granules to mark, by group
  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    (GRANULES)
  ) u_mgran_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (mark_push),
    .i_waddr (i_land_gidx),
    .i_wdata (mark_new),
    .i_re    (mk_load),
    .i_raddr (mk_pick_gidx),
    .o_rdata (mk_gran)
  );

  // ==========================================================================
  // Mark pick and request
  // ==========================================================================

  mcc_bw_pick #(
    .N (GROUPS)
  ) u_mark_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (mk_pend_r),
    .i_take  (mk_load),
    .o_valid (mk_any),
    .o_idx   (mk_pick_gidx)
  );

  // A mark is offered only while the done order has room for it
  assign mdq_room  = (mdq_count < (HSLOT_W + 1)'(TRACKERS - 1));
  assign mark_fire = mk_valid_r && i_mark_ready;
  assign mk_load   = mk_any && mdq_room && (!mk_valid_r || mark_fire);
  assign ms_re     = mk_load;
  assign ms_raddr  = mk_pick_gidx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mk_valid_r <= 1'b0;
      mk_pend_r  <= '0;
    end else begin
      if (mk_load) begin
        mk_valid_r <= 1'b1;
      end else if (mark_fire) begin
        mk_valid_r <= 1'b0;
      end
      if (mk_load) begin
        mk_pend_r[mk_pick_gidx] <= 1'b0;
      end
      if (mark_push) begin
        mk_pend_r[i_land_gidx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mk_load) begin
      mk_gidx_r <= mk_pick_gidx;
    end
  end

  assign o_mark_valid  = mk_valid_r;
  assign o_mark_seg    = ms_rdata.seg;
  assign o_mark_sburst = ms_rdata.sburst;
  assign o_mark_gran   = mk_gran;
  assign o_mark_burst  = ms_rdata.burst;

  // ==========================================================================
  // Done order
  // ==========================================================================

  // Accepted marks in request order, for the done pulses
  mcc_fifo #(
    .WIDTH (GIDX_W),
    .DEPTH (TRACKERS)
  ) u_mark_done_queue (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (mark_fire),
    .i_data  (mk_gidx_r),
    .o_full  (mdq_full),
    .i_pop   (i_mark_done),
    .o_data  (mdq_gidx),
    .o_empty (mdq_empty),
    .o_count (mdq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_busy_r <= '0;
    end else begin
      if (i_mark_done) begin
        mark_busy_r[mdq_gidx] <= 1'b0;
      end
      if (mark_push) begin
        mark_busy_r[i_land_gidx] <= 1'b1;
      end
    end
  end

  assign o_busy = mark_busy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Each group has at most one accepted mark, so the done order never fills
  a_queue_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(mark_fire && mdq_full));

  a_mark_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(mark_busy_r) == $countones(mk_pend_r) + 32'(mdq_count) + 32'(mk_valid_r));

  a_mark_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(o_mark_seg)
                                      && $stable(o_mark_sburst) && $stable(o_mark_gran)
                                      && $stable(o_mark_burst));

  a_mark_done_owed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mark_done |-> !mdq_empty);

  a_mark_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_push |-> i_busy[i_land_gidx] && !mark_busy_r[i_land_gidx]);

  a_mark_gran : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_valid |-> o_mark_gran != '0);

  a_pend_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mk_pend_r & ~i_busy) == '0);
`endif

endmodule
