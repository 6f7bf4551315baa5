// ============================================================================
// tdmc_test_excl_vs_partial_write.sv : partial write between an exclusive pair
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_excl_vs_partial_write extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // Exclusive read of one line of a 128-byte block, an optional partial
  // write from another port to the given line, then the exclusive write
  task pair(int port, int id, longint line_addr, int writer, longint partial_addr, bit [1:0] partial_resp,
            bit [1:0] expected, string what);
    tdmc_axi_txn txn;
    tdmc_axi_txn other;

    txn = exclusive(env.axi[port].new_read(36'(line_addr), 1, 5, AXI_INCR, id));
    env.axi[port].issue(txn);
    check_resp(txn, EXOKAY, {what, ": exclusive read"});
    if (writer >= 0) begin
      other = partial_write(writer, partial_addr, 5);
      check_resp(other, partial_resp, {what, ": partial write"});
    end
    txn = exclusive(env.axi[port].new_write(36'(line_addr), 1, 5, AXI_INCR, id));
    fill_random(txn);
    env.axi[port].issue(txn);
    check_resp(txn, expected, {what, ": exclusive write"});
    void'(read(3, line_addr & ~longint'(127), 3));
    drain();
  endtask

  virtual task body();
    longint block = 'hB0_0000;

    for (int n = 0; n < 10; n++) void'(write(0, block + longint'(n) * 64, 1));
    drain();

    // Pair that holds, so the failures below are told apart from a monitor
    // that never grants
    pair(0, 3, block, -1, 0, OKAY, EXOKAY, "clean pair");

    // Partial write to the same line, and to the other line of the block
    pair(0, 4, block + 128, 1, block + 128, OKAY, OKAY, "partial write to the same line");
    pair(0, 5, block + 256, 2, block + 256 + 64, OKAY, OKAY, "partial write to the other line of the block");

    // Partial write to the next block leaves the reservation alone
    pair(1, 6, block + 384, 2, block + 512, OKAY, EXOKAY, "partial write outside the block");

    // A partial write whose merge is cancelled still clears the reservation
    // at its admission. The line is read back before the flips, so its data
    // is surely in the DRAM.
    void'(read(2, block + 128 + 64, 1));
    drain();
    inject(block + 128 + 64, 2, 9);
    inject(block + 128 + 64, 2, 17);
    pair(1, 7, block + 128, 2, block + 128 + 64, SLVERR, OKAY, "cancelled partial write");
  endtask

endclass
