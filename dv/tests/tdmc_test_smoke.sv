// ============================================================================
// tdmc_test_smoke.sv : one write and one read on every port
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_smoke extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tdmc_axi_txn txn;
    for (int p = 0; p < PORTS; p++) begin
      txn = write(p, longint'(p) * 4096 + 4096, 2, 5, AXI_INCR, p);
      wait_txn(txn);
      txn = read(p, longint'(p) * 4096 + 4096, 2, 5, AXI_INCR, p);
      wait_txn(txn);
    end
  endtask

endclass
