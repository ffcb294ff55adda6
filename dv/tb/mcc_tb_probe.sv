// ============================================================================
// mcc_tb_probe.sv : read-only probes for reach checks
// ============================================================================

package mcc_tb_probe_pkg;

  typedef struct {
    longint unsigned cycle;
    int unsigned     slot;
    mcc_pkg::bop_e   kind;
    bit [30:0]       burst;
    bit [7:0]        mask;
  } bop_event_t;

  longint unsigned log_offers[$];

  // Burst-op traffic, recorded only while bop_track is set
  bit              bop_track;
  bop_event_t      bop_lookups[$];
  bop_event_t      bop_arrivals[$];
  bop_event_t      line_issues[$];
  bop_event_t      burst_releases[$];
  longint unsigned mark_dones[$];

  // Segment held in each way of the descriptor cache, kept from its fills
  // and victim takes, so that a set-up can tell whether a segment is cached
  typedef struct {
    bit        valid;
    bit [28:0] segment;
  } way_shadow_t;

  way_shadow_t dc_ways[int unsigned];

  function automatic bit dc_cached(bit [28:0] segment, int unsigned sets);
    dc_cached = 1'b0;
    for (int way = 0; way < mcc_pkg::DESC_WAYS; way++)
      if (dc_ways.exists((segment % sets) * mcc_pkg::DESC_WAYS + way)
          && dc_ways[(segment % sets) * mcc_pkg::DESC_WAYS + way].valid
          && dc_ways[(segment % sets) * mcc_pkg::DESC_WAYS + way].segment == segment)
        dc_cached = 1'b1;
  endfunction

  function automatic void bop_clear();
    bop_lookups.delete();
    bop_arrivals.delete();
    line_issues.delete();
    burst_releases.delete();
    mark_dones.delete();
  endfunction

endpackage

module mcc_tb_log_probe (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_codec_valid
);

  always @(posedge i_clk) begin
    if (i_rst_n && i_codec_valid) mcc_tb_probe_pkg::log_offers.push_back(mcc_tb_pkg::cycle);
  end

endmodule

// Read only: the cycles in which the codec offers a record to the log
bind mcc_regfile mcc_tb_log_probe u_log_probe (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_codec_valid (i_err_valid[0])
);

// ============================================================================
// Burst-op queue and burst check
// ============================================================================

module mcc_tb_lookup_probe
  import mcc_pkg::*;
(
  input logic      i_clk,
  input logic      i_rst_n,
  input logic      i_push,
  input burst_op_t i_bop,
  input logic      i_mark_done
);

  always @(posedge i_clk) begin
    if (i_rst_n && mcc_tb_probe_pkg::bop_track) begin
      // The masks follow the result after its take, so none is recorded here
      if (i_push)
        mcc_tb_probe_pkg::bop_lookups.push_back('{mcc_tb_pkg::cycle, i_bop.slot, i_bop.kind,
                                                  i_bop.burst, '0});
      if (i_mark_done) mcc_tb_probe_pkg::mark_dones.push_back(mcc_tb_pkg::cycle);
    end
  end

endmodule

module mcc_tb_burst_probe
  import mcc_pkg::*;
(
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_take,
  input burst_op_t         i_bop,
  input bop_mask_t         i_bop_mask,
  input logic              i_ds_fire,
  input ds_req_t           i_ds_req,
  input logic              i_brel_valid,
  input logic [SLOT_W-1:0] i_brel_slot
);

  // The poison mask of an arrival is completed one cycle after its take
  bit mask_due = 1'b0;

  always @(posedge i_clk) begin
    if (i_rst_n && mcc_tb_probe_pkg::bop_track && mask_due
        && mcc_tb_probe_pkg::bop_arrivals.size() != 0)
      mcc_tb_probe_pkg::bop_arrivals[$].mask |= i_bop_mask.poison;
    mask_due = 1'b0;
    if (i_rst_n && mcc_tb_probe_pkg::bop_track) begin
      if (i_take) begin
        mcc_tb_probe_pkg::bop_arrivals.push_back('{mcc_tb_pkg::cycle, i_bop.slot, i_bop.kind,
                                                   i_bop.burst, 8'h00});
        mask_due = 1'b1;
      end
      if (i_ds_fire)
        mcc_tb_probe_pkg::line_issues.push_back('{mcc_tb_pkg::cycle, i_ds_req.tag.index, BOP_READ,
                                                  i_ds_req.burst, i_ds_req.ignore});
      if (i_brel_valid)
        mcc_tb_probe_pkg::burst_releases.push_back('{mcc_tb_pkg::cycle, i_brel_slot, BOP_WRITE,
                                                     '0, '0});
    end
  end

endmodule

// ============================================================================
// Descriptor cache contents
// ============================================================================

module mcc_tb_way_probe #(
  parameter int SET_W = 8,
  parameter int WAY_W = 3
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_clear,
  input logic             i_fill,
  input logic [SET_W-1:0] i_fill_set,
  input logic [WAY_W-1:0] i_fill_way,
  input logic [     28:0] i_fill_seg,
  input logic             i_take,
  input logic [SET_W-1:0] i_set,
  input logic [WAY_W-1:0] i_victim
);

  // A fill makes its way valid, and a victim take or init empties it
  always @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mcc_tb_probe_pkg::dc_ways.delete();
    end else begin
      if (i_take)
        mcc_tb_probe_pkg::dc_ways[int'(i_set) * mcc_pkg::DESC_WAYS + int'(i_victim)] = '{1'b0, '0};
      if (i_fill)
        mcc_tb_probe_pkg::dc_ways[int'(i_fill_set) * mcc_pkg::DESC_WAYS + int'(i_fill_way)] =
            '{1'b1, i_fill_seg};
    end
  end

endmodule

// Read only: the fills and victim takes of the entry state
bind mcc_desc_cache mcc_tb_way_probe #(
  .SET_W (SET_W),
  .WAY_W (WAY_W)
) u_way_probe (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_clear    (i_init),
  .i_fill     (fill_write),
  .i_fill_set (fill_set),
  .i_fill_way (fill_way),
  .i_fill_seg (fill_seg),
  .i_take     (miss || promote),
  .i_set      (b_set),
  .i_victim   (victim)
);

// Read only: results pushed into the burst-op queue, with the mark's done pulses
bind mcc_desc_cache mcc_tb_lookup_probe u_lookup_probe (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_push      (bop_push),
  .i_bop       (bop_in),
  .i_mark_done (o_mark_done)
);

// Read only: arrivals at the burst check, line reads issued and burst releases
bind mcc_tp_burst_check mcc_tb_burst_probe u_burst_probe (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_take       (bop_take),
  .i_bop        (i_bop),
  .i_bop_mask   (i_bop_mask),
  .i_ds_fire    (o_ds_valid && i_ds_ready),
  .i_ds_req     (o_ds_req),
  .i_brel_valid (i_brel_valid),
  .i_brel_slot  (i_brel_slot)
);
