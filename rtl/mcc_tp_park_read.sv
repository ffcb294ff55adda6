// ============================================================================
// mcc_tp_park_read.sv : reads served from a buffered write's line
// ============================================================================

module mcc_tp_park_read
  import mcc_pkg::*;
#(
    parameter  int TRACKERS  = 128,
    localparam int HSLOT_W   = $clog2(TRACKERS),
    // Cycles the held line waits before the downstream responses pause
    localparam int HOLD_WAIT = 8,
    // Longest wait of the held line, see o_rsp_hold
    localparam int HOLD_MAX  = HOLD_WAIT + 4,
    localparam int HWAIT_W   = $clog2(HOLD_MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot state
    input logic [TRACKERS-1:0]               i_cand,      // queued read behind buffered writes only
    input logic [TRACKERS-1:0]               i_buffered,  // write with its compressed line buffered
    input logic [TRACKERS-1:0][TRACKERS-1:0] i_wait,
    input logic [TRACKERS-1:0][HSLOT_W-1:0]  i_src,       // newest older write of the read's line
    input logic [TRACKERS-1:0][         2:0] i_code,

    // Oldest of the candidates not yet picked, from the allocation order
    output logic [TRACKERS-1:0] o_pick_cand,
    input  logic                i_pick_valid,
    input  logic [HSLOT_W-1:0]  i_pick_idx,

    // Take: the read leaves the queue and its row of the line check is cleared
    output logic               o_take,
    output logic [HSLOT_W-1:0] o_take_slot,
    output logic [HSLOT_W-1:0] o_take_src,

    // Read port of the buffer copy, data one cycle later
    output logic                   o_wbuf_re,
    output logic [    HSLOT_W-1:0] o_wbuf_slot,
    input  logic [HOST_DATA_W-1:0] i_wbuf_data,

    // Compressed line towards the decompressor
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [    HSLOT_W-1:0] o_slot,
    output logic [            2:0] o_code,
    output logic [HOST_DATA_W-1:0] o_data,

    // Write slot whose buffered line is being read, released only after
    // the held register has captured it
    output logic               o_lent,
    output logic [HSLOT_W-1:0] o_lent_slot,

    // Pause of the downstream read data for the held line
    output logic o_rsp_hold
);

  // Pick stage
  logic                   pick_valid_r;
  logic [    HSLOT_W-1:0] pick_slot_r;
  logic                   pick_move;

  // Source stage
  logic                   src_valid_r;
  logic [    HSLOT_W-1:0] src_slot_r;
  logic [    HSLOT_W-1:0] src_idx_r;
  logic                   src_drop;
  logic                   src_done;

  // Buffer read and held line
  logic                   rd_r;
  logic [    HSLOT_W-1:0] rd_slot_r;
  logic [            2:0] rd_code_r;
  logic [    HSLOT_W-1:0] rd_src_r;
  logic                   hold_valid_r;
  logic [    HSLOT_W-1:0] hold_slot_r;
  logic [            2:0] hold_code_r;
  logic [HOST_DATA_W-1:0] hold_data_r;
  logic [    HWAIT_W-1:0] hold_wait_r;

  // --------------------------------------------------------------------------
  // Pick, oldest first
  // --------------------------------------------------------------------------

  for (genvar s = 0; s < TRACKERS; s++) begin : g_cand
    assign o_pick_cand[s] = i_cand[s] && !(pick_valid_r && pick_slot_r == HSLOT_W'(s))
                         && !(src_valid_r && src_slot_r == HSLOT_W'(s));
  end

  assign pick_move = pick_valid_r && (!src_valid_r || src_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_slot_r  <= '0;
    end else if (!pick_valid_r || pick_move) begin
      pick_valid_r <= i_pick_valid;
      pick_slot_r  <= i_pick_idx;
    end
  end

  // --------------------------------------------------------------------------
  // Source: the newest write that the read waits for
  // --------------------------------------------------------------------------

  // The pick is dropped once its read stops being a candidate or its write
  // leaves the check, and the read then waits in the line check as before
  assign src_drop  = src_valid_r && !(i_cand[src_slot_r] && i_buffered[src_idx_r]
                                      && i_wait[src_slot_r][src_idx_r]);
  // The buffer copy's read port serves this unit alone, and the take waits
  // only for the held register
  assign o_take    = src_valid_r && !src_drop && !rd_r && !hold_valid_r;
  assign src_done  = o_take || src_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_valid_r <= 1'b0;
      src_slot_r  <= '0;
      src_idx_r   <= '0;
    end else if (pick_move) begin
      src_valid_r <= i_cand[pick_slot_r];
      src_slot_r  <= pick_slot_r;
      src_idx_r   <= i_src[pick_slot_r];
    end else if (src_done) begin
      src_valid_r <= 1'b0;
    end
  end

  assign o_take_slot = src_slot_r;
  assign o_take_src  = src_idx_r;
  assign o_wbuf_re   = o_take;
  assign o_wbuf_slot = src_idx_r;

  // --------------------------------------------------------------------------
  // Buffer read and held line
  // --------------------------------------------------------------------------

  // The line is held in a register, because the buffer's read port and the
  // decompressor's input both serve others in the following cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r         <= 1'b0;
      hold_valid_r <= 1'b0;
    end else begin
      rd_r <= o_take;
      if (rd_r) begin
        hold_valid_r <= 1'b1;
      end else if (i_ready) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_take) begin
      rd_slot_r <= src_slot_r;
      rd_code_r <= i_code[src_idx_r];
      rd_src_r  <= src_idx_r;
    end
    if (rd_r) begin
      hold_slot_r <= rd_slot_r;
      hold_code_r <= rd_code_r;
      hold_data_r <= i_wbuf_data;
    end
  end

  // --------------------------------------------------------------------------
  // Bounded wait of the held line
  // --------------------------------------------------------------------------

  // The held line enters its decompressor only in a cycle without a TAG_LINE
  // or TAG_RMW read response. Once it has waited HOLD_WAIT cycles, the
  // downstream port holds RREADY low from the next cycle until the line has
  // gone. Three cycles without read data give a cycle without a read
  // response at the decoder's output, because a burst leaves it one or three
  // cycles after it is taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_wait_r <= '0;
    end else if (rd_r) begin
      hold_wait_r <= '0;
    end else if (hold_valid_r && !i_ready && hold_wait_r != HWAIT_W'(HOLD_MAX)) begin
      hold_wait_r <= hold_wait_r + 1'b1;
    end
  end

  assign o_rsp_hold = hold_valid_r && (hold_wait_r >= HWAIT_W'(HOLD_WAIT));

  // The source is lent in the take cycle and while its line is read
  assign o_lent      = o_take || rd_r;
  assign o_lent_slot = rd_r ? rd_src_r : src_idx_r;

  assign o_valid = hold_valid_r;
  assign o_slot  = hold_slot_r;
  assign o_code  = hold_code_r;
  assign o_data  = hold_data_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The read is taken from the newest write it waits for, and every write
  // it waits for has its line buffered
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_take |-> i_buffered[o_take_src] && i_cand[o_take_slot] && i_wait[o_take_slot][o_take_src]
            && ((i_wait[o_take_slot] & ~i_buffered) == '0));
  a_pick_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pick_valid |-> o_pick_cand[i_pick_idx]);
  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_slot
  ) && $stable(
      o_code
  ) && $stable(
      o_data
  ));
  // The held line waits at most HOLD_MAX cycles for its decompressor
  a_hold_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_valid_r && hold_wait_r == HWAIT_W'(HOLD_MAX) |-> i_ready);
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_r |-> !hold_valid_r);
  c_take :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_take);
  c_take_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) src_drop);
`endif

endmodule
