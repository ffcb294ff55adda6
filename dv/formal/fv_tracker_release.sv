// ============================================================================
// fv_tracker_release.sv : formal harness, one owner and one release per slot
// ============================================================================

module fv_tracker_release
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter  int TRACKERS = 4,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_req_valid,
    input logic       i_req_write,
    input logic       i_req_partial,
    input logic [1:0] i_req_err,
    input logic       i_direct,

    // Every slot event is free in every cycle
    input logic [TRACKERS-1:0] i_cmp_done,
    input logic                i_cmp_second,
    input logic [TRACKERS-1:0] i_pipe_take,
    input logic [TRACKERS-1:0] i_park_take,
    input logic [TRACKERS-1:0] i_bop,
    input bop_e                i_bop_kind,
    input logic [TRACKERS-1:0] i_ret,
    input logic [         1:0] i_ret_resp,
    input logic [TRACKERS-1:0] i_mrg_take,
    input logic [TRACKERS-1:0] i_mrg_in,
    input logic [TRACKERS-1:0] i_bw_done,
    input logic [         1:0] i_bw_resp,
    input logic [TRACKERS-1:0] i_wdone_emit,
    input logic [TRACKERS-1:0] i_rsent,
    input logic                i_unpark,
    input logic [TRACKERS-1:0] i_burst_hold,
    input logic [TRACKERS-1:0] i_lent
);

  slot_phase_e [TRACKERS-1:0] phase;
  logic        [TRACKERS-1:0] busy;
  logic        [TRACKERS-1:0] is_write;
  logic        [TRACKERS-1:0] release_vec;
  logic                       free_any;
  logic                       write_ok;
  logic        [TRACKERS-1:0] write_ahead;
  logic                       write_closed;
  logic        [ HSLOT_W-1:0] free_slot;
  logic                       alloc;

  assign alloc = i_req_valid && free_any && (!i_req_write || write_ok);

  mcc_tp_alloc #(
      .TRACKERS(TRACKERS)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_busy         (busy),
      .i_alloc        (alloc),
      .i_alloc_write  (i_req_write),
      .i_release      (release_vec),
      .i_release_write(is_write),
      .i_write_ahead  (write_ahead),
      .o_free_any     (free_any),
      .o_write_ok     (write_ok),
      .o_write_closed (write_closed),
      .o_free_slot    (free_slot)
  );

  for (genvar s = 0; s < TRACKERS; s++) begin : g_slot
    /* verilator lint_off PINCONNECTEMPTY */
    mcc_tp_slot u_slot (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_alloc        (alloc && free_slot == HSLOT_W'(s)),
        .i_alloc_write  (i_req_write),
        .i_alloc_partial(i_req_partial),
        .i_alloc_err    (i_req_err),
        .i_alloc_direct (i_direct),
        .i_cmp_done     (i_cmp_done[s]),
        .i_cmp_second   (i_cmp_second),
        .i_cmp_code     (3'd0),
        .i_cmp_size     ('0),
        .i_pipe_take    (i_pipe_take[s]),
        .i_park_take    (i_park_take[s]),
        .i_bop          (i_bop[s]),
        .i_bop_kind     (i_bop_kind),
        .i_bop_gran     (3'd0),
        .i_bop_code     (3'd0),
        .i_bop_size     ('0),
        .i_bop_marked   (1'b0),
        .i_ret          (i_ret[s]),
        .i_ret_resp     (i_ret_resp),
        .i_ret_kind     (ERR_NONE),
        .i_mrg_take     (i_mrg_take[s]),
        .i_mrg_in       (i_mrg_in[s]),
        .i_bw_done      (i_bw_done[s]),
        .i_bw_done_resp (i_bw_resp),
        .i_wdone_emit   (i_wdone_emit[s]),
        .i_rsent        (i_rsent[s]),
        .i_unpark       (i_unpark),
        .i_unpark_parked(1'b0),
        .i_burst_hold   (i_burst_hold[s]),
        .i_lent         (i_lent[s]),
        .o_phase        (phase[s]),
        .o_write        (is_write[s]),
        .o_partial      (),
        .o_op           (),
        .o_code         (),
        .o_size         (),
        .o_gran         (),
        .o_resp         (),
        .o_err_kind     (),
        .o_wbuf_ok      (),
        .o_in_check     (),
        .o_leave        (),
        .o_park         (),
        .o_retry        (),
        .o_release      (release_vec[s])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign busy[s] = (phase[s] != PH_FREE);
    assign write_ahead[s] = is_write[s] && !(phase[s] inside {PH_FREE, PH_GROUP, PH_DONE, PH_HOLD});
  end

  // --------------------------------------------------------------------------
  // Ownership count kept beside the design
  // --------------------------------------------------------------------------

  logic                     init_r = 1'b1;
  logic [TRACKERS-1:0][1:0] owners_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    for (int s = 0; s < TRACKERS; s++) begin
      if (!i_rst_n) begin
        owners_r[s] <= '0;
      end else begin
        owners_r[s] <= owners_r[s] + 2'(alloc && free_slot == HSLOT_W'(s)) - 2'(release_vec[s]);
      end
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Every allocated slot has exactly one owner until its single release,
  // and a free slot is never released
  always_comb begin
    if (i_rst_n && !init_r) begin
      assert (free_any == (busy != '1));
      for (int s = 0; s < TRACKERS; s++) begin
        assert (owners_r[s] == 2'(busy[s]));
        if (release_vec[s]) begin
          assert (owners_r[s] == 2'd1);
          assert (!(alloc && free_slot == HSLOT_W'(s)));
        end
        if (alloc && free_slot == HSLOT_W'(s)) begin
          assert (owners_r[s] == 2'd0);
        end
      end
      // No write is allocated or before its group while writes are closed
      if (write_closed) begin
        assert (!(alloc && i_req_write) && write_ahead == '0);
      end
    end
  end

endmodule
