// ============================================================================
// tdmc_dfi_if.sv : DFI 4.0 signals between controller and PHY
// ============================================================================
interface tdmc_dfi_if
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // ==========================================================================
  // Controller to PHY
  // ==========================================================================
  logic [DFI_PHASES*DFI_ADDR_W-1:0] address;
  logic [DFI_PHASES*BA_W-1:0]       bank;
  logic [DFI_PHASES*BG_W-1:0]       bg;
  logic [DFI_PHASES-1:0]            act_n;
  logic [DFI_PHASES*MAX_RANKS-1:0]  cs_n;
  logic [DFI_PHASES*MAX_RANKS-1:0]  cke;
  logic [DFI_PHASES*MAX_RANKS-1:0]  odt;
  logic [DFI_PHASES-1:0]            reset_n;
  logic [DFI_PHASES-1:0]            dram_clk_disable;
  logic [DFI_PHASES-1:0]            wrdata_en;
  logic [DFI_PHASES*DFI_DATA_W-1:0] wrdata;
  logic [DFI_PHASES*DFI_MASK_W-1:0] wrdata_mask;
  logic [DFI_PHASES*MAX_RANKS-1:0]  wrdata_cs_n;
  logic [DFI_PHASES-1:0]            rddata_en;
  logic [DFI_PHASES*MAX_RANKS-1:0]  rddata_cs_n;
  logic                             init_start;
  logic                             phymstr_ack;
  logic                             phyupd_ack;
  logic                             ctrlupd_req;

  // ==========================================================================
  // PHY to controller
  // ==========================================================================
  logic [DFI_PHASES*DFI_DATA_W-1:0] rddata;
  logic [DFI_PHASES-1:0]            rddata_valid;
  logic [DFI_PHASES*DFI_MASK_W-1:0] rddata_dbi;
  logic                             init_complete;
  logic                             phymstr_req;
  logic [MAX_RANKS-1:0]             phymstr_cs_state;
  logic                             phymstr_state_sel;
  logic [1:0]                       phymstr_type;
  logic                             phyupd_req;
  logic [1:0]                       phyupd_type;
  logic                             ctrlupd_ack;

  longint unsigned                  cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // PHY side
  // ==========================================================================
  clocking phy_cb @(posedge clk);
    default input #1step output #0;
    input  rst_n;
    input  cycle;
    input  address;
    input  bank;
    input  bg;
    input  act_n;
    input  cs_n;
    input  cke;
    input  odt;
    input  reset_n;
    input  dram_clk_disable;
    input  wrdata_en;
    input  wrdata;
    input  wrdata_mask;
    input  wrdata_cs_n;
    input  rddata_en;
    input  rddata_cs_n;
    input  init_start;
    input  phymstr_ack;
    input  phyupd_ack;
    input  ctrlupd_req;
    output rddata;
    output rddata_valid;
    output rddata_dbi;
    output init_complete;
    output phymstr_req;
    output phymstr_cs_state;
    output phymstr_state_sel;
    output phymstr_type;
    output phyupd_req;
    output phyupd_type;
    output ctrlupd_ack;
  endclocking

endinterface
