// ============================================================================
// tdmc_test_perf_stream.sv : four ports streaming 2 KB bursts, both timing sets
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_perf_stream extends tdmc_perf_scenario;

  function new(tdmc_tb_env env);
    super.new(env, "perf_stream", 85);
  endfunction

  // Each port alternates 2 KB reads and writes on its own rank half
  virtual task traffic(int port);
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
