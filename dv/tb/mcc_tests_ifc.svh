// ============================================================================
// mcc_tests_ifc.svh : refused commands and their error bit
// ============================================================================

  // ==========================================================================
  // Test selection
  // ==========================================================================

  task automatic run_ifc_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "ifc_cmd_refused": t_ifc_cmd_refused();
      default:           found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  localparam int IFC_SEGMENTS = 16;
  localparam int IFC_WAIT     = 200_000;

  bit [511:0] ifc_data[IFC_SEGMENTS];

  // Raw line 0 of every segment, one chunk each
  task automatic ifc_fill();
    for (int segment = 0; segment < IFC_SEGMENTS; segment++) begin
      ifc_data[segment] = make_line(7);
      void'(write_line(8'(segment), {29'(segment), 11'd0}, ifc_data[segment]));
    end
    wait_all();
  endtask

  // Segments first to last - 1 read back as written, or as zero
  task automatic ifc_check(string label, int first, int last, bit zero);
    bit [511:0] line;
    bit [1:0]   resp;
    for (int segment = first; segment < last; segment++) begin
      read_wait({29'(segment), 11'd0}, line, resp);
      if (resp != RESP_OKAY || line != (zero ? '0 : ifc_data[segment]))
        fail($sformatf("%s: segment %0d answers %0d, %s", label, segment, resp,
                       zero ? "expected zero" : "expected its data"));
    end
  endtask

  task automatic ifc_expect_status(string label, bit [31:0] mask, bit [31:0] want);
    bit [31:0] value;
    read_reg(REG_STATUS, value);
    if ((value & mask) != want)
      fail($sformatf("%s: STATUS %08x, expected %08x under mask %08x", label, value, want, mask));
  endtask

  task automatic ifc_expect_irq(string label, bit [31:0] mask, bit [31:0] want);
    bit [31:0] value;
    read_reg(REG_IRQ_STATUS, value);
    if ((value & mask) != want)
      fail($sformatf("%s: IRQ_STATUS %08x, expected %08x under mask %08x", label, value, want,
                     mask));
  endtask

  localparam bit [31:0] IFC_REFUSED = 1 << IRQ_STATUS_CMD_REFUSED_LSB;

  // CMD_REFUSED as expected; a set bit is then cleared by writing 1 to it
  task automatic ifc_refused(string label, bit want);
    bit [31:0] value;
    read_reg(REG_IRQ_STATUS, value);
    if (value[IRQ_STATUS_CMD_REFUSED_LSB] != want)
      fail($sformatf("%s: IRQ_STATUS.CMD_REFUSED %0d, expected %0d", label,
                     value[IRQ_STATUS_CMD_REFUSED_LSB], want));
    if (want) begin
      u_lite.wr(REG_IRQ_STATUS, IFC_REFUSED);
      read_reg(REG_IRQ_STATUS, value);
      if (value[IRQ_STATUS_CMD_REFUSED_LSB])
        fail($sformatf("%s: IRQ_STATUS.CMD_REFUSED still set after writing 1", label));
    end
  endtask

  task automatic ifc_wait_irq(string label, int irq_lsb);
    bit [31:0] value;
    u_lite.poll(REG_IRQ_STATUS, 1 << irq_lsb, 1 << irq_lsb, IFC_WAIT, value);
    if (!value[irq_lsb]) fail($sformatf("%s: interrupt %0d not raised", label, irq_lsb));
    u_lite.wr(REG_IRQ_STATUS, 1 << irq_lsb);
  endtask

  // ==========================================================================
  // INIT refused while FLUSH_BUSY or DEALLOC_BUSY, FLUSH and DEALLOC refused
  // while INIT_BUSY, while busy themselves or written together with INIT.
  // Each refusal sets IRQ_STATUS.CMD_REFUSED and each started command leaves
  // it clear.
  // ==========================================================================

  task automatic t_ifc_cmd_refused();
    localparam bit [31:0] BUSY = (1 << STATUS_INIT_DONE_LSB) | (1 << STATUS_INIT_BUSY_LSB)
                               | (1 << STATUS_FLUSH_BUSY_LSB) | (1 << STATUS_DEALLOC_BUSY_LSB);
    localparam bit [31:0] DONES = (1 << IRQ_STATUS_INIT_DONE_LSB)
                                | (1 << IRQ_STATUS_FLUSH_DONE_LSB)
                                | (1 << IRQ_STATUS_DEALLOC_DONE_LSB);
    bit [31:0]   free_init;
    bit [31:0]   free_full;
    bit [31:0]   value;
    int unsigned used;
    bit [31:0]   enable;
    max_cycles = 1_500_000;
    init_block(1024, 4096);
    ifc_refused("INIT alone", 1'b0);
    read_reg(REG_FREE_CHUNKS, free_init);
    ifc_fill();
    flush_block();
    ifc_refused("FLUSH alone", 1'b0);
    read_reg(REG_FREE_CHUNKS, free_full);
    if (free_full != free_init - IFC_SEGMENTS)
      fail($sformatf("set-up: FREE_CHUNKS %0d, expected %0d", free_full,
                     free_init - IFC_SEGMENTS));

    // INIT while FLUSH_BUSY: the flush completes, init never starts
    for (int segment = 0; segment < IFC_SEGMENTS; segment++) begin
      ifc_data[segment][31:0] ^= 32'h1;
      void'(write_line(8'(segment), {29'(segment), 11'd0}, ifc_data[segment]));
    end
    wait_all();
    slow_dram(1'b1);
    u_lite.wr(REG_IRQ_STATUS, DONES);
    note($sformatf("FLUSH %0d", cycle));
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_FLUSH_LSB));
    ifc_refused("FLUSH started", 1'b0);
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_INIT_LSB));
    ifc_expect_status("INIT while FLUSH_BUSY", BUSY,
                      (1 << STATUS_INIT_DONE_LSB) | (1 << STATUS_FLUSH_BUSY_LSB));
    ifc_refused("INIT while FLUSH_BUSY", 1'b1);
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_FLUSH_LSB));
    ifc_expect_status("FLUSH while FLUSH_BUSY", BUSY,
                      (1 << STATUS_INIT_DONE_LSB) | (1 << STATUS_FLUSH_BUSY_LSB));
    ifc_refused("FLUSH while FLUSH_BUSY", 1'b1);
    ifc_wait_irq("INIT while FLUSH_BUSY", IRQ_STATUS_FLUSH_DONE_LSB);
    note($sformatf("FLUSHDONE %0d", cycle));
    slow_dram(1'b0);
    ifc_expect_status("after the flush", BUSY, 1 << STATUS_INIT_DONE_LSB);
    ifc_expect_irq("after the flush", DONES | IFC_REFUSED, '0);
    ifc_check("INIT while FLUSH_BUSY", 0, IFC_SEGMENTS, 1'b0);
    audit_chunks("INIT while FLUSH_BUSY", used);
    if (used != IFC_SEGMENTS)
      fail($sformatf("INIT while FLUSH_BUSY: %0d chunks held, expected %0d", used, IFC_SEGMENTS));

    // INIT while DEALLOC_BUSY: the deallocate completes, init never starts
    slow_dram(1'b1);
    u_lite.wr(REG_DEALLOC_FIRST, 0);
    u_lite.wr(REG_DEALLOC_COUNT, IFC_SEGMENTS / 2);
    note($sformatf("DEALLOCRANGE %0d %0d %0d", cycle, 0, IFC_SEGMENTS / 2));
    note($sformatf("DEALLOC %0d", cycle));
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_DEALLOC_LSB));
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_INIT_LSB));
    ifc_expect_status("INIT while DEALLOC_BUSY", BUSY,
                      (1 << STATUS_INIT_DONE_LSB) | (1 << STATUS_DEALLOC_BUSY_LSB));
    ifc_refused("INIT while DEALLOC_BUSY", 1'b1);
    ifc_wait_irq("INIT while DEALLOC_BUSY", IRQ_STATUS_DEALLOC_DONE_LSB);
    note($sformatf("DEALLOCDONE %0d", cycle));
    slow_dram(1'b0);
    ifc_expect_status("after the deallocate", BUSY, 1 << STATUS_INIT_DONE_LSB);
    ifc_expect_irq("after the deallocate", DONES | IFC_REFUSED, '0);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != free_full + IFC_SEGMENTS / 2)
      fail($sformatf("INIT while DEALLOC_BUSY: FREE_CHUNKS %0d, expected %0d", value,
                     free_full + IFC_SEGMENTS / 2));
    ifc_check("INIT while DEALLOC_BUSY, range", 0, IFC_SEGMENTS / 2, 1'b1);
    ifc_check("INIT while DEALLOC_BUSY, kept", IFC_SEGMENTS / 2, IFC_SEGMENTS, 1'b0);

    // DEALLOC while DEALLOC_BUSY: a deallocate of 8 segments that are not
    // cached, whose descriptor reads keep it busy past the second write
    slow_dram(1'b1);
    u_lite.wr(REG_IRQ_STATUS, DONES);
    u_lite.wr(REG_DEALLOC_FIRST, IFC_SEGMENTS);
    u_lite.wr(REG_DEALLOC_COUNT, 8);
    note($sformatf("DEALLOCRANGE %0d %0d %0d", cycle, IFC_SEGMENTS, 8));
    note($sformatf("DEALLOC %0d", cycle));
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_DEALLOC_LSB));
    ifc_refused("DEALLOC started", 1'b0);
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_DEALLOC_LSB));
    ifc_expect_status("DEALLOC while DEALLOC_BUSY", BUSY,
                      (1 << STATUS_INIT_DONE_LSB) | (1 << STATUS_DEALLOC_BUSY_LSB));
    ifc_refused("DEALLOC while DEALLOC_BUSY", 1'b1);
    ifc_wait_irq("DEALLOC while DEALLOC_BUSY", IRQ_STATUS_DEALLOC_DONE_LSB);
    note($sformatf("DEALLOCDONE %0d", cycle));
    repeat (200) @(posedge clk);
    ifc_expect_status("after the long deallocate", BUSY, 1 << STATUS_INIT_DONE_LSB);
    ifc_expect_irq("after the long deallocate", DONES | IFC_REFUSED, '0);

    // FLUSH and DEALLOC while INIT_BUSY: init completes alone
    u_lite.wr(REG_IRQ_STATUS, DONES);
    note($sformatf("INIT %0d", cycle));
    set_ctrl(1 << CTRL_INIT_LSB);
    ifc_refused("INIT started", 1'b0);
    u_lite.wr(REG_DEALLOC_COUNT, IFC_SEGMENTS);
    u_lite.wr(REG_CTRL, 1 << CTRL_FLUSH_LSB);
    ifc_expect_status("FLUSH while INIT_BUSY", BUSY, 1 << STATUS_INIT_BUSY_LSB);
    ifc_refused("FLUSH while INIT_BUSY", 1'b1);
    u_lite.wr(REG_CTRL, 1 << CTRL_DEALLOC_LSB);
    ifc_expect_status("FLUSH and DEALLOC while INIT_BUSY", BUSY, 1 << STATUS_INIT_BUSY_LSB);
    ifc_refused("DEALLOC while INIT_BUSY", 1'b1);
    ifc_wait_irq("FLUSH and DEALLOC while INIT_BUSY", IRQ_STATUS_INIT_DONE_LSB);
    note($sformatf("INITDONE %0d", cycle));
    slow_dram(1'b0);
    repeat (200) @(posedge clk);
    ifc_expect_status("after init", BUSY, 1 << STATUS_INIT_DONE_LSB);
    ifc_expect_irq("after init", DONES | IFC_REFUSED, '0);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != free_init)
      fail($sformatf("after init: FREE_CHUNKS %0d, expected %0d", value, free_init));

    // INIT, FLUSH and DEALLOC in one write: init runs alone
    set_ctrl(1 << CTRL_ENABLE_LSB);
    ifc_fill();
    u_lite.wr(REG_IRQ_STATUS, DONES);
    note($sformatf("INIT %0d", cycle));
    read_reg(REG_IRQ_ENABLE, enable);
    u_lite.wr(REG_IRQ_ENABLE, IFC_REFUSED);
    set_ctrl((1 << CTRL_INIT_LSB) | (1 << CTRL_FLUSH_LSB) | (1 << CTRL_DEALLOC_LSB));
    ifc_expect_status("INIT with FLUSH and DEALLOC", BUSY, 1 << STATUS_INIT_BUSY_LSB);
    // Sticky and the interrupt's only source here: writes of the other bits
    // and of zero leave it set
    u_lite.wr(REG_IRQ_STATUS, ~(IFC_REFUSED | (1 << IRQ_STATUS_INIT_DONE_LSB)));
    u_lite.wr(REG_IRQ_STATUS, 32'h0);
    repeat (4) @(posedge clk);
    read_reg(REG_IRQ_STATUS, value);
    if (!value[IRQ_STATUS_CMD_REFUSED_LSB] || !irq)
      fail($sformatf("INIT with FLUSH and DEALLOC: CMD_REFUSED %0d, interrupt %0d, expected 1 and 1",
                     value[IRQ_STATUS_CMD_REFUSED_LSB], irq));
    ifc_refused("INIT with FLUSH and DEALLOC", 1'b1);
    repeat (4) @(posedge clk);
    if (irq) fail("INIT with FLUSH and DEALLOC: interrupt line set after CMD_REFUSED was cleared");
    u_lite.wr(REG_IRQ_ENABLE, enable);
    ifc_wait_irq("INIT with FLUSH and DEALLOC", IRQ_STATUS_INIT_DONE_LSB);
    note($sformatf("INITDONE %0d", cycle));
    repeat (200) @(posedge clk);
    ifc_expect_status("after the joint write", BUSY, 1 << STATUS_INIT_DONE_LSB);
    ifc_expect_irq("after the joint write", DONES | IFC_REFUSED, '0);
    read_reg(REG_FREE_CHUNKS, value);
    if (value != free_init)
      fail($sformatf("after the joint write: FREE_CHUNKS %0d, expected %0d", value, free_init));
    set_ctrl(1 << CTRL_ENABLE_LSB);
    repeat (8) @(posedge clk);
    ifc_check("after the joint write", 0, IFC_SEGMENTS, 1'b1);

    // FLUSH and DEALLOC in one write, no command busy: both start
    u_lite.wr(REG_IRQ_STATUS, DONES);
    u_lite.wr(REG_DEALLOC_FIRST, 0);
    u_lite.wr(REG_DEALLOC_COUNT, IFC_SEGMENTS / 2);
    note($sformatf("DEALLOCRANGE %0d %0d %0d", cycle, 0, IFC_SEGMENTS / 2));
    note($sformatf("FLUSH %0d", cycle));
    note($sformatf("DEALLOC %0d", cycle));
    u_lite.wr(REG_CTRL, ctrl_shadow | (1 << CTRL_FLUSH_LSB) | (1 << CTRL_DEALLOC_LSB));
    ifc_refused("FLUSH and DEALLOC started", 1'b0);
    ifc_wait_irq("FLUSH and DEALLOC", IRQ_STATUS_FLUSH_DONE_LSB);
    note($sformatf("FLUSHDONE %0d", cycle));
    ifc_wait_irq("FLUSH and DEALLOC", IRQ_STATUS_DEALLOC_DONE_LSB);
    note($sformatf("DEALLOCDONE %0d", cycle));
    ifc_expect_status("after FLUSH and DEALLOC", BUSY, 1 << STATUS_INIT_DONE_LSB);
    ifc_expect_irq("after FLUSH and DEALLOC", DONES | IFC_REFUSED, '0);
  endtask
