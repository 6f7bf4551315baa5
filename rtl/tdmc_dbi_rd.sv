// ============================================================================
// tdmc_dbi_rd.sv : read DBI undo and region contradiction
// ============================================================================
module tdmc_dbi_rd
  import tdmc_pkg::*;
(
    input  logic      [BEAT_W-1:0] bus,
    input  logic      [ LANES-1:0] dbi_n,
    input  logic                   dbi_en,
    input  logic                   check_region,
    input  cell_pol_e              pol,
    output logic      [BEAT_W-1:0] stored,
    output logic      [       7:0] contra
);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign stored[8*lane+:8] = bus[8*lane+:8] ^ {8{dbi_en & ~dbi_n[lane]}};
  end

  // A true-cell byte with exactly four ones legitimately returns dbi_n 1, so
  // only five or more ones on the bus contradict the region.
  for (genvar lane = 0; lane < 8; lane++) begin : g_contra
    logic [3:0] ones;

    tdmc_popcount #(
        .WIDTH(8)
    ) u_ones (
        .bits (bus[8*lane+:8]),
        .count(ones)
    );

    always_comb begin
      if (!dbi_en || !check_region) begin
        contra[lane] = 1'b0;
      end else if (pol == POL_TRUE) begin
        contra[lane] = dbi_n[lane] && (ones > 4'd4);
      end else begin
        contra[lane] = !dbi_n[lane];
      end
    end
  end

endmodule
