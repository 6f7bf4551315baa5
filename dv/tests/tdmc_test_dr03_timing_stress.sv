// ============================================================================
// tdmc_test_dr03_timing_stress.sv : streaming, write-to-read switches and a row-miss flood in one bank
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr03_timing_stress extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    // Streaming over every bank group and both directions
    stop_traffic = 1'b0;
    fork
      keep_busy(0, 24, 'h0, 8192, 50);
      keep_busy(1, 24, 'h1000_0000, 8192, 50);
    join_none
    env.wait_cycles(4000);

    // Row misses into rank 0 bank 0.0 from port 2, row hits there from port 3
    for (int n = 0; n < 150; n++) begin
      void'(read(2, addr_at(0, 0, 0, int'(rng.below(1 << 17)), int'(rng.below(128))), 0));
      void'(read(3, addr_at(0, 0, 0, 5, n % 128), 0));
      if (n % 4 == 0) void'(write(3, addr_at(0, 0, 0, 5, (n + 64) % 128), 1));
    end
    env.wait_cycles(6000);
    stop_traffic = 1'b1;
    drain();
    check(env.dram.violation_count == 0, "rank model reported timing violations");
  endtask

endclass
