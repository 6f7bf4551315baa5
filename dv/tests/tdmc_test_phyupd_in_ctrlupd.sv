// ============================================================================
// tdmc_test_phyupd_in_ctrlupd.sv : PHY update requested during a controller update
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Two ranks under random traffic of about 0.3 requests a cycle, a ZQCS of
// each rank every 1024 cycles and a controller update after each one. The
// PHY acknowledges an update two cycles after its request and holds the
// acknowledge until the request drops, so every update runs DFI_CTRLUPD.MAX
// cycles. For delay 0 to 30 in turn, the PHY raises dfi_phyupd_req delay
// cycles after it first sees dfi_ctrlupd_req high, so the request is on the
// pins 1 to 31 cycles after the controller update's. A case whose request
// rises after the update has ended fails.
class tdmc_test_phyupd_in_ctrlupd extends tdmc_scenario;

  localparam int LAST_DELAY = 30;

  // Full-line requests per port at offer/256 a cycle, four ports
  localparam int OFFER      = 19;

  tdmc_dfi_hold_monitor holds;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.zq_interval = 1;
    cfg.ctrlupd_en  = 1'b1;
    cfg.ctrlupd_min = 8;
    cfg.ctrlupd_max = 100;
    cfg.phyupd_resp = 64;
    drain_limit     = 40000;
  endfunction

  // Acknowledge bound, in cycles after the request reaches the pins. A
  // request seen while a controller update runs is acknowledged once
  // dfi_ctrlupd_ack is low after that request's fall. The update holds its
  // request at most MAX' cycles, the PHY drops its acknowledge within 16
  // cycles after, and the acknowledge of the PHY update then follows within
  // PHYUPD_RESP cycles of the idle bus plus the four cycles of the
  // controller's pipeline. The monitor checks the part after the update for
  // every request; this bound is the PHY's own time-out.
  function int ack_bound();
    int max_hold = cfg.ctrlupd_max > cfg.ctrlupd_min ? cfg.ctrlupd_max : cfg.ctrlupd_min;
    return max_hold + 16 + 1 + cfg.phyupd_resp + 4;
  endfunction

  virtual task body();
    int ack_late = 0;

    // DFI errors are collected and the run goes on, so that every case is
    // reported; their count still fails the run
    env.phy.report_as_error    = 1'b0;
    env.phy.ctrlupd_ack_delay  = 2;
    env.phy.ctrlupd_busy       = -1;
    env.phy.handshake_timeout  = 8 * 1024;
    holds = new(env.phy, cfg.phyupd_resp);

    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        offer_paced(port, OFFER, 60, (longint'(port) / 2) << 28, 1 << 16);
      join_none
    end

    for (int delay = 0; delay <= LAST_DELAY; delay++) begin
      int first_violation = holds.violations.size();
      int latency;
      int hold = int'(rng.range(8, 40));
      env.phy.phyupd_after_ctrlupd(delay, int'(rng.below(4)), hold, latency);
      $display("delay %0d: dfi_ctrlupd_req up in cycle %0d, down in %0d, dfi_ctrlupd_ack low from %0d; dfi_phyupd_req up in %0d (%0d after), dfi_phyupd_ack in %0d (%0d cycles after %s), request down in %0d; %0d violations",
               delay, holds.ctrlupd_rise, holds.ctrlupd_fall, holds.ctrlupd_end, holds.phyupd_rise,
               holds.phyupd_rise - holds.ctrlupd_rise, holds.phyupd_ack, holds.phyupd_latency, holds.phyupd_from,
               holds.phyupd_fall, holds.violations.size() - first_violation);
      check(latency != -2, $sformatf("delay %0d: no controller update within %0d cycles", delay,
                                     env.phy.handshake_timeout));
      check(latency == -2 || holds.phyupd_in_ctrlupd,
            $sformatf("delay %0d: dfi_phyupd_req rose in cycle %0d with no controller update on the pins", delay,
                      holds.phyupd_rise));
      check(latency != -1, $sformatf("delay %0d: dfi_phyupd_req up in cycle %0d, no dfi_phyupd_ack within %0d cycles",
                                     delay, env.phy.phyupd_req_cycle, env.phy.handshake_timeout));
      if (latency > ack_bound()) ack_late++;
      check(latency <= ack_bound(), $sformatf("delay %0d: dfi_phyupd_ack %0d cycles after the request, bound %0d",
                                              delay, latency, ack_bound()));
    end

    env.wait_cycles(2000);
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(1500);

    $display("handshakes: %0d controller updates, %0d PHY updates, worst PHY update acknowledge %0d cycles after its start point, %0d beyond the bound",
             holds.ctrlupd_count, holds.phyupd_count, holds.phyupd_worst, ack_late);
    $display("DFI hold violations: %0d, DFI errors: %0d", holds.violations.size(), env.phy.error_count);
    foreach (holds.violations[i]) if (i < 20) fail(holds.violations[i]);
    check(holds.violations.size() <= 20, $sformatf("%0d further DFI hold violations", holds.violations.size() - 20));
    check(holds.zqcs_unserved(env.phy.cycle - 1500) == 0,
          $sformatf("%0d ZQCS not followed by a controller update", holds.zqcs_unserved(env.phy.cycle - 1500)));
    check(env.dram.count_of("tREFI") == 0, "a refresh deadline passed");
  endtask

endclass
