// ============================================================================
// tdmc_axi_if.sv : one AXI4 port of the controller
// ============================================================================
interface tdmc_axi_if
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // ==========================================================================
  // Write address, data and response
  // ==========================================================================
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0]  awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awlock;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic [3:0]            awqos;
  logic [3:0]            awregion;
  logic                  awvalid;
  logic                  awready;

  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;

  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  bvalid;
  logic                  bready;

  // ==========================================================================
  // Read address and data
  // ==========================================================================
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0]  arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic [3:0]            arqos;
  logic [3:0]            arregion;
  logic                  arvalid;
  logic                  arready;

  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  longint unsigned       cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Master side
  // ==========================================================================
  clocking master_cb @(posedge clk);
    default input #1step output #0;
    input  rst_n;
    input  cycle;
    output awid;
    output awaddr;
    output awlen;
    output awsize;
    output awburst;
    output awlock;
    output awcache;
    output awprot;
    output awqos;
    output awregion;
    output awvalid;
    input  awready;
    output wdata;
    output wstrb;
    output wlast;
    output wvalid;
    input  wready;
    input  bid;
    input  bresp;
    input  bvalid;
    output bready;
    output arid;
    output araddr;
    output arlen;
    output arsize;
    output arburst;
    output arlock;
    output arcache;
    output arprot;
    output arqos;
    output arregion;
    output arvalid;
    input  arready;
    input  rid;
    input  rdata;
    input  rresp;
    input  rlast;
    input  rvalid;
    output rready;
  endclocking

endinterface
