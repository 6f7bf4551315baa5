// ============================================================================
// tdmc_enc_wordinv.sv : 64-bit inversion flag and SEC check bits
// ============================================================================
module tdmc_enc_wordinv
  import tdmc_pkg::*;
(
    input  logic      [BEAT_DATA_W-1:0] data,
    input  cell_pol_e                   pol,
    output logic                        flag,
    output logic      [            6:0] check
);

  // Check bits of {D ^ F, F} equal those of {D, 0} plus a constant when F is
  // set, so the SEC tree runs in parallel with the popcount.
  function automatic logic [6:0] flip_term();
    logic [6:0] term;
    term = SEC_COL[0];
    for (int unsigned j = 1; j < SEC_INFO_W; j++) begin
      term ^= SEC_COL[j];
    end
    return term;
  endfunction

  localparam logic [6:0] FLIP_TERM = flip_term();

  logic [6:0] ones;
  logic [6:0] data_check;

  tdmc_popcount #(
      .WIDTH(BEAT_DATA_W)
  ) u_ones (
      .bits (data),
      .count(ones)
  );

  tdmc_enc_sec u_sec (
      .data (data),
      .flag (1'b0),
      .check(data_check)
  );

  assign flag  = (pol == POL_TRUE) ? (ones > 7'd32) : (ones < 7'd32);
  assign check = data_check ^ (flag ? FLIP_TERM : 7'd0);

endmodule
