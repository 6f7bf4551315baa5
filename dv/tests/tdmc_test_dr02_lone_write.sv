// ============================================================================
// tdmc_test_dr02_lone_write.sv : a lone write with chained reads, RMW against read streams, floods
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr02_lone_write extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  task wait_port(int port, longint limit, string what);
    longint start = env.cycle();
    while (env.axi[port].outstanding() != 0 && env.cycle() - start < limit) env.wait_cycles(8);
    check(env.axi[port].outstanding() == 0, $sformatf("%s: port %0d not done after %0d cycles", what, port,
                                                     limit));
  endtask

  virtual task body();
    // Lone write then a read of its line, nothing else queued
    for (int n = 0; n < 8; n++) begin
      longint addr = 'h80_0000 + longint'(n) * 4096;
      tdmc_axi_txn txn = write(0, addr, 1);
      wait_txn(txn, 5000);
      wait_txn(read(1, addr, 1), 5000);
    end

    // Partial writes from port 0 against read streams on ports 1 to 3
    stop_traffic = 1'b0;
    fork
      keep_busy(1, 16, 'h90_0000, 4096, 100);
      keep_busy(2, 16, 'hA0_0000, 4096, 100);
      keep_busy(3, 16, 'hB0_0000, 4096, 100);
    join_none
    for (int n = 0; n < 40; n++) void'(partial_write(0, 'h81_0000 + longint'(n) * 64));
    wait_port(0, 20000, "partial writes under read streams");

    // Port 0 floods reads, then writes, while port 1 does a write and a read of one line
    for (int n = 0; n < 200; n++) void'(read(0, 'hC0_0000 + longint'(n) * 64, 1));
    wait_txn(write(1, 'h82_0000, 1), 20000);
    wait_txn(read(1, 'h82_0000, 1), 20000);
    for (int n = 0; n < 200; n++) void'(write(0, 'hC0_0000 + longint'(n) * 64, 1));
    wait_txn(write(1, 'h82_0040, 1), 20000);
    wait_txn(read(1, 'h82_0040, 1), 20000);
    stop_traffic = 1'b1;
    drain();
  endtask

endclass
