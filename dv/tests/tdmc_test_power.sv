// ============================================================================
// tdmc_test_power.sv : power-down, self-refresh and clock stop on idle timers
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Idle time ahead of every power-down and self-refresh entry, measured from
// the rank's last CAS, which is the latest a request can have left its queue
class tdmc_idle_watch extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;

  int     last_cas   [RANKS];
  int     pde_count  [RANKS];
  int     sre_count  [RANKS];
  int     pd_idle_nck;
  int     sr_idle_nck;
  string  errors     [$];

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
    for (int r = 0; r < RANKS; r++) begin
      last_cas[r]  = 0;
      pde_count[r] = 0;
      sre_count[r] = 0;
    end
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    int r = cmd.rank;
    case (cmd.kind)
      DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA: last_cas[r] = cmd.nck;
      DRAM_PDE: begin
        pde_count[r]++;
        if (cmd.nck - last_cas[r] < pd_idle_nck)
          errors.push_back($sformatf("rank %0d PDE %0d nCK after its last CAS, PD_IDLE is %0d nCK", r,
                                     cmd.nck - last_cas[r], pd_idle_nck));
      end
      DRAM_SRE: begin
        sre_count[r]++;
        if (cmd.nck - last_cas[r] < sr_idle_nck)
          errors.push_back($sformatf("rank %0d SRE %0d nCK after its last CAS, SR_IDLE is %0d nCK", r,
                                     cmd.nck - last_cas[r], sr_idle_nck));
      end
      default: ;
    endcase
  endfunction

endclass

class tdmc_test_power extends tdmc_scenario;

  localparam int GAP_SHORT  = 0;
  localparam int GAP_MEDIUM = 1;
  localparam int GAP_LONG   = 2;

  tdmc_refresh_monitor refresh;
  tdmc_idle_watch      idle;
  int                  exits_followed;

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
    idle    = new(env.dram);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.pd_en       = 1'b1;
    cfg.sr_en       = 1'b1;
    cfg.pd_clk_stop = 1'b1;
    cfg.pd_idle     = 32;
    cfg.sr_idle     = 4;
  endfunction

  // Ports 0 and 2 load rank 0, ports 1 and 3 rank 1
  function longint port_base(int port);
    return (longint'(port) % 2 << 34) + longint'(port) / 2 * 'h10_0000;
  endfunction

  task burst(int cycles);
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 8, port_base(port), 4096, 60);
      join_none
    end
    env.wait_cycles(cycles);
    stop_traffic = 1'b1;
    drain();
  endtask

  // An idle rank first pays its owed refreshes and pulls in up to
  // PULLIN_MAX more, so the medium gap leaves room for all of them ahead of
  // PD_IDLE and stays short of SR_IDLE
  function int medium_gap();
    return cfg.pd_idle + (cfg.postpone_max + cfg.pullin_max) * ceil4(cfg.timing.t_rfc + 8) + 100;
  endfunction

  function bit low_power(int rank);
    return env.dram.in_power_down(rank) || env.dram.in_self_refresh(rank);
  endfunction

  // Wake rank 0 with a read, and once the exit has started (the clock
  // restarts or a rank raises CKE), access both ranks in the next cycle
  task wake_and_follow();
    bit           was_stopped = env.dram.clock_stopped;
    bit           was_low[2];
    longint       start;
    tdmc_axi_txn  txn[$];
    for (int r = 0; r < 2; r++) was_low[r] = low_power(r);
    if (!was_low[0] && !was_low[1]) return;
    txn.push_back(read(0, port_base(0) + 64 * longint'(rng.below(4096)), 1));
    start = env.cycle();
    while (env.cycle() - start < 4000) begin
      env.wait_cycles(1);
      if (was_stopped && !env.dram.clock_stopped) break;
      if ((was_low[0] && !low_power(0)) || (was_low[1] && !low_power(1))) break;
    end
    check(env.cycle() - start < 4000, "no low-power exit began after a request");
    txn.push_back(write(1, port_base(1) + 64 * longint'(rng.below(4096)), 2));
    txn.push_back(read(2, port_base(2) + 64 * longint'(rng.below(4096)), 1));
    txn.push_back(read(3, port_base(3) + 64 * longint'(rng.below(4096)), 1));
    exits_followed++;
    foreach (txn[i]) wait_txn(txn[i]);
  endtask

  virtual task body();
    int     kinds[8] = '{GAP_LONG, GAP_MEDIUM, GAP_SHORT, GAP_LONG, GAP_MEDIUM, GAP_LONG, GAP_MEDIUM, GAP_LONG};
    int     sr_cycles = cfg.sr_idle * 256;
    int     stops_sref;

    idle.pd_idle_nck = 4 * cfg.pd_idle;
    idle.sr_idle_nck = 4 * sr_cycles;
    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);

    foreach (kinds[n]) begin
      int pde_before[2];
      int sre_before[2];
      burst(int'(rng.range(1500, 3000)));
      for (int r = 0; r < 2; r++) begin
        pde_before[r] = idle.pde_count[r];
        sre_before[r] = idle.sre_count[r];
      end
      stops_sref = env.dram.clock_stops_sref;
      case (kinds[n])
        GAP_SHORT:  env.wait_cycles(cfg.pd_idle / 2);
        GAP_MEDIUM: env.wait_cycles(medium_gap());
        default:    env.wait_cycles(sr_cycles + 1500);
      endcase

      // Entries the gap must have produced
      for (int r = 0; r < 2; r++) begin
        if (kinds[n] == GAP_MEDIUM)
          check(idle.pde_count[r] > pde_before[r] || idle.sre_count[r] > sre_before[r],
                $sformatf("gap %0d: rank %0d idle for %0d cycles without power-down", n, r, medium_gap()));
        if (kinds[n] == GAP_LONG)
          check(idle.sre_count[r] > sre_before[r] && env.dram.in_self_refresh(r),
                $sformatf("gap %0d: rank %0d not in self-refresh after %0d idle cycles", n, r, sr_cycles + 1500));
      end
      if (kinds[n] == GAP_LONG)
        check(env.dram.clock_stopped && env.dram.clock_stops_sref > stops_sref,
              $sformatf("gap %0d: DRAM clock running with both ranks in self-refresh", n));
      wake_and_follow();
    end

    burst(1000);
    $display("power: PDE %0d/%0d, SRE %0d/%0d, clock stops %0d in self-refresh and %0d in power-down, %0d exits followed",
             idle.pde_count[0], idle.pde_count[1], idle.sre_count[0], idle.sre_count[1],
             env.dram.clock_stops_sref, env.dram.clock_stops_pdown, exits_followed);
    $display("power: most refreshes owed %0d/%0d, at SRE %0d/%0d", refresh.most_owed[0], refresh.most_owed[1],
             refresh.owed_at_sre[0], refresh.owed_at_sre[1]);
    foreach (idle.errors[i]) fail(idle.errors[i]);
    foreach (refresh.errors[i]) fail(refresh.errors[i]);
    check(env.dram.clock_stops_pdown != 0, "the DRAM clock never stopped in power-down with CTRL.PD_CLK_STOP set");
    check(exits_followed >= 4, $sformatf("only %0d low-power exits were followed by an access", exits_followed));
  endtask

endclass
