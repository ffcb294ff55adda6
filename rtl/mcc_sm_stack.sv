// ============================================================================
// mcc_sm_stack.sv : on-chip free-chunk stack with DRAM spill
// ============================================================================

module mcc_sm_stack #(
  parameter int DEPTH   = 64,
  parameter int BLOCK   = 16,
  parameter int LOW     = 16,
  parameter int HIGH    = 48,
  parameter int CHUNK_W = 28,
  parameter int COUNT_W = 28,
  localparam int DEPTH_W = $clog2(DEPTH + 1)
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_clear,
  input  logic                          i_xfer_en,

  // Offered chunks, registered; a pop takes the first
  output logic                          o_top_valid,
  output logic [CHUNK_W-1:0]            o_top_chunk,
  output logic                          o_next_valid,
  output logic [CHUNK_W-1:0]            o_next_chunk,
  input  logic                          i_pop,

  // Pushes
  input  logic                          i_push_valid,
  output logic                          o_push_ready,
  input  logic [CHUNK_W-1:0]            i_push_chunk,

  // Blocks already in DRAM after init
  input  logic                          i_set_blocks,
  input  logic [COUNT_W-1:0]            i_blocks,

  // Spill and refill requests, one in flight
  output logic                          o_xfer_valid,
  input  logic                          i_xfer_ready,
  output logic                          o_xfer_write,
  output logic [COUNT_W-1:0]            o_xfer_block,
  output logic [BLOCK-1:0][CHUNK_W-1:0] o_xfer_data,
  input  logic                          i_xfer_done,
  input  logic                          i_xfer_error,
  input  logic [BLOCK-1:0][CHUNK_W-1:0] i_xfer_data,

  // Counts
  output logic                          o_empty,
  output logic [DEPTH_W-1:0]            o_depth,
  output logic [1:0]                    o_offered,
  output logic [COUNT_W-1:0]            o_blocks,
  output logic                          o_refill_pending,
  output logic                          o_xfer_busy
);

  localparam int IDX_W  = $clog2(DEPTH);
  localparam int BLOCKS = DEPTH / BLOCK;
  localparam int BLK_W  = $clog2(BLOCKS);
  localparam int OFF_W  = $clog2(BLOCK);

  // ==========================================================================
  // Storage and pointers
  // ==========================================================================

  // The on-chip entries form a ring. Pushes and pops move the top one entry
  // at a time; spills and refills move the bottom one aligned block at a time.
  logic [CHUNK_W-1:0] mem_r [DEPTH];
  logic [IDX_W-1:0]   top_r;
  logic [BLK_W-1:0]   bottom_r;
  logic [DEPTH_W-1:0] depth_r;
  logic [COUNT_W-1:0] blocks_r;
  logic               busy_r;
  logic               refill_r;

  logic                          xfer_valid_r;
  logic                          xfer_write_r;
  logic [COUNT_W-1:0]            xfer_block_r;
  logic [BLOCK-1:0][CHUNK_W-1:0] xfer_data_r;

  logic             pop;
  logic             take;
  logic             push;
  logic             spill_start;
  logic             refill_start;
  logic             land;
  logic             land_ok;
  logic [IDX_W-1:0] push_idx;
  logic [BLK_W-1:0] land_blk;

  // ==========================================================================
  // Offer registers
  // ==========================================================================

  // Two chunks wait in registers above the ring, so that a consumer that
  // registers its pop can take the second one in the cycle after a take.
  // A taken offer is refilled from the ring top in the same cycle.
  logic [1:0]         offer_valid_r;
  logic [CHUNK_W-1:0] offer_chunk_r [2];
  logic [1:0]         offer_kept;
  logic [CHUNK_W-1:0] kept_chunk;
  logic [CHUNK_W-1:0] ring_top;

  assign take       = i_pop && offer_valid_r[0];
  assign offer_kept = take ? {1'b0, offer_valid_r[1]} : offer_valid_r;
  assign kept_chunk = take ? offer_chunk_r[1] : offer_chunk_r[0];
  assign ring_top   = mem_r[top_r];
  assign pop        = !i_clear && (depth_r != '0) && !offer_kept[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      offer_valid_r <= '0;
    end else begin
      offer_valid_r <= {offer_kept[1] || (offer_kept[0] && pop), offer_kept[0] || pop};
    end
  end

  always_ff @(posedge i_clk) begin
    offer_chunk_r[0] <= offer_kept[0] ? kept_chunk : ring_top;
    if (pop) begin
      offer_chunk_r[1] <= ring_top;
    end
  end

  assign o_top_valid  = offer_valid_r[0];
  assign o_top_chunk  = offer_chunk_r[0];
  assign o_next_valid = offer_valid_r[1];
  assign o_next_chunk = offer_chunk_r[1];
  assign o_offered    = 2'(offer_valid_r[0]) + 2'(offer_valid_r[1]);

  // Pushes stop short of the room a pending refill will need
  assign o_push_ready = !i_clear
                        && ((depth_r + (refill_r ? DEPTH_W'(BLOCK) : '0)) < DEPTH_W'(DEPTH));
  assign push         = i_push_valid && o_push_ready;
  assign push_idx     = pop ? top_r : top_r + 1'b1;

  assign spill_start  = i_xfer_en && !i_clear && !busy_r && (depth_r > DEPTH_W'(HIGH));
  assign refill_start = i_xfer_en && !i_clear && !busy_r && (depth_r < DEPTH_W'(LOW))
                        && (blocks_r != '0);
  assign land         = i_xfer_done && busy_r && !i_clear;
  assign land_ok      = land && refill_r && !i_xfer_error;
  assign land_blk     = bottom_r - 1'b1;

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      top_r        <= IDX_W'(DEPTH - 1);
      bottom_r     <= '0;
      depth_r      <= '0;
      blocks_r     <= '0;
      busy_r       <= 1'b0;
      refill_r     <= 1'b0;
      xfer_valid_r <= 1'b0;
      xfer_write_r <= 1'b0;
    end else begin
      top_r   <= top_r + IDX_W'(push && !pop) - IDX_W'(pop && !push);
      depth_r <= depth_r + DEPTH_W'(push) - DEPTH_W'(pop)
                 + (land_ok ? DEPTH_W'(BLOCK) : '0) - (spill_start ? DEPTH_W'(BLOCK) : '0);

      if (spill_start) begin
        bottom_r <= bottom_r + 1'b1;
      end else if (land_ok) begin
        bottom_r <= land_blk;
      end

      // A refill that failed puts its block back so that it is read again
      if (i_set_blocks) begin
        blocks_r <= i_blocks;
      end else begin
        blocks_r <= blocks_r + COUNT_W'(spill_start) - COUNT_W'(refill_start)
                    + COUNT_W'(land && refill_r && i_xfer_error);
      end

      if (spill_start || refill_start) begin
        busy_r       <= 1'b1;
        refill_r     <= refill_start;
        xfer_valid_r <= 1'b1;
        xfer_write_r <= spill_start;
      end else begin
        if (land) begin
          busy_r   <= 1'b0;
          refill_r <= 1'b0;
        end
        if (i_xfer_ready) begin
          xfer_valid_r <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Entries and transfer data
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (spill_start) begin
      xfer_block_r <= blocks_r;
      for (int j = 0; j < BLOCK; j++) begin
        xfer_data_r[j] <= mem_r[{bottom_r, OFF_W'(j)}];
      end
    end else if (refill_start) begin
      xfer_block_r <= blocks_r - 1'b1;
    end

    if (land_ok) begin
      for (int j = 0; j < BLOCK; j++) begin
        mem_r[{land_blk, OFF_W'(j)}] <= i_xfer_data[j];
      end
    end
    if (push) begin
      mem_r[push_idx] <= i_push_chunk;
    end
  end

  assign o_xfer_valid     = xfer_valid_r;
  assign o_xfer_write     = xfer_write_r;
  assign o_xfer_block     = xfer_block_r;
  assign o_xfer_data      = xfer_data_r;

  assign o_empty          = (depth_r == '0) && (blocks_r == '0) && !refill_r && !offer_valid_r[0];
  assign o_depth          = depth_r;
  assign o_blocks         = blocks_r;
  assign o_refill_pending = refill_r;
  assign o_xfer_busy      = busy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The transfer in flight agrees with the block count: a spill wrote the
  // top DRAM block, and a refill reads the block just above the count
`ifndef SYNTHESIS
  `define MCC_SM_STACK_INVARIANTS
`endif
`ifdef FORMAL
  `define MCC_SM_STACK_INVARIANTS
`endif

`ifdef MCC_SM_STACK_INVARIANTS
  logic xfer_kind_ok;

  assign xfer_kind_ok = (!refill_r || busy_r)
                        && (!xfer_valid_r || xfer_write_r == !refill_r)
                        && (!busy_r || refill_r || blocks_r != '0)
                        && (!xfer_valid_r
                            || xfer_block_r == (refill_r ? blocks_r : blocks_r - 1'b1));
`endif

`ifndef SYNTHESIS
  initial begin
    assert ((BLOCK & (BLOCK - 1)) == 0 && (BLOCKS & (BLOCKS - 1)) == 0 && BLOCKS >= 2)
    else $error("mcc_sm_stack: BLOCK and DEPTH / BLOCK must be powers of two");
    assert (HIGH >= BLOCK && LOW + 2 * BLOCK <= DEPTH && HIGH < DEPTH)
    else $error("mcc_sm_stack: thresholds leave no room for a block");
  end

  a_depth_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    depth_r <= DEPTH_W'(DEPTH));

  a_room_for_refill : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refill_r |-> depth_r + DEPTH_W'(BLOCK) <= DEPTH_W'(DEPTH));

  a_pop_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_pop |-> o_top_valid);

  a_offer_packed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_next_valid |-> o_top_valid);

  // The two offers are distinct chunks and never the chunk 0
  a_offer_distinct : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_next_valid |-> o_next_chunk != o_top_chunk);

  a_offer_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_top_valid |-> o_top_chunk != '0) and (o_next_valid |-> o_next_chunk != '0));

  // A refilled offer holds the ring top of the cycle before
  a_offer_from_top : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    pop |=> (offer_valid_r[1] ? offer_chunk_r[1] : offer_chunk_r[0]) == $past(ring_top));

  a_top_position : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    top_r == IDX_W'(int'({bottom_r, OFF_W'(0)}) + int'(depth_r) - 1));

  a_xfer_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_xfer_valid && !i_xfer_ready |=> o_xfer_valid && $stable(o_xfer_write)
                                      && $stable(o_xfer_block) && $stable(o_xfer_data));

  a_xfer_one : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xfer_valid |-> busy_r);

  a_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_xfer_done |-> busy_r && !o_xfer_valid);

  // Init clears the stack only once no transfer is in flight, so no
  // response of a cleared transfer returns
  a_clear_no_xfer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> !busy_r);

  a_no_zero_push : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> i_push_chunk != '0);

  a_xfer_kind : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    xfer_kind_ok);

  // Pushing a chunk already on chip means it is owned twice
  always @(posedge i_clk) begin
    if (i_rst_n && push) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (IDX_W'(k - {bottom_r, OFF_W'(0)}) < IDX_W'(depth_r) || depth_r == DEPTH_W'(DEPTH)) begin
          if (!(pop && IDX_W'(k) == top_r)) begin
            a_push_unique : assert (mem_r[k] != i_push_chunk)
            else $error("mcc_sm_stack: chunk %0h pushed while on chip", i_push_chunk);
          end
        end
      end
      for (int o = 0; o < 2; o++) begin
        if (offer_valid_r[o] && !(take && o == 0)) begin
          a_push_not_offered : assert (offer_chunk_r[o] != i_push_chunk)
          else $error("mcc_sm_stack: chunk %0h pushed while on offer", i_push_chunk);
        end
      end
    end
  end
`endif

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (depth_r <= DEPTH_W'(DEPTH));
      assert (!refill_r || depth_r + DEPTH_W'(BLOCK) <= DEPTH_W'(DEPTH));
      assert (top_r == IDX_W'({bottom_r, OFF_W'(0)} + IDX_W'(depth_r) - 1'b1));
      assert (!xfer_valid_r || busy_r);
      assert (xfer_kind_ok);
      assert (!offer_valid_r[1] || offer_valid_r[0]);
    end
  end
`endif
`undef MCC_SM_STACK_INVARIANTS

endmodule
