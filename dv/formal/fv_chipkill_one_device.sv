// ============================================================================
// fv_chipkill_one_device.sv : one-codeword decoder core for the formal proof
// ============================================================================

module fv_chipkill_one_device
  import mcc_pkg::*;
  import mcc_gf_pkg::*;
(
    input logic                    i_clk,
    input gf_t  [DATA_DEVICES-1:0] i_data,
    input logic                    i_poison,
    input logic [   DEV_IDX_W-1:0] i_position,
    input gf_t                     i_error,
    input logic                    i_erase,
    input logic [   DEV_IDX_W-1:0] i_erase_dev
);

  gf_t      [ECC_DEVICES-1:0] check;
  ck_word_t                   sent;
  ck_word_t                   received;
  ck_word_t                   corrected;
  ck_word_t                   hole_corrected;
  gf_t                        s0;
  gf_t                        s1;
  logic                       clean;
  logic                       poisoned;
  logic                       fix;
  logic     [    DEVICES-1:0] where;
  logic     [    DEVICES-1:0] where_poisoned;
  logic                       errors;
  logic     [    DEVICES-1:0] set_live;
  logic     [    DEVICES-1:0] set_hole;

  mcc_ck_check u_check (
      .i_data  (i_data),
      .i_poison(i_poison),
      .o_check (check)
  );

  always_comb begin
    sent = {check, i_data};
    received = sent;
    for (int k = 0; k < DEVICES; k++) begin
      if (i_position == DEV_IDX_W'(k)) begin
        received[k] ^= i_error;
      end
    end
  end

  mcc_ck_syndrome u_syndrome (
      .i_word(received),
      .o_s0  (s0),
      .o_s1  (s1)
  );

  mcc_ck_locate u_locate (
      .i_s0            (s0),
      .i_s1            (s1),
      .i_erase         (i_erase),
      .i_erase_dev     (i_erase_dev),
      .o_clean         (clean),
      .o_poison        (poisoned),
      .o_fix           (fix),
      .o_where         (where),
      .o_where_poisoned(where_poisoned),
      .o_errors        (errors),
      .o_set_live      (set_live),
      .o_set_hole      (set_hole)
  );

  // Correction as the burst decoder applies it
  always_comb begin
    corrected = received;
    for (int k = 0; k < DEVICES; k++) begin
      if ((fix || poisoned) && where[k]) begin
        corrected[k] ^= s0;
      end
    end
  end

  // Correction of a hole on the device of a poisoned codeword's error
  always_comb begin
    hole_corrected = received;
    for (int k = 0; k < DEVICES; k++) begin
      if (where_poisoned[k]) begin
        hole_corrected[k] ^= s0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic normal_fixed;
  logic poison_kept;
  logic erased_fixed;
  logic erased_detects;
  logic never_two;
  logic hole_fixed;
  logic hole_holds_device;

  // Normal mode: any error within one symbol is corrected, or the word is clean
  assign normal_fixed = i_erase || i_poison
                     || (i_error == '0 ? clean && corrected == sent
                                       : fix && where == DEVICES'(1) << i_position
                                         && corrected == sent);

  // Normal mode: poison without an error is reported as poison
  assign poison_kept = i_erase || !i_poison || i_error != '0 || (poisoned && !fix);

  // Erasure mode: an error on the failed device is corrected, poison survives it
  assign erased_fixed = !i_erase || i_position != i_erase_dev
                     || (i_poison ? poisoned && corrected[DATA_DEVICES-1:0] == i_data
                                  : (clean || fix) && corrected == sent);

  // Erasure mode: an error on any other device is never taken as good data
  assign erased_detects = !i_erase || i_position == i_erase_dev || i_poison || i_error == '0
                       || (!clean && !fix);

  logic one_plain;
  logic one_poisoned;

  assign one_plain = $countones(where) <= 1;
  assign one_poisoned = $countones(where_poisoned) <= 1;
  assign never_two    = one_plain && one_poisoned && (where & where_poisoned) == '0
                     && (!i_erase || where_poisoned == '0);

  // Normal mode: a poisoned codeword with an error within one symbol names
  // that device on the poisoned branch, and correcting it gives the poisoned
  // codeword back
  assign hole_fixed = i_erase || !i_poison || i_error == '0
                   || (!clean && !poisoned && where_poisoned == DEVICES'(1) << i_position
                       && hole_corrected == sent);

  // Normal mode: the set of a hole with errors, plain or poisoned branch,
  // always holds the device in error, so a single-device fault never empties
  // the device check's intersection
  assign hole_holds_device = i_erase || i_error == '0
                          || ((where | where_poisoned) & (DEVICES'(1) << i_position)) != '0;

  // An error within one symbol keeps its device in the hole set, and in the
  // live set unless poisoned, in either mode, so a single-device fault never
  // leaves a hole out against the live codewords
  logic sets_hold_device;
  logic sets_agree;

  assign sets_hold_device = set_hole[i_position] && (i_poison || set_live[i_position]);

  // Normal mode: the sets are those located, every device when clean or
  // poisoned
  assign sets_agree = i_erase
                   || (errors == (!clean && !poisoned)
                       && set_live == (errors ? where : '1)
                       && set_hole == (errors ? (where | where_poisoned) : '1));

  // Immediate form for the solver, which checks every input in one step; the
  // concurrent form below is the one simulated
`ifdef SYNTHESIS
  always_comb begin
    assume (i_position < DEV_IDX_W'(DEVICES));
    assume (i_erase_dev < DEV_IDX_W'(DEVICES));
    assert (normal_fixed);
    assert (never_two);
    assert (poison_kept);
    assert (erased_fixed);
    assert (erased_detects);
    assert (hole_fixed);
    assert (hole_holds_device);
    assert (sets_hold_device);
    assert (sets_agree);
  end
`endif

`ifndef SYNTHESIS
  a_one_device :
  assert property (@(posedge i_clk) i_position < DEV_IDX_W'(DEVICES)
                                    && i_erase_dev < DEV_IDX_W'(DEVICES));
  a_never_two :
  assert property (@(posedge i_clk) never_two);
  a_normal_fixed :
  assert property (@(posedge i_clk) normal_fixed);
  a_poison_kept :
  assert property (@(posedge i_clk) poison_kept);
  a_erased_fixed :
  assert property (@(posedge i_clk) erased_fixed);
  a_erased_detects :
  assert property (@(posedge i_clk) erased_detects);
  a_hole_fixed :
  assert property (@(posedge i_clk) hole_fixed);
  a_hole_holds_device :
  assert property (@(posedge i_clk) hole_holds_device);
  a_sets_hold_device :
  assert property (@(posedge i_clk) sets_hold_device);
  a_sets_agree :
  assert property (@(posedge i_clk) sets_agree);
`endif

endmodule
