// ============================================================================
// tdmc_test_perf_random.sv : random 64-byte accesses at 70% reads, both timing sets
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_perf_random extends tdmc_perf_scenario;

  function new(tdmc_tb_env env);
    super.new(env, "perf_random", 55);
  endfunction

  virtual task traffic(int port);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < 32) begin
        longint addr = longint'(rng.below(1 << 29)) * 64;
        if (rng.percent(70)) void'(read(port, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
        else void'(write(port, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
      end else env.wait_cycles(1);
    end
  endtask

endclass
