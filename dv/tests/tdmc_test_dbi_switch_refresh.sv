// ============================================================================
// tdmc_test_dbi_switch_refresh.sv : DBI switches started with a rank at its postponement limit
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dbi_switch_refresh extends tdmc_scenario;

  // QoS 15 maps to class 3 under the reset QOS_MAP
  localparam bit [3:0] TOP_QOS = 4'hF;

  // Cycles from the CTRL write to the refresh deadline of rank 0, the tick
  // at which it would owe POSTPONE_MAX + 1. A switch takes about 200 to 300
  // cycles under this load, and the sweep runs over the whole forced-refresh
  // window, so that the forced REF falls due in every step of a switch, the
  // precharge and MR writes included.
  localparam int CASES      = 36;
  localparam int FIRST_LEAD = 40;
  localparam int LEAD_STEP  = 20;

  tdmc_refresh_monitor refresh;
  tdmc_refresh_gap     gaps;

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
    gaps    = new(env.dram);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.postpone_max = 8;
  endfunction

  function longint port_base(int port);
    return (longint'(port) % 2 << 34) + longint'(port) / 2 * 'h20_0000;
  endfunction

  // First refresh tick of rank 0 after cycle
  function longint next_tick(longint cycle);
    longint first = refresh.origin[0] + refresh.period - 1;
    if (cycle < first) return first;
    return first + ((cycle - first) / refresh.period + 1) * refresh.period;
  endfunction

  // Waits for the tick at which rank 0 owes POSTPONE_MAX refreshes and
  // returns the next tick, by which its REF is due
  task wait_limit(output longint deadline);
    longint start = longint'(env.phy.cycle);
    deadline = -1;
    while (longint'(env.phy.cycle) - start < 12 * longint'(cfg.timing.t_refi) / 4) begin
      env.wait_cycles(1);
      if (refresh.owed(0, longint'(env.phy.cycle)) >= cfg.postpone_max) begin
        deadline = next_tick(longint'(env.phy.cycle));
        return;
      end
    end
  endtask

  virtual task body();
    longint limit = (longint'(cfg.postpone_max) + 1) * longint'(cfg.timing.t_refi);
    bit     write_dbi = 1'b0;
    bit     read_dbi  = 1'b0;

    env.dram.report_as_error = 1'b0;
    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    gaps.start(4 * longint'(env.phy.init_complete_cycle), limit);

    // Both ranks loaded, and top-class reads of rank 0 so that its forced
    // REF waits for the last moment
    stop_traffic = 1'b0;
    for (int p = 0; p < 3; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 12, port_base(port), 8192, 50, 1);
      join_none
    end
    fork
      offer_paced(3, 48, 100, 'h100_0000, 1 << 16, TOP_QOS);
    join_none

    for (int n = 0; n < CASES; n++) begin
      int     lead = FIRST_LEAD + n * LEAD_STEP;
      longint deadline;
      longint cycles;
      longint started;
      longint first_ref;
      int     owed;
      longint refs_before;
      wait_limit(deadline);
      check(deadline >= 0, "rank 0 never reached POSTPONE_MAX owed refreshes");
      if (deadline < 0) break;
      while (longint'(env.phy.cycle) < deadline - longint'(lead)) env.wait_cycles(1);
      owed        = refresh.owed(0, longint'(env.phy.cycle));
      refs_before = env.dram.count(0, DRAM_REF);
      started     = longint'(env.phy.cycle);

      // Toggle write DBI, then read DBI, then both
      case (n % 3)
        0: write_dbi = !write_dbi;
        1: read_dbi = !read_dbi;
        default: begin
          write_dbi = !write_dbi;
          read_dbi  = !read_dbi;
        end
      endcase
      fork
        fw.switch_dbi(write_dbi, read_dbi, cycles);
        begin
          // First REF of rank 0 from the CTRL write on
          while (env.dram.count(0, DRAM_REF) == refs_before && longint'(env.phy.cycle) < deadline + 2000)
            env.wait_cycles(1);
          first_ref = gaps.last_ref[0] / 4;
        end
      join
      check(cycles >= 0, $sformatf("DBI switch %0d did not finish", n));
      $display("switch %0d to write DBI %0d read DBI %0d: CTRL written %0d cycles before the next tick of rank 0 with %0d owed, took %0d cycles, first REF %0d cycles after the write and %0d before the tick",
               n, write_dbi, read_dbi, lead, owed, cycles, first_ref - started, deadline - first_ref);
    end

    env.wait_cycles(2000);
    stop_traffic = 1'b1;
    drain();
    gaps.finish(4 * longint'(env.phy.cycle));
    $display("refresh gap: longest rank 0 %0d nCK (at nCK %0d), rank 1 %0d nCK, limit %0d nCK", gaps.longest[0],
             gaps.longest_at[0], gaps.longest[1], limit);
    foreach (gaps.errors[i]) fail(gaps.errors[i]);
    $display("most refreshes owed at a REF: rank 0 %0d, rank 1 %0d, POSTPONE_MAX %0d", refresh.most_owed[0],
             refresh.most_owed[1], cfg.postpone_max);
    foreach (refresh.errors[i]) fail(refresh.errors[i]);
    for (int r = 0; r < 2; r++)
      check(refresh.most_owed[r] <= cfg.postpone_max,
            $sformatf("rank %0d owed %0d refreshes at a REF, more than POSTPONE_MAX %0d", r, refresh.most_owed[r],
                      cfg.postpone_max));
    check(env.dram.count_of("tREFI") == 0, "the rank model saw a refresh deadline pass");
  endtask

endclass
