// ============================================================================
// mcc_dc_place.sv : line placement and burst operation for one descriptor
// ============================================================================

module mcc_dc_place
  import mcc_pkg::*;
(
  input  desc_t               i_desc,
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_req_t           i_req,  // the segment number is not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                i_stk_valid,
  input  logic [CHUNK_W-1:0]  i_stk_chunk,

  output logic                o_bop_valid,
  output burst_op_t           o_bop,
  output logic                o_changed,
  output desc_t               o_desc,
  output logic                o_stk_pop,
  output logic                o_rc_write,
  output logic [CHUNKS_PER_SEG-1:0] o_free_mask,

  // Masks of the result, computed a stage later
  output mask_mode_e          o_mask_mode,
  output logic [SBURST_W-1:0] o_mask_sburst
);

  localparam int BIDX_W = OFFSET_W - 3;  // burst index in the segment space

  // ==========================================================================
  // Line being accessed
  // ==========================================================================

  logic [LINE_IDX_W-1:0] line;
  logic [2:0]            old_code;
  logic [GRAN_W-1:0]     old_size;
  logic [OFFSET_W-1:0]   old_offset;
  logic [GRAN_W-1:0]     new_size;
  logic [TAIL_W-1:0]     old_end;

  assign line       = i_req.line;
  assign old_code   = i_desc.code[line];
  assign old_size   = enc_granules(enc_e'(old_code));
  assign old_offset = i_desc.offset[line];
  assign new_size   = i_req.size;
  assign old_end    = TAIL_W'(old_offset) + TAIL_W'(old_size);

  // Other live lines, for the empty-segment test
  logic [LINES_PER_SEG-1:0] line_live;
  logic                     others_live;

  always_comb begin
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      line_live[l] = (i_desc.code[l] != 3'd0);
    end
  end

  assign others_live = ((line_live & ~(LINES_PER_SEG'(1) << line)) != '0);

  // ==========================================================================
  // Placement: no decision looks at the other lines
  // ==========================================================================

  // A line that is no larger stays. A growing line that ends at the tail
  // grows in place within its burst.
  logic                  fits_here;
  logic                  grow_here;
  logic [GRAN_W:0]       grow_end;
  logic [TAIL_W-1:0]     here_end;

  assign grow_end  = (GRAN_W + 1)'(old_offset[2:0]) + (GRAN_W + 1)'(new_size);
  assign here_end  = TAIL_W'(old_offset) + TAIL_W'(new_size);
  assign fits_here = (old_code != 3'd0) && (new_size <= old_size);
  assign grow_here = (old_code != 3'd0) && (old_end == i_desc.tail)
                   && (grow_end <= (GRAN_W + 1)'(GRANULES));

  // Tail: round up to the next burst when the line would cross one
  logic [TAIL_W-1:0]     tail_pos;
  logic                  tail_cross;
  logic                  tail_full;
  logic [1:0]            tail_chunk;
  logic                  tail_new_chunk;
  logic [CHUNK_W-1:0]    tail_burst_chunk;

  assign tail_cross     = ((GRAN_W + 1)'(i_desc.tail[2:0]) + (GRAN_W + 1)'(new_size))
                        > (GRAN_W + 1)'(GRANULES);
  assign tail_pos       = tail_cross ? {i_desc.tail[TAIL_W-1:3] + 1'b1, 3'b000} : i_desc.tail;
  assign tail_full      = tail_pos[TAIL_W-1];
  assign tail_chunk     = tail_pos[OFFSET_W-1:OFFSET_W-2];
  assign tail_new_chunk = (i_desc.chunk[tail_chunk] == '0);
  // The tail's chunk is formed apart from the line's case
  assign tail_burst_chunk = tail_new_chunk ? i_stk_chunk : i_desc.chunk[tail_chunk];

  // Scrub rewrite of one burst of the segment space
  logic [BIDX_W-1:0]     scrub_bidx;

  assign scrub_bidx = i_req.line;

  // ==========================================================================
  // Result
  // ==========================================================================

  desc_t                 next_desc;
  logic                  all_zero;
  logic [CHUNKS_PER_SEG-1:0] chunk_used;

  always_comb begin
    for (int k = 0; k < CHUNKS_PER_SEG; k++) begin
      chunk_used[k] = (i_desc.chunk[k] != '0);
    end
  end

  always_comb begin
    o_bop_valid   = 1'b0;
    o_bop         = '0;
    o_bop.slot    = i_req.slot;
    o_bop.age     = i_req.age;
    o_bop.code    = old_code;
    o_bop.size    = old_size;
    o_bop.gran    = old_offset[2:0];
    o_bop.burst   = {i_desc.chunk[old_offset[OFFSET_W-1:OFFSET_W-2]], old_offset[5:3]};
    o_bop.seg     = i_req.seg;
    o_bop.sburst  = old_offset[OFFSET_W-1:3];
    o_mask_mode   = MASK_NONE;
    o_mask_sburst = old_offset[OFFSET_W-1:3];
    o_changed     = 1'b0;
    o_stk_pop     = 1'b0;
    o_rc_write    = 1'b0;
    o_free_mask   = '0;
    next_desc     = i_desc;
    all_zero      = 1'b0;

    case (i_req.op)

      // Reads
      OP_READ, OP_PREAD: begin
        o_bop_valid = 1'b1;
        if (old_code == 3'd0) begin
          o_bop.kind = BOP_DONE_ZERO;
        end else if (i_desc.poison[line]) begin
          // The line's code and size tell a marked line from a bad descriptor
          o_bop.kind  = BOP_ERROR;
          o_mask_mode = MASK_OWN;
        end else begin
          o_bop.kind  = BOP_READ;
          o_mask_mode = MASK_BURST;
        end
      end

      // Writes
      OP_WRITE, OP_PWRITE: begin
        o_bop_valid = 1'b1;
        o_bop.code  = i_req.code;
        o_bop.size  = new_size;
        if (i_req.code == 3'd0) begin
          o_bop.kind             = BOP_DONE_ZERO;
          next_desc.code[line]   = 3'd0;
          next_desc.offset[line] = '0;
          next_desc.poison[line] = 1'b0;
          o_changed              = 1'b1;
          all_zero               = !others_live;
        end else if (fits_here || grow_here) begin
          o_bop.kind             = BOP_WRITE;
          o_mask_mode            = MASK_BURST;
          next_desc.code[line]   = i_req.code;
          next_desc.poison[line] = 1'b0;
          if (grow_here && !fits_here) begin
            next_desc.tail = here_end;
          end
          o_changed = 1'b1;
        end else if (tail_full || (tail_new_chunk && !i_stk_valid)) begin
          // Either way a repack may make room, so the segment becomes a candidate
          o_bop.kind = BOP_PARK;
          o_rc_write = 1'b1;
        end else begin
          o_bop.kind             = BOP_WRITE;
          o_mask_mode            = MASK_BURST;
          o_mask_sburst          = tail_pos[OFFSET_W-1:3];
          o_bop.gran             = tail_pos[2:0];
          next_desc.code[line]   = i_req.code;
          next_desc.offset[line] = tail_pos[OFFSET_W-1:0];
          next_desc.poison[line] = 1'b0;
          next_desc.tail         = tail_pos + TAIL_W'(new_size);
          if (tail_new_chunk) begin
            next_desc.chunk[tail_chunk] = i_stk_chunk;
            o_stk_pop                   = 1'b1;
          end
          o_bop.burst  = {tail_burst_chunk, tail_pos[5:3]};
          o_bop.sburst = tail_pos[OFFSET_W-1:3];
          o_changed   = 1'b1;
        end
      end

      // Scrub rewrite on the reserved slot. The scrubber found the burst in
      // the descriptor as stored, so the segment may have released its chunk
      // since. Chunk 0 would then address the start of DRAM, where the
      // descriptor table or the free stack can lie, so that fix-up is dropped.
      OP_SCRUB_FIX: begin
        o_bop_valid   = chunk_used[scrub_bidx[BIDX_W-1:BIDX_W-2]];
        o_bop.kind    = BOP_SCRUB;
        o_bop.burst   = {i_desc.chunk[scrub_bidx[BIDX_W-1:BIDX_W-2]], scrub_bidx[2:0]};
        o_bop.sburst  = SBURST_W'(scrub_bidx);
        o_bop.gran    = '0;
        o_bop.size    = GRAN_W'(GRANULES);
        o_mask_mode   = MASK_WHOLE;
        o_mask_sburst = SBURST_W'(scrub_bidx);
      end

      // Deallocate
      OP_DEALLOC: begin
        o_changed = 1'b1;
        all_zero  = 1'b1;
      end

      default: begin
      end
    endcase

    // Empty segment returns every chunk
    if (all_zero) begin
      o_free_mask = chunk_used;
      next_desc   = '0;
    end
  end

  assign o_desc = next_desc;

endmodule
