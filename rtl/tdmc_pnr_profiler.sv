// ============================================================================
// tdmc_pnr_profiler.sv : retention profiler with flat ports
// ============================================================================
module tdmc_pnr_profiler
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register file
    input cfg_t     cfg,
    input csr_cmd_t csr_cmd,

    // Line requests
    output logic                        req_valid,
    input  logic                        req_ready,
    output line_req_t                   req_line,
    output logic                        req_excl_ok,
    output logic      [        BUF_W:0] req_backlog,
    input  logic                        req_resp_valid,
    input  logic                        req_resp_write,
    input  logic      [      BUF_W-1:0] req_resp_buf_idx,
    input  axi_resp_e                   req_resp_code,
    input  logic                        req_snoop_valid,
    input  logic      [LINE_ADDR_W-1:0] req_snoop_line_addr,

    // Line buffer
    input  logic                   wdata_rd_en,
    input  logic [      BUF_W-1:0] wdata_rd_line,
    input  logic [LINE_ADDR_W-1:0] wdata_rd_line_addr,
    output logic [     LINE_W-1:0] wdata_rd_data,
    output logic [ LINE_BYTES-1:0] wdata_rd_strb,
    output logic [ ECC_LINE_W-1:0] wdata_rd_ecc,
    input  logic                   wdata_merge_en,
    input  logic [      BUF_W-1:0] wdata_merge_line,
    input  logic [     LINE_W-1:0] wdata_merge_data,
    input  logic                   wdata_release_en,
    input  logic [      BUF_W-1:0] wdata_release_line,
    input  logic                   wdata_cancel_en,
    input  logic [      BUF_W-1:0] wdata_cancel_line,

    // Read results
    input logic                      rd_result_valid,
    input rd_info_t                  rd_result_info,
    input logic     [    LINE_W-1:0] rd_result_data,
    input logic     [ECC_LINE_W-1:0] rd_result_ecc,

    // Rank state and status
    input  logic         [MAX_RANKS-1:0] rank_pending,
    input  logic         [MAX_RANKS-1:0] rank_sref,
    output logic         [MAX_RANKS-1:0] hold,
    output prof_status_t                 status,
    output logic                         done,
    output logic                         invalid
);

  tdmc_cfg_if csr_bus ();
  tdmc_line_req_if prof_req ();
  tdmc_wdata_if wdata ();
  tdmc_rd_result_if rd_result ();

  assign csr_bus.cfg              = cfg;
  assign csr_bus.cmd              = csr_cmd;

  // Line requests
  assign req_valid                = prof_req.valid;
  assign req_line                 = prof_req.req;
  assign req_excl_ok              = prof_req.excl_ok;
  assign req_backlog              = prof_req.backlog;
  assign prof_req.ready           = req_ready;
  assign prof_req.resp_valid      = req_resp_valid;
  assign prof_req.resp_write      = req_resp_write;
  assign prof_req.resp_buf_idx    = req_resp_buf_idx;
  assign prof_req.resp_code       = req_resp_code;
  assign prof_req.snoop_valid     = req_snoop_valid;
  assign prof_req.snoop_line_addr = req_snoop_line_addr;

  // Line buffer
  assign wdata.rd_en              = wdata_rd_en;
  assign wdata.rd_line            = wdata_rd_line;
  assign wdata.rd_line_addr       = wdata_rd_line_addr;
  assign wdata_rd_data            = wdata.rd_data;
  assign wdata_rd_strb            = wdata.rd_strb;
  assign wdata_rd_ecc             = wdata.rd_ecc;
  assign wdata.merge_en           = wdata_merge_en;
  assign wdata.merge_line         = wdata_merge_line;
  assign wdata.merge_data         = wdata_merge_data;
  assign wdata.release_en         = wdata_release_en;
  assign wdata.release_line       = wdata_release_line;
  assign wdata.cancel_en          = wdata_cancel_en;
  assign wdata.cancel_line        = wdata_cancel_line;

  // Read results
  assign rd_result.valid          = rd_result_valid;
  assign rd_result.info           = rd_result_info;
  assign rd_result.data           = rd_result_data;
  assign rd_result.ecc            = rd_result_ecc;

  tdmc_profiler u_profiler (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr_bus.unit),
      .req         (prof_req.requester),
      .wdata       (wdata.buffer),
      .rd_result   (rd_result.sink),
      .rank_pending(rank_pending),
      .rank_sref   (rank_sref),
      .hold        (hold),
      .status      (status),
      .done        (done),
      .invalid     (invalid)
  );

endmodule
