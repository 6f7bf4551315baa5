// ============================================================================
// tdmc_test_sre_refresh_owed.sv : SRE request waiting while a refresh falls owed
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_sre_ref_log extends tdmc_dram_observer;
  int ref_cycle[2][$];
  int sre_cycle[2][$];
  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
  endfunction
  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.rank < 0 || cmd.rank >= 2) return;
    if (cmd.kind == DRAM_REF) ref_cycle[cmd.rank].push_back(cmd.nck / 4);
    if (cmd.kind == DRAM_SRE) sre_cycle[cmd.rank].push_back(cmd.nck / 4);
  endfunction
endclass

class tdmc_test_sre_refresh_owed extends tdmc_scenario;

  tdmc_sre_ref_log     log;
  tdmc_refresh_monitor refresh;
  int                  hold_cycles = 4000;
  int                  delay_cycles = 100;

  function new(tdmc_tb_env env);
    super.new(env);
    log     = new(env.dram);
    refresh = new(env.dram);
  endfunction

  // Self-refresh after one idle step and no pull-in, so a rank enters it
  // owing nothing and a tick soon makes it owe one
  virtual function void configure();
    int value;
    cfg.pullin_max = 0;
    cfg.sr_en      = 1'b1;
    cfg.sr_idle    = 1;
    cfg.pd_en      = 1'b0;
    if ($value$plusargs("UPD_HOLD=%d", value)) hold_cycles = value;
    if ($value$plusargs("UPD_DELAY=%d", value)) delay_cycles = value;
  endfunction

  virtual task body();
    int          latency;
    tdmc_axi_txn txn;
    longint      start = env.cycle();
    int          drop;
    int          ref_after;
    int          sre_after;

    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    while (log.sre_cycle[0].size() == 0 && env.cycle() - start < 20000) env.wait_cycles(1);
    check(log.sre_cycle[0].size() != 0, "rank 0 never entered self-refresh");
    env.wait_cycles(200);

    // A read wakes rank 0, and a PHY update holds back its next SRE
    txn = read(0, 'h1000, 1, 5, AXI_INCR, 0);
    wait_txn(txn);
    env.wait_cycles(delay_cycles);
    env.phy.phyupd(0, hold_cycles, latency);
    check(latency >= 0, "no dfi_phyupd_ack");
    drop = env.phy.phyupd_drop_cycle;
    $display("PHY update requested in cycle %0d, acknowledged in %0d, dropped in %0d",
             env.phy.phyupd_req_cycle, env.phy.phyupd_ack_cycle, drop);
    env.wait_cycles(2000);

    // The refresh owed at the update's end comes before the next SRE
    ref_after = first_after(log.ref_cycle[0], drop);
    sre_after = first_after(log.sre_cycle[0], drop);
    $display("rank 0 after the update: REF in cycle %0d, SRE in cycle %0d", ref_after, sre_after);
    check(sre_after >= 0, "rank 0 did not enter self-refresh after the update");
    check(ref_after >= 0 && ref_after < sre_after, "rank 0 entered self-refresh before its owed REF");
    foreach (refresh.errors[i]) fail(refresh.errors[i]);

    random_traffic(16, 4'hF, 0, 4096, 50);
    drain();
  endtask

  static function int first_after(int cycles[$], int cycle);
    foreach (cycles[i]) if (cycles[i] >= cycle) return cycles[i];
    return -1;
  endfunction

endclass
