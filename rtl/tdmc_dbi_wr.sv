// ============================================================================
// tdmc_dbi_wr.sv : write DBI for one beat
// ============================================================================
module tdmc_dbi_wr
  import tdmc_pkg::*;
(
    input  logic      [BEAT_W-1:0] stored,
    input  logic      [ LANES-1:0] region_lane,
    input  cell_pol_e              pol,
    input  logic                   dbi_en,
    output logic      [BEAT_W-1:0] bus,
    output logic      [ LANES-1:0] dbi_n
);

  // Region lanes carry the polarity as dbi_n (true-cell 0, anti-cell 1).
  // Other lanes follow the DDR4 rule and invert a byte with more than four
  // zeros. The device stores the bus byte inverted when dbi_n is 0, so the
  // cells hold the stored byte in both cases.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [3:0] ones;
    logic       invert;

    tdmc_popcount #(
        .WIDTH(8)
    ) u_ones (
        .bits (stored[8*lane+:8]),
        .count(ones)
    );

    always_comb begin
      if (!dbi_en) begin
        invert = 1'b0;
      end else if (region_lane[lane]) begin
        invert = (pol == POL_TRUE);
      end else begin
        invert = (ones < 4'd4);
      end
    end

    assign dbi_n[lane]    = ~invert;
    assign bus[8*lane+:8] = stored[8*lane+:8] ^ {8{invert}};
  end

endmodule
