// ============================================================================
// tdmc_test_core_reset_one_cycle.sv : one-cycle core resets under four-port traffic
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Cycle of every AW and AR handshake on the four ports
class tdmc_accept_log extends tdmc_axi_callback;

  tdmc_tb_env env;
  longint     accepted[$];

  function new(tdmc_tb_env tb_env);
    super.new();
    env = tb_env;
    foreach (env.axi[p]) env.axi[p].callbacks.push_back(this);
  endfunction

  virtual function void addr_accepted(tdmc_axi_txn txn);
    accepted.push_back(env.cycle());
  endfunction

  function longint first_from(longint cycle);
    foreach (accepted[i]) if (accepted[i] >= cycle) return accepted[i];
    return -1;
  endfunction

  function int count_between(longint first, longint last);
    int count = 0;
    foreach (accepted[i]) if (accepted[i] >= first && accepted[i] < last) count++;
    return count;
  endfunction

endclass

class tdmc_test_core_reset_one_cycle extends tdmc_scenario;

  localparam int RESETS = 3;

  tdmc_accept_log accepts;

  function new(tdmc_tb_env env);
    super.new(env);
    accepts = new(env);
  endfunction

  virtual function void configure();
    backpressure(95, 5);
  endfunction

  // Full-line writes of one to four lines on every port, so that no read
  // CAS (a read or the merge read of a partial write) is in flight
  function void full_line_writes(int count, longint base, longint lines);
    for (int n = 0; n < count; n++) begin
      int     port = int'(rng.below(PORTS));
      int     len  = int'(rng.range(1, 4));
      longint line = longint'(rng.below(32'(lines - len)));
      void'(write(port, base + line * 64, 2 * len - 1, 5, AXI_INCR, int'(rng.below(4))));
    end
  endfunction

  virtual task body();
    bit done;

    for (int n = 0; n < RESETS; n++) begin
      tdmc_axi_txn first;
      longint      release_cycle;
      longint      opened;

      // Random traffic, drained, then full-line writes that flood admission
      // from four ports, so write streams wait at the reset edge. No read CAS
      // is in flight at the reset, because read data that the PHY returns in
      // the reset cycle reaches the read path after a reset this short.
      random_traffic(150, 4'hF, 'h40_0000, 256, 50, 1'b1, 1'b1);
      drain();
      full_line_writes(300, 'h40_0000, 256);
      env.wait_cycles(int'(rng.range(100, 400)));
      check(outstanding() != 0, $sformatf("reset %0d: no traffic in flight at the reset", n));

      // rst_n is sampled low on exactly one clk edge
      env.core_reset(1);
      model.core_reset();
      release_cycle = env.cycle();
      $display("one-cycle core reset %0d at cycle %0d with %0d transactions queued or in flight", n,
               release_cycle, outstanding());

      // The writes still queued are presented from the first cycle after the
      // reset and wait for the new initialization, with one more issued now.
      // An APB access within a few pclk cycles of a reset this short may
      // still end with PSLVERR, so firmware waits.
      first = write(int'(rng.below(PORTS)), 'h48_0000 + longint'(n) * 64, 1);
      env.wait_pclk(8);
      fw.program_all();
      fw.run_init(400000, done);
      check(done, $sformatf("initialization after one-cycle reset %0d did not complete", n));
      if (!done) return;

      // No port opens before dfi_init_complete, which STATUS.INIT_DONE
      // follows. The PHY model counts cycles from its own start, and the two
      // cycles allowed cover the offset between the two counts.
      opened = longint'(env.phy.init_complete_cycle) + env.cycle() - longint'(env.phy.cycle);
      $display("reset %0d: dfi_init_complete in cycle %0d, first request accepted after the reset in cycle %0d", n,
               opened, accepts.first_from(release_cycle));
      check(accepts.count_between(release_cycle, opened - 2) == 0,
            $sformatf("reset %0d: %0d AXI requests accepted between the reset in cycle %0d and dfi_init_complete in cycle %0d",
                      n, accepts.count_between(release_cycle, opened - 2), release_cycle, opened));
      wait_txn(first);
      check(first.done && !first.aborted,
            $sformatf("write presented after one-cycle reset %0d did not complete", n));
      drain();
      void'(read(int'(rng.below(PORTS)), 'h48_0000 + longint'(n) * 64, 1));
    end

    random_traffic(150, 4'hF, 'h40_0000, 256, 50, 1'b1, 1'b1);
    drain();
  endtask

endclass
