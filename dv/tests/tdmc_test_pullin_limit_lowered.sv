// ============================================================================
// tdmc_test_pullin_limit_lowered.sv : REF_CTRL lowered after refreshes were pulled in
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Refresh ticks since the previous REF and the owed count at every REF. It is
// registered ahead of the refresh monitor, so the owed count read here
// excludes the REF itself.
class tdmc_pullin_ref_watch extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;

  tdmc_refresh_monitor refresh;
  longint              after;
  int                  last_ticks [RANKS];
  int                  refs       [RANKS];
  int                  ahead_refs [RANKS];
  int                  owed_min   [RANKS];
  int                  since_min  [RANKS];

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
    after = FOREVER_CYCLE;
    foreach (refs[r]) begin
      last_ticks[r] = 0;
      refs[r]       = 0;
      ahead_refs[r] = 0;
      owed_min[r]   = 1000;
      since_min[r]  = 1000;
    end
  endfunction

  // A REF made while no refresh is owed must be one the gap rule forces:
  // POSTPONE_MAX ticks since the rank's previous REF. The owed count and the
  // ticks are read a few cycles after the REF reaches the pins, which covers
  // the path from the grant.
  virtual function void command(tdmc_dram_cmd cmd);
    longint cycle;
    int     ticks;
    int     owed;
    if (cmd.kind != DRAM_REF || refresh == null || cmd.rank < 0 || cmd.rank >= RANKS) return;
    if (!refresh.enabled[cmd.rank]) return;
    cycle = longint'(cmd.nck) / 4;
    ticks = refresh.ticks(cmd.rank, cycle + 8);
    owed  = refresh.owed(cmd.rank, cycle + 8);
    if (cycle >= after) begin
      refs[cmd.rank]++;
      if (owed < owed_min[cmd.rank]) owed_min[cmd.rank] = owed;
      if (owed < 1) begin
        ahead_refs[cmd.rank]++;
        if (ticks - last_ticks[cmd.rank] < since_min[cmd.rank])
          since_min[cmd.rank] = ticks - last_ticks[cmd.rank];
      end
    end
    last_ticks[cmd.rank] = ticks;
  endfunction

endclass

class tdmc_test_pullin_limit_lowered extends tdmc_scenario;

  localparam int IDLE_CYCLES = 3000;

  tdmc_pullin_ref_watch watch;
  tdmc_refresh_monitor  refresh;

  function new(tdmc_tb_env env);
    super.new(env);
    watch         = new(env.dram);
    refresh       = new(env.dram);
    watch.refresh = refresh;
  endfunction

  // T_REFI of 2,400 nCK is 600 cycles, so the idle time after initialization
  // lets each rank pull in the reset PULLIN_MAX of 8
  virtual function void configure();
    cfg.set_short();
    cfg.timing.t_refi = 2400;
    cfg.postpone_max  = 8;
    cfg.pullin_max    = 8;
    cfg.derive_dfi();
  endfunction

  virtual task body();
    longint written;
    int     ahead [2];

    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    env.wait_cycles(IDLE_CYCLES);
    for (int r = 0; r < 2; r++) ahead[r] = -refresh.owed(r, env.cycle());
    $display("refreshes ahead after %0d idle cycles: rank 0 %0d, rank 1 %0d", IDLE_CYCLES, ahead[0],
             ahead[1]);
    check(ahead[0] >= 4 && ahead[1] >= 4, "the idle ranks did not pull refreshes in");

    // POSTPONE_MAX 2 and PULLIN_MAX 0, with the ranks still ahead. The rank
    // model keeps the device limit of nine T_REFI between REFs, because a
    // rank that was ahead at the write may still use it.
    cfg.postpone_max = 2;
    cfg.pullin_max   = 0;
    written          = env.cycle();
    write_reg(REG_REF_CTRL, {24'd0, 4'(cfg.pullin_max), 4'(cfg.postpone_max)});
    watch.after        = env.cycle() + 4;
    $display("REF_CTRL written with POSTPONE_MAX 2 and PULLIN_MAX 0 at cycle %0d", written);

    // Idle until the credit is spent, then traffic on both ranks and idle again
    env.wait_cycles(12 * cfg.timing.t_refi / 4);
    random_traffic(200, 4'hF, 'h10_0000, 512, 60, 1'b0, 1'b1);
    random_traffic(200, 4'hF, (longint'(1) << 34) + 'h10_0000, 512, 60, 1'b0, 1'b1);
    drain();
    env.wait_cycles(6 * cfg.timing.t_refi / 4);

    for (int r = 0; r < 2; r++) begin
      $display("rank %0d after the write: %0d REF, %0d made with none owed, least owed %0d, fewest ticks since the previous REF for those %0d",
               r, watch.refs[r], watch.ahead_refs[r], watch.owed_min[r],
               watch.ahead_refs[r] != 0 ? watch.since_min[r] : -1);
      check(watch.refs[r] >= 8, $sformatf("rank %0d refreshed only %0d times after the write", r, watch.refs[r]));
      check(watch.ahead_refs[r] == 0 || watch.since_min[r] >= cfg.postpone_max,
            $sformatf("rank %0d: a REF with none owed came %0d ticks after the previous one, below POSTPONE_MAX %0d",
                      r, watch.since_min[r], cfg.postpone_max));
    end
  endtask

endclass
