// ============================================================================
// tdmc_rpath_capture.sv : DFI read data phase capture into lines
// ============================================================================
module tdmc_rpath_capture
  import tdmc_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [DFI_PHASES*DFI_DATA_W-1:0]                 rddata,
    input  logic [           DFI_PHASES-1:0]                 rddata_valid,
    input  logic [DFI_PHASES*DFI_MASK_W-1:0]                 rddata_dbi,
    output logic                                             line_valid,
    output logic [           DFI_PHASES-1:0][DFI_DATA_W-1:0] line_data,
    output logic [           DFI_PHASES-1:0][DFI_MASK_W-1:0] line_dbi
);

  localparam int unsigned SLOT_W = DFI_DATA_W + DFI_MASK_W;

  logic [DFI_PHASES-1:0][SLOT_W-1:0] phase_slot;
  logic [DFI_PHASES-1:0][       2:0] position;
  logic [           2:0]             total;
  logic                              done;
  logic [           1:0]             fill;
  logic [           2:0][SLOT_W-1:0] held;
  logic [DFI_PHASES-1:0][SLOT_W-1:0] line_slot;

  for (genvar phase = 0; phase < DFI_PHASES; phase++) begin : g_phase
    assign phase_slot[phase] = {
      rddata_dbi[DFI_MASK_W*phase+:DFI_MASK_W], rddata[DFI_DATA_W*phase+:DFI_DATA_W]
    };
  end

  // ==========================================================================
  // Slot of each valid phase
  // ==========================================================================
  // Positions 0..3 belong to the line being filled and 4..6 start the next
  // one. At most one line completes in a cycle.
  assign position[0] = {1'b0, fill};

  for (genvar phase = 1; phase < DFI_PHASES; phase++) begin : g_position
    assign position[phase] = position[phase-1] + {2'b00, rddata_valid[phase-1]};
  end

  assign total = position[DFI_PHASES-1] + {2'b00, rddata_valid[DFI_PHASES-1]};
  assign done  = total[2];

  // ==========================================================================
  // Completed line
  // ==========================================================================
  for (genvar slot = 0; slot < DFI_PHASES; slot++) begin : g_slot
    logic [SLOT_W-1:0] base;

    if (slot < DFI_PHASES - 1) begin : g_held
      assign base = held[slot];
    end else begin : g_last
      assign base = '0;
    end

    always_comb begin
      line_slot[slot] = base;
      for (int phase = 0; phase < DFI_PHASES; phase++) begin
        if (rddata_valid[phase] && (position[phase] == 3'(slot))) begin
          line_slot[slot] = phase_slot[phase];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill       <= '0;
      line_valid <= 1'b0;
    end else begin
      fill       <= total[1:0];
      line_valid <= done;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DFI_PHASES; slot++) begin
      line_data[slot] <= line_slot[slot][DFI_DATA_W-1:0];
      line_dbi[slot]  <= line_slot[slot][SLOT_W-1:DFI_DATA_W];
    end
  end

  // ==========================================================================
  // Partial line
  // ==========================================================================
  // Slot 3 always completes a line, so only slots 0..2 are held.
  always_ff @(posedge clk) begin
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      if (rddata_valid[phase] && (position[phase][1:0] != 2'd3)) begin
        held[position[phase][1:0]] <= phase_slot[phase];
      end
    end
  end

endmodule
