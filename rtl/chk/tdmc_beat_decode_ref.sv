// ============================================================================
// tdmc_beat_decode_ref.sv : reference decode of one stored beat
// ============================================================================
module tdmc_beat_decode_ref
  import tdmc_pkg::*;
(
    input  code_mode_e                   mode,
    input  cell_pol_e                    pol,
    input  logic       [     BEAT_W-1:0] cells,
    output logic       [BEAT_DATA_W-1:0] data
);

  logic [BEAT_W-1:0] stored;
  logic [       7:0] hsiao_syndrome;
  logic [       6:0] sec_syndrome;
  logic [       7:0] contra;
  /* verilator lint_off UNUSEDSIGNAL */
  rd_status_e        status;
  logic [       7:0] syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  tdmc_dec_syndrome u_syndrome (
      .mode          (mode),
      .pol           (pol),
      .dbi_en        (1'b0),
      .bus           (cells),
      .dbi_n         ('1),
      .stored        (stored),
      .hsiao_syndrome(hsiao_syndrome),
      .sec_syndrome  (sec_syndrome),
      .contra        (contra)
  );

  tdmc_dec_correct u_correct (
      .mode          (mode),
      .stored        (stored),
      .hsiao_syndrome(hsiao_syndrome),
      .sec_syndrome  (sec_syndrome),
      .contra        (contra),
      .data          (data),
      .status        (status),
      .syndrome      (syndrome)
  );

endmodule
