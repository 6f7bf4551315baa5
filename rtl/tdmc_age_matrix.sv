// ============================================================================
// tdmc_age_matrix.sv : relative age of queue entries
// ============================================================================
module tdmc_age_matrix
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic               clk,
    input logic               rst_n,
    input logic               insert_valid,
    input logic [ENTRY_W-1:0] insert_idx,

    // older[i][j] is set when entry i was inserted before entry j
    output logic [ENTRIES-1:0][ENTRIES-1:0] older
);

  // A new entry is younger than every other slot, valid or not, so the
  // matrix never needs a clear when an entry leaves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else if (insert_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        for (int j = 0; j < ENTRIES; j++) begin
          if (ENTRY_W'(i) == insert_idx) begin
            older[i][j] <= 1'b0;
          end else if (ENTRY_W'(j) == insert_idx) begin
            older[i][j] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
