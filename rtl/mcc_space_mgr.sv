// ============================================================================
// mcc_space_mgr.sv : free-chunk stack, init, deallocate and recompaction
// ============================================================================

module mcc_space_mgr
  import mcc_pkg::*;
  import mcc_sm_pkg::*;
#(
  parameter int TRACKERS = 128
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [AGE_W-1:0]        i_now,
  input  cfg_t                    i_cfg,
  input  logic                    i_init,
  input  logic                    i_init_idle,      // nothing of a request in flight in the pipeline
  output logic                    o_init_hold,      // no new operation enters the pipeline
  output logic                    o_init_clear,     // init clears the descriptor cache
  input  logic                    i_dealloc,
  input  logic                    i_dealloc_retired,
  input  logic                    i_pause,          // flush in progress

  // Offered chunks to the descriptor pipeline; the pop comes a cycle after
  // the take and removes the first
  output logic                    o_stk_valid,
  output logic [CHUNK_W-1:0]      o_stk_chunk,
  output logic                    o_stk_next_valid,
  output logic [CHUNK_W-1:0]      o_stk_next_chunk,
  input  logic                    i_stk_pop,

  // Chunks released by the descriptor pipeline
  input  logic                    i_free_valid,
  output logic                    o_free_ready,
  input  logic [CHUNK_W-1:0]      i_free_chunk,

  // Background descriptor-pipeline requests
  output logic                    o_bg_valid,
  input  logic                    i_bg_ready,
  output pipe_req_t               o_bg_req,
  output desc_t                   o_bg_desc,

  // Recompaction
  input  logic                    i_lock_valid,
  input  logic [SEG_W-1:0]        i_lock_seg,
  input  desc_t                   i_lock_desc,
  input  logic                    i_rc_valid,
  output logic                    o_rc_ready,
  input  logic [SEG_W-1:0]        i_rc_seg,
  input  logic                    i_rc_write,
  input  grow_t                   i_rc_grow,
  output logic [SEG_W-1:0]        o_seg_query,
  input  logic                    i_seg_busy,
  input  logic                    i_seg_demand,  // a host read of o_seg_query awaits its descriptor
  input  logic                    i_recomp_demand,
  input  logic [AGE_W-1:0]        i_recomp_demand_age,
  input  logic                    i_park_wait,      // host slot behind a parked write
  input  logic [AGE_W-1:0]        i_park_wait_age,
  output logic                    o_promote,        // recompaction commands in the demand class
  output logic [AGE_W-1:0]        o_promote_age,
  input  logic                    i_hole_valid,
  input  logic [SEG_W-1:0]        i_hole_seg,
  input  logic                    i_wish_valid,     // parked write whose candidate was dropped
  output logic                    o_wish_ready,
  input  logic [SEG_W-1:0]        i_wish_seg,
  output logic                    o_recomp_write,   // write recompaction of o_seg_query
  output logic                    o_unpark,
  output logic                    o_unpark_seg,     // writes parked on o_seg_query only
  output logic                    o_unpark_other,   // writes of every other segment

  // Downstream (TAG_STACK and TAG_RECOMP)
  output logic                    o_ds_valid,
  input  logic                    i_ds_ready,
  output ds_req_t                 o_ds_req,
  output logic [DS_DATA_W-1:0]    o_ds_wdata,
  input  logic                    i_rsp_valid,
  input  ds_rsp_t                 i_rsp,
  input  logic [DS_DATA_W-1:0]    i_rsp_data,

  // Status and events
  output logic                    o_init_done,
  output logic                    o_init_busy,
  output logic                    o_dealloc_busy,
  output logic                    o_recomp_busy,
  output logic                    o_stack_empty,
  output logic [6:0]              o_stack_depth,
  output logic [CHUNK_W-1:0]      o_free_chunks,
  output logic                    o_ev_init_done,
  output logic                    o_ev_dealloc_done,
  output logic                    o_ev_stack_empty,

  output logic                    o_err_valid,
  input  logic                    i_err_ready,
  output err_rec_t                o_err_rec
);


  localparam int STACK_DEPTH = 64;
  localparam int STACK_BLOCK = 16;
  localparam int STACK_LOW   = 16;
  localparam int STACK_HIGH  = 48;
  localparam int DEPTH_W     = $clog2(STACK_DEPTH + 1);
  localparam int PTR_BITS    = 32;
  localparam int OUT_W       = 16;
  localparam int DL_OPEN_W   = $clog2(DEALLOC_OPEN + 1);

  localparam logic [TAG_IDX_W-1:0] TAG_XFER = TAG_IDX_W'(0);
  localparam logic [TAG_IDX_W-1:0] TAG_INIT = TAG_IDX_W'(1);

  localparam logic [SLOT_W-1:0] SLOT_RECOMP  = SLOT_W'(TRACKERS + RSV_RECOMP);
  localparam logic [SLOT_W-1:0] SLOT_DEALLOC = SLOT_W'(TRACKERS + RSV_DEALLOC);

  // ==========================================================================
  // Response register
  // ==========================================================================

  // The response valid reaches this unit late in the cycle, after the codec
  // and the downstream arbiter, so every response is taken a cycle later.
  logic                 rsp_valid_r;
  ds_rsp_t              rsp_r;
  logic [DS_DATA_W-1:0] rsp_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r      <= i_rsp;
    rsp_data_r <= i_rsp_data;
  end

  // ==========================================================================
  // Free-chunk stack
  // ==========================================================================

  logic                                   init_done_r;
  logic                                   init_wait_r;
  logic                                   init_clear_r;
  logic                                   stk_open_r;
  logic                                   xfer_en;
  logic                                   xfer_busy;
  logic                                   stk_clear;
  logic                                   top_valid;
  logic [CHUNK_W-1:0]                     top_chunk;
  logic                                   next_valid;
  logic [CHUNK_W-1:0]                     next_chunk;
  logic [1:0]                             offered;
  logic                                   offer_left;
  logic                                   push_valid;
  logic                                   push_ready;
  logic [CHUNK_W-1:0]                     push_chunk;
  logic                                   set_blocks;
  logic [CHUNK_W-1:0]                     init_blocks_r;
  logic                                   xfer_valid;
  logic                                   xfer_ready;
  logic                                   xfer_write;
  logic [CHUNK_W-1:0]                     xfer_block;
  logic [STACK_BLOCK-1:0][CHUNK_W-1:0]    xfer_data;
  logic                                   xfer_done;
  logic [STACK_BLOCK-1:0][CHUNK_W-1:0]    xfer_rdata;
  logic                                   stk_empty;
  logic [DEPTH_W-1:0]                     stk_depth;
  logic [CHUNK_W-1:0]                     stk_blocks;
  logic                                   refill_pending;

  assign stk_clear = init_clear_r;
  assign xfer_done = rsp_valid_r && (rsp_r.tag.kind == TAG_STACK) && (rsp_r.tag.index == TAG_XFER);

  always_comb begin
    for (int j = 0; j < STACK_BLOCK; j++) begin
      xfer_rdata[j] = rsp_data_r[PTR_BITS*j+:CHUNK_W];
    end
  end

  mcc_sm_stack #(
    .DEPTH   (STACK_DEPTH),
    .BLOCK   (STACK_BLOCK),
    .LOW     (STACK_LOW),
    .HIGH    (STACK_HIGH),
    .CHUNK_W (CHUNK_W),
    .COUNT_W (CHUNK_W)
  ) u_stack (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_clear          (stk_clear),
    .i_xfer_en        (xfer_en),
    .o_top_valid      (top_valid),
    .o_top_chunk      (top_chunk),
    .o_next_valid     (next_valid),
    .o_next_chunk     (next_chunk),
    .i_pop            (i_stk_pop),
    .i_push_valid     (push_valid),
    .o_push_ready     (push_ready),
    .i_push_chunk     (push_chunk),
    .i_set_blocks     (set_blocks),
    .i_blocks         (init_blocks_r),
    .o_xfer_valid     (xfer_valid),
    .i_xfer_ready     (xfer_ready),
    .o_xfer_write     (xfer_write),
    .o_xfer_block     (xfer_block),
    .o_xfer_data      (xfer_data),
    .i_xfer_done      (xfer_done),
    .i_xfer_error     (rsp_r.bus_error),
    .i_xfer_data      (xfer_rdata),
    .o_empty          (stk_empty),
    .o_depth          (stk_depth),
    .o_offered        (offered),
    .o_blocks         (stk_blocks),
    .o_refill_pending (refill_pending),
    .o_xfer_busy      (xfer_busy)
  );

  // Chunks are on offer while init waits for the requests in flight
  assign o_stk_valid      = top_valid && stk_open_r;
  assign o_stk_chunk      = top_chunk;
  assign o_stk_next_valid = next_valid && stk_open_r;
  assign o_stk_next_chunk = next_chunk;

  // An offer the pipeline may take this cycle
  assign offer_left = i_stk_pop ? next_valid : top_valid;

  // ==========================================================================
  // Init sequencer
  // ==========================================================================

  // Init clears INIT_DONE in the cycle after the command starts, so host lines
  // formed from then on are answered NOT_INIT. Its destructive steps wait
  // (IN_DRAIN) until the descriptor cache and the tracker pool hold nothing of a
  // request in flight but parked writes, and no stack transfer or recompaction
  // runs. Chunks stay on offer and stack transfers run while it waits. Then the
  // pipeline closes (IN_HOLD) and the drain is checked again once the close has
  // settled, because an operation may have entered while the first check was on
  // its way; if one did, the pipeline opens again.
  typedef enum logic [2:0] {
    IN_IDLE,
    IN_DRAIN,
    IN_HOLD,
    IN_CLEAR,
    IN_DESC,
    IN_STACK,
    IN_FILL,
    IN_WAIT
  } init_state_e;

  localparam int HOLD_SETTLE = 3;

  init_state_e        init_state_r;
  logic [SEG_W-1:0]   desc_idx_r;
  logic [SEG_W-1:0]   init_cap_r;
  logic [BURST_ADDR_W-1:0] init_stack_r;
  logic [CHUNK_W-1:0] blk_idx_r;
  logic [CHUNK_W-1:0] next_chunk_r;
  logic [CHUNK_W:0]   fill_left_r;
  logic [OUT_W-1:0]   init_out_r;
  logic [AGE_W-1:0]   init_age_r;
  logic [BURST_ADDR_W-1:0] init_burst_r;
  logic [BURST_ADDR_W-1:0] init_burst_nxt;
  logic [AGE_W-1:0]   init_age_nxt;
  init_state_e        init_state_nxt;
  logic               init_done_nxt;
  logic [1:0]         hold_wait_r;
  logic               init_busy_r;
  logic               init_hold_r;
  logic               init_unpark_r;
  logic               drained;

  logic               init_valid;
  logic               init_ready;
  ds_req_t            init_req_nxt;
  logic [DS_DATA_W-1:0] init_wdata;
  logic               init_fire;
  logic               init_b;
  logic               fill_push;

  logic [CHUNK_W-1:0] first_chunk;
  logic [CHUNK_W:0]   total_chunks;
  logic [CHUNK_W-4:0] total_blocks;
  logic [CHUNK_W-1:0] dram_blocks;
  logic [CHUNK_W:0]   fill_count;
  logic [CHUNK_W-1:0] first_chunk_r;
  logic [CHUNK_W-1:0] dram_blocks_r;
  logic [CHUNK_W:0]   fill_count_r;

  // Chunk 0 means no chunk and is never handed out. All but the last two
  // whole blocks and the odd remainder go to DRAM; the rest fills the chip.
  assign first_chunk  = (i_cfg.chunk_first == '0) ? CHUNK_W'(1) : i_cfg.chunk_first;
  assign total_chunks = (i_cfg.chunk_last >= first_chunk)
                        ? ({1'b0, i_cfg.chunk_last} - {1'b0, first_chunk} + 1'b1) : '0;
  assign total_blocks = total_chunks[CHUNK_W:4];
  assign dram_blocks  = (total_blocks > 2) ? CHUNK_W'(total_blocks - 2'd2) : '0;
  assign fill_count   = total_chunks - {1'b0, dram_blocks[CHUNK_W-5:0], 4'b0000};

  // The layout terms are added up a cycle ahead of the start. Only the CTRL
  // write that starts init is taken in the cycle before it, so the terms
  // then hold the registers of the start cycle.
  always_ff @(posedge i_clk) begin
    first_chunk_r <= first_chunk;
    dram_blocks_r <= dram_blocks;
    fill_count_r  <= fill_count;
  end

  // Whether descriptors or stack blocks are left to write, kept in flags
  // that follow the counters, so that the downstream offer and its select
  // start from registers
  logic desc_more_r;
  logic blk_more_r;
  logic desc_more_nxt;
  logic blk_more_nxt;
  logic init_valid_nxt;
  logic init_valid_r;

  always_comb begin
    desc_more_nxt = desc_more_r;
    blk_more_nxt  = blk_more_r;
    if (i_init) begin
      desc_more_nxt = (i_cfg.capacity != '0);
      blk_more_nxt  = (dram_blocks_r != '0);
    end else if (init_fire && init_state_r == IN_DESC) begin
      desc_more_nxt = (desc_idx_r + 1'b1 != init_cap_r);
    end else if (init_fire && init_state_r == IN_STACK) begin
      blk_more_nxt = (blk_idx_r + 1'b1 != init_blocks_r);
    end
  end

  // Init runs on the layout of the cycle it starts, so a layout register
  // written while it runs cannot move it outside the three regions. The
  // offer is formed a cycle ahead, for the downstream select.
  assign init_valid_nxt = (init_state_nxt == IN_DESC && desc_more_nxt)
                          || (init_state_nxt == IN_STACK && blk_more_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_more_r  <= 1'b0;
      blk_more_r   <= 1'b0;
      init_valid_r <= 1'b0;
    end else begin
      desc_more_r  <= desc_more_nxt;
      blk_more_r   <= blk_more_nxt;
      init_valid_r <= init_valid_nxt;
    end
  end

  assign init_valid = init_valid_r;
  assign init_fire  = init_valid && init_ready;
  assign init_b     = rsp_valid_r && rsp_r.write && (rsp_r.tag.kind == TAG_STACK)
                      && (rsp_r.tag.index == TAG_INIT);
  assign fill_push  = (init_state_r == IN_FILL) && (fill_left_r != '0);
  assign set_blocks = (init_state_r == IN_STACK) && (blk_idx_r == init_blocks_r);

  always_comb begin
    init_burst_nxt = init_burst_r;
    if (i_init) begin
      init_burst_nxt = i_cfg.desc_base;
    end else if (init_fire && (init_state_r == IN_DESC || init_state_r == IN_STACK)) begin
      init_burst_nxt = init_burst_r + 1'b1;
    end else if (init_state_r == IN_DESC && desc_idx_r == init_cap_r) begin
      init_burst_nxt = init_stack_r;
    end
  end

  // Request of the next cycle, for the downstream port's register
  always_comb begin
    init_req_nxt            = '0;
    init_req_nxt.write      = 1'b1;
    init_req_nxt.tag.kind   = TAG_STACK;
    init_req_nxt.tag.index  = TAG_INIT;
    init_req_nxt.background = 1'b0;
    init_req_nxt.burst      = init_burst_nxt;
  end

  always_comb begin
    init_wdata = '0;
    if (init_state_r == IN_STACK) begin
      for (int j = 0; j < STACK_BLOCK; j++) begin
        init_wdata[PTR_BITS*j+:PTR_BITS] = PTR_BITS'(next_chunk_r + CHUNK_W'(j));
      end
    end
  end

  // Drained: the descriptor cache and tracker pool report nothing in flight,
  // registered, and no stack transfer or recompaction runs
  assign drained = i_init_idle && !xfer_busy && !o_recomp_busy;

  always_comb begin
    init_state_nxt = init_state_r;
    init_done_nxt  = init_done_r;
    if (i_init) begin
      init_state_nxt = IN_DRAIN;
      init_done_nxt  = 1'b0;
    end else begin
      case (init_state_r)
        IN_IDLE: init_state_nxt = IN_IDLE;
        IN_DRAIN: begin
          if (drained) begin
            init_state_nxt = IN_HOLD;
          end
        end
        IN_HOLD: begin
          if (hold_wait_r == 2'(HOLD_SETTLE)) begin
            init_state_nxt = drained ? IN_CLEAR : IN_DRAIN;
          end
        end
        IN_CLEAR: init_state_nxt = IN_DESC;
        IN_DESC: begin
          if (!init_fire && desc_idx_r == init_cap_r) begin
            init_state_nxt = IN_STACK;
          end
        end
        IN_STACK: begin
          if (!init_fire && set_blocks) begin
            init_state_nxt = IN_FILL;
          end
        end
        IN_FILL: begin
          if (fill_left_r == '0) begin
            init_state_nxt = IN_WAIT;
          end
        end
        IN_WAIT: begin
          if (init_out_r == '0) begin
            init_state_nxt = IN_IDLE;
            init_done_nxt  = 1'b1;
          end
        end
        default: init_state_nxt = IN_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_state_r  <= IN_IDLE;
      init_done_r   <= 1'b0;
      init_wait_r   <= 1'b0;
      init_busy_r   <= 1'b0;
      init_hold_r   <= 1'b0;
      init_clear_r  <= 1'b0;
      init_unpark_r <= 1'b0;
      stk_open_r    <= 1'b0;
      hold_wait_r   <= '0;
      init_out_r    <= '0;
      desc_idx_r    <= '0;
      blk_idx_r     <= '0;
      fill_left_r   <= '0;
    end else begin
      init_state_r  <= init_state_nxt;
      init_done_r   <= init_done_nxt;
      init_wait_r   <= (init_state_nxt == IN_DRAIN) || (init_state_nxt == IN_HOLD);
      init_busy_r   <= (init_state_nxt != IN_IDLE);
      init_hold_r   <= (init_state_nxt != IN_IDLE) && (init_state_nxt != IN_DRAIN);
      init_clear_r  <= (init_state_nxt == IN_CLEAR);
      init_unpark_r <= o_ev_init_done;
      stk_open_r    <= init_done_nxt || (init_state_nxt == IN_DRAIN)
                       || (init_state_nxt == IN_HOLD);
      hold_wait_r   <= (init_state_r == IN_HOLD && hold_wait_r != 2'(HOLD_SETTLE))
                       ? hold_wait_r + 1'b1 : '0;
      init_out_r    <= init_out_r + OUT_W'(init_fire) - OUT_W'(init_b);
      init_burst_r  <= init_burst_nxt;

      if (i_init) begin
        desc_idx_r    <= '0;
        blk_idx_r     <= '0;
        next_chunk_r  <= first_chunk_r;
        init_blocks_r <= dram_blocks_r;
        fill_left_r   <= fill_count_r;
        init_cap_r    <= i_cfg.capacity;
        init_stack_r  <= i_cfg.stack_base;
      end else begin
        case (init_state_r)
          IN_DESC: begin
            if (init_fire) begin
              desc_idx_r   <= desc_idx_r + 1'b1;
            end
          end
          IN_STACK: begin
            if (init_fire) begin
              blk_idx_r    <= blk_idx_r + 1'b1;
              next_chunk_r <= next_chunk_r + CHUNK_W'(STACK_BLOCK);
            end
          end
          IN_FILL: begin
            if (fill_left_r != '0 && push_ready) begin
              next_chunk_r <= next_chunk_r + 1'b1;
              fill_left_r  <= fill_left_r - 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Stack transfers run while init waits, so that pushes and pops of the
  // requests in flight find room and chunks
  assign xfer_en = init_done_r || (init_state_r == IN_DRAIN);

  // Stamp of the running init, kept from wrapping
  assign init_age_nxt = init_clear_r ? i_now : age_keep(i_now, init_age_r);

  always_ff @(posedge i_clk) begin
    init_age_r <= init_age_nxt;
  end

  assign o_init_done    = init_done_r;
  assign o_init_busy    = init_busy_r;
  assign o_init_hold    = init_hold_r;
  assign o_init_clear   = init_clear_r;

  // ==========================================================================
  // Recompaction
  // ==========================================================================

  logic                 cand_valid;
  logic                 cand_ready;
  logic [SEG_W-1:0]     cand_seg;
  logic                 cand_write;
  grow_set_t            cand_grow;
  logic                 cand_merge_valid;
  grow_set_t            cand_merge_grow;
  logic                 cand_write_wait;
  logic                 cand_force;
  logic                 rc_retry;
  logic                 rc_retry_wait;
  logic                 rc_done;
  logic [SEG_W-1:0]     rc_seg;

  mcc_sm_cand u_cand (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (init_clear_r),
    .i_threshold_en (i_cfg.recomp_en),
    .i_capacity     (i_cfg.capacity),
    .i_rc_valid     (i_rc_valid),
    .o_rc_ready     (o_rc_ready),
    .i_rc_seg       (i_rc_seg),
    .i_rc_write     (i_rc_write),
    .i_rc_grow      (i_rc_grow),
    .i_wish_valid   (i_wish_valid),
    .o_wish_ready   (o_wish_ready),
    .i_wish_seg     (i_wish_seg),
    .i_busy_write   (o_recomp_write),
    .i_busy_seg     (rc_seg),
    .o_merge_valid  (cand_merge_valid),
    .o_merge_grow   (cand_merge_grow),
    .o_valid        (cand_valid),
    .o_seg          (cand_seg),
    .o_write        (cand_write),
    .o_grow         (cand_grow),
    .o_write_wait   (cand_write_wait),
    .o_force        (cand_force),
    .i_take         (cand_valid && cand_ready),
    .i_retry        (rc_retry),
    .i_retry_wait   (rc_retry_wait),
    .i_retry_seg    (rc_seg),
    .i_done         (rc_done),
    .i_done_seg     (rc_seg)
  );

  // A slot behind a parked write waits for the recompaction that holds the
  // buffer, whatever its segment, as a slot merged into the lock waits for
  // its own segment's. The older of the two ages is taken.
  logic             demand_r;
  logic [AGE_W-1:0] demand_age_r;
  logic [AGE_W-1:0] park_wait;
  logic [AGE_W-1:0] lock_wait;
  logic             lock_age_older;

  // Waits are compared, which stored stamps keep in range (age_keep)
  assign park_wait      = i_now - i_park_wait_age;
  assign lock_wait      = i_now - i_recomp_demand_age;
  assign lock_age_older = (lock_wait >= park_wait);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_r <= 1'b0;
    end else begin
      demand_r <= i_recomp_demand || i_park_wait;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_recomp_demand && (!i_park_wait || lock_age_older)) begin
      demand_age_r <= i_recomp_demand_age;
    end else begin
      demand_age_r <= i_park_wait_age;
    end
  end

  assign o_promote     = demand_r;
  assign o_promote_age = demand_age_r;

  logic                 rc_bg_valid;
  logic                 rc_bg_ready;
  logic                 rc_bg_done;
  logic [SEG_W-1:0]     rc_bg_seg;
  logic [AGE_W-1:0]     rc_bg_age;
  desc_t                rc_bg_desc;
  logic                 rc_ds_valid;
  logic                 rc_ds_ready;
  ds_req_t              rc_ds_req;
  logic [DS_DATA_W-1:0] rc_ds_wdata;
  logic                 rc_push_valid;
  logic                 rc_push_ready;
  logic [CHUNK_W-1:0]   rc_push_chunk;
  logic                 rc_full;
  logic                 full_unpark;
  logic                 rc_unpark_seg;
  logic                 rc_unpark_other;
  logic [7:0]           threshold_r;

  // RECOMP_THRESHOLD may change at any time and takes effect a cycle later
  always_ff @(posedge i_clk) begin
    threshold_r <= i_cfg.recomp_threshold;
  end

  mcc_sm_recomp u_recomp (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_now          (i_now),
    .i_enable       (init_done_r),
    .i_threshold_en (i_cfg.recomp_en),
    .i_threshold    (threshold_r),
    .i_pause        (i_pause),
    .i_rc_valid     (cand_valid),
    .o_rc_ready     (cand_ready),
    .i_rc_seg       (cand_seg),
    .i_rc_write     (cand_write),
    .i_rc_grow      (cand_grow),
    .i_merge_valid  (cand_merge_valid),
    .i_merge_grow   (cand_merge_grow),
    .i_write_wait   (cand_write_wait),
    .i_force        (cand_force),
    .o_retry        (rc_retry),
    .o_retry_wait   (rc_retry_wait),
    .o_done         (rc_done),
    .o_seg          (rc_seg),
    .o_seg_query    (o_seg_query),
    .i_seg_busy     (i_seg_busy),
    .i_seg_demand   (i_seg_demand),
    .i_demand       (demand_r),
    .i_demand_age   (demand_age_r),
    .o_bg_valid     (rc_bg_valid),
    .i_bg_ready     (rc_bg_ready),
    .o_bg_done      (rc_bg_done),
    .o_bg_seg       (rc_bg_seg),
    .o_bg_age       (rc_bg_age),
    .o_bg_desc      (rc_bg_desc),
    .i_lock_valid   (i_lock_valid),
    .i_lock_seg     (i_lock_seg),
    .i_lock_desc    (i_lock_desc),
    .o_ds_valid     (rc_ds_valid),
    .i_ds_ready     (rc_ds_ready),
    .o_ds_req       (rc_ds_req),
    .o_ds_wdata     (rc_ds_wdata),
    .i_rsp_valid    (rsp_valid_r),
    .i_rsp          (rsp_r),
    .i_rsp_data     (rsp_data_r),
    .o_push_valid   (rc_push_valid),
    .i_push_ready   (rc_push_ready),
    .o_push_chunk   (rc_push_chunk),
    .o_full         (rc_full),
    .o_unpark_seg   (rc_unpark_seg),
    .o_unpark_other (rc_unpark_other),
    .o_busy         (o_recomp_busy),
    .o_busy_write   (o_recomp_write)
  );

  // Full segments with parked writes
  mcc_sm_full u_full (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (init_clear_r),
    .i_add      (rc_full),
    .i_add_seg  (rc_seg),
    .i_hole     (i_hole_valid),
    .i_hole_seg (i_hole_seg),
    .o_unpark   (full_unpark)
  );

  // ==========================================================================
  // Pushes: init fill, recompaction, then released chunks
  // ==========================================================================

  always_comb begin
    push_valid    = 1'b0;
    push_chunk    = i_free_chunk;
    rc_push_ready = 1'b0;
    o_free_ready  = 1'b0;
    if (fill_push) begin
      push_valid = 1'b1;
      push_chunk = next_chunk_r;
    end else if (rc_push_valid) begin
      push_valid    = 1'b1;
      push_chunk    = rc_push_chunk;
      rc_push_ready = push_ready;
    end else if (init_state_r == IN_IDLE || init_wait_r) begin
      push_valid   = i_free_valid;
      o_free_ready = push_ready;
    end
  end

  // ==========================================================================
  // Deallocation
  // ==========================================================================

  logic             dl_busy_r;
  logic [SEG_W-1:0] dl_seg_r;
  logic [SEG_W-1:0] dl_cap_r;
  logic [SEG_W-1:0] dl_left_r;
  logic [SEG_W:0]   dl_room_ext;
  logic [SEG_W+1:0] dl_left_ext;
  logic [SEG_W-1:0] dl_room;
  logic [SEG_W-1:0] dl_count;
  logic [SEG_W-1:0] dl_count_r;
  logic [AGE_W-1:0] dl_age_r;
  logic             dl_valid;
  logic             dl_ready;
  logic             dl_issue;
  logic             dl_finish;
  logic             dl_done_r;
  logic             dl_retired_r;
  logic [DL_OPEN_W-1:0] dl_open_r;

  // At most DEALLOC_OPEN operations are out at once, because each one that
  // misses waits in a descriptor list and the lists hold no more for this
  // slot. The deallocate ends once every operation it issued has retired in
  // the descriptor cache and the release queue into the stack is empty.
  // Misses retire after their fill, long after the last handoff. The queue
  // is checked from the cycle after the last retirement, because the retire
  // pulse and the queue push of its chunks may land in the same cycle.
  // Only segments below CAPACITY are zeroed, so the count is cut at the end
  // of the descriptor table when the command starts. The count is added up
  // a cycle ahead, as the layout terms of init are.

  // Both differences are formed side by side from the registers, so one
  // carry chain lies on the path: the count is below the room exactly when
  // CAPACITY less the first segment less the count is above zero.
  assign dl_room_ext = {1'b0, i_cfg.capacity} - {1'b0, i_cfg.dealloc_first};
  assign dl_left_ext = {2'b0, i_cfg.capacity} - {2'b0, i_cfg.dealloc_first}
                     - {2'b0, i_cfg.dealloc_count};
  assign dl_room     = dl_room_ext[SEG_W] ? '0 : dl_room_ext[SEG_W-1:0];
  assign dl_count    = (!dl_room_ext[SEG_W] && !dl_left_ext[SEG_W+1] && (dl_left_ext != '0))
                       ? i_cfg.dealloc_count : dl_room;

  always_ff @(posedge i_clk) begin
    dl_count_r <= dl_count;
  end

  assign dl_valid  = dl_busy_r && (dl_left_r != '0) && (32'(dl_open_r) < DEALLOC_OPEN);
  assign dl_issue  = dl_valid && dl_ready;
  assign dl_finish = dl_busy_r && (dl_left_r == '0) && (dl_open_r == '0) && !dl_retired_r
                     && !i_free_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_busy_r    <= 1'b0;
      dl_done_r    <= 1'b0;
      dl_left_r    <= '0;
      dl_retired_r <= 1'b0;
      dl_open_r    <= '0;
    end else begin
      dl_done_r    <= dl_finish;
      dl_retired_r <= i_dealloc_retired;
      dl_open_r    <= dl_open_r + DL_OPEN_W'(dl_issue) - DL_OPEN_W'(i_dealloc_retired);
      if (i_dealloc && !dl_busy_r) begin
        dl_busy_r <= 1'b1;
        dl_seg_r  <= i_cfg.dealloc_first;
        dl_cap_r  <= i_cfg.capacity;
        dl_left_r <= dl_count_r;
      end else if (dl_finish) begin
        dl_busy_r <= 1'b0;
      end else if (dl_issue) begin
        dl_seg_r  <= dl_seg_r + 1'b1;
        dl_left_r <= dl_left_r - 1'b1;
      end
    end
  end

  // Stamp of the running deallocate, kept from wrapping
  always_ff @(posedge i_clk) begin
    dl_age_r <= (i_dealloc && !dl_busy_r) ? i_now : age_keep(i_now, dl_age_r);
  end

  assign o_dealloc_busy    = dl_busy_r;
  assign o_ev_dealloc_done = dl_done_r;

  // ==========================================================================
  // Background pipeline port
  // ==========================================================================

  logic             bg_hold_r;
  logic             bg_sel_rc_r;
  logic [AGE_W-1:0] bg_age_r;
  logic             bg_sel_rc;

  assign bg_sel_rc  = bg_hold_r ? bg_sel_rc_r : !dl_valid;
  assign o_bg_valid = bg_sel_rc ? rc_bg_valid : dl_valid;
  assign dl_ready   = !bg_sel_rc && i_bg_ready;
  assign rc_bg_ready = bg_sel_rc && i_bg_ready;

  always_comb begin
    o_bg_req      = '0;
    if (bg_sel_rc) begin
      o_bg_req.op   = rc_bg_done ? OP_RECOMP_DONE : OP_RECOMP_LOCK;
      o_bg_req.slot = SLOT_RECOMP;
      o_bg_req.seg  = rc_bg_seg;
      o_bg_req.age  = rc_bg_age;
    end else begin
      o_bg_req.op   = OP_DEALLOC;
      o_bg_req.slot = SLOT_DEALLOC;
      o_bg_req.seg  = dl_seg_r;
      o_bg_req.age  = dl_age_r;
    end
    // An offer keeps the stamp of its first cycle, as on the downstream port
    if (bg_hold_r) begin
      o_bg_req.age = bg_age_r;
    end
  end

  assign o_bg_desc = rc_bg_desc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_hold_r   <= 1'b0;
      bg_sel_rc_r <= 1'b0;
    end else begin
      bg_hold_r   <= o_bg_valid && !i_bg_ready;
      bg_sel_rc_r <= bg_sel_rc;
    end
  end

  // Offered stamp
  always_ff @(posedge i_clk) begin
    bg_age_r <= o_bg_req.age;
  end

  // ==========================================================================
  // Downstream port: init, stack transfers, recompaction
  // ==========================================================================

  // The port leaves registers through a one-hot select of registers: the
  // source, each source's offer and the offered stamp of the next cycle are
  // formed a cycle ahead
  typedef enum logic [1:0] {
    DS_INIT,
    DS_XFER,
    DS_RECOMP
  } ds_src_e;

  ds_src_e          ds_sel_nxt;
  logic [2:0]       ds_pick_nxt;
  logic [2:0]       ds_pick_r;     // one-hot, by ds_src_e
  logic             ds_hold_nxt;
  logic             ds_hold_r;
  logic [AGE_W-1:0] ds_age_nxt;
  logic             ds_age_rc_nxt;
  logic             ds_age_rc_r;   // the engine's own stamp is shown
  logic [AGE_W-1:0] xfer_age_nxt;
  logic [AGE_W-1:0] xfer_age_r;
  logic             rc_ds_wait_nxt;
  logic             rc_ds_wait_r;
  logic [AGE_W-1:0] rc_ds_keep_nxt;
  logic [AGE_W-1:0] rc_ds_keep_r;
  logic [AGE_W-1:0] rc_ds_age;
  ds_req_t          xfer_req_nxt;
  ds_req_t          ds_loc_nxt;
  ds_req_t          ds_loc_r;      // init or stack transfer request
  logic             ds_vloc_nxt;
  logic             ds_vloc_r;
  logic [DS_DATA_W-1:0] xfer_wdata;
  logic [BURST_ADDR_W-1:0] xfer_burst_nxt;
  logic             xfer_write_nxt;
  logic             xfer_armed_r;
  logic             xfer_start;
  logic             xfer_valid_nxt;
  logic             xfer_offer_nxt;
  logic             xfer_offer_r;

  // Burst addresses leave from registers, because the arbiter's own path from
  // its request input is long. A stack transfer is offered one cycle after
  // it is raised, once its address has been added up.
  assign xfer_burst_nxt = i_cfg.stack_base + BURST_ADDR_W'(xfer_block);

  // Next transfer valid by the stack's own rule (mcc_sm_stack), whose start
  // term is false while a transfer is raised
  assign xfer_start     = xfer_en && !stk_clear && !xfer_busy
                          && ((stk_depth > DEPTH_W'(STACK_HIGH))
                              || ((stk_depth < DEPTH_W'(STACK_LOW)) && (stk_blocks != '0)));
  assign xfer_valid_nxt = !stk_clear && (xfer_start || (xfer_valid && !xfer_ready));
  assign xfer_write_nxt = !stk_clear && (xfer_start ? (stk_depth > DEPTH_W'(STACK_HIGH))
                                                    : xfer_write);
  assign xfer_offer_nxt = xfer_valid && xfer_valid_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xfer_armed_r <= 1'b0;
      xfer_offer_r <= 1'b0;
    end else begin
      xfer_armed_r <= xfer_valid;
      xfer_offer_r <= xfer_offer_nxt;
    end
  end

  // Request of the next cycle
  always_comb begin
    xfer_req_nxt            = '0;
    xfer_req_nxt.write      = xfer_write_nxt;
    xfer_req_nxt.burst      = xfer_burst_nxt;
    xfer_req_nxt.tag.kind   = TAG_STACK;
    xfer_req_nxt.tag.index  = TAG_XFER;
    xfer_req_nxt.background = 1'b0;
  end

  always_comb begin
    xfer_wdata = '0;
    for (int j = 0; j < STACK_BLOCK; j++) begin
      xfer_wdata[PTR_BITS*j+:PTR_BITS] = PTR_BITS'(xfer_data[j]);
    end
  end

  assign init_ready  = ds_pick_r[DS_INIT] && i_ds_ready;
  assign xfer_ready  = ds_pick_r[DS_XFER] && i_ds_ready;
  assign rc_ds_ready = ds_pick_r[DS_RECOMP] && i_ds_ready;

  // The recompaction pick drives the request and valid alone, and the data
  // takes the other two picks, so that each register's load stays small
  always_comb begin
    o_ds_valid   = ds_pick_r[DS_RECOMP] ? rc_ds_valid : ds_vloc_r;
    o_ds_req     = ds_pick_r[DS_RECOMP] ? rc_ds_req : ds_loc_r;
    o_ds_req.age = ds_age_rc_r ? rc_ds_req.age : ds_loc_r.age;
    o_ds_wdata   = ds_pick_r[DS_INIT] ? init_wdata
                 : ds_pick_r[DS_XFER] ? xfer_wdata : rc_ds_wdata;
  end

  // A held offer keeps its source; otherwise init, then a stack transfer,
  // then recompaction
  assign ds_hold_nxt = o_ds_valid && !i_ds_ready;

  always_comb begin
    if (init_valid_nxt) begin
      ds_sel_nxt = DS_INIT;
    end else if (xfer_offer_nxt) begin
      ds_sel_nxt = DS_XFER;
    end else begin
      ds_sel_nxt = DS_RECOMP;
    end
    ds_pick_nxt = ds_hold_nxt ? ds_pick_r : 3'(1) << ds_sel_nxt;
    ds_loc_nxt  = ds_pick_nxt[DS_INIT] ? init_req_nxt : xfer_req_nxt;
    ds_loc_nxt.age = ds_age_nxt;
    ds_vloc_nxt = (ds_pick_nxt[DS_INIT] && init_valid_nxt)
                  || (ds_pick_nxt[DS_XFER] && xfer_offer_nxt);
  end

  // The stored stamps follow age_keep, so an offer keeps the stamp of its
  // first cycle. The arbiter counts the wait from that cycle on. A new
  // recompaction offer shows the engine's stamp, and every other offer a
  // stamp stored here.
  always_comb begin
    ds_age_rc_nxt = 1'b0;
    if (ds_hold_nxt) begin
      ds_age_nxt = o_ds_req.age;
    end else begin
      case (ds_sel_nxt)
        DS_INIT: ds_age_nxt = init_age_nxt;
        DS_XFER: ds_age_nxt = xfer_age_nxt;
        default: begin
          ds_age_nxt    = rc_ds_keep_nxt;
          ds_age_rc_nxt = !rc_ds_wait_nxt;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_hold_r   <= 1'b0;
      ds_pick_r   <= 3'(1) << DS_RECOMP;
      ds_vloc_r   <= 1'b0;
      ds_age_rc_r <= 1'b1;
    end else begin
      ds_hold_r   <= ds_hold_nxt;
      ds_pick_r   <= ds_pick_nxt;
      ds_vloc_r   <= ds_vloc_nxt;
      ds_age_rc_r <= ds_age_rc_nxt;
    end
  end

  // Offered request and stamp
  always_ff @(posedge i_clk) begin
    ds_loc_r <= ds_loc_nxt;
  end

  // The recompaction engine holds its stamp until its request is taken, and
  // the request may wait unoffered behind init or a stack transfer. Its stamp
  // is kept here from the first cycle it waits.
  assign rc_ds_wait_nxt = rc_ds_valid && !rc_ds_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rc_ds_wait_r <= 1'b0;
    end else begin
      rc_ds_wait_r <= rc_ds_wait_nxt;
    end
  end

  assign rc_ds_age      = rc_ds_wait_r ? rc_ds_keep_r : rc_ds_req.age;
  assign rc_ds_keep_nxt = age_keep(i_now, rc_ds_age);

  // Kept recompaction stamp
  always_ff @(posedge i_clk) begin
    rc_ds_keep_r <= rc_ds_keep_nxt;
  end

  // Age of a stack transfer is taken when it is raised and held while it waits
  assign xfer_age_nxt = !xfer_valid ? i_now : age_keep(i_now, xfer_age_r);

  always_ff @(posedge i_clk) begin
    xfer_age_r <= xfer_age_nxt;
  end

  // ==========================================================================
  // Status, events and unpark
  // ==========================================================================

  logic               empty_now;
  logic               empty_r;
  logic               starved_r;
  logic               offer_seen;
  logic               refill_unpark_r;
  logic               ev_empty_r;
  logic               err_valid_r;
  logic [CHUNK_W-1:0] free_chunks_r;

  assign empty_now  = init_done_r && stk_empty;
  assign offer_seen = stk_open_r && offer_left;

  // Fields used by other units; the DRAM stack never holds more than
  // 2^24 blocks, so the top block-count bits are always zero
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.enable, i_cfg.scrub_en, i_cfg.scrub_interval,
                        i_cfg.rh_threshold, i_cfg.rh_clear_interval,
                        i_cfg.trc, i_cfg.corr_limit, stk_blocks[CHUNK_W-1:CHUNK_W-4]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_r         <= 1'b0;
      starved_r       <= 1'b0;
      refill_unpark_r <= 1'b0;
      ev_empty_r      <= 1'b0;
      err_valid_r     <= 1'b0;
      free_chunks_r   <= '0;
    end else begin
      empty_r         <= empty_now;
      ev_empty_r      <= empty_now && !empty_r;
      free_chunks_r   <= CHUNK_W'(stk_depth) + CHUNK_W'(offered)
                         + {stk_blocks[CHUNK_W-5:0], 4'b0000}
                         + (refill_pending ? CHUNK_W'(STACK_BLOCK) : '0);

      // A write may have parked on any cycle without an offer left, also
      // while the offer is closed for init
      refill_unpark_r <= starved_r && offer_seen;
      if (!offer_seen) begin
        starved_r <= 1'b1;
      end else if (starved_r) begin
        starved_r <= 1'b0;
      end

      if (empty_now && !empty_r) begin
        err_valid_r <= 1'b1;
      end else if (i_err_ready) begin
        err_valid_r <= 1'b0;
      end
    end
  end

  always_comb begin
    o_err_rec      = '0;
    o_err_rec.kind = ERR_STACK_EMPTY;
  end

  assign o_err_valid      = err_valid_r;
  assign o_stack_empty    = empty_now;
  assign o_stack_depth    = 7'(stk_depth);
  assign o_free_chunks    = free_chunks_r;
  assign o_ev_stack_empty = ev_empty_r;
  assign o_ev_init_done   = (init_state_r == IN_WAIT) && (init_out_r == '0) && !i_init;

  // Parked writes stay parked while init runs and are all retried when it
  // completes, against the initialized segments
  assign o_unpark         = init_unpark_r
                            || (!o_init_busy && (refill_unpark_r || full_unpark || dl_done_r));
  assign o_unpark_seg     = rc_unpark_seg && !o_init_busy;
  assign o_unpark_other   = rc_unpark_other && !o_init_busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ds_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    o_ds_valid && !i_ds_ready |=> o_ds_valid && $stable(o_ds_req) && $stable(o_ds_wdata));

  a_bg_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bg_valid && !i_bg_ready |=> o_bg_valid && $stable(o_bg_req));

  // A new background offer shows a kept stamp. The descriptor cache keeps
  // it from then on while the offer waits.
  a_bg_age_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bg_valid && !bg_hold_r) |-> AGE_W'(i_now - o_bg_req.age) <= AGE_W'(AGE_CLAMP));

  // A new offer downstream shows a kept stamp, so the arbiter counts its
  // wait from a true start. The recompaction engine keeps its command's
  // stamp as it takes it, and the stamp is kept here while it waits.
  a_ds_age_range : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
    (o_ds_valid && !ds_hold_r) |-> AGE_W'(i_now - o_ds_req.age) <= AGE_W'(AGE_CLAMP + 3));

  // The registers ahead of the downstream select hold what they stand for
  a_ds_pick_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot(ds_pick_r));

  a_init_valid_r : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_valid_r == ((init_state_r == IN_DESC && desc_more_r)
                     || (init_state_r == IN_STACK && blk_more_r)));

  a_xfer_offer_r : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    xfer_offer_r == (xfer_valid && xfer_armed_r));

  a_xfer_no_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    xfer_valid |-> !xfer_start);

  a_err_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid);

  a_init_out_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(init_b && init_out_r == '0));

  a_pop_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stk_pop |-> o_stk_valid);

  a_free_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid && o_free_ready |-> i_free_chunk != '0);

  a_stack_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stack_depth <= 7'(STACK_DEPTH));

  // A deallocate names no segment at or above the CAPACITY of its start
  a_dealloc_in_table : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dl_issue |-> dl_seg_r < dl_cap_r);

  // Init writes no descriptor past the table of its start
  a_init_in_table : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_fire && init_state_r == IN_DESC |-> desc_idx_r < init_cap_r);

  a_desc_more : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_state_r == IN_DESC |-> desc_more_r == (desc_idx_r != init_cap_r));

  a_blk_more : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_state_r == IN_STACK |-> blk_more_r == (blk_idx_r != init_blocks_r));

  // The register file takes at most one write a cycle, and a command starts
  // in the cycle after its CTRL write, so the registers of a start held
  // their value a cycle before it and the terms added up then are current
  a_dealloc_regs_settled : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dealloc && !dl_busy_r |-> $stable(i_cfg.capacity) && $stable(i_cfg.dealloc_first)
                                && $stable(i_cfg.dealloc_count));

  a_dealloc_count_current : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dealloc && !dl_busy_r |-> dl_count_r == dl_count);

  a_init_regs_settled : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init |-> $stable(i_cfg.chunk_first) && $stable(i_cfg.chunk_last));

  a_init_terms_current : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init |-> first_chunk_r == first_chunk && dram_blocks_r == dram_blocks
               && fill_count_r == fill_count);

  a_dealloc_open_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(dl_open_r) <= DEALLOC_OPEN && !(i_dealloc_retired && !dl_issue && dl_open_r == '0));

  a_no_alloc_in_recomp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rc_bg_valid |-> !(rc_bg_done && rc_push_valid));

  // Init clears only what nothing in flight uses, with the pipeline closed
  a_init_clear_drained : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_clear_r |-> init_hold_r && !xfer_busy && !o_recomp_busy && !i_free_valid);

  // From its clear to its end, init alone uses the pipeline's neighbours: no
  // background operation, no chunk on offer, no command downstream but its own
  a_init_run_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_busy && !init_wait_r |-> !o_bg_valid && !o_stk_valid
                                    && (!o_ds_valid || ds_pick_r[DS_INIT]));

  // Every write parked while init is busy is retried at its end
  a_no_unpark_in_init : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_busy |-> !o_unpark && !o_unpark_seg && !o_unpark_other);

  a_init_busy_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_busy == (init_state_r != IN_IDLE));

  a_init_unpark_at_end : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_init_done |=> o_unpark && init_done_r);
`endif

endmodule
