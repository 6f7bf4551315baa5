// ============================================================================
// tdmc_test_rc5_refresh_latency_bound.sv : top-class read latency across forced refreshes
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_rc5_refresh_latency_bound extends tdmc_scenario;

  bit gb16;

  function new(tdmc_tb_env env);
    int density;
    super.new(env);
    // +DENSITY=16 selects the 16 Gb timing set
    gb16 = $value$plusargs("DENSITY=%d", density) && density == 16;
  endfunction

  virtual function void configure();
    cfg.set_ddr4_3200(gb16);
    cfg.def_class[3] = 3;
    cfg.postpone_max = 1;
    cfg.ref_en       = 1'b0;
  endfunction

  virtual task body();
    real    unloaded;
    real    bound;
    longint worst = 0;
    int     samples = 0;

    // Unloaded mean with refresh off, then the same port under forced refreshes
    unloaded_mean(3, 4'd0, 40, unloaded);
    bound = latency_bound(unloaded);
    enable_refresh();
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
        if (read_latency(txn) > worst) worst = read_latency(txn);
      end
      env.wait_cycles(int'(rng.range(40, 160)));
    end
    stop_traffic = 1'b1;
    $display("top-class reads under forced refresh at %0s: %0d samples, worst %0d cycles, unloaded %0.1f, bound %0.1f",
             gb16 ? "16 Gb" : "8 Gb", samples, worst, unloaded, bound);
    check(real'(worst) <= bound, $sformatf("top-class read latency %0d above bound %0.1f", worst, bound));
    drain();
  endtask

endclass
