// ============================================================================
// mcc_bw_group_check.sv : burst writer groups hold their bursts
// ============================================================================

// Bound to the burst writer and fed from its ports only. A group is open
// from the cycle in which the burst writer takes it until its leader's burst
// release. Each group taken must hold its burst, so no other open group may
// rewrite the same burst, and each downstream write of the burst writer must
// belong to an open group of that burst (Architecture of the tracker pool and
// Interface specification, section 3.4).
//
// The ports do not show when a group was sealed or granted its burst, nor the
// groups that still wait in the tracker pool, nor recompaction rewrites or
// line reads, which other units issue. Whether a group went oldest first among
// the groups that held their burst is therefore not visible here. The checker
// records each group's age and the order in which the groups were taken, for
// the tests that know which groups waited.
module mcc_bw_group_check
  import mcc_pkg::*;
  import mcc_tb_pkg::*;
#(
  parameter int TRACKERS = 128
) (
  input  logic        i_clk,
  input  logic        i_rst_n,

  // Group input
  input  logic        i_grp_valid,
  input  logic        i_grp_ready,
  input  group_t      i_grp,

  // Downstream requests of the burst writer
  input  logic        i_ds_valid,
  input  logic        i_ds_ready,
  input  ds_req_t     i_ds_req,

  // Burst release by group leader
  input  logic        i_brel_valid,
  input  logic [SLOT_W-1:0] i_brel_slot
);

  // ==========================================================================
  // Open groups, by leader slot
  // ==========================================================================

  bit [BURST_ADDR_W-1:0] open_burst[int unsigned];
  longint unsigned       open_since[int unsigned];

  // A scrub rewrite has no members and is released under the scrub slot, the
  // first slot above the host slots
  function automatic int unsigned leader(group_t grp);
    group_member_t first = group_member_t'(grp.member[0]);
    if (grp.count == 0) return TRACKERS + RSV_SCRUB;
    return int'(first.slot);
  endfunction

  function automatic bit burst_open(bit [BURST_ADDR_W-1:0] burst, output int unsigned slot);
    foreach (open_burst[s])
      if (open_burst[s] == burst) begin
        slot = s;
        return 1'b1;
      end
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    int unsigned other;
    int unsigned lead;
    if (!i_rst_n) begin
      open_burst.delete();
      open_since.delete();
    end else begin
      // A release and a take in one cycle: the release goes first
      if (i_brel_valid) begin
        if (open_burst.exists(int'(i_brel_slot))) begin
          open_burst.delete(int'(i_brel_slot));
          open_since.delete(int'(i_brel_slot));
        end else begin
          fail($sformatf("burst writer releases the burst of slot %0d, which leads no open group",
                         i_brel_slot));
        end
      end
      if (i_ds_valid && i_ds_ready && i_ds_req.write && !burst_open(i_ds_req.burst, other))
        fail($sformatf("burst writer writes burst %08x with no open group of it",
                       i_ds_req.burst));
      if (i_grp_valid && i_grp_ready) begin
        lead = leader(i_grp);
        bw_group_log.push_back('{cycle: cycle, burst: i_grp.burst, age: i_grp.age,
                                 count: i_grp.count, slot: lead});
        if (burst_open(i_grp.burst, other))
          fail($sformatf({"group of slot %0d for burst %08x taken while the group of slot %0d",
                          " taken at %0d still holds it"}, lead, i_grp.burst, other,
                         open_since[other]));
        else if (open_burst.exists(lead))
          fail($sformatf("group of slot %0d taken while that slot leads the open group of %08x",
                         lead, open_burst[lead]));
        open_burst[lead] = i_grp.burst;
        open_since[lead] = cycle;
      end
    end
  end

endmodule
