// ============================================================================
// tdmc_rd_result_if.sv : decoded read lines from the read path
// ============================================================================
interface tdmc_rd_result_if;
  import tdmc_pkg::*;

  // Never stalled; every destination reserved its space at admission
  logic                      valid;
  rd_info_t                  info;
  logic     [    LINE_W-1:0] data;
  logic     [ECC_LINE_W-1:0] ecc;

  modport source(output valid, output info, output data, output ecc);
  modport sink(input valid, input info, input data, input ecc);
endinterface
