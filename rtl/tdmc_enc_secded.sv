// ============================================================================
// tdmc_enc_secded.sv : Hsiao (72,64) check bit generator
// ============================================================================
module tdmc_enc_secded
  import tdmc_pkg::*;
(
    input  logic [BEAT_DATA_W-1:0] data,
    output logic [            7:0] check
);

  // Row r selects the data bits whose column has bit r set
  function automatic logic [BEAT_DATA_W-1:0] row_mask(logic [2:0] row);
    logic [BEAT_DATA_W-1:0] mask;
    for (int unsigned j = 0; j < BEAT_DATA_W; j++) begin
      mask[j] = HSIAO_COL[j][row];
    end
    return mask;
  endfunction

  for (genvar row = 0; row < 8; row++) begin : g_row
    localparam logic [BEAT_DATA_W-1:0] MASK = row_mask(3'(row));
    assign check[row] = ^(data & MASK);
  end

endmodule
