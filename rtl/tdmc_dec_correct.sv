// ============================================================================
// tdmc_dec_correct.sv : decode stage 2, correction and beat status
// ============================================================================
module tdmc_dec_correct
  import tdmc_pkg::*;
(
    input  code_mode_e                   mode,
    input  logic       [     BEAT_W-1:0] stored,
    input  logic       [            7:0] hsiao_syndrome,
    input  logic       [            6:0] sec_syndrome,
    input  logic       [            7:0] contra,
    output logic       [BEAT_DATA_W-1:0] data,
    output rd_status_e                   status,
    output logic       [            7:0] syndrome
);

  logic       [BEAT_DATA_W-1:0] secded_data;
  logic       [BEAT_DATA_W-1:0] wordinv_data;
  logic       [BEAT_DATA_W-1:0] byteinv_data;
  rd_status_e                   secded_status;
  rd_status_e                   wordinv_status;
  rd_status_e                   byteinv_status;

  tdmc_dec_secded u_secded (
      .stored  (stored[BEAT_DATA_W-1:0]),
      .syndrome(hsiao_syndrome),
      .data    (secded_data),
      .status  (secded_status)
  );

  tdmc_dec_wordinv u_wordinv (
      .stored  (stored[BEAT_DATA_W-1:0]),
      .flag    (stored[BEAT_DATA_W]),
      .syndrome(sec_syndrome),
      .data    (wordinv_data),
      .status  (wordinv_status)
  );

  tdmc_dec_byteinv u_byteinv (
      .stored(stored[BEAT_DATA_W-1:0]),
      .flag  (stored[BEAT_W-1:BEAT_DATA_W]),
      .contra(contra),
      .data  (byteinv_data),
      .status(byteinv_status)
  );

  // The syndrome field of the inversion mode holds the contradicting lanes
  always_comb begin
    case (mode)
      CODE_BYTEINV: begin
        data     = byteinv_data;
        status   = byteinv_status;
        syndrome = contra;
      end
      CODE_WORDINV: begin
        data     = wordinv_data;
        status   = wordinv_status;
        syndrome = {1'b0, sec_syndrome};
      end
      CODE_RAW: begin
        data     = stored[BEAT_DATA_W-1:0];
        status   = RD_OK;
        syndrome = 8'd0;
      end
      default: begin
        data     = secded_data;
        status   = secded_status;
        syndrome = hsiao_syndrome;
      end
    endcase
  end

endmodule
