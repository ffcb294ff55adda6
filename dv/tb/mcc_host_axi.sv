// ============================================================================
// mcc_host_axi.sv : AXI4 host model and response-order scoreboard
// ============================================================================

module mcc_host_axi
  import mcc_tb_pkg::*;
(
  input  logic         i_clk,
  input  logic         i_rst_n,

  output logic         o_awvalid,
  input  logic         i_awready,
  output logic [7:0]   o_awid,
  output logic [39:0]  o_awaddr,
  output logic [7:0]   o_awlen,
  output logic [2:0]   o_awsize,
  output logic [1:0]   o_awburst,
  output logic         o_wvalid,
  input  logic         i_wready,
  output logic [511:0] o_wdata,
  output logic [63:0]  o_wstrb,
  output logic         o_wlast,
  input  logic         i_bvalid,
  output logic         o_bready,
  input  logic [7:0]   i_bid,
  input  logic [1:0]   i_bresp,
  output logic         o_arvalid,
  input  logic         i_arready,
  output logic [7:0]   o_arid,
  output logic [39:0]  o_araddr,
  output logic [7:0]   o_arlen,
  output logic [2:0]   o_arsize,
  output logic [1:0]   o_arburst,
  input  logic         i_rvalid,
  output logic         o_rready,
  input  logic [7:0]   i_rid,
  input  logic [511:0] i_rdata,
  input  logic [1:0]   i_rresp,
  input  logic         i_rlast
);

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned aw_gap_pct   = 0;
  int unsigned w_gap_pct    = 0;
  int unsigned ar_gap_pct   = 0;
  int unsigned r_stall_pct  = 0;
  int unsigned b_stall_pct  = 0;
  int unsigned max_reads    = 1024;
  int unsigned max_writes   = 1024;

  // ==========================================================================
  // State
  // ==========================================================================

  mcc_axi_txn      aw_queue[$];
  mcc_axi_txn      w_queue[$];
  mcc_axi_txn      ar_queue[$];
  mcc_axi_txn      rd_open[256][$];
  mcc_axi_txn      wr_open[256][$];
  mcc_axi_txn      aw_current;
  mcc_axi_txn      ar_current;
  mcc_axi_txn      w_current;

  int unsigned     txn_count;
  int unsigned     reads_out;
  int unsigned     writes_out;
  int unsigned     beats_r;
  int unsigned     beats_w;
  longint unsigned last_progress;
  bit              line_open;
  bit [7:0]        line_id;
  int              w_beat;

  // ==========================================================================
  // Test interface
  // ==========================================================================

  function automatic mcc_axi_txn write(bit [7:0] id, bit [39:0] addr, bit [7:0] len,
                                       bit [2:0] size, bit [1:0] burst,
                                       bit [511:0] data[$], bit [63:0] strb[$]);
    mcc_axi_txn txn = new(1'b1, id, addr, len, size, burst);
    txn.number   = txn_count++;
    txn.data     = data;
    txn.strb     = strb;
    txn.t_queued = cycle;
    if (data.size() != len + 1 || strb.size() != len + 1)
      fail($sformatf("write %0d built with %0d beats for len %0d", txn.number, data.size(), len));
    // an idle host starts the no-progress watchdog afresh
    if (outstanding() == 0 && w_queue.size() == 0) last_progress = cycle;
    aw_queue.push_back(txn);
    w_queue.push_back(txn);
    return txn;
  endfunction

  function automatic mcc_axi_txn read(bit [7:0] id, bit [39:0] addr, bit [7:0] len,
                                      bit [2:0] size, bit [1:0] burst);
    mcc_axi_txn txn = new(1'b0, id, addr, len, size, burst);
    txn.number   = txn_count++;
    txn.t_queued = cycle;
    // an idle host starts the no-progress watchdog afresh
    if (outstanding() == 0 && w_queue.size() == 0) last_progress = cycle;
    ar_queue.push_back(txn);
    return txn;
  endfunction

  function automatic int unsigned outstanding();
    return aw_queue.size() + ar_queue.size() + reads_out + writes_out
           + (aw_current != null) + (ar_current != null);
  endfunction

  task automatic wait_txn(mcc_axi_txn txn);
    while (!txn.done) @(posedge i_clk);
  endtask

  task automatic wait_idle();
    while (outstanding() != 0 || w_queue.size() != 0) @(posedge i_clk);
  endtask

  // Drop everything in flight; the block's reset loses it
  function automatic void drop_all();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    for (int id = 0; id < 256; id++) begin
      rd_open[id].delete();
      wr_open[id].delete();
    end
    aw_current = null;
    ar_current = null;
    w_current  = null;
    reads_out  = 0;
    writes_out = 0;
    line_open  = 1'b0;
    w_beat     = 0;
  endfunction

  function automatic bit draw(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ==========================================================================
  // Write address channel
  // ==========================================================================

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awvalid <= 1'b0;
    end else begin
      if (o_awvalid && i_awready) begin
        aw_current.t_addr    = cycle;
        aw_current.addr_done = 1'b1;
        wr_open[aw_current.id].push_back(aw_current);
        writes_out++;
        last_progress = cycle;
        note($sformatf("AW %0d %0d %02x %010x %0d %0d %0d", aw_current.number, cycle,
                       aw_current.id, aw_current.addr, aw_current.len, aw_current.size,
                       aw_current.burst));
        aw_current = null;
        o_awvalid <= 1'b0;
      end
      if (aw_current == null && aw_queue.size() != 0 && writes_out < max_writes
          && !draw(aw_gap_pct)) begin
        aw_current = aw_queue.pop_front();
        o_awvalid <= 1'b1;
        o_awid    <= aw_current.id;
        o_awaddr  <= aw_current.addr;
        o_awlen   <= aw_current.len;
        o_awsize  <= aw_current.size;
        o_awburst <= aw_current.burst;
      end
    end
  end

  // ==========================================================================
  // Write data channel
  // ==========================================================================

  // W beats follow AW order and may lead their AW, as AXI4 allows.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wvalid <= 1'b0;
    end else begin
      if (o_wvalid && i_wready) begin
        note($sformatf("W %0d %0d %0d %016x %s", w_current.number, w_beat, cycle,
                       w_current.strb[w_beat], hex512(w_current.data[w_beat])));
        w_current.w_sent++;
        beats_w++;
        last_progress = cycle;
        if (o_wlast) begin
          void'(w_queue.pop_front());
          w_current = null;
          w_beat    = 0;
        end else begin
          w_beat++;
        end
        o_wvalid <= 1'b0;
      end
      if (w_current == null && w_queue.size() != 0) w_current = w_queue[0];
      if (w_current != null && (!o_wvalid || i_wready) && !draw(w_gap_pct)) begin
        o_wvalid <= 1'b1;
        o_wdata  <= w_current.data[w_beat];
        o_wstrb  <= w_current.strb[w_beat];
        o_wlast  <= (w_beat == w_current.len);
      end
    end
  end

  // ==========================================================================
  // Write response channel
  // ==========================================================================

  always @(posedge i_clk) begin
    mcc_axi_txn txn;
    if (!i_rst_n) begin
      o_bready <= 1'b0;
    end else begin
      if (i_bvalid && o_bready) begin
        last_progress = cycle;
        if (wr_open[i_bid].size() == 0) begin
          fail($sformatf("B on ID %02x with no write outstanding", i_bid));
        end else begin
          txn = wr_open[i_bid].pop_front();
          if (txn.w_sent != txn.len + 1)
            fail($sformatf("B for write %0d after %0d of %0d W beats", txn.number, txn.w_sent,
                           txn.len + 1));
          txn.resp.push_back(i_bresp);
          txn.t_done = cycle;
          txn.done   = 1'b1;
          writes_out--;
          note($sformatf("B %0d %0d %0d", txn.number, cycle, i_bresp));
        end
      end
      o_bready <= !draw(b_stall_pct);
    end
  end

  // ==========================================================================
  // Read address channel
  // ==========================================================================

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arvalid <= 1'b0;
    end else begin
      if (o_arvalid && i_arready) begin
        ar_current.t_addr    = cycle;
        ar_current.addr_done = 1'b1;
        rd_open[ar_current.id].push_back(ar_current);
        reads_out++;
        last_progress = cycle;
        note($sformatf("AR %0d %0d %02x %010x %0d %0d %0d", ar_current.number, cycle,
                       ar_current.id, ar_current.addr, ar_current.len, ar_current.size,
                       ar_current.burst));
        ar_current = null;
        o_arvalid <= 1'b0;
      end
      if (ar_current == null && ar_queue.size() != 0 && reads_out < max_reads
          && !draw(ar_gap_pct)) begin
        ar_current = ar_queue.pop_front();
        o_arvalid <= 1'b1;
        o_arid    <= ar_current.id;
        o_araddr  <= ar_current.addr;
        o_arlen   <= ar_current.len;
        o_arsize  <= ar_current.size;
        o_arburst <= ar_current.burst;
      end
    end
  end

  // ==========================================================================
  // Read data channel
  // ==========================================================================

  // Beats of one line must be contiguous on the bus; IDs interleave only between lines.
  function automatic bit line_ends(mcc_axi_txn txn, int beat);
    if (beat == txn.len) return 1'b1;
    if (txn.burst == BURST_FIXED) return 1'b0;
    return (txn.beat_addr(beat) >> 6) != (txn.beat_addr(beat + 1) >> 6);
  endfunction

  always @(posedge i_clk) begin
    mcc_axi_txn txn;
    int         beat;
    if (!i_rst_n) begin
      o_rready <= 1'b0;
    end else begin
      if (i_rvalid && o_rready) begin
        last_progress = cycle;
        beats_r++;
        if (rd_open[i_rid].size() == 0) begin
          fail($sformatf("R on ID %02x with no read outstanding", i_rid));
        end else begin
          txn  = rd_open[i_rid][0];
          beat = txn.data.size();
          if (line_open && line_id != i_rid)
            fail($sformatf("R beat of ID %02x inside a line of ID %02x", i_rid, line_id));
          if (beat == 0) txn.t_first = cycle;
          txn.data.push_back(i_rdata);
          txn.resp.push_back(i_rresp);
          note($sformatf("R %0d %0d %0d %0d %s", txn.number, beat, cycle, i_rresp,
                         hex512(i_rdata)));
          if (i_rlast != (beat == txn.len))
            fail($sformatf("read %0d beat %0d of %0d has RLAST %0d", txn.number, beat,
                           txn.len + 1, i_rlast));
          line_open = !line_ends(txn, beat);
          line_id   = i_rid;
          if (beat == txn.len) begin
            void'(rd_open[i_rid].pop_front());
            txn.t_done = cycle;
            txn.done   = 1'b1;
            reads_out--;
          end
        end
      end
      o_rready <= !draw(r_stall_pct);
    end
  end

endmodule
