// ============================================================================
// test_update_gap.svh : updates of one segment zero to four cycles apart
// ============================================================================

// Included in tb_desc_cache. The compare stage writes the entry state and the
// write buffer's RAM a cycle after an update, so the next lookups of the
// segment must see it through the forwarded copy, the write buffer bypass and
// the entry state's pending row. Every placement is checked against the model,
// the memory image after a flush against the model's descriptors, and each
// path must have been taken.

int gap_fwd       = 0;
int gap_wb_byp    = 0;
int gap_state_byp = 0;

always @(posedge clk) begin
  if (u_dut.b_valid_r && u_dut.fwd) begin
    gap_fwd <= gap_fwd + 1;
  end
  if (u_dut.b_valid_r && u_dut.b_wb_hit_r && u_dut.u_wbuf.look_byp_r) begin
    gap_wb_byp <= gap_wb_byp + 1;
  end
  if (u_dut.b_valid_r && (u_dut.u_state.pend_inwb_row != '0)) begin
    gap_state_byp <= gap_state_byp + 1;
  end
end

task automatic test_update_gap();
  int segs [4];
  int written;
  int line;

  segs = '{300, 301, 300 + 256, 301 + 256};
  model_stack_empty = 1'b0;
  stack_fill(64);
  req_gap_pct = 0;

  // Cache the segments, two pairs in two sets
  foreach (segs[i]) begin
    issue(OP_READ, segs[i], 0, 0);
  end
  wait_idle();

  // Writes of one segment with 0 to 4 idle cycles between them, each pair of
  // sets also written alternately, so the pending row serves another segment
  // of the same set
  line = 0;
  for (int gap = 0; gap <= 4; gap++) begin
    for (int k = 0; k < 6; k++) begin
      issue(OP_WRITE, segs[k % 2], line % 32, 1 + (k % 7));
      repeat (gap) @(posedge clk);
      issue(OP_WRITE, segs[2 + (k % 2)], line % 32, 1 + ((k + 3) % 7));
      repeat (gap) @(posedge clk);
      issue(OP_READ, segs[k % 2], line % 32, 0);
      line++;
    end
    wait_idle();
  end

  // Growing writes of one line back to back, then zero writes that empty it
  for (int k = 1; k <= 7; k++) begin
    issue(OP_WRITE, segs[0], 5, k);
  end
  for (int gap = 0; gap <= 2; gap++) begin
    issue(OP_WRITE, segs[1], 6, 0);
    repeat (gap) @(posedge clk);
    issue(OP_WRITE, segs[1], 7, 7);
    repeat (gap) @(posedge clk);
  end
  wait_idle();

  do_flush(written);
  check_model_mem();
  `CHECK(written > 0, "flush wrote back nothing")
  `CHECK(gap_fwd > 0, "no lookup took the forwarded copy")
  `CHECK(gap_wb_byp > 0, "no lookup took the write buffer's bypass")
  `CHECK(gap_state_byp > 0, "no lookup met a pending in-write-buffer bit")
  $display("update gap: %0d forwarded, %0d write buffer bypasses, %0d pending state rows, %0d written back",
           gap_fwd, gap_wb_byp, gap_state_byp, written);
endtask
