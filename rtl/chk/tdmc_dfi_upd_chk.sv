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
    input logic merge_hold,
    input logic merge_arrive,
    input logic merge_parked
);

  logic command;
  logic command_q;
  logic command_qq;
  logic ctrlupd_req_q;
  logic phyupd_req_q;
  logic phyupd_ack_q;

  assign command = (dfi_cs_n != '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_q     <= 1'b0;
      command_qq    <= 1'b0;
      ctrlupd_req_q <= 1'b0;
      phyupd_req_q  <= 1'b0;
      phyupd_ack_q  <= 1'b0;
    end else begin
      command_q     <= command;
      command_qq    <= command_q;
      ctrlupd_req_q <= dfi_ctrlupd_req;
      phyupd_req_q  <= dfi_phyupd_req;
      phyupd_ack_q  <= dfi_phyupd_ack;
    end
  end

  // ==========================================================================
  // Controller update
  // ==========================================================================
  // From the request until the acknowledge falls, including the cycles in
  // which the acknowledge outlives the request
  a_no_command_ctrlupd :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfi_ctrlupd_req || dfi_ctrlupd_ack) |-> !command)
  else $error("command on the DFI during a controller update");

  a_quiet_before_ctrlupd :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_ctrlupd_req && !ctrlupd_req_q |-> !command_q && !command_qq)
  else $error("command on the DFI in the two cycles before a controller update");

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

  // A PHY update seen during a controller update is acknowledged after it
  a_phyupd_after_ctrlupd :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phyupd_ack && !phyupd_ack_q |-> !dfi_ctrlupd_req && !dfi_ctrlupd_ack)
  else $error("PHY update acknowledged during a controller update");

  // A hold in force while the PHY update request is high has seen the
  // request, and lasts until the request drops. The request of the cycle
  // before is asked for, because the hold reaches the merge a cycle late.
  a_phyupd_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phyupd_req && phyupd_req_q && merge_hold |=> merge_hold || !dfi_phyupd_req)
  else $error("command hold released while a PHY update request is high");

endmodule
