// ============================================================================
// tdmc_dec_wordinv.sv : 64-bit inversion SEC correction and decode
// ============================================================================
module tdmc_dec_wordinv
  import tdmc_pkg::*;
(
    input  logic       [BEAT_DATA_W-1:0] stored,
    input  logic                         flag,
    input  logic       [            6:0] syndrome,
    output logic       [BEAT_DATA_W-1:0] data,
    output rd_status_e                   status
);

  logic [ SEC_INFO_W-1:0] flip;
  logic [            6:0] check_hit;
  logic [BEAT_DATA_W-1:0] fixed;
  logic                   fixed_flag;

  for (genvar i = 0; i < SEC_INFO_W; i++) begin : g_col
    assign flip[i] = (syndrome == SEC_COL[i]);
  end

  for (genvar row = 0; row < 7; row++) begin : g_check
    assign check_hit[row] = (syndrome == 7'(1 << row));
  end

  assign fixed      = stored ^ flip[SEC_INFO_W-1:1];
  assign fixed_flag = flag ^ flip[0];
  assign data       = fixed ^ {BEAT_DATA_W{fixed_flag}};

  always_comb begin
    if (syndrome == 7'd0) begin
      status = RD_OK;
    end else if ((|flip) || (|check_hit)) begin
      status = RD_CORRECTED;
    end else begin
      status = RD_UNCORR;
    end
  end

endmodule
