// ============================================================================
// mcc_dc_mark.sv : poison marks from the burst writer
// ============================================================================

module mcc_dc_mark
  import mcc_pkg::*;
#(
  parameter int WBQ  = 4,
  parameter int BOPQ = 4
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_clear,
  input  logic [AGE_W-1:0]        i_now,

  // Requests from the burst writer
  input  logic                    i_mark_valid,
  output logic                    o_mark_ready,
  input  logic [SEG_W-1:0]        i_mark_seg,
  input  logic [SBURST_W-1:0]     i_mark_sburst,
  input  logic [GRANULES-1:0]     i_mark_gran,
  input  logic [BURST_ADDR_W-1:0] i_mark_burst,
  output logic                    o_mark_done,
  output logic [BURST_ADDR_W-1:0] o_done_burst,
  output logic [GRANULES-1:0]     o_done_gran,

  // Writes placed in the marked burst and not yet done
  output logic [SEG_W-1:0]        o_busy_seg,
  output logic [SBURST_W-1:0]     o_busy_sburst,
  input  logic [GRANULES-1:0]     i_busy_gran,
  input  logic                    i_bop_push,
  input  logic                    i_bop_write,
  input  logic [SEG_W-1:0]        i_bop_seg,
  input  logic [SBURST_W-1:0]     i_bop_sburst,
  input  logic [2:0]              i_bop_gran,
  input  logic [GRAN_W-1:0]       i_bop_size,
  input  logic                    i_bop_pop,

  // Pipeline lookup
  output logic                    o_look_valid,
  output logic [SEG_W-1:0]        o_look_seg,
  output logic [AGE_W-1:0]        o_look_age,
  input  logic                    i_look_grant,

  // Compare-stage outcome of the lookup
  input  logic                    i_cmp_valid,
  input  logic                    i_cmp_hit,
  input  logic                    i_cmp_fill_due,
  input  logic [WBQ-1:0]          i_cmp_wbq_wait,
  input  desc_t                   i_cmp_desc,
  output desc_t                   o_cmp_desc,
  output logic                    o_pf_drop,

  // Fills: the mark is applied to any fill of its segment while it waits
  input  logic                    i_fill_install,
  input  logic [SEG_W-1:0]        i_fill_seg,
  input  desc_t                   i_fill_desc,
  output logic                    o_fill_apply,
  output desc_t                   o_fill_desc,
  output logic                    o_block,
  output logic [SEG_W-1:0]        o_block_seg,
  input  logic [WBQ-1:0]          i_wbq_retire,

  // Own read of the descriptor and its write-back
  output logic                    o_rd_valid,
  output logic [SEG_W-1:0]        o_rd_seg,
  output logic [AGE_W-1:0]        o_rd_age,
  input  logic                    i_rd_take,
  output logic                    o_rd_busy,
  input  logic                    i_rd_data,
  input  logic                    i_rd_bad,
  output logic                    o_push_valid,
  output logic [SEG_W-1:0]        o_push_seg,
  output logic [AGE_W-1:0]        o_push_age,
  output desc_t                   o_push_desc,
  input  logic                    i_push_take,
  output logic                    o_idle
);

  typedef enum logic [2:0] {
    K_IDLE      = 3'd0,
    K_LOOK      = 3'd1,
    K_CMP       = 3'd2,
    K_WAIT_FILL = 3'd3,
    K_WAIT_WB   = 3'd4,
    K_READ      = 3'd5,
    K_DATA      = 3'd6,
    K_PUSH      = 3'd7
  } mark_state_e;

  mark_state_e             state_r;
  logic [SEG_W-1:0]        seg_r;
  logic [SBURST_W-1:0]     sburst_r;
  logic [GRANULES-1:0]     gran_r;
  logic [BURST_ADDR_W-1:0] burst_r;
  logic [GRANULES-1:0]     busy_r;
  logic [AGE_W-1:0]        age_r;
  logic [WBQ-1:0]          wait_r;
  desc_t                   desc_r;
  logic                    done_r;

  // ==========================================================================
  // Writes placed in the marked burst
  // ==========================================================================

  // Shadow of the result queue, so that a write placed before the mark and
  // not yet taken by the tracker pool is seen as well. Entries keep the
  // first granule and the size, and the mask is formed after the register.
  localparam int BOPQ_W = $clog2(BOPQ);

  logic [BOPQ-1:0]                shadow_write_r;
  logic [BOPQ-1:0][SEG_W-1:0]     shadow_seg_r;
  logic [BOPQ-1:0][SBURST_W-1:0]  shadow_sburst_r;
  logic [BOPQ-1:0][2:0]           shadow_first_r;
  logic [BOPQ-1:0][GRAN_W-1:0]    shadow_size_r;
  logic [BOPQ_W-1:0]              shadow_head_r;
  logic [BOPQ_W-1:0]              shadow_tail_r;
  logic                           popped_write_r;
  logic [SEG_W-1:0]               popped_seg_r;
  logic [SBURST_W-1:0]            popped_sburst_r;
  logic [2:0]                     popped_first_r;
  logic [GRAN_W-1:0]              popped_size_r;
  logic [GRANULES-1:0]            queued_gran;
  logic [GRANULES-1:0]            busy_gran;
  logic [GRANULES-1:0]            mark_gran;

  function automatic logic [GRANULES-1:0] gran_mask(input logic [2:0]        first,
                                                    input logic [GRAN_W-1:0] count);
    logic [2*GRANULES-1:0] ones;
    ones      = (2*GRANULES)'((16'd1 << count) - 16'd1);
    ones      = ones << first;
    gran_mask = ones[GRANULES-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shadow_write_r <= '0;
      shadow_head_r  <= '0;
      shadow_tail_r  <= '0;
      popped_write_r <= 1'b0;
    end else begin
      popped_write_r <= i_bop_pop && shadow_write_r[shadow_head_r];
      if (i_bop_pop) begin
        shadow_write_r[shadow_head_r] <= 1'b0;
        shadow_head_r                 <= shadow_head_r + 1'b1;
      end
      if (i_bop_push) begin
        shadow_write_r[shadow_tail_r] <= i_bop_write;
        shadow_tail_r                 <= shadow_tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bop_push) begin
      shadow_seg_r[shadow_tail_r]    <= i_bop_seg;
      shadow_sburst_r[shadow_tail_r] <= i_bop_sburst;
      shadow_first_r[shadow_tail_r]  <= i_bop_gran;
      shadow_size_r[shadow_tail_r]   <= i_bop_size;
    end
    if (i_bop_pop) begin
      popped_seg_r    <= shadow_seg_r[shadow_head_r];
      popped_sburst_r <= shadow_sburst_r[shadow_head_r];
      popped_first_r  <= shadow_first_r[shadow_head_r];
      popped_size_r   <= shadow_size_r[shadow_head_r];
    end
  end

  // Writes queued at the mark's grant, one cycle late. The queue now holds
  // those still queued and every one pushed in that cycle, and the one popped
  // in that cycle waits in its own register. The segment and burst are
  // stable from the grant on, so the late compare gives the same answer.
  always_comb begin
    queued_gran = '0;
    for (int e = 0; e < BOPQ; e++) begin
      if (shadow_write_r[e] && shadow_seg_r[e] == seg_r && shadow_sburst_r[e] == sburst_r) begin
        queued_gran = queued_gran | gran_mask(shadow_first_r[e], shadow_size_r[e]);
      end
    end
    if (popped_write_r && popped_seg_r == seg_r && popped_sburst_r == sburst_r) begin
      queued_gran = queued_gran | gran_mask(popped_first_r, popped_size_r);
    end
  end

  assign o_done_burst = burst_r;
  assign o_done_gran  = mark_gran;

  // Both answers are one cycle old at the compare stage, which covers every
  // write placed up to the lookup's own grant
  assign o_busy_seg    = seg_r;
  assign o_busy_sburst = sburst_r;
  assign busy_gran     = (state_r == K_CMP) ? (queued_gran | i_busy_gran) : busy_r;

  // ==========================================================================
  // Mark applied to a descriptor
  // ==========================================================================

  // A write placed in the burst after the group cannot pass the group, so its
  // granules are still busy here, and its line is left unmarked. If the
  // segment no longer maps the burst, every line in it was placed later.
  function automatic desc_t apply(input desc_t                   desc,
                                  input logic [BURST_ADDR_W-1:0] burst,
                                  input logic [SBURST_W-1:0]     sburst,
                                  input logic [GRANULES-1:0]     gran);
    logic [2*GRANULES-1:0] ones;
    apply = desc;
    if ({desc.chunk[sburst[SBURST_W-1:3]], sburst[2:0]} == burst) begin
      for (int l = 0; l < LINES_PER_SEG; l++) begin
        ones = (2*GRANULES)'((16'd1 << enc_granules(enc_e'(desc.code[l]))) - 16'd1);
        ones = ones << desc.offset[l][2:0];
        if (desc.code[l] != 3'd0 && desc.offset[l][OFFSET_W-1:3] == sburst
            && (ones[GRANULES-1:0] & gran) != '0) begin
          apply.poison[l] = 1'b1;
        end
      end
    end
  endfunction

  assign mark_gran   = gran_r & ~busy_gran;
  assign o_cmp_desc  = apply(i_cmp_desc, burst_r, sburst_r, mark_gran);
  assign o_fill_desc = apply(i_fill_desc, burst_r, sburst_r, mark_gran);

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // A segment with no copy here and no fill under way is read by the mark
  // itself, and fills of it are held off until the marked copy is queued for
  // write-back, so no fill can return a copy without the mark.
  // A fill of the segment can also be installed while the mark is compared,
  // after the lookup found it missing. A mark that waits for a fill is done
  // when the fill is installed, so one mark at most is ever pending.
  assign o_fill_apply = ((state_r == K_CMP) || (state_r == K_WAIT_FILL)) && i_fill_install
                      && (i_fill_seg == seg_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= K_IDLE;
      done_r  <= 1'b0;
      wait_r  <= '0;
    end else begin
      done_r <= 1'b0;
      wait_r <= wait_r & ~i_wbq_retire;
      case (state_r)
        K_IDLE: begin
          if (i_mark_valid) begin
            state_r <= K_LOOK;
          end
        end
        K_LOOK: begin
          if (i_look_grant) begin
            state_r <= K_CMP;
          end
        end
        K_CMP: begin
          if (o_fill_apply || i_cmp_hit) begin
            state_r <= K_IDLE;
            done_r  <= 1'b1;
          end else if (i_cmp_fill_due) begin
            state_r <= K_WAIT_FILL;
          end else begin
            wait_r  <= i_cmp_wbq_wait & ~i_wbq_retire;
            state_r <= ((i_cmp_wbq_wait & ~i_wbq_retire) != '0) ? K_WAIT_WB : K_READ;
          end
        end
        K_WAIT_FILL: begin
          if (i_fill_install && i_fill_seg == seg_r) begin
            state_r <= K_IDLE;
            done_r  <= 1'b1;
          end
        end
        K_WAIT_WB: begin
          if ((wait_r & ~i_wbq_retire) == '0) begin
            state_r <= K_READ;
          end
        end
        K_READ: begin
          if (i_rd_take) begin
            state_r <= K_DATA;
          end
        end
        K_DATA: begin
          // An uncorrectable copy is left as it is, and its fill marks it bad
          if (i_rd_data) begin
            state_r <= i_rd_bad ? K_IDLE : K_PUSH;
            done_r  <= i_rd_bad;
          end
        end
        K_PUSH: begin
          if (i_push_take) begin
            state_r <= K_IDLE;
            done_r  <= 1'b1;
          end
        end
        default: begin
          state_r <= K_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == K_IDLE && i_mark_valid) begin
      seg_r    <= i_mark_seg;
      sburst_r <= i_mark_sburst;
      gran_r   <= i_mark_gran;
      burst_r  <= i_mark_burst;
      age_r    <= i_now;
    end
    if (state_r == K_CMP) begin
      busy_r <= busy_gran;
    end
    if (state_r == K_DATA && i_rd_data) begin
      desc_r <= o_fill_desc;
    end
  end

  // A prefetch of the segment found here may have read the copy without the
  // mark, so its fill is dropped. Later probes wait for the write-back.
  assign o_pf_drop    = (state_r == K_CMP) && !o_fill_apply && !i_cmp_hit && !i_cmp_fill_due;

  assign o_mark_ready = (state_r == K_IDLE);
  assign o_mark_done  = done_r;
  assign o_look_valid = (state_r == K_LOOK);
  assign o_look_seg   = seg_r;
  assign o_look_age   = age_r;
  // Held from the compare stage on, so the block does not depend on the
  // compare result in the same cycle
  assign o_block      = (state_r == K_CMP) || (state_r == K_WAIT_WB) || (state_r == K_READ)
                      || (state_r == K_DATA) || (state_r == K_PUSH);
  assign o_block_seg  = seg_r;
  assign o_rd_valid   = (state_r == K_READ);
  assign o_rd_seg     = seg_r;
  assign o_rd_age     = age_r;
  assign o_rd_busy    = (state_r == K_DATA);
  assign o_push_valid = (state_r == K_PUSH);
  assign o_push_seg   = seg_r;
  assign o_push_age   = age_r;
  assign o_push_desc  = desc_r;
  assign o_idle       = (state_r == K_IDLE);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((BOPQ & (BOPQ - 1)) == 0 && BOPQ >= 2)
    else $error("mcc_dc_mark: BOPQ must be a power of two");
  end

  a_mark_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_mark_valid && !o_mark_ready |=> i_mark_valid && $stable(i_mark_seg)
                                      && $stable(i_mark_sburst) && $stable(i_mark_gran));

  // Shadow entries in use, which follow the result queue
  logic [BOPQ_W:0] shadow_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shadow_count_r <= '0;
    end else begin
      shadow_count_r <= shadow_count_r + (BOPQ_W+1)'(i_bop_push) - (BOPQ_W+1)'(i_bop_pop);
    end
  end

  a_shadow_pop_queued : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_bop_pop |-> shadow_count_r != '0);
  a_shadow_push_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_bop_push |-> 32'(shadow_count_r) < BOPQ || i_bop_pop);

  // The late compare gives the answer of the grant cycle: the writes queued
  // or pushed then, matched against the mark in that cycle
  logic [GRANULES-1:0] grant_gran;
  logic [GRANULES-1:0] grant_gran_r;

  always_comb begin
    grant_gran = '0;
    for (int e = 0; e < BOPQ; e++) begin
      if (shadow_write_r[e] && shadow_seg_r[e] == seg_r && shadow_sburst_r[e] == sburst_r) begin
        grant_gran = grant_gran | gran_mask(shadow_first_r[e], shadow_size_r[e]);
      end
    end
    if (i_bop_push && i_bop_write && i_bop_seg == seg_r && i_bop_sburst == sburst_r) begin
      grant_gran = grant_gran | gran_mask(i_bop_gran, i_bop_size);
    end
  end

  always_ff @(posedge i_clk) begin
    grant_gran_r <= grant_gran;
  end

  a_queued_as_granted : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    state_r == K_CMP |-> queued_gran == grant_gran_r);

  a_cmp_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_cmp_valid |-> state_r == K_CMP);
  a_grant_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_look_grant |-> state_r == K_LOOK);
  a_own_data_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_rd_data |-> state_r == K_DATA);

  // Accepted marks not yet done
  logic [1:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + 2'(i_mark_valid && o_mark_ready) - 2'(o_mark_done);
    end
  end

  a_one_mark_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    pending_r <= 2'd1);
  a_done_owed : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_mark_done |-> pending_r == 2'd1);

  // A line whose granules a later write holds is never marked, and nothing
  // is marked outside the burst that was written poisoned
  function automatic logic [LINES_PER_SEG-1:0] lines_in(
      input logic [LINES_PER_SEG-1:0][2:0]          code,
      input logic [LINES_PER_SEG-1:0][OFFSET_W-1:0] offset,
      input logic [GRANULES-1:0]                    gran);
    lines_in = '0;
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      if (code[l] != 3'd0 && offset[l][OFFSET_W-1:3] == sburst_r
          && (gran_mask(offset[l][2:0], enc_granules(enc_e'(code[l]))) & gran) != '0) begin
        lines_in[l] = 1'b1;
      end
    end
  endfunction

  a_cmp_skips_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_cmp_valid && i_cmp_hit |->
      ((o_cmp_desc.poison & ~i_cmp_desc.poison) & ~lines_in(i_cmp_desc.code, i_cmp_desc.offset, gran_r & ~busy_gran)) == '0);
  a_fill_skips_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_fill_apply || (state_r == K_DATA && i_rd_data) |->
      ((o_fill_desc.poison & ~i_fill_desc.poison) & ~lines_in(i_fill_desc.code, i_fill_desc.offset, gran_r & ~busy_gran)) == '0);
  a_pf_drop_own_read : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_pf_drop |=> state_r == K_READ || state_r == K_WAIT_WB);
`endif

endmodule
