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
  endfunction

  virtual task body();
    longint unloaded;
    longint worst = 0;
    longint bound;

    unloaded_latency(3, 'h1_0000_0000 - 'h10_0000, unloaded);
    bound = 2 * unloaded + (longint'(cfg.timing.t_rfc) + 3) / 4;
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
      if (txn.t_first_resp - txn.t_addr_valid > worst) worst = txn.t_first_resp - txn.t_addr_valid;
      env.wait_cycles(int'(rng.range(50, 300)));
    end
    stop_traffic = 1'b1;
    $display("top-class read behind a write: worst %0d cycles, unloaded %0d, bound %0d", worst, unloaded,
             bound);
    check(worst <= bound, $sformatf("top-class read latency %0d above bound %0d", worst, bound));
    drain();
  endtask

endclass
