// ============================================================================
// tb_burst_writer.sv : burst writer unit testbench
// ============================================================================

module tb_burst_writer;
  import mcc_pkg::*;

  localparam int TRACKERS  = 128;
  localparam int HSLOT_W   = $clog2(TRACKERS);
  localparam int WATCHDOG  = 200000;
  localparam int RANDOM_GROUPS = 400;
  localparam int RANDOM_MERGES = 150;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                   grp_valid;
  logic                   grp_ready;
  group_t                 grp;
  logic                   wbuf_re;
  logic [HSLOT_W-1:0]     wbuf_slot;
  logic [HOST_DATA_W-1:0] wbuf_data;
  logic [HOST_STRB_W-1:0] wbuf_strb;
  logic                   ds_valid;
  logic                   ds_ready;
  ds_req_t                ds_req;
  logic [DS_DATA_W-1:0]   ds_wdata;
  logic                   rsp_valid;
  ds_rsp_t                rsp;
  logic [DS_DATA_W-1:0]   rsp_data;
  logic                   land_valid;
  logic [HSLOT_W-1:0]     land_slot;
  logic [DS_DATA_W-1:0]   land_data;
  logic                   done_valid;
  logic                   done_ready;
  logic [SLOT_W-1:0]      done_slot;
  logic [1:0]             done_resp;
  logic                   brel_valid;
  logic [SLOT_W-1:0]      brel_slot;
  logic                   mark_valid;
  logic                   mark_ready;
  logic [SEG_W-1:0]       mark_seg;
  logic [SBURST_W-1:0]    mark_sburst;
  logic [GRANULES-1:0]    mark_gran;
  logic [BURST_ADDR_W-1:0] mark_burst;
  logic                   mark_done;
  logic                   mrg_pend_valid;
  logic [HSLOT_W-1:0]     mrg_pend_slot;
  logic                   mrg_take;
  logic                   rb_valid;
  logic                   rb_ready;
  logic [HSLOT_W-1:0]     rb_slot;
  logic                   rb_data_valid;
  logic [HOST_DATA_W-1:0] rb_data;
  logic                   mrg_valid;
  logic                   mrg_ready;
  logic [HSLOT_W-1:0]     mrg_slot;
  logic [HOST_DATA_W-1:0] mrg_data;

  mcc_burst_writer #(
    .TRACKERS (TRACKERS)
  ) u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_grp_valid      (grp_valid),
    .o_grp_ready      (grp_ready),
    .i_grp            (grp),
    .o_wbuf_re        (wbuf_re),
    .o_wbuf_slot      (wbuf_slot),
    .i_wbuf_data      (wbuf_data),
    .i_wbuf_strb      (wbuf_strb),
    .o_ds_valid       (ds_valid),
    .i_ds_ready       (ds_ready),
    .o_ds_req         (ds_req),
    .o_ds_wdata       (ds_wdata),
    .i_rsp_valid      (rsp_valid),
    .i_rsp            (rsp),
    .i_rsp_data       (rsp_data),
    .o_land_valid     (land_valid),
    .o_land_slot      (land_slot),
    .o_land_data      (land_data),
    .o_done_valid     (done_valid),
    .i_done_ready     (done_ready),
    .o_done_slot      (done_slot),
    .o_done_resp      (done_resp),
    .o_brel_valid     (brel_valid),
    .o_brel_slot      (brel_slot),
    .o_mark_valid     (mark_valid),
    .i_mark_ready     (mark_ready),
    .o_mark_seg       (mark_seg),
    .o_mark_sburst    (mark_sburst),
    .o_mark_gran      (mark_gran),
    .o_mark_burst     (mark_burst),
    .i_mark_done      (mark_done),
    .i_mrg_pend_valid (mrg_pend_valid),
    .i_mrg_pend_slot  (mrg_pend_slot),
    .o_mrg_take       (mrg_take),
    .o_rb_valid       (rb_valid),
    .i_rb_ready       (rb_ready),
    .o_rb_slot        (rb_slot),
    .i_rb_data_valid  (rb_data_valid),
    .i_rb_data        (rb_data),
    .o_mrg_valid      (mrg_valid),
    .i_mrg_ready      (mrg_ready),
    .o_mrg_slot       (mrg_slot),
    .o_mrg_data       (mrg_data)
  );

  // ==========================================================================
  // Checking state
  // ==========================================================================

  int errors = 0;
  int cycle  = 0;

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  function automatic logic [511:0] rand512();
    logic [511:0] v;
    for (int i = 0; i < 16; i++) begin
      v[32*i+:32] = $urandom;
    end
    return v;
  endfunction

  // Write buffer contents per slot
  logic [HOST_DATA_W-1:0] wbuf_mem  [TRACKERS];
  logic [HOST_STRB_W-1:0] wbuf_smem [TRACKERS];

  // DRAM contents and read fault injection per burst
  logic [DS_DATA_W-1:0] dram      [logic [BURST_ADDR_W-1:0]];
  logic [GRANULES-1:0]  dram_pois [logic [BURST_ADDR_W-1:0]];
  logic [GRANULES-1:0]  inj_uncorr  [logic [BURST_ADDR_W-1:0]];
  logic [GRANULES-1:0]  inj_poisoned[logic [BURST_ADDR_W-1:0]];
  logic                 inj_rd_err  [logic [BURST_ADDR_W-1:0]];
  logic                 inj_wr_err  [logic [BURST_ADDR_W-1:0]];

  // Expected outcome per burst in flight
  typedef struct {
    group_t              g;
    logic [511:0]        data;
    logic [GRANULES-1:0] keep;
    logic [GRANULES-1:0] poison;
    logic [GRANULES-1:0] member_mask;
    logic                read_seen;
    logic                write_seen;
    logic                b_seen;
    logic                released;
    int                  done_count;
    logic [1:0]          resp;
    logic [GRANULES-1:0] mark;
    logic                mark_seen;
    logic                mark_done;
  } expect_t;

  expect_t exp_q [logic [BURST_ADDR_W-1:0]];
  logic [BURST_ADDR_W-1:0] slot_burst [TRACKERS];
  logic                    slot_busy  [TRACKERS];
  logic [BURST_ADDR_W-1:0] leader_burst [logic [SLOT_W-1:0]];
  int groups_done  = 0;
  int groups_sent  = 0;
  int merges_sent  = 0;
  int merges_done  = 0;
  int rmw_reads    = 0;
  int poisoned_out = 0;
  int marks_done   = 0;
  int marks_owed   = 0;
  int marks_late   = 0;

  function automatic group_member_t member_of(input group_t g, input int m);
    return group_member_t'(g.member[m]);
  endfunction

  // Expected burst from the rules for a group: members from the write
  // buffer, other live granules from the read, the rest zero; live
  // neighbours that fail the read and granules of poisoned lines poisoned.
  function automatic void build_expect(input group_t g);
    expect_t             e;
    logic [GRANULES-1:0] bad;
    logic [511:0]        old;
    group_member_t       m;
    e.g           = g;
    if (g.seg != SEG_W'(g.burst) || g.sburst != g.burst[SBURST_W-1:0]) begin
      $fatal(1, "test group without its segment and burst");
    end
    e.member_mask = '0;
    e.data        = '0;
    for (int i = 0; i < g.count; i++) begin
      m = member_of(g, i);
      for (int k = 0; k < m.size; k++) begin
        e.member_mask[m.gran + k] = 1'b1;
        e.data[64*(m.gran+k)+:64] = wbuf_mem[m.slot[HSLOT_W-1:0]][64*k+:64];
      end
    end
    e.keep = (g.count == 0) ? 8'hFF : (e.member_mask | g.live);
    old = dram.exists(g.burst) ? dram[g.burst] : '0;
    bad = inj_rd_err[g.burst] ? 8'hFF : (inj_uncorr[g.burst] | inj_poisoned[g.burst]);
    if (!g.need_read) begin
      bad = '0;
    end
    for (int k = 0; k < GRANULES; k++) begin
      if (e.keep[k] && !e.member_mask[k]) begin
        e.data[64*k+:64] = old[64*k+:64];
      end
    end
    e.poison     = g.poison | (e.keep & ~e.member_mask & bad);
    e.mark       = bad & g.live & ~g.poison;
    e.mark_seen  = 1'b0;
    e.mark_done  = 1'b0;
    if (e.mark != '0) begin
      marks_owed++;
    end
    e.read_seen  = 1'b0;
    e.write_seen = 1'b0;
    e.b_seen     = 1'b0;
    e.released   = 1'b0;
    e.done_count = 0;
    e.resp       = inj_wr_err[g.burst] ? RESP_SLVERR : RESP_OKAY;
    exp_q[g.burst] = e;
    if (g.count == 0) begin
      leader_burst[SLOT_W'(TRACKERS + RSV_SCRUB)] = g.burst;
    end else begin
      leader_burst[member_of(g, 0).slot] = g.burst;
    end
  endfunction

  // ==========================================================================
  // Write buffer model
  // ==========================================================================

  always @(posedge clk) begin
    if (wbuf_re) begin
      wbuf_data <= wbuf_mem[wbuf_slot];
      wbuf_strb <= wbuf_smem[wbuf_slot];
    end else begin
      wbuf_data <= 'x;
      wbuf_strb <= 'x;
    end
  end

  // ==========================================================================
  // Downstream model: random ready, responses in any order
  // ==========================================================================

  typedef struct {
    ds_req_t      req;
    logic [511:0] wdata;
    int           due;
  } pend_t;

  pend_t ds_pend_q[$];
  int    ds_ready_pct = 70;

  always @(posedge clk) begin
    ds_ready <= rst_n && (($urandom % 100) < ds_ready_pct);
  end

  always @(posedge clk) begin
    int      idx;
    int      ready_list[$];
    pend_t   p;
    ds_rsp_t r;
    rsp_valid <= 1'b0;
    rsp       <= 'x;
    rsp_data  <= 'x;
    if (rst_n) begin
      if (ds_valid && ds_ready) begin
        p.req   = ds_req;
        p.wdata = ds_wdata;
        p.due   = cycle + 2 + ($urandom % 30);
        check_request(ds_req, ds_wdata);
        ds_pend_q.push_back(p);
      end
      ready_list.delete();
      foreach (ds_pend_q[i]) begin
        if (ds_pend_q[i].due <= cycle) begin
          ready_list.push_back(i);
        end
      end
      if (ready_list.size() != 0) begin
        idx = ready_list[$urandom % ready_list.size()];
        p   = ds_pend_q[idx];
        ds_pend_q.delete(idx);
        r           = '0;
        r.tag       = p.req.tag;
        r.write     = p.req.write;
        r.burst     = p.req.burst;
        if (p.req.write) begin
          r.bus_error          = inj_wr_err[p.req.burst];
          dram[p.req.burst]      = p.wdata;
          dram_pois[p.req.burst] = p.req.poison;
          rsp_data              <= 'x;
        end else begin
          r.bus_error = inj_rd_err[p.req.burst];
          r.uncorr    = inj_uncorr[p.req.burst];
          r.poisoned  = inj_poisoned[p.req.burst];
          rsp_data   <= r.bus_error ? rand512() : (dram.exists(p.req.burst) ? dram[p.req.burst] : '0);
        end
        rsp_valid <= 1'b1;
        rsp       <= r;
      end
    end
  end

  task automatic check_request(input ds_req_t q, input logic [511:0] wd);
    if (q.tag.kind != TAG_RMW) begin
      fail($sformatf("request tag kind %0d", q.tag.kind));
      return;
    end
    if (!exp_q.exists(q.burst)) begin
      fail($sformatf("request for burst %0h with no group", q.burst));
      return;
    end
    if (!q.write) begin
      rmw_reads++;
      if (!exp_q[q.burst].g.need_read || exp_q[q.burst].read_seen) begin
        fail($sformatf("unexpected read of burst %0h", q.burst));
      end
      exp_q[q.burst].read_seen = 1'b1;
      if (q.background != (exp_q[q.burst].g.count == 0)) begin
        fail($sformatf("read of burst %0h background class %0b", q.burst, q.background));
      end
      return;
    end
    if (exp_q[q.burst].g.need_read && !exp_q[q.burst].read_seen) begin
      fail($sformatf("burst %0h written before its read", q.burst));
    end
    if (exp_q[q.burst].write_seen) begin
      fail($sformatf("burst %0h written twice", q.burst));
    end
    exp_q[q.burst].write_seen = 1'b1;
    if (q.poison != exp_q[q.burst].poison) begin
      fail($sformatf("burst %0h poison %02h, expected %02h", q.burst, q.poison,
                     exp_q[q.burst].poison));
    end
    if (q.poison != '0) begin
      poisoned_out++;
    end
    for (int k = 0; k < GRANULES; k++) begin
      if (!exp_q[q.burst].poison[k] && wd[64*k+:64] !== exp_q[q.burst].data[64*k+:64]) begin
        fail($sformatf("burst %0h granule %0d data %016h, expected %016h", q.burst, k,
                       wd[64*k+:64], exp_q[q.burst].data[64*k+:64]));
      end
    end
    if (q.background != (exp_q[q.burst].g.count == 0)) begin
      fail($sformatf("burst %0h background class %0b", q.burst, q.background));
    end
  endtask

  // B arrival marks the group durable
  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp.write && exp_q.exists(rsp.burst)) begin
      exp_q[rsp.burst].b_seen = 1'b1;
    end
  end

  // ==========================================================================
  // Completions
  // ==========================================================================

  always @(posedge clk) begin
    done_ready <= rst_n && (($urandom % 100) < 75);
  end

  logic [BURST_ADDR_W-1:0] finished_q[$];

  always @(posedge clk) begin
    logic [BURST_ADDR_W-1:0] b;
    if (rst_n && done_valid && done_ready) begin
      if (!slot_busy[done_slot[HSLOT_W-1:0]]) begin
        fail($sformatf("done for idle slot %0d", done_slot));
      end else begin
        b = slot_burst[done_slot[HSLOT_W-1:0]];
        if (!exp_q[b].b_seen) begin
          fail($sformatf("done for slot %0d before the B of burst %0h", done_slot, b));
        end
        if (exp_q[b].mark != '0 && !exp_q[b].mark_done) begin
          fail($sformatf("done for slot %0d before the mark of burst %0h", done_slot, b));
        end
        if (done_resp != exp_q[b].resp) begin
          fail($sformatf("done for slot %0d resp %0d, expected %0d", done_slot, done_resp,
                         exp_q[b].resp));
        end
        if (exp_q[b].done_count == 0 && member_of(exp_q[b].g, 0).slot != done_slot) begin
          fail($sformatf("first done of burst %0h is not the leader's", b));
        end
        if (exp_q[b].done_count == 0 && !brel_valid) begin
          fail($sformatf("leader done of burst %0h without the release", b));
        end
        exp_q[b].done_count++;
        slot_busy[done_slot[HSLOT_W-1:0]] = 1'b0;
      end
    end
    if (rst_n && brel_valid) begin
      b = leader_burst.exists(brel_slot) ? leader_burst[brel_slot] : '1;
      if (!exp_q.exists(b)) begin
        fail($sformatf("release by slot %0d with no group", brel_slot));
      end else begin
        if (!exp_q[b].write_seen || !exp_q[b].b_seen) begin
          fail($sformatf("release of burst %0h before its B", b));
        end
        if (exp_q[b].released) begin
          fail($sformatf("burst %0h released twice", b));
        end
        if (exp_q[b].mark != '0 && !exp_q[b].mark_done) begin
          fail($sformatf("release of burst %0h before its mark is done", b));
        end
        if (exp_q[b].g.count != 0 && exp_q[b].done_count == 0) begin
          fail($sformatf("release of burst %0h before the leader's done", b));
        end
        exp_q[b].released = 1'b1;
        leader_burst.delete(brel_slot);
      end
    end
    if (rst_n && (done_valid && done_ready || brel_valid)) begin
      foreach (exp_q[k]) begin
        if (exp_q[k].released && exp_q[k].done_count == int'(exp_q[k].g.count)) begin
          finished_q.push_back(k);
        end
      end
      while (finished_q.size() != 0) begin
        exp_q.delete(finished_q.pop_front());
        groups_done++;
      end
    end
  end

  // ==========================================================================
  // Descriptor pipeline model for poison marks
  // ==========================================================================

  // Each group's segment and burst within it are taken from its burst
  // number, so a mark names its burst. Dones come in request order after
  // 1 to 12 cycles; ready can be held low for a stretch.
  logic [BURST_ADDR_W-1:0] mark_q[$];
  int                      mark_due[$];
  int                      mark_ready_pct = 70;

  function automatic logic [BURST_ADDR_W-1:0] burst_of_mark(input logic [SEG_W-1:0] seg,
                                                            input logic [SBURST_W-1:0] sburst);
    return BURST_ADDR_W'({seg[SEG_W-1:SBURST_W], sburst});
  endfunction

  always @(posedge clk) begin
    mark_ready <= rst_n && (($urandom % 100) < mark_ready_pct);
  end

  always @(posedge clk) begin
    logic [BURST_ADDR_W-1:0] b;
    mark_done <= 1'b0;
    if (rst_n) begin
      if (mark_valid && mark_ready) begin
        b = burst_of_mark(mark_seg, mark_sburst);
        if (!exp_q.exists(b)) begin
          fail($sformatf("mark of burst %0h with no group", b));
        end else begin
          if (exp_q[b].mark_seen) begin
            fail($sformatf("burst %0h marked twice", b));
          end
          if (mark_gran != exp_q[b].mark) begin
            fail($sformatf("burst %0h mark %02h, expected %02h", b, mark_gran, exp_q[b].mark));
          end
          if (mark_burst != b) begin
            fail($sformatf("burst %0h mark names burst %0h", b, mark_burst));
          end
          if (!exp_q[b].read_seen) begin
            fail($sformatf("burst %0h marked before its read", b));
          end
          if (exp_q[b].b_seen) begin
            marks_late++;
          end
          exp_q[b].mark_seen = 1'b1;
        end
        mark_q.push_back(b);
        mark_due.push_back(cycle + 1 + ($urandom % 12));
      end
      if (mark_q.size() != 0 && mark_due[0] <= cycle) begin
        b = mark_q.pop_front();
        void'(mark_due.pop_front());
        if (exp_q.exists(b)) begin
          exp_q[b].mark_done = 1'b1;
        end
        mark_done <= 1'b1;
        marks_done++;
      end
    end
  end

  // ==========================================================================
  // Group driver
  // ==========================================================================

  group_t grp_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
    end else begin
      if (grp_valid && grp_ready) begin
        void'(grp_q.pop_front());
        groups_sent++;
      end
      if (grp_q.size() != 0) begin
        grp_valid <= 1'b1;
        grp       <= grp_q[0];
      end else begin
        grp_valid <= 1'b0;
        grp       <= 'x;
      end
    end
  end

  // Builds a group over one burst. The burst is cut into lines of 1 to 8
  // granules with some holes; each line is a member, a live neighbour, a
  // poisoned neighbour or free.
  function automatic int free_slot();
    int s;
    do begin
      s = $urandom % TRACKERS;
    end while (slot_busy[s]);
    return s;
  endfunction

  task automatic make_group(input logic [BURST_ADDR_W-1:0] burst, input int member_pct,
                            input logic scrub, input logic fresh);
    group_t              g;
    group_member_t       m;
    int                  pos;
    int                  size;
    int                  kind;
    logic [511:0]        line;
    g        = '0;
    g.burst  = burst;
    g.seg    = SEG_W'(burst);
    g.sburst = burst[SBURST_W-1:0];
    g.age    = AGE_W'($urandom);
    pos     = 0;
    if (!fresh || scrub) begin
      dram[burst] = rand512();
    end
    while (pos < GRANULES) begin
      size = 1 + ($urandom % (GRANULES - pos));
      if (size > 5 && ($urandom % 2)) begin
        size = 1 + ($urandom % 3);
      end
      kind = $urandom % 100;
      if (scrub) begin
        if (kind < 50) begin
          g.live |= 8'((1 << size) - 1) << pos;
        end
      end else if (kind < member_pct && g.count < GROUP_MAX) begin
        m.slot = SLOT_W'(free_slot());
        m.gran = 3'(pos);
        m.size = GRAN_W'(size);
        line   = '0;
        for (int k = 0; k < size; k++) begin
          line[64*k+:64] = {$urandom, $urandom};
        end
        wbuf_mem[m.slot[HSLOT_W-1:0]]  = line;
        wbuf_smem[m.slot[HSLOT_W-1:0]] = '1;
        slot_busy[m.slot[HSLOT_W-1:0]]  = 1'b1;
        slot_burst[m.slot[HSLOT_W-1:0]] = burst;
        g.member[g.count] = m;
        g.count++;
      end else if (!fresh && kind < member_pct + 30) begin
        g.live |= 8'((1 << size) - 1) << pos;
        if (($urandom % 8) == 0) begin
          g.poison |= 8'((1 << size) - 1) << pos;
        end
      end
      pos += size + (($urandom % 4) == 0 ? 1 : 0);
    end
    if (scrub) begin
      g.need_read = 1'b1;
    end else begin
      if (g.count == 0) begin
        m.slot = SLOT_W'(free_slot());
        m.gran = 3'd7;
        m.size = 4'd1;
        g.live &= 8'h7F;
        g.poison &= 8'h7F;
        wbuf_mem[m.slot[HSLOT_W-1:0]]  = {448'd0, $urandom, $urandom};
        wbuf_smem[m.slot[HSLOT_W-1:0]] = '1;
        slot_busy[m.slot[HSLOT_W-1:0]]  = 1'b1;
        slot_burst[m.slot[HSLOT_W-1:0]] = burst;
        g.member[0] = m;
        g.count     = 1;
      end
      g.need_read = (g.live != '0);
    end
    if (scrub || g.need_read) begin
      inj_uncorr[burst]   = (($urandom % 4) == 0) ? 8'($urandom) : '0;
      inj_poisoned[burst] = (($urandom % 6) == 0) ? 8'($urandom) : '0;
      inj_rd_err[burst]   = (($urandom % 12) == 0);
    end else begin
      inj_uncorr[burst]   = '0;
      inj_poisoned[burst] = '0;
      inj_rd_err[burst]   = 1'b0;
    end
    inj_wr_err[burst] = (($urandom % 15) == 0);
    build_expect(g);
    grp_q.push_back(g);
  endtask

  // ==========================================================================
  // Partial-write merge models
  // ==========================================================================

  logic [HSLOT_W-1:0]     mrg_pend_q[$];
  logic [HOST_DATA_W-1:0] old_line [TRACKERS];
  logic [HSLOT_W-1:0]     rb_fifo[$];
  int                     rb_due[$];
  logic [HSLOT_W-1:0]     mrg_expect_q[$];

  assign mrg_pend_valid = (mrg_pend_q.size() != 0);
  assign mrg_pend_slot  = (mrg_pend_q.size() != 0) ? mrg_pend_q[0] : '0;

  always @(posedge clk) begin
    if (rst_n && mrg_take) begin
      if (mrg_pend_q.size() == 0) begin
        fail("merge take with nothing pending");
      end else begin
        mrg_expect_q.push_back(mrg_pend_q[0]);
        void'(mrg_pend_q.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    rb_ready  <= rst_n && (($urandom % 100) < 60);
    mrg_ready <= rst_n && (($urandom % 100) < 60);
  end

  // Read buffer answers in order, 0 to 3 cycles after the request
  always @(posedge clk) begin
    rb_data_valid <= 1'b0;
    rb_data       <= 'x;
    if (rst_n) begin
      if (rb_valid && rb_ready) begin
        rb_fifo.push_back(rb_slot);
        rb_due.push_back(cycle + ($urandom % 4));
      end
      if (rb_fifo.size() != 0 && rb_due[0] <= cycle) begin
        rb_data_valid <= 1'b1;
        rb_data       <= old_line[rb_fifo[0]];
        void'(rb_fifo.pop_front());
        void'(rb_due.pop_front());
      end
    end
  end

  // Landed bursts enter the read-side buffer model two cycles after their
  // response, with the first slot's index and the corrected data
  logic                   land_exp_v [3];
  logic [SLOT_W-1:0]      land_exp_slot [3];
  logic [DS_DATA_W-1:0]   land_exp_data [3];
  int                     lands = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) begin
        land_exp_v[i] = 1'b0;
      end
    end else begin
      land_exp_v[2]    = land_exp_v[1];
      land_exp_slot[2] = land_exp_slot[1];
      land_exp_data[2] = land_exp_data[1];
      land_exp_v[1]    = land_exp_v[0];
      land_exp_slot[1] = land_exp_slot[0];
      land_exp_data[1] = land_exp_data[0];
      land_exp_v[0]    = rsp_valid && !rsp.write && rsp.tag.kind == TAG_RMW;
      land_exp_slot[0] = rsp.tag.index;
      land_exp_data[0] = rsp_data;
      if (land_exp_v[2] && land_exp_slot[2] == SLOT_W'(TRACKERS + RSV_SCRUB)) begin
        if (land_valid) begin
          fail("scrub burst landed in the read-side buffer");
        end
      end else if (land_exp_v[2]) begin
        if (!land_valid || SLOT_W'(land_slot) != land_exp_slot[2]
            || land_data !== land_exp_data[2]) begin
          fail($sformatf("burst read by slot %0d not landed two cycles after its response",
                         land_exp_slot[2]));
        end
      end else if (land_valid) begin
        fail($sformatf("landed burst for slot %0d without a response", land_slot));
      end
      if (land_valid) begin
        if (!slot_busy[land_slot] || !leader_burst.exists(SLOT_W'(land_slot))) begin
          fail($sformatf("burst landed in slot %0d, which leads no group", land_slot));
        end
        old_line[land_slot] = land_data;
        lands++;
      end
    end
  end

  always @(posedge clk) begin
    logic [HOST_DATA_W-1:0] expect_line;
    logic [HSLOT_W-1:0]     s;
    if (rst_n && mrg_valid && mrg_ready) begin
      if (mrg_expect_q.size() == 0) begin
        fail("merged line with no merge taken");
      end else begin
        s = mrg_expect_q.pop_front();
        if (mrg_slot != s) begin
          fail($sformatf("merged slot %0d, expected %0d", mrg_slot, s));
        end
        for (int b = 0; b < HOST_STRB_W; b++) begin
          expect_line[8*b+:8] = wbuf_smem[s][b] ? wbuf_mem[s][8*b+:8] : old_line[s][8*b+:8];
        end
        if (mrg_data !== expect_line) begin
          fail($sformatf("merged data for slot %0d differs", s));
        end
        slot_busy[s] = 1'b0;
        merges_done++;
      end
    end
  end

  task automatic make_merge();
    int s;
    s = free_slot();
    slot_busy[s]   = 1'b1;
    slot_burst[s]  = '0;
    old_line[s]    = rand512();
    wbuf_mem[s]    = rand512();
    wbuf_smem[s]   = {$urandom, $urandom};
    if (($urandom % 5) == 0) begin
      wbuf_smem[s] = '0;
    end
    mrg_pend_q.push_back(HSLOT_W'(s));
    merges_sent++;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d groups of %0d done, %0d merges of %0d", groups_done, groups_sent,
             merges_done, merges_sent);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic wait_idle();
    while (grp_q.size() != 0 || exp_q.num() != 0 || mrg_pend_q.size() != 0
           || mrg_expect_q.size() != 0 || mark_q.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Bursts in flight are never reused before their release
  function automatic logic [BURST_ADDR_W-1:0] new_burst();
    logic [BURST_ADDR_W-1:0] b;
    do begin
      b = BURST_ADDR_W'($urandom % 4096);
    end while (exp_q.exists(b));
    return b;
  endfunction

  initial begin
    group_t g;
    group_member_t m;
    for (int s = 0; s < TRACKERS; s++) begin
      slot_busy[s] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Directed: two members filling a fresh burst, no read
    g = '0;
    g.burst = 31'h100;
    g.seg = SEG_W'(g.burst);
    g.sburst = g.burst[SBURST_W-1:0];
    g.count = 2;
    m.slot = 8'd3; m.gran = 3'd0; m.size = 4'd5; g.member[0] = m;
    m.slot = 8'd9; m.gran = 3'd5; m.size = 4'd3; g.member[1] = m;
    wbuf_mem[3] = {192'd0, 64'h5555_0000_0000_0005, 64'h4444_0000_0000_0004,
                   64'h3333_0000_0000_0003, 64'h2222_0000_0000_0002, 64'h1111_0000_0000_0001};
    wbuf_mem[9] = {320'd0, 64'h8888_0000_0000_0008, 64'h7777_0000_0000_0007,
                   64'h6666_0000_0000_0006};
    slot_busy[3] = 1'b1; slot_burst[3] = g.burst;
    slot_busy[9] = 1'b1; slot_burst[9] = g.burst;
    inj_uncorr[g.burst] = '0; inj_poisoned[g.burst] = '0; inj_rd_err[g.burst] = 1'b0;
    inj_wr_err[g.burst] = 1'b0;
    build_expect(g);
    grp_q.push_back(g);
    wait_idle();
    if (dram[31'h100] !== {64'h8888_0000_0000_0008, 64'h7777_0000_0000_0007,
                           64'h6666_0000_0000_0006, 64'h5555_0000_0000_0005,
                           64'h4444_0000_0000_0004, 64'h3333_0000_0000_0003,
                           64'h2222_0000_0000_0002, 64'h1111_0000_0000_0001}) begin
      fail("directed full burst differs");
    end

    // Directed: one member beside an uncorrectable live neighbour, read needed
    g = '0;
    g.burst = 31'h200;
    g.seg = SEG_W'(g.burst);
    g.sburst = g.burst[SBURST_W-1:0];
    g.count = 1;
    m.slot = 8'd4; m.gran = 3'd2; m.size = 4'd2; g.member[0] = m;
    g.live = 8'b1100_0011;
    g.need_read = 1'b1;
    dram[g.burst] = rand512();
    wbuf_mem[4] = {384'd0, 64'hBBBB, 64'hAAAA};
    slot_busy[4] = 1'b1; slot_burst[4] = g.burst;
    inj_uncorr[g.burst] = 8'b0100_0000; inj_poisoned[g.burst] = 8'b0000_0100;
    inj_rd_err[g.burst] = 1'b0; inj_wr_err[g.burst] = 1'b0;
    build_expect(g);
    if (exp_q[g.burst].poison != 8'b0100_0000) begin
      fail("directed neighbour poison expectation");
    end
    grp_q.push_back(g);
    wait_idle();
    if (dram_pois[31'h200] != 8'b0100_0000) begin
      fail("neighbour granule 6 not written poisoned");
    end
    if (dram[31'h200][255:128] != {64'hBBBB, 64'hAAAA}) begin
      fail("member granules 2 and 3 differ");
    end
    if (dram[31'h200][383:256] != 128'd0) begin
      fail("free granules 4 and 5 not zero");
    end

    // Directed: the mark is held back past the B, so the burst waits for it
    g = '0;
    g.burst = 31'h280;
    g.seg = SEG_W'(g.burst);
    g.sburst = g.burst[SBURST_W-1:0];
    g.count = 2;
    m.slot = 8'd6; m.gran = 3'd0; m.size = 4'd2; g.member[0] = m;
    m.slot = 8'd7; m.gran = 3'd5; m.size = 4'd1; g.member[1] = m;
    g.live = 8'b1101_1100;
    g.poison = 8'b1000_0000;
    g.need_read = 1'b1;
    dram[g.burst] = rand512();
    wbuf_mem[6] = {384'd0, 64'hD2, 64'hD1};
    wbuf_mem[7] = {448'd0, 64'hD3};
    slot_busy[6] = 1'b1; slot_burst[6] = g.burst;
    slot_busy[7] = 1'b1; slot_burst[7] = g.burst;
    inj_uncorr[g.burst] = 8'b1001_0000; inj_poisoned[g.burst] = 8'b0000_1000;
    inj_rd_err[g.burst] = 1'b0; inj_wr_err[g.burst] = 1'b0;
    build_expect(g);
    if (exp_q[g.burst].mark != 8'b0001_1000) begin
      fail("directed mark expectation");
    end
    mark_ready_pct = 0;
    grp_q.push_back(g);
    while (!exp_q[31'h280].b_seen) begin
      @(posedge clk);
    end
    repeat (200) begin
      @(posedge clk);
      if (brel_valid || done_valid) begin
        fail("burst 280 completed while its mark waited for the descriptor pipeline");
      end
    end
    if (!mark_valid || mark_gran != 8'b0001_1000 || mark_sburst != 5'h00
        || mark_seg != SEG_W'(31'h280)) begin
      fail("mark request for burst 280 not offered as expected");
    end
    mark_ready_pct = 70;
    wait_idle();
    if (marks_late == 0) begin
      fail("held mark was not counted late");
    end

    // Directed: scrub rewrite with one uncorrectable granule
    g = '0;
    g.burst = 31'h300;
    g.seg = SEG_W'(g.burst);
    g.sburst = g.burst[SBURST_W-1:0];
    g.count = 0;
    g.need_read = 1'b1;
    g.live = 8'h3F;
    dram[g.burst] = rand512();
    inj_uncorr[g.burst] = 8'b0000_1000; inj_poisoned[g.burst] = '0;
    inj_rd_err[g.burst] = 1'b0; inj_wr_err[g.burst] = 1'b0;
    build_expect(g);
    grp_q.push_back(g);
    wait_idle();
    if (dram_pois[31'h300] != 8'b0000_1000) begin
      fail("scrub rewrite poison differs");
    end

    // Directed: read bus error poisons every live neighbour, write error gives SLVERR
    g = '0;
    g.burst = 31'h400;
    g.seg = SEG_W'(g.burst);
    g.sburst = g.burst[SBURST_W-1:0];
    g.count = 1;
    m.slot = 8'd5; m.gran = 3'd0; m.size = 4'd1; g.member[0] = m;
    g.live = 8'b0011_0110;
    g.poison = 8'b0000_0000;
    g.need_read = 1'b1;
    dram[g.burst] = rand512();
    wbuf_mem[5] = {448'd0, 64'hCAFE};
    slot_busy[5] = 1'b1; slot_burst[5] = g.burst;
    inj_uncorr[g.burst] = '0; inj_poisoned[g.burst] = '0;
    inj_rd_err[g.burst] = 1'b1; inj_wr_err[g.burst] = 1'b1;
    build_expect(g);
    grp_q.push_back(g);
    wait_idle();
    if (dram_pois[31'h400] != 8'b0011_0110) begin
      fail("read bus error did not poison the live neighbours");
    end

    // Directed: partial merges
    repeat (6) make_merge();
    wait_idle();

    // Random: groups, scrub rewrites and merges together
    for (int n = 0; n < RANDOM_GROUPS; n++) begin
      while (exp_q.num() > 24 || mrg_pend_q.size() > 8) begin
        @(posedge clk);
      end
      make_group(new_burst(), 40 + ($urandom % 50),
                 ($urandom % 10) == 0 && !leader_burst.exists(SLOT_W'(TRACKERS + RSV_SCRUB)),
                 ($urandom % 3) == 0);
      if (n < RANDOM_MERGES) begin
        make_merge();
      end
      if (($urandom % 3) == 0) begin
        ds_ready_pct   = 20 + ($urandom % 80);
        mark_ready_pct = 10 + ($urandom % 90);
      end
      repeat ($urandom % 3) @(posedge clk);
    end
    wait_idle();
    repeat (20) @(posedge clk);

    $display("cycles %0d, groups %0d, RMW reads %0d, poisoned bursts %0d, merges %0d", cycle, groups_done,
             rmw_reads, poisoned_out, merges_done);
    $display("marks %0d, of which %0d accepted after the B", marks_done, marks_late);
    $display("bursts landed in the read-side buffer %0d", lands);
    if (lands == 0) begin
      fail("no burst landed in the read-side buffer");
    end
    if (groups_done != groups_sent || merges_done != merges_sent) begin
      fail("lost groups or merges");
    end
    if (marks_done != marks_owed || marks_done < 20) begin
      fail($sformatf("%0d marks done, %0d owed", marks_done, marks_owed));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
