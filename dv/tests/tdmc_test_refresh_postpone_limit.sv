// ============================================================================
// tdmc_test_refresh_postpone_limit.sv : forced refresh while one bank streams
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Cycle and owed count of every REF to rank 0. It must be registered ahead of
// the refresh monitor, so the owed count read here excludes the REF itself.
class tdmc_limit_ref_watch extends tdmc_dram_observer;

  tdmc_tb_env          env;
  tdmc_refresh_monitor refresh;
  longint              ref_cycle [$];
  int                  ref_owed  [$];
  int                  busy_refs;

  function new(tdmc_tb_env env);
    super.new();
    this.env = env;
    env.dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    longint cycle = longint'(cmd.nck) / 4;
    if (cmd.kind != DRAM_REF || cmd.rank != 0 || refresh == null || !refresh.enabled[0]) return;
    ref_cycle.push_back(cycle);
    ref_owed.push_back(refresh.owed(0, cycle));
    if (env.axi[0].outstanding() + env.axi[1].outstanding() != 0) busy_refs++;
  endfunction

endclass

class tdmc_test_refresh_postpone_limit extends tdmc_scenario;

  tdmc_limit_ref_watch limit_watch;
  tdmc_refresh_monitor refresh;

  function new(tdmc_tb_env env);
    super.new(env);
    limit_watch         = new(env);
    refresh             = new(env.dram);
    limit_watch.refresh = refresh;
  endfunction

  // No refresh is pulled in, so the rank enters the stream owing none ahead
  // and its window opens on the owed count, not on the gap since its last REF.
  // Queued requests are kept below class 3, which would let the forced REF
  // wait for its last moment, so the REF must follow the first moment.
  virtual function void configure();
    cfg.set_short();
    cfg.postpone_max = 8;
    cfg.pullin_max   = 0;
    cfg.page_policy  = 0;
    cfg.escal_time   = 4095;
    cfg.derive_dfi();
  endfunction

  // Cycles from the tick that opens the window to the REF: the block until
  // the precharge is legal, the precharge, and the margin that the last
  // moment keeps for the block to reach the scheduler and the REF request
  function int first_moment_cycles();
    tdmc_ddr4_timing t     = cfg.timing;
    int              close = t.t_ras;
    if (t.al + t.cwl + 4 + t.t_wr > close) close = t.al + t.cwl + 4 + t.t_wr;
    if (t.al + t.t_rtp > close) close = t.al + t.t_rtp;
    return ceil4(close) + ceil4(t.t_rp) + 16;
  endfunction

  // Ports 0 and 1 stream rank 0, bank group 0, bank 0, row 5 (128 lines four
  // line addresses apart), and ports 2 and 3 load the rest of rank 0, so the
  // rank never runs out of queued requests. Rank 1 stays idle. A busy rank
  // joins the other rank's forced window, so a second busy rank one refresh
  // ahead would hold rank 0 one below its limit.
  virtual task body();
    longint base   = addr_at(0, 0, 0, 5, 0);
    int     period = cfg.timing.t_refi / 4;
    int     bound  = first_moment_cycles();
    int     at_limit;
    int     worst_delay;
    longint finish;

    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    stop_traffic = 1'b0;
    fork
      keep_busy(0, 16, base, 512, 60, 4);
      keep_busy(1, 16, base, 512, 30, 4);
      keep_busy(2, 12, 'h0, 1 << 14, 50);
      keep_busy(3, 12, 'h10_0000, 1 << 14, 50);
    join_none

    // The limit is reached within POSTPONE_MAX ticks, and the forced refresh
    // then comes round at every tick
    finish = env.cycle() + longint'((2 * cfg.postpone_max + 4) * period);
    while (env.cycle() < finish) env.wait_cycles(64);
    stop_traffic = 1'b1;
    drain();

    // REFs at the limit and their delay from the tick that opened the window
    at_limit    = 0;
    worst_delay = 0;
    foreach (limit_watch.ref_cycle[i]) begin
      longint cycle = limit_watch.ref_cycle[i];
      longint tick  = refresh.origin[0] + longint'(refresh.ticks(0, cycle)) * period - 1;
      if (limit_watch.ref_owed[i] != cfg.postpone_max) continue;
      at_limit++;
      if (int'(cycle - tick) > worst_delay) worst_delay = int'(cycle - tick);
      check(cycle - tick <= longint'(bound),
            $sformatf("forced REF at cycle %0d, %0d cycles after the tick that opened the window, limit %0d", cycle,
                      cycle - tick, bound));
    end

    $display("rank 0: %0d REFs, most owed %0d, %0d REFs at the limit, latest %0d cycles after its tick (limit %0d)",
             limit_watch.ref_cycle.size(), refresh.most_owed[0], at_limit, worst_delay, bound);
    $display("rank 0: %0d REFs with the stream outstanding", limit_watch.busy_refs);
    check(refresh.most_owed[0] <= cfg.postpone_max,
          $sformatf("rank 0 owed %0d refreshes at a REF, past the postponement limit %0d", refresh.most_owed[0],
                    cfg.postpone_max));
    check(at_limit >= 2, $sformatf("rank 0 reached the postponement limit %0d at %0d REFs, at least 2 expected",
                                   cfg.postpone_max, at_limit));
    check(limit_watch.busy_refs != 0, "no REF was issued while the streaming bank had requests queued");
    check(env.dram.count_of("tREFI") == 0, "a refresh deadline passed");
  endtask

endclass
