// ============================================================================
// tdmc_pnr_regs.sv : register file, error manager and scrubber, flat ports
// ============================================================================
module tdmc_pnr_regs
  import tdmc_pkg::*;
(
    // APB domain
    input  logic                    pclk,
    input  logic                    presetn,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Core domain
    input  logic               clk,
    input  logic               rst_n,
    output cfg_t               cfg,
    output csr_cmd_t           csr_cmd,
    output logic               wr_dbi_prog,
    output logic               rd_dbi_prog,
    output logic         [5:0] cl_base,
    input  logic               wr_dbi_active,
    input  logic               rd_dbi_active,
    input  logic               lp_suspend,
    input  ctrl_status_t       ctrl_status,
    input  prof_status_t       prof_status,

    // Error events
    input  logic init_done,
    input  logic init_done_pulse,
    input  logic prof_done,
    input  logic prof_invalid,
    input  logic phymstr_active,
    output logic irq,

    // Scrub line requests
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

    // Scrub line buffer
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
    input logic     [ECC_LINE_W-1:0] rd_result_ecc
);

  tdmc_cfg_if csr_bus ();
  tdmc_line_req_if scrub_req ();
  tdmc_wdata_if wdata ();
  tdmc_rd_result_if rd_result ();

  err_status_t                   err_status;
  logic        [            7:0] int_status;
  logic        [LINE_ADDR_W-1:0] scrub_pos;
  logic        [           15:0] scrub_passes;
  logic                          scrub_pass_done;

  assign cfg                       = csr_bus.cfg;
  assign csr_cmd                   = csr_bus.cmd;

  // Scrub line requests
  assign req_valid                 = scrub_req.valid;
  assign req_line                  = scrub_req.req;
  assign req_excl_ok               = scrub_req.excl_ok;
  assign req_backlog               = scrub_req.backlog;
  assign scrub_req.ready           = req_ready;
  assign scrub_req.resp_valid      = req_resp_valid;
  assign scrub_req.resp_write      = req_resp_write;
  assign scrub_req.resp_buf_idx    = req_resp_buf_idx;
  assign scrub_req.resp_code       = req_resp_code;
  assign scrub_req.snoop_valid     = req_snoop_valid;
  assign scrub_req.snoop_line_addr = req_snoop_line_addr;

  // Scrub line buffer
  assign wdata.rd_en               = wdata_rd_en;
  assign wdata.rd_line             = wdata_rd_line;
  assign wdata.rd_line_addr        = wdata_rd_line_addr;
  assign wdata_rd_data             = wdata.rd_data;
  assign wdata_rd_strb             = wdata.rd_strb;
  assign wdata_rd_ecc              = wdata.rd_ecc;
  assign wdata.merge_en            = wdata_merge_en;
  assign wdata.merge_line          = wdata_merge_line;
  assign wdata.merge_data          = wdata_merge_data;
  assign wdata.release_en          = wdata_release_en;
  assign wdata.release_line        = wdata_release_line;
  assign wdata.cancel_en           = wdata_cancel_en;
  assign wdata.cancel_line         = wdata_cancel_line;

  // Read results
  assign rd_result.valid           = rd_result_valid;
  assign rd_result.info            = rd_result_info;
  assign rd_result.data            = rd_result_data;
  assign rd_result.ecc             = rd_result_ecc;

  // ==========================================================================
  // Register file
  // ==========================================================================
  tdmc_csr u_csr (
      .pclk         (pclk),
      .presetn      (presetn),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr_bus.csr),
      .wr_dbi_prog  (wr_dbi_prog),
      .rd_dbi_prog  (rd_dbi_prog),
      .cl_base      (cl_base),
      .wr_dbi_active(wr_dbi_active),
      .rd_dbi_active(rd_dbi_active),
      .lp_suspend   (lp_suspend),
      .ctrl_status  (ctrl_status),
      .err_status   (err_status),
      .prof_status  (prof_status),
      .int_status   (int_status)
  );

  // ==========================================================================
  // Error manager and scrubber
  // ==========================================================================
  tdmc_errmgr u_errmgr (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr_bus.unit),
      .rd_result      (rd_result.sink),
      .init_done_pulse(init_done_pulse),
      .scrub_pass_done(scrub_pass_done),
      .prof_done      (prof_done),
      .prof_invalid   (prof_invalid),
      .phymstr_active (phymstr_active),
      .scrub_pos      (scrub_pos),
      .scrub_passes   (scrub_passes),
      .err_status     (err_status),
      .int_status     (int_status),
      .irq            (irq)
  );

  tdmc_scrub u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr_bus.unit),
      .init_done   (init_done),
      .req         (scrub_req.requester),
      .wdata       (wdata.buffer),
      .rd_result   (rd_result.sink),
      .scrub_pos   (scrub_pos),
      .scrub_passes(scrub_passes),
      .pass_done   (scrub_pass_done)
  );

endmodule
