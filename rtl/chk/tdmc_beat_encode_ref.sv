// ============================================================================
// tdmc_beat_encode_ref.sv : reference cell content of one beat
// ============================================================================
module tdmc_beat_encode_ref
  import tdmc_pkg::*;
(
    input  code_mode_e                   mode,
    input  cell_pol_e                    pol,
    input  logic       [BEAT_DATA_W-1:0] data,
    input  logic       [            7:0] raw_ecc,
    output logic       [     BEAT_W-1:0] cells
);

  logic [7:0] hsiao_check;
  logic [7:0] byte_flag;
  logic       word_flag;
  logic [6:0] sec_check;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] dbi_n;
  /* verilator lint_on UNUSEDSIGNAL */

  tdmc_enc_check u_check (
      .data       (data),
      .pol        (pol),
      .hsiao_check(hsiao_check),
      .byte_flag  (byte_flag),
      .word_flag  (word_flag),
      .sec_check  (sec_check)
  );

  // With DBI off the bus carries the cells as they are stored
  tdmc_enc_apply u_apply (
      .mode       (mode),
      .pol        (pol),
      .dbi_en     (1'b0),
      .data       (data),
      .raw_ecc    (raw_ecc),
      .hsiao_check(hsiao_check),
      .byte_flag  (byte_flag),
      .word_flag  (word_flag),
      .sec_check  (sec_check),
      .bus        (cells),
      .dbi_n      (dbi_n)
  );

endmodule
