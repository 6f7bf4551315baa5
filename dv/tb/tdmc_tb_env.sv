// ============================================================================
// tdmc_tb_env.sv : handles, clocks and resets for one test
// ============================================================================
class tdmc_tb_env;

  localparam int PORTS = tdmc_pkg::NUM_PORTS;

  virtual tdmc_tb_ctrl_if ctrl;
  tdmc_axi_master         axi [PORTS];
  tdmc_apb_master         apb;
  tdmc_ddr4_rank_model    dram;
  tdmc_dfi_phy_model      phy;
  tdmc_rng                rng;
  tdmc_sched_stats        sched;
  string                  test_name;
  int unsigned            seed;
  int                     error_count;

  function new(virtual tdmc_tb_ctrl_if control, virtual tdmc_axi_if axi_vif[PORTS],
               virtual tdmc_apb_if apb_vif, virtual tdmc_dfi_if dfi_vif, string name,
               int unsigned run_seed);
    ctrl      = control;
    test_name = name;
    seed      = run_seed;
    rng       = new({32'(seed), 32'h7e57});
    sched     = tdmc_sched_stats::get();
    dram      = new(seed);
    phy       = new(dfi_vif, dram);
    apb       = new(apb_vif);
    for (int p = 0; p < PORTS; p++) axi[p] = new(axi_vif[p], p, seed);
  endfunction

  task start();
    fork
      phy.run();
    join_none
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        axi[port].run();
      join_none
    end
    apb.drive_idle();
  endtask

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  function longint cycle();
    return longint'(ctrl.cycle);
  endfunction

  task wait_cycles(int count);
    repeat (count) @(ctrl.clk_cb);
  endtask

  task wait_pclk(int count);
    repeat (count) @(ctrl.pclk_cb);
  endtask

  function void set_pclk_period(realtime period_ns);
    ctrl.pclk_half = period_ns / 2.0;
  endfunction

  // Total clk cycles the run may take before the watchdog fails it
  function void set_watchdog(longint limit);
    ctrl.watchdog_limit = limit;
  endfunction

  function bit irq();
    return ctrl.irq;
  endfunction

  // The core samples rst_n low on exactly count edges
  task core_reset(int count);
    @(ctrl.clk_cb);
    ctrl.clk_cb.rst_n <= 1'b0;
    repeat (count) @(ctrl.clk_cb);
    ctrl.clk_cb.rst_n <= 1'b1;
  endtask

  task core_reset_assert();
    @(ctrl.clk_cb);
    ctrl.clk_cb.rst_n <= 1'b0;
  endtask

  task core_reset_release();
    @(ctrl.clk_cb);
    ctrl.clk_cb.rst_n <= 1'b1;
  endtask

  // The APB side samples presetn low on exactly count pclk edges
  task apb_reset(int count);
    @(ctrl.pclk_cb);
    ctrl.pclk_cb.presetn <= 1'b0;
    repeat (count) @(ctrl.pclk_cb);
    ctrl.pclk_cb.presetn <= 1'b1;
  endtask

  task apb_reset_assert();
    @(ctrl.pclk_cb);
    ctrl.pclk_cb.presetn <= 1'b0;
  endtask

  task apb_reset_release();
    @(ctrl.pclk_cb);
    ctrl.pclk_cb.presetn <= 1'b1;
  endtask

  // Both resets are held from time zero; release the APB side, then the core
  task power_on(int core_cycles = 16, int apb_cycles = 4);
    fork
      begin
        repeat (apb_cycles) @(ctrl.pclk_cb);
        ctrl.pclk_cb.presetn <= 1'b1;
      end
      begin
        repeat (core_cycles) @(ctrl.clk_cb);
        ctrl.clk_cb.rst_n <= 1'b1;
      end
    join
  endtask

  // ==========================================================================
  // Results
  // ==========================================================================
  function void error(string text);
    error_count++;
    $error("%s: %s", test_name, text);
  endfunction

  // Every model and BFM is clean and no AXI transaction is left behind
  function bit finish();
    bit passed = error_count == 0;
    if (dram.violation_count != 0) begin
      $display("%s: %0d DDR4 violations", test_name, dram.violation_count);
      passed = 0;
    end
    if (phy.error_count != 0) begin
      $display("%s: %0d DFI errors", test_name, phy.error_count);
      passed = 0;
    end
    if (apb.error_count != 0) begin
      $display("%s: %0d APB errors", test_name, apb.error_count);
      passed = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (axi[p].error_count != 0) begin
        $display("%s: %0d AXI errors on port %0d", test_name, axi[p].error_count, p);
        passed = 0;
      end
      if (axi[p].outstanding() != 0) begin
        $display("%s: %0d AXI transactions left on port %0d", test_name, axi[p].outstanding(), p);
        passed = 0;
      end
    end
    return passed;
  endfunction

endclass
