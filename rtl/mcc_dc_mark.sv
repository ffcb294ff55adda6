// ============================================================================
// mcc_dc_mark.sv : poison marks from the burst writer
// ============================================================================

module mcc_dc_mark
  import mcc_pkg::*;
#(
  parameter int WBQ = 4
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_clear,
  input  logic [AGE_W-1:0]      i_now,

  // Requests from the burst writer
  input  logic                  i_mark_valid,
  output logic                  o_mark_ready,
  input  logic [SEG_W-1:0]      i_mark_seg,
  input  logic [SBURST_W-1:0]   i_mark_sburst,
  input  logic [GRANULES-1:0]   i_mark_gran,
  output logic                  o_mark_done,

  // Pipeline lookup
  output logic                  o_look_valid,
  output logic [SEG_W-1:0]      o_look_seg,
  output logic [AGE_W-1:0]      o_look_age,
  input  logic                  i_look_grant,

  // Compare-stage outcome of the lookup
  input  logic                  i_cmp_valid,
  input  logic                  i_cmp_hit,
  input  logic                  i_cmp_fill_due,
  input  logic [WBQ-1:0]        i_cmp_wbq_wait,
  input  desc_t                 i_cmp_desc,
  output desc_t                 o_cmp_desc,

  // Fills: the mark is applied to any fill of its segment while it waits
  input  logic                  i_fill_install,
  input  logic [SEG_W-1:0]      i_fill_seg,
  input  desc_t                 i_fill_desc,
  output logic                  o_fill_apply,
  output desc_t                 o_fill_desc,
  output logic                  o_block,
  output logic [SEG_W-1:0]      o_block_seg,
  input  logic [WBQ-1:0]        i_wbq_retire,

  // Own read of the descriptor and its write-back
  output logic                  o_rd_valid,
  output logic [SEG_W-1:0]      o_rd_seg,
  output logic [AGE_W-1:0]      o_rd_age,
  input  logic                  i_rd_take,
  input  logic                  i_rd_data,
  input  logic                  i_rd_bad,
  output logic                  o_push_valid,
  output logic [SEG_W-1:0]      o_push_seg,
  output logic [AGE_W-1:0]      o_push_age,
  output desc_t                 o_push_desc,
  input  logic                  i_push_take,
  output logic                  o_idle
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

  mark_state_e          state_r;
  logic [SEG_W-1:0]     seg_r;
  logic [SBURST_W-1:0]  sburst_r;
  logic [GRANULES-1:0]  gran_r;
  logic [AGE_W-1:0]     age_r;
  logic [WBQ-1:0]       wait_r;
  desc_t                desc_r;
  logic                 done_r;

  // ==========================================================================
  // Mark applied to a descriptor
  // ==========================================================================

  function automatic desc_t apply(input desc_t               desc,
                                  input logic [SBURST_W-1:0] sburst,
                                  input logic [GRANULES-1:0] gran);
    logic [2*GRANULES-1:0] ones;
    apply = desc;
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      ones = (2*GRANULES)'((16'd1 << enc_granules(enc_e'(desc.code[l]))) - 16'd1);
      ones = ones << desc.offset[l][2:0];
      if (desc.code[l] != 3'd0 && desc.offset[l][OFFSET_W-1:3] == sburst
          && (ones[GRANULES-1:0] & gran) != '0) begin
        apply.poison[l] = 1'b1;
      end
    end
  endfunction

  assign o_cmp_desc  = apply(i_cmp_desc, sburst_r, gran_r);
  assign o_fill_desc = apply(i_fill_desc, sburst_r, gran_r);

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // A segment with no copy here and no fill under way is read by the mark
  // itself, and fills of it are held off until the marked copy is queued for
  // write-back, so no fill can return a copy without the mark.
  // A fill of the segment can also be installed while the mark is compared,
  // after the lookup found it missing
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
            done_r  <= 1'b1;
          end else begin
            wait_r  <= i_cmp_wbq_wait & ~i_wbq_retire;
            state_r <= ((i_cmp_wbq_wait & ~i_wbq_retire) != '0) ? K_WAIT_WB : K_READ;
          end
        end
        K_WAIT_FILL: begin
          if (i_fill_install && i_fill_seg == seg_r) begin
            state_r <= K_IDLE;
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
      age_r    <= i_now;
    end
    if (state_r == K_DATA && i_rd_data) begin
      desc_r <= o_fill_desc;
    end
  end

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
  assign o_push_valid = (state_r == K_PUSH);
  assign o_push_seg   = seg_r;
  assign o_push_age   = age_r;
  assign o_push_desc  = desc_r;
  assign o_idle       = (state_r == K_IDLE);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_mark_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_mark_valid && !o_mark_ready |=> i_mark_valid && $stable(i_mark_seg)
                                      && $stable(i_mark_sburst) && $stable(i_mark_gran));
  a_cmp_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_cmp_valid |-> state_r == K_CMP);
  a_grant_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_look_grant |-> state_r == K_LOOK);
  a_own_data_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_rd_data |-> state_r == K_DATA);
`endif

endmodule
