// ============================================================================
// tdmc_enc_byteinv.sv : per-byte inversion flags from weak counts
// ============================================================================
module tdmc_enc_byteinv
  import tdmc_pkg::*;
(
    input  logic      [BEAT_DATA_W-1:0] data,
    input  cell_pol_e                   pol,
    output logic      [            7:0] flag
);

  // A byte is inverted only with five or more weak bits, so a byte with
  // exactly four ones is stored as it is in either polarity.
  for (genvar lane = 0; lane < 8; lane++) begin : g_lane
    logic [3:0] ones;

    tdmc_popcount #(
        .WIDTH(8)
    ) u_ones (
        .bits (data[8*lane+:8]),
        .count(ones)
    );

    assign flag[lane] = (pol == POL_TRUE) ? (ones > 4'd4) : (ones < 4'd4);
  end

endmodule
