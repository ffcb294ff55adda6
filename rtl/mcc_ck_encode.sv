// ============================================================================
// mcc_ck_encode.sv : RS(10,8) check symbols for one burst
// ============================================================================

module mcc_ck_encode
  import mcc_pkg::*;
  import mcc_gf_pkg::*;
(
    input  logic [DS_DATA_W-1:0] i_data,
    input  logic [CODEWORDS-1:0] i_poison,
    output logic [DS_USER_W-1:0] o_user
);

  localparam int CW_USER_W = DS_USER_W / CODEWORDS;

  for (genvar j = 0; j < CODEWORDS; j++) begin : g_codeword
    ck_word_t                   word;
    gf_t      [ECC_DEVICES-1:0] check;

    // Check symbols are don't-care inputs here; only the data slice is used
    assign word = ck_extract(i_data, '0, j);

    mcc_ck_check u_check (
        .i_data  (word[DATA_DEVICES-1:0]),
        .i_poison(i_poison[j]),
        .o_check (check)
    );

    always_comb begin
      ck_word_t full;
      full = word;
      full[DATA_DEVICES+:ECC_DEVICES] = check;
      o_user[CW_USER_W*j+:CW_USER_W] = ck_user_bits(full);
    end
  end

endmodule
