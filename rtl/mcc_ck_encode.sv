// ============================================================================
// mcc_ck_encode.sv : RS(10,8) check symbols for one burst
// ============================================================================

module mcc_ck_encode
  import mcc_pkg::*;
(
  input  logic [DS_DATA_W-1:0]  i_data,
  input  logic [CODEWORDS-1:0]  i_poison,
  output logic [DS_USER_W-1:0]  o_user
);

endmodule
