// ============================================================================
// mcc_bw_build.sv : burst writer build pick and write assembly
// ============================================================================

module mcc_bw_build
  import mcc_pkg::*;
  import mcc_bw_pkg::*;
#(
  parameter  int TRACKERS = 128,
  localparam int HSLOT_W  = $clog2(TRACKERS),
  localparam int GROUPS   = TRACKERS + 1,
  localparam int GIDX_W   = $clog2(GROUPS)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Accepted group that needs no read, and landed bursts
  input  logic                   i_grp_valid,
  input  logic [GIDX_W-1:0]      i_grp_gidx,
  input  logic                   i_land_valid,
  input  logic [GIDX_W-1:0]      i_land_gidx,
  input  logic [DS_DATA_W-1:0]   i_scrub_land,

  // Build state read, data one cycle after o_pick
  output logic                   o_pick,
  output logic [GIDX_W-1:0]      o_pick_gidx,
  input  bw_bld_t                i_bld,

  // Assembled write, taken by the downstream issue
  output logic                   o_complete,
  input  logic                   i_wr_load,
  output logic [GIDX_W-1:0]      o_gidx,
  output logic [DS_DATA_W-1:0]   o_asm,

  // Write line buffer, shared with the merge, which goes first
  input  logic                   i_mrg_wbuf_re,
  input  logic [HSLOT_W-1:0]     i_mrg_wbuf_slot,
  output logic                   o_wbuf_re,
  output logic [HSLOT_W-1:0]     o_wbuf_slot,
  input  logic [HOST_DATA_W-1:0] i_wbuf_data,

  // Read-side line buffer, shared with the merge in turns
  input  logic                   i_mrg_rb_valid,
  input  logic [HSLOT_W-1:0]     i_mrg_rb_slot,
  output logic                   o_mrg_rb_ready,
  output logic                   o_mrg_rb_data_valid,
  output logic                   o_rb_valid,
  input  logic                   i_rb_ready,
  output logic [HSLOT_W-1:0]     o_rb_slot,
  input  logic                   i_rb_data_valid,
  input  logic [HOST_DATA_W-1:0] i_rb_data,

  // Groups held, for the assertions
  input  logic [GROUPS-1:0]      i_busy
);

  localparam int RB_OWN = 4;

  localparam logic [GIDX_W-1:0] SCRUB_IDX = GIDX_W'(TRACKERS);

  // Request fields of the build state are read by the downstream issue
  logic unused_bld;
  assign unused_bld = ^{i_bld.burst, i_bld.age, i_bld.keep, i_bld.poison};

  // ==========================================================================
  // Build pick, round robin over ready groups
  // ==========================================================================

  logic [GROUPS-1:0] bld_rdy_r;
  logic              bld_any;
  logic              bld_pick;
  logic [GIDX_W-1:0] bld_gidx;
  logic              w_free;

  mcc_bw_pick #(
    .N (GROUPS)
  ) u_bld_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (bld_rdy_r),
    .i_take  (bld_pick),
    .o_valid (bld_any),
    .o_idx   (bld_gidx)
  );

  assign bld_pick    = bld_any && w_free;
  assign o_pick      = bld_pick;
  assign o_pick_gidx = bld_gidx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bld_rdy_r <= '0;
    end else begin
      if (bld_pick) begin
        bld_rdy_r[bld_gidx] <= 1'b0;
      end
      if (i_grp_valid) begin
        bld_rdy_r[i_grp_gidx] <= 1'b1;
      end
      if (i_land_valid) begin
        bld_rdy_r[i_land_gidx] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Write build: landed burst and members into the assembly register
  // ==========================================================================

  // The build state RAM output holds the group until the next pick, which
  // comes when the group's write is loaded into the request register.
  logic                 w_valid_r;
  logic [GIDX_W-1:0]    w_gidx_r;
  logic                 w_first_r;
  logic [3:0]           w_issued_r;
  logic [3:0]           w_got_r;
  logic                 w_land_req_r;
  logic                 w_land_have_r;
  logic                 w_complete;
  logic [DS_DATA_W-1:0] asm_r;

  group_member_t        w_member;
  logic                 w_fill;
  logic                 w_rb_grant;
  logic                 w_rb_data;

  logic                 fdata_r;
  logic [2:0]           fdata_gran_r;
  logic [GRAN_W-1:0]    fdata_size_r;
  logic [GRANULES-1:0]  fdata_mask;
  logic [DS_DATA_W-1:0] fdata_shifted;

  assign w_member   = group_member_t'(i_bld.member[w_issued_r[2:0]]);
  assign w_fill     = w_valid_r && (w_issued_r != i_bld.count) && !i_mrg_wbuf_re;
  assign w_complete = w_valid_r && !w_first_r && (w_got_r == i_bld.count)
                      && (!i_bld.need_read || w_land_have_r);
  assign w_free     = !w_valid_r || i_wr_load;

  assign o_wbuf_re   = i_mrg_wbuf_re || w_fill;
  assign o_wbuf_slot = i_mrg_wbuf_re ? i_mrg_wbuf_slot : w_member.slot[HSLOT_W-1:0];

  assign fdata_mask    = gran_range(fdata_gran_r, fdata_size_r);
  assign fdata_shifted = i_wbuf_data << (GRAN_BITS * fdata_gran_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r     <= 1'b0;
      w_first_r     <= 1'b0;
      w_issued_r    <= '0;
      w_got_r       <= '0;
      w_land_req_r  <= 1'b0;
      w_land_have_r <= 1'b0;
      fdata_r       <= 1'b0;
    end else begin
      fdata_r <= w_fill;
      if (bld_pick) begin
        w_valid_r     <= 1'b1;
        w_first_r     <= 1'b1;
        w_issued_r    <= '0;
        w_got_r       <= '0;
        w_land_req_r  <= 1'b0;
        w_land_have_r <= 1'b0;
      end else begin
        if (i_wr_load) begin
          w_valid_r <= 1'b0;
        end
        // First cycle with the group's state: ask for the landed burst
        if (w_first_r) begin
          w_first_r <= 1'b0;
          if (i_bld.need_read) begin
            if (w_gidx_r == SCRUB_IDX) begin
              w_land_have_r <= 1'b1;
            end else begin
              w_land_req_r <= 1'b1;
            end
          end
        end
        if (w_rb_grant) begin
          w_land_req_r <= 1'b0;
        end
        if (w_rb_data) begin
          w_land_have_r <= 1'b1;
        end
        if (w_fill) begin
          w_issued_r <= w_issued_r + 4'd1;
        end
        if (fdata_r) begin
          w_got_r <= w_got_r + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bld_pick) begin
      w_gidx_r <= bld_gidx;
    end
    if (w_fill) begin
      fdata_gran_r <= w_member.gran;
      fdata_size_r <= w_member.size;
    end
  end

  // Members and neighbours never share a granule, so their order is free
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GRANULES; g++) begin
      if (fdata_r && fdata_mask[g]) begin
        asm_r[GRAN_BITS*g+:GRAN_BITS] <= fdata_shifted[GRAN_BITS*g+:GRAN_BITS];
      end else if (w_first_r && w_gidx_r == SCRUB_IDX && i_bld.nbr[g]) begin
        asm_r[GRAN_BITS*g+:GRAN_BITS] <= i_scrub_land[GRAN_BITS*g+:GRAN_BITS];
      end else if (w_rb_data && i_bld.nbr[g]) begin
        asm_r[GRAN_BITS*g+:GRAN_BITS] <= i_rb_data[GRAN_BITS*g+:GRAN_BITS];
      end
    end
  end

  assign o_complete = w_complete;
  assign o_gidx     = w_gidx_r;
  assign o_asm      = asm_r;

  // ==========================================================================
  // Read-side buffer port: merge old lines and landed bursts
  // ==========================================================================

  logic       rb_sel_bld;
  logic       rb_lock_r;
  logic       rb_lock_bld_r;
  logic       rb_turn_r;
  logic       rb_fire;
  logic       own_bld;
  logic       own_empty;
  logic       own_full;
  logic [2:0] own_count;

  always_comb begin
    if (rb_lock_r) begin
      rb_sel_bld = rb_lock_bld_r;
    end else if (w_land_req_r && i_mrg_rb_valid) begin
      rb_sel_bld = rb_turn_r;
    end else begin
      rb_sel_bld = w_land_req_r;
    end
  end

  assign o_rb_valid = i_mrg_rb_valid || w_land_req_r;
  assign o_rb_slot  = rb_sel_bld ? w_gidx_r[HSLOT_W-1:0] : i_mrg_rb_slot;
  assign rb_fire    = o_rb_valid && i_rb_ready;
  assign w_rb_grant = rb_fire && rb_sel_bld;
  assign w_rb_data  = i_rb_data_valid && own_bld;

  assign o_mrg_rb_ready      = i_rb_ready && !rb_sel_bld;
  assign o_mrg_rb_data_valid = i_rb_data_valid && !own_bld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_lock_r     <= 1'b0;
      rb_lock_bld_r <= 1'b0;
      rb_turn_r     <= 1'b0;
    end else begin
      rb_lock_r     <= o_rb_valid && !i_rb_ready;
      rb_lock_bld_r <= rb_sel_bld;
      if (rb_fire) begin
        rb_turn_r <= !rb_sel_bld;
      end
    end
  end

  // Owner of each read in flight, answered in request order
  mcc_fifo #(
    .WIDTH (1),
    .DEPTH (RB_OWN)
  ) u_rb_owner (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (rb_fire),
    .i_data  (rb_sel_bld),
    .o_full  (own_full),
    .i_pop   (i_rb_data_valid),
    .o_data  (own_bld),
    .o_empty (own_empty),
    .o_count (own_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [GROUPS-1:0] bld_set;

  always_comb begin
    bld_set = '0;
    if (i_grp_valid) begin
      bld_set[i_grp_gidx] = 1'b1;
    end
    if (i_land_valid) begin
      bld_set[i_land_gidx] = 1'b1;
    end
  end

  a_build_set_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bld_set & bld_rdy_r) == '0);

  a_rb_owner_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rb_fire && own_full && !i_rb_data_valid) && !(i_rb_data_valid && own_empty)
    && own_count <= 3'(RB_OWN));

  a_build_quiet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_complete |-> !fdata_r && !w_rb_data && !w_land_req_r);

  a_load_complete : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_load |-> w_complete);

  a_pend_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bld_rdy_r & ~i_busy) == '0);
`endif

endmodule
