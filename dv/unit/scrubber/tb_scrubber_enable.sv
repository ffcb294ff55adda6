// ============================================================================
// tb_scrubber_enable.sv : scrub reads only while enabled after init
// ============================================================================

`timescale 1ns / 1ps

module tb_scrubber_enable;
  import mcc_pkg::*;

  localparam int SEGMENTS  = 5;
  localparam int INTERVAL  = 30;
  localparam int MAX_CYCLE = 20000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cfg_t                 cfg;
  logic                 init_done;
  logic                 ds_valid;
  logic                 ds_ready;
  ds_req_t              ds_req;
  logic                 rsp_valid;
  ds_rsp_t              rsp;
  logic [DS_DATA_W-1:0] rsp_data;
  logic                 bg_valid;
  pipe_req_t            bg_req;
  logic                 err_valid;
  err_rec_t             err_rec;
  logic [AGE_W-1:0]     now;

  mcc_scrubber dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_now       (now),
    .i_cfg       (cfg),
    .i_pause     (1'b0),
    .i_init_done (init_done),
    .o_ds_valid  (ds_valid),
    .i_ds_ready  (ds_ready),
    .o_ds_req    (ds_req),
    .i_rsp_valid (rsp_valid),
    .i_rsp       (rsp),
    .i_rsp_data  (rsp_data),
    .o_bg_valid  (bg_valid),
    .i_bg_ready  (1'b1),
    .o_bg_req    (bg_req),
    .i_fix_looked(1'b0),
    .i_fix_held  (1'b0),
    .o_err_valid (err_valid),
    .i_err_ready (1'b1),
    .o_err_rec   (err_rec)
  );

  task automatic fail(input string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ==========================================================================
  // Responder and checks
  // ==========================================================================

  // Every descriptor is empty, so a pass reads the descriptors alone
  bit                      allowed;
  bit                      offered;
  int                      reads;
  int                      last_issue;
  int                      expected_seg;
  int                      due;
  logic [BURST_ADDR_W-1:0] pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid  <= 1'b0;
      offered    = 1'b0;
      due        = -1;
      last_issue = -1;
    end else begin
      // an offer may only start while enabled; one made before stays until taken
      if (ds_valid && !offered && !allowed) fail("scrub read offered while disabled or before init");
      offered = ds_valid && !ds_ready;

      if (bg_valid) fail("fix request without a corrected read");
      if (err_valid) fail("error record without an uncorrectable read");

      if (ds_valid && ds_ready) begin
        if (due >= 0) fail("second scrub read in flight");
        if (last_issue >= 0 && cycle - last_issue < INTERVAL) begin
          fail($sformatf("reads %0d cycles apart, interval %0d", cycle - last_issue, INTERVAL));
        end
        if (ds_req.burst != cfg.desc_base + BURST_ADDR_W'(expected_seg)) begin
          fail($sformatf("read burst %h, expected the descriptor of segment %0d", ds_req.burst,
                         expected_seg));
        end
        if (!ds_req.background || ds_req.write || ds_req.tag.kind != TAG_SCRUB) fail("read fields wrong");
        expected_seg = (expected_seg + 1) % SEGMENTS;
        pending      = ds_req.burst;
        due          = cycle + 12;
        last_issue   = cycle;
        reads++;
      end

      rsp_valid <= 1'b0;
      if (due >= 0 && cycle >= due) begin
        ds_rsp_t value;
        value           = '0;
        value.tag.kind  = TAG_SCRUB;
        value.burst     = pending;
        rsp_valid <= 1'b1;
        rsp       <= value;
        rsp_data  <= '0;
        due = -1;
      end
      ds_ready <= ($urandom_range(3) != 0);
    end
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

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic quiet(input string phase, input int cycles);
    int earlier;
    earlier = reads;
    repeat (cycles) @(posedge clk);
    if (reads != earlier) fail($sformatf("%0d scrub reads %s", reads - earlier, phase));
  endtask

  initial begin
    errors             = 0;
    reads              = 0;
    expected_seg       = 0;
    allowed            = 1'b0;
    init_done          = 1'b0;
    ds_ready           = 1'b0;
    cfg                = '0;
    cfg.scrub_en       = 1'b1;
    cfg.capacity       = SEGMENTS;
    cfg.desc_base      = 31'h0020_0000;
    cfg.scrub_interval = 24'(INTERVAL);

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // enabled, init not done
    quiet("before init", 400);

    // init done, scrub disabled
    @(negedge clk);
    cfg.scrub_en = 1'b0;
    init_done    = 1'b1;
    quiet("with scrub disabled", 400);

    // enabled: one read per slot, descriptors in order
    @(negedge clk);
    allowed      = 1'b1;
    cfg.scrub_en = 1'b1;
    repeat (1500) @(posedge clk);
    if (reads < 15) fail($sformatf("only %0d scrub reads in 1500 cycles", reads));

    // disabled again: the read on offer may finish, no new one starts
    @(negedge clk);
    allowed      = 1'b0;
    cfg.scrub_en = 1'b0;
    repeat (200) @(posedge clk);
    quiet("after scrub was disabled", 400);

    $display("reads %0d", reads);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
