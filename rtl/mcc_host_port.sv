// ============================================================================
// mcc_host_port.sv : AXI4 host slave, line splitter and response order
// ============================================================================

module mcc_host_port
  import mcc_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host AXI4 write address
    input  logic                   i_awvalid,
    output logic                   o_awready,
    input  logic [  HOST_ID_W-1:0] i_awid,
    input  logic [HOST_ADDR_W-1:0] i_awaddr,
    input  logic [            7:0] i_awlen,
    input  logic [            2:0] i_awsize,
    input  logic [            1:0] i_awburst,

    // Host AXI4 write data
    input  logic                   i_wvalid,
    output logic                   o_wready,
    input  logic [HOST_DATA_W-1:0] i_wdata,
    input  logic [HOST_STRB_W-1:0] i_wstrb,
    input  logic                   i_wlast,

    // Host AXI4 write response
    output logic                 o_bvalid,
    input  logic                 i_bready,
    output logic [HOST_ID_W-1:0] o_bid,
    output logic [          1:0] o_bresp,

    // Host AXI4 read address
    input  logic                   i_arvalid,
    output logic                   o_arready,
    input  logic [  HOST_ID_W-1:0] i_arid,
    input  logic [HOST_ADDR_W-1:0] i_araddr,
    input  logic [            7:0] i_arlen,
    input  logic [            2:0] i_arsize,
    input  logic [            1:0] i_arburst,

    // Host AXI4 read data
    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic [  HOST_ID_W-1:0] o_rid,
    output logic [HOST_DATA_W-1:0] o_rdata,
    output logic [            1:0] o_rresp,
    output logic                   o_rlast,

    // Line requests to the tracker pool
    output logic                        o_req_valid,
    input  logic                        i_read_ready,  // tracker pool ready for a read
    input  logic                        i_write_ready, // tracker pool ready for a write
    output host_req_t                   o_req,
    output logic      [HOST_DATA_W-1:0] o_req_wdata,
    output logic      [HOST_STRB_W-1:0] o_req_wstrb,
    input  logic      [    HSLOT_W-1:0] i_alloc_slot,
    input  logic                        i_write_ok,    // write slot free below the cap

    // Read line data from the return path, never back-pressured
    input logic                   i_ret_valid,
    input logic [    HSLOT_W-1:0] i_ret_slot,
    input logic [HOST_DATA_W-1:0] i_ret_data,
    input logic [            1:0] i_ret_resp,
    input logic                   i_ret_to_host, // clear for a partial write's old line

    // Read-modify-write bursts into the read buffer entries of write slots
    input logic                   i_land_valid,
    input logic [    HSLOT_W-1:0] i_land_slot,
    input logic [HOST_DATA_W-1:0] i_land_data,

    // Old-line reads for the partial-write merge
    input  logic                   i_mrg_rd_valid,
    output logic                   o_mrg_rd_ready,
    input  logic [    HSLOT_W-1:0] i_mrg_rd_slot,
    output logic                   o_mrg_rd_data_valid,
    output logic [HOST_DATA_W-1:0] o_mrg_rd_data,

    // Write lines done (durable, zero, error); one per cycle
    input logic               i_wdone_valid,
    input logic [HSLOT_W-1:0] i_wdone_slot,
    input logic [        1:0] i_wdone_resp,

    // Read slot whose last R beat was sent
    output logic               o_rsent_valid,
    output logic [HSLOT_W-1:0] o_rsent_slot,

    // Admission control
    input logic             i_hold,       // flush or deallocate in progress
    input logic             i_init_done,
    input logic [SEG_W-1:0] i_capacity
);

  localparam int WTAGS = TRACKERS;
  localparam int WTAG_W = $clog2(WTAGS);

  function automatic logic [1:0] line_error(input logic [SEG_W-1:0] seg, input logic init_done,
                                            input logic [SEG_W-1:0] capacity);
    if (!init_done) begin
      line_error = RESP_SLVERR;
    end else if (seg >= capacity) begin
      line_error = RESP_DECERR;
    end else begin
      line_error = RESP_OKAY;
    end
  endfunction

  // ==========================================================================
  // Read splitter
  // ==========================================================================

  logic                        ar_take;
  logic                        rd_active;
  logic      [LINE_ADDR_W-1:0] rd_line;
  logic      [            8:0] rd_beats;
  logic                        rd_last;
  // Only the segment of the next line is needed for its error
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [LINE_ADDR_W-1:0] rd_next_line;
  logic      [LINE_ADDR_W-1:0] wr_next_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  HOST_ID_W-1:0] rd_id_r;
  logic      [            1:0] rd_err_r;
  logic                        rd_take;
  host_req_t                   rd_req;

  // An AR that arrives while the splitter still works on a burst waits in a
  // one-entry buffer. AR ready then depends on the buffer alone, and not on
  // the tracker pool taking the last line of the burst in the same cycle.
  logic                        rd_free;
  logic                        rd_start;
  logic                        arbuf_valid_r;
  logic      [  HOST_ID_W-1:0] arbuf_id_r;
  logic      [HOST_ADDR_W-1:0] arbuf_addr_r;
  logic      [            7:0] arbuf_len_r;
  logic      [            2:0] arbuf_size_r;
  logic      [            1:0] arbuf_burst_r;
  logic      [  HOST_ID_W-1:0] rd_start_id;
  logic      [HOST_ADDR_W-1:0] rd_start_addr;

  assign o_arready = i_rst_n && !i_hold && !arbuf_valid_r;
  assign ar_take = i_arvalid && o_arready;
  assign rd_free = !rd_active || (rd_take && rd_last);
  assign rd_start = rd_free && (arbuf_valid_r || ar_take);

  assign rd_start_id = arbuf_valid_r ? arbuf_id_r : i_arid;
  assign rd_start_addr = arbuf_valid_r ? arbuf_addr_r : i_araddr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arbuf_valid_r <= 1'b0;
    end else if (arbuf_valid_r) begin
      arbuf_valid_r <= !rd_free;
    end else begin
      arbuf_valid_r <= ar_take && !rd_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      arbuf_id_r    <= i_arid;
      arbuf_addr_r  <= i_araddr;
      arbuf_len_r   <= i_arlen;
      arbuf_size_r  <= i_arsize;
      arbuf_burst_r <= i_arburst;
    end
  end

  mcc_hp_split u_rd_split (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (rd_start),
      .i_addr     (rd_start_addr),
      .i_len      (arbuf_valid_r ? arbuf_len_r : i_arlen),
      .i_size     (arbuf_valid_r ? arbuf_size_r : i_arsize),
      .i_burst    (arbuf_valid_r ? arbuf_burst_r : i_arburst),
      .i_take     (rd_take),
      .o_active   (rd_active),
      .o_line_addr(rd_line),
      .o_next_line(rd_next_line),
      .o_beats    (rd_beats),
      .o_last     (rd_last)
  );

  // The error of a line is fixed when the line is formed, so a waiting
  // request stays stable when init completes or the capacity changes
  always_ff @(posedge i_clk) begin
    if (rd_start) begin
      rd_id_r  <= rd_start_id;
      rd_err_r <= line_error(rd_start_addr[HOST_ADDR_W-1:11], i_init_done, i_capacity);
    end else if (rd_take) begin
      rd_err_r <= line_error(rd_next_line[LINE_ADDR_W-1:LINE_IDX_W], i_init_done, i_capacity);
    end
  end

  always_comb begin
    rd_req           = '0;
    rd_req.write     = 1'b0;
    rd_req.partial   = 1'b0;
    rd_req.id        = rd_id_r;
    rd_req.line_addr = rd_line;
    rd_req.last      = rd_last;
    rd_req.beats     = rd_beats;
    rd_req.err       = rd_err_r;
  end

  // ==========================================================================
  // Write splitter and line assembly
  // ==========================================================================

  logic                        aw_take;
  logic                        wr_active;
  logic      [LINE_ADDR_W-1:0] wr_line;
  logic      [            8:0] wr_beats;
  logic                        wr_last;
  logic      [  HOST_ID_W-1:0] wr_id_r;
  logic      [     WTAG_W-1:0] wr_tag_r;
  logic      [            8:0] wr_count_r;
  logic      [HOST_DATA_W-1:0] wacc_data_r;
  logic      [HOST_STRB_W-1:0] wacc_strb_r;
  logic      [HOST_DATA_W-1:0] wacc_data;
  logic      [HOST_STRB_W-1:0] wacc_strb;
  logic                        w_take;
  logic                        w_line_end;
  logic                        wline_valid_r;
  host_req_t                   wline_req_r;
  logic      [HOST_DATA_W-1:0] wline_data_r;
  logic      [HOST_STRB_W-1:0] wline_strb_r;
  logic                        wline_take;
  logic                        tag_free;
  logic      [     WTAG_W-1:0] tag_next;

  assign w_line_end = (wr_count_r + 9'd1 == wr_beats);
  assign o_wready = i_rst_n && wr_active && (!w_line_end || !wline_valid_r || wline_take);
  assign w_take = i_wvalid && o_wready;
  // AW waits in a one-entry buffer like AR, so AW ready does not depend on
  // the last W beat of the running burst
  logic                   wr_free;
  logic                   wr_start;
  logic                   awbuf_valid_r;
  logic [  HOST_ID_W-1:0] awbuf_id_r;
  logic [     WTAG_W-1:0] awbuf_tag_r;
  logic [HOST_ADDR_W-1:0] awbuf_addr_r;
  logic [            7:0] awbuf_len_r;
  logic [            2:0] awbuf_size_r;
  logic [            1:0] awbuf_burst_r;

  assign o_awready = i_rst_n && !i_hold && tag_free && !awbuf_valid_r;
  assign aw_take   = i_awvalid && o_awready;
  assign wr_free   = !wr_active || (w_take && w_line_end && wr_last);
  assign wr_start  = wr_free && (awbuf_valid_r || aw_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awbuf_valid_r <= 1'b0;
    end else if (awbuf_valid_r) begin
      awbuf_valid_r <= !wr_free;
    end else begin
      awbuf_valid_r <= aw_take && !wr_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      awbuf_id_r    <= i_awid;
      awbuf_tag_r   <= tag_next;
      awbuf_addr_r  <= i_awaddr;
      awbuf_len_r   <= i_awlen;
      awbuf_size_r  <= i_awsize;
      awbuf_burst_r <= i_awburst;
    end
  end

  mcc_hp_split u_wr_split (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (wr_start),
      .i_addr     (awbuf_valid_r ? awbuf_addr_r : i_awaddr),
      .i_len      (awbuf_valid_r ? awbuf_len_r : i_awlen),
      .i_size     (awbuf_valid_r ? awbuf_size_r : i_awsize),
      .i_burst    (awbuf_valid_r ? awbuf_burst_r : i_awburst),
      .i_take     (w_take && w_line_end),
      .o_active   (wr_active),
      .o_line_addr(wr_line),
      .o_next_line(wr_next_line),
      .o_beats    (wr_beats),
      .o_last     (wr_last)
  );

  for (genvar b = 0; b < HOST_STRB_W; b++) begin : g_merge
    assign wacc_data[8*b+:8] = i_wstrb[b] ? i_wdata[8*b+:8] : wacc_data_r[8*b+:8];
  end
  assign wacc_strb = wacc_strb_r | i_wstrb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_count_r  <= '0;
      wacc_strb_r <= '0;
    end else if (w_take) begin
      wr_count_r  <= w_line_end ? '0 : wr_count_r + 9'd1;
      wacc_strb_r <= w_line_end ? '0 : wacc_strb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_start) begin
      wr_id_r  <= awbuf_valid_r ? awbuf_id_r : i_awid;
      wr_tag_r <= awbuf_valid_r ? awbuf_tag_r : tag_next;
    end
    if (w_take) begin
      wacc_data_r <= wacc_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wline_valid_r <= 1'b0;
    end else if (w_take && w_line_end) begin
      wline_valid_r <= 1'b1;
    end else if (wline_take) begin
      wline_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take && w_line_end) begin
      wline_data_r <= wacc_data;
      wline_strb_r <= wacc_strb;
      wline_req_r <= '0;
      wline_req_r.write <= 1'b1;
      wline_req_r.partial <= (wacc_strb != '1);
      wline_req_r.id <= wr_id_r;
      wline_req_r.line_addr <= wr_line;
      wline_req_r.wtag <= $bits(wline_req_r.wtag)'(wr_tag_r);
      wline_req_r.last <= wr_last;
      wline_req_r.beats <= wr_beats;
      wline_req_r.err <= line_error(wr_line[LINE_ADDR_W-1:LINE_IDX_W], i_init_done, i_capacity);
    end
  end

  // ==========================================================================
  // Line requests, alternating between the splitters
  // ==========================================================================

  // A write line is offered only while the tracker pool has a write slot
  // below its cap, so a write held at the cap never locks out the reads.
  // A held write cannot lose its slot: the write count only falls while no
  // write is taken.
  logic choose_write;
  logic req_ready;
  logic wline_offer;
  logic lock_r;
  logic lock_write_r;
  logic write_turn_r;

  assign wline_offer = wline_valid_r && i_write_ok;

  always_comb begin
    if (lock_r) begin
      choose_write = lock_write_r;
    end else if (!i_write_ok) begin
      choose_write = 1'b0;
    end else if (rd_active && wline_valid_r) begin
      choose_write = write_turn_r;
    end else begin
      choose_write = wline_valid_r;
    end
  end

  assign o_req_valid = rd_active || wline_offer;
  assign o_req       = choose_write ? wline_req_r : rd_req;
  assign o_req_wdata = wline_data_r;
  assign o_req_wstrb = wline_strb_r;
  assign req_ready   = choose_write ? i_write_ready : i_read_ready;
  assign rd_take     = o_req_valid && req_ready && !choose_write;
  assign wline_take  = o_req_valid && req_ready && choose_write;

  // Hold the choice while the request waits, so the request stays stable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r       <= 1'b0;
      lock_write_r <= 1'b0;
      write_turn_r <= 1'b0;
    end else begin
      lock_r       <= o_req_valid && !req_ready;
      lock_write_r <= choose_write;
      if (o_req_valid && req_ready) begin
        write_turn_r <= !choose_write;
      end
    end
  end

  // ==========================================================================
  // Read order and read buffer
  // ==========================================================================

  mcc_hp_rorder #(
      .TRACKERS(TRACKERS)
  ) u_rorder (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc            (rd_take),
      .i_alloc_slot       (i_alloc_slot),
      .i_alloc_id         (rd_id_r),
      .i_alloc_beats      (rd_beats),
      .i_alloc_last       (rd_last),
      .i_ret_valid        (i_ret_valid),
      .i_ret_slot         (i_ret_slot),
      .i_ret_data         (i_ret_data),
      .i_ret_resp         (i_ret_resp),
      .i_ret_to_host      (i_ret_to_host),
      .i_land_valid       (i_land_valid),
      .i_land_slot        (i_land_slot),
      .i_land_data        (i_land_data),
      .i_mrg_rd_valid     (i_mrg_rd_valid),
      .o_mrg_rd_ready     (o_mrg_rd_ready),
      .i_mrg_rd_slot      (i_mrg_rd_slot),
      .o_mrg_rd_data_valid(o_mrg_rd_data_valid),
      .o_mrg_rd_data      (o_mrg_rd_data),
      .o_rvalid           (o_rvalid),
      .i_rready           (i_rready),
      .o_rid              (o_rid),
      .o_rdata            (o_rdata),
      .o_rresp            (o_rresp),
      .o_rlast            (o_rlast),
      .o_rsent_valid      (o_rsent_valid),
      .o_rsent_slot       (o_rsent_slot)
  );

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic [TRACKERS-1:0][WTAG_W-1:0] slot_tag_r;
  logic                            done_valid_r;
  logic [  WTAG_W-1:0]             done_tag_r;
  logic [         1:0]             done_resp_r;

  // The tag is read in the done cycle, before the slot can be handed out again
  always_ff @(posedge i_clk) begin
    if (wline_take) begin
      slot_tag_r[i_alloc_slot] <= WTAG_W'(wline_req_r.wtag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= i_wdone_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wdone_valid) begin
      done_tag_r  <= slot_tag_r[i_wdone_slot];
      done_resp_r <= i_wdone_resp;
    end
  end

  mcc_hp_border #(
      .WTAGS(WTAGS)
  ) u_border (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_free_any  (tag_free),
      .o_free_tag  (tag_next),
      .i_aw        (aw_take),
      .i_aw_id     (i_awid),
      .i_issue     (wline_take),
      .i_issue_tag (WTAG_W'(wline_req_r.wtag)),
      .i_issue_last(wline_req_r.last),
      .i_done      (done_valid_r),
      .i_done_tag  (done_tag_r),
      .i_done_resp (done_resp_r),
      .o_bvalid    (o_bvalid),
      .i_bready    (i_bready),
      .o_bid       (o_bid),
      .o_bresp     (o_bresp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !req_ready |=> o_req_valid && $stable(
      o_req
  ) && (!o_req.write || ($stable(
      o_req_wdata
  ) && $stable(
      o_req_wstrb
  ))));
  a_wlast_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_take |-> i_wlast == (w_line_end && wr_last));
  a_ar_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !o_arready |=> i_arvalid);
  a_aw_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !o_awready |=> i_awvalid);
  a_w_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !o_wready |=> i_wvalid);
  a_arbuf_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arbuf_valid_r |-> rd_active);
  a_awbuf_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awbuf_valid_r |-> wr_active);
  a_write_below_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && o_req.write |-> i_write_ok);
  a_read_at_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_active && !i_write_ok |-> o_req_valid && !o_req.write);
  a_wline_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wline_valid_r && !wline_take |=> wline_valid_r && $stable(
      wline_req_r
  ));
  a_no_accept_hold :
  assert property (@(posedge i_clk) (i_hold || !i_rst_n) |-> !o_arready && !o_awready);
`endif

endmodule
