// ============================================================================
// tdmc_enc_check.sv : encode stage 1, flags and check bits
// ============================================================================
module tdmc_enc_check
  import tdmc_pkg::*;
(
    input  logic      [BEAT_DATA_W-1:0] data,
    input  cell_pol_e                   pol,
    output logic      [            7:0] hsiao_check,
    output logic      [            7:0] byte_flag,
    output logic                        word_flag,
    output logic      [            6:0] sec_check
);

  tdmc_enc_secded u_secded (
      .data (data),
      .check(hsiao_check)
  );

  tdmc_enc_byteinv u_byteinv (
      .data(data),
      .pol (pol),
      .flag(byte_flag)
  );

  tdmc_enc_wordinv u_wordinv (
      .data (data),
      .pol  (pol),
      .flag (word_flag),
      .check(sec_check)
  );

endmodule
