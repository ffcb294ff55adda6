// ============================================================================
// mcc_dc_outq.sv : result masks, recompaction, chunk release and error queues
// ============================================================================

module mcc_dc_outq
  import mcc_pkg::*;
#(
  parameter  int BOPQ_DEPTH  = 4,
  localparam int RCQ_DEPTH   = 4,
  localparam int FREEQ_DEPTH = 4,
  localparam int ERRQ_DEPTH  = 2,
  localparam int Q_CNT_W     = 3
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_clear,
  input  logic [7:0]                             i_recomp_threshold,

  // Descriptor as placement found it, and the masks of each result one
  // cycle after its take
  input  logic                                   i_mask_load,
  input  logic                                   i_mask_push,
  input  mask_mode_e                             i_mask_mode,
  input  logic [SBURST_W-1:0]                    i_mask_sburst,
  input  logic [LINE_IDX_W-1:0]                  i_mask_line,
  input  logic [LINES_PER_SEG-1:0][2:0]          i_mask_code,
  input  logic [LINES_PER_SEG-1:0][OFFSET_W-1:0] i_mask_offset,
  input  logic [LINES_PER_SEG-1:0]               i_mask_poison,
  input  logic                                   i_bop_pop,
  output bop_mask_t                              o_bop_mask,

  // Placement result of the compare stage
  input  logic                                   i_upd,
  input  logic                                   i_rc_write,
  input  grow_t                                  i_rc_grow,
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
  output grow_t                                  o_rc_grow,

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
    grow_t            grow;
  } rc_t;

  // ==========================================================================
  // Result masks, one stage after placement
  // ==========================================================================

  logic                                   mask_valid_r;
  mask_mode_e                             mask_mode_r;
  logic [SBURST_W-1:0]                    mask_sburst_r;
  logic [LINE_IDX_W-1:0]                  mask_line_r;
  logic [LINES_PER_SEG-1:0][2:0]          mask_code_r;
  logic [LINES_PER_SEG-1:0][OFFSET_W-1:0] mask_offset_r;
  logic [LINES_PER_SEG-1:0]               mask_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mask_valid_r <= 1'b0;
    end else begin
      mask_valid_r <= i_mask_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mask_load) begin
      mask_mode_r   <= i_mask_mode;
      mask_sburst_r <= i_mask_sburst;
      mask_line_r   <= i_mask_line;
      mask_code_r   <= i_mask_code;
      mask_offset_r <= i_mask_offset;
      mask_poison_r <= i_mask_poison;
    end
  end

  function automatic logic [GRANULES-1:0] gran_mask(input logic [2:0]        first,
                                                    input logic [GRAN_W-1:0] count);
    logic [2*GRANULES-1:0] ones;
    ones      = (2*GRANULES)'((16'd1 << count) - 16'd1);
    ones      = ones << first;
    gran_mask = ones[GRANULES-1:0];
  endfunction

  // Granules of the lines in the burst, and of the poisoned ones among them
  logic [LINES_PER_SEG-1:0][GRANULES-1:0] line_gran;
  logic [LINES_PER_SEG-1:0]               line_in;
  bop_mask_t                              mask;

  always_comb begin
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      line_gran[l] = gran_mask(mask_offset_r[l][2:0], enc_granules(enc_e'(mask_code_r[l])));
      line_in[l]   = (mask_code_r[l] != 3'd0)
                   && (mask_offset_r[l][OFFSET_W-1:3] == mask_sburst_r)
                   && !(mask_mode_r == MASK_BURST && l == int'(mask_line_r));
    end
  end

  always_comb begin
    mask = '0;
    case (mask_mode_r)
      MASK_BURST, MASK_WHOLE: begin
        for (int l = 0; l < LINES_PER_SEG; l++) begin
          if (line_in[l]) begin
            mask.live = mask.live | line_gran[l];
          end
          if (line_in[l] && mask_poison_r[l]) begin
            mask.poison = mask.poison | line_gran[l];
          end
        end
      end
      MASK_OWN: begin
        mask.poison = line_gran[mask_line_r];
      end
      default: begin
      end
    endcase
  end

  // Masks wait in step with the burst-op queue. A result taken in the cycle
  // after its placement takes its masks straight from the stage.
  bop_mask_t         maskq_head;
  logic              maskq_empty;
  logic              maskq_full;
  logic [Q_CNT_W-1:0] maskq_count;
  bop_mask_t         bop_mask_r;

  mcc_fifo #(
    .WIDTH ($bits(bop_mask_t)),
    .DEPTH (BOPQ_DEPTH)
  ) u_mask_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n && !i_clear),
    .i_push  (mask_valid_r && !(i_bop_pop && maskq_empty)),
    .i_data  (mask),
    .o_full  (maskq_full),
    .i_pop   (i_bop_pop && !maskq_empty),
    .o_data  (maskq_head),
    .o_empty (maskq_empty),
    .o_count (maskq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bop_mask_r <= '0;
    end else if (i_bop_pop) begin
      bop_mask_r <= maskq_empty ? mask : maskq_head;
    end
  end

  assign o_bop_mask = bop_mask_r;

  // ==========================================================================
  // Hole count, one stage after placement
  // ==========================================================================

  logic                          valid_r;
  logic                          upd_r;
  logic                          write_r;
  grow_t                         grow_r;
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
    grow_r  <= i_rc_grow;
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

  // Hole report, registered: the count of 32 lines leaves no time to cross
  // into the space manager in the same cycle
  logic             hole_valid_r;
  logic [SEG_W-1:0] hole_seg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hole_valid_r <= 1'b0;
    end else begin
      hole_valid_r <= upd_r && valid_r && (holes != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    hole_seg_r <= seg_r;
  end

  assign o_hole_valid = hole_valid_r;
  assign o_hole_seg   = hole_seg_r;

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
  assign rc_in   = '{seg: seg_r, write: write_r, grow: write_r ? grow_r : '0};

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
  assign o_rc_grow  = rc_head.grow;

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
  a_mask_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    mask_valid_r && !(i_bop_pop && maskq_empty) |-> !maskq_full || i_bop_pop);
  a_mask_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_bop_pop |-> !maskq_empty || mask_valid_r);
  a_mask_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    32'(maskq_count) + 32'(mask_valid_r) <= BOPQ_DEPTH);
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
