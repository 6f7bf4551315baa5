// ============================================================================
// tdmc_test_witness_reserved_out.sv : reads of a port whose entries others reserve
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_witness_reserved_out extends tdmc_scenario;

  localparam int READS      = 16;
  localparam int WRITES_OUT = 4;
  localparam int WRITE_GAP  = 64;

  int          hold_cycles = 80000;
  int          writes_done = 0;
  tdmc_axi_txn reads[$];
  tdmc_axi_txn writes[$];

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // The read reservations of ports 1 to 3 take all 48 entries and the read
  // stream of port 0 reserves none, so a read of port 0 is never within its
  // quota until the reservations are lowered
  virtual function void configure();
    void'($value$plusargs("HOLD_CYCLES=%d", hold_cycles));
    cfg.rd_res[0] = 0;
    for (int p = 1; p < PORTS; p++) cfg.rd_res[p] = 16;
  endfunction

  function int open_count(tdmc_axi_txn txns[$]);
    int count = 0;
    foreach (txns[i]) if (!txns[i].done && !txns[i].aborted) count++;
    return count;
  endfunction

  // Port 0 keeps writing within its write reservation, so the port answers
  // throughout while its reads wait
  task keep_writes();
    longint next = 0;
    while (!stop_traffic) begin
      foreach (writes[i]) if (writes[i].done) writes_done++;
      writes = writes.find(txn) with (!txn.done && !txn.aborted);
      while (writes.size() < WRITES_OUT) begin
        writes.push_back(write(0, 'h10_0000 + (next % 1024) * 64, 1, 5, AXI_INCR, int'(rng.below(4))));
        next++;
      end
      env.wait_cycles(WRITE_GAP);
    end
  endtask

  virtual task body();
    stop_traffic = 1'b0;
    fork
      keep_writes();
    join_none
    env.wait_cycles(500);

    for (int n = 0; n < READS; n++) reads.push_back(read(0, 'h40_0000 + n * 64, 1, 5, AXI_INCR, n % 4));
    env.wait_cycles(hold_cycles);
    check(open_count(reads) == READS, $sformatf("%0d reads of port 0 completed without a read entry within quota",
                                                READS - open_count(reads)));
    $display("port 0: %0d reads waiting and %0d writes completed after %0d cycles", open_count(reads),
             writes_done, hold_cycles);

    // Reset reservations
    for (int p = 0; p < PORTS; p++) cfg.rd_res[p] = 4;
    fw.program_qos();
    foreach (reads[i]) wait_txn(reads[i], 20000);

    stop_traffic = 1'b1;
    drain();
  endtask

endclass
