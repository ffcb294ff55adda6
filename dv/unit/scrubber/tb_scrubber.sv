// ============================================================================
// tb_scrubber.sv : patrol scrubber unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_scrubber;
  import mcc_pkg::*;

  localparam int SEGMENTS  = 12;
  localparam int MAX_CYCLE = 200000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cfg_t                 cfg;
  logic                 pause;
  logic                 ds_valid;
  logic                 ds_ready;
  ds_req_t              ds_req;
  logic                 rsp_valid;
  ds_rsp_t              rsp;
  logic [DS_DATA_W-1:0] rsp_data;
  logic                 bg_valid;
  logic                 bg_ready;
  pipe_req_t            bg_req;
  logic                 fix_looked;
  logic                 fix_held;
  logic                 err_valid;
  logic                 err_ready;
  err_rec_t             err_rec;
  logic [AGE_W-1:0]     now;

  mcc_scrubber dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_now       (now),
    .i_cfg       (cfg),
    .i_pause     (pause),
    .i_init_done (1'b1),
    .o_ds_valid  (ds_valid),
    .i_ds_ready  (ds_ready),
    .o_ds_req    (ds_req),
    .i_rsp_valid (rsp_valid),
    .i_rsp       (rsp),
    .i_rsp_data  (rsp_data),
    .o_bg_valid  (bg_valid),
    .i_bg_ready  (bg_ready),
    .o_bg_req    (bg_req),
    .i_fix_looked(fix_looked),
    .i_fix_held  (fix_held),
    .o_err_valid (err_valid),
    .i_err_ready (err_ready),
    .o_err_rec   (err_rec)
  );

  task automatic fail(input string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ==========================================================================
  // Memory image: descriptors and error marks
  // ==========================================================================

  desc_t descriptor[SEGMENTS];

  typedef enum int {
    MARK_CLEAN,
    MARK_CORRECTED,
    MARK_UNCORR,
    MARK_STALE
  } mark_e;

  mark_e mark[longint];

  function automatic mark_e mark_of(input logic [BURST_ADDR_W-1:0] burst);
    return mark.exists(longint'(burst)) ? mark[longint'(burst)] : MARK_CLEAN;
  endfunction

  // Expected walk, from the descriptor format: each descriptor, then every
  // burst that holds a granule below the tail and has a chunk
  typedef struct {
    logic [BURST_ADDR_W-1:0] burst;
    bit                      is_desc;
    int                      seg;
    int                      index;
  } step_t;

  step_t expected[$];

  task automatic plan_pass();
    for (int s = 0; s < SEGMENTS; s++) begin
      step_t step;
      step.burst   = cfg.desc_base + BURST_ADDR_W'(s);
      step.is_desc = 1'b1;
      step.seg     = s;
      step.index   = 0;
      expected.push_back(step);
      if (mark_of(step.burst) == MARK_UNCORR) continue;
      for (int i = 0; i < 32; i++) begin
        if (8 * i < int'(descriptor[s].tail) && descriptor[s].chunk[i / 8] != 0) begin
          step.burst   = {descriptor[s].chunk[i / 8], 3'(i % 8)};
          step.is_desc = 1'b0;
          step.index   = i;
          expected.push_back(step);
        end
      end
    end
  endtask

  // ==========================================================================
  // Responder and checks
  // ==========================================================================

  typedef struct {
    step_t step;
    int    due;
    int    start;
  } flight_t;

  flight_t     flight[$];
  pipe_req_t   fix_expect[$];
  int          fix_start[$];
  err_rec_t    err_expect[$];
  int          last_issue;
  int          reads;
  int          fixes;
  int          logged;
  bit          valid_prev;
  bit          pause_prev;
  bit          sent;
  bit          slow_fixes;
  bit          bg_held;
  int          stamp_checks;
  int          stamp_kept;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid  <= 1'b0;
      last_issue = -1;
      bg_held    = 1'b0;
    end else begin
      // no new read is offered while paused; one offered before stays
      if (ds_valid && !valid_prev && pause && pause_prev) fail("read offered while paused");
      valid_prev = ds_valid && !ds_ready;
      pause_prev = pause;

      // read issue
      if (ds_valid && ds_ready) begin
        step_t step;
        if (flight.size() != 0) fail("second scrub read in flight");
        if (last_issue >= 0 && cycle - last_issue < int'(cfg.scrub_interval)) begin
          fail($sformatf("reads %0d cycles apart, interval %0d", cycle - last_issue, cfg.scrub_interval));
        end
        if (!ds_req.background || ds_req.write || ds_req.tag.kind != TAG_SCRUB) fail("read fields wrong");
        if (expected.size() == 0) plan_pass();
        step = expected.pop_front();
        if (ds_req.burst != step.burst) begin
          fail($sformatf("read burst %h, expected %h", ds_req.burst, step.burst));
        end
        // the wait of the slot counts from the read's stamp; while slow,
        // the data of a burst that needs a fix comes back up to 1,200
        // cycles later, past the stamp's clamp and at times past a wrap
        begin
          int start;
          int due;
          start = cycle - int'(AGE_W'(now - ds_req.age));
          due   = cycle + 20 + $urandom_range(40);
          if (slow_fixes && mark_of(step.burst) inside {MARK_CORRECTED, MARK_STALE}) begin
            due = cycle + 700 + $urandom_range(500);
          end
          flight.push_back('{step: step, due: due, start: start});
        end
        last_issue = cycle;
        reads++;
      end

      // response
      rsp_valid <= 1'b0;
      sent = 1'b0;
      if (flight.size() != 0 && flight[0].due <= cycle) begin
        flight_t    entry;
        ds_rsp_t    value;
        pipe_req_t  fix;
        err_rec_t   rec;
        sent  = 1'b1;
        entry = flight.pop_front();
        value           = '0;
        value.tag.kind  = TAG_SCRUB;
        value.tag.index = entry.step.is_desc ? 8'd0 : 8'd1;
        value.burst     = entry.step.burst;
        case (mark_of(entry.step.burst))
          MARK_CORRECTED: begin
            value.corrected = 1'b1;
            fix       = '0;
            fix.op    = entry.step.is_desc ? OP_DESC_FIX : OP_SCRUB_FIX;
            fix.seg   = SEG_W'(entry.step.seg);
            fix.line  = entry.step.is_desc ? '0 : LINE_IDX_W'(entry.step.index);
            fix_expect.push_back(fix);
            fix_start.push_back(entry.start);
          end
          // Corrected beside stale holes left out of the device check
          MARK_STALE: begin
            value.corrected = 1'b1;
            value.uncorr    = 8'h18;
            fix       = '0;
            fix.op    = OP_SCRUB_FIX;
            fix.seg   = SEG_W'(entry.step.seg);
            fix.line  = LINE_IDX_W'(entry.step.index);
            fix_expect.push_back(fix);
            fix_start.push_back(entry.start);
          end
          MARK_UNCORR: begin
            value.uncorr         = 8'h81;
            value.uncorr_checked = 1'b1;
            rec            = '0;
            rec.kind       = ERR_SCRUB_UNCORR;
            rec.dram_addr  = {entry.step.burst, 6'b0};
            err_expect.push_back(rec);
          end
          default: ;
        endcase
        rsp_valid <= 1'b1;
        rsp       <= value;
        rsp_data  <= entry.step.is_desc ? DS_DATA_W'(descriptor[entry.step.seg]) : '0;
      end

      // other traffic on the broadcast is ignored by the scrubber
      if (!sent && $urandom_range(3) == 0) begin
        ds_rsp_t other;
        other          = '0;
        other.tag.kind = TAG_LINE;
        other.corrected = 1'b1;
        rsp_valid <= 1'b1;
        rsp       <= other;
        rsp_data  <= '1;
      end

      // a new fix offer shows the slot's wait exactly up to AGE_CLAMP, and
      // AGE_CLAMP after that
      if (bg_valid && !bg_held && fix_start.size() != 0) begin
        int full;
        int shown;
        full  = cycle - fix_start[0];
        shown = int'(AGE_W'(now - bg_req.age));
        if (shown != ((full > AGE_CLAMP) ? AGE_CLAMP : full)) begin
          fail($sformatf("fix offered %0d cycles after its read's stamp shows a wait of %0d", full, shown));
        end
        stamp_checks++;
        if (full > AGE_CLAMP + 3) stamp_kept++;
      end
      bg_held = bg_valid && !bg_ready;

      // fixes and error records
      if (bg_valid && bg_ready) begin
        if (fix_expect.size() == 0) begin
          fail("unexpected fix request");
        end else begin
          pipe_req_t fix;
          fix = fix_expect.pop_front();
          void'(fix_start.pop_front());
          if (bg_req.op != fix.op || bg_req.seg != fix.seg || bg_req.line != fix.line) begin
            fail($sformatf("fix op %0d seg %0d line %0d, expected op %0d seg %0d line %0d", bg_req.op,
                           bg_req.seg, bg_req.line, fix.op, fix.seg, fix.line));
          end
        end
        fixes++;
      end
      if (err_valid && err_ready) begin
        if (err_expect.size() == 0) begin
          fail("unexpected error record");
        end else begin
          err_rec_t rec;
          rec = err_expect.pop_front();
          if (err_rec.kind != rec.kind || err_rec.dram_addr != rec.dram_addr) fail("error record wrong");
        end
        logged++;
      end
      ds_ready  <= ($urandom_range(3) != 0);
      bg_ready  <= ($urandom_range(2) != 0);
      err_ready <= ($urandom_range(2) != 0);
    end
  end

  // ==========================================================================
  // Scrub slot
  // ==========================================================================

  // The pipeline passes a fix after up to 20 cycles, and a scrub rewrite then
  // holds the reserved slot at the burst check for up to 400 more
  int look_wait   = -1;
  int hold_left   = 0;
  bit fix_rewrite = 1'b0;
  int slot_waits  = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_looked <= 1'b0;
      fix_held   <= 1'b0;
      look_wait = -1;
      hold_left = 0;
    end else begin
      if (bg_valid && (look_wait >= 0 || fix_looked || fix_held)) begin
        fail("fix offered while the scrub slot is busy");
      end
      fix_looked <= 1'b0;
      if (look_wait > 0) begin
        look_wait--;
      end else if (look_wait == 0) begin
        fix_looked <= 1'b1;
        look_wait = -1;
        if (fix_rewrite) hold_left = 1 + $urandom_range(400);
      end else if (hold_left > 0) begin
        hold_left--;
      end
      fix_held <= (hold_left > 0);
      if (bg_valid && bg_ready) begin
        look_wait   = $urandom_range(20);
        fix_rewrite = (bg_req.op == OP_SCRUB_FIX);
      end
      if (dut.state_r == dut.ST_REPORT && dut.report_fix_r && !bg_valid) slot_waits++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors = 0;
    reads  = 0;
    fixes  = 0;
    logged = 0;
    pause  = 1'b0;
    slow_fixes   = 1'b0;
    stamp_checks = 0;
    stamp_kept   = 0;
    cfg                = '0;
    cfg.scrub_en       = 1'b1;
    cfg.capacity       = SEGMENTS;
    cfg.desc_base      = 31'h0010_0000;
    cfg.scrub_interval = 24'd30;

    // segments with 0 to 4 chunks, some pointers zero, tails of any size
    for (int s = 0; s < SEGMENTS; s++) begin
      descriptor[s]      = '0;
      descriptor[s].tail = 9'($urandom_range(256));
      for (int c = 0; c < 4; c++) begin
        descriptor[s].chunk[c] = ($urandom_range(4) == 0) ? '0 : CHUNK_W'({$urandom} | 1);
      end
    end
    descriptor[3].tail = 9'd256;
    descriptor[5].tail = 9'd0;
    mark[longint'(cfg.desc_base + 2)] = MARK_CORRECTED;
    mark[longint'(cfg.desc_base + 7)] = MARK_UNCORR;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (descriptor[s].chunk[0] != 0 && descriptor[s].tail > 16) begin
        mark[longint'({descriptor[s].chunk[0], 3'd1})] = (s % 2) ? MARK_CORRECTED : MARK_UNCORR;
      end
      if (descriptor[s].chunk[0] != 0 && descriptor[s].tail > 24 && s % 3 == 0) begin
        mark[longint'({descriptor[s].chunk[0], 3'd2})] = MARK_STALE;
      end
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    repeat (30000) @(posedge clk);
    pause <= 1'b1;
    repeat (3000) @(posedge clk);
    pause <= 1'b0;
    repeat (20000) @(posedge clk);
    slow_fixes = 1'b1;
    repeat (16000) @(posedge clk);

    $display("reads %0d, fixes %0d, error records %0d, cycles a fix waited for the scrub slot %0d", reads,
             fixes, logged, slot_waits);
    $display("fix stamps checked %0d, of fixes that waited past the clamp %0d", stamp_checks, stamp_kept);
    if (slot_waits == 0) fail("no fix waited for the scrub slot");
    if (stamp_kept < 3) fail("too few fixes waited past the stamp's clamp");
    if (reads < 500) fail("scrub made too few reads");
    if (fixes == 0 || logged == 0) fail("no fix or no error record seen");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLE) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

  initial cycle = 0;

endmodule
