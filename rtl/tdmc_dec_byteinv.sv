// ============================================================================
// tdmc_dec_byteinv.sv : per-byte inversion decode
// ============================================================================
module tdmc_dec_byteinv
  import tdmc_pkg::*;
(
    input  logic       [BEAT_DATA_W-1:0] stored,
    input  logic       [            7:0] flag,
    input  logic       [            7:0] contra,
    output logic       [BEAT_DATA_W-1:0] data,
    output rd_status_e                   status
);

  for (genvar lane = 0; lane < 8; lane++) begin : g_lane
    assign data[8*lane+:8] = stored[8*lane+:8] ^ {8{flag[lane]}};
  end

  assign status = (|contra) ? RD_CONTRA : RD_OK;

endmodule
