// ============================================================================
// tdmc_test_core_reset_read_return.sv : one-cycle core reset during read return
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_core_reset_read_return extends tdmc_scenario;

  localparam int RESETS = 6;
  localparam int SEARCH_CYCLES = 20000;

  int line_resets;
  int part_resets;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    backpressure(95, 5);
  endfunction

  // The core samples rst_n low on exactly one clk edge, chosen so that the
  // PHY drives read data at that edge. The PHY model keeps returning the
  // burst it is in the middle of for that one cycle and drops the rest, so
  // the core sees the tail of a burst, alone or with the head of the next,
  // in its first cycle out of reset.
  task reset_in_burst(output bit found);
    logic [tdmc_pkg::DFI_PHASES-1:0] valid;
    logic [tdmc_pkg::DFI_PHASES-1:0] after;

    found = 1'b0;
    for (int n = 0; n < SEARCH_CYCLES && !found; n++) begin
      @(negedge env.ctrl.clk);
      valid = env.phy.vif.rddata_valid;
      found = valid[tdmc_pkg::DFI_PHASES-1] && !valid[0];
    end
    if (!found) return;

    // A burst started in a late phase of the previous cycle, so its tail is
    // driven at the coming edge
    env.ctrl.rst_n = 1'b0;
    @(negedge env.ctrl.clk);
    env.ctrl.rst_n = 1'b1;
    after = env.phy.vif.rddata_valid;
    if ($countones(after) == tdmc_pkg::DFI_PHASES) line_resets++;
    else if (after != '0) part_resets++;
    $display("one-cycle core reset at cycle %0d, read data phases %b then %b", env.cycle(), valid,
             after);
  endtask

  virtual task body();
    bit done;
    bit found;

    for (int n = 0; n < RESETS; n++) begin
      // Back-to-back bursts leave a whole line of stale phases, and a lone
      // read leaves half a line
      if (n % 2 == 0) begin
        random_traffic(200, 4'hF, 'h50_0000, 512, 60, 1'b0, 1'b0);
        for (int k = 0; k < 100; k++) void'(read(int'(rng.below(PORTS)), 'h50_0000 +
                                                   longint'(rng.below(512)) * 64, 4));
        env.wait_cycles(int'(rng.range(50, 300)));
      end else begin
        drain();
        void'(read(int'(rng.below(PORTS)), 'h50_0000 + longint'(rng.below(512)) * 64, 1));
      end
      reset_in_burst(found);
      check(found, $sformatf("reset %0d: no read burst returning within %0d cycles", n,
                             SEARCH_CYCLES));
      if (!found) return;
      model.core_reset();

      // An APB access within a few pclk cycles of a reset this short may
      // still end with PSLVERR, so firmware waits
      env.wait_pclk(8);
      fw.program_all();
      fw.run_init(400000, done);
      check(done, $sformatf("initialization after reset %0d did not complete", n));
      if (!done) return;

      // Every read after the reset must return its own line
      random_traffic(200, 4'hF, 'h50_0000, 512, 50, 1'b1, 1'b1);
      drain();
      for (int k = 0; k < 32; k++) void'(read(int'(rng.below(PORTS)), 'h50_0000 +
                                                longint'(rng.below(512)) * 64, 2));
      drain();
    end

    $display("read data after the reset: a whole line after %0d resets, part of one after %0d",
             line_resets, part_resets);
    check(line_resets != 0, "no reset left a whole line of read data after it");
    check(part_resets != 0, "no reset left part of a line of read data after it");
  endtask

endclass
