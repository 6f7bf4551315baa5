// ============================================================================
// tdmc_phase_align.sv : place a four-phase burst at a phase offset
// ============================================================================
module tdmc_phase_align
  import tdmc_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input  logic [DFI_PHASES-1:0][WIDTH-1:0] current,
    input  logic [DFI_PHASES-1:0][WIDTH-1:0] previous,
    input  logic [           1:0]            offset,
    output logic [DFI_PHASES-1:0][WIDTH-1:0] phases
);

  // Phases at or after the offset start the current burst, the ones before
  // it finish the burst of the cycle before.
  for (genvar phase = 0; phase < DFI_PHASES; phase++) begin : g_phase
    logic [1:0] slot;

    assign slot = 2'(phase) - offset;

    if (phase == DFI_PHASES - 1) begin : g_last
      assign phases[phase] = current[slot];
    end else begin : g_split
      assign phases[phase] = (2'(phase) >= offset) ? current[slot] : previous[slot];
    end
  end

endmodule
