// ============================================================================
// tb_rowhammer.sv : row-hammer tracker unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_rowhammer;

  localparam int BANK_W    = 7;
  localparam int ROW_W     = 17;
  localparam int ENTRIES   = 64;
  localparam int COUNT_W   = 16;
  localparam int QUEUE     = 8;
  localparam int CHECKS    = 4;
  localparam int BANKS     = 1 << BANK_W;
  localparam int ENTRY_W   = 1 + ROW_W + COUNT_W;
  localparam int TABLE_W   = ENTRIES * ENTRY_W + COUNT_W;
  localparam int MAX_CYCLE = 600000;

  // Cycles from a threshold change to the clear that ends the running window
  localparam int THRESHOLD_CLEAR_CYCLES = 8;

  // ==========================================================================
  // Clock and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [COUNT_W-1:0]            threshold;
  logic [31:0]                   clear_interval;
  logic [7:0]                    trc;
  logic [CHECKS-1:0][BANK_W-1:0] chk_bank;
  logic [CHECKS-1:0][ROW_W-1:0]  chk_row;
  logic [CHECKS-1:0]             chk_held;
  logic [CHECKS-1:0]             chk_wait;
  logic                          issue_ok;
  logic                          issue_valid;
  logic [BANK_W-1:0]             issue_bank;
  logic [ROW_W-1:0]              issue_row;
  logic                          nrr_valid;
  logic                          nrr_ready;
  logic [BANK_W-1:0]             nrr_bank;
  logic [ROW_W-1:0]              nrr_row;
  logic                          clear;
  logic [COUNT_W-1:0]            dut_threshold;
  logic                          obs_valid;
  logic [BANK_W-1:0]             obs_bank;
  logic [ROW_W-1:0]              obs_row;
  logic                          obs_request;
  logic [COUNT_W:0]              obs_estimate;
  logic [TABLE_W-1:0]            obs_table;

  mcc_rowhammer #(
    .BANK_W  (BANK_W),
    .ROW_W   (ROW_W),
    .ENTRIES (ENTRIES),
    .COUNT_W (COUNT_W),
    .QUEUE   (QUEUE),
    .CHECKS  (CHECKS)
  ) dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_threshold      (threshold),
    .i_clear_interval (clear_interval),
    .i_trc            (trc),
    .i_chk_bank       (chk_bank),
    .i_chk_row        (chk_row),
    .o_chk_held       (chk_held),
    .o_chk_wait       (chk_wait),
    .o_issue_ok       (issue_ok),
    .i_issue_valid    (issue_valid),
    .i_issue_bank     (issue_bank),
    .i_issue_row      (issue_row),
    .o_nrr_valid      (nrr_valid),
    .i_nrr_ready      (nrr_ready),
    .o_nrr_bank       (nrr_bank),
    .o_nrr_row        (nrr_row),
    .o_clear          (clear),
    .o_threshold      (dut_threshold),
    .o_obs_valid      (obs_valid),
    .o_obs_bank       (obs_bank),
    .o_obs_row        (obs_row),
    .o_obs_request    (obs_request),
    .o_obs_estimate   (obs_estimate),
    .o_obs_table      (obs_table)
  );

  int errors;

  task automatic fail(input string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ==========================================================================
  // Reference model of the space-saving tables
  // ==========================================================================

  // Written from the tracker's rules: a hit adds one; a miss takes the first
  // empty entry, else the first entry at or below the spill value, at spill
  // plus one; with neither the spill value takes the access unless that
  // reaches the threshold. A row at the threshold is requested, held and
  // restarts at zero.
  bit                 model_valid[BANKS][ENTRIES];
  int                 model_row[BANKS][ENTRIES];
  int                 model_count[BANKS][ENTRIES];
  int                 model_spill[BANKS];
  int                 model_threshold;
  bit                 model_pending[longint];
  longint             model_requests[$];

  function automatic longint key_of(input int bank, input int row);
    return longint'(bank) * (longint'(1) << ROW_W) + longint'(row);
  endfunction

  function automatic void model_clear();
    for (int b = 0; b < BANKS; b++) begin
      model_spill[b] = 0;
      for (int k = 0; k < ENTRIES; k++) begin
        model_valid[b][k] = 1'b0;
        model_row[b][k]   = 0;
        model_count[b][k] = 0;
      end
    end
  endfunction

  function automatic int model_estimate(input int bank, input int row);
    if (model_pending.exists(key_of(bank, row))) return model_threshold;
    for (int k = 0; k < ENTRIES; k++) begin
      if (model_valid[bank][k] && model_row[bank][k] == row) return model_count[bank][k];
    end
    return model_spill[bank];
  endfunction

  function automatic int model_access(input int bank, input int row, output bit request);
    int hit;
    int victim;
    int estimate;
    hit    = -1;
    victim = -1;
    for (int k = 0; k < ENTRIES; k++) begin
      if (model_valid[bank][k] && model_row[bank][k] == row) hit = k;
    end
    for (int k = ENTRIES - 1; k >= 0; k--) begin
      if (model_valid[bank][k] && model_count[bank][k] <= model_spill[bank]) victim = k;
    end
    for (int k = ENTRIES - 1; k >= 0; k--) begin
      if (!model_valid[bank][k]) victim = k;
    end
    estimate = (hit >= 0) ? model_count[bank][hit] + 1 : model_spill[bank] + 1;
    request  = (estimate >= model_threshold);
    if (hit >= 0) begin
      model_count[bank][hit] = request ? 0 : estimate;
    end else if (victim >= 0) begin
      model_valid[bank][victim] = 1'b1;
      model_row[bank][victim]   = row;
      model_count[bank][victim] = request ? 0 : estimate;
    end else if (!request) begin
      model_spill[bank] = estimate;
    end
    if (request) begin
      model_pending[key_of(bank, row)] = 1'b1;
      model_requests.push_back(key_of(bank, row));
    end
    return estimate;
  endfunction

  // ==========================================================================
  // True counts
  // ==========================================================================

  int     issued_count[longint];     // issued since mitigation or window start
  int     counted_count[longint];    // processed by the tracker, same reset
  longint issue_fifo[$];

  // ==========================================================================
  // Stimulus knobs
  // ==========================================================================

  typedef enum int {
    PAT_RANDOM,
    PAT_HOT_ROW,
    PAT_BANK_FLOOD,
    PAT_FEW_HOT
  } pattern_e;

  pattern_e pattern;
  int       nrr_ready_percent;
  int       hot_bank;
  int       hot_row;
  int       flood_rows;
  int       flood_next;

  int       issued;
  int       requests_seen;
  int       held_issues;
  int       passed_while_held;
  int       clears_seen;
  int       last_clear_cycle;
  longint   window_limit;
  longint   window_interval;
  int       window_trc;
  bit       issue_hold;
  bit       threshold_changed;
  int       threshold_change_cycle;

  logic [CHECKS-1:0]             slot_valid;
  logic [CHECKS-1:0][BANK_W-1:0] slot_bank;
  logic [CHECKS-1:0][ROW_W-1:0]  slot_row;

  task automatic new_access(input int c);
    int bank;
    int row;
    case (pattern)
      PAT_HOT_ROW: begin
        if ($urandom_range(3) != 0) begin
          bank = hot_bank;
          row  = hot_row;
        end else begin
          bank = $urandom_range(BANKS - 1);
          row  = $urandom_range(15);
        end
      end
      PAT_BANK_FLOOD: begin
        bank       = hot_bank;
        row        = flood_next;
        flood_next = (flood_next + 1) % flood_rows;
      end
      PAT_FEW_HOT: begin
        bank = $urandom_range(3);
        row  = $urandom_range(5);
      end
      default: begin
        bank = $urandom_range(BANKS - 1);
        row  = $urandom_range(40);
      end
    endcase
    slot_valid[c] = 1'b1;
    slot_bank[c]  = BANK_W'(bank);
    slot_row[c]   = ROW_W'(row);
  endtask

  // ==========================================================================
  // Checks and drive, once per cycle after the clock edge
  // ==========================================================================

  // Everything here runs in the middle of the cycle, so that the access is
  // chosen from the hold and wait answers of the same cycle, as the arbiter
  // does
  int pending_cycle[longint];

  always @(negedge clk) begin
    if (!rst_n) begin
      issue_valid = 1'b0;
      nrr_ready   = 1'b0;
      slot_valid  = '0;
    end else begin
      nrr_ready = ($urandom_range(99) < nrr_ready_percent);

      // window clear
      if (clear) begin
        if (issue_fifo.size() != 0) fail("clear with an access in flight");
        if (threshold_changed) begin
          if (cycle - threshold_change_cycle > THRESHOLD_CLEAR_CYCLES) begin
            fail($sformatf("clear %0d cycles after a threshold change", cycle - threshold_change_cycle));
          end
          threshold_changed = 1'b0;
        end else if (last_clear_cycle >= 0) begin
          longint gap;
          gap = cycle - last_clear_cycle;
          // a clear waits up to three cycles for the table pipeline to drain
          if (gap > window_limit + 3 || gap < window_limit) begin
            fail($sformatf("window of %0d cycles, limit %0d", gap, window_limit));
          end
        end
        last_clear_cycle = cycle;
        clears_seen++;
        model_clear();
        model_threshold = (threshold == 0) ? 1 : int'(threshold);
        window_limit    = longint'(model_threshold) * 65 * window_trc;
        if (window_interval < window_limit) window_limit = window_interval;
        issued_count.delete();
        counted_count.delete();
      end

      // table updates against the model
      if (obs_valid) begin
        longint key;
        int     bank;
        int     row;
        int     estimate;
        bit     request;
        if (issue_fifo.size() == 0) begin
          fail("update without an access");
        end else begin
          key  = issue_fifo.pop_front();
          bank = int'(key >> ROW_W);
          row  = int'(key & ((longint'(1) << ROW_W) - 1));
          if (obs_bank != BANK_W'(bank) || obs_row != ROW_W'(row)) fail("update out of order");
          estimate = model_access(bank, row, request);
          if (request) pending_cycle[key] = cycle;
          if (int'(obs_estimate) != estimate) begin
            fail($sformatf("estimate %0d, model %0d (bank %0d row %0d)", obs_estimate, estimate, bank, row));
          end
          if (obs_request != request) fail("request decision differs from the model");
          if (estimate > model_threshold) fail("estimate above the threshold");
          counted_count[key] = counted_count.exists(key) ? counted_count[key] + 1 : 1;
          foreach (counted_count[other]) begin
            if (int'(other >> ROW_W) == bank) begin
              int other_row;
              other_row = int'(other & ((longint'(1) << ROW_W) - 1));
              if (counted_count[other] > model_estimate(bank, other_row)) begin
                fail($sformatf("row %0d of bank %0d counted %0d above its estimate %0d", other_row, bank,
                               counted_count[other], model_estimate(bank, other_row)));
              end
            end
          end
        end
      end

      // new candidates
      for (int c = 0; c < CHECKS; c++) begin
        if (!slot_valid[c]) new_access(c);
      end
      chk_bank = slot_bank;
      chk_row  = slot_row;
      #1;

      // held rows and the chosen access
      begin
        int pick;
        int order[CHECKS];
        bit any_held;
        pick     = -1;
        any_held = 1'b0;
        for (int c = 0; c < CHECKS; c++) order[c] = c;
        order.shuffle();
        for (int i = 0; i < CHECKS; i++) begin
          int     c;
          longint key;
          c   = order[i];
          key = key_of(int'(slot_bank[c]), int'(slot_row[c]));
          if (model_pending.exists(key) && pending_cycle[key] < cycle && !chk_held[c]) begin
            fail($sformatf("row %0d of bank %0d waits for its refresh but is not held", slot_row[c],
                           slot_bank[c]));
          end
          if (chk_held[c] && !model_pending.exists(key)) fail("row held without a pending request");
          if (chk_held[c]) any_held = 1'b1;
          if (pick < 0 && !chk_held[c] && !chk_wait[c] && issue_ok && !issue_hold) pick = c;
        end
        if (pick >= 0) begin
          longint key;
          key = key_of(int'(slot_bank[pick]), int'(slot_row[pick]));
          issued_count[key] = issued_count.exists(key) ? issued_count[key] + 1 : 1;
          if (issued_count[key] > model_threshold) begin
            fail($sformatf("row %0d of bank %0d issued %0d times since mitigation, threshold %0d",
                           slot_row[pick], slot_bank[pick], issued_count[key], model_threshold));
          end
          issue_fifo.push_back(key);
          issue_valid      = 1'b1;
          issue_bank       = slot_bank[pick];
          issue_row        = slot_row[pick];
          slot_valid[pick] = 1'b0;
          issued++;
          if (any_held) passed_while_held++;
        end else begin
          issue_valid = 1'b0;
        end
        if (any_held) held_issues++;
      end
      // refresh requests taken at the coming edge; the row stays held
      // through this cycle
      if (nrr_valid && nrr_ready) begin
        longint key;
        key = key_of(int'(nrr_bank), int'(nrr_row));
        if (model_requests.size() == 0) begin
          fail("refresh request the model did not make");
        end else if (model_requests.pop_front() != key) begin
          fail("refresh request out of order");
        end
        model_pending.delete(key);
        issued_count.delete(key);
        counted_count.delete(key);
        requests_seen++;
      end

    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic run_phase(input pattern_e kind, input int cycles, input int ready_percent);
    pattern           = kind;
    nrr_ready_percent = ready_percent;
    repeat (cycles) @(posedge clk);
  endtask

  // The running window may count against either value until its clear, so no
  // access is issued between the change and the clear.
  task automatic change_threshold(input int value);
    issue_hold = 1'b1;
    @(posedge clk);
    threshold              <= COUNT_W'(value);
    threshold_change_cycle  = cycle + 1;
    threshold_changed       = 1'b1;
    repeat (THRESHOLD_CLEAR_CYCLES + 2) begin
      @(posedge clk);
      if (!threshold_changed) break;
    end
    if (threshold_changed) begin
      fail($sformatf("no clear within %0d cycles of a threshold change", THRESHOLD_CLEAR_CYCLES));
      threshold_changed = 1'b0;
    end
    issue_hold = 1'b0;
  endtask

  task automatic reset_dut(input int new_threshold, input longint interval, input int new_trc);
    rst_n          <= 1'b0;
    threshold      <= COUNT_W'(new_threshold);
    clear_interval <= 32'(interval);
    trc            <= 8'(new_trc);
    repeat (5) @(posedge clk);
    model_clear();
    model_pending.delete();
    model_requests.delete();
    issued_count.delete();
    counted_count.delete();
    issue_fifo.delete();
    model_threshold  = (new_threshold == 0) ? 1 : new_threshold;
    window_interval  = interval;
    window_trc       = new_trc;
    window_limit     = longint'(model_threshold) * 65 * new_trc;
    if (interval < window_limit) window_limit = interval;
    last_clear_cycle = -1;
    threshold_changed = 1'b0;
    issue_hold        = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    errors            = 0;
    issued            = 0;
    requests_seen     = 0;
    held_issues       = 0;
    passed_while_held = 0;
    clears_seen       = 0;
    hot_bank          = 5;
    hot_row           = 77;
    flood_rows        = 150;
    flood_next        = 0;
    pattern           = PAT_RANDOM;
    nrr_ready_percent = 100;
    rst_n             = 1'b0;
    slot_valid        = '0;
    slot_bank         = '0;
    slot_row          = '0;
    cycle             = 0;

    // small threshold, long window
    reset_dut(12, 64'hFFFF_FFFF, 26);
    run_phase(PAT_RANDOM, 20000, 100);
    run_phase(PAT_HOT_ROW, 20000, 100);
    run_phase(PAT_HOT_ROW, 20000, 5);
    change_threshold(16);
    run_phase(PAT_FEW_HOT, 30000, 30);

    // one bank with more rows than entries drives the spill value up
    reset_dut(20, 64'hFFFF_FFFF, 26);
    run_phase(PAT_BANK_FLOOD, 30000, 100);
    run_phase(PAT_BANK_FLOOD, 20000, 10);

    // threshold of one and zero: every access is refreshed
    reset_dut(1, 64'hFFFF_FFFF, 26);
    run_phase(PAT_FEW_HOT, 5000, 50);
    reset_dut(0, 64'hFFFF_FFFF, 26);
    run_phase(PAT_FEW_HOT, 5000, 50);

    // programmed window shorter than the limit, then clamped by the limit
    reset_dut(30, 2500, 26);
    run_phase(PAT_FEW_HOT, 20000, 60);
    run_phase(PAT_BANK_FLOOD, 20000, 60);

    // a new threshold ends the running window, and the next one counts against it
    change_threshold(9);
    run_phase(PAT_FEW_HOT, 20000, 60);
    reset_dut(4, 64'hFFFF_FFFF, 3);
    run_phase(PAT_FEW_HOT, 20000, 60);

    $display("issued %0d, refresh requests %0d, issues while a row was held %0d of %0d cycles, clears %0d",
             issued, requests_seen, passed_while_held, held_issues, clears_seen);
    if (requests_seen == 0) fail("no refresh request seen");
    if (passed_while_held == 0) fail("no access passed while a row was held");
    if (clears_seen == 0) fail("no window clear seen");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // ==========================================================================
  // Concurrent checks
  // ==========================================================================

  a_nrr_stable : assert property (@(posedge clk) disable iff (!rst_n)
    (nrr_valid && !nrr_ready) |=> nrr_valid && $stable(nrr_bank) && $stable(nrr_row));

  a_estimate : assert property (@(posedge clk) disable iff (!rst_n)
    obs_valid |-> obs_estimate <= {1'b0, dut_threshold});

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLE) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

endmodule
