// ============================================================================
// tdmc_test_random_modes.sv : random traffic in every coding mode and polarity with DBI
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_random_modes extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.set_dbi(1'b1, 1'b1);
    for (int n = 0; n < 6; n++)
      cfg.set_region(n, longint'(n) * 'h10_0000, longint'(n) * 'h10_0000 + 'hF_FFFF, n % 2 == 1, n / 2);
    backpressure(85, 10);
  endfunction

  virtual task body();
    for (int n = 0; n < 6; n++) random_traffic(80, 4'hF, longint'(n) * 'h10_0000, 32, 50);
    drain();
    for (int n = 0; n < 6; n++) random_traffic(60, 4'hF, longint'(n) * 'h10_0000, 8, 50);
    drain();
  endtask

endclass
