// ============================================================================
// mon_ds_share.sv : downstream slot shares seen in a top-level run
// ============================================================================

// A second top module beside tb_top. It only reads the arbiter's choice
// signals and prints the shares at the end of the run. With +scrub it sets
// CTRL.SCRUB_EN from the first host request on, so that scrub reads back to
// back (SCRUB_INTERVAL keeps its reset value).

module mon_ds_share;
  import mcc_pkg::*;

  localparam int REQUESTERS = 5;
  localparam int CANDIDATES = REQUESTERS + 4;

  // ==========================================================================
  // Probes
  // ==========================================================================

  logic                            clk;
  logic                            rst_n;
  logic [CANDIDATES-1:0]           cand_valid;
  logic [CANDIDATES-1:0]           eligible;
  logic [CANDIDATES-1:0]           grant;
  ds_req_t [CANDIDATES-1:0]        cand_req;
  logic                            stat_clear;

  assign clk        = tb_top.u_dut.u_mem_arbiter.i_clk;
  assign rst_n      = tb_top.u_dut.u_mem_arbiter.i_rst_n;
  assign cand_valid = tb_top.u_dut.u_mem_arbiter.cand_valid;
  assign eligible   = tb_top.u_dut.u_mem_arbiter.eligible;
  assign grant      = tb_top.u_dut.u_mem_arbiter.grant;
  assign cand_req   = tb_top.u_dut.u_mem_arbiter.cand_req;
  assign stat_clear = tb_top.u_dut.u_regfile.stat_clear;

  // ==========================================================================
  // Scrub switch
  // ==========================================================================

  initial begin
    if ($test$plusargs("scrub")) begin
      wait (tb_top.u_dut.u_regfile.ctrl_r[0] === 1'b1);
      force tb_top.u_dut.u_regfile.o_cfg.scrub_en = 1'b1;
      $display("MONITOR scrub forced on at cycle %0d", mcc_tb_pkg::cycle);
    end
  end

  // ==========================================================================
  // Counts from the statistics clear on
  // ==========================================================================

  longint cycles;
  longint grants;
  longint demand_wait;         // cycles with an eligible demand candidate
  longint grants_while_demand; // grants in those cycles
  longint kind_grants[8];
  longint kind_bg_slots[8];    // background grants while demand waited
  longint pf_wait;             // cycles a prefetch fill was valid and not granted
  longint pf_wait_lost[8];     // of those, the kind that took a background slot
  longint pf_wait_demand;      // of those, a demand grant
  longint pf_wait_idle;        // of those, no grant
  bit     counting;

  always @(posedge clk) begin
    logic demand_any;
    logic pf_valid;
    int   granted;
    if (!rst_n) begin
      counting <= 1'b0;
    end else begin
      if (stat_clear) begin
        counting            <= 1'b1;
        cycles              = 0;
        grants              = 0;
        demand_wait         = 0;
        grants_while_demand = 0;
        pf_wait             = 0;
        pf_wait_demand      = 0;
        pf_wait_idle        = 0;
        for (int k = 0; k < 8; k++) begin
          kind_grants[k]   = 0;
          kind_bg_slots[k] = 0;
          pf_wait_lost[k]  = 0;
        end
      end else if (counting) begin
        demand_any = 1'b0;
        pf_valid   = 1'b0;
        granted    = -1;
        for (int c = 0; c < CANDIDATES; c++) begin
          if (eligible[c] && !cand_req[c].background) demand_any = 1'b1;
          if (cand_valid[c] && cand_req[c].background && cand_req[c].tag.kind == TAG_PF) begin
            pf_valid = 1'b1;
          end
          if (grant[c]) granted = c;
        end
        cycles++;
        if (demand_any) demand_wait++;
        if (granted >= 0) begin
          grants++;
          kind_grants[int'(cand_req[granted].tag.kind)]++;
          if (demand_any) begin
            grants_while_demand++;
            if (cand_req[granted].background) kind_bg_slots[int'(cand_req[granted].tag.kind)]++;
          end
        end
        if (pf_valid && !(granted >= 0 && cand_req[granted].tag.kind == TAG_PF)) begin
          pf_wait++;
          if (granted < 0) pf_wait_idle++;
          else if (cand_req[granted].background) pf_wait_lost[int'(cand_req[granted].tag.kind)]++;
          else pf_wait_demand++;
        end
      end
    end
  end

  function automatic real share(longint part, longint whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  final begin
    $display("MONITOR cycles %0d, grants %0d, cycles with demand waiting %0d, grants then %0d",
             cycles, grants, demand_wait, grants_while_demand);
    $display("MONITOR prefetch fills %0d = %0.2f%% of grants, %0.2f%% of grants while demand waited",
             kind_grants[TAG_PF], share(kind_grants[TAG_PF], grants),
             share(kind_bg_slots[TAG_PF], grants_while_demand));
    $display("MONITOR background slots while demand waited: prefetch %0d, scrub %0d, recompaction %0d",
             kind_bg_slots[TAG_PF], kind_bg_slots[TAG_SCRUB], kind_bg_slots[TAG_RECOMP]);
    $display("MONITOR scrub %0d = %0.2f%% of grants, recompaction %0d = %0.2f%%",
             kind_grants[TAG_SCRUB], share(kind_grants[TAG_SCRUB], grants),
             kind_grants[TAG_RECOMP], share(kind_grants[TAG_RECOMP], grants));
    $display("MONITOR prefetch fill waiting %0d cycles: demand granted %0d, scrub %0d, recompaction %0d, none %0d",
             pf_wait, pf_wait_demand, pf_wait_lost[TAG_SCRUB], pf_wait_lost[TAG_RECOMP],
             pf_wait_idle);
  end

endmodule
