// ============================================================================
// mcc_sm_recomp.sv : in-place segment recompaction engine
// ============================================================================

module mcc_sm_recomp
  import mcc_pkg::*;
  import mcc_sm_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic [AGE_W-1:0]     i_now,
  input  logic                 i_enable,
  input  logic                 i_threshold_en,
  input  logic [7:0]           i_threshold,
  input  logic                 i_pause,

  // Candidates
  input  logic                 i_rc_valid,
  output logic                 o_rc_ready,
  input  logic [SEG_W-1:0]     i_rc_seg,
  input  logic                 i_rc_write,
  input  grow_set_t            i_rc_grow,
  input  logic                 i_merge_valid, // growing line of the segment taken
  input  grow_set_t            i_merge_grow,
  input  logic                 i_write_wait,
  input  logic                 i_force,       // lock whatever the slots in flight
  output logic                 o_retry,
  output logic                 o_retry_wait,  // handed back after a whole query
  output logic                 o_done,
  output logic [SEG_W-1:0]     o_seg,
  output logic [SEG_W-1:0]     o_seg_query,
  input  logic                 i_seg_busy,
  input  logic                 i_seg_demand,  // a host read of the segment awaits its descriptor

  // Demand request waiting on the locked segment
  input  logic                 i_demand,
  input  logic [AGE_W-1:0]     i_demand_age,

  // Lock and install through the descriptor pipeline
  output logic                 o_bg_valid,
  input  logic                 i_bg_ready,
  output logic                 o_bg_done,
  output logic [SEG_W-1:0]     o_bg_seg,
  output logic [AGE_W-1:0]     o_bg_age,
  output desc_t                o_bg_desc,
  input  logic                 i_lock_valid,
  input  logic [SEG_W-1:0]     i_lock_seg,
  input  desc_t                i_lock_desc,

  // Downstream (TAG_RECOMP)
  output logic                 o_ds_valid,
  input  logic                 i_ds_ready,
  output ds_req_t              o_ds_req,
  output logic [DS_DATA_W-1:0] o_ds_wdata,
  input  logic                 i_rsp_valid,
  input  ds_rsp_t              i_rsp,
  input  logic [DS_DATA_W-1:0] i_rsp_data,

  // Freed trailing chunks
  output logic                 o_push_valid,
  input  logic                 i_push_ready,
  output logic [CHUNK_W-1:0]   o_push_chunk,

  output logic                 o_full,
  output logic                 o_unpark_seg,
  output logic                 o_unpark_other,
  output logic                 o_busy,
  output logic                 o_busy_write
);

  localparam int BURSTS    = LINES_PER_SEG;   // 4 chunks of 8 bursts
  localparam int BIDX_W    = 5;
  localparam int LCNT_W    = 6;
  localparam int GRAN_BITS = 64;
  localparam int SETTLE    = 2;
  localparam int QUERY_W   = 9;

  typedef enum logic [3:0] {
    RC_IDLE,
    RC_QUERY,
    RC_LOCK,
    RC_WAIT_LOCK,
    RC_DRAIN,
    RC_READ,
    RC_PLAN,
    RC_LINE,
    RC_WAIT_B,
    RC_INSTALL,
    RC_FREE
  } rc_state_e;

  // Walk order: offset order, growing lines last, or the first candidate's
  // line last
  typedef enum logic [1:0] {
    WALK_PLAIN,
    WALK_ALL,
    WALK_FIRST
  } walk_mode_e;

  rc_state_e  state_r;
  walk_mode_e mode_r;

  logic [SEG_W-1:0] seg_r;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] ds_age;
  logic             write_r;
  logic             force_r;
  grow_set_t        grow_r;
  logic             single_fit_r;
  logic [9:0]       room_r;
  logic [LINES_PER_SEG-1:0][GRAN_W-1:0] old_size_r;
  logic [LINES_PER_SEG-1:0][GRAN_W-1:0] big_size_r;
  logic             skip_r;
  logic             moved_r;
  logic             made_room;
  logic [TAIL_W-1:0] holes_r;
  logic [1:0]       settle_r;
  logic [QUERY_W-1:0] query_wait_r;
  desc_t            desc_r;
  logic [CHUNKS_PER_SEG-1:0][CHUNK_W-1:0] old_chunk_r;

  logic [LINES_PER_SEG-1:0] live_line;
  logic [BURSTS-1:0]        live_burst;

  always_comb begin
    live_burst = '0;
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      live_line[l] = (desc_r.code[l] != 3'd0);
      if (live_line[l]) begin
        live_burst[desc_r.offset[l][7:3]] = 1'b1;
      end
    end
  end

  // Holes of the locked descriptor, settled while the drain waits
  always_ff @(posedge i_clk) begin
    logic [TAIL_W-1:0] live_granules;
    live_granules = '0;
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      live_granules = live_granules + TAIL_W'(enc_granules(enc_e'(desc_r.code[l])));
    end
    holes_r <= desc_r.tail - live_granules;
  end

  // A line of the set whose stored size has reached its new size has no
  // parked write left: the write was retried and placed before this
  // recompaction locked, so the line keeps its place in offset order.
  logic [LINES_PER_SEG-1:0] grow_mask;

  always_comb begin
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      grow_mask[l] = grow_r.mask[l] && (grow_r.size[l] > enc_granules(enc_e'(desc_r.code[l])));
    end
  end

  // Line sizes for the plan and the walk, and the room of the held chunks
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      old_size_r[l] <= enc_granules(enc_e'(desc_r.code[l]));
      big_size_r[l] <= (grow_r.size[l] > enc_granules(enc_e'(desc_r.code[l])))
                       ? grow_r.size[l] : enc_granules(enc_e'(desc_r.code[l]));
    end
    if (desc_r.chunk[0] == '0) begin
      room_r <= 10'd0;
    end else if (desc_r.chunk[1] == '0) begin
      room_r <= 10'd64;
    end else if (desc_r.chunk[2] == '0) begin
      room_r <= 10'd128;
    end else if (desc_r.chunk[3] == '0) begin
      room_r <= 10'd192;
    end else begin
      room_r <= 10'd256;
    end
  end

  function automatic logic [GRANULES-1:0] gran_range(input logic [2:0] first,
                                                     input logic [GRAN_W-1:0] size);
    for (int g = 0; g < GRANULES; g++) begin
      gran_range[g] = (GRAN_W'(g) >= GRAN_W'(first)) && (GRAN_W'(g) < GRAN_W'(first) + size);
    end
  endfunction

  function automatic logic [DS_DATA_W-1:0] gran_expand(input logic [GRANULES-1:0] mask);
    for (int g = 0; g < GRANULES; g++) begin
      gran_expand[GRAN_BITS*g+:GRAN_BITS] = {GRAN_BITS{mask[g]}};
    end
  endfunction

  // ==========================================================================
  // Downstream request register
  // ==========================================================================

  logic                 ds_valid_r;
  ds_req_t              ds_req_r;
  logic [DS_DATA_W-1:0] ds_wdata_r;
  logic                 ds_free;
  logic                 ds_fire;

  assign ds_fire    = ds_valid_r && i_ds_ready;
  assign ds_free    = !ds_valid_r || i_ds_ready;
  assign o_ds_valid = ds_valid_r;
  assign o_ds_req   = ds_req_r;
  assign o_ds_wdata = ds_wdata_r;

  // ==========================================================================
  // Line order by stored offset
  // ==========================================================================

  // Rank each live line by the number of live lines stored below it, one
  // line per cycle in two stages, while the bursts are being read.
  logic                     rank_run_r;
  logic [LCNT_W-1:0]        rank_line_r;
  logic                     rank_s2_r;
  logic [BIDX_W-1:0]        rank_s2_line_r;
  logic [LINES_PER_SEG-1:0] rank_below_r;
  logic [LINES_PER_SEG-1:0] grank_below_r;
  logic                     rank_s2_live_r;
  logic [BIDX_W-1:0]        order_r [LINES_PER_SEG];
  logic [BIDX_W-1:0]        gorder_r [LINES_PER_SEG];
  logic [LCNT_W-1:0]        live_count_r;
  logic [LCNT_W-1:0]        g_rank_r;
  logic                     rank_done;
  logic [LCNT_W-1:0]        rank_value;
  logic [LCNT_W-1:0]        grank_value;
  logic                     rank_start;

  // Growing lines of the set: their count, how many are live, and room
  // enough for each to move to the tail whatever the order of the retries
  logic [LCNT_W-1:0]        grow_count_r;
  logic [LCNT_W-1:0]        grow_live_r;
  logic [9:0]               grow_room_r;
  logic [LCNT_W-1:0]        steady_count_r;

  always_comb begin
    rank_value  = '0;
    grank_value = '0;
    for (int k = 0; k < LINES_PER_SEG; k++) begin
      rank_value  += LCNT_W'(rank_below_r[k]);
      grank_value += LCNT_W'(grank_below_r[k]);
    end
  end

  assign rank_done = !rank_run_r && !rank_s2_r;

  // ==========================================================================
  // Burst reads
  // ==========================================================================

  logic [BURSTS-1:0]        rd_left_r;
  logic [BURSTS-1:0]        rd_want_r;
  logic [BURSTS-1:0]        rd_have_r;
  logic [LCNT_W-1:0]        rd_out_r;
  logic                     rd_issue;
  logic [GRANULES-1:0]      bad_r [BURSTS];
  logic [BIDX_W-1:0]        rd_pick;
  logic [GRANULES-1:0]      rd_ignore;
  logic [GRANULES-1:0]      rd_hole;
  logic                     rd_rsp;
  logic                     wr_rsp;
  logic [BIDX_W-1:0]        rsp_burst;

  always_comb begin
    rd_pick = '0;
    for (int b = BURSTS - 1; b >= 0; b--) begin
      if (rd_left_r[b]) begin
        rd_pick = BIDX_W'(b);
      end
    end
  end

  // Poisoned lines leave the device check; granules of no live line are holes
  always_comb begin
    rd_ignore = '0;
    rd_hole   = '1;
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      if (live_line[l] && desc_r.offset[l][7:3] == rd_pick) begin
        rd_hole &= ~gran_range(desc_r.offset[l][2:0], enc_granules(enc_e'(desc_r.code[l])));
        if (desc_r.poison[l]) begin
          rd_ignore |= gran_range(desc_r.offset[l][2:0], enc_granules(enc_e'(desc_r.code[l])));
        end
      end
    end
  end

  assign rd_issue  = (state_r == RC_READ) && (rd_left_r != '0) && ds_free;
  assign rd_rsp    = i_rsp_valid && (i_rsp.tag.kind == TAG_RECOMP) && !i_rsp.write;
  assign wr_rsp    = i_rsp_valid && (i_rsp.tag.kind == TAG_RECOMP) && i_rsp.write;
  assign rsp_burst = i_rsp.tag.index[BIDX_W-1:0];

  // Burst number and correction report are not needed here
  logic unused_rsp;
  assign unused_rsp = ^{i_rsp.burst, i_rsp.uncorr_checked, i_rsp.corrected, i_rsp.device,
                        i_rsp.tag.index[TAG_IDX_W-1:BIDX_W]};

  // ==========================================================================
  // Repack buffer
  // ==========================================================================

  logic [DS_DATA_W-1:0] buf_rdata;

  logic [LCNT_W-1:0]    walk_r;
  logic [BIDX_W-1:0]    line_r;
  logic [8:0]           tail_r;
  logic [8:0]           place;
  logic [BIDX_W-1:0]    walk_line;
  logic [GRAN_W-1:0]    walk_size;
  logic [OFFSET_W-1:0]  walk_old;
  logic [BIDX_W-1:0]    old_burst_r;
  logic [2:0]           old_gran_r;
  logic [2:0]           new_gran_r;
  logic [GRAN_W-1:0]    size_r;
  logic                 asm_any_r;
  logic [BIDX_W-1:0]    asm_burst_r;
  logic [DS_DATA_W-1:0] asm_data_r;
  logic [GRANULES-1:0]  asm_poison_r;
  logic                 line_bad;
  logic [GRANULES-1:0]  new_mask;
  logic [DS_DATA_W-1:0] rotated;
  logic                 merge_r;
  logic [DS_DATA_W-1:0] merge_data;
  logic [GRANULES-1:0]  merge_poison;
  logic                 walk_more;
  logic                 walk_cross;
  logic                 step;
  logic                 emit;
  logic [LCNT_W-1:0]    wr_out_r;
  logic [2:0]           free_idx_r;
  logic [2:0]           keep_chunks;

  // A write's growing lines go last, after the others in offset order. The
  // last of them is placed so that it can grow in place within its burst at
  // the tail, and the others move to the tail at their retries. The first
  // candidate's line alone goes last when the set does not fit.
  logic [BIDX_W-1:0]    walk_idx;
  logic                 walk_grow;
  logic                 walk_late;
  logic [GRAN_W-1:0]    place_size;
  logic                 grow_try;
  logic [9:0]           grow_end;
  logic                 plan_end;
  logic                 all_fit;

  always_comb begin
    walk_idx = walk_r[BIDX_W-1:0];
    if (mode_r == WALK_FIRST && walk_r >= g_rank_r) begin
      walk_idx = (walk_r == live_count_r - 1'b1) ? g_rank_r[BIDX_W-1:0] : walk_r[BIDX_W-1:0] + 1'b1;
    end
  end

  assign walk_line  = (mode_r == WALK_ALL) ? gorder_r[walk_r[BIDX_W-1:0]] : order_r[walk_idx];
  assign walk_size  = old_size_r[walk_line];
  assign walk_old   = desc_r.offset[walk_line];
  assign walk_grow  = (mode_r != WALK_PLAIN) && (walk_r == live_count_r - 1'b1);
  assign walk_late  = (mode_r == WALK_ALL) ? (walk_r >= steady_count_r) : walk_grow;
  assign place_size = walk_grow ? big_size_r[walk_line] : walk_size;
  assign grow_try   = write_r && (grow_live_r != '0);
  assign grow_end   = 10'(place) + 10'(big_size_r[walk_line]);
  assign plan_end   = (walk_r == live_count_r);
  // One growing line grows in place at the tail. With more, all but one
  // move to the tail at their retries, in an order the repack cannot know.
  assign all_fit    = (grow_count_r == LCNT_W'(1)) ? single_fit_r
                                                   : (10'(tail_r) + grow_room_r <= room_r);

  // Lines never cross a burst, so a line that would is moved to the next one
  always_comb begin
    if ({1'b0, tail_r[2:0]} + place_size > GRAN_W'(GRANULES)) begin
      place = {tail_r[8:3] + 1'b1, 3'b000};
    end else begin
      place = tail_r;
    end
  end

  // The walk follows the read responses. A line is taken once its old burst
  // is in the buffer, one line per cycle, and is merged in the next cycle.
  // AXI does not order a read behind a later write, so a burst is written
  // only after its own read has returned.
  assign walk_more = (walk_r != live_count_r);
  assign walk_cross = asm_any_r && (place[7:3] != asm_burst_r);
  assign emit       = (state_r == RC_LINE) && asm_any_r && (walk_cross || !walk_more) && ds_free
                      && (rd_have_r[asm_burst_r] || !rd_want_r[asm_burst_r]);
  assign step       = (state_r == RC_LINE) && walk_more && (!walk_cross || emit)
                      && rd_have_r[walk_old[7:3]];

  // Responses write while the walk reads, so the buffer has two ports
  mcc_ram_1r1w #(
    .DEPTH (BURSTS),
    .WIDTH (DS_DATA_W)
  ) u_buffer (
    .i_clk   (i_clk),
    .i_we    (rd_rsp),
    .i_waddr (rsp_burst),
    .i_wdata (i_rsp_data),
    .i_re    (step),
    .i_raddr (walk_old[7:3]),
    .o_rdata (buf_rdata)
  );

  // Granules move from old_gran to new_gran within the burst and never wrap,
  // so one rotation places the whole line.
  always_comb begin
    logic [2:0] shift;
    shift   = new_gran_r - old_gran_r;
    rotated = (buf_rdata << (GRAN_BITS * shift)) | (buf_rdata >> (GRAN_BITS * (8 - int'(shift))));
    if (shift == 3'd0) begin
      rotated = buf_rdata;
    end
  end

  assign new_mask = gran_range(new_gran_r, size_r);
  assign line_bad = desc_r.poison[line_r]
                    || ((bad_r[old_burst_r]
                         & gran_range(old_gran_r, size_r)) != '0);

  // A burst is written in the cycle of its last merge
  assign merge_data   = merge_r ? (asm_data_r | (rotated & gran_expand(new_mask))) : asm_data_r;
  assign merge_poison = (merge_r && line_bad) ? (asm_poison_r | new_mask) : asm_poison_r;

  assign keep_chunks = 3'((tail_r + 9'd63) >> 6);

  // A repack made room when it moved a line or lowered the tail. desc_r
  // holds the locked tail until RC_WAIT_B ends. A growing line that moved
  // nowhere ends at the new tail, so its retry grows in place.
  assign made_room = moved_r || (TAIL_W'(tail_r) != desc_r.tail);

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic lock_take;
  logic rc_take;
  logic skip;
  logic drain_go;
  logic merge_take;

  // A segment without holes, or a threshold or sweep candidate whose holes
  // fell below the threshold, installs its descriptor unchanged to unlock and
  // moves no burst. No unpark follows, so a parked write whose repack would
  // gain nothing waits for a chunk instead of starting the same repack again.
  // A write candidate's segment is reported on o_full instead, and its parked
  // write is retried once an update leaves holes in it.
  assign skip = (holes_r == '0) || (!write_r && (holes_r < TAIL_W'(i_threshold)));

  assign rc_take     = (state_r == RC_IDLE) && i_rc_valid && i_enable && !i_pause;
  assign o_rc_ready  = (state_r == RC_IDLE) && i_enable && !i_pause;
  assign o_seg_query = seg_r;
  assign o_seg       = seg_r;
  assign lock_take   = (state_r == RC_WAIT_LOCK) && i_lock_valid && (i_lock_seg == seg_r);
  assign drain_go    = (state_r == RC_DRAIN) && (settle_r == 2'(SETTLE)) && !i_seg_busy;
  assign rank_start  = drain_go && !skip;

  // Growing lines join the set until the ranking starts
  assign merge_take  = i_merge_valid && write_r
                       && (state_r == RC_LOCK || state_r == RC_WAIT_LOCK || state_r == RC_DRAIN);

  assign o_bg_valid  = (state_r == RC_LOCK) || (state_r == RC_INSTALL);
  assign o_bg_done   = (state_r == RC_INSTALL);
  assign o_bg_seg    = seg_r;
  assign o_bg_age    = age_r;
  assign o_bg_desc   = desc_r;

  assign o_push_valid = (state_r == RC_FREE) && (free_idx_r < 3'(CHUNKS_PER_SEG))
                        && (free_idx_r >= keep_chunks)
                        && (old_chunk_r[free_idx_r[1:0]] != '0);
  assign o_push_chunk = old_chunk_r[free_idx_r[1:0]];
  assign o_busy       = (state_r != RC_IDLE);
  assign o_busy_write = (state_r != RC_IDLE) && write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= RC_IDLE;
      settle_r     <= '0;
      query_wait_r <= '0;
      rank_run_r   <= 1'b0;
      rank_s2_r    <= 1'b0;
      rd_left_r    <= '0;
      rd_want_r    <= '0;
      rd_out_r     <= '0;
      wr_out_r     <= '0;
      ds_valid_r   <= 1'b0;
      asm_any_r    <= 1'b0;
      o_full         <= 1'b0;
      o_unpark_seg   <= 1'b0;
      o_unpark_other <= 1'b0;
      o_retry        <= 1'b0;
      o_retry_wait   <= 1'b0;
      o_done         <= 1'b0;
      skip_r         <= 1'b0;
      moved_r        <= 1'b0;
      free_idx_r     <= '0;
    end else begin
      o_full         <= 1'b0;
      o_unpark_seg   <= 1'b0;
      o_unpark_other <= 1'b0;
      o_retry        <= 1'b0;
      o_retry_wait   <= 1'b0;
      o_done         <= 1'b0;
      if (ds_fire) begin
        ds_valid_r <= 1'b0;
      end

      // Ranking runs beside the reads
      rank_s2_r <= rank_run_r;
      if (rank_run_r) begin
        rank_line_r <= rank_line_r + 1'b1;
        if (rank_line_r == LCNT_W'(LINES_PER_SEG - 1)) begin
          rank_run_r <= 1'b0;
        end
      end

      rd_out_r <= rd_out_r + LCNT_W'(ds_fire && !ds_req_r.write) - LCNT_W'(rd_rsp);
      wr_out_r <= wr_out_r + LCNT_W'(ds_fire && ds_req_r.write) - LCNT_W'(wr_rsp);

      case (state_r)
        RC_IDLE: begin
          if (rc_take) begin
            if (i_rc_write) begin
              state_r <= RC_LOCK;
            end else begin
              state_r      <= RC_QUERY;
              settle_r     <= '0;
              query_wait_r <= '0;
            end
          end
        end

        // Threshold candidates go ahead only if no slot holds their bursts
        // and no host read of the segment awaits its descriptor, because a
        // read that meets the lock waits for the whole recompaction.
        // The write that raised the candidate is normally still in flight, so
        // the query is repeated for a while. A waiting write candidate, the
        // time limit or a cleared RECOMP_EN hands it back to the pending set.
        // A candidate handed back often enough at the time limit is forced:
        // it locks without a quiet cycle, so its wait under demand is bounded.
        RC_QUERY: begin
          if (settle_r != 2'(SETTLE)) begin
            settle_r <= settle_r + 1'b1;
          end else if ((force_r || (!i_seg_busy && !i_seg_demand)) && !i_pause
                       && i_threshold_en) begin
            state_r <= RC_LOCK;
          end else if (i_write_wait || !i_threshold_en || (query_wait_r == '1)) begin
            state_r      <= RC_IDLE;
            o_retry      <= 1'b1;
            o_retry_wait <= !i_write_wait && i_threshold_en;
          end else begin
            query_wait_r <= query_wait_r + 1'b1;
          end
        end

        RC_LOCK: begin
          if (i_bg_ready) begin
            state_r <= RC_WAIT_LOCK;
          end
        end

        RC_WAIT_LOCK: begin
          if (lock_take) begin
            desc_r   <= i_lock_desc;
            state_r  <= RC_DRAIN;
            settle_r <= '0;
          end
        end

        // The ranking starts with the reads, once the set of growing lines
        // is closed
        RC_DRAIN: begin
          if (settle_r != 2'(SETTLE)) begin
            settle_r <= settle_r + 1'b1;
          end else if (drain_go) begin
            skip_r <= skip;
            if (skip) begin
              state_r <= RC_INSTALL;
              o_full  <= write_r;
            end else begin
              state_r     <= RC_READ;
              rd_left_r   <= live_burst;
              rd_want_r   <= live_burst;
              rank_run_r  <= 1'b1;
              rank_line_r <= '0;
              rank_s2_r   <= 1'b0;
            end
          end
        end

        // Reads go back to back. The walk starts once they are all issued
        // and the ranking is done, and follows their responses.
        RC_READ: begin
          if (rd_issue) begin
            rd_left_r[rd_pick] <= 1'b0;
            ds_valid_r         <= 1'b1;
          end
          if (rd_left_r == '0 && rank_done) begin
            state_r     <= grow_try ? RC_PLAN : RC_LINE;
            mode_r      <= grow_try ? WALK_ALL : WALK_PLAIN;
            steady_count_r <= live_count_r - grow_live_r;
            walk_r      <= '0;
            tail_r      <= '0;
            asm_any_r   <= 1'b0;
            merge_r     <= 1'b0;
            moved_r     <= 1'b0;
          end
        end

        // Sizes only. The growing lines go last if every retry then fits in
        // the segment's chunks at its new size. Otherwise the first
        // candidate's line alone goes last if it fits there, and every line
        // is placed in offset order if not.
        RC_PLAN: begin
          if (plan_end) begin
            walk_r <= '0;
            tail_r <= '0;
            if (mode_r == WALK_ALL && !all_fit && grow_count_r != LCNT_W'(1)
                && grow_mask[grow_r.first] && live_line[grow_r.first]) begin
              mode_r <= WALK_FIRST;
            end else begin
              state_r <= RC_LINE;
              if ((mode_r == WALK_ALL) ? !all_fit : !single_fit_r) begin
                mode_r <= WALK_PLAIN;
              end
            end
          end else begin
            tail_r <= place + 9'(walk_size);
            walk_r <= walk_r + 1'b1;
            if (walk_grow) begin
              single_fit_r <= (grow_end <= room_r);
            end
          end
        end

        // Each burst is written as soon as the walk leaves it
        RC_LINE: begin
          merge_r <= step;
          if (merge_r) begin
            asm_data_r   <= merge_data;
            asm_poison_r <= merge_poison;
            if (line_bad) begin
              desc_r.poison[line_r] <= 1'b1;
            end
          end
          if (emit) begin
            ds_valid_r <= 1'b1;
            asm_any_r  <= 1'b0;
          end
          if (step) begin
            line_r      <= walk_line;
            old_burst_r <= walk_old[7:3];
            old_gran_r  <= walk_old[2:0];
            new_gran_r  <= place[2:0];
            size_r      <= walk_size;
            asm_burst_r <= place[7:3];
            tail_r      <= place + 9'(walk_size);
            walk_r      <= walk_r + 1'b1;
            if (!asm_any_r || emit) begin
              asm_data_r   <= '0;
              asm_poison_r <= '0;
            end
            asm_any_r   <= 1'b1;
            desc_r.offset[walk_line] <= place[7:0];
            if (place[7:0] != walk_old) begin
              moved_r <= 1'b1;
            end
          end
          if (!walk_more && (emit || !asm_any_r)) begin
            state_r <= RC_WAIT_B;
          end
        end

        // Writes parked on the segment go back only now, so they stay parked
        // and counted for most of the repack. They merge into the lock and
        // replay first at the unlock. A repack that made no room leaves its
        // write parked and the segment listed as full, or the write would
        // start the same repack again.
        RC_WAIT_B: begin
          if (wr_out_r == '0 && rd_out_r == '0 && !ds_valid_r) begin
            state_r      <= RC_FREE;
            o_unpark_seg <= made_room || !write_r;
            o_full       <= !made_room && write_r;
            desc_r.tail <= tail_r;
            for (int l = 0; l < LINES_PER_SEG; l++) begin
              if (!live_line[l]) begin
                desc_r.offset[l] <= '0;
              end
            end
            for (int k = 0; k < CHUNKS_PER_SEG; k++) begin
              if (3'(k) >= keep_chunks) begin
                desc_r.chunk[k] <= '0;
              end
            end
            free_idx_r <= '0;
          end
        end

        // Writes of other segments retry too, in case the repack returned
        // chunks they wait for. Those of this segment were placed by the
        // replay and stay as they are.
        RC_INSTALL: begin
          if (i_bg_ready) begin
            state_r        <= RC_IDLE;
            o_unpark_other <= !skip_r;
            o_done         <= 1'b1;
          end
        end

        RC_FREE: begin
          if (free_idx_r == 3'(CHUNKS_PER_SEG)) begin
            if (!i_seg_busy) begin
              state_r <= RC_INSTALL;
            end
          end else if (!o_push_valid || i_push_ready) begin
            free_idx_r <= free_idx_r + 1'b1;
          end
        end

        default: state_r <= RC_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Datapath registers
  // ==========================================================================

  // Stamp of the running job, kept from wrapping
  always_ff @(posedge i_clk) begin
    age_r <= rc_take ? i_now : age_keep(i_now, age_r);
  end

  // A demand age comes through registers after it was kept, so it is kept
  // again as a command takes it
  assign ds_age = age_keep(i_now, i_demand ? i_demand_age : age_r);

  always_ff @(posedge i_clk) begin
    if (rc_take) begin
      seg_r   <= i_rc_seg;
      write_r <= i_rc_write;
      force_r <= !i_rc_write && i_force;
      grow_r  <= i_rc_write ? i_rc_grow : '0;
    end else if (merge_take) begin
      grow_r  <= grow_set_merge(grow_r, i_merge_grow);
    end
    if (lock_take) begin
      old_chunk_r <= i_lock_desc.chunk;
    end

    // Growing lines rank above the others in the second order
    if (rank_run_r) begin
      logic [BIDX_W-1:0] l;
      l = rank_line_r[BIDX_W-1:0];
      rank_s2_line_r <= l;
      rank_s2_live_r <= live_line[l];
      for (int k = 0; k < LINES_PER_SEG; k++) begin
        rank_below_r[k]  <= live_line[k] && (desc_r.offset[k] < desc_r.offset[l]);
        grank_below_r[k] <= live_line[k] && ({grow_mask[k], desc_r.offset[k]}
                                             < {grow_mask[l], desc_r.offset[l]});
      end
    end
    if (rank_start) begin
      grow_count_r <= '0;
      grow_live_r  <= '0;
      grow_room_r  <= '0;
    end else if (rank_run_r && grow_mask[rank_line_r[BIDX_W-1:0]]) begin
      grow_count_r <= grow_count_r + 1'b1;
      grow_live_r  <= grow_live_r + LCNT_W'(live_line[rank_line_r[BIDX_W-1:0]]);
      grow_room_r  <= grow_room_r + 10'({grow_r.size[rank_line_r[BIDX_W-1:0]], 1'b0}) - 10'd1;
    end
    if (rank_start) begin
      live_count_r <= '0;
    end else if (rank_s2_r && rank_s2_live_r) begin
      if (rank_s2_line_r == grow_r.first) begin
        g_rank_r <= rank_value;
      end
      order_r[rank_value[BIDX_W-1:0]]   <= rank_s2_line_r;
      gorder_r[grank_value[BIDX_W-1:0]] <= rank_s2_line_r;
      live_count_r                      <= live_count_r + 1'b1;
    end

    if (rd_rsp) begin
      bad_r[rsp_burst] <= i_rsp.bus_error ? '1 : (i_rsp.uncorr | i_rsp.poisoned);
    end

    if (state_r == RC_DRAIN) begin
      rd_have_r <= '0;
    end else if (rd_rsp) begin
      rd_have_r[rsp_burst] <= 1'b1;
    end

    if (rd_issue) begin
      ds_req_r            <= '0;
      ds_req_r.write      <= 1'b0;
      ds_req_r.burst      <= {desc_r.chunk[rd_pick[4:3]], rd_pick[2:0]};
      ds_req_r.tag.kind   <= TAG_RECOMP;
      ds_req_r.tag.index  <= TAG_IDX_W'(rd_pick);
      ds_req_r.background <= !i_demand;
      ds_req_r.age        <= ds_age;
      ds_req_r.ignore     <= rd_ignore;
      ds_req_r.hole       <= rd_hole;
    end else if (emit) begin
      ds_req_r            <= '0;
      ds_req_r.write      <= 1'b1;
      ds_req_r.burst      <= {desc_r.chunk[asm_burst_r[4:3]], asm_burst_r[2:0]};
      ds_req_r.tag.kind   <= TAG_RECOMP;
      ds_req_r.tag.index  <= TAG_IDX_W'(asm_burst_r);
      ds_req_r.background <= !i_demand;
      ds_req_r.age        <= ds_age;
      ds_req_r.poison     <= merge_poison;
      ds_wdata_r          <= merge_data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ds_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid && !i_ds_ready |=> o_ds_valid && $stable(o_ds_req) && $stable(o_ds_wdata));

  a_bg_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bg_valid && !i_bg_ready |=> o_bg_valid && $stable(o_bg_done) && $stable(o_bg_seg)
                                  && $stable(o_bg_desc));

  a_push_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push_valid && !i_push_ready |=> o_push_valid && $stable(o_push_chunk));

  a_rsp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_rsp |-> (state_r == RC_READ || state_r == RC_PLAN || state_r == RC_LINE) && rd_out_r != '0);

  // A line is taken only from a burst whose response is in the buffer
  a_step_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step |-> live_burst[walk_old[7:3]] && !rd_left_r[walk_old[7:3]]);

  // A burst is written after its old contents have been read
  a_write_after_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ds_fire && ds_req_r.write |-> !rd_want_r[ds_req_r.tag.index[BIDX_W-1:0]]
                                  || rd_have_r[ds_req_r.tag.index[BIDX_W-1:0]]);

  a_wr_rsp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_rsp |-> wr_out_r != '0);

  // Repacking in offset order never moves a line up
  a_never_grows : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step && !walk_late |-> place <= 9'(walk_old));

  a_tail_shrinks : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == RC_WAIT_B && mode_r == WALK_PLAIN |-> tail_r <= desc_r.tail);

  // Every line stays within the segment's chunks, a lone growing line also
  // at its new size
  a_in_chunks : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step |-> 10'(place) + 10'(walk_size) <= room_r);

  a_grow_fits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step && walk_grow && (mode_r == WALK_FIRST || grow_count_r == LCNT_W'(1))
    |-> grow_end <= room_r);

  // The growing lines are the last of the order that places them last
  a_grow_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step && mode_r == WALK_ALL |-> grow_mask[walk_line] == walk_late);

  a_first_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step && walk_grow && mode_r == WALK_FIRST |-> walk_line == grow_r.first);

  // The set is closed while the ranking reads it
  a_set_closed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rank_run_r || rank_s2_r || state_r == RC_PLAN || state_r == RC_LINE |-> !merge_take);

  // Full report only for a write whose repack can make no room
  a_full_no_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_full |-> $past(write_r) && (($past(holes_r == '0) && state_r == RC_INSTALL)
                                  || ($past(!made_room) && state_r == RC_FREE)));

  // Locked places, to tell whether the repack changed the segment
  logic [LINES_PER_SEG-1:0][OFFSET_W-1:0] a_lock_offset_r;
  logic [TAIL_W-1:0]                      a_lock_tail_r;
  logic                                   a_changed;

  always_ff @(posedge i_clk) begin
    if (lock_take) begin
      a_lock_offset_r <= i_lock_desc.offset;
      a_lock_tail_r   <= i_lock_desc.tail;
    end
  end

  always_comb begin
    a_changed = (desc_r.tail != a_lock_tail_r);
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      if (live_line[l] && desc_r.offset[l] != a_lock_offset_r[l]) begin
        a_changed = 1'b1;
      end
    end
  end

  // A write's repack that changed a line's place or the tail retries the
  // writes parked on the segment, and one that changed neither lists it
  a_room_unparks : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == RC_FREE && $past(state_r == RC_WAIT_B) && write_r
    |-> o_unpark_seg == a_changed && o_full == !a_changed);

  // A forced candidate leaves its query for the lock right after the settle
  a_force_locks : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == RC_QUERY && settle_r == 2'(SETTLE) && force_r && !i_pause && i_threshold_en
    |=> state_r == RC_LOCK);

  a_retry_wait_query : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_retry_wait |-> o_retry && $past(state_r == RC_QUERY && query_wait_r == '1));

  a_lock_seg : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == RC_WAIT_LOCK && i_lock_valid |-> i_lock_seg == seg_r);
`endif

endmodule
