// ============================================================================
// tb_sm_force.sv : threshold candidates forced after counted handbacks
// ============================================================================

`timescale 1ns / 1ps

module tb_sm_force;
  import mcc_pkg::*;

  localparam int TRIES     = 2;
  localparam int MAX_CYCLE = 5000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic             clear;
  logic             threshold_en;
  logic             rc_valid;
  logic             rc_ready;
  logic [SEG_W-1:0] rc_seg;
  logic             rc_write;
  logic             wish_ready;
  logic             cand_valid;
  logic [SEG_W-1:0] cand_seg;
  logic             cand_write;
  grow_t            cand_grow;
  logic             cand_write_wait;
  logic             cand_force;
  logic             take;
  logic             retry;
  logic             retry_wait;
  logic [SEG_W-1:0] retry_seg;
  logic             done;
  logic [SEG_W-1:0] done_seg;

  mcc_sm_cand #(
      .ENTRIES(16),
      .WRITES (4),
      .TRIES  (TRIES)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_threshold_en(threshold_en),
      .i_capacity    (SEG_W'(64)),
      .i_rc_valid    (rc_valid),
      .o_rc_ready    (rc_ready),
      .i_rc_seg      (rc_seg),
      .i_rc_write    (rc_write),
      .i_rc_grow     ('0),
      .i_wish_valid  (1'b0),
      .o_wish_ready  (wish_ready),
      .i_wish_seg    ('0),
      .i_busy_write  (1'b0),
      .i_busy_seg    ('0),
      .o_valid       (cand_valid),
      .o_seg         (cand_seg),
      .o_write       (cand_write),
      .o_grow        (cand_grow),
      .o_write_wait  (cand_write_wait),
      .o_force       (cand_force),
      .i_take        (take),
      .i_retry       (retry),
      .i_retry_wait  (retry_wait),
      .i_retry_seg   (retry_seg),
      .i_done        (done),
      .i_done_seg    (done_seg)
  );

  task automatic fail(input string text);
    if (errors < 20) $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ==========================================================================
  // Stimulus steps
  // ==========================================================================

  task automatic add_threshold(input int seg);
    rc_valid <= 1'b1;
    rc_write <= 1'b0;
    rc_seg   <= SEG_W'(seg);
    @(posedge clk);
    rc_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Take the offered candidate, which must be seg, and check its force flag
  task automatic take_expect(input int seg, input bit force_expected);
    checks++;
    if (!cand_valid || cand_write || cand_seg != SEG_W'(seg))
      fail($sformatf("offer valid %b write %b segment %0d, expected threshold segment %0d",
                     cand_valid, cand_write, cand_seg, seg));
    if (cand_force !== force_expected)
      fail($sformatf("segment %0d offered with force %b, expected %b", seg, cand_force,
                     force_expected));
    take <= 1'b1;
    @(posedge clk);
    take <= 1'b0;
  endtask

  // The engine's handback pulse, with the take of the next offer in the
  // same cycle when take_seg is not negative
  task automatic hand_back(input int seg, input bit wait_flag, input int take_seg,
                           input bit force_expected);
    retry      <= 1'b1;
    retry_wait <= wait_flag;
    retry_seg  <= SEG_W'(seg);
    #1;
    if (take_seg >= 0) begin
      checks++;
      if (!cand_valid || cand_seg != SEG_W'(take_seg) || cand_force !== force_expected)
        fail($sformatf("offer in the handback cycle: valid %b segment %0d force %b, expected %0d and %b",
                       cand_valid, cand_seg, cand_force, take_seg, force_expected));
      take <= 1'b1;
    end
    @(posedge clk);
    retry      <= 1'b0;
    retry_wait <= 1'b0;
    take       <= 1'b0;
  endtask

  task automatic finish_seg(input int seg);
    done     <= 1'b1;
    done_seg <= SEG_W'(seg);
    @(posedge clk);
    done <= 1'b0;
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLE) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

  initial cycle = 0;

  initial begin
    errors       = 0;
    checks       = 0;
    rst_n        = 1'b0;
    clear        = 1'b0;
    threshold_en = 1'b1;
    rc_valid     = 1'b0;
    rc_write     = 1'b0;
    rc_seg       = '0;
    take         = 1'b0;
    retry        = 1'b0;
    retry_wait   = 1'b0;
    retry_seg    = '0;
    done         = 1'b0;
    done_seg     = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // One entry: two handbacks after a whole query, the third take is forced.
    // The second take falls in the cycle of the first handback's pulse.
    add_threshold(7);
    take_expect(7, 1'b0);
    repeat (3) @(posedge clk);
    hand_back(7, 1'b1, 7, 1'b0);
    repeat (3) @(posedge clk);
    hand_back(7, 1'b1, 7, 1'b1);
    @(posedge clk);
    take_expect(7, 1'b1);

    // Its recompaction ends: a new candidate of the segment starts at zero
    finish_seg(7);
    if (cand_valid) fail("an offer is left after the only entry ended");
    add_threshold(7);
    take_expect(7, 1'b0);

    // Handbacks for a waiting write candidate are not counted
    hand_back(7, 1'b0, -1, 1'b0);
    hand_back(7, 1'b0, -1, 1'b0);
    hand_back(7, 1'b0, -1, 1'b0);
    @(posedge clk);
    take_expect(7, 1'b0);

    // Counts are kept per entry, and an entry taken in the cycle of another
    // entry's handback sees only its own count
    add_threshold(9);
    hand_back(7, 1'b1, -1, 1'b0);
    @(posedge clk);
    take_expect(9, 1'b0);
    hand_back(9, 1'b1, 7, 1'b0);
    hand_back(7, 1'b1, 9, 1'b0);
    hand_back(9, 1'b1, 7, 1'b1);
    hand_back(7, 1'b1, 9, 1'b1);

    // The count saturates: the entry stays forced after more handbacks
    hand_back(9, 1'b1, -1, 1'b0);
    @(posedge clk);
    take_expect(7, 1'b1);
    hand_back(7, 1'b1, 9, 1'b1);
    hand_back(9, 1'b1, -1, 1'b0);
    @(posedge clk);

    // A write candidate goes first and is never forced
    rc_valid <= 1'b1;
    rc_write <= 1'b1;
    rc_seg   <= SEG_W'(3);
    @(posedge clk);
    rc_valid <= 1'b0;
    rc_write <= 1'b0;
    @(posedge clk);
    checks++;
    if (!cand_valid || !cand_write || cand_seg != SEG_W'(3) || cand_force)
      fail($sformatf("write candidate offered with write %b segment %0d force %b", cand_write,
                     cand_seg, cand_force));
    take <= 1'b1;
    @(posedge clk);
    take <= 1'b0;
    @(posedge clk);

    if (checks < 14) fail($sformatf("only %0d checks made", checks));
    $display("forced candidates: %0d checks", checks);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
