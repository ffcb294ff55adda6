// ============================================================================
// mcc_dc_outq.sv : recompaction, chunk release and error queues
// ============================================================================

module mcc_dc_outq
  import mcc_pkg::*;
#(
  localparam int RCQ_DEPTH   = 4,
  localparam int FREEQ_DEPTH = 4,
  localparam int ERRQ_DEPTH  = 2,
  localparam int Q_CNT_W     = 3
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_clear,
  input  logic [7:0]                             i_recomp_threshold,

  // Placement result of the compare stage
  input  logic                                   i_upd,
  input  logic                                   i_rc_write,
  input  logic [SEG_W-1:0]                       i_seg,
  input  logic [LINES_PER_SEG-1:0][2:0]          i_code,
  input  logic [TAIL_W-1:0]                      i_tail,
  output logic                                   o_stage_valid,
  output logic [Q_CNT_W-1:0]                     o_rc_count,
  output logic                                   o_hole_valid,
  output logic [SEG_W-1:0]                       o_hole_seg,

  // Recompaction candidates
  output logic                                   o_rc_valid,
  input  logic                                   i_rc_ready,
  output logic [SEG_W-1:0]                       o_rc_seg,
  output logic                                   o_rc_write,

  // Chunks of emptied segments, released one per cycle. A deallocate retires
  // once its chunks, if any, have all been taken.
  input  logic                                   i_free_push,
  input  logic                                   i_free_retire,
  input  logic [CHUNKS_PER_SEG-1:0]              i_free_mask,
  input  logic [CHUNKS_PER_SEG-1:0][CHUNK_W-1:0] i_free_chunk,
  output logic [Q_CNT_W-1:0]                     o_free_count,
  output logic                                   o_free_valid,
  input  logic                                   i_free_ready,
  output logic [CHUNK_W-1:0]                     o_free_chunk,
  output logic                                   o_dealloc_retired,

  // Bad-descriptor records
  input  logic                                   i_err_push,
  input  err_rec_t                               i_err_rec,
  output logic                                   o_err_full,
  output logic                                   o_err_valid,
  input  logic                                   i_err_ready,
  output err_rec_t                               o_err_rec
);

  typedef struct packed {
    logic                                   retire;
    logic [CHUNKS_PER_SEG-1:0]              mask;
    logic [CHUNKS_PER_SEG-1:0][CHUNK_W-1:0] chunk;
  } free_t;

  typedef struct packed {
    logic [SEG_W-1:0] seg;
    logic             write;
  } rc_t;

  // ==========================================================================
  // Hole count, one stage after placement
  // ==========================================================================

  logic                          valid_r;
  logic                          upd_r;
  logic                          write_r;
  logic [SEG_W-1:0]              seg_r;
  logic [LINES_PER_SEG-1:0][2:0] code_r;
  logic [TAIL_W-1:0]             tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_upd || i_rc_write;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_r   <= i_upd;
    write_r <= i_rc_write;
    seg_r   <= i_seg;
    code_r  <= i_code;
    tail_r  <= i_tail;
  end

  logic [TAIL_W-1:0] live_granules;
  logic [TAIL_W-1:0] holes;
  logic              over_threshold;

  always_comb begin
    live_granules = '0;
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      live_granules = live_granules + TAIL_W'(enc_granules(enc_e'(code_r[l])));
    end
  end

  assign holes          = tail_r - live_granules;
  assign over_threshold = upd_r && (holes >= TAIL_W'(i_recomp_threshold))
                        && (holes != '0);
  assign o_stage_valid  = valid_r;
  assign o_hole_valid   = upd_r && valid_r && (holes != '0);
  assign o_hole_seg     = seg_r;

  // ==========================================================================
  // Recompaction candidates
  // ==========================================================================

  logic rc_push;
  rc_t  rc_in;
  rc_t  rc_head;
  logic rc_empty;
  logic rc_full;

  // Threshold candidates are hints raised whatever RECOMP_EN says, and the
  // space manager holds them until it is set. Two places stay free for them,
  // so the queue never blocks a write candidate.
  assign rc_push = valid_r && (write_r || (over_threshold && 32'(o_rc_count) <= RCQ_DEPTH - 2));
  assign rc_in   = '{seg: seg_r, write: write_r};

  mcc_fifo #(
    .WIDTH ($bits(rc_t)),
    .DEPTH (RCQ_DEPTH)
  ) u_rc_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n && !i_clear),
    .i_push  (rc_push),
    .i_data  (rc_in),
    .o_full  (rc_full),
    .i_pop   (i_rc_ready && !rc_empty),
    .o_data  (rc_head),
    .o_empty (rc_empty),
    .o_count (o_rc_count)
  );

  assign o_rc_valid = !rc_empty;
  assign o_rc_seg   = rc_head.seg;
  assign o_rc_write = rc_head.write;

  // ==========================================================================
  // Chunk release
  // ==========================================================================

  free_t                     free_in;
  free_t                     free_head;
  logic                      free_empty;
  logic                      free_full;
  logic                      free_pop;
  logic [CHUNKS_PER_SEG-1:0] sent_r;
  logic [CHUNKS_PER_SEG-1:0] left;
  logic [1:0]                pick;

  assign free_in = '{retire: i_free_retire, mask: i_free_mask, chunk: i_free_chunk};

  mcc_fifo #(
    .WIDTH ($bits(free_t)),
    .DEPTH (FREEQ_DEPTH)
  ) u_free_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n && !i_clear),
    .i_push  (i_free_push),
    .i_data  (free_in),
    .o_full  (free_full),
    .i_pop   (free_pop),
    .o_data  (free_head),
    .o_empty (free_empty),
    .o_count (o_free_count)
  );

  assign left = free_head.mask & ~sent_r;

  always_comb begin
    pick = '0;
    for (int k = CHUNKS_PER_SEG - 1; k >= 0; k--) begin
      if (left[k]) begin
        pick = 2'(k);
      end
    end
  end

  assign o_free_valid = !free_empty && (free_head.mask != '0);
  assign o_free_chunk = free_head.chunk[pick];
  assign free_pop     = !free_empty
                      && ((free_head.mask == '0)
                          || (i_free_ready && (left & ~(CHUNKS_PER_SEG'(1) << pick)) == '0));

  logic retired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      retired_r <= 1'b0;
    end else begin
      retired_r <= free_pop && free_head.retire;
    end
  end

  assign o_dealloc_retired = retired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sent_r <= '0;
    end else if (free_pop) begin
      sent_r <= '0;
    end else if (o_free_valid && i_free_ready) begin
      sent_r[pick] <= 1'b1;
    end
  end

  // ==========================================================================
  // Error records
  // ==========================================================================

  logic       err_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] err_count;  // only the full flag matters
  /* verilator lint_on UNUSEDSIGNAL */

  // A record is dropped while two wait; the segment keeps failing and logs again
  mcc_fifo #(
    .WIDTH ($bits(err_rec_t)),
    .DEPTH (ERRQ_DEPTH)
  ) u_err_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n && !i_clear),
    .i_push  (i_err_push),
    .i_data  (i_err_rec),
    .o_full  (o_err_full),
    .i_pop   (i_err_ready && !err_empty),
    .o_data  (o_err_rec),
    .o_empty (err_empty),
    .o_count (err_count)
  );

  assign o_err_valid = !err_empty;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_free_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_free_push |-> !free_full || free_pop);
  a_rc_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    rc_push |-> !rc_full || (i_rc_ready && !rc_empty));
  a_free_mask : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_free_push |-> i_free_mask != '0 || i_free_retire);
  a_free_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(o_free_chunk));
`endif

endmodule
