// ============================================================================
// tb_desc_cache.sv : descriptor cache unit testbench
// ============================================================================

module tb_desc_cache;
  import mcc_pkg::*;

  localparam int DESC_ENTRIES = 64;   // 8 sets, so evictions come early
  localparam int TRACKERS     = 48;   // more than MSHRS, so misses can run out of them
  localparam int SLOTS        = TRACKERS + RESERVED_SLOTS;
  localparam int SETS         = DESC_ENTRIES / DESC_WAYS;
  localparam int WATCHDOG     = 400000;
  localparam int RANDOM_OPS   = 3000;

  localparam logic [BURST_ADDR_W-1:0] DESC_BASE = 31'h0010_0000;
  localparam logic [CHUNK_W-1:0]      HOLDER    = 28'hF00_0000;  // model chunk not yet seen

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  `define CHECK(cond, msg) \
    if (!(cond)) begin \
      errors++; \
      $error("%0d: %s", cycle, msg); \
    end

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic [AGE_W-1:0]     now;
  cfg_t                 cfg;
  logic                 init;
  logic                 init_busy;
  logic                 init_hold;
  logic                 init_quiet;
  logic                 init_idle;
  logic                 flush;
  logic                 quiesced;
  logic                 flush_busy;
  logic                 flush_done;
  logic                 hold;
  logic                 req_valid;
  logic                 req_ready;
  logic                 write_room;
  pipe_req_t            req;
  logic [1:0]           bg_valid;
  logic [1:0]           bg_ready;
  pipe_req_t [1:0]      bg_req;
  desc_t                bg_desc;
  logic                 bop_valid;
  burst_op_t            bop;
  bop_mask_t            bop_mask;

  // A result with the masks that follow it one cycle after the take
  typedef struct packed {
    bop_e                    kind;
    logic [SLOT_W-1:0]       slot;
    logic [BURST_ADDR_W-1:0] burst;
    logic [2:0]              gran;
    logic [2:0]              code;
    logic [GRAN_W-1:0]       size;
    logic [GRANULES-1:0]     live;
    logic [GRANULES-1:0]     poison;
    logic [SEG_W-1:0]        seg;
    logic [SBURST_W-1:0]     sburst;
    logic [AGE_W-1:0]        age;
  } tb_bop_t;
  logic                 lock_valid;
  logic [SEG_W-1:0]     lock_seg;
  desc_t                lock_desc;
  logic                 rc_valid;
  logic                 rc_ready;
  logic [SEG_W-1:0]     rc_seg;
  logic                 rc_write;
  logic                 rc_drop;
  logic [SLOT_W-1:0]    rc_drop_slot;
  logic                 stk_valid;
  logic [CHUNK_W-1:0]   stk_chunk;
  logic                 stk_next_valid;
  logic [CHUNK_W-1:0]   stk_next_chunk;
  logic                 stk_pop;
  logic                 free_valid;
  logic                 free_ready;
  logic [CHUNK_W-1:0]   free_chunk;
  logic                 ds_valid;
  logic                 ds_ready;
  ds_req_t              ds_req;
  logic [DS_DATA_W-1:0] ds_wdata;
  logic                 rsp_valid;
  ds_rsp_t              rsp;
  logic [DS_DATA_W-1:0] rsp_data;
  logic                 demand_valid;
  logic [SEG_W-1:0]     demand_seg;
  logic                 pf_valid;
  logic                 pf_ready;
  logic [SEG_W-1:0]     pf_seg;
  logic                 pf_late;
  logic                 err_valid;
  logic                 err_ready;
  err_rec_t             err_rec;
  logic                 stat_hit;
  logic                 stat_miss;
  logic                 stat_pf_issued;
  logic                 stat_pf_useful;
  logic                 mark_valid;
  logic                 mark_ready;
  logic [SEG_W-1:0]     mark_seg;
  logic [SBURST_W-1:0]  mark_sburst;
  logic [GRANULES-1:0]  mark_gran;
  logic [BURST_ADDR_W-1:0] mark_burst;
  logic                 mark_done;
  logic [SEG_W-1:0]     mark_busy_seg;
  logic [SBURST_W-1:0]  mark_busy_sburst;
  logic [GRANULES-1:0]  mark_busy_gran;
  logic                 recomp_demand;
  logic [AGE_W-1:0]     recomp_demand_age;
  logic                 dealloc_retired;

  mcc_desc_cache #(
    .DESC_ENTRIES (DESC_ENTRIES),
    .TRACKERS     (TRACKERS),
    .PREFETCH_EN  (1'b1)
  ) u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_now            (now),
    .i_cfg            (cfg),
    .i_init           (init),
    .i_init_busy      (init_busy),
    .i_init_hold      (init_hold),
    .i_init_quiet     (init_quiet),
    .o_init_idle      (init_idle),
    .i_flush          (flush),
    .i_quiesced       (quiesced),
    .o_flush_busy     (flush_busy),
    .o_flush_done     (flush_done),
    .o_hold           (hold),
    .i_req_valid      (req_valid),
    .o_req_ready      (req_ready),
    .i_req            (req),
    .o_write_room     (write_room),
    .i_bg_valid       (bg_valid),
    .o_bg_ready       (bg_ready),
    .i_bg_req         (bg_req),
    .i_bg_desc        (bg_desc),
    .o_bop_valid      (bop_valid),
    .o_bop            (bop),
    .o_bop_mask       (bop_mask),
    .o_lock_valid     (lock_valid),
    .o_lock_seg       (lock_seg),
    .o_lock_desc      (lock_desc),
    .o_recomp_demand     (recomp_demand),
    .o_recomp_demand_age (recomp_demand_age),
    .i_mark_valid     (mark_valid),
    .o_mark_ready     (mark_ready),
    .i_mark_seg       (mark_seg),
    .i_mark_sburst    (mark_sburst),
    .i_mark_gran      (mark_gran),
    .i_mark_burst     (mark_burst),
    .o_mark_done      (mark_done),
    .o_mark_busy_seg  (mark_busy_seg),
    .o_mark_busy_sburst(mark_busy_sburst),
    .i_mark_busy_gran (mark_busy_gran),
    .o_rc_valid       (rc_valid),
    .i_rc_ready       (rc_ready),
    .o_rc_seg         (rc_seg),
    .o_rc_write       (rc_write),
    .o_rc_drop        (rc_drop),
    .o_rc_drop_slot   (rc_drop_slot),
    .i_stk_valid      (stk_valid),
    .i_stk_chunk      (stk_chunk),
    .i_stk_next_valid (stk_next_valid),
    .i_stk_next_chunk (stk_next_chunk),
    .o_stk_pop        (stk_pop),
    .o_free_valid     (free_valid),
    .i_free_ready     (free_ready),
    .o_free_chunk     (free_chunk),
    .o_dealloc_retired (dealloc_retired),
    .o_ds_valid       (ds_valid),
    .i_ds_ready       (ds_ready),
    .o_ds_req         (ds_req),
    .o_ds_wdata       (ds_wdata),
    .i_rsp_valid      (rsp_valid),
    .i_rsp            (rsp),
    .i_rsp_data       (rsp_data),
    .o_demand_valid   (demand_valid),
    .o_demand_seg     (demand_seg),
    .i_pf_valid       (pf_valid),
    .o_pf_ready       (pf_ready),
    .i_pf_seg         (pf_seg),
    .o_pf_late        (pf_late),
    .o_err_valid      (err_valid),
    .i_err_ready      (err_ready),
    .o_err_rec        (err_rec),
    .o_stat_hit       (stat_hit),
    .o_stat_miss      (stat_miss),
    .o_stat_pf_issued (stat_pf_issued),
    .o_stat_pf_useful (stat_pf_useful)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // ==========================================================================
  // Descriptor memory with random latency and back-pressure
  // ==========================================================================

  typedef struct {
    int                   due;
    ds_rsp_t              rsp;
    logic [DS_DATA_W-1:0] data;
  } pending_t;

  logic [DS_DATA_W-1:0] mem [int];
  bit                   bad_seg [int];
  pending_t             pending [$];
  int                   lat_min = 4;
  int                   lat_max = 12;
  int                   ds_ready_pct = 80;
  int                   fills = 0;
  int                   writebacks = 0;
  int                   pf_fills = 0;
  int                   outstanding_wb [int];
  int                   outstanding_rd [int];
  int                   pf_extra = 0;
  int                   pf_issue_at [int];
  int                   pf_rsp_at [int];
  int                   wb_issue_at [int];

  function automatic logic [DS_DATA_W-1:0] mem_read(input int seg);
    if (mem.exists(seg)) begin
      return mem[seg];
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ds_ready  <= 1'b0;
      rsp_valid <= 1'b0;
      pending.delete();
    end else begin
      pending_t entry;
      int       seg;
      int       pick;

      if (ds_valid && ds_ready) begin
        seg               = int'(ds_req.burst - DESC_BASE);
        entry.due         = cycle + $urandom_range(lat_max, lat_min);
        if (ds_req.tag.kind == TAG_PF) begin
          entry.due += pf_extra;
        end
        entry.rsp         = '0;
        entry.rsp.tag     = ds_req.tag;
        entry.rsp.write   = ds_req.write;
        entry.rsp.burst   = ds_req.burst;
        entry.data        = '0;
        `CHECK(ds_req.tag.kind == TAG_DESC || ds_req.tag.kind == TAG_PF, "bad downstream tag kind")
        if (ds_req.write) begin
          `CHECK(!outstanding_rd.exists(seg) || outstanding_rd[seg] == 0,
                 $sformatf("write-back of segment %0d issued while a read of it is in flight", seg))
          `CHECK(!outstanding_wb.exists(seg) || outstanding_wb[seg] == 0,
                 $sformatf("write-back of segment %0d issued while another is in flight", seg))
          mem[seg] = ds_wdata;
          wb_issue_at[seg] = cycle;
          writebacks++;
          if (outstanding_wb.exists(seg)) begin
            outstanding_wb[seg]++;
          end else begin
            outstanding_wb[seg] = 1;
          end
        end else begin
          `CHECK(!outstanding_wb.exists(seg) || outstanding_wb[seg] == 0,
                 "fill issued while a write-back of the segment is in flight")
          entry.data = mem_read(seg);
          if (outstanding_rd.exists(seg)) begin
            outstanding_rd[seg]++;
          end else begin
            outstanding_rd[seg] = 1;
          end
          if (bad_seg.exists(seg)) begin
            entry.rsp.uncorr = 8'h10;
          end
          if (ds_req.tag.kind == TAG_PF) begin
            pf_fills++;
            pf_issue_at[seg] = cycle;
          end else begin
            fills++;
          end
        end
        pending.push_back(entry);
      end
      ds_ready <= ($urandom_range(99, 0) < ds_ready_pct);

      // One response per cycle, the earliest that is due
      rsp_valid <= 1'b0;
      pick = -1;
      foreach (pending[i]) begin
        if (pending[i].due <= cycle && (pick < 0 || pending[i].due < pending[pick].due)) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        rsp_valid <= 1'b1;
        rsp       <= pending[pick].rsp;
        rsp_data  <= pending[pick].data;
        if (pending[pick].rsp.write) begin
          outstanding_wb[int'(pending[pick].rsp.burst - DESC_BASE)]--;
        end else begin
          outstanding_rd[int'(pending[pick].rsp.burst - DESC_BASE)]--;
        end
        if (!pending[pick].rsp.write && pending[pick].rsp.tag.kind == TAG_PF) begin
          pf_rsp_at[int'(pending[pick].rsp.burst - DESC_BASE)] = cycle;
        end
        pending.delete(pick);
      end else if ($urandom_range(7, 0) == 0) begin
        // responses for other requesters must be ignored
        rsp_valid    <= 1'b1;
        rsp          <= '0;
        rsp.tag.kind <= TAG_LINE;
        rsp_data     <= {16{32'hDEAD_BEEF}};
      end
    end
  end

  // ==========================================================================
  // Free stack and chunk release
  // ==========================================================================

  logic [CHUNK_W-1:0] stack [$];
  bit                 stack_off = 1'b0;
  logic [CHUNK_W-1:0] next_chunk = 28'h000_1000;
  bit                 popped [logic [CHUNK_W-1:0]];
  logic [CHUNK_W-1:0] freed [$];
  int                 free_ready_pct = 70;

  always @(posedge clk) begin
    if (!rst_n) begin
      stk_valid      <= 1'b0;
      stk_next_valid <= 1'b0;
      free_ready     <= 1'b0;
    end else begin
      if (stk_pop) begin
        `CHECK(stk_valid && stack.size() > 0, "pop of an empty stack")
        popped[stack[0]] = 1'b1;
        void'(stack.pop_front());
      end
      // Two offers, as the space manager registers them
      stk_valid      <= (stack.size() > 0) && !stack_off;
      stk_chunk      <= (stack.size() > 0) ? stack[0] : '0;
      stk_next_valid <= (stack.size() > 1) && !stack_off;
      stk_next_chunk <= (stack.size() > 1) ? stack[1] : '0;

      if (free_valid && free_ready) begin
        freed.push_back(free_chunk);
      end
      free_ready <= ($urandom_range(99, 0) < free_ready_pct);
    end
  end

  task automatic stack_fill(input int count);
    repeat (count) begin
      stack.push_back(next_chunk);
      next_chunk = next_chunk + 1'b1;
    end
  endtask

  // ==========================================================================
  // Request drivers
  // ==========================================================================

  pipe_req_t req_q [$];
  pipe_req_t bg_q [2][$];
  desc_t     bg_desc_q [$];
  int        req_gap_pct = 0;
  int        hs_cycle [SLOTS];

  // With room_gate set, the driver offers a write only in the cycle after the
  // pipeline showed room, as the tracker pool does, and otherwise offers the
  // first read in its queue
  bit        room_gate = 1'b0;
  int        offer_idx = 0;

  function automatic bit is_write_op(input pipe_op_e op);
    return op == OP_WRITE || op == OP_PWRITE;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        hs_cycle[req.slot] = cycle;
        req_q.delete(offer_idx);
      end
      if (!req_valid || req_ready) begin
        offer_idx = 0;
        if (room_gate && req_q.size() > 0 && is_write_op(req_q[0].op) && !write_room) begin
          offer_idx = -1;
          for (int i = 0; i < req_q.size(); i++) begin
            if (!is_write_op(req_q[i].op)) begin
              offer_idx = i;
              break;
            end
          end
        end
        if (req_q.size() > 0 && offer_idx >= 0 && $urandom_range(99, 0) >= req_gap_pct) begin
          req_valid <= 1'b1;
          req       <= req_q[offer_idx];
        end else begin
          req_valid <= 1'b0;
          offer_idx = 0;
        end
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_bg
    always @(posedge clk) begin
      if (!rst_n) begin
        bg_valid[p] <= 1'b0;
      end else begin
        if (bg_valid[p] && bg_ready[p]) begin
          void'(bg_q[p].pop_front());
          if (p == 0) begin
            void'(bg_desc_q.pop_front());
          end
        end
        if (!bg_valid[p] || bg_ready[p]) begin
          if (bg_q[p].size() > 0) begin
            bg_valid[p] <= 1'b1;
            bg_req[p]   <= bg_q[p][0];
            if (p == 0) begin
              bg_desc <= bg_desc_q[0];
            end
          end else begin
            bg_valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Result sinks
  // ==========================================================================

  typedef struct packed {
    logic [SEG_W-1:0] seg;
    logic             write;
  } rc_t_tb;

  tb_bop_t   got [SLOTS];
  bit        got_flag [SLOTS];
  bit        mask_due = 1'b0;
  int        mask_slot;
  int        bop_cycle [SLOTS];
  int        slot_order [$];
  rc_t_tb    rc_log [$];
  int        drop_log [$];
  bit        rc_hold = 1'b0;
  err_rec_t  err_log [$];
  desc_t     lock_log [$];
  int        hits = 0;
  int        misses = 0;
  int        pf_useful = 0;
  int        pf_late_count = 0;
  int        marks_done = 0;
  int        mark_done_cycle = 0;
  int        retired = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rc_ready  <= 1'b0;
      err_ready <= 1'b0;
    end else begin
      // Masks of the result taken in the previous cycle
      if (mask_due) begin
        got[mask_slot].live   = bop_mask.live;
        got[mask_slot].poison = bop_mask.poison;
        got_flag[mask_slot]   = 1'b1;
      end
      mask_due = 1'b0;
      if (bop_valid) begin
        `CHECK(!got_flag[bop.slot], $sformatf("second result for slot %0d", bop.slot))
        got[bop.slot]        = '{kind: bop.kind, slot: bop.slot, burst: bop.burst, gran: bop.gran,
                                 code: bop.code, size: bop.size, live: '0, poison: '0,
                                 seg: bop.seg, sburst: bop.sburst, age: bop.age};
        mask_due             = 1'b1;
        mask_slot            = int'(bop.slot);
        bop_cycle[bop.slot] = cycle;
        slot_order.push_back(int'(bop.slot));
      end
      if (rc_valid && rc_ready) begin
        rc_log.push_back('{seg: rc_seg, write: rc_write});
      end
      if (rc_drop) begin
        drop_log.push_back(int'(rc_drop_slot));
      end
      if (err_valid && err_ready) begin
        err_log.push_back(err_rec);
      end
      if (lock_valid) begin
        lock_log.push_back(lock_desc);
      end
      hits          += int'(stat_hit);
      misses        += int'(stat_miss);
      pf_useful     += int'(stat_pf_useful);
      pf_late_count += int'(pf_late);
      marks_done    += int'(mark_done);
      if (mark_done) begin
        mark_done_cycle = cycle;
      end
      retired       += int'(dealloc_retired);
      rc_ready  <= !rc_hold;
      err_ready <= 1'b1;
    end
  end

  // ==========================================================================
  // Reference placement, written from the storage rules
  // ==========================================================================

  desc_t              model [int];
  bit                 model_bad [int];
  tb_bop_t            expect_bop [SLOTS];
  bit                 expect_on [SLOTS];
  logic [CHUNK_W-1:0] expect_holder [SLOTS];
  logic [CHUNK_W-1:0] holder_map [logic [CHUNK_W-1:0]];
  logic [CHUNK_W-1:0] holder_next = HOLDER;
  logic [CHUNK_W-1:0] expect_free [$];
  bit                 model_stack_empty = 1'b0;
  bit                 slot_busy [SLOTS];

  function automatic int gsize(input int code);
    int sizes [8] = '{0, 1, 2, 3, 5, 3, 5, 8};
    return sizes[code];
  endfunction

  function automatic desc_t model_get(input int seg);
    if (model.exists(seg)) begin
      return model[seg];
    end
    return '0;
  endfunction

  // Granules of burst b held by live lines other than skip
  function automatic logic [7:0] burst_use(input desc_t d, input int b, input int skip,
                                           input bit poisoned_only);
    logic [7:0] use_mask = '0;
    for (int j = 0; j < 32; j++) begin
      int first;
      if (j == skip || d.code[j] == 0 || (poisoned_only && !d.poison[j])) begin
        continue;
      end
      first = int'(d.offset[j]);
      for (int g = first; g < first + gsize(int'(d.code[j])); g++) begin
        if (g / 8 == b) begin
          use_mask[g % 8] = 1'b1;
        end
      end
    end
    return use_mask;
  endfunction

  function automatic logic [CHUNK_W-1:0] resolve(input logic [CHUNK_W-1:0] chunk);
    if (chunk >= HOLDER && holder_map.exists(chunk)) begin
      return holder_map[chunk];
    end
    return chunk;
  endfunction

  // Apply one request to the model and return the expected result
  function automatic tb_bop_t model_apply(input pipe_req_t r, output logic [CHUNK_W-1:0] holder);
    desc_t     d;
    tb_bop_t   e;
    int        seg;
    int        line;
    int        old_code;
    int        old_size;
    int        old_off;
    int        n;
    int        target;
    bit        placed;

    seg      = int'(r.seg);
    d        = model_get(seg);
    line     = int'(r.line);
    old_code = int'(d.code[line]);
    old_size = gsize(old_code);
    old_off  = int'(d.offset[line]);
    holder   = '0;
    e        = '0;
    e.slot   = r.slot;
    e.age    = r.age;

    if (model_bad.exists(seg) && (r.op inside {OP_READ, OP_WRITE, OP_PREAD, OP_PWRITE})) begin
      e.kind = BOP_ERROR;
      return e;
    end

    case (r.op)
      OP_READ, OP_PREAD: begin
        if (old_code == 0) begin
          e.kind = BOP_DONE_ZERO;
        end else if (d.poison[line]) begin
          e.kind = BOP_ERROR;
        end else begin
          e.kind   = BOP_READ;
          e.burst  = {d.chunk[old_off / 64], 3'(old_off / 8)};
          e.gran   = 3'(old_off % 8);
          e.size   = GRAN_W'(old_size);
          e.code   = 3'(old_code);
          e.live   = burst_use(d, old_off / 8, line, 1'b0);
          e.poison = burst_use(d, old_off / 8, -1, 1'b1);
        end
      end

      OP_WRITE, OP_PWRITE: begin
        n = gsize(int'(r.code));
        if (r.code == 0) begin
          bit empty = 1'b1;
          e.kind              = BOP_DONE_ZERO;
          d.code[line]        = '0;
          d.offset[line]      = '0;
          d.poison[line]      = 1'b0;
          for (int j = 0; j < 32; j++) begin
            if (d.code[j] != 0) begin
              empty = 1'b0;
            end
          end
          if (empty) begin
            for (int k = 0; k < 4; k++) begin
              if (d.chunk[k] != 0) begin
                expect_free.push_back(d.chunk[k]);
              end
            end
            d = '0;
          end
        end else begin
          placed = 1'b0;
          target = old_off;
          if (old_code != 0 && n <= old_size) begin
            placed = 1'b1;
          end else if (old_code != 0 && old_off + old_size == int'(d.tail)
                       && old_off % 8 + n <= 8) begin
            // A growing line grows in place only where it ends at the tail
            placed = 1'b1;
            d.tail = TAIL_W'(old_off + n);
          end
          if (!placed) begin
            target = int'(d.tail);
            if (target % 8 + n > 8) begin
              target = (target / 8 + 1) * 8;
            end
            if (target >= 256) begin
              e.kind = BOP_PARK;
              return e;
            end
            if (d.chunk[target / 64] == 0) begin
              if (model_stack_empty) begin
                e.kind = BOP_PARK;
                return e;
              end
              holder                = holder_next;
              holder_next           = holder_next + 1'b1;
              d.chunk[target / 64]  = holder;
            end
            d.offset[line] = OFFSET_W'(target);
            d.tail         = TAIL_W'(target + n);
          end
          d.code[line]   = r.code;
          d.poison[line] = 1'b0;
          e.kind   = BOP_WRITE;
          e.burst  = {d.chunk[target / 64], 3'(target / 8)};
          e.gran   = 3'(target % 8);
          e.size   = GRAN_W'(n);
          e.code   = r.code;
          e.live   = burst_use(d, target / 8, line, 1'b0);
          e.poison = burst_use(d, target / 8, line, 1'b1);
        end
      end

      default: begin
      end
    endcase
    model[seg] = d;
    return e;
  endfunction

  // Compare a result with the expectation, field by field as the kind defines
  task automatic compare(input int slot);
    tb_bop_t   e;
    tb_bop_t   g;
    e = expect_bop[slot];
    g = got[slot];
    if (expect_holder[slot] != '0 && g.kind == BOP_WRITE) begin
      logic [CHUNK_W-1:0] chunk;
      chunk = g.burst[BURST_ADDR_W-1:3];
      `CHECK(popped.exists(chunk), $sformatf("slot %0d: chunk %h was never popped", slot, chunk))
      holder_map[expect_holder[slot]] = chunk;
    end
    e.burst[BURST_ADDR_W-1:3] = resolve(e.burst[BURST_ADDR_W-1:3]);
    `CHECK(g.kind == e.kind && g.slot == e.slot && g.age == e.age,
           $sformatf("slot %0d: kind %s expected %s", slot, g.kind.name(), e.kind.name()))
    if (e.kind == BOP_READ) begin
      `CHECK(g.burst == e.burst && g.gran == e.gran && g.size == e.size && g.code == e.code
             && g.live == e.live && g.poison == e.poison,
             $sformatf("slot %0d: read burst %h gran %0d size %0d live %b, expected %h %0d %0d %b",
                       slot, g.burst, g.gran, g.size, g.live, e.burst, e.gran, e.size, e.live))
    end
    if (e.kind == BOP_WRITE) begin
      `CHECK(g.burst == e.burst && g.gran == e.gran && g.size == e.size && g.code == e.code
             && g.live == e.live && g.poison == e.poison,
             $sformatf("slot %0d: write burst %h gran %0d size %0d live %b, expected %h %0d %0d %b",
                       slot, g.burst, g.gran, g.size, g.live, e.burst, e.gran, e.size, e.live))
    end
  endtask

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  task automatic get_slot(output int slot);
    slot = -1;
    while (slot < 0) begin
      for (int s = 0; s < TRACKERS; s++) begin
        if (!slot_busy[s]) begin
          slot = s;
          break;
        end
      end
      if (slot < 0) begin
        @(posedge clk);
      end
    end
    slot_busy[slot] = 1'b1;
  endtask

  function automatic pipe_req_t make_req(input pipe_op_e op, input int slot, input int seg,
                                         input int line, input int code);
    pipe_req_t r;
    r      = '0;
    r.op   = op;
    r.slot = SLOT_W'(slot);
    r.seg  = SEG_W'(seg);
    r.line = LINE_IDX_W'(line);
    r.code = 3'(code);
    r.size = GRAN_W'(gsize(code));
    // the stamp of the cycle count, as a tracker slot takes it
    r.age  = now;
    return r;
  endfunction

  // Model-checked request: expectation computed now, in issue order
  task automatic issue_slot(input pipe_op_e op, input int seg, input int line, input int code,
                            output int slot);
    pipe_req_t r;
    get_slot(slot);
    r                   = make_req(op, slot, seg, line, code);
    got_flag[slot]      = 1'b0;
    expect_bop[slot]    = model_apply(r, expect_holder[slot]);
    expect_on[slot]     = 1'b1;
    req_q.push_back(r);
  endtask

  task automatic issue(input pipe_op_e op, input int seg, input int line, input int code);
    int slot;
    issue_slot(op, seg, line, code, slot);
  endtask

  // Directed request: returns the result for hand-worked checks
  task automatic run(input pipe_op_e op, input int seg, input int line, input int code,
                     output tb_bop_t result);
    int        slot;
    pipe_req_t r;
    get_slot(slot);
    r              = make_req(op, slot, seg, line, code);
    got_flag[slot] = 1'b0;
    expect_on[slot] = 1'b0;
    req_q.push_back(r);
    while (!got_flag[slot]) begin
      @(posedge clk);
    end
    result          = got[slot];
    slot_busy[slot] = 1'b0;
  endtask

  // Retire model-checked results
  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (expect_on[s] && got_flag[s]) begin
        compare(s);
        expect_on[s]  = 1'b0;
        slot_busy[s]  = 1'b0;
      end
    end
  end

  task automatic wait_idle();
    bit busy;
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = (req_q.size() > 0) || req_valid || (bg_q[0].size() > 0) || (bg_q[1].size() > 0)
           || bg_valid != '0;
      for (int s = 0; s < SLOTS; s++) begin
        busy = busy || expect_on[s];
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic do_flush(output int written);
    int wb_start;
    int start;
    wait_idle();
    wb_start = writebacks;
    start  = cycle;
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    `CHECK(hold && flush_busy, "flush does not raise hold")
    repeat (2) @(posedge clk);
    quiesced <= 1'b1;
    while (!flush_done) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        `CHECK(0, "flush does not finish")
        break;
      end
    end
    quiesced <= 1'b0;
    @(posedge clk);
    `CHECK(!hold && !flush_busy, "hold stays after flush done")
    `CHECK(pending.size() == 0, "write-back responses outstanding at flush done")
    written = writebacks - wb_start;
  endtask

  task automatic check_mem(input int seg, input desc_t expected, input string what);
    desc_t image;
    image = desc_t'(mem_read(seg));
    `CHECK(image == expected, $sformatf("%s: segment %0d in memory %h, expected %h", what, seg,
                                        image, expected))
  endtask

  task automatic check_model_mem();
    foreach (model[seg]) begin
      desc_t d;
      d = model[seg];
      for (int k = 0; k < 4; k++) begin
        d.chunk[k] = resolve(d.chunk[k]);
      end
      check_mem(seg, d, "model");
    end
  endtask

  task automatic expect_kind(input tb_bop_t b, input bop_e kind, input string what);
    `CHECK(b.kind == kind, $sformatf("%s: kind %s, expected %s", what, b.kind.name(), kind.name()))
  endtask

  task automatic expect_place(input tb_bop_t b, input bop_e kind, input logic [CHUNK_W-1:0] chunk,
                              input int burst_in_chunk, input int gran, input int size,
                              input logic [7:0] live, input string what);
    expect_kind(b, kind, what);
    `CHECK(b.burst == {chunk, 3'(burst_in_chunk)} && b.gran == 3'(gran)
           && b.size == GRAN_W'(size) && b.live == live,
           $sformatf("%s: burst %h gran %0d size %0d live %b, expected %h %0d %0d %b", what,
                     b.burst, b.gran, b.size, b.live, {chunk, 3'(burst_in_chunk)}, gran, size, live))
  endtask

  function automatic desc_t line_set(input desc_t d, input int line, input int code,
                                     input int offset);
    d.code[line]   = 3'(code);
    d.offset[line] = OFFSET_W'(offset);
    return d;
  endfunction

  // ==========================================================================
  // Directed cases with hand-worked expectations
  // ==========================================================================

  // Segment 5: line 0 raw at 0, line 1 one granule at 8, line 2 two granules at 9, tail 11
  localparam int SEG_A = 5;

  task automatic test_hit_miss();
    desc_t     d;
    tb_bop_t   b;
    int        fills_before;
    int        hs;

    d          = '0;
    d          = line_set(d, 0, 7, 0);
    d          = line_set(d, 1, 1, 8);
    d          = line_set(d, 2, 2, 9);
    d.tail     = 9'd11;
    d.chunk[0] = 28'h100;
    mem[SEG_A] = d;

    fills_before = fills;
    run(OP_READ, SEG_A, 1, 0, b);
    // offset 8: chunk 0, burst 1, granule 0; line 2 holds granules 1 and 2 of that burst
    expect_place(b, BOP_READ, 28'h100, 1, 0, 1, 8'b0000_0110, "miss read line 1");
    `CHECK(fills == fills_before + 1, "miss did not fill once")

    run(OP_READ, SEG_A, 2, 0, b);
    expect_place(b, BOP_READ, 28'h100, 1, 1, 2, 8'b0000_0001, "hit read line 2");
    `CHECK(fills == fills_before + 1, "hit caused a fill")
    `CHECK(bop_cycle[b.slot] - hs_cycle[b.slot] == 2,
           $sformatf("hit latency %0d cycles", bop_cycle[b.slot] - hs_cycle[b.slot]))

    run(OP_READ, SEG_A, 5, 0, b);
    expect_kind(b, BOP_DONE_ZERO, "read of a zero line");
    run(OP_READ, SEG_A, 0, 0, b);
    expect_place(b, BOP_READ, 28'h100, 0, 0, 8, 8'b0000_0000, "read raw line 0");
  endtask

  task automatic test_placement();
    tb_bop_t   b;
    desc_t     d;
    int        written;

    cfg.recomp_threshold = 8'd9;
    rc_log.delete();

    // Line 2 grows 2 -> 5 granules: granules 3..5 of burst 1 are free, so it stays at 9
    // and the tail moves to 9 + 5 = 14
    run(OP_WRITE, SEG_A, 2, 4, b);
    expect_place(b, BOP_WRITE, 28'h100, 1, 1, 5, 8'b0000_0001, "growth in place");

    // Line 1 grows 1 -> 3: granule 9 is taken by line 2, so it moves to the tail.
    // Tail 14 is granule 6 of burst 1, and 6 + 3 crosses the burst, so it rounds to 16
    run(OP_WRITE, SEG_A, 1, 3, b);
    expect_place(b, BOP_WRITE, 28'h100, 2, 0, 3, 8'b0000_0000, "growth to tail with rounding");

    // Holes: tail 19 less live granules 8 + 3 + 5 is 3, below a threshold of 9
    repeat (6) @(posedge clk);
    `CHECK(rc_log.size() == 0, "threshold candidate below the threshold")

    // Line 0 shrinks 8 -> 2 and stays at offset 0; holes become 19 - 10 = 9
    run(OP_WRITE, SEG_A, 0, 2, b);
    expect_place(b, BOP_WRITE, 28'h100, 0, 0, 2, 8'b0000_0000, "shrink in place");
    repeat (6) @(posedge clk);
    `CHECK(rc_log.size() == 1 && rc_log[0].seg == SEG_W'(SEG_A) && !rc_log[0].write,
           "threshold recompaction candidate missing")
    rc_log.delete();
    cfg.recomp_threshold = 8'd200;

    // Line 3 (zero) becomes 3 granules: tail 19 is granule 3 of burst 2, fits, beside line 1
    run(OP_WRITE, SEG_A, 3, 3, b);
    expect_place(b, BOP_WRITE, 28'h100, 2, 3, 3, 8'b0000_0111, "new line at the tail");

    // Raw lines 4..8 at the tail: 22 rounds to 24, then 32, 40, 48, 56; tail ends at 64
    for (int l = 4; l <= 8; l++) begin
      run(OP_WRITE, SEG_A, l, 7, b);
      expect_place(b, BOP_WRITE, 28'h100, l - 1, 0, 8, 8'b0000_0000, $sformatf("raw line %0d", l));
    end

    // Tail 64 enters chunk 1, which is not allocated: the stack top is taken
    stack.delete();
    stack.push_back(28'h200);
    stack.push_back(28'h201);
    repeat (2) @(posedge clk);
    run(OP_WRITE, SEG_A, 9, 1, b);
    expect_place(b, BOP_WRITE, 28'h200, 0, 0, 1, 8'b0000_0000, "new chunk from the stack");
    `CHECK(stack.size() == 1 && stack[0] == 28'h201, "stack top not popped exactly once")

    // Expected descriptor after a flush, worked by hand
    d          = '0;
    d          = line_set(d, 0, 2, 0);
    d          = line_set(d, 1, 3, 16);
    d          = line_set(d, 2, 4, 9);
    d          = line_set(d, 3, 3, 19);
    for (int l = 4; l <= 8; l++) begin
      d = line_set(d, l, 7, 24 + 8 * (l - 4));
    end
    d          = line_set(d, 9, 1, 64);
    d.tail     = 9'd65;
    d.chunk[0] = 28'h100;
    d.chunk[1] = 28'h200;
    do_flush(written);
    `CHECK(written >= 1, "flush wrote nothing back")
    check_mem(SEG_A, d, "after placement");
    do_flush(written);
    `CHECK(written == 0, $sformatf("second flush wrote %0d entries", written))

    // Line 0 grows 2 -> 3. Granules 2 to 7 are free, but the line does not end
    // at the tail 65, so it moves there: chunk 1, burst 0, granule 1, beside line 9
    run(OP_WRITE, SEG_A, 0, 3, b);
    expect_place(b, BOP_WRITE, 28'h200, 0, 1, 3, 8'b0000_0001, "growth beside free granules");

    // Line 0 now ends at the tail 68 and grows 3 -> 5 in place within its burst
    run(OP_WRITE, SEG_A, 0, 4, b);
    expect_place(b, BOP_WRITE, 28'h200, 0, 1, 5, 8'b0000_0001, "growth at the tail in place");

    // Growth to 8 would cross the burst, so the line moves to the tail 70, rounded to 72
    run(OP_WRITE, SEG_A, 0, 7, b);
    expect_place(b, BOP_WRITE, 28'h200, 1, 0, 8, 8'b0000_0000, "growth at the tail across a burst");

    d          = line_set(d, 0, 7, 72);
    d.tail     = 9'd80;
    do_flush(written);
    check_mem(SEG_A, d, "after growth to the tail");
  endtask

  task automatic test_park();
    tb_bop_t   b;
    desc_t     d;
    int        seg;
    int        pops;

    // Empty stack: a new segment's first line needs chunk 0 and parks
    seg       = 9;
    stack_off = 1'b1;
    repeat (2) @(posedge clk);
    run(OP_WRITE, seg, 0, 1, b);
    expect_kind(b, BOP_PARK, "empty stack");
    repeat (6) @(posedge clk);
    `CHECK(rc_log.size() == 1 && rc_log[0].seg == SEG_W'(seg) && rc_log[0].write,
           "empty-stack park raised no write candidate")
    rc_log.delete();
    stack_off = 1'b0;
    stack.delete();
    stack.push_back(28'h300);
    repeat (2) @(posedge clk);
    run(OP_WRITE, seg, 0, 1, b);
    expect_place(b, BOP_WRITE, 28'h300, 0, 0, 1, 8'b0, "retry after push");

    // Four chunks full: tail 254 is granule 6 of burst 31, a 3-granule line rounds to 256
    seg = 17;
    d          = '0;
    d          = line_set(d, 0, 1, 0);
    d.tail     = 9'd254;
    d.chunk    = {28'h404, 28'h403, 28'h402, 28'h401};
    mem[seg]   = d;
    pops       = stack.size();
    run(OP_WRITE, seg, 1, 3, b);
    expect_kind(b, BOP_PARK, "segment full");
    repeat (6) @(posedge clk);
    `CHECK(rc_log.size() == 1 && rc_log[0].seg == SEG_W'(seg) && rc_log[0].write,
           "write-triggered recompaction candidate missing")
    `CHECK(stack.size() == pops, "park popped the stack")
    rc_log.delete();

    // With the candidate queue held full, each further park reports its slot.
    // Park k runs on slot k, so a report of the wrong slot is seen.
    rc_hold = 1'b1;
    drop_log.delete();
    repeat (2) @(posedge clk);
    for (int k = 0; k < 6; k++) begin
      for (int s = 0; s < k; s++) begin
        slot_busy[s] = 1'b1;
      end
      run(OP_WRITE, seg, 1, 3, b);
      for (int s = 0; s < k; s++) begin
        slot_busy[s] = 1'b0;
      end
      `CHECK(int'(b.slot) == k, $sformatf("park %0d ran on slot %0d", k, b.slot))
      expect_kind(b, BOP_PARK, $sformatf("segment full, park %0d", k));
      repeat (3) @(posedge clk);
      if (k < 4) begin
        `CHECK(drop_log.size() == 0, $sformatf("park %0d dropped with room in the queue", k))
      end else begin
        `CHECK(drop_log.size() == k - 3 && drop_log[k-4] == int'(b.slot),
               $sformatf("park %0d on a full queue reported %0d drops", k, drop_log.size()))
      end
    end
    rc_hold = 1'b0;
    repeat (6) @(posedge clk);
    `CHECK(rc_log.size() == 4, $sformatf("%0d candidates queued, expected 4", rc_log.size()))
    foreach (rc_log[k]) begin
      `CHECK(rc_log[k].seg == SEG_W'(seg) && rc_log[k].write, "queued candidate is not the park's")
    end
    rc_log.delete();
    drop_log.delete();
  endtask

  task automatic test_zero_free();
    tb_bop_t   b;
    int        written;

    // Zero every live line of segment 5; the last one returns chunks 100 and 200
    freed.delete();
    for (int l = 0; l <= 9; l++) begin
      run(OP_WRITE, SEG_A, l, 0, b);
      expect_kind(b, BOP_DONE_ZERO, $sformatf("zero write line %0d", l));
      if (l < 9) begin
        `CHECK(freed.size() == 0, "chunks freed before the segment is empty")
      end
    end
    run(OP_READ, SEG_A, 4, 0, b);
    expect_kind(b, BOP_DONE_ZERO, "read after zero");
    repeat (20) @(posedge clk);
    `CHECK(freed.size() == 2 && freed[0] == 28'h100 && freed[1] == 28'h200,
           $sformatf("freed %0d chunks", freed.size()))
    do_flush(written);
    check_mem(SEG_A, '0, "empty segment");
  endtask

  // Nine segments of one set: the ninth miss evicts, a dirty victim is written back
  task automatic test_evict_merge();
    tb_bop_t   b;
    desc_t     d;
    int        written;
    int        fills_before;
    int        wb_before;
    int        order [$];
    int        slot;
    pipe_req_t r;

    for (int k = 0; k < 9; k++) begin
      d          = '0;
      d          = line_set(d, 0, 1, 0);
      d.tail     = 9'd1;
      d.chunk[0] = 28'h500 + 28'(k);
      mem[3 + 8 * k] = d;
    end
    stack.delete();
    stack_fill(8);
    wb_before = writebacks;
    for (int k = 0; k < 8; k++) begin
      // line 1 (zero) grows to 2 granules beside line 0: granules 1, 2 of burst 0
      run(OP_WRITE, 3 + 8 * k, 1, 2, b);
      expect_place(b, BOP_WRITE, 28'h500 + 28'(k), 0, 1, 2, 8'b0000_0001,
                   $sformatf("dirtying segment %0d", 3 + 8 * k));
    end
    `CHECK(writebacks == wb_before, "write-back before any eviction")
    run(OP_READ, 3 + 64, 0, 0, b);
    expect_place(b, BOP_READ, 28'h508, 0, 0, 1, 8'b0, "ninth segment of the set");
    repeat (30) @(posedge clk);
    `CHECK(writebacks == wb_before + 1, "dirty victim not written back once")

    // Miss with merges: slow memory, four requests to one segment, then a hit in another set
    run(OP_READ, 12, 0, 0, b);
    lat_min = 60;
    lat_max = 60;
    fills_before = fills;
    slot_order.delete();
    for (int l = 0; l < 4; l++) begin
      get_slot(slot);
      r = make_req(l == 2 ? OP_WRITE : OP_READ, slot, 3 + 8 * 20, l, l == 2 ? 1 : 0);
      got_flag[slot] = 1'b0;
      order.push_back(slot);
      req_q.push_back(r);
    end
    get_slot(slot);
    r = make_req(OP_READ, slot, 12, 0, 0);
    got_flag[slot] = 1'b0;
    order.push_back(slot);
    req_q.push_back(r);
    while (slot_order.size() < 5) begin
      @(posedge clk);
    end
    `CHECK(slot_order[0] == order[4], "hit on another segment waited for the miss")
    for (int i = 0; i < 4; i++) begin
      `CHECK(slot_order[i + 1] == order[i], "merged requests out of order")
    end
    `CHECK(fills == fills_before + 1, $sformatf("%0d fills for one merged miss", fills - fills_before))
    `CHECK(got[order[2]].kind == BOP_WRITE, "merged write not placed")
    foreach (order[i]) begin
      slot_busy[order[i]] = 1'b0;
    end
    lat_min = 4;
    lat_max = 12;
    do_flush(written);
  endtask

  // Bad descriptor, deallocate, lock and unlock, scrub rewrite, descriptor fix
  task automatic test_background();
    tb_bop_t   b;
    desc_t     d;
    int        written;
    int        slot;
    pipe_req_t r;

    bad_seg[40] = 1'b1;
    err_log.delete();
    run(OP_READ, 40, 0, 0, b);
    expect_kind(b, BOP_ERROR, "bad descriptor");
    run(OP_WRITE, 40, 0, 1, b);
    expect_kind(b, BOP_ERROR, "write to bad descriptor");
    repeat (4) @(posedge clk);
    `CHECK(err_log.size() == 1 && err_log[0].kind == ERR_BAD_DESC
           && err_log[0].host_addr == HOST_ADDR_W'(40) << 11, "bad descriptor not logged once")
    bad_seg.delete(40);

    // Deallocate a segment with two chunks
    d          = '0;
    d          = line_set(d, 0, 7, 0);
    d          = line_set(d, 1, 7, 64);
    d.tail     = 9'd72;
    d.chunk[0] = 28'h600;
    d.chunk[1] = 28'h601;
    mem[44]    = d;
    freed.delete();
    r = make_req(OP_DEALLOC, TRACKERS + RSV_DEALLOC, 44, 0, 0);
    bg_q[0].push_back(r);
    bg_desc_q.push_back('0);
    repeat (60) @(posedge clk);
    `CHECK(freed.size() == 2, "deallocate did not free two chunks")
    `CHECK(retired == 1, $sformatf("%0d deallocate retirements for one", retired))
    // an empty segment that misses retires once after its fill
    r = make_req(OP_DEALLOC, TRACKERS + RSV_DEALLOC, 46, 0, 0);
    bg_q[0].push_back(r);
    bg_desc_q.push_back('0);
    repeat (60) @(posedge clk);
    `CHECK(retired == 2 && freed.size() == 2, "empty deallocate did not retire alone")
    run(OP_READ, 44, 1, 0, b);
    expect_kind(b, BOP_DONE_ZERO, "read after deallocate");

    // Lock: o_lock carries the descriptor, a read merges and waits for the unlock
    d          = '0;
    d          = line_set(d, 0, 1, 0);
    d          = line_set(d, 1, 1, 5);
    d.tail     = 9'd6;
    d.chunk[0] = 28'h700;
    mem[45]    = d;
    lock_log.delete();
    r = make_req(OP_RECOMP_LOCK, TRACKERS + RSV_RECOMP, 45, 0, 0);
    bg_q[0].push_back(r);
    bg_desc_q.push_back('0);
    while (lock_log.size() == 0) begin
      @(posedge clk);
    end
    `CHECK(lock_log[0] == d, "lock grant carries the wrong descriptor")
    get_slot(slot);
    r = make_req(OP_READ, slot, 45, 1, 0);
    got_flag[slot] = 1'b0;
    req_q.push_back(r);
    repeat (40) @(posedge clk);
    `CHECK(!got_flag[slot], "read of a locked segment did not wait")
    `CHECK(recomp_demand && recomp_demand_age == r.age, "waiting read not reported to recompaction")
    // a mark on the locked segment does not wait for the unlock
    mark(45, 0, 8'b0010_0000, 20);
    d = line_set(d, 1, 1, 1);
    d.tail = 9'd2;
    r = make_req(OP_RECOMP_DONE, TRACKERS + RSV_RECOMP, 45, 0, 0);
    bg_q[0].push_back(r);
    bg_desc_q.push_back(d);
    while (!got_flag[slot]) begin
      @(posedge clk);
    end
    expect_place(got[slot], BOP_READ, 28'h700, 0, 1, 1, 8'b0000_0001, "read after unlock");
    `CHECK(!recomp_demand, "recompaction demand stays after the unlock")
    slot_busy[slot] = 1'b0;

    // Scrub rewrite of burst 0 of segment 45 on the scrub slot
    r = make_req(OP_SCRUB_FIX, TRACKERS + RSV_SCRUB, 45, 0, 0);
    got_flag[TRACKERS + RSV_SCRUB] = 1'b0;
    bg_q[1].push_back(r);
    while (!got_flag[TRACKERS + RSV_SCRUB]) begin
      @(posedge clk);
    end
    b = got[TRACKERS + RSV_SCRUB];
    expect_kind(b, BOP_SCRUB, "scrub rewrite");
    `CHECK(b.burst == {28'h700, 3'd0} && b.live == 8'b0000_0011, "scrub rewrite burst or live")

    // Fix-up of burst 8, whose chunk the segment does not hold
    r = make_req(OP_SCRUB_FIX, TRACKERS + RSV_SCRUB, 45, 8, 0);
    got_flag[TRACKERS + RSV_SCRUB] = 1'b0;
    bg_q[1].push_back(r);
    repeat (40) @(posedge clk);
    `CHECK(bg_q[1].size() == 0, "scrub fix-up without a chunk was not taken")
    `CHECK(!got_flag[TRACKERS + RSV_SCRUB], "scrub fix-up without a chunk gave a burst op")

    do_flush(written);
    check_mem(45, d, "recompacted descriptor");

    // Descriptor fix on a clean entry forces one write-back
    r = make_req(OP_DESC_FIX, TRACKERS + RSV_SPARE, 45, 0, 0);
    bg_q[1].push_back(r);
    repeat (20) @(posedge clk);
    do_flush(written);
    `CHECK(written == 1, $sformatf("descriptor fix wrote back %0d entries", written))
    check_mem(45, d, "fixed descriptor");
  endtask

  // ==========================================================================
  // Demand age of reads waiting on a recompaction lock
  // ==========================================================================

  // Two reads merge into the locked entry, the older first or the younger
  // first, their stamps up to 700 cycles apart. The demand age promoted is
  // the oldest waiting stamp (Interface 3.4). Every wait stays below the
  // 768 cycles a stored stamp can show.
  localparam int LDA_SEG   = 7300;  // first of the segments, one per pair
  localparam int LDA_PAIRS = 10;

  task automatic test_lock_demand_age();
    int waits [LDA_PAIRS][2] = '{'{10, 700}, '{700, 10}, '{0, 520}, '{520, 0}, '{300, 301},
                                 '{301, 300}, '{100, 650}, '{650, 100}, '{40, 600}, '{600, 40}};
    desc_t            d;
    int               seg;
    int               slot [2];
    int               oldest;
    logic [AGE_W-1:0] base;
    logic [AGE_W-1:0] stamp [2];
    pipe_req_t        r;

    for (int p = 0; p < LDA_PAIRS; p++) begin
      seg        = LDA_SEG + p;
      d          = '0;
      d          = line_set(d, 0, 1, 0);
      d          = line_set(d, 1, 1, 5);
      d.tail     = 9'd6;
      d.chunk[0] = 28'hC00 + CHUNK_W'(16 * p);
      mem[seg]   = d;
      lock_log.delete();
      r = make_req(OP_RECOMP_LOCK, TRACKERS + RSV_RECOMP, seg, 0, 0);
      bg_q[0].push_back(r);
      bg_desc_q.push_back('0);
      while (lock_log.size() == 0) begin
        @(posedge clk);
      end
      base   = now;
      oldest = (waits[p][1] > waits[p][0]) ? 1 : 0;
      for (int i = 0; i < 2; i++) begin
        get_slot(slot[i]);
        r              = make_req(OP_READ, slot[i], seg, i, 0);
        r.age          = base - AGE_W'(waits[p][i]);
        stamp[i]       = r.age;
        got_flag[slot[i]] = 1'b0;
        req_q.push_back(r);
        while (req_q.size() > 0) begin
          @(posedge clk);
        end
        repeat (10) @(posedge clk);
        `CHECK(!got_flag[slot[i]], $sformatf("pair %0d: read %0d of a locked segment did not wait",
                                             p, i))
        `CHECK(recomp_demand && recomp_demand_age == stamp[(i == 0) ? 0 : oldest],
               $sformatf("pair %0d, waits %0d and %0d: demand age %0d after read %0d, expected %0d",
                         p, waits[p][0], waits[p][1], recomp_demand_age, i,
                         stamp[(i == 0) ? 0 : oldest]))
      end
      r = make_req(OP_RECOMP_DONE, TRACKERS + RSV_RECOMP, seg, 0, 0);
      bg_q[0].push_back(r);
      bg_desc_q.push_back(d);
      for (int i = 0; i < 2; i++) begin
        while (!got_flag[slot[i]]) begin
          @(posedge clk);
        end
        expect_kind(got[slot[i]], BOP_READ, $sformatf("pair %0d: read %0d after the unlock", p, i));
        slot_busy[slot[i]] = 1'b0;
      end
      repeat (2) @(posedge clk);
      `CHECK(!recomp_demand, $sformatf("pair %0d: recompaction demand stays after the unlock", p))
    end
  endtask

  // Init as the space manager runs it: busy at once, the pipeline closed once
  // it reports nothing in flight, the clear after the close has settled, and
  // the pipeline closed until the end
  int init_runs   = 0;
  int init_end_at = 0;

  task automatic init_cache(input int run_cycles);
    init_busy <= 1'b1;
    @(posedge clk);
    while (!init_idle) @(posedge clk);
    init_hold <= 1'b1;
    repeat (4) @(posedge clk);
    `CHECK(init_idle, "pipeline not idle once init holds it")
    init <= 1'b1;
    @(posedge clk);
    init <= 1'b0;
    init_runs++;
    repeat (run_cycles) @(posedge clk);
    init_hold   <= 1'b0;
    init_busy   <= 1'b0;
    init_end_at = cycle;
    @(posedge clk);
  endtask

  // From the clear to the end of init the pipeline takes nothing and issues
  // nothing downstream, and no probe is taken while init is busy
  logic init_running = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (init) init_running = 1'b1;
      if (!init_busy) init_running = 1'b0;
      if (init_running) begin
        `CHECK(!ds_valid, "descriptor command while init runs")
        `CHECK(!(req_valid && req_ready) && (bg_ready == '0), "request taken while init runs")
      end
      if (init_busy) begin
        `CHECK(!pf_ready, "prefetch probe taken while init is busy")
      end
    end
  end

  // Misses, a write-back and a prefetch fill outstanding when init starts
  // are carried out and answered before the cache is cleared. The pipeline
  // reports them until their results are out, and a request offered while
  // init holds the pipeline waits for the end of init.
  task automatic test_init_in_flight();
    tb_bop_t   b_read;
    tb_bop_t   b_write;
    tb_bop_t   b_late;
    desc_t     d;
    int        fills_before;
    int        pf_before;
    int        idle_at;
    int        done_at;

    d          = '0;
    d          = line_set(d, 0, 1, 0);
    d          = line_set(d, 1, 2, 1);
    d.tail     = 9'd3;
    d.chunk[0] = 28'h900;
    mem[40]    = d;
    mem[41]    = d;
    mem[43]    = d;
    wait_idle();
    lat_min      = 60;
    lat_max      = 80;
    fills_before = fills;
    pf_before    = pf_fills;
    idle_at      = -1;
    done_at      = -1;
    fork
      run(OP_READ, 40, 1, 0, b_read);
      run(OP_WRITE, 41, 0, 7, b_write);
      begin
        // a prefetch fill of a third segment
        pf_valid <= 1'b1;
        pf_seg   <= SEG_W'(43);
        @(posedge clk);
        while (!pf_ready) @(posedge clk);
        pf_valid <= 1'b0;
      end
      begin
        while (fills < fills_before + 2 || pf_fills == pf_before) @(posedge clk);
        init_busy <= 1'b1;
        @(posedge clk);
        while (!init_idle) @(posedge clk);
        idle_at = cycle;
      end
    join
    done_at = (bop_cycle[b_read.slot] > bop_cycle[b_write.slot]) ? bop_cycle[b_read.slot]
                                                                 : bop_cycle[b_write.slot];
    `CHECK(idle_at > done_at, $sformatf("pipeline idle at %0d before the last result at %0d",
                                        idle_at, done_at))
    expect_place(b_read, BOP_READ, 28'h900, 0, 1, 2, 8'b0000_0001, "read in flight at init");
    expect_kind(b_write, BOP_WRITE, "write in flight at init");
    `CHECK(pf_fills == pf_before + 1, "prefetch fill not issued")
    lat_min = 4;
    lat_max = 12;
    init_cache(40);
    // A request offered while init holds the pipeline is carried out after
    // it, and misses the cleared cache
    fills_before = fills;
    fork
      init_cache(30);
      begin
        repeat (3) @(posedge clk);
        run(OP_READ, 40, 1, 0, b_late);
      end
    join
    expect_place(b_late, BOP_READ, 28'h900, 0, 1, 2, 8'b0000_0001, "read offered during init");
    `CHECK(fills == fills_before + 1, "read offered during init did not miss the cleared cache")
    `CHECK(hs_cycle[b_late.slot] >= init_end_at, "read taken before the end of init")
  endtask

  // Init drops every entry without a write-back
  task automatic test_init();
    tb_bop_t   b;
    desc_t     d;
    int        wb_start;

    d          = '0;
    d          = line_set(d, 0, 1, 0);
    d.tail     = 9'd1;
    d.chunk[0] = 28'h800;
    mem[50]    = d;
    run(OP_WRITE, 50, 1, 1, b);
    expect_place(b, BOP_WRITE, 28'h800, 0, 1, 1, 8'b0000_0001, "write before init");
    wait_idle();
    wb_start = writebacks;
    init_cache(20);
    `CHECK(writebacks == wb_start, "init wrote back a dirty entry")
    run(OP_READ, 50, 1, 0, b);
    expect_kind(b, BOP_DONE_ZERO, "read after init refills the old descriptor");
  endtask

  // Back-to-back hits: one request per cycle
  task automatic test_throughput();
    int slots [$];
    int first;
    int last;
    int slot;
    pipe_req_t r;
    tb_bop_t   b;

    for (int k = 0; k < 4; k++) begin
      run(OP_READ, 100 + k, 0, 0, b);
    end
    for (int i = 0; i < 12; i++) begin
      get_slot(slot);
      r = make_req(OP_READ, slot, 100 + (i % 4), i, 0);
      got_flag[slot] = 1'b0;
      slots.push_back(slot);
      req_q.push_back(r);
    end
    foreach (slots[i]) begin
      while (!got_flag[slots[i]]) begin
        @(posedge clk);
      end
    end
    first = hs_cycle[slots[0]];
    last  = hs_cycle[slots[11]];
    `CHECK(last - first == 11, $sformatf("12 hits took %0d cycles to enter", last - first + 1))
    foreach (slots[i]) begin
      slot_busy[slots[i]] = 1'b0;
    end
  endtask

  // ==========================================================================
  // Write room
  // ==========================================================================

  // Writes that each take a new write-buffer entry are offered only after
  // room was shown, with reads of other lines queued behind them. No write
  // may be refused, the room must run out and come back, and reads must be
  // taken while writes wait for it.
  int room_offers;
  int room_refusals;
  int room_low_waits;
  int room_reads_past;
  bit room_watch = 1'b0;

  always @(posedge clk) begin
    if (rst_n && room_watch) begin
      // refusals for room only: the arbiter may still give the cycle to another requester
      if (req_valid && is_write_op(req.op)) begin
        if (!req_ready && !u_dut.u_arb.op_room[req.op]) room_refusals++;
        if (req_ready) room_offers++;
      end
      if (!write_room && req_q.size() > 0 && is_write_op(req_q[0].op)) begin
        room_low_waits++;
        if (req_valid && req_ready && !is_write_op(req.op)) room_reads_past++;
      end
    end
  end

  task automatic test_write_room();
    localparam int SEGS = 40;
    tb_bop_t b;
    for (int k = 0; k < SEGS; k++) begin
      run(OP_READ, 300 + k, 0, 0, b);
    end
    stack_fill(SEGS);
    room_offers     = 0;
    room_refusals   = 0;
    room_low_waits  = 0;
    room_reads_past = 0;
    room_gate       = 1'b1;
    room_watch      = 1'b1;
    for (int k = 0; k < SEGS; k++) begin
      issue(OP_WRITE, 300 + k, 1, 2);
      if (k % 4 == 3) issue(OP_READ, 300 + k - 3, 2, 0);
    end
    wait_idle();
    room_watch = 1'b0;
    room_gate  = 1'b0;
    `CHECK(room_offers == SEGS, $sformatf("%0d of %0d writes taken", room_offers, SEGS))
    `CHECK(room_refusals == 0, $sformatf("%0d cycles of a write refused after room was shown",
                                         room_refusals))
    `CHECK(room_low_waits > 0, "the write buffer never ran out of room")
    `CHECK(room_reads_past > 0, "no read was taken while a write waited for room")
    $display("write room: %0d writes, %0d cycles without room, %0d reads taken meanwhile",
             room_offers, room_low_waits, room_reads_past);
  endtask

  // ==========================================================================
  // Poison marks
  // ==========================================================================

  // Writes that the tracker pool would report as placed and waiting on a burst
  int                  busy_seg    = -1;
  int                  busy_sburst = 0;
  logic [GRANULES-1:0] busy_gran   = '0;

  // Tracker pool model for test_mark_pop: a write result taken waits at the
  // burst check, its granules reported busy from the cycle after the take
  bit                  pool_on     = 1'b0;
  logic [SEG_W-1:0]    pool_seg    = '0;
  logic [SBURST_W-1:0] pool_sburst = '0;
  logic [GRANULES-1:0] pool_gran   = '0;

  always @(posedge clk) begin
    if (!pool_on) begin
      pool_gran <= '0;
    end else if (bop_valid && bop.kind == BOP_WRITE) begin
      pool_seg    <= bop.seg;
      pool_sburst <= bop.sburst;
      pool_gran   <= GRANULES'((16'((16'd1 << bop.size) - 16'd1)) << bop.gran);
    end
  end

  always @(posedge clk) begin
    mark_busy_gran <= ((int'(mark_busy_seg) == busy_seg && int'(mark_busy_sburst) == busy_sburst)
                       ? busy_gran : '0)
                    | ((mark_busy_seg == pool_seg && mark_busy_sburst == pool_sburst)
                       ? pool_gran : '0);
  end

  function automatic logic [BURST_ADDR_W-1:0] burst_of(input int seg, input int sburst);
    desc_t d;
    d = desc_t'(mem_read(seg));
    return {d.chunk[sburst / 8], 3'(sburst % 8)};
  endfunction

  task automatic mark_at(input int seg, input int sburst, input logic [BURST_ADDR_W-1:0] burst,
                         input logic [GRANULES-1:0] gran, input int limit);
    int done_before;
    int start;
    done_before = marks_done;
    start  = cycle;
    mark_valid  <= 1'b1;
    mark_seg    <= SEG_W'(seg);
    mark_sburst <= SBURST_W'(sburst);
    mark_gran   <= gran;
    mark_burst  <= burst;
    @(posedge clk);
    while (!mark_ready) begin
      @(posedge clk);
    end
    mark_valid <= 1'b0;
    while (marks_done == done_before && cycle - start < limit) begin
      @(posedge clk);
    end
    `CHECK(marks_done == done_before + 1,
           $sformatf("mark on segment %0d not done in %0d cycles", seg, limit))
  endtask

  task automatic mark(input int seg, input int sburst, input logic [GRANULES-1:0] gran,
                      input int limit);
    mark_at(seg, sburst, burst_of(seg, sburst), gran, limit);
  endtask

  // Segment 60: line 0 one granule at 0, line 1 two at 1, line 2 one at 8
  task automatic test_mark();
    desc_t     d;
    tb_bop_t   b;
    int        written;
    int        slot;
    pipe_req_t r;

    d          = '0;
    d          = line_set(d, 0, 1, 0);
    d          = line_set(d, 1, 2, 1);
    d          = line_set(d, 2, 1, 8);
    d.tail     = 9'd9;
    d.chunk[0] = 28'h800;
    mem[60]    = d;
    mem[62]    = d;

    // Not cached: the mark reads the descriptor itself and writes it back
    mark(60, 0, 8'b0000_0100, 200);
    repeat (30) @(posedge clk);
    d.poison[1] = 1'b1;
    check_mem(60, d, "marked without a cached copy");
    run(OP_PREAD, 60, 1, 0, b);
    expect_kind(b, BOP_ERROR, "first pass of a marked line");
    `CHECK(b.poison == 8'b0000_0110, "marked line's granules not on its error")
    run(OP_READ, 60, 0, 0, b);
    expect_place(b, BOP_READ, 28'h800, 0, 0, 1, 8'b0000_0110, "neighbour of a marked line");

    // Cached: done within the pipeline, entry dirty
    mark(60, 1, 8'b0000_0001, 8);
    run(OP_READ, 60, 2, 0, b);
    expect_kind(b, BOP_ERROR, "read of a line marked in the cache");
    do_flush(written);
    d.poison[2] = 1'b1;
    `CHECK(written == 1, "marked entry not written back")
    check_mem(60, d, "marked in the cache");

    // A full write clears the mark
    run(OP_WRITE, 60, 2, 1, b);
    expect_kind(b, BOP_WRITE, "full write of a marked line");
    run(OP_READ, 60, 2, 0, b);
    expect_kind(b, BOP_READ, "read after the full write");

    // Fill under way: applied as the fill is installed, and done then
    lat_min = 80;
    lat_max = 80;
    get_slot(slot);
    r = make_req(OP_READ, slot, 62, 2, 0);
    got_flag[slot] = 1'b0;
    req_q.push_back(r);
    repeat (10) @(posedge clk);
    mark(62, 1, 8'b0000_0001, 100);
    `CHECK(cycle - hs_cycle[slot] >= 70, "mark on a fill under way done before the fill")
    while (!got_flag[slot]) begin
      @(posedge clk);
    end
    expect_kind(got[slot], BOP_ERROR, "read that waited on the fill of a marked segment");
    slot_busy[slot] = 1'b0;
    lat_min = 4;
    lat_max = 12;
    do_flush(written);
    d.poison = '0;
    d.poison[2] = 1'b1;
    d = line_set(d, 2, 1, 8);
    check_mem(62, d, "marked on its fill");
  endtask

  // Burst 0 of each segment: line 0 at granules 0-1, line 1 at 2-4, line 2 at 5-7
  function automatic desc_t three_lines(input logic [CHUNK_W-1:0] chunk);
    desc_t d;
    d          = '0;
    d          = line_set(d, 0, 2, 0);
    d          = line_set(d, 1, 3, 2);
    d          = line_set(d, 2, 3, 5);
    d.tail     = 9'd8;
    d.chunk[0] = chunk;
    return d;
  endfunction

  // Lines whose granules a later write holds, or that left the burst, keep their bit clear
  task automatic test_mark_scope();
    desc_t     d;
    tb_bop_t   b;
    int        slot;
    int        fills_before;
    int        written;
    pipe_req_t r;

    for (int k = 0; k < 4; k++) begin
      mem[64 + k] = three_lines(28'hA00 + 28'(16 * k));
    end

    // Line 1 held by a write that waits at the burst check
    run(OP_READ, 64, 2, 0, b);
    busy_seg   = 64;
    busy_sburst = 0;
    busy_gran  = 8'b0001_1100;
    mark(64, 0, 8'b0001_1111, 20);
    busy_gran  = '0;
    run(OP_READ, 64, 0, 0, b);
    expect_kind(b, BOP_ERROR, "line outside the busy granules");
    run(OP_READ, 64, 1, 0, b);
    expect_kind(b, BOP_READ, "line held by a later write");

    // Line 1 rewritten in place. Its result leaves at once and waits at the
    // burst check, so the tracker pool reports its granules busy.
    run(OP_READ, 65, 2, 0, b);
    get_slot(slot);
    r = make_req(OP_WRITE, slot, 65, 1, 3);
    got_flag[slot] = 1'b0;
    req_q.push_back(r);
    while (!got_flag[slot]) begin
      @(posedge clk);
    end
    expect_place(got[slot], BOP_WRITE, 28'hA10, 0, 2, 3, 8'b1110_0011, "rewrite in place");
    busy_seg    = 65;
    busy_sburst = 0;
    busy_gran   = 8'b0001_1100;
    mark(65, 0, 8'b0001_1100, 20);
    busy_gran   = '0;
    slot_busy[slot] = 1'b0;
    run(OP_READ, 65, 1, 0, b);
    expect_kind(b, BOP_READ, "line held by the rewrite at the burst check");
  endtask

  // Reads looked up around a mark of their burst. The burst check takes
  // every result at once, so only a result that is in the queue in the
  // cycles of the mark can miss it. A result taken in or after the cycle of
  // the done pulse carries the marked granules, from its own lookup or added
  // beside the queue. A read of another burst keeps its poison.
  task automatic test_mark_queued_read();
    tb_bop_t   b;
    int        slot;
    int        other;
    int        after;
    pipe_req_t r;

    // The read enters up to seven cycles before the mark or after it
    after = 0;
    for (int k = 0; k < 16; k++) begin
      mem[72 + k] = three_lines(28'hA80 + 28'(16 * k));
      run(OP_READ, 72 + k, 2, 0, b);
    end
    mem[71] = three_lines(28'hA70);
    run(OP_READ, 71, 2, 0, b);
    for (int k = 0; k < 16; k++) begin
      get_slot(slot);
      get_slot(other);
      fork
        begin
          repeat ((k < 8) ? 0 : k - 8) @(posedge clk);
          r = make_req(OP_READ, slot, 72 + k, 0, 0);
          got_flag[slot] = 1'b0;
          req_q.push_back(r);
          r = make_req(OP_READ, other, 71, 0, 0);
          got_flag[other] = 1'b0;
          req_q.push_back(r);
        end
        begin
          repeat ((k < 8) ? k : 0) @(posedge clk);
          mark(72 + k, 0, 8'b1110_0000, 20);
        end
      join
      while (!got_flag[slot] || !got_flag[other]) begin
        @(posedge clk);
      end
      expect_kind(got[slot], BOP_READ, "read around a mark");
      if (bop_cycle[slot] >= mark_done_cycle) begin
        after++;
        `CHECK((got[slot].poison & 8'b1110_0000) == 8'b1110_0000,
               $sformatf("read taken %0d cycles after a mark: poison %b",
                         bop_cycle[slot] - mark_done_cycle, got[slot].poison))
      end
      expect_kind(got[other], BOP_READ, "read of another burst around a mark");
      `CHECK(got[other].poison == '0,
             $sformatf("read of another burst around a mark: poison %b", got[other].poison))
      slot_busy[slot]  = 1'b0;
      slot_busy[other] = 1'b0;
    end
    `CHECK(after != 0, "no read taken in or after the cycle of a mark's done pulse")
    $display("mark queued read: %0d of 16 reads taken in or after the done cycle", after);
  endtask

  // ==========================================================================
  // Mark granted in the cycle a write result leaves the queue
  // ==========================================================================

  // Burst 0: line 0 at granules 0-1, line 1 at 2-4. Burst 1: line 2 at 0-1,
  // line 3 at 2-4. Line 3 is rewritten in place while a mark of the segment
  // is looked up, at a swept offset, so that the write's result leaves the
  // queue in the cycle of the mark's grant for one offset. A write placed in
  // the burst after the group keeps its line unmarked (Microarchitecture,
  // section 4.3, and Interface 4.8). Case 0 marks burst 1, the burst of the
  // write; case 1 marks burst 0 at the granules the write holds in burst 1.
  localparam int MPOP_SEG  = 7100;  // first of the segments, one per case and offset
  localparam int MPOP_RUNS = 16;

  int mpop_seg   = -1;
  int mpop_meets = 0;

  // Grant of the mark in the cycle its segment's write result is popped
  always @(posedge clk) begin
    if (rst_n && mpop_seg >= 0 && u_dut.u_mark.i_look_grant && u_dut.u_mark.i_bop_pop
        && u_dut.u_mark.shadow_write_r[u_dut.u_mark.shadow_head_r]
        && int'(u_dut.u_mark.shadow_seg_r[u_dut.u_mark.shadow_head_r]) == mpop_seg) begin
      mpop_meets++;
    end
  end

  function automatic desc_t two_bursts(input logic [CHUNK_W-1:0] chunk);
    desc_t d;
    d          = '0;
    d          = line_set(d, 0, 2, 0);
    d          = line_set(d, 1, 3, 2);
    d          = line_set(d, 2, 2, 8);
    d          = line_set(d, 3, 3, 10);
    d.tail     = 9'd13;
    d.chunk[0] = chunk;
    return d;
  endfunction

  task automatic test_mark_pop();
    tb_bop_t             b;
    int                  slot;
    int                  seg;
    int                  meets_before;
    int                  mark_sb;
    logic [GRANULES-1:0] gran;
    logic [CHUNK_W-1:0]  chunk;
    pipe_req_t           r;

    for (int c = 0; c < 2; c++) begin
      meets_before = mpop_meets;
      mark_sb      = (c == 0) ? 1 : 0;
      gran         = (c == 0) ? 8'b0001_1111 : 8'b0001_1100;
      for (int k = 0; k < MPOP_RUNS; k++) begin
        seg      = MPOP_SEG + MPOP_RUNS * c + k;
        chunk    = 28'hB00 + CHUNK_W'(16 * (MPOP_RUNS * c + k));
        mem[seg] = two_bursts(chunk);
        run(OP_READ, seg, 0, 0, b);
        expect_kind(b, BOP_READ, "read that caches the segment");
        mpop_seg = seg;
        pool_on  = 1'b1;
        get_slot(slot);
        fork
          begin
            repeat ((k < 8) ? 0 : k - 8) @(posedge clk);
            r = make_req(OP_WRITE, slot, seg, 3, 3);
            got_flag[slot] = 1'b0;
            req_q.push_back(r);
          end
          begin
            repeat ((k < 8) ? k : 0) @(posedge clk);
            mark(seg, mark_sb, gran, 40);
          end
        join
        while (!got_flag[slot]) begin
          @(posedge clk);
        end
        expect_place(got[slot], BOP_WRITE, chunk, 1, 2, 3, 8'b0000_0011,
                     $sformatf("rewrite in place around a mark, case %0d offset %0d", c, k));
        slot_busy[slot] = 1'b0;
        pool_on  = 1'b0;
        mpop_seg = -1;
        repeat (2) @(posedge clk);
        run(OP_READ, seg, 3, 0, b);
        expect_kind(b, BOP_READ, $sformatf("line of the write, case %0d offset %0d", c, k));
        run(OP_READ, seg, 0, 0, b);
        expect_kind(b, BOP_READ, $sformatf("line outside the mark, case %0d offset %0d", c, k));
        if (c == 0) begin
          run(OP_READ, seg, 2, 0, b);
          expect_kind(b, BOP_ERROR, $sformatf("marked line of burst 1, offset %0d", k));
          run(OP_READ, seg, 1, 0, b);
          expect_kind(b, BOP_READ, $sformatf("line of burst 0, offset %0d", k));
        end else begin
          run(OP_READ, seg, 1, 0, b);
          expect_kind(b, BOP_ERROR, $sformatf("marked line of burst 0, offset %0d", k));
          run(OP_READ, seg, 2, 0, b);
          expect_kind(b, BOP_READ, $sformatf("line of burst 1, offset %0d", k));
        end
      end
      `CHECK(mpop_meets > meets_before,
             $sformatf("case %0d: no mark granted in the cycle its write left the queue", c))
    end
    $display("mark pop: %0d grants met the pop of a write of their segment", mpop_meets);
  endtask

  // Marks that meet the fill of their segment at every offset around its return
  task automatic test_mark_race();
    localparam int LAT = 40;
    desc_t     d;
    desc_t     marked;
    int        written;
    int        slot;
    int        seg;
    pipe_req_t r;

    d          = '0;
    d          = line_set(d, 0, 1, 0);
    d          = line_set(d, 2, 1, 8);
    d.tail     = 9'd9;
    d.chunk[0] = 28'h900;
    marked           = d;
    marked.poison[2] = 1'b1;
    lat_min = LAT;
    lat_max = LAT;
    for (int k = 0; k < 24; k++) begin
      seg      = 3000 + 8 * k + (k % 8);
      mem[seg] = d;
      get_slot(slot);
      r = make_req(OP_READ, slot, seg, 2, 0);
      got_flag[slot] = 1'b0;
      req_q.push_back(r);
      repeat (LAT - 12 + k) @(posedge clk);
      mark(seg, 1, 8'b0000_0001, 300);
      while (!got_flag[slot]) begin
        @(posedge clk);
      end
      if (bop_cycle[slot] >= mark_done_cycle + 4) begin
        expect_kind(got[slot], BOP_ERROR, $sformatf("read after the mark, offset %0d", k));
      end
      slot_busy[slot] = 1'b0;
    end
    lat_min = 4;
    lat_max = 12;
    do_flush(written);
    for (int k = 0; k < 24; k++) begin
      check_mem(3000 + 8 * k + (k % 8), marked, $sformatf("mark at offset %0d", k));
    end
  endtask

  // ==========================================================================
  // Mark of a segment whose prefetch fill is outstanding
  // ==========================================================================

  // The prefetch read of a segment that is not cached is slow, and a mark of
  // the segment arrives after the read was issued, at a swept offset. The
  // mark drops the prefetch entry, reads the descriptor itself and queues
  // the marked copy, whose write-back must wait for the prefetch response
  // (Interface 2.5). The dropped fill is never installed, so the line stays
  // marked in the cache and in memory.
  localparam int PFM_RUNS = 12;
  localparam int PFM_LAT  = 150;
  localparam int PFM_SEG  = 7000;  // first of the segments, one per offset

  task automatic test_mark_prefetch_order();
    desc_t     d;
    desc_t     marked;
    tb_bop_t   b;
    int        written;
    int        seg;
    int        start;
    int        raced;

    d          = '0;
    d          = line_set(d, 0, 1, 0);
    d          = line_set(d, 1, 2, 1);
    d.tail     = 9'd3;
    d.chunk[0] = 28'hA00;
    marked           = d;
    marked.poison[1] = 1'b1;
    raced = 0;
    for (int k = 0; k < PFM_RUNS; k++) begin
      seg      = PFM_SEG + 8 * k + (k % 8);
      mem[seg] = d;
      pf_issue_at.delete(seg);
      pf_rsp_at.delete(seg);
      wb_issue_at.delete(seg);
      pf_extra = PFM_LAT;

      // probe the segment and wait for its read
      while (!pf_ready) begin
        @(posedge clk);
      end
      pf_valid <= 1'b1;
      pf_seg   <= SEG_W'(seg);
      @(posedge clk);
      pf_valid <= 1'b0;
      start = cycle;
      while (!pf_issue_at.exists(seg) && cycle - start < 200) begin
        @(posedge clk);
      end
      `CHECK(pf_issue_at.exists(seg), $sformatf("run %0d: prefetch of segment %0d not issued", k, seg))

      // mark while the prefetch read is out
      repeat (2 + 9 * k) @(posedge clk);
      mark(seg, 0, 8'b0000_0100, 400);
      start = cycle;
      while (!wb_issue_at.exists(seg) && cycle - start < 2 * PFM_LAT) begin
        @(posedge clk);
      end
      `CHECK(wb_issue_at.exists(seg), $sformatf("run %0d: marked copy not written back", k))
      `CHECK(pf_rsp_at.exists(seg) && wb_issue_at[seg] > pf_rsp_at[seg],
             $sformatf("run %0d: write-back at %0d before the prefetch response", k,
                       wb_issue_at.exists(seg) ? wb_issue_at[seg] : -1))
      if (pf_issue_at.exists(seg) && pf_rsp_at.exists(seg) && pf_rsp_at[seg] > mark_done_cycle) begin
        raced++;
      end
      pf_extra = 0;
      repeat (20) @(posedge clk);

      // the line reads marked, so the prefetch fill was not installed
      run(OP_PREAD, seg, 1, 0, b);
      expect_kind(b, BOP_ERROR, $sformatf("run %0d: marked line after the prefetch response", k));
      run(OP_READ, seg, 0, 0, b);
      expect_kind(b, BOP_READ, $sformatf("run %0d: neighbour of the marked line", k));
    end
    `CHECK(raced == PFM_RUNS, $sformatf("prefetch response after the mark in %0d of %0d runs",
                                        raced, PFM_RUNS))
    do_flush(written);
    for (int k = 0; k < PFM_RUNS; k++) begin
      check_mem(PFM_SEG + 8 * k + (k % 8), marked, $sformatf("mark over a prefetch, run %0d", k));
    end
  endtask

  // ==========================================================================
  // Hits pass misses that find no MSHR or no victim
  // ==========================================================================

  localparam int HOT_SEG     = 300;   // set 4
  localparam int COLD_MISSES = 36;    // five or six segments in each other set
  localparam int SLOW_LAT    = 400;

  task automatic test_nonblocking();
    int        hot [$];
    int        cold [$];
    int        slot;
    int        base_lat;
    int        start;
    int        active_max;
    int        held_max;
    bit        watching;
    int        written;
    pipe_req_t r;
    tb_bop_t   b;

    // Idle hit latency from handshake to result
    run(OP_WRITE, HOT_SEG, 0, 1, b);
    run(OP_READ, HOT_SEG, 0, 0, b);
    base_lat = bop_cycle[b.slot] - hs_cycle[b.slot];

    model_stack_empty = 1'b0;
    stack_fill(64);
    lat_min      = SLOW_LAT;
    lat_max      = SLOW_LAT;
    ds_ready_pct = 100;
    start        = cycle;
    for (int i = 0; i < COLD_MISSES; i++) begin
      int seg;
      seg = 2000 + 8 * (i / 7) + (i % 7 < 4 ? i % 7 : i % 7 + 1);
      issue(i % 3 == 0 ? OP_WRITE : OP_READ, seg, i % 32, i % 3 == 0 ? 2 : 0);
      cold.push_back(seg);
    end
    // second requests to some of them merge behind the first, held or not
    for (int i = 0; i < COLD_MISSES; i += 9) begin
      issue(OP_READ, cold[i], i % 32, 0);
    end
    for (int i = 0; i < 8; i++) begin
      get_slot(slot);
      r = make_req(OP_READ, slot, HOT_SEG, 0, 0);
      got_flag[slot] = 1'b0;
      hot.push_back(slot);
      req_q.push_back(r);
    end

    active_max = 0;
    held_max   = 0;
    watching   = 1'b1;
    while (watching) begin
      @(posedge clk);
      if (int'(u_dut.mshr_active_count) > active_max) begin
        active_max = int'(u_dut.mshr_active_count);
      end
      if (int'(u_dut.u_mshr.u_hold.hold_count_r) > held_max) begin
        held_max = int'(u_dut.u_mshr.u_hold.hold_count_r);
      end
      watching = 1'b0;
      foreach (hot[i]) begin
        watching = watching || !got_flag[hot[i]];
      end
    end
    `CHECK(cycle - start < SLOW_LAT, "hits waited for the fills of earlier misses")
    foreach (hot[i]) begin
      `CHECK(bop_cycle[hot[i]] - hs_cycle[hot[i]] == base_lat,
             $sformatf("hit took %0d cycles behind held misses, %0d when idle",
                       bop_cycle[hot[i]] - hs_cycle[hot[i]], base_lat))
      `CHECK(got[hot[i]].kind == BOP_READ, "hit result")
      slot_busy[hot[i]] = 1'b0;
    end
    `CHECK(active_max == MSHRS, $sformatf("only %0d MSHRs in use at once", active_max))
    `CHECK(held_max > 0, "no miss was held")
    wait_idle();
    do_flush(written);
    $display("nonblocking: idle hit %0d cycles, %0d MSHRs in use, up to %0d misses held",
             base_lat, active_max, held_max);
    lat_min      = 4;
    lat_max      = 12;
    ds_ready_pct = 80;
  endtask

  // ==========================================================================
  // Append that meets a fill answering the only element of its own list
  // ==========================================================================

  // Cycles in which a demand fill answers the read at the head of its list
  // from the fill, and those in which an operation of the same segment
  // merges into that list while its only element leaves with the fill
  int fill_answers       = 0;
  int append_meets_fill  = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.fill_answer) begin
      fill_answers++;
    end
    if (rst_n && u_dut.u_mshr.i_append && u_dut.u_mshr.u_list.fill_take_single
        && u_dut.u_mshr.i_fill_id == u_dut.u_mshr.i_append_id) begin
      append_meets_fill++;
    end
  end

  localparam int ANSWER_SEG   = 5000;  // first of the segments, one per offset
  localparam int ANSWER_LAT   = 24;
  localparam int ANSWER_STEPS = 20;

  // A read misses, and a read and a write of its segment follow at offsets
  // that sweep across the fill's return. Every result must be correct and
  // the three must leave in the order they were issued.
  task automatic test_append_meets_fill_answer();
    int slots [3];
    int issued_at [3];
    int written;
    int fills_before;
    int answers_before;
    int met_before;
    int pos [3];
    int seg;

    wait_idle();
    stack_fill(16);
    ds_ready_pct   = 100;
    lat_min        = ANSWER_LAT;
    lat_max        = ANSWER_LAT;
    answers_before = fill_answers;
    met_before     = append_meets_fill;

    for (int step = 0; step < ANSWER_STEPS; step++) begin
      seg = ANSWER_SEG + step;
      slot_order.delete();
      fills_before = fills;
      issued_at[0] = 0;
      issue_slot(OP_READ, seg, 0, 0, slots[0]);
      while (fills < fills_before + 1) begin
        @(posedge clk);
      end
      repeat (ANSWER_LAT - ANSWER_STEPS / 2 + step) @(posedge clk);
      issued_at[1] = slot_order.size();
      issue_slot(OP_READ, seg, 1, 0, slots[1]);
      issued_at[2] = slot_order.size();
      issue_slot(OP_WRITE, seg, 2, 3, slots[2]);
      wait_idle();

      // A slot may be reused once its first result has left
      foreach (pos[k]) begin
        pos[k] = -1;
        for (int i = slot_order.size() - 1; i >= issued_at[k]; i--) begin
          if (slot_order[i] == slots[k]) begin
            pos[k] = i;
          end
        end
      end
      `CHECK(pos[0] >= 0 && pos[0] < pos[1] && pos[1] < pos[2],
             $sformatf("segment %0d results left at %0d, %0d and %0d", seg, pos[0], pos[1],
                       pos[2]))
    end
    `CHECK(fill_answers > answers_before, "no fill answered its first read")
    `CHECK(append_meets_fill > met_before,
           "no append met a fill answering the only element of its list")
    $display("append meets fill answer: %0d fills answered a read, %0d such appends",
             fill_answers - answers_before, append_meets_fill - met_before);

    // Later tests count their own write-backs from a clean cache
    do_flush(written);
    lat_min      = 4;
    lat_max      = 12;
    ds_ready_pct = 80;
  endtask

  // ==========================================================================
  // Append that meets the replay of another list's last element
  // ==========================================================================

  // Cycles in which an operation merges into a busy list while the last
  // element of another segment's list leaves for its replay. The appended
  // list must keep its earlier elements.
  int append_meets_last = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_mshr.i_append && u_dut.u_mshr.u_list.append_busy
        && u_dut.u_mshr.u_list.take_single && u_dut.u_mshr.o_replay_id != u_dut.u_mshr.i_append_id) begin
      append_meets_last++;
    end
  end

  localparam int MEET_SEG_A  = 3001;  // set 1, one miss with a short fill
  localparam int MEET_SEG_B  = 3010;  // set 2, a miss with a long fill and a stream of merges
  localparam int MEET_MERGES = 24;

  task automatic test_append_meets_replay();
    int b_slots [$];
    int a_slot;
    int slot;
    int fills_before;
    int met_before;
    int start;
    int order [$];
    bit done;
    int written;

    wait_idle();
    stack_fill(16);
    slot_order.delete();
    ds_ready_pct = 100;
    met_before   = append_meets_last;
    fills_before = fills;

    // Segment B misses first and its fill stays out for 200 cycles
    lat_min = 200;
    lat_max = 200;
    issue_slot(OP_WRITE, MEET_SEG_B, 0, 2, slot);
    b_slots.push_back(slot);
    while (fills < fills_before + 1) begin
      @(posedge clk);
    end

    // Segment A misses with a 12-cycle fill; its list holds this one write,
    // which replays by lookup because a fill answers only a read
    lat_min = 12;
    lat_max = 12;
    issue_slot(OP_WRITE, MEET_SEG_A, 3, 2, a_slot);
    while (fills < fills_before + 2) begin
      @(posedge clk);
    end

    // Merges into B's list, one per cycle, across the fill and replay of A.
    // The cycle after A's fill, a merge is granted ahead of A's replay, and
    // it reaches the list of B while A's only element leaves.
    for (int i = 0; i < MEET_MERGES; i++) begin
      issue_slot(i % 3 == 0 ? OP_WRITE : OP_READ, MEET_SEG_B, 1 + i % 8,
                 i % 3 == 0 ? 1 + i % 4 : 0, slot);
      b_slots.push_back(slot);
    end

    start = cycle;
    done  = 1'b0;
    while (!done && cycle - start < 2000) begin
      @(posedge clk);
      done = 1'b1;
      foreach (b_slots[i]) begin
        done = done && got_flag[b_slots[i]];
      end
      done = done && got_flag[a_slot];
    end
    `CHECK(append_meets_last > met_before,
           "no append met the replay of another list's last element")
    `CHECK(done, $sformatf("results of segments %0d and %0d missing after 2000 cycles",
                           MEET_SEG_A, MEET_SEG_B))

    // Segment B's operations leave in the order of their list
    foreach (slot_order[i]) begin
      foreach (b_slots[j]) begin
        if (slot_order[i] == b_slots[j]) begin
          order.push_back(j);
        end
      end
    end
    `CHECK(order.size() == b_slots.size(),
           $sformatf("%0d of %0d results of segment %0d", order.size(), b_slots.size(), MEET_SEG_B))
    foreach (order[i]) begin
      `CHECK(order[i] == i, $sformatf("result %0d of segment %0d left as number %0d", order[i],
                                      MEET_SEG_B, i))
    end
    $display("append meets last replay: %0d such cycles, %0d of %0d results of segment %0d",
             append_meets_last - met_before, order.size(), b_slots.size(), MEET_SEG_B);

    wait_idle();
    do_flush(written);
    check_model_mem();
    lat_min      = 4;
    lat_max      = 12;
    ds_ready_pct = 80;
  endtask

  // ==========================================================================
  // Random traffic checked against the reference placement
  // ==========================================================================

  task automatic test_random();
    int pool [$];
    int written;

    for (int k = 0; k < 24; k++) begin
      pool.push_back(200 + 8 * k + (k % 2));
    end
    model_stack_empty = 1'b0;
    stack_fill(64);
    lat_min       = 3;
    lat_max       = 40;
    ds_ready_pct  = 70;
    req_gap_pct   = 20;
    for (int i = 0; i < RANDOM_OPS; i++) begin
      int seg;
      int dice;
      seg  = pool[$urandom_range(pool.size() - 1, 0)];
      dice = $urandom_range(99, 0);
      if (dice < 45) begin
        issue(OP_READ, seg, $urandom_range(31, 0), 0);
      end else if (dice < 50) begin
        issue(OP_PREAD, seg, $urandom_range(31, 0), 0);
      end else if (dice < 62) begin
        issue(OP_WRITE, seg, $urandom_range(31, 0), 0);
      end else begin
        issue(dice < 90 ? OP_WRITE : OP_PWRITE, seg, $urandom_range(31, 0),
              $urandom_range(7, 1));
      end
      if (stack.size() < 16) begin
        stack_fill(16);
      end
      if (pf_ready && $urandom_range(3, 0) == 0) begin
        pf_valid <= 1'b1;
        pf_seg   <= SEG_W'(pool[$urandom_range(pool.size() - 1, 0)]);
      end
      @(posedge clk);
      pf_valid <= 1'b0;
    end
    wait_idle();
    do_flush(written);
    check_model_mem();
    // every chunk the model freed was returned
    foreach (expect_free[i]) begin
      logic [CHUNK_W-1:0] chunk;
      bit                 seen;
      chunk = resolve(expect_free[i]);
      seen  = 1'b0;
      foreach (freed[j]) begin
        if (freed[j] == chunk) begin
          seen = 1'b1;
        end
      end
      `CHECK(seen, $sformatf("chunk %h not freed", chunk))
    end
    $display("random: %0d ops, %0d hits, %0d misses, %0d fills, %0d prefetch fills, %0d useful, %0d late, %0d write-backs",
             RANDOM_OPS, hits, misses, fills, pf_fills, pf_useful, pf_late_count, writebacks);
    lat_min       = 4;
    lat_max       = 12;
    ds_ready_pct  = 80;
    req_gap_pct   = 0;
  endtask

  `include "test_update_gap.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    cfg                  = '0;
    cfg.enable           = 1'b1;
    cfg.recomp_en        = 1'b1;
    cfg.recomp_threshold = 8'd40;
    cfg.desc_base        = DESC_BASE;
    init      = 1'b0;
    init_busy = 1'b0;
    init_hold = 1'b0;
    init_quiet = 1'b1;
    flush     = 1'b0;
    quiesced  = 1'b0;
    pf_valid  = 1'b0;
    pf_seg    = '0;
    mark_valid  = 1'b0;
    mark_seg    = '0;
    mark_sburst = '0;
    mark_gran   = '0;
    mark_burst  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      got_flag[s]  = 1'b0;
      expect_on[s] = 1'b0;
    end
    stack_fill(8);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    init_cache(0);
    repeat (3) @(posedge clk);

    if ($test$plusargs("mark_queued_read")) begin
      test_mark_queued_read();
    end else if ($test$plusargs("update_gap")) begin
      test_update_gap();
    end else if ($test$plusargs("write_room")) begin
      test_write_room();
    end else begin
      test_hit_miss();
      test_placement();
      test_park();
      test_zero_free();
      test_evict_merge();
      test_background();
      test_throughput();
      test_nonblocking();
      test_append_meets_replay();
      test_append_meets_fill_answer();
      test_mark();
      test_mark_race();
      test_mark_prefetch_order();
      test_mark_scope();
      test_mark_pop();
      test_lock_demand_age();
      test_init();
      test_init_in_flight();
      test_random();
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired");
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
