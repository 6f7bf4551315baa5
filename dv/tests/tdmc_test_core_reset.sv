// ============================================================================
// tdmc_test_core_reset.sv : core reset alone in mid-traffic, then an access at once
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_core_reset extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    backpressure(90, 5);
  endfunction

  virtual task body();
    tdmc_axi_txn first;
    bit [31:0]   value;
    bit          slverr;
    bit          done;
    longint      release_cycle;

    random_traffic(300, 4'hF, 'h30_0000, 64, 50, 1'b1, 1'b1);
    env.wait_cycles(1500);

    // Reset the core alone, with an APB access during the reset
    env.core_reset_assert();
    env.wait_cycles(4);
    env.apb.read(12'(REG_ID), value, slverr);
    check(slverr, "APB access during core reset did not end with PSLVERR");
    env.wait_cycles(20);
    env.core_reset_release();
    model.core_reset();
    release_cycle = env.cycle();

    // Accesses in the first cycle after the reset ends
    first = write(0, 'h31_0000, 1);
    env.apb.read(12'(REG_ID), value, slverr);
    check(!slverr && value == ID_VALUE, $sformatf("first APB access after core reset: slverr %0d ID 0x%0h",
                                                  slverr, value));

    // Registers are back to reset values, so program and initialize again
    fw.program_all();
    fw.run_init(400000, done);
    check(done, "initialization after core reset did not complete");
    wait_txn(first);
    check(first.done && first.t_addr_done > release_cycle + fw.init_cycles / 2,
          "AXI write accepted before initialization completed again");
    void'(read(1, 'h31_0000, 1));
    random_traffic(100, 4'hF, 'h30_0000, 64, 50);
    drain();
  endtask

endclass
