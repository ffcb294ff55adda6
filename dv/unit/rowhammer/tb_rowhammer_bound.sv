// ============================================================================
// tb_rowhammer_bound.sv : random stimulus for the activation bound harness
// ============================================================================

`timescale 1ns / 1ps

module tb_rowhammer_bound;

  localparam int CYCLES = 200000;

  logic        clk;
  logic        rst_n;
  logic [2:0]  threshold;
  logic [31:0] clear_interval;
  logic        want;
  logic        bank;
  logic [1:0]  row;
  logic        nrr_ready;
  logic        bound_ok;
  int          cycle;
  int          violations;
  int          ready_percent;
  int          threshold_next;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fv_rowhammer_bound #(
    .BANK_W  (1),
    .ROW_W   (2),
    .ENTRIES (2),
    .COUNT_W (3),
    .QUEUE   (4)
  ) u_harness (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_threshold      (threshold),
    .i_clear_interval (clear_interval),
    .i_want           (want),
    .i_bank           (bank),
    .i_row            (row),
    .i_nrr_ready      (nrr_ready),
    .o_bound_ok       (bound_ok)
  );

  // Inputs change mid-cycle, as free inputs of the proof would
  always @(negedge clk) begin
    want      <= ($urandom_range(9) != 0);
    bank      <= 1'($urandom_range(1));
    row       <= 2'($urandom_range(3));
    nrr_ready <= ($urandom_range(99) < ready_percent);
    // A threshold change ends the window, so the value is held for stretches
    // to let the counts build up
    if (cycle >= threshold_next) begin
      threshold      <= 3'($urandom_range(7));
      threshold_next <= cycle + $urandom_range(2000, 200);
    end
    if (cycle % 5000 == 0) begin
      clear_interval <= $urandom_range(40);
      ready_percent  <= $urandom_range(5, 100);
    end
    if (cycle % 20011 == 0) begin
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !bound_ok) violations++;
    if (cycle == CYCLES) begin
      if (violations == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED (%0d cycles out of bound)", violations);
      end
      $finish;
    end
    if (cycle > CYCLES + 10) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

  initial begin
    cycle          = 0;
    violations     = 0;
    ready_percent  = 50;
    clear_interval = 20;
    threshold_next = 0;
    rst_n          = 1'b0;
  end

endmodule
