// ============================================================================
// tdmc_test_phyupd_mr_write.sv : PHY update requested while a run-time MR write waits
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// REF and MRS at the pins, in DFI cycles
class tdmc_phyupd_mr_log extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;

  int ref_cycle [RANKS][$];
  int mrs_cycle [$];
  int mrs_rank  [$];
  int mrs_mr    [$];

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.rank < 0 || cmd.rank >= RANKS) return;
    if (cmd.kind == DRAM_REF) ref_cycle[cmd.rank].push_back(cmd.nck / 4);
    if (cmd.kind == DRAM_MRS) begin
      mrs_cycle.push_back(cmd.nck / 4);
      mrs_rank.push_back(cmd.rank);
      mrs_mr.push_back(cmd.mr);
    end
  endfunction

endclass

// Idle channel, reset timing set, two ranks. At a REF of rank r, MR_CMD is
// written (MR3, value 0, RANK_MASK r, GO), so the MR write waits for tRFC,
// and the PHY raises dfi_phyupd_req as that APB write completes, or up to 16
// cycles later in the later cases. The PHY holds the update for tRFC and 8 to
// 60 cycles more after its acknowledge, so the MR write falls due while the
// update runs. A shorter update ends inside tRFC, where the MRS could not go
// anyway.
class tdmc_test_phyupd_mr_write extends tdmc_scenario;

  localparam int CASES       = 8;
  localparam int STATUS_POLL = 64;

  tdmc_dfi_hold_monitor holds;
  tdmc_phyupd_mr_log    log;

  function new(tdmc_tb_env env);
    super.new(env);
    log = new(env.dram);
  endfunction

  virtual function void configure();
    cfg.phyupd_resp = 64;
  endfunction

  // The acknowledge comes within PHYUPD_RESP cycles of the idle data bus,
  // plus four cycles of the controller's pipeline, whatever MR write waits.
  // The monitor checks it, and this is the PHY's time-out.
  function int ack_bound();
    return cfg.phyupd_resp + 4;
  endfunction

  // STATUS.MR_BUSY after the request drops: the rest of tRFC, the precharge
  // check, the MRS and an APB read of STATUS
  function int mr_bound();
    return ceil4(cfg.timing.t_rfc) + ceil4(close_nck()) + ceil4(cfg.timing.t_mod) + STATUS_POLL;
  endfunction

  task one_case(int n);
    int        rank       = n % 2;
    int        refs       = log.ref_cycle[rank].size();
    int        first_mrs  = log.mrs_cycle.size();
    int        first_viol = holds.violations.size();
    int        extra      = n < CASES / 2 ? 0 : int'(rng.range(1, 16));
    int        hold       = ceil4(cfg.timing.t_rfc) + int'(rng.range(8, 60));
    int        start      = env.phy.cycle;
    int        ref_at;
    int        written;
    int        latency;
    int        request;
    int        ack;
    int        drop;
    int        mrs_at     = -1;
    int        mrs_count  = 0;
    int        idle_done  = -1;
    bit [31:0] status;
    string     what;

    while (log.ref_cycle[rank].size() == refs && env.phy.cycle - start < cfg.timing.t_refi) env.wait_cycles(1);
    if (log.ref_cycle[rank].size() == refs) begin
      fail($sformatf("case %0d: no REF of rank %0d within %0d cycles", n, rank, cfg.timing.t_refi));
      return;
    end
    ref_at = log.ref_cycle[rank][refs];
    write_reg(REG_MR_CMD, {1'b1, 9'd0, 2'(1 << rank), 1'b0, 3'd3, 2'd0, 14'd0});
    written = env.phy.cycle;
    if (extra != 0) env.wait_cycles(extra);
    env.phy.phyupd(int'(rng.below(4)), hold, latency);
    request = env.phy.phyupd_req_cycle;
    ack     = latency >= 0 ? env.phy.phyupd_ack_cycle : -1;
    drop    = env.phy.phyupd_drop_cycle;

    do begin
      read_reg(REG_STATUS, status);
      if (!status[STATUS_MR_BUSY]) begin
        idle_done = env.phy.cycle;
        break;
      end
    end while (env.phy.cycle - drop < mr_bound());

    for (int i = first_mrs; i < log.mrs_cycle.size(); i++)
      if (log.mrs_rank[i] == rank && log.mrs_mr[i] == 3) begin
        if (mrs_at < 0) mrs_at = log.mrs_cycle[i];
        mrs_count++;
      end
    what = $sformatf("case %0d: MR_CMD (MR3 to rank %0d) written at the REF of cycle %0d, dfi_phyupd_req up in %0d", n,
                     rank, ref_at, request);
    $display("%s (write done in %0d), dfi_phyupd_ack in %0d (%0d cycles), request down in %0d, MRS MR3 to rank %0d in %0d, STATUS.MR_BUSY clear by %0d, %0d violations",
             what, written, ack, latency, drop, rank, mrs_at, idle_done, holds.violations.size() - first_viol);

    check(latency >= 0, $sformatf("%s: no dfi_phyupd_ack within %0d cycles", what, env.phy.handshake_timeout));
    check(mrs_count == 1, $sformatf("%s: %0d MRS of MR3 to rank %0d, expected 1", what, mrs_count, rank));
    check(mrs_at < 0 || mrs_at >= drop, $sformatf("%s: MRS in cycle %0d, before the request dropped in %0d", what,
                                                  mrs_at, drop));
    check(idle_done >= 0, $sformatf("%s: STATUS.MR_BUSY still 1 %0d cycles after the request dropped", what,
                                    env.phy.cycle - drop));
  endtask

  virtual task body();
    // DFI errors are collected and the run goes on, so that every case is
    // reported; their count still fails the run
    env.phy.report_as_error   = 1'b0;
    env.phy.handshake_timeout = 8 * ack_bound();
    holds = new(env.phy, cfg.phyupd_resp);

    random_traffic(32, 4'hF, 0, 4096, 50);
    drain();
    for (int n = 0; n < CASES; n++) begin
      env.wait_cycles(int'(rng.range(50, 300)));
      one_case(n);
    end
    random_traffic(32, 4'hF, 0, 4096, 50);
    drain();

    $display("PHY updates: %0d, worst acknowledge %0d cycles after its start point", holds.phyupd_count,
             holds.phyupd_worst);
    $display("DFI hold violations: %0d, DFI errors: %0d", holds.violations.size(), env.phy.error_count);
    foreach (holds.violations[i]) if (i < 20) fail(holds.violations[i]);
    check(holds.violations.size() <= 20, $sformatf("%0d further DFI hold violations", holds.violations.size() - 20));
  endtask

endclass
