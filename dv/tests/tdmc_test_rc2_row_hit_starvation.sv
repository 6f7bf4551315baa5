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
    longint      cap = age_cap();
    longint      unloaded;
    longint      refs;
    longint      zqcs;
    longint      limit;
    longint      latency;
    tdmc_axi_txn txn;

    // Path outside the queue, measured on an idle controller
    unloaded_latency(3, addr_at(0, 1, 0, 300, 0), unloaded);

    stop_traffic = 1'b0;
    fork
      keep_busy(0, 16, line_at(0, 0, 0, 100, 0) * 64, 128, 100, 4);
      keep_busy(1, 16, line_at(0, 0, 0, 100, 1) * 64, 128, 100, 4);
      keep_busy(2, 16, line_at(0, 0, 0, 100, 2) * 64, 128, 100, 4);
    join_none
    env.wait_cycles(1000);
    refs = env.dram.count(0, DRAM_REF);
    zqcs = env.dram.count(0, DRAM_ZQCS);
    txn  = read(3, addr_at(0, 0, 0, 200, 3), 1);
    wait_txn(txn, 4 * cap);
    stop_traffic = 1'b1;
    refs  = env.dram.count(0, DRAM_REF) - refs;
    zqcs  = env.dram.count(0, DRAM_ZQCS) - zqcs;
    limit = cap + unloaded + maintenance_cycles(refs, zqcs);
    latency = txn.t_first_resp - txn.t_addr_valid;
    if (txn.done)
      $display("row-miss read under row hits: %0d cycles, limit %0d (age cap %0d, unloaded %0d, %0d REF, %0d ZQCS)",
               latency, limit, cap, unloaded, refs, zqcs);
    check(txn.done, $sformatf("row-miss read starved for %0d cycles by row hits", 4 * cap));
    check(!txn.done || latency <= limit,
          $sformatf("row-miss read took %0d cycles under row hits, age cap bound %0d", latency, limit));
    drain();
  endtask

endclass
