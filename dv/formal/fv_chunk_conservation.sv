// ============================================================================
// fv_chunk_conservation.sv : free-chunk stack conservation harness
// ============================================================================

// The stack runs at a small size against a modelled DRAM stack and an
// abstract allocator that hands chunks to two segments and frees them again.
// Every input of this module is left free in the proof and driven at random
// in simulation.
module fv_chunk_conservation #(
  parameter int CHUNKS  = 12,
  parameter int CHUNK_W = 4,
  parameter int DEPTH   = 8,
  parameter int BLOCK   = 2,
  parameter int LOW     = 2,
  parameter int HIGH    = 4,
  parameter int COUNT_W = 3,
  localparam int DEPTH_W = $clog2(DEPTH + 1),
  localparam int BLOCKS  = CHUNKS / BLOCK
) (
  input  logic               i_clk,
  input  logic               i_pop,
  input  logic               i_pop_seg,
  input  logic               i_push,
  input  logic [CHUNK_W-1:0] i_push_chunk,
  input  logic               i_xfer_ready,
  input  logic               i_respond,
  input  logic               i_refill_error
);

  localparam int IDX_W = $clog2(DEPTH);
  localparam int OFF_W = $clog2(BLOCK);

  typedef enum logic [1:0] {
    OWN_STACK,
    OWN_HAND,
    OWN_SEG0,
    OWN_SEG1
  } owner_e;

  // ==========================================================================
  // Reset for the first two cycles
  // ==========================================================================

  // The proof has no reset input, so this counter starts from its
  // declared value and holds the stack in reset for two cycles
  // verilator lint_off PROCASSINIT
  logic [1:0] started_r = 2'b00;
  // verilator lint_on PROCASSINIT
  logic       rst_n;

  always @(posedge i_clk) begin
    started_r <= {started_r[0], 1'b1};
  end

  assign rst_n = started_r[1];

  // ==========================================================================
  // Stack under test
  // ==========================================================================

  logic                          top_valid;
  logic [CHUNK_W-1:0]            top_chunk;
  logic                          next_valid;
  logic [CHUNK_W-1:0]            next_chunk;
  logic [1:0]                    offered;
  logic                          pop;
  logic                          push_valid;
  logic                          push_ready;
  logic                          xfer_valid;
  logic                          xfer_write;
  logic [COUNT_W-1:0]            xfer_block;
  logic [BLOCK-1:0][CHUNK_W-1:0] xfer_data;
  logic                          xfer_done;
  logic                          xfer_error;
  logic [BLOCK-1:0][CHUNK_W-1:0] xfer_rdata;
  logic                          empty;
  logic [DEPTH_W-1:0]            depth;
  logic [COUNT_W-1:0]            blocks;
  logic                          refill_pending;

  mcc_sm_stack #(
    .DEPTH   (DEPTH),
    .BLOCK   (BLOCK),
    .LOW     (LOW),
    .HIGH    (HIGH),
    .CHUNK_W (CHUNK_W),
    .COUNT_W (COUNT_W)
  ) u_stack (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_clear          (1'b0),
    .i_xfer_en        (1'b1),
    .o_top_valid      (top_valid),
    .o_top_chunk      (top_chunk),
    .o_next_valid     (next_valid),
    .o_next_chunk     (next_chunk),
    .i_pop            (pop),
    .i_push_valid     (push_valid),
    .o_push_ready     (push_ready),
    .i_push_chunk     (i_push_chunk),
    .i_set_blocks     (1'b0),
    .i_blocks         ('0),
    .o_xfer_valid     (xfer_valid),
    .i_xfer_ready     (i_xfer_ready),
    .o_xfer_write     (xfer_write),
    .o_xfer_block     (xfer_block),
    .o_xfer_data      (xfer_data),
    .i_xfer_done      (xfer_done),
    .i_xfer_error     (xfer_error),
    .i_xfer_data      (xfer_rdata),
    .o_empty          (empty),
    .o_depth          (depth),
    .o_offered        (offered),
    .o_blocks         (blocks),
    .o_refill_pending (refill_pending),
    .o_xfer_busy      ()
  );

  // ==========================================================================
  // Abstract allocator
  // ==========================================================================

  // Chunks 1 to CHUNKS start in hand and are pushed like an init fill; a
  // popped chunk goes to a segment, and any chunk not on the stack may be
  // freed back to it.
  owner_e owner_r [CHUNKS + 1];
  logic   push_legal;

  assign pop        = i_pop && top_valid;
  assign push_legal = (i_push_chunk >= CHUNK_W'(1)) && (i_push_chunk <= CHUNK_W'(CHUNKS))
                      && (owner_r[i_push_chunk] != OWN_STACK);
  assign push_valid = i_push && push_legal;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      for (int c = 0; c <= CHUNKS; c++) begin
        owner_r[c] <= OWN_HAND;
      end
    end else begin
      if (pop) begin
        owner_r[top_chunk] <= i_pop_seg ? OWN_SEG1 : OWN_SEG0;
      end
      if (push_valid && push_ready) begin
        owner_r[i_push_chunk] <= OWN_STACK;
      end
    end
  end

  // ==========================================================================
  // DRAM stack model
  // ==========================================================================

  logic [BLOCK-1:0][CHUNK_W-1:0] dram_r [BLOCKS];
  logic                          pend_r;
  logic                          pend_write_r;
  logic [COUNT_W-1:0]            pend_block_r;

  assign xfer_done  = pend_r && i_respond;
  assign xfer_error = !pend_write_r && i_refill_error;
  assign xfer_rdata = dram_r[pend_block_r[$clog2(BLOCKS)-1:0]];

  always @(posedge i_clk) begin
    if (!rst_n) begin
      pend_r <= 1'b0;
    end else begin
      if (xfer_valid && i_xfer_ready) begin
        pend_r       <= 1'b1;
        pend_write_r <= xfer_write;
        pend_block_r <= xfer_block;
        if (xfer_write) begin
          dram_r[xfer_block[$clog2(BLOCKS)-1:0]] <= xfer_data;
        end
      end else if (xfer_done) begin
        pend_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Where every chunk is
  // ==========================================================================

  // Every place a free chunk can be: on offer, on chip, in the DRAM stack,
  // or in a spill that has not been sent yet. A refill in flight still
  // counts its DRAM block.
  localparam int PLACES = DEPTH + BLOCKS * BLOCK + BLOCK + 2;
  localparam int SUM_W  = 8;

  logic [PLACES-1:0]  place_valid;
  logic [CHUNK_W-1:0] place_chunk [PLACES];
  logic               spill_unsent;
  logic [IDX_W-1:0]   base;
  logic [SUM_W-1:0]   free_count;
  logic [SUM_W-1:0]   stack_owned;

  assign spill_unsent = xfer_valid && xfer_write;
  assign base         = {u_stack.bottom_r, OFF_W'(0)};

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      place_valid[k] = (IDX_W'(IDX_W'(k) - base) < IDX_W'(depth)) || (depth == DEPTH_W'(DEPTH));
      place_chunk[k] = u_stack.mem_r[k];
    end
    for (int b = 0; b < BLOCKS; b++) begin
      for (int j = 0; j < BLOCK; j++) begin
        place_valid[DEPTH+b*BLOCK+j] = (COUNT_W'(b) < blocks
                                        && !(spill_unsent && COUNT_W'(b) == xfer_block))
                                       || (refill_pending && COUNT_W'(b) == blocks);
        place_chunk[DEPTH+b*BLOCK+j] = dram_r[b][j];
      end
    end
    for (int j = 0; j < BLOCK; j++) begin
      place_valid[DEPTH+BLOCKS*BLOCK+j] = spill_unsent;
      place_chunk[DEPTH+BLOCKS*BLOCK+j] = xfer_data[j];
    end
    place_valid[PLACES-2] = top_valid;
    place_chunk[PLACES-2] = top_chunk;
    place_valid[PLACES-1] = next_valid;
    place_chunk[PLACES-1] = next_chunk;
  end

  always_comb begin
    stack_owned = '0;
    for (int c = 1; c <= CHUNKS; c++) begin
      stack_owned += SUM_W'(owner_r[c] == OWN_STACK);
    end
    free_count = SUM_W'(depth) + SUM_W'(offered) + SUM_W'(BLOCK) * (SUM_W'(blocks) + SUM_W'(refill_pending));
  end

  logic conserved;
  logic all_owned;
  logic distinct;
  logic pop_owned;

  // Places hold only chunks the allocator left with the stack
  always_comb begin
    all_owned = 1'b1;
    for (int p = 0; p < PLACES; p++) begin
      if (place_valid[p] && (place_chunk[p] == '0 || place_chunk[p] > CHUNK_W'(CHUNKS)
                             || owner_r[place_chunk[p]] != OWN_STACK)) begin
        all_owned = 1'b0;
      end
    end
  end

  // No chunk is held in two places
  always_comb begin
    distinct = 1'b1;
    for (int p = 0; p < PLACES; p++) begin
      for (int q = p + 1; q < PLACES; q++) begin
        if (place_valid[p] && place_valid[q] && place_chunk[p] == place_chunk[q]) begin
          distinct = 1'b0;
        end
      end
    end
  end

  // Free plus allocated (in a segment or in hand) is the total; with the two
  // checks above every free chunk is then held exactly once
  assign conserved = (free_count == stack_owned);
  assign pop_owned = !pop || (owner_r[top_chunk] == OWN_STACK && top_chunk != '0);

  // The one transfer in flight matches the DRAM model's view of it
  logic transfer_ok;

  assign transfer_ok = (pend_r == (u_stack.busy_r && !xfer_valid))
                       && (!pend_r || pend_write_r == !refill_pending)
                       && (!pend_r || pend_block_r == (refill_pending ? blocks : blocks - 1'b1));

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Reach: a spill written back, then a refill of it landing on chip
  logic spilled_r;
  logic refill_landed;

  assign refill_landed = xfer_done && refill_pending && !xfer_error;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      spilled_r <= 1'b0;
    end else if (xfer_done && pend_write_r) begin
      spilled_r <= 1'b1;
    end
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (rst_n) begin
      cover (xfer_done && pend_write_r);
      cover (spilled_r && refill_landed);
      assert (conserved);
      assert (all_owned);
      assert (distinct);
      assert (pop_owned);
      assert (transfer_ok);
    end
  end
`else
  a_conserved : assert property (@(posedge i_clk) disable iff (!rst_n) conserved);
  a_all_owned : assert property (@(posedge i_clk) disable iff (!rst_n) all_owned);
  a_distinct : assert property (@(posedge i_clk) disable iff (!rst_n) distinct);
  a_pop_owned : assert property (@(posedge i_clk) disable iff (!rst_n) pop_owned);
  a_transfer_ok : assert property (@(posedge i_clk) disable iff (!rst_n) transfer_ok);
`endif

  logic unused_ok;
  assign unused_ok = ^{empty, spilled_r, refill_landed};

endmodule
