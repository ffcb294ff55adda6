// ============================================================================
// mcc_ck_check.sv : check symbols of one RS(10,8) codeword
// ============================================================================

module mcc_ck_check
  import mcc_pkg::*;
  import mcc_gf_pkg::*;
(
    input  gf_t  [DATA_DEVICES-1:0] i_data,
    input  logic                    i_poison,
    output gf_t  [ ECC_DEVICES-1:0] o_check
);

  gf_t check0;
  gf_t check1;

  always_comb begin
    check0 = '0;
    check1 = '0;
    for (int k = 0; k < DATA_DEVICES; k++) begin
      check0 ^= gf_apply(i_data[k], CK_CHECK0_M[k]);
      check1 ^= gf_apply(i_data[k], CK_CHECK1_M[k]);
    end
  end

  // Poison moves the syndromes to (0, POISON_S1)
  assign o_check[0] = check0 ^ (i_poison ? POISON_E : 8'h00);
  assign o_check[1] = check1 ^ (i_poison ? POISON_E : 8'h00);

endmodule
