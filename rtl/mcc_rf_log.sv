// ============================================================================
// mcc_rf_log.sv : error record arbiter and log FIFO
// ============================================================================

module mcc_rf_log
  import mcc_pkg::*;
#(
    parameter  int SOURCES = 5,
    parameter  int DEPTH   = 16,
    localparam int SRC_W   = 3,
    localparam int CNT_W   = $clog2(DEPTH + 1),
    localparam int PLACES  = DEPTH + 2,
    localparam int PLACE_W = $clog2(PLACES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     [SOURCES-1:0] i_err_valid,
    output logic     [SOURCES-1:0] o_err_ready,
    input  err_rec_t [SOURCES-1:0] i_err_rec,
    input  logic     [SOURCES-1:0] i_err_lost,   // a source dropped a record of its own

    input logic     i_fail_valid,  // device failure of source 0, never refused
    input err_rec_t i_fail_rec,

    input  logic                 i_pop,          // also clears the overflow flag
    output logic                 o_empty,
    output logic     [CNT_W-1:0] o_count,
    output logic                 o_overflow,
    output logic                 o_lost,         // pulse in a cycle that loses a record
    output logic     [SRC_W-1:0] o_head_source,
    output err_rec_t             o_head
);

  localparam int REC_W = SRC_W + $bits(err_rec_t);

  logic [SOURCES-1:0] grant;
  logic [SOURCES-1:0] rr_mask_r;
  logic [SOURCES-1:0] others;
  logic [SOURCES-1:0] others_masked;
  logic [  SRC_W-1:0] grant_idx;
  logic               push;
  logic               overflow_r;
  logic               lost_r;
  logic [  REC_W-1:0] push_data;
  logic [  REC_W-1:0] fail_data;

  // --------------------------------------------------------------------------
  // Arbiter: source 0 first, the others in turn
  // --------------------------------------------------------------------------

  assign others        = {i_err_valid[SOURCES-1:1], 1'b0};
  assign others_masked = others & rr_mask_r;

  always_comb begin
    grant     = '0;
    grant_idx = '0;
    if (i_err_valid[0]) begin
      grant[0] = 1'b1;
    end else if (others_masked != '0) begin
      for (int s = SOURCES - 1; s >= 1; s--) begin
        if (others_masked[s]) begin
          grant     = '0;
          grant[s]  = 1'b1;
          grant_idx = SRC_W'(s);
        end
      end
    end else begin
      for (int s = SOURCES - 1; s >= 1; s--) begin
        if (others[s]) begin
          grant     = '0;
          grant[s]  = 1'b1;
          grant_idx = SRC_W'(s);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '1;
    end else if (grant_idx != '0) begin
      rr_mask_r <= {SOURCES{1'b1}} << (grant_idx + 1'b1);
    end
  end

  // A record that meets a full log is taken and dropped, and the loss is flagged
  assign o_err_ready = i_rst_n ? grant : '0;
  assign push        = (grant != '0) && i_rst_n;
  err_rec_t granted_rec;

  always_comb begin
    granted_rec = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        granted_rec = i_err_rec[s];
      end
    end
  end

  assign push_data = {grant_idx, granted_rec};
  assign fail_data = {SRC_W'(0), i_fail_rec};

  // --------------------------------------------------------------------------
  // Storage, two writes a cycle
  // --------------------------------------------------------------------------

  logic [  REC_W-1:0] mem_r      [PLACES];
  logic [PLACE_W-1:0] rd_ptr_r;
  logic [ PLACES-1:0] wr_place_r;
  logic [  CNT_W-1:0] count_r;
  logic [  CNT_W-1:0] room;
  logic               pop;
  logic               fail_push;
  logic               fail_take;
  logic               rec_take;
  logic [ PLACES-1:0] rec_place;

  // The pop frees its place first, then the failure record is taken ahead
  // of the granted record, which belongs to a later burst when both come
  // from source 0
  assign pop       = i_pop && (count_r != '0);
  assign fail_push = i_fail_valid && i_rst_n;
  assign room      = CNT_W'(DEPTH) - count_r + CNT_W'(pop);
  assign fail_take = fail_push && (room != '0);
  assign rec_take  = push && (room > CNT_W'(fail_take));
  assign rec_place = fail_push ? {wr_place_r[PLACES-2:0], wr_place_r[PLACES-1]} : wr_place_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_place_r <= PLACES'(1);
      count_r <= '0;
    end else begin
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PLACE_W'(PLACES - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      if (fail_take && rec_take) begin
        wr_place_r <= {wr_place_r[PLACES-3:0], wr_place_r[PLACES-1:PLACES-2]};
      end else if (fail_take || rec_take) begin
        wr_place_r <= {wr_place_r[PLACES-2:0], wr_place_r[PLACES-1]};
      end
      count_r <= count_r + CNT_W'(fail_take) + CNT_W'(rec_take) - CNT_W'(pop);
    end
  end

  // Two places beyond DEPTH are never live, so each offered record is
  // written before the pop of the same cycle is known, and the pop reaches
  // only the pointers and the count. This keeps the register port off the
  // write path of the storage. A record that is not taken stays in a free
  // place.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < PLACES; e++) begin
      if (fail_push && wr_place_r[e]) begin
        mem_r[e] <= fail_data;
      end else if (push && rec_place[e]) begin
        mem_r[e] <= push_data;
      end
    end
  end

  // Head read through a decode, so no pointer value reads past the storage
  logic [REC_W-1:0] head_data;

  always_comb begin
    head_data = '0;
    for (int e = 0; e < PLACES; e++) begin
      if (rd_ptr_r == PLACE_W'(e)) begin
        head_data = mem_r[e];
      end
    end
  end

  assign o_empty = (count_r == '0);
  assign o_count = count_r;

  // --------------------------------------------------------------------------
  // Overflow
  // --------------------------------------------------------------------------

  logic lost;

  assign lost = (fail_push && !fail_take) || (push && !rec_take) || (i_err_lost != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
      lost_r     <= 1'b0;
    end else begin
      lost_r <= lost;
      if (lost) begin
        overflow_r <= 1'b1;
      end else if (i_pop) begin
        overflow_r <= 1'b0;
      end
    end
  end

  assign o_overflow    = overflow_r;
  assign o_lost        = lost_r;
  assign o_head_source = o_empty ? '0 : head_data[REC_W-1:$bits(err_rec_t)];
  assign o_head        = o_empty ? '0 : err_rec_t'(head_data[$bits(err_rec_t)-1:0]);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_source0_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid[0] |-> o_err_ready[0]);
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_err_valid) == '0);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_pop_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && push && !fail_push |-> rec_take);
  a_write_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(wr_place_r));
  a_failure_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_take && fail_push |-> fail_take);
`endif

endmodule
