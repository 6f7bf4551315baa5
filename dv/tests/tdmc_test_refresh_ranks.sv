// ============================================================================
// tdmc_test_refresh_ranks.sv : both ranks refreshed through busy and idle phases
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_refresh_ranks extends tdmc_scenario;

  // Each phase lasts this many refresh limits, so every rank must be
  // refreshed in each of them
  localparam int PHASE_LIMITS = 2;

  tdmc_refresh_monitor refresh;
  tdmc_refresh_gap     gaps;

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
    gaps    = new(env.dram);
  endfunction

  // One postponed refresh keeps the limit at two T_REFI. An idle rank pulls
  // up to eight refreshes in, so it then has none to request while the other
  // rank, busy, has its own falling due.
  virtual function void configure();
    cfg.set_short();
    cfg.postpone_max = 1;
    cfg.pullin_max   = 8;
    cfg.derive_dfi();
  endfunction

  // Ports 0 and 1 load rank 1, ports 2 and 3 rank 0
  function longint port_base(int port);
    longint rank = port < 2 ? 1 : 0;
    return (rank << 34) + longint'(port) % 2 * 'h20_0000;
  endfunction

  task run_phase(string name, bit [3:0] ports, longint cycles);
    longint start = env.cycle();
    longint refs  [2];
    for (int r = 0; r < 2; r++) refs[r] = env.dram.count(r, DRAM_REF);
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      if (ports[port]) begin
        fork
          keep_busy(port, 12, port_base(port), 8192, 50, 1);
        join_none
      end
    end
    while (env.cycle() - start < cycles) env.wait_cycles(64);
    stop_traffic = 1'b1;
    drain();
    $display("%s: %0d cycles, REFs rank 0 %0d, rank 1 %0d", name, env.cycle() - start,
             env.dram.count(0, DRAM_REF) - refs[0], env.dram.count(1, DRAM_REF) - refs[1]);
  endtask

  virtual task body();
    longint limit  = (longint'(cfg.postpone_max) + 1) * longint'(cfg.timing.t_refi);
    longint phase  = PHASE_LIMITS * limit / 4;
    longint finish;

    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    gaps.start(4 * longint'(env.phy.init_complete_cycle), limit);

    run_phase("rank 1 busy, rank 0 idle", 4'b0011, phase);
    run_phase("rank 0 busy, rank 1 idle", 4'b1100, phase);
    run_phase("both ranks busy", 4'b1111, phase);
    run_phase("both ranks idle", 4'b0000, phase);

    finish = longint'(env.phy.cycle);
    gaps.finish(4 * finish);
    for (int r = 0; r < 2; r++) begin
      $display("rank %0d: %0d REFs, longest gap %0d nCK (at nCK %0d), most owed %0d, owed at the end %0d", r,
               env.dram.count(r, DRAM_REF), gaps.longest[r], gaps.longest_at[r], refresh.most_owed[r],
               refresh.owed(r, finish));
      check(refresh.most_owed[r] <= cfg.postpone_max,
            $sformatf("rank %0d owed %0d refreshes at a REF, limit %0d", r, refresh.most_owed[r],
                      cfg.postpone_max));
      check(refresh.owed(r, finish) <= cfg.postpone_max,
            $sformatf("rank %0d owes %0d refreshes at the end, limit %0d", r, refresh.owed(r, finish),
                      cfg.postpone_max));
    end
    $display("refresh limit %0d nCK (%0d x T_REFI), run %0d cycles from the end of initialization", limit,
             cfg.postpone_max + 1, finish - longint'(env.phy.init_complete_cycle));
    foreach (gaps.errors[i]) fail(gaps.errors[i]);
    check(env.dram.count_of("tREFI") == 0, "the rank model saw a refresh deadline pass");
  endtask

endclass
