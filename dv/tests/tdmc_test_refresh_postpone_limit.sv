// ============================================================================
// tdmc_test_refresh_postpone_limit.sv : forced refresh while one bank streams
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// REFs to rank 0 issued while the streaming ports still had requests queued
class tdmc_busy_ref_watch extends tdmc_dram_observer;

  tdmc_tb_env env;
  int         busy_refs;

  function new(tdmc_tb_env env);
    super.new();
    this.env = env;
    env.dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.kind == DRAM_REF && cmd.rank == 0 && env.axi[0].outstanding() + env.axi[1].outstanding() != 0)
      busy_refs++;
  endfunction

endclass

class tdmc_test_refresh_postpone_limit extends tdmc_scenario;

  tdmc_refresh_monitor refresh;
  tdmc_busy_ref_watch  busy_watch;

  function new(tdmc_tb_env env);
    super.new(env);
    refresh    = new(env.dram);
    busy_watch = new(env);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.postpone_max = 8;
    cfg.page_policy  = 0;
  endfunction

  // Rank 0, bank group 0, bank 0, row 5: 128 lines four line addresses apart.
  // Rank 1 is kept busy as well, because a busy rank joins the refresh window
  // of an idle one and would never reach its limit.
  virtual task body();
    longint base   = addr_at(0, 0, 0, 5, 0);
    int     period = cfg.timing.t_refi / 4;
    longint finish;

    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    stop_traffic = 1'b0;
    fork
      keep_busy(0, 16, base, 512, 60, 4);
      keep_busy(1, 16, base, 512, 30, 4);
      keep_busy(2, 12, longint'(1) << 34, 1 << 14, 50);
      keep_busy(3, 12, (longint'(1) << 34) + 'h10_0000, 1 << 14, 50);
    join_none

    // Run until the forced refresh has come round twice
    finish = env.cycle() + longint'((2 * cfg.postpone_max + 4) * period);
    while (env.cycle() < finish) env.wait_cycles(64);
    stop_traffic = 1'b1;
    drain();

    $display("rank 0: %0d REFs, most owed %0d, %0d REFs with the stream queued", env.dram.count(0, DRAM_REF),
             refresh.most_owed[0], busy_watch.busy_refs);
    check(refresh.most_owed[0] >= cfg.postpone_max,
          $sformatf("rank 0 owed at most %0d refreshes, the postponement limit %0d was not reached",
                    refresh.most_owed[0], cfg.postpone_max));
    check(busy_watch.busy_refs != 0, "no REF was issued while the streaming bank had requests queued");
    check(env.dram.count_of("tREFI") == 0, "a refresh deadline passed");
  endtask

endclass
