// ============================================================================
// tdmc_init_chk.sv : initialization and PHY handshake assertions
// ============================================================================
module tdmc_init_chk
  import tdmc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input logic                     bus_idle,
    input logic     [MAX_RANKS-1:0] rank_cfg,
    input logic     [MAX_RANKS-1:0] closed,
    input logic     [MAX_RANKS-1:0] block,
    input logic                     req,
    input mnt_cmd_t                 req_cmd,
    input logic                     gnt,
    input logic                     init_done,
    input logic                     init_done_pulse,
    input logic                     init_error,
    input logic                     dfi_init_start,
    input logic                     dfi_init_complete,
    input logic                     dfi_phymstr_req,
    input logic                     dfi_phymstr_ack,
    input logic                     dfi_phyupd_req,
    input logic                     dfi_phyupd_ack,
    input logic                     dfi_ctrlupd_req,
    input logic                     dfi_ctrlupd_ack,
    input logic                     ctrlupd_min_met,
    input logic                     ctrlupd_timeout,
    input logic                     ctrlupd_stop
);

  // ==========================================================================
  // Initialization
  // ==========================================================================
  a_init_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_init_start && !dfi_init_complete && !start |=> dfi_init_start || init_error)
  else $error("dfi_init_start dropped before dfi_init_complete");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_pulse |-> init_done && !$past(
      init_done
  ))
  else $error("init_done_pulse without init_done rising");

  a_done_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(init_done && (init_error || dfi_init_start)))
  else $error("init_done with an error or a running DFI init");

  // ==========================================================================
  // Maintenance requests
  // ==========================================================================
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req && !start |=> gnt || (req && $stable(
      req_cmd
  )))
  else $error("initialization request dropped or changed before its grant");

  a_req_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> ((req_cmd.rank_mask & ~block) == '0))
  else $error("initialization command to a rank that is not blocked");

  // ==========================================================================
  // PHY update and PHY master
  // ==========================================================================
  a_phyupd_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_phyupd_ack |-> $past(dfi_phyupd_req))
  else $error("phyupd_ack without a request");

  a_phyupd_ack_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dfi_phyupd_ack) |-> $past(bus_idle))
  else $error("phyupd_ack with the data bus busy");

  a_phyupd_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phyupd_ack && dfi_phyupd_req |=> dfi_phyupd_ack)
  else $error("phyupd_ack dropped while requested");

  // From the cycle after a PHY update request is seen, every rank stays
  // blocked and no MR write is picked. A request that comes while an
  // initialization start is held is not seen, and that start then goes at
  // once or the ranks are blocked for the handshake that holds it.
  logic [1:0] phyupd_req_q;
  logic [1:0] init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phyupd_req_q <= '0;
      init_done_q  <= '0;
    end else begin
      phyupd_req_q <= {phyupd_req_q[0], dfi_phyupd_req};
      init_done_q  <= {init_done_q[0], init_done};
    end
  end

  a_phyupd_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phyupd_req && phyupd_req_q[0] && init_done && init_done_q[0] && !start
    |-> ((rank_cfg & ~block) == '0))
  else $error("rank unblocked while a PHY update request is high");

  a_phyupd_no_mr_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phyupd_req && (phyupd_req_q == '1) && init_done && (init_done_q == '1) |-> !gnt)
  else $error("MR write picked while a PHY update request is high");

  a_phymstr_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_phymstr_ack |-> $past(dfi_phymstr_req))
  else $error("phymstr_ack without a request");

  a_phymstr_ack_closed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dfi_phymstr_ack
  ) |-> $past(
      bus_idle && ((closed | ~rank_cfg) == '1)
  ))
  else $error("phymstr_ack with a bank open or the bus busy");

  a_phymstr_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phymstr_ack && dfi_phymstr_req |=> dfi_phymstr_ack)
  else $error("phymstr_ack dropped while requested");

  a_phymstr_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phymstr_ack |-> ((rank_cfg & ~block) == '0))
  else $error("rank unblocked during PHY mastership");

  // ==========================================================================
  // Controller update
  // ==========================================================================
  a_ctrlupd_min :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_ctrlupd_req && !ctrlupd_min_met |=> dfi_ctrlupd_req)
  else $error("ctrlupd_req dropped before DFI_CTRLUPD.MIN cycles");

  a_ctrlupd_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_ctrlupd_req && dfi_ctrlupd_ack && !ctrlupd_timeout && !ctrlupd_stop |=> dfi_ctrlupd_req)
  else $error("ctrlupd_req dropped while acknowledged");

  a_ctrlupd_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_ctrlupd_req && ctrlupd_timeout |=> !dfi_ctrlupd_req)
  else $error("ctrlupd_req held past DFI_CTRLUPD.MAX cycles");

  a_ctrlupd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dfi_ctrlupd_req) |-> $past(bus_idle))
  else $error("ctrlupd_req with the data bus busy");

  a_ctrlupd_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_ctrlupd_req |-> ((rank_cfg & ~block) == '0))
  else $error("rank unblocked during a controller update");

endmodule
