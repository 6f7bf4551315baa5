// ============================================================================
// tdmc_test_postpone_limit_lowered.sv : POSTPONE_MAX lowered with refreshes owed
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_postpone_limit_lowered extends tdmc_scenario;

  tdmc_refresh_monitor refresh;
  int owed_at_write = 4;
  int new_postpone  = 1;

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
  endfunction

  virtual function void configure();
    int value;
    cfg.set_short();
    cfg.postpone_max = 8;
    cfg.pullin_max   = 0;
    cfg.page_policy  = 0;
    cfg.escal_time   = 4095;
    cfg.derive_dfi();
    if ($value$plusargs("OWED=%d", value)) owed_at_write = value;
    if ($value$plusargs("LOW_POSTPONE=%d", value)) new_postpone = value;
  endfunction

  virtual task body();
    longint base   = addr_at(0, 0, 0, 5, 0);
    int     period = cfg.timing.t_refi / 4;
    longint finish;
    longint written;
    int     refs_at_write;
    int     most_owed = -100;
    longint most_owed_cycle = 0;

    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    stop_traffic = 1'b0;
    fork
      keep_busy(0, 16, base, 512, 60, 4);
      keep_busy(1, 16, base, 512, 30, 4);
      keep_busy(2, 12, 'h0, 1 << 14, 50);
      keep_busy(3, 12, 'h10_0000, 1 << 14, 50);
    join_none

    // Lower POSTPONE_MAX once rank 0 owes enough
    finish = env.cycle() + longint'(12 * period);
    while (refresh.owed(0, env.cycle()) < owed_at_write && env.cycle() < finish) env.wait_cycles(1);
    check(refresh.owed(0, env.cycle()) >= owed_at_write, "rank 0 never owed enough refreshes");
    written       = env.cycle();
    refs_at_write = refresh.refs[0];
    write_reg(REG_REF_CTRL, {24'd0, 4'(cfg.pullin_max), 4'(new_postpone)});
    $display("[%0t] REF_CTRL written with POSTPONE_MAX %0d in cycle %0d, rank 0 owing %0d", $time,
             new_postpone, written, refresh.owed(0, written));

    // The owed REFs within one interval, then no more than the new limit.
    // Ticks are counted 16 cycles late, which covers the REF's path to the
    // pins.
    env.wait_cycles(period);
    check(refresh.refs[0] - refs_at_write >= owed_at_write - new_postpone,
          $sformatf("rank 0 made %0d REFs in the interval after the write", refresh.refs[0] - refs_at_write));
    for (int n = 0; n < 4 * period; n++) begin
      int owed = refresh.owed(0, env.cycle() - 16);
      if (owed > most_owed) begin
        most_owed       = owed;
        most_owed_cycle = env.cycle();
      end
      env.wait_cycles(1);
    end
    $display("rank 0: %0d REFs since the write, most owed %0d in cycle %0d of the last %0d cycles",
             refresh.refs[0] - refs_at_write, most_owed, most_owed_cycle, 4 * period);
    check(most_owed <= new_postpone,
          $sformatf("rank 0 owed %0d refreshes in cycle %0d against POSTPONE_MAX %0d", most_owed,
                    most_owed_cycle, new_postpone));
    stop_traffic = 1'b1;
    drain();
  endtask

endclass
