// ============================================================================
// tdmc_dec_syndrome.sv : decode stage 1, DBI undo and syndromes
// ============================================================================
module tdmc_dec_syndrome
  import tdmc_pkg::*;
(
    input  code_mode_e              mode,
    input  cell_pol_e               pol,
    input  logic                    dbi_en,
    input  logic       [BEAT_W-1:0] bus,
    input  logic       [ LANES-1:0] dbi_n,
    output logic       [BEAT_W-1:0] stored,
    output logic       [       7:0] hsiao_syndrome,
    output logic       [       6:0] sec_syndrome,
    output logic       [       7:0] contra
);

  logic [7:0] hsiao_check;
  logic [6:0] sec_check;

  tdmc_dbi_rd u_dbi (
      .bus         (bus),
      .dbi_n       (dbi_n),
      .dbi_en      (dbi_en),
      .check_region(mode == CODE_BYTEINV),
      .pol         (pol),
      .stored      (stored),
      .contra      (contra)
  );

  tdmc_enc_secded u_hsiao (
      .data (stored[BEAT_DATA_W-1:0]),
      .check(hsiao_check)
  );

  tdmc_enc_sec u_sec (
      .data (stored[BEAT_DATA_W-1:0]),
      .flag (stored[BEAT_DATA_W]),
      .check(sec_check)
  );

  assign hsiao_syndrome = hsiao_check ^ stored[BEAT_W-1:BEAT_DATA_W];
  assign sec_syndrome   = sec_check ^ stored[BEAT_W-1:BEAT_DATA_W+1];

endmodule
