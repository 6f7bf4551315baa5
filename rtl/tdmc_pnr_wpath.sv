// ============================================================================
// tdmc_pnr_wpath.sv : write path with flat ports
// ============================================================================
module tdmc_pnr_wpath
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register file
    input cfg_t     cfg,
    input csr_cmd_t csr_cmd,

    // Command issue
    input act_cmd_t cmd_act,
    input pre_cmd_t cmd_pre,
    input cas_cmd_t cmd_cas,
    input mnt_cmd_t cmd_mnt,

    // Port line buffers, index p is port p
    output logic [NUM_PORTS-1:0]                  port_wdata_rd_en,
    output logic [NUM_PORTS-1:0][      BUF_W-1:0] port_wdata_rd_line,
    output logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] port_wdata_rd_line_addr,
    input  logic [NUM_PORTS-1:0][     LINE_W-1:0] port_wdata_rd_data,
    input  logic [NUM_PORTS-1:0][ LINE_BYTES-1:0] port_wdata_rd_strb,
    input  logic [NUM_PORTS-1:0][ ECC_LINE_W-1:0] port_wdata_rd_ecc,
    output logic [NUM_PORTS-1:0]                  port_wdata_merge_en,
    output logic [NUM_PORTS-1:0][      BUF_W-1:0] port_wdata_merge_line,
    output logic [NUM_PORTS-1:0][     LINE_W-1:0] port_wdata_merge_data,
    output logic [NUM_PORTS-1:0]                  port_wdata_release_en,
    output logic [NUM_PORTS-1:0][      BUF_W-1:0] port_wdata_release_line,
    output logic [NUM_PORTS-1:0]                  port_wdata_cancel_en,
    output logic [NUM_PORTS-1:0][      BUF_W-1:0] port_wdata_cancel_line,

    // Scrubber line buffer
    output logic                   scrub_wdata_rd_en,
    output logic [      BUF_W-1:0] scrub_wdata_rd_line,
    output logic [LINE_ADDR_W-1:0] scrub_wdata_rd_line_addr,
    input  logic [     LINE_W-1:0] scrub_wdata_rd_data,
    input  logic [ LINE_BYTES-1:0] scrub_wdata_rd_strb,
    input  logic [ ECC_LINE_W-1:0] scrub_wdata_rd_ecc,
    output logic                   scrub_wdata_merge_en,
    output logic [      BUF_W-1:0] scrub_wdata_merge_line,
    output logic [     LINE_W-1:0] scrub_wdata_merge_data,
    output logic                   scrub_wdata_release_en,
    output logic [      BUF_W-1:0] scrub_wdata_release_line,
    output logic                   scrub_wdata_cancel_en,
    output logic [      BUF_W-1:0] scrub_wdata_cancel_line,

    // Profiler line buffer
    output logic                   prof_wdata_rd_en,
    output logic [      BUF_W-1:0] prof_wdata_rd_line,
    output logic [LINE_ADDR_W-1:0] prof_wdata_rd_line_addr,
    input  logic [     LINE_W-1:0] prof_wdata_rd_data,
    input  logic [ LINE_BYTES-1:0] prof_wdata_rd_strb,
    input  logic [ ECC_LINE_W-1:0] prof_wdata_rd_ecc,
    output logic                   prof_wdata_merge_en,
    output logic [      BUF_W-1:0] prof_wdata_merge_line,
    output logic [     LINE_W-1:0] prof_wdata_merge_data,
    output logic                   prof_wdata_release_en,
    output logic [      BUF_W-1:0] prof_wdata_release_line,
    output logic                   prof_wdata_cancel_en,
    output logic [      BUF_W-1:0] prof_wdata_cancel_line,

    // Read results
    input logic                      rd_result_valid,
    input rd_info_t                  rd_result_info,
    input logic     [    LINE_W-1:0] rd_result_data,
    input logic     [ECC_LINE_W-1:0] rd_result_ecc,

    // DFI write phases
    output logic [           DFI_PHASES-1:0] wr_en,
    output logic [DFI_PHASES*DFI_DATA_W-1:0] wr_data,
    output logic [DFI_PHASES*DFI_MASK_W-1:0] wr_mask,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] wr_cs_n
);

  tdmc_cfg_if csr_bus ();
  tdmc_cmd_if cmd ();
  tdmc_wdata_if port_wdata[NUM_PORTS] ();
  tdmc_wdata_if scrub_wdata ();
  tdmc_wdata_if prof_wdata ();
  tdmc_rd_result_if rd_result ();

  assign csr_bus.cfg = cfg;
  assign csr_bus.cmd = csr_cmd;
  assign cmd.act     = cmd_act;
  assign cmd.pre     = cmd_pre;
  assign cmd.cas     = cmd_cas;
  assign cmd.mnt     = cmd_mnt;

  // Port line buffers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_wdata_rd_en[p] = port_wdata[p].rd_en;
    assign port_wdata_rd_line[p] = port_wdata[p].rd_line;
    assign port_wdata_rd_line_addr[p] = port_wdata[p].rd_line_addr;
    assign port_wdata[p].rd_data = port_wdata_rd_data[p];
    assign port_wdata[p].rd_strb = port_wdata_rd_strb[p];
    assign port_wdata[p].rd_ecc = port_wdata_rd_ecc[p];
    assign port_wdata_merge_en[p] = port_wdata[p].merge_en;
    assign port_wdata_merge_line[p] = port_wdata[p].merge_line;
    assign port_wdata_merge_data[p] = port_wdata[p].merge_data;
    assign port_wdata_release_en[p] = port_wdata[p].release_en;
    assign port_wdata_release_line[p] = port_wdata[p].release_line;
    assign port_wdata_cancel_en[p] = port_wdata[p].cancel_en;
    assign port_wdata_cancel_line[p] = port_wdata[p].cancel_line;
  end

  // Scrubber and profiler line buffers
  assign scrub_wdata_rd_en = scrub_wdata.rd_en;
  assign scrub_wdata_rd_line = scrub_wdata.rd_line;
  assign scrub_wdata_rd_line_addr = scrub_wdata.rd_line_addr;
  assign scrub_wdata.rd_data = scrub_wdata_rd_data;
  assign scrub_wdata.rd_strb = scrub_wdata_rd_strb;
  assign scrub_wdata.rd_ecc = scrub_wdata_rd_ecc;
  assign scrub_wdata_merge_en = scrub_wdata.merge_en;
  assign scrub_wdata_merge_line = scrub_wdata.merge_line;
  assign scrub_wdata_merge_data = scrub_wdata.merge_data;
  assign scrub_wdata_release_en = scrub_wdata.release_en;
  assign scrub_wdata_release_line = scrub_wdata.release_line;
  assign scrub_wdata_cancel_en = scrub_wdata.cancel_en;
  assign scrub_wdata_cancel_line = scrub_wdata.cancel_line;
  assign prof_wdata_rd_en = prof_wdata.rd_en;
  assign prof_wdata_rd_line = prof_wdata.rd_line;
  assign prof_wdata_rd_line_addr = prof_wdata.rd_line_addr;
  assign prof_wdata.rd_data = prof_wdata_rd_data;
  assign prof_wdata.rd_strb = prof_wdata_rd_strb;
  assign prof_wdata.rd_ecc = prof_wdata_rd_ecc;
  assign prof_wdata_merge_en = prof_wdata.merge_en;
  assign prof_wdata_merge_line = prof_wdata.merge_line;
  assign prof_wdata_merge_data = prof_wdata.merge_data;
  assign prof_wdata_release_en = prof_wdata.release_en;
  assign prof_wdata_release_line = prof_wdata.release_line;
  assign prof_wdata_cancel_en = prof_wdata.cancel_en;
  assign prof_wdata_cancel_line = prof_wdata.cancel_line;

  // Read results
  assign rd_result.valid = rd_result_valid;
  assign rd_result.info = rd_result_info;
  assign rd_result.data = rd_result_data;
  assign rd_result.ecc = rd_result_ecc;

  tdmc_wpath u_wpath (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr        (csr_bus.unit),
      .cmd        (cmd.sink),
      .port_wdata (port_wdata),
      .scrub_wdata(scrub_wdata.wpath),
      .prof_wdata (prof_wdata.wpath),
      .rd_result  (rd_result.sink),
      .wr_en      (wr_en),
      .wr_data    (wr_data),
      .wr_mask    (wr_mask),
      .wr_cs_n    (wr_cs_n)
  );

endmodule
