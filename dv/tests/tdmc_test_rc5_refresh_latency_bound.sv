// ============================================================================
// tdmc_test_rc5_refresh_latency_bound.sv : top-class read latency across forced refreshes
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_rc5_refresh_latency_bound extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.def_class[3] = 3;
    cfg.postpone_max = 1;
  endfunction

  virtual task body();
    longint unloaded;
    longint worst = 0;
    longint bound;
    int     samples = 0;

    unloaded_latency(3, 'h5000_0000, unloaded);
    bound = 2 * unloaded + (longint'(cfg.timing.t_rfc) + 3) / 4;
    stop_traffic = 1'b0;
    fork
      keep_busy(0, 32, 'h0, 1 << 16, 20, 2053);
      keep_busy(1, 16, 'h100_0000, 1 << 12, 70);
      keep_busy(2, 16, 'h1000_0000, 1 << 12, 70);
    join_none
    repeat (150) begin
      tdmc_axi_txn txn = read(3, longint'(rng.below(1 << 20)) * 64, 0);
      wait_txn(txn);
      if (txn.done) begin
        samples++;
        if (txn.t_first_resp - txn.t_addr_valid > worst) worst = txn.t_first_resp - txn.t_addr_valid;
      end
      env.wait_cycles(int'(rng.range(40, 160)));
    end
    stop_traffic = 1'b1;
    $display("top-class reads under forced refresh: %0d samples, worst %0d cycles, unloaded %0d, bound %0d",
             samples, worst, unloaded, bound);
    check(worst <= bound, $sformatf("top-class read latency %0d above bound %0d", worst, bound));
    drain();
  endtask

endclass
