// ============================================================================
// tdmc_test_reset_in_handshake.sv : core reset alone in the middle of each DFI handshake
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_reset_in_handshake extends tdmc_scenario;

  localparam bit [31:0] PD_IDLE_RESET = 32'd64;
  localparam int        RESET_CYCLES  = 400;

  // Set from two cycles into a core reset until dfi_init_complete of the
  // initialization after it; every AXI ready must stay low meanwhile
  bit    closed;
  int    init_count_at_reset;
  int    reset_cycle;
  string case_name;
  int    ready_errors;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // Controller updates are turned on only for their own case, so that a
  // command placed inside an update, which test_ctrlupd_due checks, does not
  // stop the other cases
  virtual function void configure();
    cfg.set_short();
    cfg.ctrlupd_en  = 1'b0;
    cfg.zq_interval = 1;
    cfg.ctrlupd_min = 16;
    cfg.ctrlupd_max = 1000;
    backpressure(90, 10);
  endfunction

  task watch_ready();
    forever begin
      @(env.axi[0].vif.master_cb);
      if (!closed) continue;
      for (int p = 0; p < PORTS; p++) begin
        bit aw = env.axi[p].vif.master_cb.awready;
        bit w  = env.axi[p].vif.master_cb.wready;
        bit ar = env.axi[p].vif.master_cb.arready;
        if ((aw || w || ar) && ready_errors < 8) begin
          ready_errors++;
          fail($sformatf("%s: port %0d ready high (AW %0d W %0d AR %0d) in cycle %0d, before initialization completed again",
                         case_name, p, aw, w, ar, env.cycle()));
        end
      end
      if (env.phy.init_count > init_count_at_reset && env.phy.init_complete_cycle > reset_cycle &&
          env.phy.cycle >= env.phy.init_complete_cycle)
        closed = 1'b0;
    end
  endtask

  // Reset of the core alone, with an APB write while it is held
  task reset_core(string what);
    bit slverr;
    case_name           = what;
    init_count_at_reset = env.phy.init_count;
    reset_cycle         = env.phy.cycle;
    env.core_reset_assert();
    env.wait_cycles(2);
    closed = 1'b1;
    $display("[%0d] %s: core reset asserted", env.cycle(), what);
    env.wait_cycles(40);
    env.apb.write(12'(REG_PD_IDLE), 32'h123, slverr);
    check(slverr, $sformatf("%s: APB write during the core reset did not end with PSLVERR", what));
    env.wait_cycles(RESET_CYCLES);
    env.core_reset_release();
    model.core_reset();
  endtask

  // The first cycle after the reset, then initialization again
  task after_reset(string what);
    tdmc_axi_txn first_write;
    tdmc_axi_txn first_read;
    bit [31:0]   value;
    bit          slverr;
    bit          done;
    longint      line = 'h31_0000 + longint'(rng.below(1024)) * 64;

    first_write = write(0, line, 1);
    first_read  = read(1, line + 'h40, 1);
    env.apb.read(12'(REG_ID), value, slverr);
    check(!slverr && value == ID_VALUE, $sformatf("%s: first APB access after the reset: PSLVERR %0d, ID 0x%08h",
                                                  what, slverr, value));
    env.apb.read(12'(REG_PD_IDLE), value, slverr);
    check(!slverr && value == PD_IDLE_RESET,
          $sformatf("%s: PD_IDLE after the reset reads 0x%0h with PSLVERR %0d, reset value 0x%0h", what, value,
                    slverr, PD_IDLE_RESET));
    check(!first_write.addr_done && !first_read.addr_done,
          $sformatf("%s: AXI address accepted before initialization", what));

    // The reset cleared the DBI enables, so the models follow the reset values
    cfg.set_dbi(1'b0, 1'b0);
    fw.program_all();
    fw.run_init(400000, done);
    check(done, $sformatf("%s: initialization after the reset did not complete", what));
    check_resp(first_write, 2'b00, $sformatf("%s: first write", what));
    check_resp(first_read, 2'b00, $sformatf("%s: first read", what));
    check(!closed, $sformatf("%s: dfi_init_complete not seen after the reset", what));
    void'(read(2, line, 1));
    random_traffic(60, 4'hF, 'h30_0000, 256, 50);
    drain();
  endtask

  task traffic_on();
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 8, 'h40_0000 + longint'(port) * 'h10_0000 + ((longint'(port) % 2) << 34), 4096, 60);
      join_none
    end
  endtask

  task traffic_off();
    stop_traffic = 1'b1;
  endtask

  virtual task body();
    int        latency;
    bit [31:0] status;
    bit        slverr;
    longint    start;

    fork
      watch_ready();
    join_none

    // PHY update, acknowledged and held when the reset comes; the PHY
    // drops its request while the core is still in reset
    traffic_on();
    env.wait_cycles(2000);
    fork
      env.phy.phyupd(1, 200, latency);
    join_none
    start = env.cycle();
    while (!env.phy.phyupd_acked && env.cycle() - start < 20000) env.wait_cycles(1);
    check(env.phy.phyupd_acked, "PHY update never acknowledged");
    env.wait_cycles(50);
    traffic_off();
    reset_core("PHY update");
    after_reset("PHY update");

    // PHY master, granted and held
    traffic_on();
    env.wait_cycles(2000);
    fork
      env.phy.phymstr(0, 2'b11, 1'b0, 200, latency);
    join_none
    start = env.cycle();
    while (!env.phy.phymstr_acked && env.cycle() - start < 20000) env.wait_cycles(1);
    check(env.phy.phymstr_acked, "PHY master never acknowledged");
    env.wait_cycles(50);
    traffic_off();
    reset_core("PHY master");
    after_reset("PHY master");

    // Controller update, with the PHY holding its acknowledge until the
    // request drops
    env.phy.ctrlupd_busy = -1;
    cfg.ctrlupd_en       = 1'b1;
    write_reg(REG_CTRL, fw.ctrl_value());
    traffic_on();
    start = env.cycle();
    while (!env.phy.vif.phy_cb.ctrlupd_req && env.cycle() - start < 20000) env.wait_cycles(1);
    check(env.phy.vif.phy_cb.ctrlupd_req, "no controller update was requested");
    env.wait_cycles(30);
    traffic_off();
    reset_core("controller update");
    env.phy.ctrlupd_busy = 8;
    cfg.ctrlupd_en       = 1'b0;
    after_reset("controller update");

    // DBI switch, busy when the reset comes
    traffic_on();
    env.wait_cycles(2000);
    cfg.set_dbi(1'b1, 1'b1);
    env.apb.write(12'(REG_CTRL), fw.ctrl_value(), slverr);
    check(!slverr, "CTRL write for the DBI switch ended with PSLVERR");
    env.apb.read(12'(REG_STATUS), status, slverr);
    check(!slverr && status[STATUS_DBI_BUSY], "STATUS.DBI_BUSY not set after the CTRL write");
    traffic_off();
    reset_core("DBI switch");
    after_reset("DBI switch");

    $display("reset in handshake: %0d initializations, %0d PHY updates, %0d PHY masters, %0d controller updates",
             env.phy.init_count, env.phy.phyupd_count, env.phy.phymstr_count, env.phy.ctrlupd_count);
  endtask

endclass
