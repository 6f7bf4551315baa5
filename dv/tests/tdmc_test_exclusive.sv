// ============================================================================
// tdmc_test_exclusive.sv : exclusive pairs with and without an intervening write
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_exclusive extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint      block = 'h50_0000;
    tdmc_axi_txn txn;

    void'(write(0, block, 3));
    drain();

    // Clean pair
    txn = exclusive(env.axi[0].new_read(36'(block), 1, 5, AXI_INCR, 3));
    env.axi[0].issue(txn);
    check_resp(txn, 2'b01, "exclusive read");
    txn = exclusive(env.axi[0].new_write(36'(block), 1, 5, AXI_INCR, 3));
    fill_random(txn);
    env.axi[0].issue(txn);
    check_resp(txn, 2'b01, "exclusive write whose reservation holds");
    void'(read(1, block, 1));
    drain();

    // Pair broken by another port's write to the block
    txn = exclusive(env.axi[0].new_read(36'(block + 64), 1, 5, AXI_INCR, 4));
    env.axi[0].issue(txn);
    check_resp(txn, 2'b01, "exclusive read");
    wait_txn(write(2, block, 0, 3));
    txn = exclusive(env.axi[0].new_write(36'(block + 64), 1, 5, AXI_INCR, 4));
    fill_random(txn);
    env.axi[0].issue(txn);
    check_resp(txn, 2'b00, "exclusive write after an overlapping write");
    void'(read(1, block, 3));
    drain();

    // Own non-exclusive write clears the reservation
    txn = exclusive(env.axi[1].new_read(36'(block + 128), 1, 5, AXI_INCR, 7));
    env.axi[1].issue(txn);
    check_resp(txn, 2'b01, "exclusive read");
    wait_txn(write(1, block + 128 + 64, 1, 5, AXI_INCR, 8));
    txn = exclusive(env.axi[1].new_write(36'(block + 128), 1, 5, AXI_INCR, 7));
    fill_random(txn);
    env.axi[1].issue(txn);
    check_resp(txn, 2'b00, "exclusive write after the port's own write");

    // Illegal exclusive (not aligned to its size) is a normal access
    txn = exclusive(env.axi[2].new_read(36'(block + 32), 1, 5, AXI_INCR, 1));
    env.axi[2].issue(txn);
    check_resp(txn, 2'b00, "exclusive read not aligned");
    txn = exclusive(env.axi[2].new_write(36'(block + 32), 1, 5, AXI_INCR, 1));
    fill_random(txn);
    env.axi[2].issue(txn);
    check_resp(txn, 2'b00, "exclusive write not aligned");
    void'(read(3, block, 7));
    drain();
  endtask

endclass
