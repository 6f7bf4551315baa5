// ============================================================================
// tdmc_test_witness_ctrlupd_chain.sv : controller updates of DFI_CTRLUPD.MAX nearly back to back
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_witness_ctrlupd_chain extends tdmc_scenario;

  localparam int LIMIT = 16;

  // A chain holds the ports for as long as it runs, and a short gap between
  // chains lets every port move. Bursts of 32 lines keep a read waiting
  // behind the others of its port for thousands of cycles, so that a chain
  // falls into its wait.
  int chains       = 4;
  int chain_cycles = 9000;
  int lines        = 32;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // A ZQCS falls due every 1024 cycles, and while CTRL.CTRLUPD_EN is set
  // each one is followed by an update that the PHY acknowledges and holds
  // until DFI_CTRLUPD.MAX
  virtual function void configure();
    void'($value$plusargs("CHAINS=%d", chains));
    void'($value$plusargs("CHAIN_CYCLES=%d", chain_cycles));
    void'($value$plusargs("LINES=%d", lines));
    cfg.zq_interval = 1;
    cfg.ctrlupd_min = 16;
    cfg.ctrlupd_max = 4095;
    backpressure(95, 5);
  endfunction

  // Reads and writes of whole aligned bursts, sixteen outstanding on the port
  task keep_bursts(int port);
    longint base = (longint'(port) << 24) + ((longint'(port) % 2) << 34);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < LIMIT) begin
        longint addr = base + longint'(rng.below(1024)) * 64 * longint'(lines);
        if (rng.percent(60)) void'(read(port, addr, 2 * lines - 1, 5, AXI_INCR, int'(rng.below(4))));
        else void'(write(port, addr, 2 * lines - 1, 5, AXI_INCR, int'(rng.below(4))));
      end else env.wait_cycles(1);
    end
  endtask

  task wait_update_end();
    while (env.phy.vif.phy_cb.ctrlupd_req || env.phy.vif.ctrlupd_ack) env.wait_cycles(1);
  endtask

  virtual task body();
    env.phy.ctrlupd_busy = -1;
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_bursts(port);
      join_none
    end
    env.wait_cycles(4000);

    for (int n = 0; n < chains; n++) begin
      int     updates = env.phy.ctrlupd_count;
      longint start   = env.cycle();
      cfg.ctrlupd_en = 1'b1;
      fw.set_ctrl();
      env.wait_cycles(chain_cycles);
      cfg.ctrlupd_en = 1'b0;
      fw.set_ctrl();
      wait_update_end();
      $display("chain %0d: %0d controller updates from cycle %0d to %0d", n, env.phy.ctrlupd_count - updates,
               start, env.cycle());
      check(env.phy.ctrlupd_count - updates >= 2, $sformatf("chain %0d: fewer than two controller updates", n));
      env.wait_cycles(int'(rng.range(300, 600)));
    end

    env.wait_cycles(6000);
    stop_traffic = 1'b1;
    drain();
  endtask

endclass
