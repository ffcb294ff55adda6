// ============================================================================
// tb_hazard.sv : line check and burst check ordering testbench
// ============================================================================

module tb_hazard;
  import mcc_pkg::*;

  localparam int TRACKERS = 8;
  localparam int ENTRIES = TRACKERS + RESERVED_SLOTS;
  localparam int HSLOT_W = $clog2(TRACKERS);
  localparam int WATCHDOG = 20000;
  localparam int SCRUB = TRACKERS + RSV_SCRUB;

  localparam logic [BURST_ADDR_W-1:0] BURST_A = 31'd100;
  localparam logic [BURST_ADDR_W-1:0] BURST_B = 31'd200;
  localparam logic [BURST_ADDR_W-1:0] BURST_C = 31'd300;
  localparam logic [BURST_ADDR_W-1:0] BURST_D = 31'd400;
  localparam logic [BURST_ADDR_W-1:0] BURST_E = 31'd500;
  localparam logic [BURST_ADDR_W-1:0] BURST_F = 31'd600;
  localparam logic [LINE_ADDR_W-1:0] LINE_A = 34'h1_0000;
  localparam logic [LINE_ADDR_W-1:0] LINE_B = 34'h1_0001;
  localparam logic [LINE_ADDR_W-1:0] LINE_C = 34'h2_0000;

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

  // ==========================================================================
  // Line check
  // ==========================================================================

  logic [   TRACKERS-1:0]                  lc_in_check;
  logic [   TRACKERS-1:0]                  lc_write;
  logic [   TRACKERS-1:0][LINE_ADDR_W-1:0] lc_line;
  logic                                    lc_alloc;
  logic [    HSLOT_W-1:0]                  lc_alloc_slot;
  logic                                    lc_alloc_write;
  logic [LINE_ADDR_W-1:0]                  lc_alloc_line;
  logic [   TRACKERS-1:0]                  lc_leave;
  logic                                    lc_conflict;
  logic [   TRACKERS-1:0]                  lc_blocked;
  logic [   TRACKERS-1:0][   TRACKERS-1:0] lc_wait;

  mcc_tp_line_check #(
      .TRACKERS(TRACKERS)
  ) u_line_check (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_check   (lc_in_check),
      .i_write      (lc_write),
      .i_parked     ('0),
      .i_buffered   ('0),
      .i_closing    ('0),
      .i_line_addr  (lc_line),
      .i_alloc      (lc_alloc),
      .i_alloc_slot (lc_alloc_slot),
      .i_alloc_write(lc_alloc_write),
      .i_alloc_line (lc_alloc_line),
      .i_leave      (lc_leave),
      .i_clear      (1'b0),
      .i_clear_slot ('0),
      .i_clear_src  ('0),
      .o_conflict   (lc_conflict),
      .o_blocked    (lc_blocked),
      .o_wait       (lc_wait),
      .o_take_ok    (),
      .o_take_src   (),
      .o_keep       ()
  );

  // Slot records kept the way the tracker pool keeps them
  always @(posedge clk) begin
    if (!rst_n) begin
      lc_in_check <= '0;
    end else begin
      lc_in_check <= lc_in_check & ~lc_leave;
      if (lc_alloc) begin
        lc_in_check[lc_alloc_slot] <= 1'b1;
        lc_write[lc_alloc_slot]    <= lc_alloc_write;
        lc_line[lc_alloc_slot]     <= lc_alloc_line;
      end
    end
  end

  // One cycle with an optional allocation and a set of leaving slots
  task automatic lc_step(input logic alloc, input int slot, input logic write,
                         input logic [LINE_ADDR_W-1:0] line, input logic [TRACKERS-1:0] leave);
    @(negedge clk);
    lc_alloc       = alloc;
    lc_alloc_slot  = HSLOT_W'(slot);
    lc_alloc_write = write;
    lc_alloc_line  = line;
    lc_leave       = leave;
    @(negedge clk);
    lc_alloc = 1'b0;
    lc_leave = '0;
  endtask

  task automatic lc_expect(input logic [TRACKERS-1:0] blocked, input string step);
    if ((lc_blocked & lc_in_check) !== blocked) begin
      fail($sformatf(
           "line check %s: blocked %b, expected %b", step, lc_blocked & lc_in_check, blocked));
    end
  endtask

  task automatic line_tests();
    // Readers share a line and a writer waits for both. A later reader waits
    // behind the waiting writer, and another line is not affected.
    lc_step(1, 0, 0, LINE_A, '0);
    lc_step(1, 1, 0, LINE_A, '0);
    lc_expect(8'b0000_0000, "two readers");
    lc_step(1, 2, 1, LINE_A, '0);
    lc_expect(8'b0000_0100, "writer behind readers");
    lc_step(1, 3, 0, LINE_A, '0);
    lc_expect(8'b0000_1100, "reader behind waiting writer");
    lc_step(1, 4, 1, LINE_C, '0);
    lc_expect(8'b0000_1100, "writer of another line");
    lc_step(0, 0, 0, '0, 8'b0000_0010);
    lc_expect(8'b0000_1100, "one reader left");
    lc_step(0, 0, 0, '0, 8'b0000_0001);
    lc_expect(8'b0000_1000, "both readers left");
    lc_step(0, 0, 0, '0, 8'b0000_0100);
    lc_expect(8'b0000_0000, "writer left");
    lc_step(0, 0, 0, '0, 8'b0001_1000);
    lc_expect(8'b0000_0000, "all left");

    // A slot leaving in the allocation cycle does not hold the new one
    lc_step(1, 5, 1, LINE_B, '0);
    lc_step(1, 6, 0, LINE_B, 8'b0010_0000);
    lc_expect(8'b0000_0000, "leave in allocation cycle");
    lc_step(0, 0, 0, '0, 8'b0100_0000);

    // Writers of one line go one at a time in allocation order
    lc_step(1, 0, 1, LINE_A, '0);
    lc_step(1, 1, 1, LINE_A, '0);
    lc_step(1, 2, 1, LINE_A, '0);
    lc_expect(8'b0000_0110, "three writers");
    lc_step(0, 0, 0, '0, 8'b0000_0001);
    lc_expect(8'b0000_0100, "first writer left");
    lc_step(0, 0, 0, '0, 8'b0000_0010);
    lc_expect(8'b0000_0000, "second writer left");
    lc_step(0, 0, 0, '0, 8'b0000_0100);

    // Writer, reader, writer: the second writer waits for the reader too
    lc_step(1, 3, 1, LINE_C, '0);
    lc_step(1, 4, 0, LINE_C, '0);
    lc_step(1, 5, 1, LINE_C, '0);
    lc_expect(8'b0011_0000, "writer reader writer");
    lc_step(0, 0, 0, '0, 8'b0000_1000);
    lc_expect(8'b0010_0000, "first writer left");
    lc_step(0, 0, 0, '0, 8'b0001_0000);
    lc_expect(8'b0000_0000, "reader left");
    lc_step(0, 0, 0, '0, 8'b0010_0000);
    lc_expect(8'b0000_0000, "line empty");
  endtask

  // ==========================================================================
  // Burst check
  // ==========================================================================

  logic                                      bop_valid;
  burst_op_t                                 bop;
  bop_mask_t                                 bop_mask_next;  // masks of the result offered
  bop_mask_t                                 bop_mask;       // masks of the result taken last cycle
  logic                                      line_rel_valid;
  logic      [ SLOT_W-1:0]                   line_rel_slot;
  logic                                      brel_valid;
  logic      [ SLOT_W-1:0]                   brel_slot;
  logic                                      mark_done;
  logic      [  SEG_W-1:0]                   mark_seg;
  logic      [SBURST_W-1:0]                  mark_sburst;
  logic      [BURST_ADDR_W-1:0]              mark_burst;
  logic      [GRANULES-1:0]                  mark_gran;
  logic                                      ds_valid;
  logic                                      ds_ready;
  ds_req_t                                   ds_req;
  ds_mask_t                                  ds_mask;
  logic                                      grp_valid;
  logic                                      grp_ready;
  group_t                                    grp;
  logic      [ENTRIES-1:0]                   bc_hold;
  logic      [ENTRIES-1:0]                   bc_granted;
  logic      [ENTRIES-1:0]                   bc_writer;
  logic      [ENTRIES-1:0]                   bc_issued;
  logic      [ENTRIES-1:0]                   bc_sent;
  logic      [ENTRIES-1:0][BURST_ADDR_W-1:0] bc_burst;
  logic      [ENTRIES-1:0][     ENTRIES-1:0] bc_wait;
  logic      [TRACKERS-1:0]                  ds_cand;
  logic                                      ds_pick_valid;
  logic      [ HSLOT_W-1:0]                  ds_pick_idx;
  logic      [TRACKERS-1:0]                  ds_unused_win;
  logic      [TRACKERS-1:0]                  grp_cand;
  logic                                      grp_pick_valid;
  logic      [ HSLOT_W-1:0]                  grp_pick_idx;
  logic      [TRACKERS-1:0]                  grp_pick_win;
  logic                                      ord_alloc;
  logic      [ HSLOT_W-1:0]                  ord_alloc_idx;

  // Allocation order as the tracker pool keeps it: a host slot is taken
  // just before its first result arrives
  mcc_tp_oldest #(
      .ENTRIES(TRACKERS),
      .PORTS  (2)
  ) u_order (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_alloc    (ord_alloc),
      .i_alloc_idx(ord_alloc_idx),
      .i_cand     ({grp_cand, ds_cand}),
      .o_valid    ({grp_pick_valid, ds_pick_valid}),
      .o_idx      ({grp_pick_idx, ds_pick_idx}),
      .o_win      ({grp_pick_win, ds_unused_win})
  );

  mcc_tp_burst_check #(
      .TRACKERS(TRACKERS)
  ) u_burst_check (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_now           (AGE_W'(cycle)),
      .i_bop_valid     (bop_valid),
      .i_bop           (bop),
      .i_bop_mask      (bop_mask),
      .i_line_rel_valid(line_rel_valid),
      .i_line_rel_slot (line_rel_slot),
      .i_brel_valid    (brel_valid),
      .i_brel_slot     (brel_slot),
      .i_mark_done     (mark_done),
      .i_mark_seg      (mark_seg),
      .i_mark_sburst   (mark_sburst),
      .i_mark_burst    (mark_burst),
      .i_mark_gran     (mark_gran),
      .o_ds_cand       (ds_cand),
      .i_ds_pick_valid (ds_pick_valid),
      .i_ds_pick_idx   (ds_pick_idx),
      .o_ds_valid      (ds_valid),
      .i_ds_ready      (ds_ready),
      .o_ds_req        (ds_req),
      .o_ds_mask       (ds_mask),
      .i_alloc         (ord_alloc),
      .i_alloc_slot    (ord_alloc_idx),
      .i_write_closed  (1'b0),
      .o_grp_cand      (grp_cand),
      .i_grp_pick_valid(grp_pick_valid),
      .i_grp_pick_idx  (grp_pick_idx),
      .i_grp_pick_win  (grp_pick_win),
      .o_grp_valid     (grp_valid),
      .i_grp_ready     (grp_ready),
      .o_grp           (grp),
      .o_hold          (bc_hold),
      .o_granted       (bc_granted),
      .o_writer        (bc_writer),
      .o_issued        (bc_issued),
      .o_sent          (bc_sent),
      .o_burst         (bc_burst),
      .o_wait          (bc_wait)
  );

  // Issued marks: held read entries only, set for every offered read
  always @(posedge clk) begin
    if (rst_n) begin
      if ((bc_issued & ~bc_hold) != '0) fail("issued mark on an entry that holds no burst");
      if ((bc_issued & bc_writer) != '0) fail("issued mark on a write entry");
      if (ds_valid && !bc_issued[ds_req.tag.index]) fail("line read offered without its issued mark");
    end
  end

  // Grants seen at the outputs, in order
  string  grants   [$];
  group_t groups   [$];
  int     ds_cycles[$];

  always @(posedge clk) begin
    if (rst_n && ds_valid && ds_ready) begin
      ds_cycles.push_back(cycle);
      if (ds_req.tag.kind != TAG_LINE || ds_req.write) begin
        fail("line read request with a wrong tag or direction");
      end
      grants.push_back($sformatf("R%0d", ds_req.tag.index));
    end
    if (rst_n && grp_valid && grp_ready) begin
      grants.push_back(
          $sformatf(
          "G%0d", (grp.count == 0) ? SCRUB : int'(grp.member[0][$bits(group_member_t)-1-:SLOT_W])));
      groups.push_back(grp);
    end
  end

  // The descriptor pipeline gives the masks one cycle after the result
  always @(posedge clk) begin
    if (bop_valid) begin
      bop_mask <= bop_mask_next;
    end
  end

  int slot_age[TRACKERS] = '{default: -1};

  task automatic send_bop(input bop_e kind, input int slot, input logic [BURST_ADDR_W-1:0] burst,
                          input int gran, input int size, input logic [7:0] live, input int age);
    @(negedge clk);
    bop_valid  = 1'b1;
    bop        = '0;
    bop.kind   = kind;
    bop.slot   = SLOT_W'(slot);
    bop.burst  = burst;
    bop.gran   = 3'(gran);
    bop.code   = (size == 8) ? 3'd7 : 3'd2;
    bop.size   = GRAN_W'(size);
    bop_mask_next.live   = live;
    bop_mask_next.poison = '0;
    bop.age    = AGE_W'(age);
    // A second pass keeps its slot and age, a new age is a new allocation
    ord_alloc     = (kind == BOP_READ || kind == BOP_WRITE) && (slot < TRACKERS)
                 && (slot_age[slot] != age);
    ord_alloc_idx = HSLOT_W'(slot);
    if (slot < TRACKERS) slot_age[slot] = age;
    @(posedge clk);
    @(negedge clk);
    bop_valid = 1'b0;
    ord_alloc = 1'b0;
  endtask

  task automatic release_line(input int slot);
    @(negedge clk);
    line_rel_valid = 1'b1;
    line_rel_slot  = SLOT_W'(slot);
    @(negedge clk);
    line_rel_valid = 1'b0;
  endtask

  task automatic release_burst(input int slot);
    @(negedge clk);
    brel_valid = 1'b1;
    brel_slot  = SLOT_W'(slot);
    @(negedge clk);
    brel_valid = 1'b0;
  endtask

  task automatic pulse_mark(input logic [BURST_ADDR_W-1:0] burst, input logic [7:0] gran);
    @(negedge clk);
    mark_done  = 1'b1;
    mark_burst = burst;
    mark_gran  = gran;
    @(negedge clk);
    mark_done = 1'b0;
  endtask

  task automatic check_poison(input int slot, input logic [7:0] expected, input string step);
    int found = 0;
    foreach (groups[i]) begin
      if (groups[i].count != 0
          && groups[i].member[0][$bits(group_member_t)-1-:SLOT_W] == SLOT_W'(slot)) begin
        found++;
        if (groups[i].poison != expected) begin
          fail($sformatf("%s: group %0d poison %h, expected %h", step, slot, groups[i].poison,
                         expected));
        end
      end
    end
    if (found != 1) fail($sformatf("%s: group %0d granted %0d times", step, slot, found));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_grants(input string expected[$], input string step);
    if (grants != expected) begin
      fail($sformatf("burst check %s: grants %p, expected %p", step, grants, expected));
    end
  endtask

  task automatic burst_tests();
    group_t g;
    string  none[$];

    // Readers share a burst
    grants.delete();
    send_bop(BOP_READ, 0, BURST_A, 0, 3, 8'h38, 1);
    send_bop(BOP_READ, 1, BURST_A, 3, 3, 8'h07, 2);
    idle(3);
    expect_grants('{"R0", "R1"}, "readers share");
    release_line(0);
    release_line(1);

    // A writer waits for the reader before it, and a later reader is granted
    // at once, also while the writer holds the burst
    grants.delete();
    send_bop(BOP_READ, 0, BURST_A, 0, 4, 8'hF0, 3);
    send_bop(BOP_WRITE, 1, BURST_A, 4, 4, 8'h0F, 4);
    send_bop(BOP_READ, 2, BURST_A, 0, 4, 8'hF0, 5);
    idle(12);
    expect_grants('{"R0", "R2"}, "writer waits for reader");
    release_line(0);
    idle(3);
    expect_grants('{"R0", "R2", "G1"}, "writer after the earlier reader left");
    release_burst(1);
    release_line(2);

    // Design Review, case 7: the older partial write's second pass arrives after
    // a younger writer has taken the burst, and waits for it
    grants.delete();
    send_bop(BOP_READ, 3, BURST_A, 2, 2, 8'h03, 5);
    idle(2);
    release_line(3);
    send_bop(BOP_WRITE, 4, BURST_A, 0, 2, 8'h0C, 20);
    idle(12);
    expect_grants('{"R3", "G4"}, "younger writer sealed and granted");
    send_bop(BOP_WRITE, 3, BURST_A, 2, 2, 8'h03, 5);
    idle(12);
    expect_grants('{"R3", "G4"}, "second pass waits for younger writer");
    release_burst(4);
    idle(12);
    expect_grants('{"R3", "G4", "G3"}, "second pass after release");
    release_burst(3);

    // The same second pass arriving right behind the younger write joins its
    // group, so the burst is rewritten once with both lines
    grants.delete();
    groups.delete();
    send_bop(BOP_WRITE, 4, BURST_A, 0, 2, 8'h0C, 30);
    send_bop(BOP_WRITE, 3, BURST_A, 2, 2, 8'h03, 25);
    idle(12);
    expect_grants('{"G4"}, "second pass joins the open group");
    if (groups.size() == 1) begin
      g = groups[0];
      if (g.count != 4'd2 || g.need_read || g.live != '0 || g.member[1][$bits(
              group_member_t
          )-1-:SLOT_W] != SLOT_W'(3)) begin
        fail($sformatf("joined group: count %0d need_read %0b live %h", g.count, g.need_read, g.live
             ));
      end
    end
    release_burst(4);

    // Group that fills its burst is sealed in the next cycle, once the last
    // member's masks have arrived, and needs no read
    grants.delete();
    groups.delete();
    send_bop(BOP_WRITE, 0, BURST_B, 0, 3, 8'h00, 40);
    send_bop(BOP_WRITE, 1, BURST_B, 3, 5, 8'h07, 41);
    idle(3);
    expect_grants('{"G0"}, "full group");
    if (groups.size() == 1 && (groups[0].count != 4'd2 || groups[0].need_read)) begin
      fail("full group members or read flag");
    end

    // A read of another burst passes an open group, which is sealed after
    // eight cycles without members and must then read the live granules
    // outside it. The read is granted although a group holds its burst.
    send_bop(BOP_WRITE, 2, BURST_A, 0, 2, 8'hF0, 42);
    send_bop(BOP_READ, 5, BURST_B, 0, 3, 8'hF8, 43);
    idle(3);
    expect_grants('{"G0", "R5"}, "read of another burst leaves the group open");
    idle(8);
    expect_grants('{"G0", "R5", "G2"}, "group sealed after the quiet limit");
    if (groups.size() == 2 && (groups[1].count != 4'd1 || !groups[1].need_read
                               || groups[1].live != 8'hF0)) begin
      fail("sealed partial group fields");
    end
    release_burst(0);
    release_line(5);
    release_burst(2);

    // A read of the open group's own burst seals it and is granted beside it
    grants.delete();
    groups.delete();
    send_bop(BOP_WRITE, 2, BURST_A, 0, 2, 8'hF0, 44);
    send_bop(BOP_READ, 5, BURST_A, 4, 2, 8'hCF, 45);
    idle(3);
    expect_grants('{"R5", "G2"}, "group sealed by a read of its burst");
    release_burst(2);
    release_line(5);

    // A lone write waits eight quiet cycles for partners
    grants.delete();
    send_bop(BOP_WRITE, 6, BURST_B, 0, 1, 8'h00, 50);
    idle(6);
    expect_grants(none, "open group before the quiet limit");
    idle(6);
    expect_grants('{"G6"}, "open group after the quiet limit");
    release_burst(6);

    // Scrub rewrite on a reserved slot waits for the reader before it, and
    // the reader after it is granted at once
    grants.delete();
    groups.delete();
    send_bop(BOP_READ, 7, BURST_A, 0, 8, 8'h00, 60);
    send_bop(BOP_SCRUB, SCRUB, BURST_A, 0, 0, 8'hFF, 61);
    send_bop(BOP_READ, 0, BURST_A, 0, 8, 8'h00, 62);
    idle(4);
    expect_grants('{"R7", "R0"}, "scrub waits for reader");
    release_line(7);
    idle(3);
    expect_grants('{"R7", "R0", $sformatf("G%0d", SCRUB)}, "scrub granted");
    if (groups.size() == 1 && (groups[0].count != 0 || !groups[0].need_read)) begin
      fail("scrub group fields");
    end
    release_burst(SCRUB);
    release_line(0);

    // Poison marks made while a granted group owns its burst. A group that
    // waits for the same burst takes the mark outside its own granules, one
    // that waits for another burst keeps its poison, and a write that enters
    // in the cycle of the mark takes it as well.
    grants.delete();
    groups.delete();
    send_bop(BOP_WRITE, 0, BURST_A, 0, 8, 8'h00, 80);
    send_bop(BOP_WRITE, 3, BURST_B, 0, 8, 8'h00, 81);
    send_bop(BOP_WRITE, 6, BURST_A, 0, 2, 8'hF0, 82);
    send_bop(BOP_WRITE, 5, BURST_B, 4, 2, 8'h0F, 83);
    idle(3);
    expect_grants('{"G0", "G3"}, "full groups granted before a mark");
    pulse_mark(BURST_A, 8'h35);
    release_burst(0);
    release_burst(3);
    idle(12);
    check_poison(6, 8'h34, "group waiting on the marked burst");
    check_poison(5, 8'h00, "group waiting on another burst");
    release_burst(6);
    release_burst(5);

    grants.delete();
    groups.delete();
    send_bop(BOP_WRITE, 0, BURST_B, 0, 8, 8'h00, 84);
    idle(3);
    @(negedge clk);
    bop_valid  = 1'b1;
    bop        = '0;
    bop.kind   = BOP_WRITE;
    bop.slot   = SLOT_W'(4);
    bop.burst  = BURST_B;
    bop.gran   = 3'd2;
    bop.code   = 3'd2;
    bop.size   = GRAN_W'(2);
    bop_mask_next.live   = 8'hC3;
    bop_mask_next.poison = '0;
    bop.age    = AGE_W'(85);
    mark_done  = 1'b1;
    mark_burst = BURST_B;
    mark_gran  = 8'h8C;
    @(posedge clk);
    @(negedge clk);
    bop_valid = 1'b0;
    mark_done = 1'b0;
    release_burst(0);
    idle(12);
    check_poison(4, 8'h80, "write taken in the cycle of a mark");
    release_burst(4);

    // Nothing between the pipeline and the slots fills: with the burst
    // writer stalled and a group waiting on every other slot, a read is
    // still taken and granted at once
    grants.delete();
    groups.delete();
    grp_ready = 1'b0;
    for (int s = 0; s < TRACKERS - 1; s++) begin
      send_bop(BOP_WRITE, s, BURST_B + BURST_ADDR_W'(s), 0, 8, 8'h00, 90 + s);
    end
    send_bop(BOP_SCRUB, SCRUB, BURST_A + 31'd1, 0, 0, 8'hFF, 98);
    send_bop(BOP_READ, TRACKERS - 1, BURST_A, 0, 8, 8'h00, 99);
    idle(3);
    expect_grants('{$sformatf("R%0d", TRACKERS - 1)}, "read beside stalled groups");
    grp_ready = 1'b1;
    idle(TRACKERS + 4);
    if (grants.size() != TRACKERS + 1) begin
      fail($sformatf("stalled groups: %0d grants after the stall, expected %0d", grants.size(),
                     TRACKERS + 1));
    end
    for (int s = 0; s < TRACKERS - 1; s++) begin
      release_burst(s);
    end
    release_burst(SCRUB);
    release_line(TRACKERS - 1);

    // Output back-pressure holds the read request
    grants.delete();
    ds_ready = 1'b0;
    send_bop(BOP_READ, 1, BURST_B, 0, 8, 8'h00, 70);
    send_bop(BOP_READ, 2, BURST_A, 0, 8, 8'h00, 71);
    idle(5);
    expect_grants(none, "back-pressured reads");
    ds_ready = 1'b1;
    idle(3);
    expect_grants('{"R1", "R2"}, "reads after back-pressure");
    release_line(1);
    release_line(2);

    // Waiting reads leave oldest first by allocation, not by slot number.
    // The first is offered at once and held, the others wait behind it.
    grants.delete();
    ds_ready = 1'b0;
    send_bop(BOP_READ, 5, BURST_A, 0, 8, 8'h00, 80);
    send_bop(BOP_READ, 2, BURST_B, 0, 8, 8'h00, 81);
    send_bop(BOP_READ, 6, BURST_A, 0, 8, 8'h00, 82);
    send_bop(BOP_READ, 1, BURST_B, 0, 8, 8'h00, 83);
    send_bop(BOP_READ, 3, BURST_A, 0, 8, 8'h00, 84);
    idle(3);
    expect_grants(none, "reads held for age order");
    ds_ready = 1'b1;
    idle(8);
    expect_grants('{"R5", "R2", "R6", "R1", "R3"}, "reads in allocation order");
    // The registered pick hands waiting reads over one a cycle
    if (ds_cycles.size() < 5 || ds_cycles[$] - ds_cycles[$-4] != 4) begin
      fail($sformatf("waiting reads not taken one a cycle: %p", ds_cycles));
    end
    // A slot released and allocated again goes behind the reads still waiting
    grants.delete();
    release_line(1);
    ds_ready = 1'b0;
    send_bop(BOP_READ, 4, BURST_A, 0, 8, 8'h00, 85);
    send_bop(BOP_READ, 7, BURST_B, 0, 8, 8'h00, 86);
    send_bop(BOP_READ, 1, BURST_A, 0, 8, 8'h00, 87);
    idle(3);
    ds_ready = 1'b1;
    idle(6);
    expect_grants('{"R4", "R7", "R1"}, "slot taken again after a younger read");
    release_line(5);
    release_line(2);
    release_line(6);
    release_line(3);
    release_line(4);
    release_line(7);
    release_line(1);

    // Partial write P (slot 3) reads burst C, full
    // write F (slot 6, younger) forms a group that waits for that read and is
    // sealed. P's second pass forms an older-allocated group that arrives
    // behind F's and waits for it. Groups that hold their burst go first, so
    // F's group is handed over and P's follows its release.
    grants.delete();
    send_bop(BOP_READ, 3, BURST_C, 2, 2, 8'hF3, 40);
    send_bop(BOP_WRITE, 6, BURST_C, 0, 2, 8'hF3, 41);
    send_bop(BOP_WRITE, 7, BURST_D, 0, 8, 8'h00, 42);
    idle(12);
    expect_grants('{"R3", "G7"}, "younger write waits for the partial write's read");
    release_line(3);
    idle(3);
    expect_grants('{"R3", "G7", "G6"}, "burst passed to the younger group");
    send_bop(BOP_WRITE, 3, BURST_C, 2, 2, 8'hF3, 40);
    idle(12);
    expect_grants('{"R3", "G7", "G6"}, "older group waits for the burst it lacks");
    release_burst(6);
    idle(4);
    expect_grants('{"R3", "G7", "G6", "G3"}, "older group after the release");
    release_burst(7);
    release_burst(3);

    // Groups that hold their burst go oldest first by allocation, not by slot
    // number, and the scrub rewrite by the time its group formed. The first
    // group waits in the output register.
    grants.delete();
    grp_ready = 1'b0;
    send_bop(BOP_WRITE, 7, BURST_E, 0, 8, 8'h00, 50);
    send_bop(BOP_WRITE, 6, BURST_E + 31'd1, 0, 8, 8'h00, 51);
    send_bop(BOP_WRITE, 2, BURST_E + 31'd2, 0, 8, 8'h00, 52);
    send_bop(BOP_WRITE, 5, BURST_E + 31'd3, 0, 8, 8'h00, 53);
    send_bop(BOP_SCRUB, SCRUB, BURST_E + 31'd4, 0, 0, 8'hFF, 54);
    send_bop(BOP_WRITE, 1, BURST_E + 31'd5, 0, 8, 8'h00, 55);
    idle(12);
    expect_grants(none, "groups held by the burst writer");
    grp_ready = 1'b1;
    idle(10);
    expect_grants('{"G7", "G6", "G2", "G5", $sformatf("G%0d", SCRUB), "G1"},
                  "groups oldest first");
    release_burst(7);
    release_burst(6);
    release_burst(2);
    release_burst(5);
    release_burst(SCRUB);
    release_burst(1);

    // A group that gets its burst late still goes before younger groups
    // that wait for the burst writer
    grants.delete();
    send_bop(BOP_READ, 3, BURST_F, 0, 8, 8'h00, 60);
    send_bop(BOP_WRITE, 6, BURST_F, 0, 8, 8'h00, 61);
    send_bop(BOP_WRITE, 4, BURST_F + 31'd1, 0, 8, 8'h00, 62);
    idle(12);
    expect_grants('{"R3", "G4"}, "group without its burst passed");
    grp_ready = 1'b0;
    send_bop(BOP_WRITE, 0, BURST_F + 31'd2, 0, 8, 8'h00, 63);
    send_bop(BOP_WRITE, 5, BURST_F + 31'd3, 0, 8, 8'h00, 64);
    idle(12);
    release_line(3);
    idle(3);
    grp_ready = 1'b1;
    idle(8);
    expect_grants('{"R3", "G4", "G0", "G6", "G5"}, "granted older group before younger");
    release_burst(6);
    release_burst(4);
    release_burst(0);
    release_burst(5);
    idle(2);
    if (bc_hold != '0) begin
      fail($sformatf("entries still held at the end: %b", bc_hold));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    lc_alloc       = 1'b0;
    lc_alloc_slot  = '0;
    lc_alloc_write = 1'b0;
    lc_alloc_line  = '0;
    lc_leave       = '0;
    bop_valid      = 1'b0;
    bop            = '0;
    line_rel_valid = 1'b0;
    line_rel_slot  = '0;
    brel_valid     = 1'b0;
    brel_slot      = '0;
    mark_done      = 1'b0;
    mark_seg       = '0;
    mark_sburst    = '0;
    mark_burst     = '0;
    mark_gran      = '0;
    ds_ready       = 1'b1;
    grp_ready      = 1'b1;
    ord_alloc      = 1'b0;
    ord_alloc_idx  = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    line_tests();
    burst_tests();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog expired");
  end

endmodule
