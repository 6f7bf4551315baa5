// ============================================================================
// tdmc_dec_secded.sv : Hsiao (72,64) correction and classification
// ============================================================================
module tdmc_dec_secded
  import tdmc_pkg::*;
(
    input  logic       [BEAT_DATA_W-1:0] stored,
    input  logic       [            7:0] syndrome,
    output logic       [BEAT_DATA_W-1:0] data,
    output rd_status_e                   status
);

  logic [BEAT_DATA_W-1:0] flip;
  logic [            7:0] check_hit;

  for (genvar j = 0; j < BEAT_DATA_W; j++) begin : g_col
    assign flip[j] = (syndrome == HSIAO_COL[j]);
  end

  for (genvar row = 0; row < 8; row++) begin : g_check
    assign check_hit[row] = (syndrome == 8'(1 << row));
  end

  assign data = stored ^ flip;

  always_comb begin
    if (syndrome == 8'd0) begin
      status = RD_OK;
    end else if ((|flip) || (|check_hit)) begin
      status = RD_CORRECTED;
    end else begin
      status = RD_UNCORR;
    end
  end

endmodule
