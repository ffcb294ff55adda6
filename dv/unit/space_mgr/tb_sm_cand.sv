// ============================================================================
// tb_sm_cand.sv : write candidates keep their segment and growing lines
// ============================================================================

`timescale 1ns / 1ps

module tb_sm_cand;
  import mcc_pkg::*;
  import mcc_sm_pkg::*;

  localparam int WRITES = 4;
  localparam int SEGS = 6;
  localparam int CYCLES = 20000;
  localparam int MAX_CYCLE = CYCLES + 1000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic              clear;
  logic              rc_valid;
  logic              rc_ready;
  logic  [SEG_W-1:0] rc_seg;
  logic              rc_write;
  grow_t             rc_grow;
  logic              wish_valid;
  logic              wish_ready;
  logic  [SEG_W-1:0] wish_seg;
  logic              busy_write;
  logic  [SEG_W-1:0] busy_seg;
  logic              cand_valid;
  logic  [SEG_W-1:0] cand_seg;
  logic              cand_write;
  grow_set_t         cand_grow;
  logic              merge_valid;
  grow_set_t         merge_grow;
  logic              cand_write_wait;
  logic              cand_force;
  logic              take;

  // Threshold candidates are off, so only the write queue offers
  mcc_sm_cand #(
      .ENTRIES(16),
      .WRITES (WRITES)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_threshold_en(1'b0),
      .i_capacity    (SEG_W'(64)),
      .i_rc_valid    (rc_valid),
      .o_rc_ready    (rc_ready),
      .i_rc_seg      (rc_seg),
      .i_rc_write    (rc_write),
      .i_rc_grow     (rc_grow),
      .i_wish_valid  (wish_valid),
      .o_wish_ready  (wish_ready),
      .i_wish_seg    (wish_seg),
      .i_busy_write  (busy_write),
      .i_busy_seg    (busy_seg),
      .o_merge_valid (merge_valid),
      .o_merge_grow  (merge_grow),
      .o_valid       (cand_valid),
      .o_seg         (cand_seg),
      .o_write       (cand_write),
      .o_grow        (cand_grow),
      .o_write_wait  (cand_write_wait),
      .o_force       (cand_force),
      .i_take        (take),
      .i_retry       (1'b0),
      .i_retry_wait  (1'b0),
      .i_retry_seg   ('0),
      .i_done        (1'b0),
      .i_done_seg    ('0)
  );

  task automatic fail(input string text);
    if (errors < 20) $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ==========================================================================
  // Reference queue
  // ==========================================================================

  typedef struct {
    logic [SEG_W-1:0] seg;
    grow_set_t        grow;
  } entry_t;

  // Reference merge, line by line
  function automatic grow_set_t ref_merge(grow_set_t held, grow_t more);
    ref_merge = held;
    if (more.valid) begin
      if (held.mask == '0) ref_merge.first = more.line;
      ref_merge.mask[more.line] = 1'b1;
      ref_merge.size[more.line] = more.size;
    end
  endfunction

  entry_t queue      [$];
  int     pushes;
  int     pops;
  int     grown_pops;
  int     deep_pops;
  int     merges;
  int     full_merges;
  int     multi_pops;
  logic   rc_hold;
  logic   wish_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      rc_hold   = 1'b0;
      wish_hold = 1'b0;
    end else begin
      logic               full;
      logic               in_rc;
      logic               in_valid;
      logic   [SEG_W-1:0] in_seg;
      logic               held;
      logic               busy_held;
      int                 match;
      entry_t             item;
      grow_set_t          head;

      full     = (queue.size() == WRITES);
      in_rc    = rc_valid && rc_write;
      in_valid = in_rc || wish_valid;
      in_seg   = in_rc ? rc_seg : wish_seg;

      // a segment already queued or in a write recompaction is not queued
      // again, and a candidate's line joins the queued entry's set
      busy_held = busy_write && (busy_seg == in_seg);
      held      = busy_held;
      match     = -1;
      foreach (queue[e]) begin
        if (queue[e].seg == in_seg) begin
          held  = 1'b1;
          match = e;
        end
      end

      // offer and ready
      if (cand_valid !== (queue.size() != 0) || cand_write !== (queue.size() != 0)
          || cand_write_wait !== (queue.size() != 0) || cand_force !== 1'b0) begin
        fail($sformatf(
             "offer valid %b write %b wait %b with %0d queued",
             cand_valid,
             cand_write,
             cand_write_wait,
             queue.size()
             ));
      end
      if (queue.size() != 0) begin
        if (cand_seg !== queue[0].seg) begin
          fail($sformatf("offered segment %0d, expected %0d", cand_seg, queue[0].seg));
        end
        head = queue[0].grow;
        if (in_rc && match == 0) head = ref_merge(head, rc_grow);
        if (cand_grow !== head) begin
          fail($sformatf(
               "segment %0d offered with growing lines %h/%h/%0d, expected %h/%h/%0d",
               queue[0].seg,
               cand_grow.mask,
               cand_grow.size,
               cand_grow.first,
               head.mask,
               head.size,
               head.first
               ));
        end
      end else if (cand_grow !== '0) begin
        fail("growing line offered with no write candidate");
      end
      if (rc_write && rc_valid && rc_ready !== (!full || held)) fail("candidate ready wrong");
      if (wish_valid && wish_ready !== (!in_rc && (!full || held))) fail("wish ready wrong");

      // a candidate of the segment in a write recompaction goes to the engine
      if (merge_valid !== (in_valid && busy_held)) fail("merge valid wrong");
      if (merge_valid && merge_grow !== (in_rc ? ref_merge('0, rc_grow) : grow_set_t'('0)))
        fail("merge carries the wrong line");

      rc_hold   = rc_valid && !rc_ready && !clear;
      wish_hold = wish_valid && !wish_ready && !clear;

      if (clear) begin
        queue.delete();
      end else begin
        if (in_rc && match >= 0) begin
          queue[match].grow = ref_merge(queue[match].grow, rc_grow);
          merges++;
          if (full) full_merges++;
        end
        if (take && queue.size() != 0) begin
          if (queue[0].grow.mask != '0) grown_pops++;
          if ($countones(queue[0].grow.mask) > 1) multi_pops++;
          if (queue.size() > 1) deep_pops++;
          void'(queue.pop_front());
          pops++;
        end
        if (in_valid && !full && !held) begin
          item.seg  = in_seg;
          item.grow = in_rc ? ref_merge('0, rc_grow) : '0;
          queue.push_back(item);
          pushes++;
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Inputs change at the falling edge, and an offer not taken stays. The
  // take follows the candidate offer, which depends on registers alone.
  always @(negedge clk) begin
    if (!rst_n) begin
      clear      <= 1'b0;
      rc_valid   <= 1'b0;
      rc_write   <= 1'b1;
      rc_seg     <= '0;
      rc_grow    <= '0;
      wish_valid <= 1'b0;
      wish_seg   <= '0;
      busy_write <= 1'b0;
      busy_seg   <= '0;
      take       <= 1'b0;
    end else begin
      clear <= ($urandom_range(499) == 0);
      if (!rc_hold) begin
        rc_valid      <= ($urandom_range(2) == 0);
        rc_write      <= 1'b1;
        rc_seg        <= SEG_W'($urandom_range(SEGS - 1));
        rc_grow.valid <= $urandom_range(1);
        rc_grow.line  <= LINE_IDX_W'($urandom);
        rc_grow.size  <= GRAN_W'($urandom_range(1, GRANULES));
      end
      if (!wish_hold) begin
        wish_valid <= ($urandom_range(3) == 0);
        wish_seg   <= SEG_W'($urandom_range(SEGS - 1));
      end
      busy_write <= ($urandom_range(3) == 0);
      busy_seg   <= SEG_W'($urandom_range(SEGS - 1));
      take       <= cand_valid && ($urandom_range(2) == 0);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLE) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

  initial cycle = 0;

  initial begin
    errors     = 0;
    pushes     = 0;
    pops       = 0;
    grown_pops = 0;
    deep_pops  = 0;
    merges      = 0;
    full_merges = 0;
    multi_pops  = 0;
    rst_n      = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);

    // the run must have moved entries down behind a pop with growing lines
    if (pops < 1000) fail($sformatf("only %0d write candidates taken", pops));
    if (grown_pops < 300)
      fail($sformatf("only %0d candidates taken with a growing line", grown_pops));
    if (deep_pops < 300) fail($sformatf("only %0d pops with candidates behind them", deep_pops));
    if (full_merges < 100)
      fail($sformatf("only %0d lines joined an entry of a full queue", full_merges));
    if (multi_pops < 100)
      fail($sformatf("only %0d candidates taken with two or more growing lines", multi_pops));

    $display(
        "write candidates: %0d queued, %0d taken, %0d with a growing line, %0d with others behind",
        pushes, pops, grown_pops, deep_pops);
    $display("growing lines: %0d joined an entry, %0d of them in a full queue, %0d taken with two or more",
             merges, full_merges, multi_pops);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
