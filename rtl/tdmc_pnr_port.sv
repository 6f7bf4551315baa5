// ============================================================================
// tdmc_pnr_port.sv : one port front end with flat ports
// ============================================================================
module tdmc_pnr_port
  import tdmc_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // Register file
    input cfg_t     cfg,
    input csr_cmd_t csr_cmd,
    input logic     enable,

    // AXI4 slave
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [           3:0] s_axi_awqos,
    input  logic [           3:0] s_axi_awregion,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           3:0] s_axi_arqos,
    input  logic [           3:0] s_axi_arregion,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Read line requests
    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output line_req_t                   rd_req_line,
    output logic                        rd_req_excl_ok,
    output logic      [        BUF_W:0] rd_req_backlog,
    input  logic                        rd_req_resp_valid,
    input  logic                        rd_req_resp_write,
    input  logic      [      BUF_W-1:0] rd_req_resp_buf_idx,
    input  axi_resp_e                   rd_req_resp_code,
    input  logic                        rd_req_snoop_valid,
    input  logic      [LINE_ADDR_W-1:0] rd_req_snoop_line_addr,

    // Write line requests
    output logic                        wr_req_valid,
    input  logic                        wr_req_ready,
    output line_req_t                   wr_req_line,
    output logic                        wr_req_excl_ok,
    output logic      [        BUF_W:0] wr_req_backlog,
    input  logic                        wr_req_resp_valid,
    input  logic                        wr_req_resp_write,
    input  logic      [      BUF_W-1:0] wr_req_resp_buf_idx,
    input  axi_resp_e                   wr_req_resp_code,
    input  logic                        wr_req_snoop_valid,
    input  logic      [LINE_ADDR_W-1:0] wr_req_snoop_line_addr,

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
    input logic     [ECC_LINE_W-1:0] rd_result_ecc
);

  tdmc_cfg_if csr_bus ();
  tdmc_line_req_if rd_req ();
  tdmc_line_req_if wr_req ();
  tdmc_wdata_if wdata ();
  tdmc_rd_result_if rd_result ();

  assign csr_bus.cfg            = cfg;
  assign csr_bus.cmd            = csr_cmd;

  // Read line requests
  assign rd_req_valid           = rd_req.valid;
  assign rd_req_line            = rd_req.req;
  assign rd_req_excl_ok         = rd_req.excl_ok;
  assign rd_req_backlog         = rd_req.backlog;
  assign rd_req.ready           = rd_req_ready;
  assign rd_req.resp_valid      = rd_req_resp_valid;
  assign rd_req.resp_write      = rd_req_resp_write;
  assign rd_req.resp_buf_idx    = rd_req_resp_buf_idx;
  assign rd_req.resp_code       = rd_req_resp_code;
  assign rd_req.snoop_valid     = rd_req_snoop_valid;
  assign rd_req.snoop_line_addr = rd_req_snoop_line_addr;

  // Write line requests
  assign wr_req_valid           = wr_req.valid;
  assign wr_req_line            = wr_req.req;
  assign wr_req_excl_ok         = wr_req.excl_ok;
  assign wr_req_backlog         = wr_req.backlog;
  assign wr_req.ready           = wr_req_ready;
  assign wr_req.resp_valid      = wr_req_resp_valid;
  assign wr_req.resp_write      = wr_req_resp_write;
  assign wr_req.resp_buf_idx    = wr_req_resp_buf_idx;
  assign wr_req.resp_code       = wr_req_resp_code;
  assign wr_req.snoop_valid     = wr_req_snoop_valid;
  assign wr_req.snoop_line_addr = wr_req_snoop_line_addr;

  // Line buffer
  assign wdata.rd_en            = wdata_rd_en;
  assign wdata.rd_line          = wdata_rd_line;
  assign wdata.rd_line_addr     = wdata_rd_line_addr;
  assign wdata_rd_data          = wdata.rd_data;
  assign wdata_rd_strb          = wdata.rd_strb;
  assign wdata_rd_ecc           = wdata.rd_ecc;
  assign wdata.merge_en         = wdata_merge_en;
  assign wdata.merge_line       = wdata_merge_line;
  assign wdata.merge_data       = wdata_merge_data;
  assign wdata.release_en       = wdata_release_en;
  assign wdata.release_line     = wdata_release_line;
  assign wdata.cancel_en        = wdata_cancel_en;
  assign wdata.cancel_line      = wdata_cancel_line;

  // Read results
  assign rd_result.valid        = rd_result_valid;
  assign rd_result.info         = rd_result_info;
  assign rd_result.data         = rd_result_data;
  assign rd_result.ecc          = rd_result_ecc;

  tdmc_port #(
      .PORT_INDEX(PORT_INDEX)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_bus.unit),
      .enable(enable),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .rd_req(rd_req.requester),
      .wr_req(wr_req.requester),
      .wdata(wdata.buffer),
      .rd_result(rd_result.sink)
  );

endmodule
