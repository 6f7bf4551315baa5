// ============================================================================
// tdmc_dbi_switch_chk.sv : DBI switch sequence assertions
// ============================================================================
module tdmc_dbi_switch_chk
  import tdmc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_done,
    input logic                 init_busy,
    input logic                 wr_dbi_prog,
    input logic                 rd_dbi_prog,
    input logic [MAX_RANKS-1:0] rank_cfg,
    input logic                 bus_idle,
    input logic                 rd_idle,
    input logic [MAX_RANKS-1:0] rank_sref,
    input logic [MAX_RANKS-1:0] rank_pdown,
    input logic [MAX_RANKS-1:0] closed,
    input logic                 mr_busy,
    input logic                 mr_fw_go,
    input logic                 mr_go,
    input logic [MAX_RANKS-1:0] mr_rank_mask,
    input logic [MAX_RANKS-1:0] close,
    input logic                 admit_hold,
    input logic                 lp_suspend,
    input logic                 wr_dbi_active,
    input logic                 rd_dbi_active,
    input logic                 busy
);

  // ==========================================================================
  // Active enables
  // ==========================================================================
  logic switched;
  logic quiet;
  logic quiet_q;
  logic follow_q;
  logic wr_prog_q;
  logic rd_prog_q;
  logic wr_active_q;
  logic rd_active_q;

  assign quiet = admit_hold && bus_idle && rd_idle && ((rank_cfg & ~closed) == '0);
  assign switched = (wr_dbi_active != wr_active_q) || (rd_dbi_active != rd_active_q);

  always_ff @(posedge clk) begin
    quiet_q     <= quiet;
    follow_q    <= !init_done && !init_busy;
    wr_prog_q   <= wr_dbi_prog;
    rd_prog_q   <= rd_dbi_prog;
    wr_active_q <= wr_dbi_active;
    rd_active_q <= rd_dbi_active;
  end

  // After initialization the active enables move only with admission held,
  // both data paths idle and every configured rank closed
  a_switch_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && !follow_q && switched |-> quiet_q && admit_hold)
  else $error("DBI enables switched outside a drained, closed controller");

  a_follow_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) follow_q && $past(
      rst_n
  ) |-> (wr_dbi_active == wr_prog_q) && (rd_dbi_active == rd_prog_q))
  else $error("active DBI enables do not follow CTRL before initialization");

  // ==========================================================================
  // Hold and status
  // ==========================================================================
  a_busy_is_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (busy == admit_hold) && (lp_suspend == admit_hold))
  else $error("DBI_BUSY, admission hold and power suspension disagree");

  a_hold_on_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && ((wr_dbi_prog != wr_dbi_active) || (rd_dbi_prog != rd_dbi_active)) |-> admit_hold)
  else $error("programmed and active DBI enables differ with admission open");

  // ==========================================================================
  // MR path and close
  // ==========================================================================
  a_mr_go_free :
  assert property (@(posedge clk) disable iff (!rst_n) mr_go |-> !mr_busy && !mr_fw_go && init_done)
  else $error("switch MR write handed over while the MR path is busy");

  a_mr_go_one_rank :
  assert property (@(posedge clk) disable iff (!rst_n) mr_go |-> $onehot(
      mr_rank_mask
  ) && ((mr_rank_mask & ~rank_cfg) == '0))
  else $error("switch MR write to no rank, several ranks or an unconfigured rank");

  a_close_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
    (close & ~rank_cfg) == '0 && (close & (rank_sref | rank_pdown)) == '0)
  else $error("switch closes an unconfigured or sleeping rank");

  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n) close != '0 |-> admit_hold)
  else $error("switch closes a rank with admission open");

endmodule
