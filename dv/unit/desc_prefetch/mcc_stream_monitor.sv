// ============================================================================
// mcc_stream_monitor.sv : per-stream demand misses of the stream test
// ============================================================================

// Runs as a second top beside tb_top with +test=perf_streams. Each stream owns
// one eighth of the segments, and counting starts at the statistics clear, as
// the test's own figure does. With +trace_stream=N the probe history of every
// segment of stream N that missed is printed.
module mcc_stream_monitor;
  import mcc_pkg::*;

  localparam int SEGMENTS = 32768;
  localparam int STREAMS  = 8;
  localparam int STRIDES [STREAMS] = '{1, 2, 3, 5, 7, 11, 13, 16};

  bit counting = 1'b0;
  int line_misses [STREAMS];
  int seg_misses  [STREAMS];
  int late        [STREAMS];
  int touched     [STREAMS];
  bit seen        [int];
  bit missed      [int];
  int trace_stream = -1;
  string history  [int];

  initial void'($value$plusargs("trace_stream=%d", trace_stream));

  function automatic void note(input int segment, input string text);
    if (stream_of(SEG_W'(segment)) == trace_stream) begin
      history[segment] = {history.exists(segment) ? history[segment] : "",
                          $sformatf(" %0d:%s", mcc_tb_pkg::cycle, text)};
    end
  endfunction

  // Probe outcomes and evictions, before and after the statistics clear
  always @(posedge tb_top.clk) begin
    if (trace_stream >= 0) begin
      if (tb_top.u_dut.pf_valid && tb_top.u_dut.pf_ready) begin
        note(int'(tb_top.u_dut.pf_seg), "probe");
      end
      if (tb_top.u_dut.u_desc_cache.g_probe.u_probe.check_valid_r) begin
        note(int'(tb_top.u_dut.u_desc_cache.g_probe.u_probe.check_seg_r),
             tb_top.u_dut.u_desc_cache.g_probe.u_probe.tag_hit ? "cached"
             : tb_top.u_dut.u_desc_cache.g_probe.u_probe.alloc ? "entry"
             : tb_top.u_dut.u_desc_cache.mshr_probe_hit ? "busy-mshr"
             : tb_top.u_dut.u_desc_cache.wbq_probe_hit ? "busy-wbq"
             : tb_top.u_dut.u_desc_cache.probe_busy ? "busy"
             : "dropped");
      end
      if (tb_top.u_dut.u_desc_cache.fill_write) begin
        note(int'(tb_top.u_dut.u_desc_cache.fill_seg), "fill");
      end
      if ((tb_top.u_dut.u_desc_cache.miss || tb_top.u_dut.u_desc_cache.promote)
          && tb_top.u_dut.u_desc_cache.b_valid_row[tb_top.u_dut.u_desc_cache.victim]) begin
        note(int'({tb_top.u_dut.u_desc_cache.tag_rd[tb_top.u_dut.u_desc_cache.victim],
                   tb_top.u_dut.u_desc_cache.b_set}), "evicted");
      end
      if (tb_top.u_dut.demand_valid) begin
        note(int'(tb_top.u_dut.demand_seg), tb_top.u_dut.stat_miss ? "miss" : "hit");
        if (stream_of(tb_top.u_dut.demand_seg) == trace_stream && $test$plusargs("trace_table")) begin
          for (int e = 0; e < 16; e++) begin
            if (stream_of(tb_top.u_dut.g_prefetch.u_desc_prefetch.eff[e].last) == trace_stream) begin
              note(int'(tb_top.u_dut.demand_seg), $sformatf("[e%0d last %0d stride %0d conf %0d dist %0d ahead %0d next %0d]",
                   e, tb_top.u_dut.g_prefetch.u_desc_prefetch.eff[e].last,
                   tb_top.u_dut.g_prefetch.u_desc_prefetch.eff[e].stride,
                   tb_top.u_dut.g_prefetch.u_desc_prefetch.eff[e].confidence,
                   tb_top.u_dut.g_prefetch.u_desc_prefetch.eff[e].distance,
                   tb_top.u_dut.g_prefetch.u_desc_prefetch.eff[e].ahead,
                   tb_top.u_dut.g_prefetch.u_desc_prefetch.eff[e].last + SEG_W'(tb_top.u_dut.g_prefetch.u_desc_prefetch.eff[e].off)));
            end
          end
        end
      end
    end
  end

  function automatic int stream_of(input logic [SEG_W-1:0] segment);
    return int'(segment) / (SEGMENTS / STREAMS);
  endfunction

  always @(posedge tb_top.clk) begin
    int stream;
    if (tb_top.u_dut.u_regfile.stat_clear) begin
      counting = 1'b1;
      seen.delete();
      missed.delete();
      foreach (line_misses[s]) begin
        line_misses[s] = 0;
        seg_misses[s]  = 0;
        late[s]        = 0;
        touched[s]     = 0;
      end
    end else if (counting && tb_top.u_dut.demand_valid) begin
      stream = stream_of(tb_top.u_dut.demand_seg);
      if (stream < STREAMS) begin
        if (!seen.exists(int'(tb_top.u_dut.demand_seg))) begin
          seen[int'(tb_top.u_dut.demand_seg)] = 1'b1;
          touched[stream]++;
        end
        if (tb_top.u_dut.stat_miss) begin
          line_misses[stream]++;
          if (!missed.exists(int'(tb_top.u_dut.demand_seg))) begin
            missed[int'(tb_top.u_dut.demand_seg)] = 1'b1;
            seg_misses[stream]++;
          end
        end
        if (tb_top.u_dut.pf_late) begin
          late[stream]++;
        end
      end
    end
  end

  final begin
    if (counting) begin
      $display("stream monitor: stream stride touched line-misses segments-missed late rate");
      for (int s = 0; s < STREAMS; s++) begin
        $display("stream monitor: %6d %6d %7d %11d %15d %4d %5.2f%%", s, STRIDES[s], touched[s],
                 line_misses[s], seg_misses[s], late[s],
                 (touched[s] == 0) ? 0.0 : 100.0 * line_misses[s] / touched[s]);
      end
      foreach (history[segment]) begin
        if (missed.exists(segment)
            || ($test$plusargs("trace_table") && segment % (SEGMENTS / STREAMS) < 32 * STRIDES[trace_stream])) begin
          $display("stream monitor: segment %0d%s:%s", segment, missed.exists(segment) ? " missed" : "",
                   history[segment]);
        end
      end
    end
  end

endmodule
