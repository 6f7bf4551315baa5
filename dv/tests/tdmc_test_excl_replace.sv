// ============================================================================
// tdmc_test_excl_replace.sv : reservation replacement with four in use
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_excl_replace extends tdmc_scenario;

  localparam longint BASE  = 'h60_0000;
  localparam longint BLOCK = 128;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    backpressure(90, 5);
  endfunction

  function longint block_addr(int port, int block);
    return BASE + longint'(port) * 'h1_0000 + longint'(block) * BLOCK;
  endfunction

  // Each reservation is set once the read before it has completed, so the
  // age order is the order of the calls
  task reserve(int port, int block, int id);
    tdmc_axi_txn txn = exclusive(env.axi[port].new_read(36'(block_addr(port, block)), 3, 5,
                                                        AXI_INCR, id));
    env.axi[port].issue(txn);
    check_resp(txn, 2'b01, $sformatf("port %0d exclusive read of block %0d ID %0d", port, block, id));
  endtask

  task store(int port, int block, int id, bit holds);
    tdmc_axi_txn txn = exclusive(env.axi[port].new_write(36'(block_addr(port, block)), 3, 5,
                                                         AXI_INCR, id));
    fill_random(txn);
    env.axi[port].issue(txn);
    check_resp(txn, holds ? 2'b01 : 2'b00,
               $sformatf("port %0d exclusive write of block %0d ID %0d, reservation %s", port, block,
                         id, holds ? "held" : "replaced"));
  endtask

  virtual task body();
    for (int p = 0; p < 3; p++) void'(write(p, block_addr(p, 0), 63));
    drain();

    // Port 0: a fifth and a sixth ID replace the two oldest reservations
    for (int n = 0; n < 4; n++) reserve(0, n, n + 1);
    reserve(0, 4, 5);
    reserve(0, 5, 6);
    store(0, 0, 1, 1'b0);
    store(0, 1, 2, 1'b0);
    store(0, 2, 3, 1'b1);
    store(0, 3, 4, 1'b1);
    store(0, 4, 5, 1'b1);
    store(0, 5, 6, 1'b1);

    // Port 1: an ID that already holds a reservation replaces its own, not
    // the oldest
    for (int n = 0; n < 4; n++) reserve(1, n, n + 1);
    reserve(1, 6, 2);
    store(1, 1, 2, 1'b0);
    store(1, 0, 1, 1'b1);
    store(1, 6, 2, 1'b1);
    store(1, 2, 3, 1'b1);
    store(1, 3, 4, 1'b1);

    // Port 2: reservations are per port, so five reads on port 3 take none
    // of port 2's
    for (int n = 0; n < 4; n++) reserve(2, n, n + 1);
    for (int n = 0; n < 5; n++) begin
      tdmc_axi_txn txn = exclusive(env.axi[3].new_read(36'(block_addr(3, n)), 3, 5, AXI_INCR, n + 1));
      env.axi[3].issue(txn);
      check_resp(txn, 2'b01, "port 3 exclusive read");
    end
    for (int n = 0; n < 4; n++) store(2, n, n + 1, 1'b1);

    for (int p = 0; p < 3; p++) void'(read(p, block_addr(p, 0), 63));
    drain();
  endtask

endclass
