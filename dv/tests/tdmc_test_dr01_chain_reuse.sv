// ============================================================================
// tdmc_test_dr01_chain_reuse.sv : back-to-back requests to one line against its predecessor's CAS
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr01_chain_reuse extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int round = 0; round < 120; round++) begin
      longint addr = 'h70_0000 + longint'(round) % 3 * 64;
      for (int p = 0; p < PORTS; p++) begin
        case (rng.below(3))
          0: void'(write(p, addr, 1, 5, AXI_INCR, int'(rng.below(2))));
          1: void'(read(p, addr, 1, 5, AXI_INCR, int'(rng.below(2))));
          default: void'(partial_write(p, addr, int'(rng.below(2))));
        endcase
      end
      env.wait_cycles(int'(rng.below(30)));
    end
    drain();
  endtask

endclass
