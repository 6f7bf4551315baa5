// ============================================================================
// tdmc_dfi_upd_chk.sv : DFI pins during update handshakes
// ============================================================================
module tdmc_dfi_upd_chk
  import tdmc_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic [DFI_PHASES*MAX_RANKS-1:0] dfi_cs_n,
    input logic                            dfi_ctrlupd_req,
    input logic                            dfi_ctrlupd_ack,
    input logic                            dfi_phyupd_req,
    input logic                            dfi_phyupd_ack
);

  logic command;

  assign command = (dfi_cs_n != '1);

  // ==========================================================================
  // Controller update
  // ==========================================================================
  // From the request until the acknowledge falls, including the cycles in
  // which the acknowledge outlives the request
  a_no_command_ctrlupd :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfi_ctrlupd_req || dfi_ctrlupd_ack) |-> !command)
  else $error("command on the DFI during a controller update");

  // ==========================================================================
  // PHY update
  // ==========================================================================
  a_no_command_phyupd :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfi_phyupd_req && dfi_phyupd_ack) |-> !command)
  else $error("command on the DFI during a PHY update");

endmodule
