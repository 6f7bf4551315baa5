// ============================================================================
// tdmc_test_dr04_copy_master.sv : copy master that sends W only after its read data
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr04_copy_master extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tdmc_axi_txn read_txn;
    tdmc_axi_txn write_txn;

    for (int n = 0; n < 16; n++) void'(write(1, 'hD0_0000 + longint'(n) * 256, 3));
    drain();
    stop_traffic = 1'b0;
    fork
      keep_busy(2, 16, 'hE0_0000, 2048, 50);
      keep_busy(3, 16, 'hF0_0000, 2048, 50);
    join_none
    for (int n = 0; n < 16; n++) begin
      env.axi[0].copy(36'('hD0_0000 + longint'(n) * 256), 36'('hD8_0000 + longint'(n) * 256), 3, 5,
                      n % 4, n % 4, read_txn, write_txn);
    end
    wait_txn(write_txn, 50000);
    stop_traffic = 1'b1;
    drain();
    for (int n = 0; n < 16; n++) void'(read(1, 'hD8_0000 + longint'(n) * 256, 3));
    drain();
  endtask

endclass
