// ============================================================================
// tdmc_pnr_timing.sv : timing engine with flat ports
// ============================================================================
module tdmc_pnr_timing
  import tdmc_pkg::*;
#(
    parameter int unsigned RANKS = MAX_RANKS,
    parameter int unsigned BANKS = BANKS_PER_RANK
) (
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

    // Bank state and legality
    output logic [NUM_BANKS-1:0]            bank_open,
    output logic [NUM_BANKS-1:0][ROW_W-1:0] bank_open_row,
    output logic [NUM_BANKS-1:0]            bank_act_ok,
    output logic [NUM_BANKS-1:0]            bank_pre_ok,
    output logic [NUM_BANKS-1:0]            bank_rd_ok,
    output logic [NUM_BANKS-1:0]            bank_wr_ok,
    output logic [MAX_RANKS-1:0]            bank_prea_ok,
    output logic [MAX_RANKS-1:0][     15:0] bank_mnt_ok
);

  tdmc_cfg_if csr_bus ();
  tdmc_cmd_if cmd ();
  tdmc_bank_if bank ();

  assign csr_bus.cfg = cfg;
  assign csr_bus.cmd = csr_cmd;
  assign cmd.act     = cmd_act;
  assign cmd.pre     = cmd_pre;
  assign cmd.cas     = cmd_cas;
  assign cmd.mnt     = cmd_mnt;

  tdmc_timing #(
      .RANKS(RANKS),
      .BANKS(BANKS)
  ) u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_bus.unit),
      .cmd  (cmd.sink),
      .bank (bank.timing)
  );

  assign bank_open     = bank.open;
  assign bank_open_row = bank.open_row;
  assign bank_act_ok   = bank.act_ok;
  assign bank_pre_ok   = bank.pre_ok;
  assign bank_rd_ok    = bank.rd_ok;
  assign bank_wr_ok    = bank.wr_ok;
  assign bank_prea_ok  = bank.prea_ok;
  assign bank_mnt_ok   = bank.mnt_ok;

endmodule
