// ============================================================================
// mcc_chunk_check.sv : free-chunk conservation checker for the stack
// ============================================================================

module mcc_chunk_check #(
  parameter int  DEPTH   = 64,
  parameter int  BLOCK   = 16,
  parameter int  CHUNK_W = 28,
  parameter int  COUNT_W = 28,
  localparam int DEPTH_W = $clog2(DEPTH + 1)
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_clear,
  input  logic                          i_pop,
  input  logic [CHUNK_W-1:0]            i_top_chunk,
  input  logic                          i_push,
  input  logic [CHUNK_W-1:0]            i_push_chunk,
  input  logic                          i_set_blocks,
  input  logic [COUNT_W-1:0]            i_blocks,
  input  logic                          i_xfer_valid,
  input  logic                          i_xfer_ready,
  input  logic                          i_xfer_write,
  input  logic [COUNT_W-1:0]            i_xfer_block,
  input  logic [BLOCK-1:0][CHUNK_W-1:0] i_xfer_data,
  input  logic                          i_land,
  input  logic [BLOCK-1:0][CHUNK_W-1:0] i_land_data,
  input  logic [DEPTH_W-1:0]            i_depth,
  input  logic [COUNT_W-1:0]            i_held_blocks,
  input  logic                          i_refill_pending
);

  // ==========================================================================
  // Free chunks seen by the checker
  // ==========================================================================

  // Blocks written at init are never pushed, so their chunks join the free
  // set when they are refilled; until then they are counted as unseen.
  bit                            free_q  [logic [CHUNK_W-1:0]];
  logic [BLOCK-1:0][CHUNK_W-1:0] dram_q  [logic [COUNT_W-1:0]];
  longint                        free_count_r;
  longint                        unseen_r;
  logic                          pop_free_r;
  logic                          push_fresh_r;
  logic                          land_match_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      free_q.delete();
      dram_q.delete();
      free_count_r <= 0;
      unseen_r     <= 0;
      pop_free_r   <= 1'b1;
      push_fresh_r <= 1'b1;
      land_match_r <= 1'b1;
    end else begin
      logic pop_free;
      logic push_fresh;
      logic land_match;
      longint unseen;

      pop_free   = 1'b1;
      push_fresh = 1'b1;
      land_match = 1'b1;
      unseen     = unseen_r;

      // Pop, then push
      if (i_pop) begin
        pop_free = free_q.exists(i_top_chunk);
        free_q.delete(i_top_chunk);
      end
      if (i_push) begin
        push_fresh = !free_q.exists(i_push_chunk) && (i_push_chunk != '0);
        free_q[i_push_chunk] = 1'b1;
      end

      // Spill written, refill landed
      if (i_xfer_valid && i_xfer_ready && i_xfer_write) begin
        dram_q[i_xfer_block] = i_xfer_data;
      end
      if (i_land) begin
        if (dram_q.exists(i_xfer_block)) begin
          land_match = (i_land_data == dram_q[i_xfer_block]);
          dram_q.delete(i_xfer_block);
        end else begin
          land_match = (unseen > 0);
          unseen     = unseen - 1;
          for (int j = 0; j < BLOCK; j++) begin
            if (free_q.exists(i_land_data[j]) || i_land_data[j] == '0) begin
              land_match = 1'b0;
            end
            free_q[i_land_data[j]] = 1'b1;
          end
        end
      end

      if (i_set_blocks) begin
        dram_q.delete();
        unseen = longint'(i_blocks);
      end

      free_count_r <= longint'(free_q.num());
      unseen_r     <= unseen;
      pop_free_r   <= pop_free;
      push_fresh_r <= push_fresh;
      land_match_r <= land_match;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic conserved;

  assign conserved = (free_count_r + longint'(BLOCK) * unseen_r
                      == longint'(i_depth)
                         + longint'(BLOCK) * (longint'(i_held_blocks) + longint'(i_refill_pending)));

  a_conserved : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    conserved)
  else $error("mcc_chunk_check: %0d free chunks held, stack counts %0d",
              free_count_r + longint'(BLOCK) * unseen_r,
              longint'(i_depth) + longint'(BLOCK) * (longint'(i_held_blocks)
                                                     + longint'(i_refill_pending)));

  a_pop_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_free_r)
  else $error("mcc_chunk_check: a chunk popped that was not free");

  a_push_fresh : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_fresh_r)
  else $error("mcc_chunk_check: a chunk pushed that was already free");

  a_land_match : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    land_match_r)
  else $error("mcc_chunk_check: a refilled block differs from its spill");

endmodule
