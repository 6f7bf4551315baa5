// ============================================================================
// tdmc_enc_sec.sv : SEC Hamming (72,65) check bit generator
// ============================================================================
module tdmc_enc_sec
  import tdmc_pkg::*;
(
    input  logic [BEAT_DATA_W-1:0] data,
    input  logic                   flag,
    output logic [            6:0] check
);

  // Information bit 0 is the flag, bit 1 + j is data bit j
  function automatic logic [SEC_INFO_W-1:0] row_mask(logic [2:0] row);
    logic [SEC_INFO_W-1:0] mask;
    for (int unsigned i = 0; i < SEC_INFO_W; i++) begin
      mask[i] = SEC_COL[i][row];
    end
    return mask;
  endfunction

  logic [SEC_INFO_W-1:0] info;

  assign info = {data, flag};

  for (genvar row = 0; row < 7; row++) begin : g_row
    localparam logic [SEC_INFO_W-1:0] MASK = row_mask(3'(row));
    assign check[row] = ^(info & MASK);
  end

endmodule
