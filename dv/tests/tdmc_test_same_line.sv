// ============================================================================
// tdmc_test_same_line.sv : reads and writes from several ports to a few lines
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_same_line extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    backpressure(80, 10);
  endfunction

  virtual task body();
    random_traffic(400, 4'hF, 'h20_0000, 8, 50);
    drain();
    random_traffic(200, 4'hF, 'h20_0000, 2, 40);
    drain();
  endtask

endclass
