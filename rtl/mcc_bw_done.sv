// ============================================================================
// mcc_bw_done.sv : burst writer member completions after the B
// ============================================================================

module mcc_bw_done
  import mcc_pkg::*;
  import mcc_bw_pkg::*;
#(
  parameter  int TRACKERS = 128,
  localparam int GROUPS   = TRACKERS + 1,
  localparam int GIDX_W   = $clog2(GROUPS)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Accepted group: its follower slots
  input  logic              i_grp_valid,
  input  logic [GIDX_W-1:0] i_grp_gidx,
  input  bw_done_t          i_grp_done,

  // B of a group's write
  input  logic              i_b_valid,
  input  logic [GIDX_W-1:0] i_b_gidx,
  input  logic              i_b_err,

  // Groups whose poison mark is not yet done
  input  logic [GROUPS-1:0] i_mark_busy,

  // Member completions, one per cycle, and burst release by group leader
  output logic              o_done_valid,
  input  logic              i_done_ready,
  output logic [SLOT_W-1:0] o_done_slot,
  output logic [1:0]        o_done_resp,
  output logic              o_brel_valid,
  output logic [SLOT_W-1:0] o_brel_slot,

  // Group released after its last member
  output logic              o_release,
  output logic [GIDX_W-1:0] o_release_gidx,

  // Groups held, for the assertions
  input  logic [GROUPS-1:0] i_busy
);

  localparam logic [GIDX_W-1:0] SCRUB_IDX  = GIDX_W'(TRACKERS);
  localparam logic [SLOT_W-1:0] SLOT_SCRUB = SLOT_W'(TRACKERS + RSV_SCRUB);

  // One bit of a group vector, read through a power-of-two width
  function automatic logic bit_at(input logic [GROUPS-1:0] vec, input logic [GIDX_W-1:0] idx);
    logic [(1 << GIDX_W)-1:0] wide;
    wide   = (1 << GIDX_W)'(vec);
    bit_at = wide[idx];
  endfunction

  function automatic logic [SLOT_W-1:0] gidx_slot(input logic [GIDX_W-1:0] gidx);
    gidx_slot = (gidx == SCRUB_IDX) ? SLOT_SCRUB : SLOT_W'(gidx);
  endfunction

  logic              ds_re;
  logic [GIDX_W-1:0] ds_raddr;
  bw_done_t          ds_rdata;

  logic              dq_pop;
  logic              dq_any;
  logic [GIDX_W-1:0] dq_gidx;
  logic [GROUPS-1:0] b_pend_r;
  logic [GROUPS-1:0] b_err_r;
  logic              d_valid_r;
  logic [GIDX_W-1:0] d_gidx_r;
  logic              d_err_r;
  logic [2:0]        d_idx_r;
  logic              done_head;
  logic              done_fire;
  logic              release_grp;
  logic              d_scrub;
  logic [GROUP_MAX-1:0][SLOT_W-1:0] d_slots;

  logic              d_direct;

  // ==========================================================================
  // Completion state by group
  // ==========================================================================

  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    ($bits(bw_done_t))
  ) u_done_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (i_grp_valid),
    .i_waddr (i_grp_gidx),
    .i_wdata (i_grp_done),
    .i_re    (ds_re),
    .i_raddr (ds_raddr),
    .o_rdata (ds_rdata)
  );

  // ==========================================================================
  // B queue
  // ==========================================================================

  // A B that finds no other waiting and the stage free enters the stage at
  // once
  assign d_direct = i_b_valid && !dq_any && (!d_valid_r || release_grp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_pend_r <= '0;
    end else begin
      if (dq_pop) begin
        b_pend_r[dq_gidx] <= 1'b0;
      end
      if (i_b_valid && !d_direct) begin
        b_pend_r[i_b_gidx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_b_valid) begin
      b_err_r[i_b_gidx] <= i_b_err;
    end
  end

  mcc_bw_pick #(
    .N (GROUPS)
  ) u_done_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (b_pend_r),
    .i_take  (dq_pop),
    .o_valid (dq_any),
    .o_idx   (dq_gidx)
  );

  assign dq_pop   = dq_any && (!d_valid_r || release_grp);
  assign ds_re    = dq_pop || d_direct;
  assign ds_raddr = dq_pop ? dq_gidx : i_b_gidx;

  // ==========================================================================
  // Completion stage
  // ==========================================================================

  assign d_scrub = (ds_rdata.count == '0);

  // The head waits until the mark of its poisoned neighbours is visible
  assign done_head    = d_valid_r && !bit_at(i_mark_busy, d_gidx_r);
  assign o_done_valid = done_head && !d_scrub;
  assign d_slots      = {ds_rdata.slot, gidx_slot(d_gidx_r)};
  assign o_done_slot  = d_slots[d_idx_r];
  assign o_done_resp  = d_err_r ? RESP_SLVERR : RESP_OKAY;
  assign done_fire    = o_done_valid && i_done_ready;

  assign release_grp  = done_head
                        && (d_scrub || (done_fire && (4'(d_idx_r) + 4'd1 == ds_rdata.count)));

  // The burst is released with the leader's own done, because a write slot
  // can be reallocated as soon as its done has been taken.
  assign o_brel_valid = done_head && (d_scrub || (done_fire && d_idx_r == '0));
  assign o_brel_slot  = gidx_slot(d_gidx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_idx_r   <= '0;
    end else begin
      if (dq_pop || d_direct) begin
        d_valid_r <= 1'b1;
        d_idx_r   <= '0;
      end else if (release_grp) begin
        d_valid_r <= 1'b0;
      end else if (done_fire) begin
        d_idx_r <= d_idx_r + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dq_pop) begin
      d_gidx_r <= dq_gidx;
      d_err_r  <= bit_at(b_err_r, dq_gidx);
    end else if (d_direct) begin
      d_gidx_r <= i_b_gidx;
      d_err_r  <= i_b_err;
    end
  end

  assign o_release      = release_grp;
  assign o_release_gidx = d_gidx_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_done_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !i_done_ready |=> o_done_valid && $stable(o_done_slot)
                                      && $stable(o_done_resp));

  a_done_direct : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_direct |-> !dq_pop && !b_pend_r[i_b_gidx]);

  a_brel_marked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_brel_valid |-> !i_mark_busy[d_gidx_r]);

  a_pend_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b_pend_r & ~i_busy) == '0);
`endif

endmodule
