// ============================================================================
// tdmc_test_perf_stream.sv : four ports streaming 2 KB bursts, both timing sets
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_perf_stream extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  real measured[2];

  task measure(bit gb16, output real result);
    bit     done;
    longint window;
    cfg.set_dbi(1'b1, 1'b1);
    cfg.set_ddr4_3200(gb16);
    fw.program_all();
    fw.run_init(400000, done);
    check(done, "initialization did not complete");
    if (!done) return;

    // A window shorter than (POSTPONE_MAX + 1) x T_REFI could hold no
    // refresh at all, so it is made at least twice that long
    window = measure_window();
    stop_traffic = 1'b0;
    start_traffic();
    env.wait_cycles(3000);
    env.dram.util_clear();
    model.clear_latency();
    env.wait_cycles(int'(window));
    result = env.dram.utilization();
    report_utilization(gb16 ? "16 Gb" : "8 Gb");
    model.report_latency();
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(4000);
  endtask

  virtual task run();
    configure();
    measure(1'b0, measured[0]);

    // Timing registers can only change before initialization, so the core is
    // reset between the two timing sets
    env.core_reset(20);
    model.core_reset();
    measure(1'b1, measured[1]);
    $display("%s: 8 Gb %0.1f%%, 16 Gb %0.1f%%, target %0d%%", label, 100.0 * measured[0],
             100.0 * measured[1], target);
    check(measured[0] * 100.0 >= real'(target), $sformatf("8 Gb utilization %0.1f%% below %0d%%",
                                                        100.0 * measured[0], target));
    check(measured[1] * 100.0 >= real'(target), $sformatf("16 Gb utilization %0.1f%% below %0d%%",
                                                        100.0 * measured[1], target));
    finish_checks();
  endtask

  virtual task body();
  endtask

  localparam longint MIN_WINDOW = 64000;

  function longint measure_window();
    int     refis   = cfg.postpone_max + 1;
    longint horizon = 2 * longint'(refis * ceil4(cfg.timing.t_refi));
    return horizon > MIN_WINDOW ? horizon : MIN_WINDOW;
  endfunction

  string label  = "perf_stream";
  int    target = 85;

  task start_traffic();
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        stream(port);
      join_none
    end
  endtask

  // Each port alternates 2 KB reads and writes on its own rank half
  task stream(int port);
    longint base = ((longint'(port) % 2) << 34) + (longint'(port) << 24);
    longint next = 0;
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < 8) begin
        longint addr = base + (next % 4096) * 2048;
        if (next % 2 == 0) void'(read(port, addr, 63, 5, AXI_INCR, int'(next % 4)));
        else void'(write(port, addr, 63, 5, AXI_INCR, int'(next % 4)));
        next++;
      end else env.wait_cycles(1);
    end
  endtask

endclass
