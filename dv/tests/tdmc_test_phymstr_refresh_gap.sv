// ============================================================================
// tdmc_test_phymstr_refresh_gap.sv : refresh gap across the longest PHY masterships
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_phymstr_refresh_gap extends tdmc_scenario;

  tdmc_refresh_monitor refresh;
  tdmc_refresh_gap     gaps;
  int                  mastership [4];
  int                  response;
  bit                  response_known;
  int                  worst_latency;

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
    gaps    = new(env.dram);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.postpone_max = 8;
    backpressure(90, 10);
  endfunction

  function longint port_base(int port);
    return (longint'(port) % 2 << 34) + longint'(port) / 2 * 'h20_0000;
  endfunction

  // The largest PHYMSTR_MAX the fields take, and the PHY's response limit
  task read_limits();
    bit [31:0] value;
    bit        slverr;
    write_reg(REG_PHYMSTR_MAX, 32'hFFFF);
    read_reg(REG_PHYMSTR_MAX, value);
    for (int kind = 0; kind < 4; kind++) begin
      mastership[kind]      = int'(value[4*kind+:4]);
      cfg.phymstr_max[kind] = mastership[kind];
    end
    env.phy.phymstr_max = cfg.phymstr_max;
    $display("PHYMSTR_MAX written 0xFFFF, reads 0x%05h", value[16:0]);

    // PHYMSTR_RESP.RESP (bits 15:0) holds tphymstr_resp in cycles, and 0
    // turns its check off
    env.apb.read(12'(REG_PHYMSTR_RESP), value, slverr);
    response_known = !slverr && value[15:0] != 0;
    response       = int'(value[15:0]);
    $display("PHYMSTR_RESP reads 0x%08h%s", value, slverr ? " with PSLVERR" : "");
    check(!slverr, "PHYMSTR_RESP at 0x0D4 is not mapped, so the acknowledge limit cannot be checked");
    check(slverr || value[15:0] != 0, "PHYMSTR_RESP.RESP reads 0 after reset");
  endtask

  task phymstr(int kind, string what);
    int     latency;
    int     hold = mastership[kind] * (cfg.timing.t_refi / 4);
    int     owed [2];
    for (int r = 0; r < 2; r++) owed[r] = refresh.owed(r, longint'(env.phy.cycle));
    env.phy.phymstr(kind, 2'b11, 1'b0, hold, latency);
    $display("PHY master %s: type %0d, owed %0d/%0d at the request, acknowledged after %0d cycles, held %0d",
             what, kind, owed[0], owed[1], latency, hold);
    check(latency >= 0, $sformatf("PHY master %s never acknowledged", what));
    if (latency > worst_latency) worst_latency = latency;
    if (response_known)
      check(latency <= response, $sformatf("PHY master %s acknowledged after %0d cycles, PHYMSTR_RESP %0d", what,
                                           latency, response));
  endtask

  // Waits until one rank owes POSTPONE_MAX refreshes
  task wait_postponement_limit(output int rank);
    longint start = env.cycle();
    rank = -1;
    while (env.cycle() - start < 12 * longint'(cfg.timing.t_refi) / 4) begin
      longint cycle;
      env.wait_cycles(1);
      cycle = longint'(env.phy.cycle);
      for (int r = 0; r < 2; r++) begin
        if (refresh.owed(r, cycle) >= cfg.postpone_max) begin
          rank = r;
          return;
        end
      end
    end
  endtask

  virtual task body();
    longint limit = (longint'(cfg.postpone_max) + 1) * longint'(cfg.timing.t_refi);
    int     rank;

    // Late refreshes are collected and the run goes on, so that every case
    // is reported; the counts still fail the run at its end
    env.dram.report_as_error = 1'b0;
    env.phy.report_as_error  = 1'b0;
    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    gaps.start(4 * longint'(env.phy.init_complete_cycle), limit);
    read_limits();

    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 12, port_base(port), 8192, 60, 1);
      join_none
    end

    // A rank at its postponement limit when the PHY asks
    wait_postponement_limit(rank);
    check(rank >= 0, "no rank reached POSTPONE_MAX owed refreshes");
    if (rank >= 0) phymstr(3, $sformatf("with rank %0d at the postponement limit", rank));

    // The longest mastership of each type with both ranks loaded
    for (int kind = 0; kind < 4; kind++) begin
      env.wait_cycles(int'(rng.range(200, 900)));
      phymstr(kind, "under load");
    end

    // The first REFs after the last release close the gaps
    env.wait_cycles(2 * cfg.timing.t_refi / 4);
    stop_traffic = 1'b1;
    drain();
    gaps.finish(4 * longint'(env.phy.cycle));

    $display("refresh gap: longest rank 0 %0d nCK (at nCK %0d), rank 1 %0d nCK (at nCK %0d), limit %0d nCK (%0d x T_REFI)",
             gaps.longest[0], gaps.longest_at[0], gaps.longest[1], gaps.longest_at[1], limit,
             cfg.postpone_max + 1);
    $display("PHY master: worst acknowledge %0d cycles, PHYMSTR_RESP %0d", worst_latency, response);
    foreach (gaps.errors[i]) fail(gaps.errors[i]);
    check(env.dram.count_of("tREFI") == 0, "the rank model saw a refresh deadline pass");
  endtask

endclass
