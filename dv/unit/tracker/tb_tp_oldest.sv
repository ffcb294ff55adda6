// ============================================================================
// tb_tp_oldest.sv : oldest select against allocation stamps
// ============================================================================

`timescale 1ns / 1ps

module tp_oldest_check #(
    parameter int ENTRIES = 16,
    parameter int CYCLES  = 10000
) (
    input  logic clk,
    output int   errors,
    output bit   done
);

  localparam int PORTS = 2;
  localparam int IDX_W = $clog2(ENTRIES);

  logic                           rst_n;
  logic                           alloc;
  logic [IDX_W-1:0]               alloc_idx;
  logic [PORTS-1:0][ENTRIES-1:0]  cand;
  logic [PORTS-1:0]               valid;
  logic [PORTS-1:0][IDX_W-1:0]    idx;
  logic [PORTS-1:0][ENTRIES-1:0]  win;

  mcc_tp_oldest #(
      .ENTRIES(ENTRIES),
      .PORTS  (PORTS)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_alloc    (alloc),
      .i_alloc_idx(alloc_idx),
      .i_cand     (cand),
      .o_valid    (valid),
      .o_idx      (idx),
      .o_win      (win)
  );

  // ==========================================================================
  // Reference: a stamp per entry, taken when it is handed out
  // ==========================================================================

  longint stamp[ENTRIES];
  bit     handed[ENTRIES];
  longint next_stamp;

  function automatic int oldest(input logic [ENTRIES-1:0] set);
    int best;
    best = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (set[e] && (best < 0 || stamp[e] < stamp[best])) best = e;
    end
    return best;
  endfunction

  task automatic check(input string where);
    for (int p = 0; p < PORTS; p++) begin
      int expected;
      expected = oldest(cand[p]);
      if (valid[p] !== (expected >= 0)) begin
        errors++;
        $error("%0d entries, %s: port %0d valid %b for candidates %h", ENTRIES, where, p, valid[p],
               cand[p]);
      end else if (expected >= 0 && idx[p] !== IDX_W'(expected)) begin
        errors++;
        $error("%0d entries, %s: port %0d picks %0d, oldest candidate is %0d", ENTRIES, where, p,
               idx[p], expected);
      end else if (win[p] !== (expected >= 0 ? ENTRIES'(1) << expected : ENTRIES'(0))) begin
        errors++;
        $error("%0d entries, %s: port %0d one-hot pick %h, oldest candidate is %0d", ENTRIES, where,
               p, win[p], expected);
      end
    end
  endtask

  // Candidates are drawn from entries handed out since reset
  function automatic logic [ENTRIES-1:0] draw_set();
    logic [ENTRIES-1:0] set;
    set = '0;
    case ($urandom_range(3))
      0: ;
      1: begin
        int e;
        e = $urandom_range(ENTRIES - 1);
        set[e] = handed[e];
      end
      default: begin
        for (int e = 0; e < ENTRIES; e++) set[e] = handed[e] && ($urandom_range(2) == 0);
      end
    endcase
    return set;
  endfunction

  task automatic hand_out(input int entry);
    @(negedge clk);
    alloc     = 1'b1;
    alloc_idx = IDX_W'(entry);
    cand      = '0;
    @(posedge clk);
    stamp[entry]  = next_stamp++;
    handed[entry] = 1'b1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int order[ENTRIES];
    errors     = 0;
    done       = 1'b0;
    next_stamp = 0;
    alloc      = 1'b0;
    alloc_idx  = '0;
    cand       = '0;
    foreach (handed[e]) handed[e] = 1'b0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // every entry once, in a shuffled order
    foreach (order[e]) order[e] = e;
    order.shuffle();
    foreach (order[e]) hand_out(order[e]);

    // allocations and candidate sets at random
    repeat (CYCLES) begin
      @(negedge clk);
      alloc     = ($urandom_range(1) == 0);
      alloc_idx = IDX_W'($urandom_range(ENTRIES - 1));
      for (int p = 0; p < PORTS; p++) cand[p] = draw_set();
      #1;
      check("random");
      @(posedge clk);
      if (alloc) begin
        stamp[alloc_idx]  = next_stamp++;
        handed[alloc_idx] = 1'b1;
      end
    end

    // the oldest of all, each in turn handed out again
    repeat (2 * ENTRIES) begin
      @(negedge clk);
      alloc   = 1'b0;
      cand[0] = '1;
      cand[1] = '1;
      #1;
      check("all candidates");
      hand_out(oldest('1));
    end

    @(negedge clk);
    alloc = 1'b0;
    cand  = '0;
    done  = 1'b1;
  end

endmodule

module tb_tp_oldest #(
    parameter int FULL_ENTRIES = 128
);

  localparam int WATCHDOG = 100000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int errors_small;
  int errors_full;
  bit done_small;
  bit done_full;

  tp_oldest_check #(.ENTRIES(16))  u_small (.clk(clk), .errors(errors_small), .done(done_small));
  tp_oldest_check #(.ENTRIES(FULL_ENTRIES)) u_full  (.clk(clk), .errors(errors_full),  .done(done_full));

  initial begin
    fork
      wait (done_small && done_full);
      begin
        repeat (WATCHDOG) @(posedge clk);
        $display("TEST FAILED (watchdog)");
        $fatal(1, "watchdog");
      end
    join_any
    if (errors_small + errors_full == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors_small + errors_full);
    end
    $finish;
  end

endmodule
