// ============================================================================
// tdmc_test_ctrlupd_pre_window.sv : maintenance commands falling due just before a controller update
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Controller update spans and REFs, in DFI cycles
class tdmc_update_spans extends tdmc_dfi_observer;

  int rise     [$];
  int finish   [$];
  int ref_cycle[$];
  int ref_rank [$];
  bit busy_q;

  function new(tdmc_dfi_phy_model phy);
    super.new();
    phy.observers.push_back(this);
  endfunction

  virtual function void sample(tdmc_dfi_cycle sampled);
    bit busy = sampled.ctrlupd_req || sampled.ctrlupd_ack;
    if (busy && !busy_q) rise.push_back(sampled.cycle);
    if (!busy && busy_q) finish.push_back(sampled.cycle);
    foreach (sampled.kind[i])
      if (sampled.kind[i] == DRAM_REF) begin
        ref_cycle.push_back(sampled.cycle);
        ref_rank.push_back(sampled.rank[i]);
      end
    busy_q = busy;
  endfunction

endclass

// Two cases, chosen by +PRE_CASE, each with ZQ_INTERVAL 1, CTRL.CTRLUPD_EN
// and PULLIN_MAX 0.
//
// zqcs: open page policy, tRP 23 to 26 clocks (one initialization each),
// DFI_CTRLUPD MIN 8 and MAX 32, the PHY acknowledging two cycles after the
// request. One to four reads of rank 1 arrive between ZQ intervals, so rank 1
// holds open rows when the ZQCS of both ranks fall due together, and its PREA
// and ZQCS meet the update of rank 0's ZQCS.
//
// ref: both ranks idle, T_REFI 2400 clocks, DFI_CTRLUPD MIN 8 and MAX 150,
// the PHY dropping its acknowledge 2 to 13 cycles after the request. The
// ZQCS of both ranks give two updates back to back, and over 80 ZQ intervals
// the refresh ticks (every 600 cycles) pass every phase of them (every 1024
// cycles), so a refresh falls due during an update.
//
// No command may reach the DFI from two cycles before dfi_ctrlupd_req rises
// until dfi_ctrlupd_ack is low after it has dropped, and every ZQCS is
// followed by an update. The zqcs case fails when no update rises in the
// first cycle the hold allows after a command, and the ref case when no REF
// is held by an update.
class tdmc_test_ctrlupd_pre_window extends tdmc_scenario;

  localparam int FIRST_T_RP      = 23;
  localparam int LAST_T_RP       = 26;
  localparam int ZQCS_INTERVALS  = 10;
  localparam int REF_INTERVALS   = 80;
  localparam int READ_LINES      = 32;

  tdmc_dfi_hold_monitor holds;
  tdmc_update_spans     spans;
  bit                   ref_case;
  longint               read_lines[$];
  int                   update_count;

  function new(tdmc_tb_env env);
    string name;
    super.new(env);
    if (!$value$plusargs("PRE_CASE=%s", name)) name = "zqcs";
    ref_case = name == "ref";
    holds    = new(env.phy, cfg.phyupd_resp);
    spans    = new(env.phy);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.pullin_max  = 0;
    cfg.zq_interval = 1;
    cfg.ctrlupd_en  = 1'b1;
    cfg.ctrlupd_min = 8;
    if (ref_case) begin
      cfg.timing.t_refi = 2400;
      cfg.ctrlupd_max   = 150;
    end else begin
      cfg.page_policy = 0;
      cfg.ctrlupd_max = 32;
    end
  endfunction

  virtual task run();
    configure();
    apply_plusargs();

    // DFI errors are collected and the run goes on, so that every case is
    // reported; their count still fails the run
    env.phy.report_as_error   = 1'b0;
    env.phy.ctrlupd_ack_delay = 2;
    if (ref_case) begin
      bring_up();
      if (init_ok) body();
    end else begin
      for (int t_rp = FIRST_T_RP; t_rp <= LAST_T_RP; t_rp++) begin
        if (t_rp != FIRST_T_RP) next_timing_set();
        cfg.timing.t_rp = t_rp;
        cfg.timing.t_rc = cfg.timing.t_ras + t_rp;
        bring_up();
        if (!init_ok) break;
        body();
      end
    end
    report();
    finish_checks();
  endtask

  // ==========================================================================
  // ZQCS case
  // ==========================================================================
  task zqcs_set();
    longint start;
    read_lines.delete();
    for (int n = 0; n < READ_LINES; n++) begin
      longint addr = addr_at(1, int'(rng.below(4)), int'(rng.below(4)), int'(rng.below(1 << 17)),
                             int'(rng.below(128)));
      read_lines.push_back(addr);
      void'(write(int'(rng.below(PORTS)), addr));
    end
    drain();
    start = env.cycle();
    while (env.cycle() - start < ZQCS_INTERVALS * 1024) begin
      int reads = int'(rng.range(1, 4));
      env.wait_cycles(int'(rng.range(200, 900)));
      for (int n = 0; n < reads; n++)
        void'(read(int'(rng.below(PORTS)), read_lines[rng.below(READ_LINES)], 1, 5, AXI_INCR, int'(rng.below(4))));
    end
    drain();
    $display("tRP %0d: %0d controller updates so far, PREA to rank 1 %0d, ZQCS %0d/%0d", cfg.timing.t_rp,
             holds.ctrlupd_count, env.dram.count(1, DRAM_PREA), env.dram.count(0, DRAM_ZQCS),
             env.dram.count(1, DRAM_ZQCS));
  endtask

  // ==========================================================================
  // REF case
  // ==========================================================================
  // The acknowledge timing of the next update is drawn once the last one has
  // ended. It falls 2 + delay + busy cycles after the request rises.
  task vary_ack();
    int seen = holds.ctrlupd_count;
    while (!stop_traffic) begin
      int fall  = int'(rng.range(2, 13));
      int delay = int'(rng.range(0, fall - 2 < 2 ? fall - 2 : 2));
      env.phy.ctrlupd_ack_delay = delay;
      env.phy.ctrlupd_busy      = fall - 2 - delay;
      while (!stop_traffic && holds.ctrlupd_count == seen) env.wait_cycles(1);
      while (!stop_traffic && holds.ctrlupd_end < holds.ctrlupd_rise) env.wait_cycles(1);
      seen = holds.ctrlupd_count;
      update_count++;
    end
  endtask

  task ref_set();
    random_traffic(32, 4'hF, 0, 4096, 50, 1'b0, 1'b0);
    random_traffic(32, 4'hF, longint'(1) << 34, 4096, 50, 1'b0, 1'b0);
    drain();
    stop_traffic = 1'b0;
    fork
      vary_ack();
    join_none
    env.wait_cycles(REF_INTERVALS * 1024);
    stop_traffic = 1'b1;
    env.phy.ctrlupd_ack_delay = 2;
    env.phy.ctrlupd_busy      = 8;
    random_traffic(32, 4'hF, 0, 4096, 50, 1'b0, 1'b0);
    random_traffic(32, 4'hF, longint'(1) << 34, 4096, 50, 1'b0, 1'b0);
    drain();
    $display("REF %0d/%0d, ZQCS %0d/%0d, %0d controller updates with drawn acknowledge timing", env.dram.count(0, DRAM_REF),
             env.dram.count(1, DRAM_REF), env.dram.count(0, DRAM_ZQCS), env.dram.count(1, DRAM_ZQCS), update_count);
  endtask

  virtual task body();
    if (ref_case) ref_set();
    else zqcs_set();
  endtask

  // REFs placed late because their rank's refresh fell due during an update.
  // A rank's REFs normally follow the tick by a fixed count of cycles, the
  // least seen in the run, and a REF later than that whose due cycle lies
  // inside an update and which follows the update's end is counted.
  function int refs_held_by_update();
    int period = cfg.timing.t_refi / 4;
    int origin = env.phy.init_complete_cycle + period - 1;
    int normal[2] = '{period, period};
    int count = 0;
    foreach (spans.ref_cycle[i])
      if (spans.ref_cycle[i] >= origin && (spans.ref_cycle[i] - origin) % period < normal[spans.ref_rank[i]])
        normal[spans.ref_rank[i]] = (spans.ref_cycle[i] - origin) % period;
    foreach (spans.ref_cycle[i]) begin
      int cycle = spans.ref_cycle[i];
      int due;
      if (cycle < origin) continue;
      due = cycle - (cycle - origin) % period + normal[spans.ref_rank[i]];
      if (cycle == due) continue;
      foreach (spans.finish[u])
        if (spans.rise[u] <= due && due < spans.finish[u] && cycle >= spans.finish[u]) begin
          count++;
          break;
        end
    end
    return count;
  endfunction

  function void report();
    $display("controller updates: %0d, rises by cycles since the last command:%s", holds.ctrlupd_count,
             holds.near_text());
    $display("DFI hold violations: %0d, DFI errors: %0d", holds.violations.size(), env.phy.error_count);
    foreach (holds.violations[i]) if (i < 20) fail(holds.violations[i]);
    check(holds.violations.size() <= 20, $sformatf("%0d further DFI hold violations", holds.violations.size() - 20));
    check(holds.zqcs_unserved(env.phy.cycle - 1500) == 0,
          $sformatf("%0d ZQCS not followed by a controller update", holds.zqcs_unserved(env.phy.cycle - 1500)));
    check(holds.ctrlupd_count != 0, "no controller update was seen");
    if (ref_case) begin
      int held = refs_held_by_update();
      $display("REFs held by a controller update: %0d", held);
      check(held != 0, "no refresh fell due during a controller update");
    end else begin
      check(holds.near_rise[tdmc_dfi_hold_monitor::PIPELINE+1] != 0,
            $sformatf("no dfi_ctrlupd_req rose %0d cycles after a command, the first cycle the hold allows",
                      tdmc_dfi_hold_monitor::PIPELINE + 1));
    end
    check(env.dram.count_of("tREFI") == 0, "a refresh deadline passed");
  endfunction

endclass
