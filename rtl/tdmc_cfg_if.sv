// ============================================================================
// tdmc_cfg_if.sv : register file configuration and commands
// ============================================================================
interface tdmc_cfg_if;
  import tdmc_pkg::*;

  cfg_t     cfg;
  csr_cmd_t cmd;

  modport csr(output cfg, output cmd);
  modport unit(input cfg, input cmd);
endinterface
