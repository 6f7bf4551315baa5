// ============================================================================
// tdmc_test_age_thresh_in_block.sv : AGE_THRESH lowered while the ranks are blocked
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_age_thresh_in_block extends tdmc_scenario;

  int low_thresh  = 2;
  int hold_cycles = 400;
  int span        = 500;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int value;
    if ($value$plusargs("LOW_THRESH=%d", value)) low_thresh = value;
    if ($value$plusargs("UPD_HOLD=%d", value)) hold_cycles = value;
  endfunction

  virtual task body();
    tdmc_sched_stats stats = tdmc_sched_stats::get();
    int              latency;
    longint          urgent_start;
    longint          urgent_before;
    longint          urgent_after;

    check(stats.bound, "scheduler monitor not bound");
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 24, longint'(port) * 64 * 1024, 16384, 60, 97);
      join_none
    end
    env.wait_cycles(2000 - span);
    urgent_start = stats.urgent_cycles;
    env.wait_cycles(span);
    urgent_before = stats.urgent_cycles - urgent_start;

    // Threshold lowered inside the PHY update, where every rank is blocked
    fork
      env.phy.phyupd(0, hold_cycles, latency);
      begin
        while (!env.phy.phyupd_acked) env.wait_cycles(1);
        write_reg(REG_SCHED_AGE, {4'd0, 12'(cfg.escal_time), 4'd0, 12'(low_thresh)});
        $display("[%0t] AGE_THRESH %0d written in cycle %0d, PHY update acknowledged in cycle %0d", $time,
                 low_thresh, env.phy.cycle, env.phy.phyupd_ack_cycle);
        check(env.phy.cycle < env.phy.phyupd_ack_cycle + hold_cycles,
              "AGE_THRESH written after the PHY update");
      end
    join
    check(latency >= 0, "no dfi_phyupd_ack");

    // Urgency follows the lowered threshold once the update ends
    urgent_start = stats.urgent_cycles;
    env.wait_cycles(span);
    urgent_after = stats.urgent_cycles - urgent_start;
    $display("urgent entry cycles in %0d cycles: %0d at AGE_THRESH %0d, %0d at AGE_THRESH %0d", span,
             urgent_before, cfg.age_thresh, urgent_after, low_thresh);
    check(urgent_after > urgent_before,
          $sformatf("AGE_THRESH %0d did not raise the urgent entries (%0d against %0d)", low_thresh,
                    urgent_after, urgent_before));

    write_reg(REG_SCHED_AGE, {4'd0, 12'(cfg.escal_time), 4'd0, 12'(cfg.age_thresh)});
    stop_traffic = 1'b1;
    drain();
  endtask

endclass
