// ============================================================================
// tdmc_test_phy_handshakes.sv : PHY update, PHY master and controller update under traffic
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_phy_handshakes extends tdmc_scenario;

  tdmc_refresh_monitor refresh;
  int                  worst_phymstr;
  int                  worst_phyupd;

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.postpone_max = 4;
    cfg.ctrlupd_en   = 1'b1;
    cfg.zq_interval  = 2;
    cfg.ctrlupd_min  = 16;
    cfg.ctrlupd_max  = 200;
    cfg.phymstr_max  = '{1, 2, 4, 8};
    backpressure(90, 10);
  endfunction

  function longint port_base(int port);
    return (longint'(port) % 2 << 34) + longint'(port) / 2 * 'h20_0000;
  endfunction

  // Preparation the PHY's response limit must allow: the drain and precharge,
  // a wake from self-refresh, and POSTPONE_MAX + P refreshes of each rank
  function int phymstr_bound(int kind);
    int ahead = cfg.phymstr_max[kind] < 8 ? cfg.phymstr_max[kind] : 8;
    return ceil4(close_nck()) + ceil4(cfg.timing.rl() + 8) + ceil4(cfg.timing.t_xs) +
        2 * (cfg.postpone_max + ahead) * ceil4(cfg.timing.t_rfc + 4) + 64;
  endfunction

  // As keep_busy, idle while the port's rank is paused
  bit paused[2];

  task keep_rank_busy(int port, int limit, longint base, longint lines, int read_percent);
    longint next = 0;
    while (!stop_traffic) begin
      if (!paused[port % 2] && env.axi[port].outstanding() < limit) begin
        longint addr = base + (next % lines) * 64;
        next++;
        if (rng.percent(read_percent)) void'(read(port, addr, 1, 5, AXI_INCR, int'(rng.below(4))));
        else void'(write(port, addr, 1, 5, AXI_INCR, int'(rng.below(4))));
      end else env.wait_cycles(1);
    end
  endtask

  task phymstr(int kind, bit [1:0] cs_state, bit state_sel, int hold, string what);
    int latency;
    env.phy.phymstr(kind, cs_state, state_sel, hold, latency);
    $display("PHY master %s: type %0d cs_state %b state_sel %0d, granted after %0d cycles (bound %0d), held %0d",
             what, kind, cs_state, state_sel, latency, phymstr_bound(kind), hold);
    check(latency >= 0, $sformatf("PHY master %s never granted", what));
    check(latency <= phymstr_bound(kind), $sformatf("PHY master %s granted after %0d cycles, bound %0d", what,
                                                   latency, phymstr_bound(kind)));
    if (latency > worst_phymstr) worst_phymstr = latency;
  endtask

  task phyupd(int kind, int hold);
    int latency;
    env.phy.phyupd(kind, hold, latency);
    check(latency >= 0, $sformatf("PHY update of type %0d never acknowledged", kind));
    if (latency > worst_phyupd) worst_phyupd = latency;
  endtask

  // PHYMSTR_MAX as the controller holds it. A field written above the
  // limit reads back clamped with CLAMPED set, and the masterships below are
  // held for the value read.
  task read_phymstr_max();
    bit [31:0] value;
    bit        clamped = 1'b0;
    read_reg(REG_PHYMSTR_MAX, value);
    $display("PHYMSTR_MAX reads 0x%05h", value[16:0]);
    for (int kind = 0; kind < 4; kind++) begin
      int expected = cfg.phymstr_max[kind] > int'(PHYMSTR_LIMIT) ? int'(PHYMSTR_LIMIT) : cfg.phymstr_max[kind];
      if (cfg.phymstr_max[kind] > int'(PHYMSTR_LIMIT)) clamped = 1'b1;
      check(int'(value[4*kind+:4]) == expected, $sformatf("PHYMSTR_MAX type %0d reads %0d, written %0d", kind,
                                                           value[4*kind+:4], cfg.phymstr_max[kind]));
      cfg.phymstr_max[kind] = int'(value[4*kind+:4]);
    end
    check(value[16] == clamped, $sformatf("PHYMSTR_MAX.CLAMPED reads %0d", value[16]));
    env.phy.phymstr_max = cfg.phymstr_max;
  endtask

  // Waits for a rank outside done to owe POSTPONE_MAX refreshes
  task wait_postponement_limit(bit [1:0] done, output int rank);
    longint start = env.cycle();
    rank = -1;
    while (env.cycle() - start < 10 * longint'(cfg.timing.t_refi)) begin
      longint cycle;
      env.wait_cycles(1);
      cycle = longint'(env.phy.cycle);
      for (int r = 0; r < 2; r++) begin
        if (!done[r] && refresh.owed(r, cycle) >= cfg.postpone_max) begin
          rank = r;
          return;
        end
      end
    end
  endtask

  virtual task body();
    int period = cfg.timing.t_refi / 4;
    int given_up_before;
    int rank;

    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    read_phymstr_max();
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_rank_busy(port, 12, port_base(port), 8192, 60);
      join_none
    end

    // PHY updates of each type
    for (int kind = 0; kind < 4; kind++) begin
      env.wait_cycles(int'(rng.range(200, 900)));
      phyupd(kind, 20 + 30 * kind);
    end

    // PHY master of each type, held for the longest time of its type with
    // the ranks idle, and shorter with the named ranks in self-refresh
    for (int kind = 0; kind < 4; kind++) begin
      bit [1:0] named = 2'(rng.range(1, 3));
      env.wait_cycles(int'(rng.range(200, 900)));
      phymstr(kind, 2'b11, 1'b0, cfg.phymstr_max[kind] * period, "idle");
      env.wait_cycles(int'(rng.range(200, 900)));
      phymstr(kind, named, 1'b1, int'(rng.range(100, 400)), "self-refresh");
    end

    // A controller update the PHY never acknowledges is given up
    given_up_before   = env.phy.ctrlupd_given_up;
    env.phy.ctrlupd_ack_enable = 1'b0;
    env.wait_cycles(3 * cfg.zq_interval * 1024);
    env.phy.ctrlupd_ack_enable = 1'b1;
    check(env.phy.ctrlupd_given_up > given_up_before, "no unacknowledged controller update was seen");

    // Each rank at its postponement limit when the PHY asks for the bus. A
    // busy rank joins the window of the other, so the other rank's traffic
    // is paused while one rank is driven to its limit.
    for (int target = 0; target < 2; target++) begin
      paused[1-target] = 1'b1;
      wait_postponement_limit(~(2'b01 << target), rank);
      check(rank == target, $sformatf("rank %0d never owed POSTPONE_MAX refreshes", target));
      if (rank == target)
        phymstr(1, 2'b11, 1'b0, cfg.phymstr_max[1] * period, $sformatf("at the postponement limit of rank %0d",
                                                                        target));
      paused[1-target] = 1'b0;
    end

    env.wait_cycles(2000);
    stop_traffic = 1'b1;
    drain();

    $display("handshakes: %0d PHY updates (worst %0d cycles), %0d PHY masters (worst %0d cycles), %0d controller updates, %0d given up, longest request %0d",
             env.phy.phyupd_count, worst_phyupd, env.phy.phymstr_count, worst_phymstr, env.phy.ctrlupd_count,
             env.phy.ctrlupd_given_up, env.phy.ctrlupd_longest);
    $display("handshakes: most refreshes owed %0d/%0d", refresh.most_owed[0], refresh.most_owed[1]);
    foreach (refresh.errors[i]) fail(refresh.errors[i]);
    check(env.phy.ctrlupd_count != 0, "no controller update was acknowledged");
    check(env.dram.count_of("tREFI") == 0, "a refresh deadline passed");
  endtask

endclass
