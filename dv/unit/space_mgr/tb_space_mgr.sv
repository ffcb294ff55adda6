// ============================================================================
// tb_space_mgr.sv : space manager unit testbench
// ============================================================================

module tb_space_mgr;
  import mcc_pkg::*;

  localparam int TRACKERS   = 128;
  localparam int WATCHDOG   = 400000;
  localparam int CAPACITY   = 40;
  localparam int CHUNK_LAST = 150;
  localparam logic [BURST_ADDR_W-1:0] DESC_BASE  = 31'h0001_0000;
  localparam logic [BURST_ADDR_W-1:0] STACK_BASE = 31'h0002_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic [AGE_W-1:0]     now;
  cfg_t                 cfg;
  logic                 init;
  logic                 init_idle;
  logic                 init_hold;
  logic                 init_clear;
  logic                 dealloc;
  logic                 dealloc_retired;
  logic                 recomp_demand;
  logic [AGE_W-1:0]     recomp_demand_age;
  logic                 park_wait;
  logic [AGE_W-1:0]     park_wait_age;
  logic                 promote;
  logic [AGE_W-1:0]     promote_age;
  logic                 pause;
  logic                 stk_valid;
  logic [CHUNK_W-1:0]   stk_chunk;
  logic                 stk_next_valid;
  logic [CHUNK_W-1:0]   stk_next_chunk;
  logic                 stk_pop;
  logic                 free_valid;
  logic                 free_ready;
  logic [CHUNK_W-1:0]   free_chunk;
  logic                 bg_valid;
  logic                 bg_ready;
  pipe_req_t            bg_req;
  desc_t                bg_desc;
  logic                 lock_valid;
  logic [SEG_W-1:0]     lock_seg;
  desc_t                lock_desc;
  logic                 rc_valid;
  logic                 rc_ready;
  logic [SEG_W-1:0]     rc_seg;
  logic                 rc_write;
  grow_t                rc_grow = '0;  // growing line of a write candidate
  logic                 wish_valid;
  logic                 wish_ready;
  logic [SEG_W-1:0]     wish_seg;
  logic                 recomp_write;
  logic [SEG_W-1:0]     seg_query;
  logic                 seg_busy;
  logic                 busy_all;
  logic [CAPACITY-1:0]  busy_set;
  logic                 hole_valid;
  logic [SEG_W-1:0]     hole_seg;
  logic                 unpark;
  logic                 unpark_seg;
  logic                 unpark_other;
  logic                 ds_valid;
  logic                 ds_ready;
  ds_req_t              ds_req;
  logic [DS_DATA_W-1:0] ds_wdata;
  logic                 rsp_valid;
  ds_rsp_t              rsp;
  logic [DS_DATA_W-1:0] rsp_data;
  logic                 init_done;
  logic                 init_busy;
  logic                 dealloc_busy;
  logic                 recomp_busy;
  logic                 stack_empty;
  logic [6:0]           stack_depth;
  logic [CHUNK_W-1:0]   free_chunks;
  logic                 ev_init_done;
  logic                 ev_dealloc_done;
  logic                 ev_stack_empty;
  logic                 err_valid;
  logic                 err_ready;
  err_rec_t             err_rec;

  mcc_space_mgr #(
    .TRACKERS (TRACKERS)
  ) u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_now             (now),
    .i_cfg             (cfg),
    .i_init            (init),
    .i_init_idle       (init_idle),
    .o_init_hold       (init_hold),
    .o_init_clear      (init_clear),
    .i_dealloc         (dealloc),
    .i_dealloc_retired (dealloc_retired),
    .i_pause           (pause),
    .o_stk_valid       (stk_valid),
    .o_stk_chunk       (stk_chunk),
    .o_stk_next_valid  (stk_next_valid),
    .o_stk_next_chunk  (stk_next_chunk),
    .i_stk_pop         (stk_pop),
    .i_free_valid      (free_valid),
    .o_free_ready      (free_ready),
    .i_free_chunk      (free_chunk),
    .o_bg_valid        (bg_valid),
    .i_bg_ready        (bg_ready),
    .o_bg_req          (bg_req),
    .o_bg_desc         (bg_desc),
    .i_lock_valid      (lock_valid),
    .i_lock_seg        (lock_seg),
    .i_lock_desc       (lock_desc),
    .i_rc_valid        (rc_valid),
    .o_rc_ready        (rc_ready),
    .i_rc_seg          (rc_seg),
    .i_rc_write        (rc_write),
    .i_rc_grow         (rc_grow),
    .i_wish_valid      (wish_valid),
    .o_wish_ready      (wish_ready),
    .i_wish_seg        (wish_seg),
    .o_recomp_write    (recomp_write),
    .o_seg_query       (seg_query),
    .i_seg_busy        (seg_busy),
    .i_seg_demand      (1'b0),
    .i_recomp_demand     (recomp_demand),
    .i_recomp_demand_age (recomp_demand_age),
    .i_park_wait         (park_wait),
    .i_park_wait_age     (park_wait_age),
    .o_promote           (promote),
    .o_promote_age       (promote_age),
    .i_hole_valid      (hole_valid),
    .i_hole_seg        (hole_seg),
    .o_unpark          (unpark),
    .o_unpark_seg      (unpark_seg),
    .o_unpark_other    (unpark_other),
    .o_ds_valid        (ds_valid),
    .i_ds_ready        (ds_ready),
    .o_ds_req          (ds_req),
    .o_ds_wdata        (ds_wdata),
    .i_rsp_valid       (rsp_valid),
    .i_rsp             (rsp),
    .i_rsp_data        (rsp_data),
    .o_init_done       (init_done),
    .o_init_busy       (init_busy),
    .o_dealloc_busy    (dealloc_busy),
    .o_recomp_busy     (recomp_busy),
    .o_stack_empty     (stack_empty),
    .o_stack_depth     (stack_depth),
    .o_free_chunks     (free_chunks),
    .o_ev_init_done    (ev_init_done),
    .o_ev_dealloc_done (ev_dealloc_done),
    .o_ev_stack_empty  (ev_stack_empty),
    .o_err_valid       (err_valid),
    .i_err_ready       (err_ready),
    .o_err_rec         (err_rec)
  );

  // Segments in busy_set stay busy whatever else is going on
  assign seg_busy = busy_all || ((seg_query < SEG_W'(CAPACITY)) && busy_set[seg_query]);

  // ==========================================================================
  // Common
  // ==========================================================================

  int errors = 0;
  int cycle  = 0;

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  function automatic logic [511:0] rand512();
    logic [511:0] v;
    for (int i = 0; i < 16; i++) begin
      v[32*i+:32] = $urandom;
    end
    return v;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
    if (cycle > WATCHDOG) begin
      $error("watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ==========================================================================
  // Downstream model: random ready, responses in any order
  // ==========================================================================

  logic [511:0]        dram      [logic [BURST_ADDR_W-1:0]];
  logic [GRANULES-1:0] dram_pois [logic [BURST_ADDR_W-1:0]];
  logic [GRANULES-1:0] inj_uncorr[logic [BURST_ADDR_W-1:0]];
  int                  desc_writes [logic [BURST_ADDR_W-1:0]];
  int                  stack_xfer_out = 0;
  int                  spills = 0;
  int                  refills = 0;
  int                  recomp_writes = 0;
  int                  recomp_reqs = 0;
  int                  ds_ready_pct = 70;
  logic [GRANULES-1:0] recomp_poison [logic [BURST_ADDR_W-1:0]];

  typedef struct {
    ds_req_t      req;
    logic [511:0] wdata;
    int           due;
  } pend_t;

  pend_t ds_pend_q[$];

  always @(posedge clk) begin
    ds_ready <= rst_n && (($urandom % 100) < ds_ready_pct);
  end

  // An offered request stays unchanged until it is taken, however long it
  // waits, its age included
  ds_req_t ds_offer;
  logic    ds_offer_held;
  int      ds_offer_len  = 0;
  int      ds_offer_most = 0;

  always @(posedge clk) begin
    if (!rst_n || init) begin
      ds_offer_held <= 1'b0;
      ds_offer_len  = 0;
    end else begin
      if (ds_offer_held && (!ds_valid || ds_req != ds_offer)) begin
        fail($sformatf("downstream request changed while offered, age %0d then %0d",
                       ds_offer.age, ds_req.age));
      end
      ds_offer_held <= ds_valid && !ds_ready;
      ds_offer      <= ds_req;
      ds_offer_len  = (ds_valid && !ds_ready) ? ds_offer_len + 1 : 0;
      if (ds_offer_len > ds_offer_most) begin
        ds_offer_most = ds_offer_len;
      end
    end
  end

  task automatic check_request(input ds_req_t q, input logic [511:0] wd);
    if (q.tag.kind == TAG_STACK && q.tag.index == 0) begin
      if (stack_xfer_out != 0) begin
        fail("stack transfer started before the previous one returned");
      end
      stack_xfer_out++;
      if (q.write) begin
        spills++;
      end else begin
        refills++;
      end
    end else if (q.tag.kind == TAG_STACK) begin
      if (!q.write) begin
        fail("init read");
      end
      if (q.burst >= DESC_BASE && q.burst < DESC_BASE + CAPACITY) begin
        if (wd != '0) begin
          fail($sformatf("descriptor %0h written with non-zero data", q.burst));
        end
        desc_writes[q.burst] = desc_writes.exists(q.burst) ? desc_writes[q.burst] + 1 : 1;
      end else if (q.burst < STACK_BASE || q.burst >= STACK_BASE + 31'd64) begin
        fail($sformatf("init write outside the tables at %0h", q.burst));
      end
    end else if (q.tag.kind == TAG_RECOMP) begin
      recomp_reqs++;
      if (q.background == recomp_demand || (recomp_demand && q.age != recomp_demand_age)) begin
        fail($sformatf("recompaction request class %0d age %0d with demand %0d age %0d",
                       !q.background, q.age, recomp_demand, recomp_demand_age));
      end
      if (q.write) begin
        recomp_writes++;
        recomp_poison[q.burst] = q.poison;
      end
    end else begin
      fail($sformatf("request tag kind %0d", q.tag.kind));
    end
  endtask

  always @(posedge clk) begin
    int      idx;
    int      ready_list[$];
    pend_t   p;
    ds_rsp_t r;
    rsp_valid <= 1'b0;
    rsp       <= 'x;
    rsp_data  <= 'x;
    if (rst_n) begin
      if (ds_valid && ds_ready) begin
        p.req   = ds_req;
        p.wdata = ds_wdata;
        p.due   = cycle + 2 + ($urandom % 40);
        check_request(ds_req, ds_wdata);
        ds_pend_q.push_back(p);
      end
      ready_list.delete();
      foreach (ds_pend_q[i]) begin
        if (ds_pend_q[i].due <= cycle) begin
          ready_list.push_back(i);
        end
      end
      if (ready_list.size() != 0) begin
        idx = ready_list[$urandom % ready_list.size()];
        p   = ds_pend_q[idx];
        ds_pend_q.delete(idx);
        r       = '0;
        r.tag   = p.req.tag;
        r.write = p.req.write;
        r.burst = p.req.burst;
        if (p.req.tag.kind == TAG_STACK && p.req.tag.index == 0) begin
          stack_xfer_out--;
        end
        if (p.req.write) begin
          dram[p.req.burst]      = p.wdata;
          dram_pois[p.req.burst] = p.req.poison;
        end else begin
          r.uncorr = inj_uncorr.exists(p.req.burst) ? inj_uncorr[p.req.burst] : '0;
          rsp_data <= dram.exists(p.req.burst) ? dram[p.req.burst] : '0;
        end
        rsp_valid <= 1'b1;
        rsp       <= r;
      end
    end
  end

  // ==========================================================================
  // Descriptor pipeline model
  // ==========================================================================

  // Chunks the stack holds, as far as the pipeline can tell
  logic         held [logic [CHUNK_W-1:0]];
  int           pop_pct  = 0;
  int           push_pct = 0;
  logic [CHUNK_W-1:0] to_push_q[$];
  logic [CHUNK_W-1:0] popped_q[$];
  int           unparks = 0;
  int           all_unparks = 0;
  int           seg_unparks = 0;
  int           empty_events = 0;
  int           init_events = 0;
  int           dealloc_events = 0;
  pipe_req_t    bg_seen_q[$];
  desc_t        bg_desc_seen_q[$];
  desc_t        lock_image;
  logic         lock_armed = 1'b0;
  int           lock_due   = 0;
  int           retire_due_q[$];
  logic [CHUNK_W-1:0] dealloc_chunks_q[$];
  int           retired = 0;
  int           locks [int];

  // The pipeline takes an offered chunk and pops it a cycle later; while
  // that pop is on its way, the first offer is still the chunk taken
  logic               pop_roll;
  logic               take;
  logic [CHUNK_W-1:0] take_chunk;
  logic               take_pend_r;
  logic [CHUNK_W-1:0] take_chunk_r;
  int                 second_takes = 0;

  always @(posedge clk) begin
    pop_roll <= ($urandom % 100) < pop_pct;
  end

  assign take       = rst_n && pop_roll && (take_pend_r ? stk_next_valid : stk_valid);
  assign take_chunk = take_pend_r ? stk_next_chunk : stk_chunk;
  assign stk_pop    = take_pend_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_pend_r <= 1'b0;
    end else begin
      take_pend_r  <= take;
      take_chunk_r <= take_chunk;
    end
  end

  always @(posedge clk) begin
    if (rst_n && stk_pop && !(stk_valid && stk_chunk == take_chunk_r)) begin
      fail($sformatf("pop of chunk %0d, first offer %0d valid %0b", take_chunk_r, stk_chunk,
                     stk_valid));
    end
    if (rst_n && take) begin
      if (take_pend_r) second_takes++;
      if (!held.exists(take_chunk)) begin
        fail($sformatf("took chunk %0d that the stack does not hold", take_chunk));
      end else begin
        held.delete(take_chunk);
      end
      if (take_chunk == '0) begin
        fail("took chunk 0");
      end
      popped_q.push_back(take_chunk);
    end
    if (rst_n && free_valid && free_ready) begin
      if (held.exists(free_chunk)) begin
        fail($sformatf("chunk %0d pushed twice", free_chunk));
      end
      held[free_chunk] = 1'b1;
    end
  end

  always @(posedge clk) begin
    logic roll;
    roll = ($urandom % 100) < push_pct;
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      if (free_valid && free_ready) begin
        void'(to_push_q.pop_front());
      end
      if (!free_valid || free_ready) begin
        free_valid <= 1'b0;
        free_chunk <= 'x;
        if (to_push_q.size() > 0 && roll) begin
          free_valid <= 1'b1;
          free_chunk <= to_push_q[0];
        end
      end
    end
  end

  always @(posedge clk) begin
    bg_ready <= rst_n && (($urandom % 100) < 60);
  end

  always @(posedge clk) begin
    lock_valid <= 1'b0;
    lock_seg   <= 'x;
    lock_desc  <= 'x;
    if (rst_n) begin
      if (bg_valid && bg_ready) begin
        bg_seen_q.push_back(bg_req);
        bg_desc_seen_q.push_back(bg_desc);
        if (bg_req.op == OP_RECOMP_LOCK) begin
          lock_armed = 1'b1;
          lock_due   = cycle + 3 + ($urandom % 10);
          locks[int'(bg_req.seg)] = locks.exists(int'(bg_req.seg)) ? locks[int'(bg_req.seg)] + 1 : 1;
        end
        // Most deallocations miss and retire long after the handoff
        if (bg_req.op == OP_DEALLOC) begin
          retire_due_q.push_back(cycle + 2 + (($urandom % 4 == 0) ? $urandom % 4 : 100 + $urandom % 300));
          retire_due_q.sort();
        end
      end
      if (lock_armed && cycle >= lock_due) begin
        lock_armed = 1'b0;
        lock_valid <= 1'b1;
        lock_seg   <= bg_seen_q[$].seg;
        lock_desc  <= lock_image;
      end
      dealloc_retired <= 1'b0;
      if (retire_due_q.size() != 0 && retire_due_q[0] <= cycle) begin
        void'(retire_due_q.pop_front());
        dealloc_retired <= 1'b1;
        retired++;
        if (dealloc_chunks_q.size() != 0) to_push_q.push_back(dealloc_chunks_q.pop_front());
        if (dealloc_chunks_q.size() != 0) to_push_q.push_back(dealloc_chunks_q.pop_front());
      end
      if (ev_dealloc_done && (retire_due_q.size() != 0 || to_push_q.size() != 0 || free_valid)) begin
        fail($sformatf("deallocate done with %0d operations and %0d chunks still to come",
                       retire_due_q.size(), to_push_q.size() + int'(free_valid)));
      end
      if (unpark || unpark_other) unparks++;
      if (unpark) all_unparks++;
      // A recompaction retries the writes parked on its own segment only
      if (unpark_seg) begin
        unparks++;
        seg_unparks++;
        if (!recomp_busy) fail("segment unpark outside a recompaction");
      end
      if (ev_stack_empty) empty_events++;
      if (ev_init_done) init_events++;
      if (ev_dealloc_done) dealloc_events++;
    end
  end


  // ==========================================================================
  // Init drain checks
  // ==========================================================================

  // Init clears and writes nothing before the pipeline reports the requests
  // in flight done and no stack transfer is out; from its clear to its end
  // it offers no chunk; no parked write is retried while it is busy, and
  // they all are at its end.
  int   init_clears = 0;
  logic init_idle_d;
  logic init_done_d;
  logic cleared_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_idle_d = 1'b0;
      init_done_d = 1'b0;
      cleared_r   = 1'b0;
    end else begin
      if (init_clear) begin
        init_clears++;
        cleared_r = 1'b1;
        if (!init_idle_d) fail("init cleared with the pipeline not idle");
        if (!init_hold) fail("init cleared with the pipeline open");
        if (stack_xfer_out != 0) fail("init cleared with a stack transfer outstanding");
      end
      if (init) cleared_r = 1'b0;
      if (init_busy && !cleared_r && ds_valid && ds_req.tag.kind == TAG_STACK
          && ds_req.tag.index == 1) begin
        fail("init wrote before its clear");
      end
      if (init_busy && cleared_r && (stk_valid || stk_next_valid)) begin
        fail("chunk offered while init runs");
      end
      if (init_busy && (unpark || unpark_seg || unpark_other)) begin
        fail("parked writes retried while init is busy");
      end
      if (init_done && !init_done_d && !unpark) begin
        fail("no unpark in the first cycle of INIT_DONE");
      end
      init_idle_d = init_idle;
      init_done_d = init_done;
    end
  end

  // ==========================================================================
  // Recompaction reference
  // ==========================================================================

  // Lines are packed in ascending order of their stored offset, each at the
  // tail unless it would cross a burst, in which case at the next burst.
  function automatic desc_t expected_desc(input desc_t d, input logic [31:0] bad_lines);
    desc_t    e;
    int       order[$];
    int       tail;
    int       size;
    int       pick;
    logic     used [32];
    e = d;
    for (int l = 0; l < 32; l++) begin
      used[l] = 1'b0;
    end
    for (int n = 0; n < 32; n++) begin
      pick = -1;
      for (int l = 0; l < 32; l++) begin
        if (!used[l] && d.code[l] != 0 && (pick < 0 || d.offset[l] < d.offset[pick])) begin
          pick = l;
        end
      end
      if (pick >= 0) begin
        used[pick] = 1'b1;
        order.push_back(pick);
      end
    end
    tail = 0;
    foreach (order[i]) begin
      size = enc_granules(enc_e'(d.code[order[i]]));
      if ((tail % 8) + size > 8) begin
        tail = (tail / 8 + 1) * 8;
      end
      e.offset[order[i]] = 8'(tail);
      tail += size;
    end
    for (int l = 0; l < 32; l++) begin
      if (d.code[l] == 0) begin
        e.offset[l] = '0;
      end
    end
    e.tail   = 9'(tail);
    e.poison = d.poison | bad_lines;
    for (int k = 0; k < 4; k++) begin
      if (k * 64 >= tail) begin
        e.chunk[k] = '0;
      end
    end
    return e;
  endfunction

  function automatic logic [BURST_ADDR_W-1:0] burst_of(input desc_t d, input logic [7:0] off);
    return {d.chunk[off[7:6]], off[5:3]};
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_for_free(input int target, input int limit);
    int t = 0;
    while ((int'(free_chunks) != target || stack_xfer_out != 0 || to_push_q.size() != 0)
           && t < limit) begin
      @(posedge clk);
      t++;
    end
    if (int'(free_chunks) != target) begin
      fail($sformatf("free chunks %0d, expected %0d", free_chunks, target));
    end
  endtask

  task automatic check_popped_set(input int first, input int last);
    int count [int];
    foreach (popped_q[i]) begin
      count[int'(popped_q[i])] = count.exists(int'(popped_q[i])) ? count[int'(popped_q[i])] + 1 : 1;
    end
    for (int c = first; c <= last; c++) begin
      if (!count.exists(c) || count[c] != 1) begin
        fail($sformatf("chunk %0d popped %0d times", c, count.exists(c) ? count[c] : 0));
      end
    end
    if (count.num() != last - first + 1) begin
      fail($sformatf("%0d distinct chunks popped, expected %0d", count.num(), last - first + 1));
    end
  endtask

  task automatic send_candidate(input logic [SEG_W-1:0] seg, input logic write);
    rc_valid <= 1'b1;
    rc_seg   <= seg;
    rc_write <= write;
    @(posedge clk);
    while (!rc_ready) @(posedge clk);
    rc_valid <= 1'b0;

    // Back-to-back calls would schedule the clear and the next set in one
    // time step, which Verilator does not order, so the next call starts at
    // the falling edge
    @(negedge clk);
  endtask

  task automatic send_wish(input logic [SEG_W-1:0] seg);
    wish_valid <= 1'b1;
    wish_seg   <= seg;
    @(posedge clk);
    while (!wish_ready) @(posedge clk);
    wish_valid <= 1'b0;
    @(negedge clk);
  endtask

  task automatic send_hole(input logic [SEG_W-1:0] seg);
    @(negedge clk);
    hole_valid = 1'b1;
    hole_seg   = seg;
    @(negedge clk);
    hole_valid = 1'b0;
  endtask

  // A deallocate whose CAPACITY, DEALLOC_FIRST and DEALLOC_COUNT change in
  // the cycle before its start, checked against the segments it names
  task automatic dealloc_range(input logic [SEG_W-1:0] capacity, input logic [SEG_W-1:0] first,
                               input logic [SEG_W-1:0] count, input int expected);
    int events_before = dealloc_events;
    int retired_before = retired;
    bg_seen_q.delete();
    @(negedge clk);
    cfg.capacity      = capacity;
    cfg.dealloc_first = first;
    cfg.dealloc_count = count;
    @(posedge clk) dealloc <= 1'b1;
    @(posedge clk) dealloc <= 1'b0;
    while (dealloc_busy || dealloc_events == events_before) @(posedge clk);
    wait_cycles(3);
    if (bg_seen_q.size() != expected) begin
      fail($sformatf("range %0d + %0d below %0d: %0d deallocate requests, expected %0d", first,
                     count, capacity, bg_seen_q.size(), expected));
    end
    foreach (bg_seen_q[i]) begin
      if (bg_seen_q[i].op != OP_DEALLOC || bg_seen_q[i].seg != first + SEG_W'(i)) begin
        fail($sformatf("range %0d: request %0d op %0d seg %0d", first, i, bg_seen_q[i].op,
                       bg_seen_q[i].seg));
      end
    end
    if (retired - retired_before != expected) begin
      fail($sformatf("range %0d: %0d operations retired", first, retired - retired_before));
    end
    if (dealloc_events != events_before + 1) fail($sformatf("range %0d: done event count", first));
    cfg.capacity = SEG_W'(CAPACITY);
  endtask

  task automatic wait_idle(input int quiet, input int limit);
    int t = 0;
    int q = 0;
    while (q < quiet && t < limit) begin
      @(posedge clk);
      q = recomp_busy ? 0 : q + 1;
      t++;
    end
    if (q < quiet) fail($sformatf("recompaction still busy after %0d cycles", limit));
  endtask

  task automatic wait_locks(input int seg, input int count, input int limit);
    int t = 0;
    while ((!locks.exists(seg) || locks[seg] < count) && t < limit) begin
      @(posedge clk);
      t++;
    end
    if (!locks.exists(seg) || locks[seg] < count) begin
      fail($sformatf("segment %0d locked %0d times, expected %0d", seg,
                     locks.exists(seg) ? locks[seg] : 0, count));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && stack_depth > 7'd64) begin
      fail($sformatf("stack depth %0d", stack_depth));
    end
  end

  initial begin
    desc_t               d;
    desc_t               e;
    desc_t               got;
    logic [CHUNK_W-1:0]  a;
    logic [CHUNK_W-1:0]  b;
    logic [CHUNK_W-1:0]  c;
    logic [511:0]        old_data [logic [BURST_ADDR_W-1:0]];
    logic [31:0]         bad_lines;
    int                  size;
    int                  pops_before;
    int                  unparks_before;
    int                  free_before;
    int                  clears_before;
    logic [BURST_ADDR_W-1:0] ob;
    logic [BURST_ADDR_W-1:0] nb;

    now        = '0;
    init       = 1'b0;
    init_idle  = 1'b1;
    dealloc    = 1'b0;
    dealloc_retired   = 1'b0;
    recomp_demand     = 1'b0;
    recomp_demand_age = '0;
    park_wait         = 1'b0;
    park_wait_age     = '0;
    pause      = 1'b0;
    rc_valid   = 1'b0;
    rc_seg     = '0;
    rc_write   = 1'b0;
    wish_valid = 1'b0;
    wish_seg   = '0;
    busy_all   = 1'b0;
    busy_set   = '0;
    hole_valid = 1'b0;
    hole_seg   = '0;
    err_ready  = 1'b0;
    cfg                = '0;
    cfg.capacity       = SEG_W'(CAPACITY);
    cfg.desc_base      = DESC_BASE;
    cfg.stack_base     = STACK_BASE;
    cfg.chunk_first    = '0;
    cfg.chunk_last     = CHUNK_W'(CHUNK_LAST);
    cfg.recomp_en      = 1'b1;
    cfg.dealloc_first  = SEG_W'(5);
    cfg.dealloc_count  = SEG_W'(3);

    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    // ------------------------------------------------------------------------
    // Init
    // ------------------------------------------------------------------------

    @(posedge clk) init <= 1'b1;
    @(posedge clk) init <= 1'b0;
    while (!init_done) @(posedge clk);
    if (desc_writes.num() != CAPACITY) begin
      fail($sformatf("%0d descriptors zeroed, expected %0d", desc_writes.num(), CAPACITY));
    end
    foreach (desc_writes[k]) begin
      if (desc_writes[k] != 1) fail($sformatf("descriptor %0h zeroed %0d times", k, desc_writes[k]));
    end
    wait_cycles(5);
    if (init_events != 1) fail("init done event count");
    if (int'(free_chunks) != CHUNK_LAST) fail($sformatf("free chunks %0d after init", free_chunks));
    for (int k = 1; k <= CHUNK_LAST; k++) begin
      held[CHUNK_W'(k)] = 1'b1;
    end

    // ------------------------------------------------------------------------
    // Drain the stack through refills, then empty
    // ------------------------------------------------------------------------

    pop_pct = 60;
    while (!stack_empty) @(posedge clk);
    pop_pct = 0;
    wait_cycles(5);
    check_popped_set(1, CHUNK_LAST);
    if (refills == 0) fail("no refill seen");
    if (empty_events != 1) fail($sformatf("%0d stack empty events", empty_events));
    if (!err_valid || err_rec.kind != ERR_STACK_EMPTY) fail("no stack empty error record");
    @(posedge clk) err_ready <= 1'b1;
    @(posedge clk) err_ready <= 1'b0;
    wait_cycles(2);
    if (err_valid) fail("error record not taken");

    // ------------------------------------------------------------------------
    // Push every chunk back in random order: spills
    // ------------------------------------------------------------------------

    unparks_before = unparks;
    popped_q.shuffle();
    foreach (popped_q[i]) to_push_q.push_back(popped_q[i]);
    popped_q.delete();
    push_pct = 80;
    wait_for_free(CHUNK_LAST, 20000);
    if (spills == 0) fail("no spill seen");
    if (unparks == unparks_before) fail("no unpark after the first push to an empty stack");
    if (stack_empty) fail("stack still empty");

    // ------------------------------------------------------------------------
    // Random pushes and pops
    // ------------------------------------------------------------------------

    for (int n = 0; n < 40; n++) begin
      pop_pct  = $urandom % 90;
      push_pct = $urandom % 90;
      ds_ready_pct = 10 + ($urandom % 90);
      repeat (100) begin
        @(posedge clk);
        if (popped_q.size() != 0 && ($urandom % 3) == 0) begin
          to_push_q.push_back(popped_q.pop_front());
        end
      end
    end
    pop_pct = 0;
    wait_cycles(2);
    foreach (popped_q[i]) to_push_q.push_back(popped_q[i]);
    popped_q.delete();
    push_pct = 80;
    ds_ready_pct = 70;
    wait_for_free(CHUNK_LAST, 20000);
    $display("refills %0d, spills %0d", refills, spills);
    $display("takes of the second offer %0d", second_takes);
    if (second_takes == 0) fail("no take of the second offer");

    // ------------------------------------------------------------------------
    // Deallocate
    // ------------------------------------------------------------------------

    // Six chunks held by the three segments come back as their operations retire
    pop_pct = 100;
    while (popped_q.size() < 6) @(posedge clk);
    pop_pct = 0;
    wait_cycles(2);
    while (popped_q.size() > 6) to_push_q.push_back(popped_q.pop_back());
    wait_for_free(CHUNK_LAST - 6, 2000);
    foreach (popped_q[i]) dealloc_chunks_q.push_back(popped_q[i]);
    popped_q.delete();
    push_pct = 100;

    unparks_before = unparks;
    bg_seen_q.delete();
    bg_desc_seen_q.delete();
    @(posedge clk) dealloc <= 1'b1;
    @(posedge clk) dealloc <= 1'b0;
    while (dealloc_busy || dealloc_events == 0) @(posedge clk);
    wait_cycles(3);
    if (bg_seen_q.size() != 3) fail($sformatf("%0d deallocate requests", bg_seen_q.size()));
    foreach (bg_seen_q[i]) begin
      if (bg_seen_q[i].op != OP_DEALLOC || bg_seen_q[i].seg != SEG_W'(5 + i)
          || bg_seen_q[i].slot != SLOT_W'(TRACKERS + RSV_DEALLOC)) begin
        fail($sformatf("deallocate request %0d: op %0d seg %0d slot %0d", i, bg_seen_q[i].op,
                       bg_seen_q[i].seg, bg_seen_q[i].slot));
      end
    end
    if (dealloc_events != 1) fail("deallocate done event count");
    if (unparks == unparks_before) fail("no unpark after deallocate");
    if (retired != 3) fail($sformatf("%0d deallocate operations retired", retired));
    wait_for_free(CHUNK_LAST, 100);

    // ------------------------------------------------------------------------
    // Deallocate registers written in the cycle before the start
    // ------------------------------------------------------------------------

    // Each range is written in the last cycle the register file allows before
    // the start, and its count is cut at the CAPACITY then written
    dealloc_range(SEG_W'(CAPACITY - 10), SEG_W'(27), SEG_W'(9), 3);
    dealloc_range(SEG_W'(CAPACITY), SEG_W'(0), SEG_W'(2), 2);
    dealloc_range(SEG_W'(CAPACITY - 10), SEG_W'(CAPACITY - 10), SEG_W'(4), 0);
    dealloc_range(SEG_W'(CAPACITY), SEG_W'(CAPACITY - 1), '1, 1);
    dealloc_range(SEG_W'(CAPACITY), SEG_W'(12), SEG_W'(0), 0);
    cfg.dealloc_first = SEG_W'(5);
    cfg.dealloc_count = SEG_W'(3);
    wait_for_free(CHUNK_LAST, 100);

    // ------------------------------------------------------------------------
    // Recompaction of a hand-built segment
    // ------------------------------------------------------------------------

    // Three chunks taken from the stack as the pipeline would
    popped_q.delete();
    pop_pct = 100;
    while (popped_q.size() < 3) @(posedge clk);
    pop_pct = 0;
    wait_cycles(2);
    while (popped_q.size() > 3) to_push_q.push_back(popped_q.pop_back());
    wait_for_free(CHUNK_LAST - 3, 2000);
    a = popped_q[0];
    b = popped_q[1];
    c = popped_q[2];

    d = '0;
    d.chunk[0] = a;
    d.chunk[1] = b;
    d.chunk[2] = c;
    d.code[3]  = 3'd4; d.offset[3]  = 8'd0;
    d.code[7]  = 3'd1; d.offset[7]  = 8'd6;
    d.code[1]  = 3'd7; d.offset[1]  = 8'd8;
    d.code[0]  = 3'd2; d.offset[0]  = 8'd20;
    d.code[12] = 3'd5; d.offset[12] = 8'd27;
    d.code[20] = 3'd3; d.offset[20] = 8'd40;
    d.code[5]  = 3'd6; d.offset[5]  = 8'd67;
    d.code[9]  = 3'd1; d.offset[9]  = 8'd100;
    d.code[30] = 3'd2; d.offset[30] = 8'd130;
    d.code[31] = 3'd7; d.offset[31] = 8'd144;
    d.offset[17] = 8'd77;
    d.poison[12] = 1'b1;
    d.poison[25] = 1'b1;
    d.tail = 9'd152;

    // Old bursts hold random data; line 20 reads back uncorrectable
    for (int k = 0; k < 3; k++) begin
      for (int j = 0; j < 8; j++) begin
        dram[{d.chunk[k], 3'(j)}] = rand512();
        old_data[{d.chunk[k], 3'(j)}] = dram[{d.chunk[k], 3'(j)}];
      end
    end
    inj_uncorr[burst_of(d, 8'd40)] = 8'b0000_0010;
    bad_lines = 32'h0010_0000;
    e = expected_desc(d, bad_lines);
    if (e.tail != 9'd40 || e.offset[20] != 8'd21 || e.offset[31] != 8'd32
        || e.chunk[1] != '0) begin
      fail("recompaction reference disagrees with the worked layout");
    end

    lock_image = d;
    bg_seen_q.delete();
    bg_desc_seen_q.delete();
    recomp_poison.delete();
    recomp_writes = 0;
    unparks_before = unparks;
    free_before = int'(free_chunks);

    // A threshold candidate whose segment is busy is kept, and the write
    // candidate's recompaction of the same segment retires it
    busy_all = 1'b1;
    @(posedge clk);
    rc_valid <= 1'b1; rc_seg <= SEG_W'(77); rc_write <= 1'b0;
    @(posedge clk);
    while (!rc_ready) @(posedge clk);
    rc_valid <= 1'b0;
    wait_cycles(30);
    if (bg_seen_q.size() != 0) fail("threshold recompaction of a busy segment");

    // Write-triggered: locks at once, then waits for the segment to drain
    rc_valid <= 1'b1; rc_seg <= SEG_W'(77); rc_write <= 1'b1;
    @(posedge clk);
    while (!rc_ready) @(posedge clk);
    rc_valid <= 1'b0;
    wait_cycles(40);
    if (bg_seen_q.size() != 1 || bg_seen_q[0].op != OP_RECOMP_LOCK) fail("no lock request");
    if (ds_pend_q.size() != 0 || recomp_writes != 0) fail("recompaction read while segment busy");
    busy_all = 1'b0;
    while (recomp_busy) @(posedge clk);
    wait_cycles(5);
    wait_for_free(free_before + 2, 2000);

    if (bg_seen_q.size() != 2 || bg_seen_q[1].op != OP_RECOMP_DONE) begin
      fail("no recompaction done request");
    end else begin
      if (bg_seen_q[0].slot != SLOT_W'(TRACKERS + RSV_RECOMP)
          || bg_seen_q[1].slot != SLOT_W'(TRACKERS + RSV_RECOMP)
          || bg_seen_q[1].seg != SEG_W'(77)) begin
        fail("recompaction requests carry the wrong slot or segment");
      end
      got = bg_desc_seen_q[1];
      if (got != e) begin
        fail("new descriptor differs from the expected layout");
        for (int l = 0; l < 32; l++) begin
          if (got.offset[l] != e.offset[l]) begin
            $display("  line %0d offset %0d, expected %0d", l, got.offset[l], e.offset[l]);
          end
        end
        $display("  tail %0d/%0d poison %h/%h", got.tail, e.tail, got.poison, e.poison);
      end
    end
    if (unparks == unparks_before) fail("no unpark after recompaction");
    for (int l = 0; l < 32; l++) begin
      if (d.code[l] != 0) begin
        size = enc_granules(enc_e'(d.code[l]));
        ob = burst_of(d, d.offset[l]);
        nb = burst_of(e, e.offset[l]);
        for (int k = 0; k < size; k++) begin
          if (e.poison[l]) begin
            if (!recomp_poison.exists(nb) || !recomp_poison[nb][e.offset[l][2:0] + k]) begin
              fail($sformatf("line %0d granule %0d not written poisoned", l, k));
            end
          end else if (dram[nb][64*(e.offset[l][2:0]+k)+:64]
                       != old_data[ob][64*(d.offset[l][2:0]+k)+:64]) begin
            fail($sformatf("line %0d granule %0d data moved wrongly", l, k));
          end
        end
      end
    end
    if (recomp_writes != 5) fail($sformatf("%0d bursts written back, expected 5", recomp_writes));
    // Holes inside the written bursts are zero
    for (int j = 0; j < 5; j++) begin
      if (!recomp_poison.exists({a, 3'(j)})) fail($sformatf("burst %0d not written", j));
    end
    if (dram[{a, 3'd0}][511:384] != '0) fail("hole in burst 0 not zero");
    if (recomp_poison[{a, 3'd2}] != 8'b1111_1100) begin
      fail($sformatf("burst 2 poison %b", recomp_poison[{a, 3'd2}]));
    end
    held[b] = 1'b1;
    held[c] = 1'b1;

    // ------------------------------------------------------------------------
    // Threshold candidates kept until they can run
    // ------------------------------------------------------------------------

    // Two one-granule lines with three holes between them in chunk a
    d = '0;
    d.chunk[0] = a;
    d.code[0]  = 3'd1; d.offset[0] = 8'd0;
    d.code[1]  = 3'd1; d.offset[1] = 8'd4;
    d.tail     = 9'd5;
    lock_image = d;
    cfg.recomp_threshold = 8'd2;

    // Taken during a flush pause, recompacted after it in the demand class
    pause = 1'b1;
    send_candidate(SEG_W'(90), 1'b0);
    wait_cycles(40);
    if (locks.exists(90)) fail("recompaction locked a segment during pause");
    // A stamp 100 cycles old, as the tracker pool keeps it; a fixed value
    // would lie past the clamp at some values of the wrapping count
    recomp_demand     = 1'b1;
    recomp_demand_age = now - AGE_W'(100);
    recomp_reqs       = 0;
    pause = 1'b0;
    wait_locks(90, 1, 2000);
    while (recomp_busy) @(posedge clk);
    recomp_demand = 1'b0;
    if (recomp_reqs != 2) fail($sformatf("%0d recompaction requests for one burst", recomp_reqs));

    // Busy far longer than the query limit: handed back after each of two
    // whole queries of 515 cycles, then forced at its next take. The forced
    // lock is requested 1,034 cycles after the first take, and the drain
    // still reads no burst until the segment is free.
    busy_all    = 1'b1;
    recomp_reqs = 0;
    send_candidate(SEG_W'(91), 1'b0);
    wait_cycles(1000);
    if (locks.exists(91)) fail("recompaction locked a busy segment before two whole queries");
    wait_locks(91, 1, 300);
    wait_cycles(2000);
    if (recomp_reqs != 0) fail("forced recompaction read while its segment was busy");
    if (locks[91] != 1) fail($sformatf("busy segment 91 locked %0d times", locks[91]));
    busy_all = 1'b0;
    while (recomp_busy) @(posedge clk);

    // Raised while RECOMP_EN is clear, recompacted once it is set
    cfg.recomp_en = 1'b0;
    send_candidate(SEG_W'(92), 1'b0);
    wait_cycles(200);
    if (locks.exists(92)) fail("threshold recompaction with RECOMP_EN clear");
    cfg.recomp_en = 1'b1;
    wait_locks(92, 1, 2000);
    while (recomp_busy) @(posedge clk);

    // Holes below the threshold at lock time: installed unchanged, no burst moved
    cfg.recomp_threshold = 8'd8;
    recomp_reqs = 0;
    bg_seen_q.delete();
    bg_desc_seen_q.delete();
    send_candidate(SEG_W'(93), 1'b0);
    wait_locks(93, 1, 2000);
    while (recomp_busy) @(posedge clk);
    wait_cycles(5);
    if (recomp_reqs != 0) fail("recompaction below the threshold moved bursts");
    if (bg_seen_q.size() != 2 || bg_seen_q[1].op != OP_RECOMP_DONE || bg_desc_seen_q[1] != d) begin
      fail("recompaction below the threshold did not install the descriptor unchanged");
    end

    // More candidates than the set holds while RECOMP_EN is clear: the sweep
    // reaches every segment once it is set
    cfg.recomp_en = 1'b0;
    for (int k = 0; k < 24; k++) send_candidate(SEG_W'(k), 1'b0);
    wait_cycles(20);
    locks.delete();
    cfg.recomp_en = 1'b1;
    for (int k = 0; k < CAPACITY; k++) wait_locks(k, 1, 20000);
    while (recomp_busy) @(posedge clk);
    wait_cycles(2000);
    if (recomp_busy) fail("recompaction still running after the sweep");
    $display("sweep locked %0d segments", locks.num());

    // Paused: a write candidate waits in its queue
    pause = 1'b1;
    wait_cycles(3);
    send_candidate(SEG_W'(94), 1'b1);
    wait_cycles(20);
    if (locks.exists(94)) fail("write candidate run during pause");
    pause = 1'b0;
    wait_locks(94, 1, 2000);
    while (recomp_busy) @(posedge clk);

    // A write candidate on a segment without holes moves nothing and unparks nothing
    wait_cycles(5);
    d.offset[1] = 8'd1;
    d.tail      = 9'd2;
    lock_image  = d;
    recomp_reqs = 0;
    bg_seen_q.delete();
    bg_desc_seen_q.delete();
    unparks_before = unparks;
    send_candidate(SEG_W'(95), 1'b1);
    wait_locks(95, 1, 2000);
    while (recomp_busy) @(posedge clk);
    wait_cycles(5);
    if (recomp_reqs != 0) fail("write recompaction of a segment without holes moved bursts");
    if (unparks != unparks_before) fail("write recompaction of a segment without holes unparked");
    if (bg_seen_q.size() != 2 || bg_desc_seen_q[1] != d) fail("segment without holes not installed unchanged");

    // ------------------------------------------------------------------------
    // Parked writes on segments without holes
    // ------------------------------------------------------------------------

    // Holes left in segment 95 by a later update retry the parked writes once
    send_hole(SEG_W'(96));
    wait_cycles(10);
    if (unparks != unparks_before) fail("holes in an unlisted segment unparked");
    send_hole(SEG_W'(95));
    wait_cycles(10);
    if (unparks != unparks_before + 1) begin
      fail($sformatf("%0d unparks after holes in a full segment, expected 1", unparks - unparks_before));
    end
    send_hole(SEG_W'(95));
    wait_cycles(10);
    if (unparks != unparks_before + 1) fail("holes in a segment already retried unparked again");

    // Nine full segments overflow the list of eight, after which holes in any
    // segment retry every parked write and the list starts empty
    locks.delete();
    for (int k = 0; k < 9; k++) begin
      send_candidate(SEG_W'(k), 1'b1);
      wait_locks(k, 1, 2000);
      while (recomp_busy) @(posedge clk);
    end
    wait_cycles(5);
    unparks_before = unparks;
    send_hole(SEG_W'(30));
    wait_cycles(10);
    if (unparks != unparks_before + 1) fail("holes after a list overflow did not unpark");
    send_hole(SEG_W'(3));
    wait_cycles(10);
    if (unparks != unparks_before + 1) fail("list not emptied by the overflow unpark");

    // Listed segments stay listed while holes appear elsewhere, and while the
    // idle hole inputs carry a listed segment's number
    send_candidate(SEG_W'(4), 1'b1);
    wait_locks(4, 2, 2000);
    while (recomp_busy) @(posedge clk);
    for (int k = 10; k < 20; k++) send_hole(SEG_W'(k));
    send_candidate(SEG_W'(19), 1'b1);
    wait_locks(19, 1, 2000);
    while (recomp_busy) @(posedge clk);
    wait_cycles(20);
    if (unparks != unparks_before + 1) fail("holes in unlisted segments unparked");
    send_hole(SEG_W'(4));
    wait_cycles(10);
    if (unparks != unparks_before + 2) fail("holes in a relisted segment did not unpark");
    send_hole(SEG_W'(19));
    wait_cycles(10);
    if (unparks != unparks_before + 3) fail("segment 19 left the list while the hole inputs idled on it");

    // ------------------------------------------------------------------------
    // Sweep past a set held by busy segments
    // ------------------------------------------------------------------------

    // Sixteen candidates on segments that never drain fill the set, and
    // segment 36 then finds it full. Each busy entry leaves the set when it
    // is handed back, so the sweep starts and reaches every quiet segment.
    locks.delete();
    busy_set[35:20] = '1;
    for (int k = 20; k < 36; k++) send_candidate(SEG_W'(k), 1'b0);
    send_candidate(SEG_W'(36), 1'b0);

    // A busy entry added behind the sweep position restarts the count, so
    // the sweep reaches its segment again once the segment drains
    wait_locks(19, 1, 40000);
    while (recomp_busy) @(posedge clk);
    busy_set[5] = 1'b1;
    send_candidate(SEG_W'(5), 1'b0);
    wait_cycles(1200);
    if (locks[5] != 1) fail("busy entry 5 locked");
    busy_set[5] = 1'b0;

    wait_locks(36, 1, 40000);
    for (int k = 20; k < 36; k++) begin
      if (locks.exists(k)) fail($sformatf("busy segment %0d locked", k));
    end
    wait_locks(5, 2, 60000);
    wait_idle(1000, 60000);
    for (int k = 0; k < CAPACITY; k++) begin
      if ((k < 20 || k > 35) && !locks.exists(k)) fail($sformatf("sweep missed segment %0d", k));
    end
    busy_set = '0;

    // ------------------------------------------------------------------------
    // Wishes of parked writes
    // ------------------------------------------------------------------------

    // A wish for a segment already queued is taken without a second entry,
    // and a repeated wish too
    locks.delete();
    pause = 1'b1;
    wait_cycles(3);
    send_candidate(SEG_W'(40), 1'b1);
    send_wish(SEG_W'(40));
    send_wish(SEG_W'(41));
    send_wish(SEG_W'(41));
    pause = 1'b0;
    wait_locks(40, 1, 2000);
    wait_locks(41, 1, 2000);
    wait_idle(200, 4000);
    if (locks[40] != 1 || locks[41] != 1) begin
      fail($sformatf("segments 40 and 41 locked %0d and %0d times, expected once", locks[40],
                     locks[41]));
    end

    // A wish for the segment in a write recompaction is taken without an entry
    send_candidate(SEG_W'(42), 1'b1);
    while (!(recomp_write && seg_query == SEG_W'(42))) @(posedge clk);
    @(negedge clk);
    send_wish(SEG_W'(42));
    wait_idle(200, 4000);
    if (locks[42] != 1) fail($sformatf("segment 42 locked %0d times, expected once", locks[42]));

    // Wishes wait behind a full write queue and are not lost
    pause = 1'b1;
    wait_cycles(3);
    for (int k = 43; k < 47; k++) send_candidate(SEG_W'(k), 1'b1);
    @(negedge clk);
    wish_valid = 1'b1;
    wish_seg   = SEG_W'(47);
    wait_cycles(20);
    if (wish_ready) fail("wish taken by a full write queue");
    pause = 1'b0;
    while (!wish_ready) @(posedge clk);
    @(negedge clk);
    wish_valid = 1'b0;
    for (int k = 43; k < 48; k++) wait_locks(k, 1, 4000);
    wait_idle(200, 4000);

    // ------------------------------------------------------------------------
    // Growing line of a write candidate
    // ------------------------------------------------------------------------

    // Line 0 of one granule at granule 1 between line 4 and two raw lines,
    // with six holes. A write candidate whose line 0 still waits at three
    // granules places it last at the tail. One whose line 0 was already
    // stored at its new size, because its write was retried and placed
    // before the lock, repacks in offset order and moves nothing.
    d = '0;
    d.chunk[0] = a;
    d.code[4] = 3'd1; d.offset[4] = 8'd0;
    d.code[0] = 3'd1; d.offset[0] = 8'd1;
    d.code[1] = 3'd7; d.offset[1] = 8'd8;
    d.code[2] = 3'd7; d.offset[2] = 8'd16;
    d.tail    = 9'd24;
    lock_image = d;
    for (int k = 0; k < 2; k++) begin
      bg_seen_q.delete();
      bg_desc_seen_q.delete();
      pause = 1'b1;
      wait_cycles(3);
      rc_grow = '{valid: 1'b1, line: '0, size: (k == 0) ? GRAN_W'(3) : GRAN_W'(1)};
      send_candidate(SEG_W'(48 + k), 1'b1);
      rc_grow = '0;
      pause = 1'b0;
      wait_locks(48 + k, 1, 2000);
      wait_idle(200, 4000);
      e = expected_desc(d, '0);
      if (k == 0) begin
        e.offset[0] = 8'd24;
        e.tail      = 9'd25;
      end
      got = (bg_desc_seen_q.size() == 2) ? bg_desc_seen_q[1] : '0;
      if (bg_seen_q.size() != 2 || bg_seen_q[1].op != OP_RECOMP_DONE || got != e) begin
        fail($sformatf("growing line 0 %s: line 0 at %0d tail %0d, expected %0d and %0d",
                       (k == 0) ? "still waiting" : "already placed", got.offset[0], got.tail,
                       e.offset[0], e.tail));
      end
    end

    // ------------------------------------------------------------------------
    // Room made by a repack that moves no line
    // ------------------------------------------------------------------------

    // Each growing line already ends where the repack places it, so no line
    // moves, but the repack lowers the tail: the line then ends at the new
    // tail and its retry grows in place. The writes parked on the segment are
    // retried at once, and the segment is not listed as full. The chunks are
    // numbers past CHUNK_LAST, because no chunk above the new tail is freed.
    //   k = 0: 31 raw lines, line 31 of one granule at 248, tail 256, line 31
    //          growing to 8 granules
    //   k = 1: the same with the free stack empty: 7 raw lines, line 7 of one
    //          granule at 56, tail 64, one chunk, line 7 growing to 8
    //   k = 2: 16 raw lines, then lines 29, 30 and 31 of 1, 5 and 3 granules
    //          at 128, 129 and 136, tail 144, all three growing to 8
    // Earlier write candidates on segments without holes may have overflowed
    // the list of full segments; holes in any segment empty it
    send_hole(SEG_W'(39));
    wait_cycles(10);
    for (int k = 0; k < 3; k++) begin
      int lines;
      d = '0;
      lines = (k == 0) ? 31 : (k == 1) ? 7 : 16;
      for (int l = 0; l < lines; l++) begin
        d.code[l]   = 3'd7;
        d.offset[l] = 8'(8 * l);
      end
      for (int j = 0; j < 4; j++) begin
        d.chunk[j] = CHUNK_W'(CHUNK_LAST + 1 + j);
      end
      if (k == 0) begin
        d.code[31] = 3'd1; d.offset[31] = 8'd248;
        d.tail     = 9'd256;
      end else if (k == 1) begin
        d.code[7]  = 3'd1; d.offset[7] = 8'd56;
        d.tail     = 9'd64;
        d.chunk[1] = '0; d.chunk[2] = '0; d.chunk[3] = '0;
      end else begin
        d.code[29] = 3'd1; d.offset[29] = 8'd128;
        d.code[30] = 3'd6; d.offset[30] = 8'd129;
        d.code[31] = 3'd3; d.offset[31] = 8'd136;
        d.tail     = 9'd144;
        d.chunk[3] = '0;
      end
      lock_image = d;
      e = expected_desc(d, '0);
      if (e.offset != d.offset || e.tail >= d.tail) begin
        fail($sformatf("room case %0d: reference moves a line or keeps the tail", k));
      end

      // The free stack emptied as the pipeline would
      if (k == 1) begin
        popped_q.delete();
        free_before = int'(free_chunks) + to_push_q.size();
        pop_pct = 100;
        while (!stack_empty) @(posedge clk);
        pop_pct = 0;
        wait_cycles(5);
      end

      bg_seen_q.delete();
      bg_desc_seen_q.delete();
      unparks_before = all_unparks;
      size = seg_unparks;
      pause = 1'b1;
      wait_cycles(3);
      if (k == 2) begin
        rc_grow = '{valid: 1'b1, line: 5'd30, size: GRAN_W'(8)};
        send_candidate(SEG_W'(50 + k), 1'b1);
        rc_grow = '{valid: 1'b1, line: 5'd29, size: GRAN_W'(8)};
        send_candidate(SEG_W'(50 + k), 1'b1);
        rc_grow = '{valid: 1'b1, line: 5'd31, size: GRAN_W'(8)};
        send_candidate(SEG_W'(50 + k), 1'b1);
      end else begin
        rc_grow = '{valid: 1'b1, line: (k == 0) ? 5'd31 : 5'd7, size: GRAN_W'(8)};
        send_candidate(SEG_W'(50 + k), 1'b1);
      end
      rc_grow = '0;
      pause = 1'b0;
      wait_locks(50 + k, 1, 2000);
      wait_idle(200, 4000);
      got = (bg_desc_seen_q.size() == 2) ? bg_desc_seen_q[1] : '0;
      if (bg_seen_q.size() != 2 || bg_seen_q[1].op != OP_RECOMP_DONE || got != e) begin
        fail($sformatf("room case %0d: tail %0d, expected %0d", k, got.tail, e.tail));
      end
      if (seg_unparks != size + 1) begin
        fail($sformatf("room case %0d: %0d segment unparks after the repack, expected 1", k,
                       seg_unparks - size));
      end
      if (all_unparks != unparks_before) begin
        fail($sformatf("room case %0d: unpark of every parked write", k));
      end

      // Not listed as full: holes left in the segment later retry nothing
      send_hole(SEG_W'(50 + k));
      wait_cycles(10);
      if (all_unparks != unparks_before) begin
        fail($sformatf("room case %0d: segment listed as full", k));
      end

      if (k == 1) begin
        while (popped_q.size() != 0) to_push_q.push_back(popped_q.pop_back());
        push_pct = 80;
        wait_for_free(free_before, 20000);
      end
    end

    // Holes that a repack cannot close (three granules left after a line of
    // five, before a raw line) move no line and keep the tail: no room, so
    // the segment is listed as full and its writes stay parked until holes
    // are left in it
    d = '0;
    d.chunk[0] = CHUNK_W'(CHUNK_LAST + 1);
    d.code[0]  = 3'd6; d.offset[0] = 8'd0;
    d.code[1]  = 3'd7; d.offset[1] = 8'd8;
    d.tail     = 9'd16;
    lock_image = d;
    bg_seen_q.delete();
    bg_desc_seen_q.delete();
    unparks_before = all_unparks;
    size = seg_unparks;
    send_candidate(SEG_W'(53), 1'b1);
    wait_locks(53, 1, 2000);
    wait_idle(200, 4000);
    if (bg_seen_q.size() != 2 || bg_desc_seen_q[1] != d) fail("repack without room changed the segment");
    if (seg_unparks != size) fail("repack without room retried its writes");
    send_hole(SEG_W'(53));
    wait_cycles(10);
    if (all_unparks != unparks_before + 1) fail("segment of a repack without room not listed as full");

    // ------------------------------------------------------------------------
    // Stack transfer held at the downstream port past the age clamp
    // ------------------------------------------------------------------------

    // The refill's stamp would follow the cycle count after 768 cycles; the
    // offer must keep the stamp of its first cycle for all 1,100
    wait_idle(50, 4000);
    // The chunks popped here go back at the end
    free_before   = int'(free_chunks) + to_push_q.size();
    pops_before   = popped_q.size();
    ds_offer_most = 0;
    ds_ready_pct = 0;
    wait_cycles(2);
    pop_pct = 100;
    while (!(ds_valid && ds_req.tag.kind == TAG_STACK) && !stack_empty) @(posedge clk);
    pop_pct = 0;
    if (!ds_valid) fail("no stack transfer offered to hold");
    wait_cycles(1100);
    if (ds_offer_most < 1100) begin
      fail($sformatf("longest held offer %0d cycles, expected 1100", ds_offer_most));
    end
    ds_ready_pct = 70;
    wait_cycles(2);
    while (popped_q.size() > pops_before) to_push_q.push_back(popped_q.pop_back());
    push_pct = 80;
    wait_for_free(free_before, 20000);
    $display("longest held downstream offer %0d cycles", ds_offer_most);

    // ------------------------------------------------------------------------
    // Init with its layout written in the cycle before the start
    // ------------------------------------------------------------------------

    // 100 chunks from 7 and 20 segments, four blocks of them in DRAM
    wait_cycles(20);
    desc_writes.delete();
    @(negedge clk);
    cfg.capacity    = SEG_W'(20);
    cfg.chunk_first = CHUNK_W'(7);
    cfg.chunk_last  = CHUNK_W'(106);
    @(posedge clk) init <= 1'b1;
    @(posedge clk) init <= 1'b0;
    @(posedge clk);
    if (init_done) fail("init done still set after a new init");
    while (!init_done) @(posedge clk);
    if (desc_writes.num() != 20) begin
      fail($sformatf("%0d descriptors zeroed by the second init, expected 20", desc_writes.num()));
    end
    wait_cycles(5);
    if (int'(free_chunks) != 100) begin
      fail($sformatf("free chunks %0d after the second init, expected 100", free_chunks));
    end

    // ------------------------------------------------------------------------
    // Init that waits for the requests in flight
    // ------------------------------------------------------------------------

    // While the pipeline reports work in flight, the stack keeps serving it:
    // chunks are offered, taken and released, and a refill outstanding at
    // the start lands. Nothing is cleared or written until the pipeline is
    // idle, and a check that finds work again after the close opens it again.
    wait_cycles(20);
    held.delete();
    for (int k = 7; k <= 106; k++) held[CHUNK_W'(k)] = 1'b1;
    popped_q.delete();
    desc_writes.delete();
    unparks_before = unparks;
    clears_before  = init_clears;
    ds_ready_pct   = 0;
    pop_pct        = 100;
    while (!(ds_valid && ds_req.tag.kind == TAG_STACK && !ds_req.write)) @(posedge clk);
    pop_pct   = 0;
    init_idle = 1'b0;
    @(posedge clk) init <= 1'b1;
    @(posedge clk) init <= 1'b0;
    @(posedge clk);
    if (init_done || !init_busy) fail("init not started at once");
    pops_before = popped_q.size();
    pop_pct = 30;
    wait_cycles(40);
    ds_ready_pct = 70;
    wait_cycles(200);
    pop_pct = 0;
    wait_cycles(2);
    if (popped_q.size() == pops_before) fail("no chunk taken while init waits");
    if (refills == 0) fail("no refill while init waits");
    if (init_hold || init_clears != clears_before || desc_writes.num() != 0) begin
      fail("init went on while the pipeline was busy");
    end
    while (popped_q.size() != 0) to_push_q.push_back(popped_q.pop_front());
    push_pct = 80;
    while (to_push_q.size() != 0 || free_valid) @(posedge clk);
    push_pct = 0;
    if (!init_busy || init_done) fail("init ended while the pipeline was busy");

    // Work found again in the check after the close
    init_idle = 1'b1;
    while (!init_hold) @(posedge clk);
    init_idle = 1'b0;
    wait_cycles(10);
    if (init_hold || init_clears != clears_before) fail("init did not reopen the pipeline");
    wait_cycles(50);
    init_idle = 1'b1;
    while (!init_done) @(posedge clk);
    if (init_clears != clears_before + 1) begin
      fail($sformatf("%0d init clears", init_clears - clears_before));
    end
    if (desc_writes.num() != 20) fail($sformatf("%0d descriptors zeroed", desc_writes.num()));
    wait_cycles(5);
    if (unparks == unparks_before) fail("no unpark after init");
    if (int'(free_chunks) != 100) fail($sformatf("free chunks %0d after the drained init", free_chunks));

    wait_cycles(20);
    $display("unparks %0d, empty events %0d", unparks, empty_events);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
