// ============================================================================
// mcc_regfile.sv : AXI4-Lite registers, error log and interrupt
// ============================================================================

module mcc_regfile
  import mcc_pkg::*;
  import mcc_reg_pkg::*;
#(
    parameter int ERR_SOURCES = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                     i_awvalid,
    output logic                     o_awready,
    input  logic [  LITE_ADDR_W-1:0] i_awaddr,
    input  logic                     i_wvalid,
    output logic                     o_wready,
    input  logic [  LITE_DATA_W-1:0] i_wdata,
    input  logic [LITE_DATA_W/8-1:0] i_wstrb,
    output logic                     o_bvalid,
    input  logic                     i_bready,
    output logic [              1:0] o_bresp,
    input  logic                     i_arvalid,
    output logic                     o_arready,
    input  logic [  LITE_ADDR_W-1:0] i_araddr,
    output logic                     o_rvalid,
    input  logic                     i_rready,
    output logic [  LITE_DATA_W-1:0] o_rdata,
    output logic [              1:0] o_rresp,

    // Configuration and command pulses
    output cfg_t o_cfg,
    output cmd_t o_cmd,

    // Status, statistics and device counters
    input status_t                          i_status,
    input stat_ev_t                         i_stat_ev,
    input logic     [ALL_DEVICES-1:0][15:0] i_dev_count,

    // Interrupt events, one-cycle pulses
    input logic [IRQ_SOURCES-1:0] i_irq_ev,
    input logic                   i_cmd_refused,

    // Error records; source 0 has priority and is never refused
    input  logic     [ERR_SOURCES-1:0] i_err_valid,
    output logic     [ERR_SOURCES-1:0] o_err_ready,
    input  err_rec_t [ERR_SOURCES-1:0] i_err_rec,
    input  logic     [ERR_SOURCES-1:0] i_err_lost,

    // Device failure of source 0, taken beside the record of the same cycle
    input logic     i_fail_valid,
    input err_rec_t i_fail_rec,

    output logic o_irq
);

  localparam int STATS = $bits(stat_ev_t);
  localparam int LOG_DEPTH = 16;

  function automatic logic [31:0] field(input int lsb, input int width);
    field = 32'(((33'(1) << width) - 33'(1)) << lsb);
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{strb[b]}};
    end
  endfunction

  // Masks of the implemented bits of each writable register
  localparam logic [31:0] CTRL_RW = field(
      CTRL_ENABLE_LSB, CTRL_ENABLE_W
  ) | field(
      CTRL_SCRUB_EN_LSB, CTRL_SCRUB_EN_W
  ) | field(
      CTRL_RECOMP_EN_LSB, CTRL_RECOMP_EN_W
  );
  // IRQ_STATUS bits: the unit sources, then CMD_REFUSED of the command start
  localparam int IRQ_W = IRQ_STATUS_CMD_REFUSED_LSB + IRQ_STATUS_CMD_REFUSED_W;
  localparam logic [31:0] IRQ_MASK = field(0, IRQ_W);

  // ==========================================================================
  // AXI4-Lite handshakes
  // ==========================================================================

  // Registers are word wide, so the byte offset of an address is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ 1:0] aw_byte;
  logic [ 1:0] ar_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        wr_go;
  logic        rd_go;
  logic        rd_pend_r;
  logic [11:0] wr_addr;
  logic [11:0] rd_addr;
  logic [31:0] wmask;

  assign o_awready = i_rst_n && i_awvalid && i_wvalid && !o_bvalid;
  assign o_wready  = o_awready;
  assign wr_go     = o_awready;
  assign wr_addr   = {i_awaddr[11:2], 2'b00};
  assign aw_byte   = i_awaddr[1:0];
  assign ar_byte   = i_araddr[1:0];
  assign wmask     = byte_mask(i_wstrb);

  assign o_arready = i_rst_n && !o_rvalid && !rd_pend_r;
  assign rd_go     = i_arvalid && o_arready;
  assign rd_addr   = {i_araddr[11:2], 2'b00};

  // Addresses outside the map are written to nothing and read as zero, both
  // with OKAY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bvalid <= 1'b0;
      o_bresp  <= RESP_OKAY;
    end else if (wr_go) begin
      o_bvalid <= 1'b1;
      o_bresp  <= RESP_OKAY;
    end else if (i_bready) begin
      o_bvalid <= 1'b0;
    end
  end

  // ==========================================================================
  // Writable registers
  // ==========================================================================

  logic [31:0] ctrl_r;
  logic [31:0] capacity_r;
  logic [31:0] desc_lo_r;
  logic [31:0] desc_hi_r;
  logic [31:0] stack_lo_r;
  logic [31:0] stack_hi_r;
  logic [31:0] chunk_first_r;
  logic [31:0] chunk_last_r;
  logic [31:0] dealloc_first_r;
  logic [31:0] dealloc_count_r;
  logic [31:0] scrub_interval_r;
  logic [31:0] recomp_threshold_r;
  logic [31:0] rh_threshold_r;
  logic [31:0] rh_clear_r;
  logic [31:0] trc_r;
  logic [31:0] corr_limit_r;
  logic [31:0] irq_enable_r;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask, input logic [31:0] bits);
    merge = ((old_value & ~mask) | (new_value & mask)) & bits;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r             <= REG_CTRL_RESET;
      capacity_r         <= REG_CAPACITY_RESET;
      desc_lo_r          <= REG_DESC_BASE_LO_RESET;
      desc_hi_r          <= REG_DESC_BASE_HI_RESET;
      stack_lo_r         <= REG_STACK_BASE_LO_RESET;
      stack_hi_r         <= REG_STACK_BASE_HI_RESET;
      chunk_first_r      <= REG_CHUNK_FIRST_RESET;
      chunk_last_r       <= REG_CHUNK_LAST_RESET;
      dealloc_first_r    <= REG_DEALLOC_FIRST_RESET;
      dealloc_count_r    <= REG_DEALLOC_COUNT_RESET;
      scrub_interval_r   <= REG_SCRUB_INTERVAL_RESET;
      recomp_threshold_r <= REG_RECOMP_THRESHOLD_RESET;
      rh_threshold_r     <= REG_RH_THRESHOLD_RESET;
      rh_clear_r         <= REG_RH_CLEAR_INTERVAL_RESET;
      trc_r              <= REG_TRC_RESET;
      corr_limit_r       <= REG_CORR_LIMIT_RESET;
      irq_enable_r       <= REG_IRQ_ENABLE_RESET;
    end else if (wr_go) begin
      unique case (wr_addr)
        REG_CTRL: begin
          ctrl_r <= merge(ctrl_r, i_wdata, wmask, CTRL_RW);
        end
        REG_CAPACITY: begin
          capacity_r <=
              merge(capacity_r, i_wdata, wmask, field(CAPACITY_SEGMENTS_LSB, CAPACITY_SEGMENTS_W));
        end
        REG_DESC_BASE_LO: begin
          desc_lo_r <=
              merge(desc_lo_r, i_wdata, wmask, field(DESC_BASE_LO_ADDR_LSB, DESC_BASE_LO_ADDR_W));
        end
        REG_DESC_BASE_HI: begin
          desc_hi_r <=
              merge(desc_hi_r, i_wdata, wmask, field(DESC_BASE_HI_ADDR_LSB, DESC_BASE_HI_ADDR_W));
        end
        REG_STACK_BASE_LO: begin
          stack_lo_r <= merge(stack_lo_r, i_wdata, wmask,
                              field(STACK_BASE_LO_ADDR_LSB, STACK_BASE_LO_ADDR_W));
        end
        REG_STACK_BASE_HI: begin
          stack_hi_r <= merge(stack_hi_r, i_wdata, wmask,
                              field(STACK_BASE_HI_ADDR_LSB, STACK_BASE_HI_ADDR_W));
        end
        REG_CHUNK_FIRST: begin
          chunk_first_r <= merge(chunk_first_r, i_wdata, wmask,
                                 field(CHUNK_FIRST_POINTER_LSB, CHUNK_FIRST_POINTER_W));
        end
        REG_CHUNK_LAST: begin
          chunk_last_r <= merge(chunk_last_r, i_wdata, wmask,
                                field(CHUNK_LAST_POINTER_LSB, CHUNK_LAST_POINTER_W));
        end
        REG_DEALLOC_FIRST: begin
          dealloc_first_r <= merge(
              dealloc_first_r,
              i_wdata,
              wmask,
              field(
                  DEALLOC_FIRST_SEGMENT_LSB, DEALLOC_FIRST_SEGMENT_W)
          );
        end
        REG_DEALLOC_COUNT: begin
          dealloc_count_r <= merge(
              dealloc_count_r,
              i_wdata,
              wmask,
              field(
                  DEALLOC_COUNT_SEGMENTS_LSB, DEALLOC_COUNT_SEGMENTS_W)
          );
        end
        REG_SCRUB_INTERVAL: begin
          scrub_interval_r <= merge(
              scrub_interval_r,
              i_wdata,
              wmask,
              field(
                  SCRUB_INTERVAL_CYCLES_LSB, SCRUB_INTERVAL_CYCLES_W)
          );
        end
        REG_RECOMP_THRESHOLD: begin
          recomp_threshold_r <= merge(
              recomp_threshold_r,
              i_wdata,
              wmask,
              field(
                  RECOMP_THRESHOLD_HOLES_LSB, RECOMP_THRESHOLD_HOLES_W)
          );
        end
        REG_RH_THRESHOLD: begin
          rh_threshold_r <= merge(rh_threshold_r, i_wdata, wmask,
                                  field(RH_THRESHOLD_COUNT_LSB, RH_THRESHOLD_COUNT_W));
        end
        REG_RH_CLEAR_INTERVAL: begin
          rh_clear_r <= merge(
              rh_clear_r,
              i_wdata,
              wmask,
              field(
                  RH_CLEAR_INTERVAL_CYCLES_LSB, RH_CLEAR_INTERVAL_CYCLES_W)
          );
        end
        REG_TRC: begin
          trc_r <= merge(trc_r, i_wdata, wmask, field(TRC_CYCLES_LSB, TRC_CYCLES_W));
        end
        REG_CORR_LIMIT: begin
          corr_limit_r <=
              merge(corr_limit_r, i_wdata, wmask, field(CORR_LIMIT_COUNT_LSB, CORR_LIMIT_COUNT_W));
        end
        REG_IRQ_ENABLE: begin
          irq_enable_r <= merge(irq_enable_r, i_wdata, wmask, IRQ_MASK);
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Commands and configuration
  // ==========================================================================

  logic ctrl_write;

  assign ctrl_write = wr_go && (wr_addr == REG_CTRL) && i_wstrb[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cmd <= '0;
    end else begin
      o_cmd.init    <= ctrl_write && i_wdata[CTRL_INIT_LSB];
      o_cmd.flush   <= ctrl_write && i_wdata[CTRL_FLUSH_LSB];
      o_cmd.dealloc <= ctrl_write && i_wdata[CTRL_DEALLOC_LSB];
    end
  end

  always_comb begin
    o_cfg = '0;
    o_cfg.enable = ctrl_r[CTRL_ENABLE_LSB];
    o_cfg.scrub_en = ctrl_r[CTRL_SCRUB_EN_LSB];
    o_cfg.recomp_en = ctrl_r[CTRL_RECOMP_EN_LSB];
    o_cfg.capacity = capacity_r[CAPACITY_SEGMENTS_LSB+:SEG_W];
    o_cfg.desc_base = {
      desc_hi_r[DESC_BASE_HI_ADDR_LSB+:DESC_BASE_HI_ADDR_W],
      desc_lo_r[DESC_BASE_LO_ADDR_LSB+:DESC_BASE_LO_ADDR_W]
    };
    o_cfg.stack_base = {
      stack_hi_r[STACK_BASE_HI_ADDR_LSB+:STACK_BASE_HI_ADDR_W],
      stack_lo_r[STACK_BASE_LO_ADDR_LSB+:STACK_BASE_LO_ADDR_W]
    };
    o_cfg.chunk_first = chunk_first_r[CHUNK_FIRST_POINTER_LSB+:CHUNK_W];
    o_cfg.chunk_last = chunk_last_r[CHUNK_LAST_POINTER_LSB+:CHUNK_W];
    o_cfg.dealloc_first = dealloc_first_r[DEALLOC_FIRST_SEGMENT_LSB+:SEG_W];
    o_cfg.dealloc_count = dealloc_count_r[DEALLOC_COUNT_SEGMENTS_LSB+:SEG_W];
    o_cfg.scrub_interval = scrub_interval_r[SCRUB_INTERVAL_CYCLES_LSB+:24];
    o_cfg.recomp_threshold = recomp_threshold_r[RECOMP_THRESHOLD_HOLES_LSB+:8];
    o_cfg.rh_threshold = rh_threshold_r[RH_THRESHOLD_COUNT_LSB+:16];
    o_cfg.rh_clear_interval = rh_clear_r[RH_CLEAR_INTERVAL_CYCLES_LSB+:32];
    o_cfg.trc = trc_r[TRC_CYCLES_LSB+:8];
    o_cfg.corr_limit = corr_limit_r[CORR_LIMIT_COUNT_LSB+:16];
  end

  // ==========================================================================
  // Error log
  // ==========================================================================

  logic                               log_pop;
  logic                               log_empty;
  logic     [$clog2(LOG_DEPTH+1)-1:0] log_count;
  logic                               log_overflow;
  logic                               log_lost;
  logic     [                    2:0] log_source;
  err_rec_t                           log_head;

  assign log_pop = wr_go && (wr_addr == REG_LOG_POP);

  mcc_rf_log #(
      .SOURCES(ERR_SOURCES),
      .DEPTH  (LOG_DEPTH)
  ) u_log (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_err_valid  (i_err_valid),
      .o_err_ready  (o_err_ready),
      .i_err_rec    (i_err_rec),
      .i_err_lost   (i_err_lost),
      .i_fail_valid (i_fail_valid),
      .i_fail_rec   (i_fail_rec),
      .i_pop        (log_pop),
      .o_empty      (log_empty),
      .o_count      (log_count),
      .o_overflow   (log_overflow),
      .o_lost       (log_lost),
      .o_head_source(log_source),
      .o_head       (log_head)
  );

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set                             = IRQ_W'(i_irq_ev);
    irq_set[IRQ_LOG_OVERFLOW]           = i_irq_ev[IRQ_LOG_OVERFLOW] || log_lost;
    irq_set[IRQ_STATUS_CMD_REFUSED_LSB] = i_cmd_refused;
    irq_clear                           = '0;
    if (wr_go && wr_addr == REG_IRQ_STATUS) begin
      irq_clear = i_wdata[IRQ_W-1:0] & wmask[IRQ_W-1:0];
    end
  end

  // An event in the clearing cycle stays set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      o_irq        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      o_irq        <= |(irq_status_r & irq_enable_r[IRQ_W-1:0]);
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================

  logic [STATS-1:0]       stat_pulse;
  logic [STATS-1:0][31:0] stat_r;
  logic                   stat_clear;

  assign stat_pulse = i_stat_ev;
  assign stat_clear = wr_go && (wr_addr == REG_STAT_CLEAR);

  // stat_ev_t is packed with read_line first, the order of the counters
  for (genvar c = 0; c < STATS; c++) begin : g_stat
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || stat_clear) begin
        stat_r[c] <= '0;
      end else if (stat_pulse[STATS-1-c]) begin
        stat_r[c] <= stat_r[c] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  // The read address is registered with its counter decode, and the data
  // follows a cycle later, because the decode and the wide mux together do
  // not fit behind the input delay of the address.
  localparam int STAT_INDEX_W = $clog2(STATS);

  logic [            11:0] rd_addr_r;
  logic [            11:0] dev_offset;
  logic [            11:0] stat_offset;
  logic                    dev_hit_r;
  logic [   ALL_DEV_W-1:0] dev_index_r;
  logic                    stat_hit_r;
  logic [STAT_INDEX_W-1:0] stat_index_r;
  logic [            31:0] rdata;
  logic [            31:0] counter_word;

  assign dev_offset  = rd_addr - REG_DEV_CORR;
  assign stat_offset = rd_addr - REG_STAT_READS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
    end else begin
      rd_pend_r <= rd_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_go) begin
      rd_addr_r <= rd_addr;
      dev_hit_r    <= (rd_addr >= REG_DEV_CORR)
                   && (dev_offset < 12'(REG_DEV_CORR_COUNT * REG_DEV_CORR_STRIDE));
      dev_index_r <= ALL_DEV_W'(dev_offset >> 2);
      stat_hit_r <= (rd_addr >= REG_STAT_READS) && (stat_offset < 12'(4 * STATS));
      stat_index_r <= STAT_INDEX_W'(stat_offset >> 2);
    end
  end

  // Counters, one-hot select
  always_comb begin
    counter_word = '0;
    for (int c = 0; c < STATS; c++) begin
      if (stat_hit_r && stat_index_r == STAT_INDEX_W'(c)) begin
        counter_word |= stat_r[c];
      end
    end
    for (int d = 0; d < ALL_DEVICES; d++) begin
      if (dev_hit_r && dev_index_r == ALL_DEV_W'(d)) begin
        counter_word |= 32'(i_dev_count[d]);
      end
    end
  end

  always_comb begin
    rdata = '0;
    unique case (rd_addr_r)
      REG_ID:                rdata = REG_ID_RESET;
      REG_CTRL:              rdata = ctrl_r;
      REG_STATUS: begin
        rdata[STATUS_INIT_DONE_LSB]    = i_status.init_done;
        rdata[STATUS_INIT_BUSY_LSB]    = i_status.init_busy;
        rdata[STATUS_FLUSH_BUSY_LSB]   = i_status.flush_busy;
        rdata[STATUS_DEALLOC_BUSY_LSB] = i_status.dealloc_busy;
        rdata[STATUS_RECOMP_BUSY_LSB]  = i_status.recomp_busy;
        rdata[STATUS_STACK_EMPTY_LSB]  = i_status.stack_empty;
        rdata[STATUS_IDLE_LSB]         = i_status.idle;
      end
      REG_OCCUPANCY: begin
        rdata[OCCUPANCY_PARKED_LSB+:OCCUPANCY_PARKED_W]           = i_status.parked;
        rdata[OCCUPANCY_STACK_DEPTH_LSB+:OCCUPANCY_STACK_DEPTH_W] = i_status.stack_depth;
      end
      REG_FREE_CHUNKS: begin
        rdata[FREE_CHUNKS_COUNT_LSB+:FREE_CHUNKS_COUNT_W] = i_status.free_chunks;
      end
      REG_CAPACITY:          rdata = capacity_r;
      REG_DESC_BASE_LO:      rdata = desc_lo_r;
      REG_DESC_BASE_HI:      rdata = desc_hi_r;
      REG_STACK_BASE_LO:     rdata = stack_lo_r;
      REG_STACK_BASE_HI:     rdata = stack_hi_r;
      REG_CHUNK_FIRST:       rdata = chunk_first_r;
      REG_CHUNK_LAST:        rdata = chunk_last_r;
      REG_DEALLOC_FIRST:     rdata = dealloc_first_r;
      REG_DEALLOC_COUNT:     rdata = dealloc_count_r;
      REG_SCRUB_INTERVAL:    rdata = scrub_interval_r;
      REG_RECOMP_THRESHOLD:  rdata = recomp_threshold_r;
      REG_RH_THRESHOLD:      rdata = rh_threshold_r;
      REG_RH_CLEAR_INTERVAL: rdata = rh_clear_r;
      REG_TRC:               rdata = trc_r;
      REG_CORR_LIMIT:        rdata = corr_limit_r;
      REG_FAILED_LO:         rdata = i_status.failed[31:0];
      REG_FAILED_HI: begin
        rdata[FAILED_HI_DEVICES_LSB+:FAILED_HI_DEVICES_W] = i_status.failed[ALL_DEVICES-1:32];
      end
      REG_IRQ_STATUS:        rdata = 32'(irq_status_r);
      REG_IRQ_ENABLE:        rdata = irq_enable_r;
      REG_LOG_STATUS: begin
        rdata[LOG_STATUS_COUNT_LSB+:LOG_STATUS_COUNT_W] = log_count;
        rdata[LOG_STATUS_OVERFLOW_LSB]                  = log_overflow;
      end
      REG_LOG_TYPE: begin
        rdata[LOG_TYPE_KIND_LSB+:LOG_TYPE_KIND_W]     = log_head.kind;
        rdata[LOG_TYPE_SOURCE_LSB+:LOG_TYPE_SOURCE_W] = log_empty ? '0 : log_source;
        rdata[LOG_TYPE_DEVICE_LSB+:LOG_TYPE_DEVICE_W] = log_head.device;
      end
      REG_LOG_HOST_LO:       rdata = log_head.host_addr[31:0];
      REG_LOG_HOST_HI: begin
        rdata[LOG_HOST_HI_ADDR_LSB+:LOG_HOST_HI_ADDR_W] = log_head.host_addr[HOST_ADDR_W-1:32];
      end
      REG_LOG_DRAM_LO:       rdata = log_head.dram_addr[31:0];
      REG_LOG_DRAM_HI: begin
        rdata[LOG_DRAM_HI_ADDR_LSB+:LOG_DRAM_HI_ADDR_W] = log_head.dram_addr[DRAM_ADDR_W-1:32];
      end
      REG_LOG_SYNDROME:      rdata = 32'(log_head.syndrome);
      default:               rdata = counter_word;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rvalid <= 1'b0;
      o_rresp  <= RESP_OKAY;
    end else if (rd_pend_r) begin
      o_rvalid <= 1'b1;
      o_rresp  <= RESP_OKAY;
    end else if (i_rready) begin
      o_rvalid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pend_r) begin
      o_rdata <= rdata;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ));
  a_cmd_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd != '0 |=> o_cmd == '0 || $past(
      ctrl_write
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pend_r |-> !o_rvalid && !rd_go);
  a_no_accept_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_awready && !o_arready);
  a_refused_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_refused |=> irq_status_r[IRQ_STATUS_CMD_REFUSED_LSB]);
  a_refused_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !irq_status_r[IRQ_STATUS_CMD_REFUSED_LSB] && !i_cmd_refused
    |=> !irq_status_r[IRQ_STATUS_CMD_REFUSED_LSB]);
`endif

endmodule
