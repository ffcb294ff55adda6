// ============================================================================
// tb_tracker_pool.sv : tracker pool protocol testbench
// ============================================================================

module tb_tracker_pool;
  import mcc_pkg::*;

  localparam int TRACKERS = 16;
  localparam int HSLOT_W = $clog2(TRACKERS);
  localparam int WRITE_CAP = TRACKERS * 3 / 4;
  localparam int REQUESTS = 3000;
  localparam int LINES = 24;  // lines in use, so lines and bursts collide
  localparam int WATCHDOG = 400000;
  localparam int RAW_BASE = 31'h0100_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  function automatic logic [HOST_DATA_W-1:0] random_line();
    logic [HOST_DATA_W-1:0] v;
    for (int i = 0; i < HOST_DATA_W / 32; i++) begin
      v[32*i+:32] = $urandom;
    end
    return v;
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                        req_valid;
  logic                        req_ready;
  logic                        read_ready;
  logic                        write_ready;
  host_req_t                   req;
  logic      [HOST_DATA_W-1:0] req_wdata;
  logic      [HOST_STRB_W-1:0] req_wstrb;
  logic      [    HSLOT_W-1:0] alloc_slot;
  logic                        pipe_valid;
  logic                        pipe_ready;
  logic                        pipe_write_room;
  pipe_req_t                   pipe_req;
  logic                        bop_valid;
  burst_op_t                   bop;
  bop_mask_t                   bop_mask_next;  // masks of the result offered
  bop_mask_t                   bop_mask;       // masks of the result taken last cycle

  // The descriptor pipeline gives the masks one cycle after the result
  always @(posedge clk) begin
    if (bop_valid) begin
      bop_mask <= bop_mask_next;
    end
  end
  logic                        ds_valid;
  logic                        ds_ready;
  ds_req_t                     ds_req;
  ds_mask_t                    ds_mask;
  logic                        rsp_valid;
  ds_rsp_t                     rsp;
  logic      [  DS_DATA_W-1:0] rsp_data;
  logic                        rsp_hold;
  logic                        ret_valid;
  logic      [    HSLOT_W-1:0] ret_slot;
  logic      [HOST_DATA_W-1:0] ret_data;
  logic      [            1:0] ret_resp;
  logic                        ret_to_host;
  logic                        grp_valid;
  logic                        grp_ready;
  group_t                      grp;
  logic                        wbuf_re;
  logic      [    HSLOT_W-1:0] wbuf_slot;
  logic      [HOST_DATA_W-1:0] wbuf_data;
  logic      [HOST_STRB_W-1:0] wbuf_strb;
  logic                        bw_done_valid;
  logic                        bw_done_ready;
  logic      [     SLOT_W-1:0] bw_done_slot;
  logic      [            1:0] bw_done_resp;
  logic                        bw_brel_valid;
  logic      [     SLOT_W-1:0] bw_brel_slot;
  logic      [       SEG_W-1:0] mark_seg = '0;
  logic      [    SBURST_W-1:0] mark_sburst = '0;
  logic                         mark_done = 1'b0;
  logic      [BURST_ADDR_W-1:0] mark_done_burst = '0;
  logic      [    GRANULES-1:0] mark_done_gran = '0;
  logic      [    GRANULES-1:0] mark_busy_gran;
  logic                        mrg_pend_valid;
  logic      [    HSLOT_W-1:0] mrg_pend_slot;
  logic                        mrg_take;
  logic                        mrg_valid;
  logic                        mrg_ready;
  logic      [    HSLOT_W-1:0] mrg_slot;
  logic      [HOST_DATA_W-1:0] mrg_data;
  logic                        rsent_valid;
  logic      [    HSLOT_W-1:0] rsent_slot;
  logic                        wdone_valid;
  logic      [    HSLOT_W-1:0] wdone_slot;
  logic      [            1:0] wdone_resp;
  logic                        unpark;
  logic                        unpark_seg;
  logic                        unpark_other;
  logic      [            7:0] parked;
  logic      [      SEG_W-1:0] seg_query;
  logic                        seg_busy;
  logic                        recomp_write;
  logic                        rc_drop;
  logic      [       SLOT_W-1:0] rc_drop_slot;
  logic                        wish_valid;
  logic                        wish_ready;
  logic      [      SEG_W-1:0] wish_seg;
  logic                        park_wait;
  logic      [      AGE_W-1:0] park_wait_age;
  logic                        scrub_wait;
  logic      [      AGE_W-1:0] scrub_wait_age;
  logic                        idle;
  logic                        quiesced;
  logic                        init_quiet;
  logic                        err_valid;
  logic                        err_ready;
  err_rec_t                    err_rec;
  logic                        err_lost;
  logic                        stat_read;
  logic                        stat_write;

  // The host port takes a request with the ready of its kind
  assign req_ready = req.write ? write_ready : read_ready;

  mcc_tracker_pool #(
      .TRACKERS(TRACKERS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_now           (AGE_W'(cycle)),
      .i_req_valid     (req_valid),
      .o_read_ready    (read_ready),
      .o_write_ready   (write_ready),
      .i_req           (req),
      .i_req_wdata     (req_wdata),
      .i_req_wstrb     (req_wstrb),
      .o_alloc_slot    (alloc_slot),
      .o_pipe_valid    (pipe_valid),
      .i_pipe_ready    (pipe_ready),
      .i_pipe_write_room(pipe_write_room),
      .o_pipe_req      (pipe_req),
      .i_bop_valid     (bop_valid),
      .i_bop           (bop),
      .i_bop_mask      (bop_mask),
      .o_ds_valid      (ds_valid),
      .i_ds_ready      (ds_ready),
      .o_ds_req        (ds_req),
      .o_ds_mask       (ds_mask),
      .i_rsp_valid     (rsp_valid),
      .i_rsp           (rsp),
      .i_rsp_data      (rsp_data),
      .o_rsp_hold      (rsp_hold),
      .o_ret_valid     (ret_valid),
      .o_ret_slot      (ret_slot),
      .o_ret_data      (ret_data),
      .o_ret_resp      (ret_resp),
      .o_ret_to_host   (ret_to_host),
      .o_grp_valid     (grp_valid),
      .i_grp_ready     (grp_ready),
      .o_grp           (grp),
      .i_wbuf_re       (wbuf_re),
      .i_wbuf_slot     (wbuf_slot),
      .o_wbuf_data     (wbuf_data),
      .o_wbuf_strb     (wbuf_strb),
      .i_bw_done_valid (bw_done_valid),
      .o_bw_done_ready (bw_done_ready),
      .i_bw_done_slot  (bw_done_slot),
      .i_bw_done_resp  (bw_done_resp),
      .i_bw_brel_valid (bw_brel_valid),
      .i_bw_brel_slot  (bw_brel_slot),
      .i_mark_seg      (mark_seg),
      .i_mark_sburst   (mark_sburst),
      .o_mark_busy_gran(mark_busy_gran),
      .i_mark_done     (mark_done),
      .i_mark_done_burst(mark_done_burst),
      .i_mark_done_gran(mark_done_gran),
      .o_mrg_pend_valid(mrg_pend_valid),
      .o_mrg_pend_slot (mrg_pend_slot),
      .i_mrg_take      (mrg_take),
      .i_mrg_valid     (mrg_valid),
      .o_mrg_ready     (mrg_ready),
      .i_mrg_slot      (mrg_slot),
      .i_mrg_data      (mrg_data),
      .i_rsent_valid   (rsent_valid),
      .i_rsent_slot    (rsent_slot),
      .o_wdone_valid   (wdone_valid),
      .o_wdone_slot    (wdone_slot),
      .o_wdone_resp    (wdone_resp),
      .i_unpark        (unpark),
      .i_unpark_seg    (unpark_seg),
      .i_unpark_other  (unpark_other),
      .o_parked        (parked),
      .i_seg_query     (seg_query),
      .o_seg_busy      (seg_busy),
      .o_seg_demand    (),
      .i_recomp_write  (recomp_write),
      .i_rc_drop       (rc_drop),
      .i_rc_drop_slot  (rc_drop_slot),
      .o_wish_valid    (wish_valid),
      .i_wish_ready    (wish_ready),
      .o_wish_seg      (wish_seg),
      .o_park_wait     (park_wait),
      .o_park_wait_age (park_wait_age),
      .o_scrub_wait    (scrub_wait),
      .o_scrub_wait_age(scrub_wait_age),
      .o_idle          (idle),
      .o_quiesced      (quiesced),
      .o_init_quiet    (init_quiet),
      .o_err_valid     (err_valid),
      .i_err_ready     (err_ready),
      .o_err_rec       (err_rec),
      .o_err_lost      (err_lost),
      .o_stat_read     (stat_read),
      .o_stat_write    (stat_write)
  );

  // ==========================================================================
  // Request records
  // ==========================================================================

  typedef enum int {
    RQ_OPEN,      // waiting for the pipeline or a burst
    RQ_OLD_BACK,  // partial write: old line returned
    RQ_MERGING,   // partial write: merge taken
    RQ_RETURNED,  // read: line returned, rsent pending
    RQ_CLOSED
  } rq_state_e;

  typedef struct {
    int                     slot;
    logic                   write;
    logic                   partial;
    logic [1:0]             err;
    logic [LINE_ADDR_W-1:0] line_addr;
    rq_state_e              state;
    logic                   line_done;   // left the line check by the rules
    logic                   first_pipe;
    logic [1:0]             exp_resp;
    logic [HOST_DATA_W-1:0] exp_data;
    logic [HOST_DATA_W-1:0] wdata;       // line the write buffer must hold
    logic [HOST_STRB_W-1:0] wstrb;
    pipe_op_e               next_op;
    int                     parks;
    logic                   in_pipe;     // on o_pipe or waiting for its result
    logic                   unpark_seen; // unpark while in_pipe
    logic                   parked;
    logic [AGE_W-1:0]       age;         // allocation stamp
    int                     alloc_cyc;
    int                     done_cyc;    // cycle its line was done, 0 before
    int                     wdone_cyc;   // cycle of its write completion, 0 before
  } rq_t;

  rq_t rqs[$];
  int owner[TRACKERS];
  int writes_owned = 0;
  int rq_made = 0;
  int closed = 0;
  int parked_count = 0;
  int host_errors = 0;
  int err_records = 0;
  int groups_seen = 0;
  int multi_groups = 0;
  int merges = 0;
  int parks_seen = 0;
  int takes = 0;
  // Reads whose line was taken and has not yet come back, by the slot that
  // lent it, and lent slots allocated again before the read's line returned
  int lent_by[int];
  int lent_reused = 0;
  int parked_takes = 0;
  // Takes from a write whose line was done before the take, which the line
  // check keeps for its reads
  int kept_takes = 0;

  // Compact lines share a burst, four to one, and raw lines own one
  logic small_line[LINES];

  function automatic logic [LINE_ADDR_W-1:0] line_of(input int n);
    return LINE_ADDR_W'(34'h40 + (n / 8) * 32 + (n % 8));
  endfunction

  function automatic logic [BURST_ADDR_W-1:0] burst_of(input logic [LINE_ADDR_W-1:0] line_addr,
                                                       input logic compact);
    if (compact) return BURST_ADDR_W'(line_addr >> 2);
    return BURST_ADDR_W'(RAW_BASE + line_addr);
  endfunction

  function automatic int line_index(input logic [LINE_ADDR_W-1:0] line_addr);
    for (int n = 0; n < LINES; n++) begin
      if (line_of(n) == line_addr) return n;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Host port model
  // ==========================================================================

  logic                        req_fire = 1'b0;
  logic                        hold_requests = 1'b0;
  logic                        directed_only = 1'b0;

  host_req_t                   next_req;
  logic      [HOST_DATA_W-1:0] next_wdata;
  logic      [HOST_STRB_W-1:0] next_wstrb;
  int                          directed_line = -1;
  int                          directed_kind = 0;  // 0 read, 1 write

  task automatic make_request();
    int n;
    int pick;
    n                  = (directed_line >= 0) ? directed_line : $urandom % LINES;
    pick               = $urandom % 100;
    next_req           = '0;
    next_req.line_addr = line_of(n);
    next_req.id        = HOST_ID_W'($urandom % 4);
    next_req.write     = (directed_line >= 0) ? (directed_kind == 1) : (pick < 50);
    next_req.beats     = 9'd1;
    next_req.last      = 1'b1;
    next_req.err       = (directed_line < 0 && $urandom % 40 == 0) ? RESP_DECERR : RESP_OKAY;
    next_wdata         = '0;
    next_wstrb         = '1;
    if (next_req.write) begin
      case ($urandom % 6)
        0: next_wdata = '0;
        1, 2:
        next_wdata = HOST_DATA_W'(random_line()) & {{(HOST_DATA_W - 128) {1'b0}}, {128{1'b1}}};
        default: next_wdata = random_line();
      endcase
      if ($urandom % 3 == 0 && directed_line < 0) begin
        next_wstrb = random_line() [HOST_STRB_W-1:0];
        if (next_wstrb == '1) next_wstrb[0] = 1'b0;
      end
      next_req.partial = (next_wstrb != '1);
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      req_valid = 1'b0;
    end else if (!req_valid || req_fire) begin
      req_valid = 1'b0;
      if (!hold_requests && rq_made < REQUESTS && ($urandom % 3 != 0)) begin
        make_request();
        req       = next_req;
        req_wdata = next_wdata;
        req_wstrb = next_wstrb;
        req_valid = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Downstream models: descriptor pipeline, arbiter, burst writer
  // ==========================================================================

  typedef struct {
    int       rq;
    pipe_op_e op;
    int       due;
    bop_e     kind;
  } pipe_item_t;

  typedef struct {
    int                   due;
    ds_rsp_t              rsp;
    logic [DS_DATA_W-1:0] data;
  } rsp_item_t;

  typedef struct {
    int         due;
    int         slot;
    logic [1:0] resp;
  } done_item_t;

  pipe_item_t pipe_items [$];
  rsp_item_t  rsp_items  [$];
  done_item_t done_items [$];
  int         brel_items [$];
  int         brel_due   [$];
  int         rsent_slots[$];
  int         rsent_due  [$];
  int         wbuf_checks[$];

  // Burst holders as the rules define them: every arrival in order, with
  // its grant and release
  typedef struct {
    logic [BURST_ADDR_W-1:0] burst;
    logic                    writer;
    int                      slot;
    logic                    granted;
    logic                    released;
  } arrival_t;

  arrival_t                    arrivals        [$];

  // Open group of the rules, rebuilt from the bop stream
  logic                        og_valid = 1'b0;
  logic     [BURST_ADDR_W-1:0] og_burst;
  int                          og_members      [$];
  logic     [    GRANULES-1:0] og_mask;
  logic     [    GRANULES-1:0] og_live;
  int                          og_idle = 0;
  int                          exp_groups      [$] [$];
  logic     [    GRANULES-1:0] exp_group_live  [$];

  function automatic logic [GRANULES-1:0] gran_mask(input int gran, input int size);
    logic [GRANULES-1:0] mask;
    mask = '0;
    for (int g = gran; g < gran + size && g < GRANULES; g++) begin
      mask[g] = 1'b1;
    end
    return mask;
  endfunction

  task automatic seal_group();
    if (og_valid) begin
      exp_groups.push_back(og_members);
      exp_group_live.push_back(og_live);
      og_valid = 1'b0;
    end
  endtask

  function automatic int find_arrival(input int slot);
    for (int a = arrivals.size() - 1; a >= 0; a--) begin
      if (arrivals[a].slot == slot && !arrivals[a].released) return a;
    end
    return -1;
  endfunction

  // A writer may be granted once every earlier arrival of its burst has been
  // released. A reader is granted at once.
  task automatic check_grant(input int a, input string what);
    for (int b = 0; b < a; b++) begin
      if (arrivals[b].burst == arrivals[a].burst && !arrivals[b].released
          && arrivals[a].writer) begin
        fail($sformatf(
             "%s of slot %0d granted while slot %0d holds or waits for burst %h",
             what,
             arrivals[a].slot,
             arrivals[b].slot,
             arrivals[a].burst
             ));
      end
    end
    arrivals[a].granted = 1'b1;
  endtask

  logic       pipe_fire = 1'b0;
  logic       bop_fire = 1'b0;
  logic       ds_fire = 1'b0;
  logic       grp_fire = 1'b0;
  logic       mrg_fire = 1'b0;
  pipe_item_t bop_item;
  int         mrg_wait_slot = -1;
  int         mrg_send_at = 0;

  // Pauses of the read data, newest first
  logic [3:0] hold_hist = '0;
  logic       rsp_paused = 1'b0;
  logic       rsp_storm = 1'b0;
  int         rsp_holds = 0;
  int         paused_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_hold && !hold_hist[0]) rsp_holds++;
      if (rsp_paused) paused_cycles++;
      hold_hist <= {hold_hist[2:0], rsp_hold};
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      pipe_ready    = 1'b0;
      pipe_write_room = 1'b0;
      bop_valid     = 1'b0;
      ds_ready      = 1'b0;
      grp_ready     = 1'b0;
      rsp_valid     = 1'b0;
      bw_done_valid = 1'b0;
      bw_brel_valid = 1'b0;
      rsent_valid   = 1'b0;
      mrg_take      = 1'b0;
      mrg_valid     = 1'b0;
      wbuf_re       = 1'b0;
      unpark        = 1'b0;
      unpark_seg    = 1'b0;
      unpark_other  = 1'b0;
      err_ready     = 1'b0;
      recomp_write  = 1'b0;
      rc_drop       = 1'b0;
      wish_ready    = 1'b0;
    end else begin
      rc_drop    = 1'b0;
      pipe_ready = ($urandom % 5 != 0);
      // Write room: random, with no room for 32 cycles out of every 512
      pipe_write_room = (cycle % 512 >= 32) && ($urandom % 3 != 0);
      ds_ready   = ($urandom % 4 != 0);
      grp_ready  = ($urandom % 4 != 0);
      err_ready  = 1'b1;

      // Results leave in order within a segment, in any order across them
      if (!bop_valid || bop_fire) begin
        bop_valid = 1'b0;
        for (int i = 0; i < pipe_items.size(); i++) begin
          logic older_same_seg;
          older_same_seg = 1'b0;
          for (int j = 0; j < i; j++) begin
            if (rqs[pipe_items[j].rq].line_addr[LINE_ADDR_W-1:LINE_IDX_W]
                == rqs[pipe_items[i].rq].line_addr[LINE_ADDR_W-1:LINE_IDX_W]) begin
              older_same_seg = 1'b1;
            end
          end
          if (!bop_valid && !older_same_seg && cycle >= pipe_items[i].due
              && ($urandom % 3 != 0)) begin
            bop_item = pipe_items[i];
            pipe_items.delete(i);
            bop_valid = 1'b1;
            drive_bop(bop_item);
            // Half the parks report a candidate that found the queue full
            if (bop_item.kind == BOP_PARK && $urandom % 2 == 0) begin
              rc_drop      = 1'b1;
              rc_drop_slot = SLOT_W'(rqs[bop_item.rq].slot);
            end
            break;
          end
        end
      end

      // One decoded response per cycle, sometimes for another requester. A
      // pause asked for by the tracker pool lowers RREADY a cycle later, and
      // the decoder returns a burst one or three cycles after taking it, so
      // a cycle has no read response once RREADY was low one and three
      // cycles before it. In storms, read data of other requesters comes in
      // every cycle.
      rsp_valid = 1'b0;
      rsp_paused = hold_hist[1] && hold_hist[3];
      rsp_storm  = ((cycle / 700) % 5 == 4);
      for (int i = 0; i < rsp_items.size(); i++) begin
        if (rsp_paused) break;
        if (!rsp_valid && cycle >= rsp_items[i].due) begin
          rsp       = rsp_items[i].rsp;
          rsp_data  = rsp_items[i].data;
          rsp_valid = 1'b1;
          rsp_items.delete(i);
          break;
        end
      end
      if (!rsp_valid && !rsp_paused && (rsp_storm || $urandom % 20 == 0)) begin
        rsp           = '0;
        rsp.tag.kind  = TAG_RMW;
        rsp.tag.index = TAG_IDX_W'($urandom % TRACKERS);
        rsp_data      = random_line();
        rsp_valid     = 1'b1;
      end

      bw_done_valid = 1'b0;
      for (int i = 0; i < done_items.size(); i++) begin
        if (!bw_done_valid && cycle >= done_items[i].due) begin
          bw_done_valid = 1'b1;
          bw_done_slot  = SLOT_W'(done_items[i].slot);
          bw_done_resp  = done_items[i].resp;
          done_items.delete(i);
          break;
        end
      end

      bw_brel_valid = 1'b0;
      for (int i = 0; i < brel_items.size(); i++) begin
        if (!bw_brel_valid && cycle >= brel_due[i]) begin
          bw_brel_valid = 1'b1;
          bw_brel_slot  = SLOT_W'(brel_items[i]);
          brel_items.delete(i);
          brel_due.delete(i);
          break;
        end
      end

      rsent_valid = 1'b0;
      for (int i = 0; i < rsent_slots.size(); i++) begin
        if (!rsent_valid && cycle >= rsent_due[i]) begin
          rsent_valid = 1'b1;
          rsent_slot  = HSLOT_W'(rsent_slots[i]);
          rsent_slots.delete(i);
          rsent_due.delete(i);
          break;
        end
      end

      wbuf_re = 1'b0;
      if (wbuf_checks.size() != 0) begin
        wbuf_re   = 1'b1;
        wbuf_slot = HSLOT_W'(wbuf_checks[0]);
      end

      // Merge: take the pending slot, return a merged line a little later
      mrg_take = 1'b0;
      if (mrg_pend_valid && mrg_wait_slot < 0 && $urandom % 3 == 0) begin
        mrg_take = 1'b1;
      end
      if (!mrg_valid || mrg_fire) begin
        mrg_valid = 1'b0;
        if (mrg_wait_slot >= 0 && cycle >= mrg_send_at) begin
          mrg_valid = 1'b1;
          mrg_slot  = HSLOT_W'(mrg_wait_slot);
          mrg_data  = random_line();
          if ($urandom % 2 == 0) begin
            mrg_data[HOST_DATA_W-1:128] = '0;
          end
        end
      end

      unpark = (parked_count != 0) && ($urandom % 40 == 0);
      unpark_seg = !unpark && (parked_count != 0) && ($urandom % 20 == 0);
      unpark_other = !unpark && !unpark_seg && (parked_count != 0) && ($urandom % 40 == 0);
      seg_query = SEG_W'($urandom % 4) + SEG_W'(2);
      recomp_write = ($urandom % 10 == 0);
      wish_ready = ($urandom % 3 != 0);
    end
  end

  task automatic drive_bop(input pipe_item_t item);
    rq_t  r;
    int   n;
    int   size;
    logic compact;
    r        = rqs[item.rq];
    n        = line_index(r.line_addr);
    bop      = '0;
    bop_mask_next = '0;
    bop.kind = item.kind;
    bop.slot = SLOT_W'(r.slot);
    bop.age  = AGE_W'(item.rq);
    if (item.op == OP_WRITE || item.op == OP_PWRITE) begin
      size = (r.wdata == '0) ? 0 : (r.wdata[HOST_DATA_W-1:128] == '0) ? 2 : 8;
      compact = (size <= 2);
    end else begin
      compact = small_line[n];
      size = compact ? 2 : 8;
    end
    bop.burst  = burst_of(r.line_addr, compact);
    bop.seg    = r.line_addr[LINE_ADDR_W-1:LINE_IDX_W];
    bop.sburst = SBURST_W'(bop.burst);
    bop.gran  = compact ? 3'(2 * (n % 4)) : 3'd0;
    bop.size  = GRAN_W'(size);
    bop.code  = compact ? 3'd2 : 3'd7;
    // Other lines of the burst are live at random, a pair of granules each
    if (compact) begin
      for (int k = 0; k < 4; k++) begin
        if (k != n % 4 && ($urandom % 2 == 0)) begin
          bop_mask_next.live = bop_mask_next.live | gran_mask(2 * k, 2);
        end
      end
    end
  endtask

  // ==========================================================================
  // Event checks at the clock edge
  // ==========================================================================

  int lat_alloc = -1;
  int lat_pipe = -1;
  int lat_bop = -1;
  int lat_ds = -1;
  int lat_rsp = -1;
  int lat_ret = -1;

  // Writes placed and not yet done, as the mark's burst query must report them
  logic [SEG_W+SBURST_W-1:0] placed_burst [int];
  logic [GRANULES-1:0]     placed_gran  [int];
  logic [GRANULES-1:0]     busy_expect = '0;
  int                      busy_checks = 0;

  always @(negedge clk) begin
    int pick;
    if (placed_burst.num() != 0 && $urandom % 4 != 0) begin
      pick = $urandom % placed_burst.num();
      foreach (placed_burst[s]) begin
        if (pick == 0) begin
          {mark_seg, mark_sburst} = placed_burst[s];
        end
        pick--;
      end
    end else if (bop_valid) begin
      mark_seg    = bop.seg;
      mark_sburst = bop.sburst;
    end
  end

  task automatic on_mark_query();
    int slot;
    if (mark_busy_gran !== busy_expect) begin
      fail($sformatf("busy granules %b for the marked burst, expected %b", mark_busy_gran,
                     busy_expect));
    end
    busy_checks += int'(busy_expect != '0);
    busy_expect = '0;
    foreach (placed_burst[s]) begin
      if (placed_burst[s] == {mark_seg, mark_sburst}) begin
        busy_expect |= placed_gran[s];
      end
    end
    if (bop_fire && bop.kind == BOP_WRITE && int'(bop.slot) < TRACKERS) begin
      slot = int'(bop.slot);
      // The pipeline model here sizes a write by its data, not by the
      // compressor, so the slot's own size is taken once it waits
      placed_burst[slot] = {bop.seg, bop.sburst};
      placed_gran[slot]  = gran_mask(int'(bop.gran), int'(u_dut.slot_size[slot]));
      if ({bop.seg, bop.sburst} == {mark_seg, mark_sburst}) begin
        busy_expect |= gran_mask(int'(bop.gran), int'(bop.size));
      end
    end
    if (bw_done_valid) begin
      placed_burst.delete(int'(bw_done_slot));
      placed_gran.delete(int'(bw_done_slot));
    end
  endtask

  always @(posedge clk) begin
    req_fire  = rst_n && req_valid && req_ready;
    pipe_fire = rst_n && pipe_valid && pipe_ready;
    bop_fire  = rst_n && bop_valid;
    ds_fire   = rst_n && ds_valid && ds_ready;
    grp_fire  = rst_n && grp_valid && grp_ready;
    mrg_fire  = rst_n && mrg_valid && mrg_ready;

    if (rst_n) begin
      on_take();
      if (parked !== 8'(parked_count)) begin
        fail($sformatf("parked count %0d, expected %0d", parked, parked_count));
      end
      // A segment unpark takes the writes already parked, not one parking now
      if (unpark_seg) begin
        foreach (rqs[i]) begin
          if (rqs[i].line_addr[LINE_ADDR_W-1:LINE_IDX_W] != seg_query) continue;
          if (rqs[i].parked) parked_count--;
          rqs[i].parked = 1'b0;
        end
      end
      on_mark_query();
      on_request();
      on_pipe();
      on_bop();
      on_ds();
      on_response();
      on_return();
      on_group();
      on_wbuf();
      on_merge();
      on_done();
      on_wdone();
      on_rsent();
      on_wish();
      probe_latency();
      on_room();

      // A park result that arrives after an unpark seen while the request
      // was in the pipeline is a retry
      if (pipe_valid && int'(pipe_req.slot) < TRACKERS && owner[int'(pipe_req.slot)] >= 0) begin
        rqs[owner[int'(pipe_req.slot)]].in_pipe = 1'b1;
      end
      if (unpark) begin
        foreach (rqs[i]) begin
          if (rqs[i].in_pipe) rqs[i].unpark_seen = 1'b1;
          rqs[i].parked = 1'b0;
        end
        parked_count = 0;
      end
      if (unpark_other) begin
        foreach (rqs[i]) begin
          if (rqs[i].line_addr[LINE_ADDR_W-1:LINE_IDX_W] == seg_query) continue;
          if (rqs[i].in_pipe) rqs[i].unpark_seen = 1'b1;
          if (rqs[i].parked) parked_count--;
          rqs[i].parked = 1'b0;
        end
      end
      if (err_valid && err_ready) begin
        err_records++;
      end
      if (writes_owned > WRITE_CAP) begin
        fail($sformatf("%0d write slots above the cap", writes_owned));
      end
      check_park_wait();
    end
  end

  // ==========================================================================
  // Slots waiting on background work
  // ==========================================================================

  // o_park_wait is registered from the slots in the line check behind a
  // parked write, so it may follow the model by a few cycles. It may only be
  // seen while the model has held such a pair recently, with the age of the
  // oldest waiting request, and it must be seen once a pair has lasted.
  localparam int PARK_WAIT_SLACK = 4;

  int               park_pair_cycles = 0;
  int               park_wait_cycles = 0;
  int               park_pair_last   = -1000;
  int               park_pair_run    = 0;
  logic [AGE_W-1:0] park_age_seen[PARK_WAIT_SLACK];

  task automatic check_park_wait();
    bit               pair;
    bit               age_known;
    logic [AGE_W-1:0] oldest_age;
    // A read that took its parked write's line waits no longer, and any
    // other request reaches the pipeline only with no older write open
    pair = 1'b0;
    for (int j = 0; j < rqs.size() && !pair; j++) begin
      if (rqs[j].state == RQ_CLOSED || rqs[j].line_done || rqs[j].first_pipe) continue;
      for (int i = 0; i < j; i++) begin
        if (rqs[i].parked && rqs[i].state != RQ_CLOSED && rqs[i].line_addr == rqs[j].line_addr) begin
          pair       = 1'b1;
          oldest_age = rqs[j].age;
          break;
        end
      end
    end
    if (park_wait === 1'b1) begin
      park_wait_cycles++;
      if (cycle - park_pair_last > PARK_WAIT_SLACK) begin
        fail("park wait reported with no request behind a parked write");
      end
      age_known = 1'b0;
      foreach (park_age_seen[k]) begin
        if (park_age_seen[k] === park_wait_age) age_known = 1'b1;
      end
      if (!age_known) begin
        fail($sformatf("park wait age %0d is not the oldest waiting request's", park_wait_age));
      end
    end else if (park_wait === 1'b0) begin
      if (park_pair_run > PARK_WAIT_SLACK) begin
        fail("a request waits behind a parked write, but no park wait is reported");
      end
    end else begin
      fail("park wait unknown");
    end
    for (int k = PARK_WAIT_SLACK - 1; k > 0; k--) park_age_seen[k] = park_age_seen[k-1];
    park_age_seen[0] = pair ? oldest_age : 'x;
    if (pair) begin
      park_pair_cycles++;
      park_pair_last = cycle;
      park_pair_run++;
    end else begin
      park_pair_run = 0;
    end
  endtask

  // ==========================================================================
  // Recompaction wishes
  // ==========================================================================

  // A dropped candidate must come back as a wish for the slot's segment while
  // the slot stays parked, unless a write recompaction of that segment runs.
  // A slot that leaves the park may still have its wish in the output stage.
  // The output stage never idles while a parked slot's wish is due.
  logic wish_due [TRACKERS];
  int   wish_cycle [TRACKERS];
  logic wish_ready_r [TRACKERS];
  int   wish_stale [logic [SEG_W-1:0]];
  int   wishes_sent = 0;
  int   wishes_covered = 0;

  initial begin
    for (int s = 0; s < TRACKERS; s++) begin
      wish_due[s]     = 1'b0;
      wish_cycle[s]   = 0;
      wish_ready_r[s] = 1'b0;
    end
  end

  function automatic logic [SEG_W-1:0] slot_seg(input int s);
    return u_dut.line_addr_r[s][LINE_ADDR_W-1:LINE_IDX_W];
  endfunction

  task automatic on_wish();
    logic found;
    for (int s = 0; s < TRACKERS; s++) begin
      if (!wish_valid && wish_ready_r[s] && wish_due[s]) begin
        fail($sformatf("wish of parked slot %0d not offered", s));
        wish_due[s] = 1'b0;
      end
    end
    if (wish_valid && wish_ready) begin
      wishes_sent++;
      found = 1'b0;
      for (int s = 0; s < TRACKERS && !found; s++) begin
        if (wish_due[s] && slot_seg(s) == wish_seg) begin
          wish_due[s] = 1'b0;
          found       = 1'b1;
        end
      end
      if (!found && wish_stale.exists(wish_seg) && wish_stale[wish_seg] > 0) begin
        wish_stale[wish_seg]--;
        found = 1'b1;
      end
      if (!found) begin
        fail($sformatf("wish for segment %0d without a dropped candidate", wish_seg));
      end
    end
    for (int s = 0; s < TRACKERS; s++) begin
      if (!wish_due[s]) continue;
      if (recomp_write && slot_seg(s) == seg_query) begin
        wish_due[s] = 1'b0;
        wishes_covered++;
        if (!wish_stale.exists(slot_seg(s))) wish_stale[slot_seg(s)] = 0;
        wish_stale[slot_seg(s)]++;
      end else if (u_dut.phase[s] != mcc_tp_pkg::PH_PIPE && u_dut.phase[s] != mcc_tp_pkg::PH_PARK) begin
        wish_due[s] = 1'b0;
        if (!wish_stale.exists(slot_seg(s))) wish_stale[slot_seg(s)] = 0;
        wish_stale[slot_seg(s)]++;
      end
    end
    for (int s = 0; s < TRACKERS; s++) begin
      wish_ready_r[s] = wish_due[s] && u_dut.phase[s] == mcc_tp_pkg::PH_PARK
                        && wish_cycle[s] < cycle;
    end
    if (rc_drop) begin
      wish_due[int'(rc_drop_slot)]   = 1'b1;
      wish_cycle[int'(rc_drop_slot)] = cycle;
    end
  endtask

  task automatic on_request();
    rq_t r;
    int  s;
    if (!req_fire) return;
    s = int'(alloc_slot);
    if (owner[s] >= 0) begin
      fail($sformatf("slot %0d allocated while request %0d owns it", s, owner[s]));
    end
    foreach (lent_by[l]) begin
      if (lent_by[l] == s) lent_reused++;
    end
    r.slot       = s;
    r.write      = req.write;
    r.partial    = req.partial;
    r.err        = req.err;
    r.line_addr  = req.line_addr;
    r.state      = RQ_OPEN;
    r.line_done  = (req.err != RESP_OKAY);
    r.alloc_cyc  = cycle;
    r.done_cyc   = 0;
    r.wdone_cyc  = 0;
    r.first_pipe = 1'b0;
    r.exp_resp   = req.err;
    r.exp_data   = '0;
    r.wdata      = req_wdata;
    r.wstrb      = req_wstrb;
    r.next_op    = !req.write ? OP_READ : req.partial ? OP_PREAD : OP_WRITE;
    r.parks      = 0;
    r.in_pipe     = 1'b0;
    r.unpark_seen = 1'b0;
    r.parked      = 1'b0;
    r.age         = AGE_W'(cycle);
    rqs.push_back(r);
    owner[s] = rqs.size() - 1;
    rq_made++;
    if (req.write) writes_owned++;
  endtask

  // A read that waits for buffered writes alone takes the newest one's line,
  // as the stub decompressor returns it from granule 0
  task automatic on_take();
    int s;
    int rq;
    int src;
    int code;
    if (!u_dut.pr_take) return;
    takes++;
    s  = int'(u_dut.pr_take_slot);
    rq = owner[s];
    if (rq < 0 || rqs[rq].write || rqs[rq].state != RQ_OPEN || rqs[rq].first_pipe) begin
      fail($sformatf("parked-line take for slot %0d, which holds no queued read", s));
      return;
    end
    // The source is the newest older write of the line, with its compressed
    // line buffered: a full-line write, or a partial write whose merged line
    // has come back. At the read's allocation it was still in the check, was
    // leaving it in that cycle, or had completed OKAY and not yet sent its
    // completion (Interface specification, section 3.4).
    src = -1;
    for (int o = 0; o < rq; o++) begin
      if (rqs[o].line_addr == rqs[rq].line_addr && rqs[o].write && rqs[o].err == RESP_OKAY) begin
        src = o;
      end
    end
    if (src >= 0 && rqs[src].done_cyc != 0 && rqs[src].done_cyc < rqs[rq].alloc_cyc
        && !(rqs[src].exp_resp == RESP_OKAY
             && (rqs[src].wdone_cyc == 0 || rqs[src].wdone_cyc > rqs[rq].alloc_cyc))) begin
      src = -1;
    end
    if (src < 0 || rqs[src].slot != int'(u_dut.pr_take_src)) begin
      fail($sformatf("read on slot %0d took the line of slot %0d, which is not its newest write",
                     s, u_dut.pr_take_src));
      return;
    end
    if (rqs[src].partial && rqs[src].next_op != OP_PWRITE) begin
      fail($sformatf("read on slot %0d took the line of partial write slot %0d before its merge",
                     s, u_dut.pr_take_src));
      return;
    end
    if (rqs[src].parked) parked_takes++;
    if (rqs[src].done_cyc != 0) kept_takes++;
    lent_by[rq] = int'(u_dut.pr_take_src);
    code = (rqs[src].wdata == '0) ? 0 : (rqs[src].wdata[HOST_DATA_W-1:128] == '0) ? 2 : 7;
    rqs[rq].first_pipe = 1'b1;
    rqs[rq].exp_resp   = RESP_OKAY;
    rqs[rq].exp_data   = rqs[src].wdata ^ HOST_DATA_W'(code);
  endtask

  task automatic on_pipe();
    int   rq;
    int   s;
    bop_e kind;
    int   pick;
    if (!pipe_fire) return;
    s  = int'(pipe_req.slot);
    rq = (s < TRACKERS) ? owner[s] : -1;
    if (rq < 0) begin
      fail($sformatf("pipeline request for slot %0d with no owner", s));
      return;
    end
    if (pipe_req.op != rqs[rq].next_op) begin
      fail($sformatf("slot %0d sent op %0d, expected %0d", s, pipe_req.op, rqs[rq].next_op));
    end
    if (pipe_req.seg != rqs[rq].line_addr[LINE_ADDR_W-1:LINE_IDX_W]
        || pipe_req.line != rqs[rq].line_addr[LINE_IDX_W-1:0]) begin
      fail($sformatf("slot %0d sent the wrong line", s));
    end
    if (rqs[rq].err != RESP_OKAY) begin
      fail($sformatf("slot %0d with an error reached the pipeline", s));
    end
    if (pipe_req.op == OP_WRITE || pipe_req.op == OP_PWRITE) begin
      int size;
      size = (rqs[rq].wdata == '0) ? 0 : (rqs[rq].wdata[HOST_DATA_W-1:128] == '0) ? 2 : 8;
      if (int'(pipe_req.size) != size) begin
        fail($sformatf("slot %0d write size %0d, expected %0d", s, pipe_req.size, size));
      end
    end

    // Line check: an older conflicting request of the line must be done
    if (!rqs[rq].first_pipe) begin
      for (int o = 0; o < rq; o++) begin
        if (rqs[o].line_addr == rqs[rq].line_addr && !rqs[o].line_done
            && (rqs[o].write || rqs[rq].write)) begin
          fail($sformatf(
               "request %0d on slot %0d passed older request %0d of line %h",
               rq,
               s,
               o,
               rqs[rq].line_addr
               ));
        end
      end
      rqs[rq].first_pipe = 1'b1;
    end

    pick = $urandom % 100;
    if (pipe_req.op == OP_READ || pipe_req.op == OP_PREAD) begin
      kind = (pick < 80) ? BOP_READ : (pick < 92) ? BOP_DONE_ZERO : BOP_ERROR;
    end else if (pipe_req.size == 0) begin
      kind = BOP_DONE_ZERO;
    end else begin
      kind = (pick < 80) ? BOP_WRITE : (pick < 85) ? BOP_ERROR
           : (rqs[rq].parks < 2) ? BOP_PARK : BOP_WRITE;
    end
    pipe_items.push_back('{rq: rq, op: pipe_req.op, due: cycle + 1 + $urandom % 12, kind: kind
                         });
  endtask

  task automatic on_bop();
    int rq;
    int a;
    logic [GRANULES-1:0] mask;
    // Eight cycles without a new member seal the open group
    if (!bop_fire || !(bop.kind == BOP_WRITE && og_valid && og_burst == bop.burst)) begin
      if (og_valid && !(bop_fire && (bop.kind == BOP_WRITE || bop.kind == BOP_SCRUB
                                     || (bop.kind == BOP_READ && bop.burst == og_burst)))) begin
        og_idle++;
        if (og_idle == 8) begin
          seal_group();
        end
      end
    end
    if (!bop_fire) begin
      return;
    end
    rq = bop_item.rq;

    // Another write or a scrub, or a read of the group's own burst, seals it;
    // reads of other bursts pass it
    if (bop.kind == BOP_SCRUB || (bop.kind == BOP_WRITE && og_burst != bop.burst)
        || (bop.kind == BOP_READ && og_burst == bop.burst)) begin
      seal_group();
    end
    if (bop.kind == BOP_WRITE) begin
      og_idle = 0;
    end
    case (bop.kind)
      BOP_READ: begin
        arrivals.push_back('{burst: bop.burst, writer: 1'b0, slot: rqs[rq].slot, granted: 1'b0,
                           released: 1'b0});
      end
      BOP_WRITE: begin
        mask = gran_mask(int'(bop.gran), int'(bop.size));
        if (!og_valid) begin
          arrivals.push_back('{burst: bop.burst, writer: 1'b1, slot: rqs[rq].slot,
                             granted: 1'b0, released: 1'b0});
          og_valid = 1'b1;
          og_burst = bop.burst;
          og_members.delete();
          og_mask = '0;
        end
        og_members.push_back(rqs[rq].slot);
        og_mask = og_mask | mask;
        og_live = bop_mask_next.live & ~og_mask;
        if (og_mask == '1 || og_members.size() == GROUP_MAX) begin
          seal_group();
        end
      end
      BOP_DONE_ZERO: begin
        if (bop_item.op == OP_READ) begin
          rqs[rq].exp_resp = RESP_OKAY;
          rqs[rq].exp_data = '0;
        end else if (bop_item.op == OP_PREAD) begin
          rqs[rq].exp_data = '0;
        end else begin
          rqs[rq].exp_resp  = RESP_OKAY;
          rqs[rq].line_done = 1'b1;
          rqs[rq].done_cyc  = cycle;
        end
      end
      BOP_ERROR: begin
        rqs[rq].exp_resp = RESP_SLVERR;
        if (bop_item.op != OP_READ) begin
          rqs[rq].line_done = 1'b1;
          rqs[rq].done_cyc  = cycle;
        end
      end
      BOP_PARK: begin
        // Unparked writes go back with the same operation
        rqs[rq].next_op = bop_item.op;
        rqs[rq].parks++;
        parks_seen++;
        if (!unpark && !rqs[rq].unpark_seen
            && !(unpark_other && rqs[rq].line_addr[LINE_ADDR_W-1:LINE_IDX_W] != seg_query)) begin
          parked_count++;
          rqs[rq].parked = 1'b1;
        end
      end
      default: begin
      end
    endcase
    rqs[rq].in_pipe     = 1'b0;
    rqs[rq].unpark_seen = 1'b0;
    if (bop.kind == BOP_READ && bop_item.op == OP_READ) begin
      small_line[line_index(rqs[rq].line_addr)] = (bop.size <= 2);
    end
    if (bop.kind == BOP_WRITE) begin
      small_line[line_index(rqs[rq].line_addr)] = (bop.size <= 2);
    end
  endtask


  task automatic on_ds();
    int a;
    int s;
    rsp_item_t item;
    if (!ds_fire) return;
    s = int'(ds_req.tag.index);
    a = find_arrival(s);
    if (ds_req.tag.kind != TAG_LINE || ds_req.write || a < 0 || arrivals[a].writer) begin
      fail($sformatf("line read for slot %0d without a read arrival", s));
      return;
    end
    if (ds_req.burst != arrivals[a].burst) begin
      fail($sformatf(
           "line read for slot %0d to burst %h, expected %h", s, ds_req.burst, arrivals[a].burst));
    end
    check_grant(a, "line read");
    item.due           = cycle + 3 + $urandom % 25;
    item.rsp           = '0;
    item.rsp.tag       = ds_req.tag;
    item.rsp.burst     = ds_req.burst;
    item.rsp.bus_error = ($urandom % 40 == 0);
    item.rsp.uncorr    = ($urandom % 20 == 0) ? GRANULES'(1 << ($urandom % 8)) : '0;
    item.rsp.poisoned  = ($urandom % 30 == 0) ? GRANULES'(1 << ($urandom % 8)) : '0;
    item.data          = random_line();
    rsp_items.push_back(item);
  endtask

  task automatic on_response();
    int a;
    int s;
    int rq;
    int n;
    int gran;
    int size;
    logic [GRANULES-1:0] mask;
    if (!(rsp_valid && rsp.tag.kind == TAG_LINE && !rsp.write)) return;
    s  = int'(rsp.tag.index);
    a  = find_arrival(s);
    rq = owner[s];
    if (a >= 0) arrivals[a].released = 1'b1;
    n = line_index(rqs[rq].line_addr);
    gran = (rsp.burst >= RAW_BASE) ? 0 : 2 * (n % 4);
    size = (rsp.burst >= RAW_BASE) ? 8 : 2;
    mask = gran_mask(gran, size);
    rqs[rq].exp_data = rsp_data ^ HOST_DATA_W'({3'(gran), (size == 8) ? 3'd7 : 3'd2});
    rqs[rq].exp_resp = (rsp.bus_error || ((rsp.uncorr | rsp.poisoned) & mask) != '0)
                     ? RESP_SLVERR : RESP_OKAY;
  endtask

  task automatic on_return();
    int s;
    int rq;
    if (!ret_valid) return;
    s  = int'(ret_slot);
    rq = owner[s];
    if (rq < 0) begin
      fail($sformatf("return for free slot %0d", s));
      return;
    end
    if (ret_to_host != !rqs[rq].write) begin
      fail($sformatf("return of slot %0d to the wrong side", s));
    end
    if (rqs[rq].write && !rqs[rq].partial) begin
      fail($sformatf("return for full write slot %0d", s));
    end
    if (ret_data != rqs[rq].exp_data) begin
      fail($sformatf("return data of slot %0d", s));
    end
    if (lent_by.exists(rq)) lent_by.delete(rq);
    if (rqs[rq].write) begin
      if (ret_resp != RESP_OKAY) begin
        rqs[rq].exp_resp  = RESP_SLVERR;
        rqs[rq].line_done = 1'b1;
        rqs[rq].done_cyc  = cycle;
      end else begin
        rqs[rq].state = RQ_OLD_BACK;
      end
    end else begin
      if (ret_resp != rqs[rq].exp_resp) begin
        fail($sformatf("read response %0d of slot %0d, expected %0d", ret_resp, s, rqs[rq].exp_resp
             ));
      end
      if (rqs[rq].state != RQ_OPEN) begin
        fail($sformatf("second return for read slot %0d", s));
      end
      rqs[rq].state     = RQ_RETURNED;
      rqs[rq].line_done = 1'b1;
      rqs[rq].done_cyc  = cycle;
      if (ret_resp != RESP_OKAY) host_errors++;
      rsent_slots.push_back(s);
      rsent_due.push_back(cycle + 1 + (($urandom % 10 == 0) ? 150 : $urandom % 20));
    end
  endtask

  task automatic on_group();
    int members[$];
    int leader;
    int a;
    int count;
    if (!grp_fire) return;
    groups_seen++;
    count = int'(grp.count);
    if (count == 0 || count > GROUP_MAX) begin
      fail($sformatf("group of %0d members", count));
      return;
    end
    if (count > 1) multi_groups++;
    for (int m = 0; m < count; m++) begin
      members.push_back(int'(grp.member[m][$bits(group_member_t)-1-:SLOT_W]));
    end
    leader = members[0];
    a = find_arrival(leader);
    if (a < 0 || !arrivals[a].writer) begin
      fail($sformatf("group of slot %0d without a write arrival", leader));
      return;
    end
    check_grant(a, "group");
    // Groups leave in grant order, so the expected one is found by its leader
    begin
      int found;
      found = -1;
      for (int g = 0; g < exp_groups.size(); g++) begin
        if (found < 0 && exp_groups[g][0] == leader) found = g;
      end
      if (found < 0) begin
        fail($sformatf("group %p was not expected", members));
      end else begin
        if (exp_groups[found] != members) begin
          fail($sformatf("group %p, expected %p", members, exp_groups[found]));
        end
        if (grp.live != exp_group_live[found]
            || grp.need_read != (exp_group_live[found] != '0)) begin
          fail($sformatf("group live %h, expected %h", grp.live, exp_group_live[found]));
        end
        exp_groups.delete(found);
        exp_group_live.delete(found);
      end
    end
    for (int m = 0; m < count; m++) begin
      done_items.push_back('{due: cycle + 5 + $urandom % 20, slot: members[m],
                           resp: ($urandom % 10 == 0) ? RESP_SLVERR : RESP_OKAY});
      wbuf_checks.push_back(members[m]);
    end
    brel_items.push_back(leader);
    brel_due.push_back(cycle + 3 + $urandom % 30);
  endtask

  int wbuf_pending = -1;

  task automatic on_wbuf();
    int rq;
    if (wbuf_pending >= 0) begin
      rq = owner[wbuf_pending];
      if (rq >= 0 && (wbuf_data != rqs[rq].wdata)) begin
        fail($sformatf("write buffer of slot %0d", wbuf_pending));
      end
      wbuf_pending = -1;
    end
    if (wbuf_re) begin
      wbuf_pending = int'(wbuf_slot);
      void'(wbuf_checks.pop_front());
    end
  endtask

  task automatic on_merge();
    int rq;
    if (mrg_take) begin
      if (!mrg_pend_valid) begin
        fail("merge taken with nothing pending");
      end else begin
        rq = owner[int'(mrg_pend_slot)];
        if (rq < 0 || rqs[rq].state != RQ_OLD_BACK) begin
          fail($sformatf("merge offered for slot %0d without an old line", mrg_pend_slot));
        end else begin
          rqs[rq].state = RQ_MERGING;
          mrg_wait_slot = int'(mrg_pend_slot);
          mrg_send_at   = cycle + 2 + $urandom % 6;
          merges++;
        end
      end
    end
    if (mrg_fire) begin
      rq = owner[int'(mrg_slot)];
      rqs[rq].wdata = mrg_data;
      rqs[rq].next_op = OP_PWRITE;
      mrg_wait_slot = -1;
    end
  endtask

  task automatic on_done();
    int rq;
    int a;
    if (bw_done_valid) begin
      if (!bw_done_ready) fail("burst writer completion refused");
      rq = owner[int'(bw_done_slot)];
      rqs[rq].exp_resp = bw_done_resp;
      rqs[rq].line_done = 1'b1;
      rqs[rq].done_cyc  = cycle;
    end
    if (bw_brel_valid) begin
      a = find_arrival(int'(bw_brel_slot));
      if (a >= 0) arrivals[a].released = 1'b1;
    end
  endtask

  task automatic on_wdone();
    int s;
    int rq;
    if (!wdone_valid) return;
    s  = int'(wdone_slot);
    rq = owner[s];
    if (rq < 0 || !rqs[rq].write) begin
      fail($sformatf("write completion for slot %0d without a write", s));
      return;
    end
    if (!rqs[rq].line_done) begin
      fail($sformatf("write completion of slot %0d before its line was done", s));
    end
    if (wdone_resp != rqs[rq].exp_resp) begin
      fail($sformatf("write response %0d of slot %0d, expected %0d", wdone_resp, s, rqs[rq].exp_resp
           ));
    end
    if (wdone_resp != RESP_OKAY) host_errors++;
    rqs[rq].wdone_cyc = cycle;
    rqs[rq].state = RQ_CLOSED;
    owner[s]      = -1;
    writes_owned--;
    closed++;
  endtask

  task automatic on_rsent();
    int s;
    int rq;
    if (!rsent_valid) return;
    s             = int'(rsent_slot);
    rq            = owner[s];
    rqs[rq].state = RQ_CLOSED;
    owner[s]      = -1;
    closed++;
  endtask


  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // Design Review, case 9: a read whose data was captured leaves the line check,
  // so a write of its line completes while R is still held by the host port
  task automatic line_leaves_before_rsent();
    int read_rq;
    int write_rq;
    int start;
    hold_requests = 1'b1;
    directed_line = 3;
    directed_kind = 0;
    repeat (20) @(posedge clk);
    hold_requests = 1'b0;
    while (rqs.size() == 0 || rqs[rqs.size()-1].line_addr != line_of(
        3
    ) || rqs[rqs.size()-1].write) begin
      @(posedge clk);
    end
    read_rq = rqs.size() - 1;
    hold_requests = 1'b1;
    while (rqs[read_rq].state != RQ_RETURNED) @(posedge clk);
    // Hold its R for a long time
    for (int i = 0; i < rsent_slots.size(); i++) begin
      if (rsent_slots[i] == rqs[read_rq].slot) rsent_due[i] = cycle + 400;
    end
    directed_kind = 1;
    @(negedge clk);
    hold_requests = 1'b0;
    while (rqs[rqs.size()-1].line_addr != line_of(
        3
    ) || !rqs[rqs.size()-1].write) begin
      @(posedge clk);
    end
    write_rq = rqs.size() - 1;
    hold_requests = 1'b1;
    directed_line = -1;
    start = cycle;
    while (rqs[write_rq].state != RQ_CLOSED && cycle < start + 350) @(posedge clk);
    if (rqs[write_rq].state != RQ_CLOSED) begin
      fail("write waited for the host to take R of an older read of its line");
    end
    if (rqs[read_rq].state == RQ_CLOSED) begin
      fail("directed read was released before its held R");
    end
    hold_requests = 1'b0;
  endtask

  // Write room: a write is newly offered only in the cycle after room was
  // shown, and reads still reach the pipeline while no room is shown

  logic room_q = 1'b0;
  logic offer_free_q = 1'b1;
  int   reads_without_room = 0;
  int   writes_after_room = 0;

  task automatic on_room();
    logic offer_new;
    offer_new = pipe_valid && offer_free_q;
    if (offer_new && (pipe_req.op == OP_WRITE || pipe_req.op == OP_PWRITE)) begin
      if (!room_q) begin
        fail($sformatf("write of slot %0d offered with no room shown", pipe_req.slot));
      end
      writes_after_room++;
    end
    if (offer_new && !room_q && (pipe_req.op == OP_READ || pipe_req.op == OP_PREAD)) begin
      reads_without_room++;
    end
    room_q       = pipe_write_room;
    offer_free_q = !pipe_valid || pipe_ready;
  endtask

  // Stage budget on an idle pool: allocation to pipeline request, result to
  // line read, response to return, one, one and two cycles

  task automatic probe_latency();
    int s0;
    if (rqs.size() != 0 && !rqs[0].write) begin
      s0 = rqs[0].slot;
      if (lat_alloc < 0 && req_fire) lat_alloc = cycle;
      if (lat_pipe < 0 && pipe_valid && int'(pipe_req.slot) == s0) lat_pipe = cycle;
      if (lat_bop < 0 && bop_fire && bop_item.rq == 0) lat_bop = cycle;
      if (lat_ds < 0 && ds_valid && int'(ds_req.tag.index) == s0) lat_ds = cycle;
      if (lat_rsp < 0 && rsp_valid && rsp.tag.kind == TAG_LINE && int'(rsp.tag.index) == s0) begin
        lat_rsp = cycle;
      end
      if (lat_ret < 0 && ret_valid && int'(ret_slot) == s0) lat_ret = cycle;
    end
  endtask

  task automatic check_latency();
    if (rqs[0].write || lat_alloc < 0 || lat_pipe - lat_alloc != 1) begin
      fail($sformatf("allocation to pipeline request took %0d cycles", lat_pipe - lat_alloc));
    end
    if (lat_ds >= 0 && lat_ds - lat_bop != 1) begin
      fail($sformatf("result to line read took %0d cycles", lat_ds - lat_bop));
    end
    if (lat_ret >= 0 && lat_rsp >= 0 && lat_ret - lat_rsp != 2) begin
      fail($sformatf("response to return took %0d cycles", lat_ret - lat_rsp));
    end
    $display("idle latency: pipeline %0d, line read %0d, return %0d cycles", lat_pipe - lat_alloc,
             (lat_ds >= 0) ? lat_ds - lat_bop : -1,
             (lat_ret >= 0 && lat_rsp >= 0) ? lat_ret - lat_rsp : -1);
  endtask

  // Init passes only slots that hold nothing in the pipeline, the burst
  // writer or downstream. Its flag is registered from the phases of the cycle
  // before, and it passes whatever flush passes.
  mcc_tp_pkg::slot_phase_e phase_d [TRACKERS];
  int                      init_only_quiet = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (quiesced && !init_quiet) fail("quiesced for flush but not for init");
      if (init_quiet && !quiesced) init_only_quiet++;
      for (int s = 0; s < TRACKERS; s++) begin
        if (init_quiet && (phase_d[s] inside {mcc_tp_pkg::PH_PIPE, mcc_tp_pkg::PH_READ,
                                                mcc_tp_pkg::PH_GROUP, mcc_tp_pkg::PH_MERGE,
                                                mcc_tp_pkg::PH_MERGING, mcc_tp_pkg::PH_HOLD,
                                                mcc_tp_pkg::PH_COMPRESS})) begin
          fail($sformatf("quiet for init with slot %0d in phase %s", s, phase_d[s].name()));
        end
      end
    end
    for (int s = 0; s < TRACKERS; s++) begin
      phase_d[s] = u_dut.phase[s];
    end
  end

  task automatic drain();
    hold_requests = 1'b1;
    // A leader's release can be due up to 32 cycles after its members' dones
    while (closed != rqs.size() || brel_items.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    hold_requests = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    for (int s = 0; s < TRACKERS; s++) begin
      owner[s] = -1;
    end
    for (int n = 0; n < LINES; n++) begin
      small_line[n] = 1'b1;
    end
    req_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    line_leaves_before_rsent();
    check_latency();
    while (rq_made < REQUESTS) @(posedge clk);
    drain();

    if (!idle || !quiesced || !init_quiet) begin
      fail($sformatf("idle %0b quiesced %0b quiet for init %0b after the drain", idle, quiesced,
                     init_quiet));
    end
    $display("quiet for init but not for flush: %0d cycles", init_only_quiet);
    if (init_only_quiet == 0) fail("no cycle quiet for init alone");
    if (err_records != host_errors) begin
      fail($sformatf("%0d error records for %0d error responses", err_records, host_errors));
    end
    $display("write room: %0d writes offered after room, %0d reads offered without room",
             writes_after_room, reads_without_room);
    if (writes_after_room == 0 || reads_without_room == 0) begin
      fail("write room: a window without room and reads in it were not both reached");
    end
    $display("park wait: %0d cycles with a request behind a parked write, %0d reported",
             park_pair_cycles, park_wait_cycles);
    if (park_pair_cycles != 0 && park_wait_cycles == 0) begin
      fail("requests waited behind parked writes, but no park wait was reported");
    end
    if (multi_groups == 0 || merges == 0 || parks_seen == 0 || busy_checks == 0
        || wishes_sent == 0 || wishes_covered == 0 || takes == 0 || parked_takes == 0
        || takes == parked_takes || rsp_holds == 0 || lent_reused == 0 || kept_takes == 0) begin
      fail($sformatf(
           "coverage: %0d shared groups, %0d merges, %0d parks, %0d busy-granule checks, %0d wishes sent, %0d covered, %0d takes (%0d parked, %0d kept), %0d read-data pauses, %0d lent slots reused",
           multi_groups, merges, parks_seen, busy_checks, wishes_sent, wishes_covered, takes,
           parked_takes, kept_takes, rsp_holds, lent_reused));
    end
    $display("read data paused %0d times for held lines, %0d cycles without a response",
             rsp_holds, paused_cycles);
    $display("%0d lent slots allocated again before the read's line returned", lent_reused);
    $display(
        "tracker pool: %0d requests, %0d groups (%0d shared), %0d merges, %0d parks, %0d takes (%0d parked, %0d kept), %0d wishes, %0d errors",
        rqs.size(), groups_seen, multi_groups, merges, parks_seen, takes, parked_takes, kept_takes,
        wishes_sent, host_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog: %0d of %0d closed, %0d made)", closed, rqs.size(), rq_made);
    $fatal(1, "watchdog expired");
  end

endmodule
