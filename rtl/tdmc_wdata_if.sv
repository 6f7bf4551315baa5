// ============================================================================
// tdmc_wdata_if.sv : line buffer to write path
// ============================================================================
interface tdmc_wdata_if;
  import tdmc_pkg::*;

  // Buffer read, owned by the write path. Data follows rd_en by one cycle.
  logic                   rd_en;
  logic [      BUF_W-1:0] rd_line;
  logic [LINE_ADDR_W-1:0] rd_line_addr;
  logic [     LINE_W-1:0] rd_data;
  logic [ LINE_BYTES-1:0] rd_strb;
  logic [ ECC_LINE_W-1:0] rd_ecc;

  // RMW merge write of old bytes under the inverted strobe; wins over AXI W
  logic                   merge_en;
  logic [      BUF_W-1:0] merge_line;
  logic [     LINE_W-1:0] merge_data;

  // Line events back to the buffer owner
  logic                   release_en;
  logic [      BUF_W-1:0] release_line;
  logic                   cancel_en;
  logic [      BUF_W-1:0] cancel_line;

  modport wpath(
      output rd_en,
      output rd_line,
      output rd_line_addr,
      input rd_data,
      input rd_strb,
      input rd_ecc,
      output merge_en,
      output merge_line,
      output merge_data,
      output release_en,
      output release_line,
      output cancel_en,
      output cancel_line
  );

  modport buffer(
      input rd_en,
      input rd_line,
      input rd_line_addr,
      output rd_data,
      output rd_strb,
      output rd_ecc,
      input merge_en,
      input merge_line,
      input merge_data,
      input release_en,
      input release_line,
      input cancel_en,
      input cancel_line
  );
endinterface
