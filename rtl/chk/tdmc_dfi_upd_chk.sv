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
    input logic                            dfi_phyupd_ack,

    // Command merge of the DFI unit
    input logic                            merge_hold,
    input logic                            merge_arrive,
    input logic                            merge_parked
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

  // Every source is stopped upstream, so the merge never has to park one
  a_no_command_at_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_hold |-> !merge_arrive && !merge_parked)
  else $error("command reached the DFI merge during an update hold");

  // ==========================================================================
  // PHY update
  // ==========================================================================
  a_no_command_phyupd :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfi_phyupd_req && dfi_phyupd_ack) |-> !command)
  else $error("command on the DFI during a PHY update");

endmodule
