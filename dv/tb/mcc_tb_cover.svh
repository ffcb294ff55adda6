// ============================================================================
// mcc_tb_cover.svh : cover points of the test plan
// ============================================================================

  localparam int DECODE_CLEAN         = 0;
  localparam int DECODE_CORRECTED     = 1;
  localparam int DECODE_UNCORRECTABLE = 2;
  localparam int DECODE_POISONED      = 3;
  localparam int DECODE_MISCORRECTED  = 4;
  localparam int DECODE_BUS_ERROR     = 5;

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  covergroup cover_burst with function sample(bit [1:0] kind, bit [2:0] size, int beats);
    burst_type: coverpoint kind {
      bins fixed = {BURST_FIXED};
      bins incr  = {BURST_INCR};
      bins wrap  = {BURST_WRAP};
    }
    burst_size: coverpoint size {
      bins bytes_1  = {3'd0};
      bins bytes_2  = {3'd1};
      bins bytes_4  = {3'd2};
      bins bytes_8  = {3'd3};
      bins bytes_16 = {3'd4};
      bins bytes_32 = {3'd5};
      bins bytes_64 = {3'd6};
    }
    type_x_size: cross burst_type, burst_size;
    burst_length: coverpoint beats {
      bins beats_1      = {1};
      bins beats_2      = {2};
      bins beats_4      = {4};
      bins beats_8      = {8};
      bins beats_16     = {16};
      bins beats_17_64  = {[17:64]};
      bins beats_256    = {256};
    }
  endgroup

  covergroup cover_strobes with function sample(bit [63:0] strobes);
    beat_strobes: coverpoint strobes {
      bins full    = {64'hffff_ffff_ffff_ffff};
      bins empty   = {64'h0};
      bins partial = {[64'h1:64'hffff_ffff_ffff_fffe]};
    }
  endgroup

  covergroup cover_response with function sample(bit write, bit [1:0] resp);
    read_response: coverpoint resp iff (!write) {
      bins okay   = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
    write_response: coverpoint resp iff (write) {
      bins okay   = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
  endgroup

  covergroup cover_traffic with function sample(int reads, bit overlap);
    outstanding_reads: coverpoint reads {
      bins one      = {1};
      bins few      = {[2:31]};
      bins many     = {[32:127]};
      bins full     = {[128:$]};
    }
    read_write_overlap: coverpoint overlap {
      bins same_line = {1'b1};
    }
  endgroup

  covergroup cover_command with function sample(int command, bit busy);
    command: coverpoint command {
      bins init    = {0};
      bins flush   = {1};
      bins dealloc = {2};
      bins reset   = {3};
    }
    traffic: coverpoint busy {
      bins idle = {1'b0};
      bins busy = {1'b1};
    }
    command_x_traffic: cross command, traffic;
  endgroup

  covergroup cover_refresh with function sample(bit accepted);
    refresh: coverpoint accepted {
      bins accepted = {1'b1};
    }
  endgroup

  // Bins that need the reference encoder and codec come from the model's file.
  covergroup cover_model with function sample(int encoding, int decode, int pattern, int device);
    encoding_written: coverpoint encoding {
      bins code[] = {[0:7]};
    }
    decode_result: coverpoint decode {
      bins clean         = {DECODE_CLEAN};
      bins corrected     = {DECODE_CORRECTED};
      bins uncorrectable = {DECODE_UNCORRECTABLE};
      bins poisoned      = {DECODE_POISONED};
      bins miscorrected  = {DECODE_MISCORRECTED};
      bins bus_error     = {DECODE_BUS_ERROR};
    }
    fault_pattern: coverpoint pattern {
      bins whole_device = {0};
      bins single_dq    = {1};
      bins single_beat  = {2};
    }
    fault_device: coverpoint device {
      bins device[] = {[0:9]};
    }
    pattern_x_device: cross fault_pattern, fault_device;
  endgroup

  cover_burst    burst_cover    = new();
  cover_strobes  strobes_cover  = new();
  cover_response response_cover = new();
  cover_traffic  traffic_cover  = new();
  cover_command  command_cover  = new();
  cover_refresh  refresh_cover  = new();
  cover_model    model_cover    = new();

  // ==========================================================================
  // Sampling at the ports
  // ==========================================================================

  typedef struct {
    bit [7:0]  id;
    bit [39:0] first;
    bit [39:0] last;
  } cover_span_t;

  cover_span_t cover_reads[$];
  cover_span_t cover_writes[$];
  int          cover_reads_out;
  bit [11:0]   cover_lite_addr;
  bit          cover_reset_busy;

  // Line range of a burst, the whole wrap container for WRAP
  function automatic cover_span_t cover_span(bit [7:0] id, bit [39:0] addr, bit [7:0] len,
                                             bit [2:0] size, bit [1:0] kind);
    cover_span_t span;
    bit [39:0]   bytes = 40'(len + 1) << size;
    span.id = id;
    case (kind)
      BURST_FIXED: begin
        span.first = addr;
        span.last  = addr;
      end
      BURST_WRAP: begin
        span.first = addr & ~(bytes - 1);
        span.last  = span.first + bytes - 1;
      end
      default: begin
        span.first = addr;
        span.last  = addr + bytes - 1;
      end
    endcase
    span.first[5:0] = '0;
    span.last[5:0]  = '0;
    return span;
  endfunction

  function automatic bit cover_meets(cover_span_t span, cover_span_t open[$]);
    foreach (open[i])
      if (open[i].first <= span.last && span.first <= open[i].last) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void cover_close(ref cover_span_t open[$], input bit [7:0] id);
    foreach (open[i])
      if (open[i].id == id) begin
        open.delete(i);
        return;
      end
  endfunction

  always @(posedge clk) begin
    cover_span_t span;
    int          reads_next;
    if (!rst_n) begin
      cover_reads.delete();
      cover_writes.delete();
      cover_reads_out = 0;
    end else begin
      reads_next = cover_reads_out;
      if (host_rvalid && host_rready && host_rlast) begin
        cover_close(cover_reads, host_rid);
        reads_next--;
      end
      if (host_bvalid && host_bready) begin
        cover_close(cover_writes, host_bid);
        response_cover.sample(1'b1, host_bresp);
      end
      if (host_rvalid && host_rready) response_cover.sample(1'b0, host_rresp);
      if (host_arvalid && host_arready) begin
        span = cover_span(host_arid, host_araddr, host_arlen, host_arsize, host_arburst);
        reads_next++;
        burst_cover.sample(host_arburst, host_arsize, int'(host_arlen) + 1);
        traffic_cover.sample(reads_next, cover_meets(span, cover_writes));
        cover_reads.push_back(span);
      end
      if (host_awvalid && host_awready) begin
        span = cover_span(host_awid, host_awaddr, host_awlen, host_awsize, host_awburst);
        burst_cover.sample(host_awburst, host_awsize, int'(host_awlen) + 1);
        if (cover_meets(span, cover_reads)) traffic_cover.sample(0, 1'b1);
        cover_writes.push_back(span);
      end
      if (host_wvalid && host_wready) strobes_cover.sample(host_wstrb);
      if (nrr_valid && nrr_ready) refresh_cover.sample(1'b1);
      cover_reads_out = reads_next;
    end
  end

  // Commands are seen as register writes of CTRL, resets at their release
  always @(posedge clk) begin
    if (rst_n) begin
      if (lite_awvalid && lite_awready) cover_lite_addr = lite_awaddr;
      if (lite_wvalid && lite_wready && cover_lite_addr == REG_CTRL) begin
        if (lite_wdata[CTRL_INIT_LSB]) command_cover.sample(0, u_host.outstanding() != 0);
        if (lite_wdata[CTRL_FLUSH_LSB]) command_cover.sample(1, u_host.outstanding() != 0);
        if (lite_wdata[CTRL_DEALLOC_LSB]) command_cover.sample(2, u_host.outstanding() != 0);
      end
    end
  end

  always @(negedge rst_n) cover_reset_busy = u_host.outstanding() != 0;

  always @(posedge rst_n) command_cover.sample(3, cover_reset_busy);

  // ==========================================================================
  // Bins found by the reference model
  // ==========================================================================

  task automatic sample_model_cover(string path);
    string line, point, name;
    int    fd, tab, value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("reference model wrote no cover file %s", path));
      return;
    end
    while ($fgets(line, fd) != 0) begin
      tab = -1;
      for (int i = 0; i < line.len(); i++)
        if (line[i] == "\t") begin
          tab = i;
          break;
        end
      if (tab < 0) continue;
      point = line.substr(0, tab - 1);
      name  = line.substr(tab + 1, line.len() - 1);
      if (name.len() != 0 && name[name.len() - 1] == "\n") name = name.substr(0, name.len() - 2);
      case (point)
        "encoding written": model_cover.sample(name.atoi(), -1, -1, -1);
        "decode result": begin
          case (name)
            "clean":         value = DECODE_CLEAN;
            "corrected":     value = DECODE_CORRECTED;
            "uncorrectable": value = DECODE_UNCORRECTABLE;
            "poisoned":      value = DECODE_POISONED;
            "miscorrected":  value = DECODE_MISCORRECTED;
            "bus error":     value = DECODE_BUS_ERROR;
            default:         value = -1;
          endcase
          model_cover.sample(-1, value, -1, -1);
        end
        "fault pattern x device": begin
          value = name.substr(0, 11) == "whole-device" ? 0 : name.substr(0, 8) == "single-DQ" ? 1 : 2;
          model_cover.sample(-1, -1, value, name.substr(name.len() - 1, name.len() - 1).atoi());
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask
