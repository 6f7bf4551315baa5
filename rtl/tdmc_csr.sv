// ============================================================================
// tdmc_csr.sv : APB4 register file with clock-domain bridge
// ============================================================================
module tdmc_csr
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
    input  logic                 clk,
    input  logic                 rst_n,
           tdmc_cfg_if.csr       csr,
    output logic                 wr_dbi_prog,
    output logic                 rd_dbi_prog,
    output logic           [5:0] cl_base,
    input  logic                 wr_dbi_active,
    input  logic                 rd_dbi_active,
    input  logic                 lp_suspend,
    input  ctrl_status_t         ctrl_status,
    input  err_status_t          err_status,
    input  prof_status_t         prof_status,
    input  logic           [7:0] int_status
);

  // ==========================================================================
  // Bridge levels and payload
  // ==========================================================================
  logic                    req;
  logic                    req_write;
  logic [  APB_ADDR_W-1:0] req_addr;
  logic [  APB_DATA_W-1:0] req_wdata;
  logic [APB_DATA_W/8-1:0] req_strb;
  logic                    apb_rst;
  logic                    core_rst_seen;
  logic                    ack;
  logic [  APB_DATA_W-1:0] ack_rdata;
  logic                    ack_err;
  logic                    core_rst;
  logic                    core_in_reset;
  logic                    apb_rst_ack;

  logic                    acc_valid;
  logic                    acc_write;
  logic [  APB_ADDR_W-1:0] acc_addr;
  logic [  APB_DATA_W-1:0] acc_wdata;
  logic [APB_DATA_W/8-1:0] acc_strb;
  logic                    rsp_valid;
  logic [  APB_DATA_W-1:0] rsp_rdata;
  logic                    rsp_err;

  // Protection attributes are not checked
  logic                    unused_pprot;
  assign unused_pprot = ^pprot;

  // ==========================================================================
  // APB domain
  // ==========================================================================
  tdmc_apb_slave u_apb_slave (
      .pclk         (pclk),
      .presetn      (presetn),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .req          (req),
      .req_write    (req_write),
      .req_addr     (req_addr),
      .req_wdata    (req_wdata),
      .req_strb     (req_strb),
      .apb_rst      (apb_rst),
      .core_rst_seen(core_rst_seen),
      .ack          (ack),
      .ack_rdata    (ack_rdata),
      .ack_err      (ack_err),
      .core_rst     (core_rst),
      .core_in_reset(core_in_reset),
      .apb_rst_ack  (apb_rst_ack)
  );

  // ==========================================================================
  // Core domain
  // ==========================================================================
  tdmc_csr_bridge u_bridge (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .req_write    (req_write),
      .req_addr     (req_addr),
      .req_wdata    (req_wdata),
      .req_strb     (req_strb),
      .apb_rst      (apb_rst),
      .core_rst_seen(core_rst_seen),
      .ack          (ack),
      .ack_rdata    (ack_rdata),
      .ack_err      (ack_err),
      .core_rst     (core_rst),
      .core_in_reset(core_in_reset),
      .apb_rst_ack  (apb_rst_ack),
      .acc_valid    (acc_valid),
      .acc_write    (acc_write),
      .acc_addr     (acc_addr),
      .acc_wdata    (acc_wdata),
      .acc_strb     (acc_strb),
      .rsp_valid    (rsp_valid),
      .rsp_rdata    (rsp_rdata),
      .rsp_err      (rsp_err)
  );

  tdmc_csr_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_valid    (acc_valid),
      .acc_write    (acc_write),
      .acc_addr     (acc_addr),
      .acc_wdata    (acc_wdata),
      .acc_strb     (acc_strb),
      .rsp_valid    (rsp_valid),
      .rsp_rdata    (rsp_rdata),
      .rsp_err      (rsp_err),
      .cfg          (csr.cfg),
      .cmd          (csr.cmd),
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

endmodule
