// ============================================================================
// tdmc_test_rc2_row_hit_starvation.sv : row hits never keep an urgent precharge off a bank
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_rc2_row_hit_starvation extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.age_thresh = 256;
  endfunction

  virtual task body();
    longint limit = longint'(cfg.age_thresh) * 16;
    longint latency;
    tdmc_axi_txn txn;

    stop_traffic = 1'b0;
    fork
      keep_busy(0, 16, line_at(0, 0, 0, 100, 0) * 64, 128, 100, 4);
      keep_busy(1, 16, line_at(0, 0, 0, 100, 1) * 64, 128, 100, 4);
      keep_busy(2, 16, line_at(0, 0, 0, 100, 2) * 64, 128, 100, 4);
    join_none
    env.wait_cycles(1000);
    txn = read(3, addr_at(0, 0, 0, 200, 3), 1);
    wait_txn(txn, limit);
    stop_traffic = 1'b1;
    latency = txn.t_first_resp - txn.t_addr_valid;
    if (txn.done)
      $display("row-miss read under row hits: %0d cycles, AGE_THRESH %0d", latency, cfg.age_thresh);
    check(txn.done, $sformatf("row-miss read starved for %0d cycles by row hits", limit));
    drain();
  endtask

endclass
