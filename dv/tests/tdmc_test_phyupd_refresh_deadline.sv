// ============================================================================
// tdmc_test_phyupd_refresh_deadline.sv : PHY update held across refresh ticks
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_phyupd_ref_log extends tdmc_dram_observer;
  int ref_cycle[2][$];
  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
  endfunction
  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.kind == DRAM_REF && cmd.rank >= 0 && cmd.rank < 2) ref_cycle[cmd.rank].push_back(cmd.nck / 4);
  endfunction
endclass

class tdmc_test_phyupd_refresh_deadline extends tdmc_scenario;

  tdmc_phyupd_ref_log log;

  int hold_cycles  = 10000;
  int delay_cycles = 6000;

  function new(tdmc_tb_env env);
    super.new(env);
    log = new(env.dram);
  endfunction

  // POSTPONE_MAX 1 and no pull-in put each rank's deadline one interval
  // after its previous REF, so the update below holds the DFI across it
  virtual function void configure();
    int value;
    cfg.postpone_max = 1;
    cfg.pullin_max   = 0;
    if ($value$plusargs("POSTPONE_MAX=%d", value)) cfg.postpone_max = value;
    if ($value$plusargs("PULLIN_MAX=%d", value)) cfg.pullin_max = value;
    if ($value$plusargs("UPD_HOLD=%d", value)) hold_cycles = value;
    if ($value$plusargs("UPD_DELAY=%d", value)) delay_cycles = value;
  endfunction

  virtual task body();
    int     latency;
    int     period = cfg.timing.t_refi / 4;
    int     request;
    int     drop;

    // The update's wait for a type-0 acknowledge is short, but the hold
    // outlasts the default handshake limit
    env.phy.handshake_timeout = hold_cycles + 100000;
    random_traffic(32, 4'hF, 0, 4096, 50);
    drain();
    env.wait_cycles(delay_cycles);
    env.phy.phyupd(0, hold_cycles, latency);
    check(latency >= 0, "no dfi_phyupd_ack");
    request = env.phy.phyupd_req_cycle;
    drop    = env.phy.phyupd_drop_cycle;
    $display("PHY update requested in cycle %0d, acknowledged in %0d, dropped in %0d", request,
             env.phy.phyupd_ack_cycle, drop);
    random_traffic(32, 4'hF, 0, 4096, 50);
    drain();

    // Each rank refreshes within its limit, lengthened across the update by
    // the cycles from its request to its fall, and refreshes again once the
    // update ends
    for (int r = 0; r < 2; r++) begin
      int     previous = -1;
      bit     after    = 1'b0;
      foreach (log.ref_cycle[r][i]) begin
        int now   = log.ref_cycle[r][i];
        int limit = (cfg.postpone_max + 1) * period + 16;
        if (previous >= 0 && previous < drop && now > request) limit += drop - request;
        check(!(now > env.phy.phyupd_ack_cycle && now < drop),
              $sformatf("rank %0d REF in cycle %0d during the PHY update", r, now));
        if (previous >= 0)
          check(now - previous <= limit,
                $sformatf("rank %0d REFs in cycles %0d and %0d, %0d cycles allowed", r, previous, now, limit));
        if (now >= drop && now <= drop + 256) after = 1'b1;
        previous = now;
      end
      $display("rank %0d: %0d REFs, the first after the update in cycle %0d", r, log.ref_cycle[r].size(),
               first_after(log.ref_cycle[r], drop));
      check(after, $sformatf("rank %0d did not refresh within 256 cycles of the update's end", r));
    end
  endtask

  static function int first_after(int cycles[$], int cycle);
    foreach (cycles[i]) if (cycles[i] >= cycle) return cycles[i];
    return -1;
  endfunction

endclass
