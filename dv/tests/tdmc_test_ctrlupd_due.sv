// ============================================================================
// tdmc_test_ctrlupd_due.sv : refresh, ZQCS and power-down falling due in a controller update
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// REF and ZQCS of each rank, and the ticks that fell inside an update
class tdmc_ctrlupd_due_watch extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;

  longint refs  [RANKS];
  longint zqcs  [RANKS];

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
    foreach (refs[r]) begin
      refs[r] = 0;
      zqcs[r] = 0;
    end
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.rank < 0 || cmd.rank >= RANKS) return;
    if (cmd.kind == DRAM_REF) refs[cmd.rank]++;
    if (cmd.kind == DRAM_ZQCS) zqcs[cmd.rank]++;
  endfunction

endclass

class tdmc_test_ctrlupd_due extends tdmc_scenario;

  localparam int UPDATES = 12;

  tdmc_refresh_monitor   refresh;
  tdmc_ctrlupd_due_watch watch;
  int                    ticks_inside;
  int                    zq_units_inside;
  int                    updates_seen;

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
    watch   = new(env.dram);
  endfunction

  // ZQCS every 1024 cycles and a controller update after each one, which the
  // PHY acknowledges and holds until DFI_CTRLUPD.MAX, so that refresh ticks,
  // ZQCS units and the power-down timer all expire inside updates
  virtual function void configure();
    cfg.set_short();
    cfg.ctrlupd_en  = 1'b1;
    cfg.zq_interval = 1;
    cfg.ctrlupd_min = 16;
    cfg.ctrlupd_max = 900;
    cfg.pd_en       = 1'b1;
    cfg.pd_idle     = 32;
  endfunction

  // Bursts of traffic to both ranks with idle gaps between them
  task bursts();
    while (!stop_traffic) begin
      random_traffic(int'(rng.range(4, 24)), 4'hF, longint'(rng.below(2)) << 34, 2048, 60, 1'b0, 1'b0);
      env.wait_cycles(int'(rng.range(100, 700)));
    end
  endtask

  // Counts the refresh ticks and 1024-cycle ZQ units that end inside each
  // update, from the request to the fall of the acknowledge
  task count_updates();
    bit     in_update = 1'b0;
    longint start;
    while (!stop_traffic) begin
      bit busy = env.phy.vif.phy_cb.ctrlupd_req || env.phy.vif.ctrlupd_ack;
      env.wait_cycles(1);
      if (busy && !in_update) begin
        in_update = 1'b1;
        start  = longint'(env.phy.cycle);
      end else if (!busy && in_update) begin
        longint finish = longint'(env.phy.cycle);
        in_update = 1'b0;
        updates_seen++;
        ticks_inside += refresh.ticks(0, finish) - refresh.ticks(0, start);
        zq_units_inside += int'((finish - longint'(env.phy.init_complete_cycle)) / 1024 -
                                (start - longint'(env.phy.init_complete_cycle)) / 1024);
      end
    end
  endtask

  // DFI errors of the run by command kind
  function void report_kinds();
    string names[] = '{"DRAM_ACT", "DRAM_PRE ", "DRAM_PREA", "DRAM_RD", "DRAM_WR", "DRAM_REF", "DRAM_MRS",
                       "DRAM_ZQCS", "DRAM_SRE", "CKE changed"};
    foreach (names[k]) begin
      int count = 0;
      foreach (env.phy.error_log[i])
        for (int c = 0; c + names[k].len() <= env.phy.error_log[i].len(); c++)
          if (env.phy.error_log[i].substr(c, c + names[k].len() - 1) == names[k]) begin
            count++;
            break;
          end
      if (count != 0) $display("during controller updates: %0d x %s", count, names[k]);
    end
    $display("DFI errors: %0d", env.phy.error_count);
  endfunction

  virtual task body();
    longint start;

    // DFI errors are collected and the run goes on, so that every kind of
    // command that reaches an update is reported; the count still fails the
    // run at its end
    env.phy.report_as_error = 1'b0;
    env.phy.ctrlupd_busy    = -1;
    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    stop_traffic = 1'b0;
    fork
      bursts();
      count_updates();
    join_none

    // Power-down only, then self-refresh as well
    start = env.cycle();
    while (updates_seen < UPDATES / 2 && env.cycle() - start < 40000) env.wait_cycles(64);
    cfg.sr_en   = 1'b1;
    cfg.sr_idle = 2;
    write_reg(REG_SR_IDLE, 32'(cfg.sr_idle));
    write_reg(REG_CTRL, fw.ctrl_value());
    while (updates_seen < UPDATES && env.cycle() - start < 80000) env.wait_cycles(64);
    stop_traffic = 1'b1;
    drain();
    env.phy.ctrlupd_busy = 8;

    $display("controller updates: %0d acknowledged, %0d seen, longest request %0d cycles", env.phy.ctrlupd_count,
             updates_seen, env.phy.ctrlupd_longest);
    $display("due inside updates: %0d refresh ticks of rank 0, %0d ZQ units", ticks_inside, zq_units_inside);
    $display("REF %0d/%0d, ZQCS %0d/%0d, power-down entries %0d/%0d, self-refresh entries %0d/%0d",
             watch.refs[0], watch.refs[1], watch.zqcs[0], watch.zqcs[1], env.dram.count(0, DRAM_PDE),
             env.dram.count(1, DRAM_PDE), env.dram.count(0, DRAM_SRE), env.dram.count(1, DRAM_SRE));
    report_kinds();
    check(updates_seen >= UPDATES, $sformatf("%0d controller updates seen, %0d wanted", updates_seen, UPDATES));
    check(ticks_inside != 0, "no refresh tick fell inside a controller update");
    check(zq_units_inside != 0, "no ZQCS fell due inside a controller update");
    check(watch.refs[0] != 0 && watch.refs[1] != 0, "a rank was never refreshed");
    check(watch.zqcs[0] > 1 && watch.zqcs[1] > 1, "ZQCS was not repeated on both ranks");
    check(env.dram.count(0, DRAM_PDE) + env.dram.count(1, DRAM_PDE) != 0, "no rank entered power-down");
    check(env.dram.count_of("tREFI") == 0, "a refresh deadline passed");
  endtask

endclass
