// ============================================================================
// tdmc_test_random.sv : random mixed traffic from random initial state
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_random extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.dram.random_fill = 1'b1;
    backpressure(75, 15);
  endfunction

  virtual task body();
    random_traffic(300, 4'hF, 'h100_0000, 64, 50);
    random_traffic(300, 4'hF, 'h0, 1 << 20, 60);
    drain();
    random_traffic(200, 4'hF, 'h200_0000, 16, 40);
    drain();
  endtask

endclass
