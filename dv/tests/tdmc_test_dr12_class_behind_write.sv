// ============================================================================
// tdmc_test_dr12_class_behind_write.sv : top-class read behind another port's queued write
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr12_class_behind_write extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.def_class[3] = 3;
    cfg.ref_en       = 1'b0;
  endfunction

  virtual task body();
    real    unloaded;
    real    bound;
    longint worst = 0;

    unloaded_mean(3, 4'd0, 40, unloaded);
    bound = latency_bound(unloaded);
    enable_refresh();
    stop_traffic = 1'b0;
    fork
      keep_busy(0, 32, 'h0, 1 << 16, 30, 97);
      keep_busy(2, 32, 'h1000_0000, 1 << 16, 70, 89);
    join_none
    env.wait_cycles(2000);
    for (int n = 0; n < 20; n++) begin
      longint      addr = 'h3F0_0000 + longint'(n) * 4096;
      tdmc_axi_txn txn;
      void'(write(1, addr, 1));
      txn = read(3, addr, 1);
      wait_txn(txn);
      if (read_latency(txn) > worst) worst = read_latency(txn);
      env.wait_cycles(int'(rng.range(50, 300)));
    end
    stop_traffic = 1'b1;
    $display("top-class read behind a write: worst %0d cycles, unloaded %0.1f, bound %0.1f", worst, unloaded,
             bound);
    check(real'(worst) <= bound, $sformatf("top-class read latency %0d above bound %0.1f", worst, bound));
    drain();
  endtask

endclass
