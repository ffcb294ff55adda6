// ============================================================================
// mcc_ck_locate.sv : single-error and erasure locator for one codeword
// ============================================================================

module mcc_ck_locate
  import mcc_pkg::*;
  import mcc_gf_pkg::*;
(
    input  gf_t                  i_s0,
    input  gf_t                  i_s1,
    input  logic                 i_erase,
    input  logic [DEV_IDX_W-1:0] i_erase_dev,
    output logic                 o_clean,
    output logic                 o_poison,
    output logic                 o_fix,
    output logic [  DEVICES-1:0] o_where,
    output logic [  DEVICES-1:0] o_where_poisoned,
    // Normal-mode sets, independent of i_erase
    output logic                 o_errors,
    output logic [  DEVICES-1:0] o_set_live,
    output logic [  DEVICES-1:0] o_set_hole
);

  gf_t  [DEVICES-1:0] scaled;
  logic [DEVICES-1:0] match;
  logic [DEVICES-1:0] match_poisoned;
  logic               s0_zero;
  gf_t                residue;

  // S0 times every locator; a single error at k gives S1 = S0 X_k
  always_comb begin
    for (int k = 0; k < DEVICES; k++) begin
      scaled[k]         = gf_apply(i_s0, CK_LOCATOR_M[k]);
      match[k]          = (scaled[k] == i_s1);
      match_poisoned[k] = (scaled[k] == (i_s1 ^ POISON_S1));
    end
  end

  assign s0_zero = (i_s0 == '0);
  assign o_clean = s0_zero && (i_s1 == '0);

  // Neither clean nor poisoned in normal mode. With S0 zero every device
  // matches a clean codeword and every poisoned one a poisoned codeword, so
  // both sets are then every device or none.
  assign o_errors   = !(s0_zero && (i_s1 == '0 || i_s1 == POISON_S1));
  assign o_set_live = s0_zero ? (match | match_poisoned) : match;
  assign o_set_hole = match | match_poisoned;

  // Erasure: S0 is the failed device's error and the residue what is left
  always_comb begin
    residue = i_s1;
    for (int k = 0; k < DEVICES; k++) begin
      if (i_erase_dev == DEV_IDX_W'(k)) begin
        residue = i_s1 ^ scaled[k];
      end
    end
  end

  // A poisoned codeword with an error e at k gives S0 = e, S1 = P + e X_k
  always_comb begin
    o_where          = '0;
    o_where_poisoned = '0;
    if (i_erase) begin
      o_poison = (residue == POISON_S1);
      o_fix    = !s0_zero && (residue == '0);
      for (int k = 0; k < DEVICES; k++) begin
        o_where[k] = (i_erase_dev == DEV_IDX_W'(k)) && (o_fix || o_poison);
      end
    end else begin
      o_poison         = s0_zero && (i_s1 == POISON_S1);
      o_fix            = !s0_zero && (match != '0);
      o_where          = s0_zero ? '0 : match;
      o_where_poisoned = s0_zero ? '0 : match_poisoned;
    end
  end

endmodule
