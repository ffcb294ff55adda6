// ============================================================================
// fv_gran_mask.sv : original against mutated granule mask function
// ============================================================================

// The two functions are cut from the RTL by gran_mask_proof.py, which finds
// them through the file named in the mutant table's row.
module fv_gran_mask
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
(
    input  logic [         2:0] i_gran,
    input  logic [  GRAN_W-1:0] i_size,
    output logic [GRANULES-1:0] o_gold,
    output logic [GRANULES-1:0] o_gate
);

  `include "gran_mask_gold.svh"
  `include "gran_mask_gate.svh"

  assign o_gold = gran_mask_gold(i_gran, i_size);
  assign o_gate = gran_mask_gate(i_gran, i_size);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  always_comb begin
    a_same_mask : assert (o_gold == o_gate);
  end

endmodule
