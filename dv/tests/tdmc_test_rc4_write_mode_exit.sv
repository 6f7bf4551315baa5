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
    longint limit = longint'(cfg.age_thresh) * 16;

    stop_traffic = 1'b0;
    fork
      keep_busy(1, 16, 'h1000_0000, 4096, 100);
      keep_busy(2, 16, 'h1100_0000, 4096, 100);
      keep_busy(3, 16, 'h1200_0000, 4096, 100);
    join_none
    env.wait_cycles(1000);
    for (int n = 0; n < 5; n++) begin
      longint      addr = 'h1300_0000 + longint'(n) * 4096;
      tdmc_axi_txn wr   = write(0, addr, 1, 5, AXI_INCR, 1);
      tdmc_axi_txn rd;
      wait_txn(wr, limit);
      rd = read(0, addr, 1, 5, AXI_INCR, 2);
      wait_txn(rd, limit);
      if (rd.done) $display("read behind a lone write: %0d cycles", rd.t_first_resp - rd.t_addr_valid);
    end
    stop_traffic = 1'b1;
    drain();
  endtask

endclass
