// ============================================================================
// tdmc_test_perf_stream_split.sv : streaming with each rank's two ports apart
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_scenario_pkg::*;

// The traffic of test_perf_stream, with ports 2 and 3 moved up by 32 KB (one
// bank) so that the two streams of a rank never share a bank at one moment
class tdmc_test_perf_stream_split extends tdmc_test_perf_stream;

  function new(tdmc_tb_env env);
    super.new(env, "perf_stream_split");
    foreach (port_offset[p]) port_offset[p] = longint'(p) / 2 * 32 * 1024;
  endfunction

endclass
