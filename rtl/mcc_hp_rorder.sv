// ============================================================================
// mcc_hp_rorder.sv : read buffer and same-ID read order
// ============================================================================

module mcc_hp_rorder
  import mcc_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS),
    localparam int IDS      = 1 << HOST_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read line allocated to a slot
    input logic                 i_alloc,
    input logic [  HSLOT_W-1:0] i_alloc_slot,
    input logic [HOST_ID_W-1:0] i_alloc_id,
    input logic [          8:0] i_alloc_beats,
    input logic                 i_alloc_last,

    // Returned lines
    input logic                   i_ret_valid,
    input logic [    HSLOT_W-1:0] i_ret_slot,
    input logic [HOST_DATA_W-1:0] i_ret_data,
    input logic [            1:0] i_ret_resp,
    input logic                   i_ret_to_host,

    // Read-modify-write bursts landed in write slots' entries
    input logic                   i_land_valid,
    input logic [    HSLOT_W-1:0] i_land_slot,
    input logic [HOST_DATA_W-1:0] i_land_data,

    // Merge reads of old lines
    input  logic                   i_mrg_rd_valid,
    output logic                   o_mrg_rd_ready,
    input  logic [    HSLOT_W-1:0] i_mrg_rd_slot,
    output logic                   o_mrg_rd_data_valid,
    output logic [HOST_DATA_W-1:0] o_mrg_rd_data,

    // Host R channel
    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic [  HOST_ID_W-1:0] o_rid,
    output logic [HOST_DATA_W-1:0] o_rdata,
    output logic [            1:0] o_rresp,
    output logic                   o_rlast,

    output logic               o_rsent_valid,
    output logic [HSLOT_W-1:0] o_rsent_slot
);

  // ==========================================================================
  // Slot records and per-ID lists
  // ==========================================================================

  logic [ TRACKERS-1:0]                used_r;
  logic [ TRACKERS-1:0]                head_r;
  logic [ TRACKERS-1:0]                captured_r;
  logic [ TRACKERS-1:0]                has_next_r;
  logic [ TRACKERS-1:0][  HSLOT_W-1:0] next_r;
  logic [ TRACKERS-1:0][HOST_ID_W-1:0] id_r;
  logic [ TRACKERS-1:0][          8:0] beats_r;
  logic [ TRACKERS-1:0]                last_r;
  logic [ TRACKERS-1:0][          1:0] resp_r;

  logic [      IDS-1:0]                id_busy_r;
  logic [      IDS-1:0][  HSLOT_W-1:0] id_tail_r;

  // Slot leaving its list for the R pipe, at most one per cycle
  logic                                leave;
  logic [  HSLOT_W-1:0]                leave_slot;
  logic [HOST_ID_W-1:0]                leave_id;
  logic                                leave_was_tail;
  logic                                alloc_empty;
  logic [  HSLOT_W-1:0]                alloc_tail;

  assign leave_id = id_r[leave_slot];
  assign leave_was_tail = !has_next_r[leave_slot];
  assign alloc_tail = id_tail_r[i_alloc_id];
  assign alloc_empty    = !id_busy_r[i_alloc_id]
                       || (leave && leave_id == i_alloc_id && leave_was_tail);

  // ==========================================================================
  // R output stage
  // ==========================================================================

  logic                   rvalid_r;
  logic [    HSLOT_W-1:0] rslot_r;
  logic [  HOST_ID_W-1:0] rid_r;
  logic [HOST_DATA_W-1:0] rdata_r;
  logic [            1:0] rresp_r;
  logic                   rlast_line_r;
  logic [            8:0] rbeats_r;
  logic                   rout_free;
  logic                   line_sent;

  logic                   pend_valid_r;
  logic [    HSLOT_W-1:0] pend_slot_r;
  logic                   mrg_pend_r;
  logic [HOST_DATA_W-1:0] buf_rdata;

  logic                   load_pend;
  logic                   load_direct;
  logic                   direct_ok;
  logic [   TRACKERS-1:0] pick_cand;
  logic                   pick_any;
  logic [    HSLOT_W-1:0] pick_slot;
  logic                   pick;
  logic                   port_free;
  logic                   mrg_read;
  logic                   mrg_turn_r;
  logic [    HSLOT_W-1:0] rr_ptr_r;

  assign line_sent   = rvalid_r && i_rready && (rbeats_r == 9'd1);
  assign rout_free   = !rvalid_r || line_sent;

  assign load_pend   = pend_valid_r && rout_free;
  assign direct_ok   = i_ret_valid && i_ret_to_host && head_r[i_ret_slot];
  assign load_direct = direct_ok && rout_free && !pend_valid_r;

  // Round-robin pick among captured heads
  for (genvar s = 0; s < TRACKERS; s++) begin : g_cand
    assign pick_cand[s] = captured_r[s] && head_r[s];
  end

  logic [TRACKERS-1:0] pick_upper;
  logic                upper_any;
  logic [ HSLOT_W-1:0] upper_slot;
  logic [ HSLOT_W-1:0] lower_slot;

  assign pick_upper = pick_cand & ({TRACKERS{1'b1}} << rr_ptr_r);

  always_comb begin
    pick_any   = 1'b0;
    upper_any  = 1'b0;
    upper_slot = '0;
    lower_slot = '0;
    for (int s = TRACKERS - 1; s >= 0; s--) begin
      if (pick_cand[s]) begin
        pick_any   = 1'b1;
        lower_slot = HSLOT_W'(s);
      end
      if (pick_upper[s]) begin
        upper_any  = 1'b1;
        upper_slot = HSLOT_W'(s);
      end
    end
  end

  assign pick_slot      = upper_any ? upper_slot : lower_slot;

  // The buffer output register doubles as the skid for a picked line, so
  // no other read may be issued while a pick is waiting for R
  assign port_free      = !pend_valid_r || rout_free;
  assign mrg_read       = i_mrg_rd_valid && port_free && (mrg_turn_r || !pick_any || load_direct);
  assign pick           = pick_any && port_free && !load_direct && !mrg_read;
  assign o_mrg_rd_ready = i_rst_n && mrg_read;

  assign leave          = pick || load_direct;
  assign leave_slot     = load_direct ? i_ret_slot : pick_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r     <= 1'b0;
      pend_valid_r <= 1'b0;
      mrg_pend_r   <= 1'b0;
      mrg_turn_r   <= 1'b0;
      rr_ptr_r     <= '0;
    end else begin
      if (load_pend || load_direct) begin
        rvalid_r <= 1'b1;
      end else if (line_sent) begin
        rvalid_r <= 1'b0;
      end
      if (pick) begin
        pend_valid_r <= 1'b1;
        rr_ptr_r     <= pick_slot + 1'b1;
      end else if (load_pend) begin
        pend_valid_r <= 1'b0;
      end
      mrg_pend_r <= mrg_read;
      if (mrg_read) begin
        mrg_turn_r <= 1'b0;
      end else if (pick) begin
        mrg_turn_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      pend_slot_r <= pick_slot;
    end
    if (load_pend) begin
      rslot_r      <= pend_slot_r;
      rid_r        <= id_r[pend_slot_r];
      rdata_r      <= buf_rdata;
      rresp_r      <= resp_r[pend_slot_r];
      rlast_line_r <= last_r[pend_slot_r];
      rbeats_r     <= beats_r[pend_slot_r];
    end else if (load_direct) begin
      rslot_r      <= i_ret_slot;
      rid_r        <= id_r[i_ret_slot];
      rdata_r      <= i_ret_data;
      rresp_r      <= i_ret_resp;
      rlast_line_r <= last_r[i_ret_slot];
      rbeats_r     <= beats_r[i_ret_slot];
    end else if (rvalid_r && i_rready) begin
      rbeats_r <= rbeats_r - 1'b1;
    end
  end

  assign o_rvalid      = rvalid_r;
  assign o_rid         = rid_r;
  assign o_rdata       = rdata_r;
  assign o_rresp       = rresp_r;
  assign o_rlast       = rlast_line_r && (rbeats_r == 9'd1);
  assign o_rsent_valid = line_sent;
  assign o_rsent_slot  = rslot_r;

  // ==========================================================================
  // Read buffer
  // ==========================================================================

  // A zero line sets a flag instead of writing the RAM. The only other lines
  // come from the decompressor, two cycles after their response, so a landed
  // burst, aligned in the same way, never meets a returned line at the port.
  logic                   ret_nonzero;
  logic                   ret_we;
  logic                   buf_re;
  logic [    HSLOT_W-1:0] buf_raddr;
  logic [HOST_DATA_W-1:0] ram_rdata;
  logic [   TRACKERS-1:0] zero_r;
  logic                   rd_zero_r;

  assign ret_nonzero = (i_ret_data != '0);
  assign ret_we      = i_ret_valid && ret_nonzero;
  assign buf_re      = pick || mrg_read;
  assign buf_raddr   = mrg_read ? i_mrg_rd_slot : pick_slot;

  mcc_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(HOST_DATA_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_we   (ret_we || i_land_valid),
      .i_waddr(i_land_valid ? i_land_slot : i_ret_slot),
      .i_wdata(i_land_valid ? i_land_data : i_ret_data),
      .i_re   (buf_re),
      .i_raddr(buf_raddr),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_r    <= '0;
      rd_zero_r <= 1'b0;
    end else begin
      if (i_ret_valid) begin
        zero_r[i_ret_slot] <= !ret_nonzero;
      end
      if (i_land_valid) begin
        zero_r[i_land_slot] <= 1'b0;
      end
      if (buf_re) begin
        rd_zero_r <= zero_r[buf_raddr];
      end
    end
  end

  assign buf_rdata           = rd_zero_r ? '0 : ram_rdata;

  assign o_mrg_rd_data_valid = mrg_pend_r;
  assign o_mrg_rd_data       = buf_rdata;

  // ==========================================================================
  // List update
  // ==========================================================================

  for (genvar s = 0; s < TRACKERS; s++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        used_r[s]     <= 1'b0;
        head_r[s]     <= 1'b0;
        captured_r[s] <= 1'b0;
        has_next_r[s] <= 1'b0;
      end else if (i_alloc && i_alloc_slot == HSLOT_W'(s)) begin
        used_r[s]     <= 1'b1;
        head_r[s]     <= alloc_empty;
        captured_r[s] <= 1'b0;
        has_next_r[s] <= 1'b0;
      end else begin
        if (leave && leave_slot == HSLOT_W'(s)) begin
          used_r[s]     <= 1'b0;
          head_r[s]     <= 1'b0;
          captured_r[s] <= 1'b0;
        end else begin
          if (leave && has_next_r[leave_slot] && next_r[leave_slot] == HSLOT_W'(s)) begin
            head_r[s] <= 1'b1;
          end
          if (i_ret_valid && i_ret_to_host && i_ret_slot == HSLOT_W'(s)) begin
            captured_r[s] <= 1'b1;
          end
        end
        if (i_alloc && !alloc_empty && alloc_tail == HSLOT_W'(s)) begin
          has_next_r[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_alloc && i_alloc_slot == HSLOT_W'(s)) begin
        id_r[s]    <= i_alloc_id;
        beats_r[s] <= i_alloc_beats;
        last_r[s]  <= i_alloc_last;
      end
      if (i_alloc && !alloc_empty && alloc_tail == HSLOT_W'(s)) begin
        next_r[s] <= i_alloc_slot;
      end
      if (i_ret_valid && i_ret_slot == HSLOT_W'(s)) begin
        resp_r[s] <= i_ret_resp;
      end
    end
  end

  for (genvar i = 0; i < IDS; i++) begin : g_id
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        id_busy_r[i] <= 1'b0;
      end else if (i_alloc && i_alloc_id == HOST_ID_W'(i)) begin
        id_busy_r[i] <= 1'b1;
      end else if (leave && leave_id == HOST_ID_W'(i) && leave_was_tail) begin
        id_busy_r[i] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_alloc && i_alloc_id == HOST_ID_W'(i)) begin
        id_tail_r[i] <= i_alloc_slot;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rid
  ) && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ) && $stable(
      o_rlast
  ));
  a_alloc_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !used_r[i_alloc_slot] || (leave && leave_slot == i_alloc_slot));
  a_ret_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ret_valid && i_ret_to_host |-> used_r[i_ret_slot] && !captured_r[i_ret_slot]);
  a_leave_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leave |-> head_r[leave_slot] && used_r[leave_slot]);
  a_one_head_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      head_r & used_r
  ) <= $countones(
      id_busy_r
  ));
  a_mrg_not_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mrg_rd_valid |-> !used_r[i_mrg_rd_slot]);
  a_pend_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_valid_r && !rout_free |=> pend_valid_r && $stable(
      buf_rdata
  ));
  a_land_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_land_valid && ret_we));
  a_land_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land_valid |-> !used_r[i_land_slot]);
  a_beats_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid |-> rbeats_r != '0);
`endif

endmodule
