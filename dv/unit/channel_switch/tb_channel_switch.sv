// ============================================================================
// tb_channel_switch.sv : channel switch unit testbench, one and two channels
// ============================================================================

`timescale 1ns / 1ps

module tb_channel_switch;

  localparam int MAX_CYCLE = 200000;

  logic clk;
  logic done_one;
  logic done_two;
  int   errors_one;
  int   errors_two;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_cs_bench #(
    .CHANNELS (1),
    .NAME     ("one channel")
  ) u_one (
    .clk    (clk),
    .done   (done_one),
    .errors (errors_one)
  );

  tb_cs_bench #(
    .CHANNELS (2),
    .NAME     ("two channels")
  ) u_two (
    .clk    (clk),
    .done   (done_two),
    .errors (errors_two)
  );

  initial begin
    wait (done_one === 1'b1 && done_two === 1'b1);
    if (errors_one + errors_two == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors_one + errors_two);
    end
    $finish;
  end

  // Watchdog
  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLE) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

endmodule
