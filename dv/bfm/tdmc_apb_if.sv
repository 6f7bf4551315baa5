// ============================================================================
// tdmc_apb_if.sv : APB4 register port
// ============================================================================
interface tdmc_apb_if
  import tdmc_pkg::*;
(
    input logic pclk,
    input logic presetn
);

  logic [APB_ADDR_W-1:0]   paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0]              pprot;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pready;
  logic                    pslverr;

  longint unsigned         cycle;

  initial cycle = 0;

  always @(posedge pclk) cycle <= cycle + 1;

  clocking master_cb @(posedge pclk);
    default input #1step output #0;
    input  presetn;
    input  cycle;
    output paddr;
    output psel;
    output penable;
    output pwrite;
    output pwdata;
    output pstrb;
    output pprot;
    input  prdata;
    input  pready;
    input  pslverr;
  endclocking

endinterface
