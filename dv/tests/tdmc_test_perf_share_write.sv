// ============================================================================
// tdmc_test_perf_share_write.sv : guaranteed shares against a bank-group write-miss flood
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_perf_share_write extends tdmc_test_perf_share;

  function new(tdmc_tb_env env);
    super.new(env);
    name               = "perf_share_write";
    flood_label        = "write flood";
    flood_read_percent = 0;
  endfunction

endclass
