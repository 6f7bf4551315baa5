// ============================================================================
// tdmc_test_rc1_cancel_releases_chain.sv : a cancelled partial write releases the requests chained behind it
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_rc1_cancel_releases_chain extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint addr = 'hF9_0000;
    tdmc_axi_txn merge;
    tdmc_axi_txn chained;

    void'(write(0, addr, 1));
    drain();

    // A write's B leaves at admission, so read each line back before flipping
    // bits behind the controller, to be sure its data is in the DRAM
    void'(read(1, addr, 1));
    drain();
    inject(addr, 0, 1);
    inject(addr, 0, 2);

    merge   = partial_write(0, addr, 1);
    chained = read(1, addr, 1, 5, AXI_INCR, 2);
    wait_txn(merge, 5000);
    wait_txn(chained, 5000);
    check(merge.done && merge.resp[0] == 2'b10, "cancelled partial write did not end with SLVERR");
    check(chained.done && chained.resp[0] == 2'b10, "read chained behind the cancelled merge not SLVERR");

    // Later accesses to the line still make progress
    wait_txn(write(2, addr, 1), 5000);
    wait_txn(read(3, addr, 1), 5000);
    drain();
  endtask

endclass
