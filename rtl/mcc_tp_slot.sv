// ============================================================================
// mcc_tp_slot.sv : state of one host tracker slot
// ============================================================================

module mcc_tp_slot
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input logic       i_alloc,
    input logic       i_alloc_write,
    input logic       i_alloc_partial,
    input logic [1:0] i_alloc_err,
    input logic       i_alloc_direct,   // sent to the pipeline at once

    // Compressor output for this slot
    input logic              i_cmp_done,
    input logic              i_cmp_second,
    input logic [       2:0] i_cmp_code,
    input logic [GRAN_W-1:0] i_cmp_size,

    // Pipeline request taken from slot state
    input logic i_pipe_take,
    input logic i_park_take,  // read line taken from a parked write

    // Burst-check result for this slot
    input logic              i_bop,
    input bop_e              i_bop_kind,
    input logic [       2:0] i_bop_gran,
    input logic [       2:0] i_bop_code,
    input logic [GRAN_W-1:0] i_bop_size,
    input logic              i_bop_marked,  // BOP_ERROR for a marked line, not a bad descriptor

    // Line returned to the host port (read data or old line)
    input logic            i_ret,
    input logic      [1:0] i_ret_resp,
    input err_type_e       i_ret_kind,

    // Partial-write merge
    input logic i_mrg_take,
    input logic i_mrg_in,

    // Write completion and release
    input logic       i_bw_done,
    input logic [1:0] i_bw_done_resp,
    input logic       i_wdone_emit,
    input logic       i_rsent,
    input logic       i_unpark,
    input logic       i_unpark_parked,  // reaches a slot that is parked already
    input logic       i_burst_hold,
    input logic       i_lent,           // buffered line read or kept for a read

    output slot_phase_e              o_phase,
    output logic                     o_write,
    output logic                     o_partial,
    output pipe_op_e                 o_op,
    output logic        [       2:0] o_code,
    output logic        [GRAN_W-1:0] o_size,
    output logic        [       2:0] o_gran,
    output logic        [       1:0] o_resp,
    output err_type_e                o_err_kind,
    output logic                     o_wbuf_ok,
    output logic                     o_in_check,  // holds its line in the line check
    output logic                     o_leave,     // leaves the line check this cycle
    output logic                     o_park,      // parked this cycle
    output logic                     o_retry,     // queued again by an unpark
    output logic                     o_release
);

  slot_phase_e              phase_r;
  slot_phase_e              phase_nxt;
  logic                     write_r;
  logic                     partial_r;
  pipe_op_e                 op_r;
  pipe_op_e                 op_nxt;
  logic        [       2:0] code_r;
  logic        [GRAN_W-1:0] size_r;
  logic        [       2:0] gran_r;
  logic        [       1:0] resp_r;
  logic        [       1:0] resp_nxt;
  err_type_e                kind_r;
  err_type_e                kind_nxt;
  logic                     wbuf_ok_r;
  logic                     check_r;
  logic                     unpark_seen_r;
  logic                     retry_r;

  function automatic err_type_e alloc_kind(input logic [1:0] err);
    alloc_kind = (err == RESP_DECERR) ? ERR_DECODE : ERR_NOT_INIT;
  endfunction

  // ==========================================================================
  // Phase
  // ==========================================================================

  always_comb begin
    phase_nxt = phase_r;
    op_nxt    = op_r;
    resp_nxt  = resp_r;
    kind_nxt  = kind_r;
    o_release = 1'b0;
    o_leave   = 1'b0;
    o_park    = 1'b0;

    unique case (phase_r)
      PH_FREE: begin
        if (i_alloc) begin
          resp_nxt = i_alloc_err;
          kind_nxt = alloc_kind(i_alloc_err);
          if (i_alloc_err != RESP_OKAY) begin
            phase_nxt = i_alloc_write ? PH_DONE : PH_ZERO;
          end else if (i_alloc_write && !i_alloc_partial) begin
            phase_nxt = PH_COMPRESS;
            op_nxt    = OP_WRITE;
          end else begin
            phase_nxt = i_alloc_direct ? PH_PIPE : PH_QUEUE;
            op_nxt    = i_alloc_write ? OP_PREAD : OP_READ;
          end
        end
      end

      PH_COMPRESS: begin
        if (i_cmp_done) begin
          phase_nxt = PH_QUEUE;
          op_nxt    = i_cmp_second ? OP_PWRITE : OP_WRITE;
        end
      end

      PH_QUEUE: begin
        if (i_pipe_take) begin
          phase_nxt = PH_PIPE;
        end else if (i_park_take) begin
          phase_nxt = PH_TAKE;
        end
      end

      PH_PIPE: begin
        if (i_bop) begin
          unique case (i_bop_kind)
            BOP_READ:  phase_nxt = PH_READ;
            BOP_WRITE: phase_nxt = PH_GROUP;
            BOP_PARK: begin
              phase_nxt = (i_unpark || unpark_seen_r) ? PH_QUEUE : PH_PARK;
              o_park    = !(i_unpark || unpark_seen_r);
            end
            BOP_ERROR: begin
              resp_nxt  = RESP_SLVERR;
              kind_nxt  = i_bop_marked ? ERR_POISON_READ : ERR_BAD_DESC;
              phase_nxt = write_r ? PH_DONE : PH_ZERO;
            end
            default: begin
              resp_nxt  = RESP_OKAY;
              phase_nxt = (op_r == OP_WRITE || op_r == OP_PWRITE) ? PH_DONE : PH_ZERO;
            end
          endcase
          if ((i_bop_kind == BOP_ERROR && write_r)
              || (i_bop_kind == BOP_DONE_ZERO && (op_r == OP_WRITE || op_r == OP_PWRITE))) begin
            o_leave = 1'b1;
          end
        end
      end

      PH_READ, PH_ZERO, PH_TAKE: begin
        if (i_ret) begin
          resp_nxt = i_ret_resp;
          kind_nxt = i_ret_kind;
          if (!partial_r) begin
            phase_nxt = PH_SEND;
            o_leave   = 1'b1;
          end else if (i_ret_resp != RESP_OKAY) begin
            phase_nxt = PH_DONE;
            o_leave   = 1'b1;
          end else begin
            phase_nxt = PH_MERGE;
          end
        end
      end

      PH_MERGE: begin
        if (i_mrg_take) begin
          phase_nxt = PH_MERGING;
        end
      end

      PH_MERGING: begin
        if (i_mrg_in) begin
          phase_nxt = PH_COMPRESS;
        end
      end

      PH_GROUP: begin
        if (i_bw_done) begin
          phase_nxt = PH_DONE;
          resp_nxt  = i_bw_done_resp;
          kind_nxt  = ERR_DS_RESP;
          o_leave   = 1'b1;
        end
      end

      PH_PARK: begin
        if (i_unpark || i_unpark_parked) begin
          phase_nxt = PH_QUEUE;
        end
      end

      PH_DONE: begin
        if (i_wdone_emit) begin
          if (i_burst_hold || i_lent) begin
            phase_nxt = PH_HOLD;
          end else begin
            phase_nxt = PH_FREE;
            o_release = 1'b1;
          end
        end
      end

      PH_HOLD: begin
        if (!i_burst_hold && !i_lent) begin
          phase_nxt = PH_FREE;
          o_release = 1'b1;
        end
      end

      PH_SEND: begin
        if (i_rsent) begin
          phase_nxt = PH_FREE;
          o_release = 1'b1;
        end
      end

      default: begin
        phase_nxt = phase_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= PH_FREE;
      check_r       <= 1'b0;
      wbuf_ok_r     <= 1'b0;
      unpark_seen_r <= 1'b0;
      retry_r       <= 1'b0;
    end else begin
      phase_r <= phase_nxt;

      // An unpark seen in PH_PIPE turns a later park result into a retry,
      // because that result can wait in the pipeline's output queue past it
      unpark_seen_r <= (phase_r == PH_PIPE) && !i_bop && (unpark_seen_r || i_unpark);

      if (phase_nxt == PH_QUEUE && (phase_r == PH_PARK || phase_r == PH_PIPE)) begin
        retry_r <= 1'b1;
      end else if (i_pipe_take) begin
        retry_r <= 1'b0;
      end

      if (i_alloc && phase_r == PH_FREE) begin
        check_r   <= (i_alloc_err == RESP_OKAY);
        wbuf_ok_r <= 1'b0;
      end else begin
        if (o_leave) begin
          check_r <= 1'b0;
        end
        if (i_cmp_done) begin
          wbuf_ok_r <= 1'b1;
        end else if (i_mrg_in) begin
          wbuf_ok_r <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Slot fields
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    op_r   <= op_nxt;
    resp_r <= resp_nxt;
    kind_r <= kind_nxt;
    if (i_alloc && phase_r == PH_FREE) begin
      write_r   <= i_alloc_write;
      partial_r <= i_alloc_partial;
      code_r    <= '0;
      size_r    <= '0;
      gran_r    <= '0;
    end
    if (i_cmp_done && (phase_r == PH_COMPRESS)) begin
      code_r <= i_cmp_code;
      size_r <= i_cmp_size;
    end
    if (i_bop && phase_r == PH_PIPE) begin
      gran_r <= i_bop_gran;
      if (i_bop_kind == BOP_READ) begin
        code_r <= i_bop_code;
        size_r <= i_bop_size;
      end
    end
  end

  assign o_phase    = phase_r;
  assign o_write    = write_r;
  assign o_partial  = partial_r;
  assign o_op       = op_r;
  assign o_code     = code_r;
  assign o_size     = size_r;
  assign o_gran     = gran_r;
  assign o_resp     = resp_r;
  assign o_err_kind = kind_r;
  assign o_wbuf_ok  = wbuf_ok_r;
  assign o_in_check = check_r;
  assign o_retry    = retry_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_lent_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lent |-> !o_release && write_r);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> phase_r == PH_FREE);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release |-> phase_r != PH_FREE && !i_alloc);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release |=> phase_r == PH_FREE && !o_release);
  a_bop_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bop |-> phase_r == PH_PIPE);
  a_ret_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ret |-> phase_r == PH_READ || phase_r == PH_ZERO || phase_r == PH_TAKE);
  a_park_take_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_take |-> phase_r == PH_QUEUE && !write_r && !partial_r && !i_pipe_take);
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bw_done |-> phase_r == PH_GROUP);
  a_rsent_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsent |-> phase_r == PH_SEND);
  a_read_no_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bop && i_bop_kind == BOP_PARK |-> write_r);
  a_retry_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retry_r |-> write_r && phase_r == PH_QUEUE);
  a_mrg_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mrg_in |-> phase_r == PH_MERGING);
`endif

endmodule
