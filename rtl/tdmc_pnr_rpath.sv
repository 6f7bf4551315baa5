// ============================================================================
// tdmc_pnr_rpath.sv : read path with flat ports
// ============================================================================
module tdmc_pnr_rpath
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

    // DFI read phases
    output logic [           DFI_PHASES-1:0] rd_en,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] rd_cs_n,
    input  logic [DFI_PHASES*DFI_DATA_W-1:0] dfi_rddata,
    input  logic [           DFI_PHASES-1:0] dfi_rddata_valid,
    input  logic [DFI_PHASES*DFI_MASK_W-1:0] dfi_rddata_dbi,

    // Read results
    output logic                      rd_result_valid,
    output rd_info_t                  rd_result_info,
    output logic     [    LINE_W-1:0] rd_result_data,
    output logic     [ECC_LINE_W-1:0] rd_result_ecc,
    output logic                      idle
);

  tdmc_cfg_if csr_bus ();
  tdmc_cmd_if cmd ();
  tdmc_rd_result_if rd_result ();

  assign csr_bus.cfg = cfg;
  assign csr_bus.cmd = csr_cmd;
  assign cmd.act     = cmd_act;
  assign cmd.pre     = cmd_pre;
  assign cmd.cas     = cmd_cas;
  assign cmd.mnt     = cmd_mnt;

  tdmc_rpath u_rpath (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr_bus.unit),
      .cmd             (cmd.sink),
      .rd_en           (rd_en),
      .rd_cs_n         (rd_cs_n),
      .dfi_rddata      (dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata_dbi  (dfi_rddata_dbi),
      .rd_result       (rd_result.source),
      .idle            (idle)
  );

  assign rd_result_valid = rd_result.valid;
  assign rd_result_info  = rd_result.info;
  assign rd_result_data  = rd_result.data;
  assign rd_result_ecc   = rd_result.ecc;

endmodule
