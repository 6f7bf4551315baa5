// ============================================================================
// tdmc_test_partial.sv : partial writes and their read-modify-write
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_partial extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    // Partial lines alone, then partial lines racing each other on one ID
    for (int p = 0; p < PORTS; p++) begin
      longint base = (longint'(p) + 1) << 20;
      for (int n = 0; n < 12; n++) begin
        longint addr = base + longint'(rng.below(256)) * 64;
        tdmc_axi_txn txn = partial_write(p, addr, 1);
        wait_txn(txn);
        void'(read(p, addr, 1, 5, AXI_INCR, 2));
      end
      for (int n = 0; n < 8; n++) void'(partial_write(p, base + 'h10000, 3));
      void'(read(p, base + 'h10000, 1, 5, AXI_INCR, 3));
    end
    drain();

    // A partial write across two lines
    void'(write(0, 'h7_0020, 1, 5));
    drain();
  endtask

endclass
