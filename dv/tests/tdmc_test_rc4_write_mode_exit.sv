// ============================================================================
// tdmc_test_rc4_write_mode_exit.sv : a write blocking a read is issued while reads stream
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_rc4_write_mode_exit extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.age_thresh = 256;
  endfunction

  virtual task body();
    longint cap = age_cap();
    longint unloaded;

    // Path outside the queue, measured on an idle controller
    unloaded_latency(0, 'h1400_0000, unloaded);

    stop_traffic = 1'b0;
    fork
      keep_busy(1, 16, 'h1000_0000, 4096, 100);
      keep_busy(2, 16, 'h1100_0000, 4096, 100);
      keep_busy(3, 16, 'h1200_0000, 4096, 100);
    join_none
    env.wait_cycles(1000);
    for (int n = 0; n < 5; n++) begin
      longint      addr = 'h1300_0000 + longint'(n) * 4096;
      longint      refs;
      longint      zqcs;
      longint      limit;
      longint      latency;
      tdmc_axi_txn wr   = write(0, addr, 1, 5, AXI_INCR, 1);
      tdmc_axi_txn rd;
      wait_txn(wr, 4 * cap);
      refs = env.dram.count(0, DRAM_REF);
      zqcs = env.dram.count(0, DRAM_ZQCS);
      rd   = read(0, addr, 1, 5, AXI_INCR, 2);
      wait_txn(rd, 4 * cap);
      refs    = env.dram.count(0, DRAM_REF) - refs;
      zqcs    = env.dram.count(0, DRAM_ZQCS) - zqcs;
      limit   = cap + unloaded + maintenance_cycles(refs, zqcs);
      latency = rd.t_first_resp - rd.t_addr_valid;
      if (rd.done) $display("read behind a lone write: %0d cycles, limit %0d", latency, limit);
      check(!rd.done || latency <= limit,
            $sformatf("read behind a lone write took %0d cycles, age cap bound %0d", latency, limit));
    end
    stop_traffic = 1'b1;
    drain();
  endtask

endclass
