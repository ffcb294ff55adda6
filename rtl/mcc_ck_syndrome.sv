// ============================================================================
// mcc_ck_syndrome.sv : syndromes S0 and S1 of one codeword
// ============================================================================

module mcc_ck_syndrome
  import mcc_pkg::*;
  import mcc_gf_pkg::*;
(
    input  ck_word_t i_word,
    output gf_t      o_s0,
    output gf_t      o_s1
);

  assign o_s0 = ck_s0(i_word);
  assign o_s1 = ck_s1(i_word);

endmodule
