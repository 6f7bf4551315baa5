// ============================================================================
// tdmc_test_age_thresh_toggle.sv : AGE_THRESH rewritten under traffic and refresh
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_age_thresh_toggle extends tdmc_scenario;

  int rounds     = 200;
  int low_thresh = 1;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // The short timing set refreshes often, so many writes land in a block
  virtual function void configure();
    int value;
    cfg.set_short();
    cfg.derive_dfi();
    if ($value$plusargs("ROUNDS=%d", value)) rounds = value;
    if ($value$plusargs("LOW_THRESH=%d", value)) low_thresh = value;
  endfunction

  virtual task body();
    tdmc_sched_stats stats = tdmc_sched_stats::get();
    longint          low_cycles = 0;
    longint          high_cycles = 0;
    longint          low_urgent = 0;
    longint          high_urgent = 0;
    longint          start;
    longint          urgent_start;
    real             low_rate;
    real             high_rate;

    check(stats.bound, "scheduler monitor not bound");
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 24, longint'(port) * 64 * 1024, 1 << 20, 60, 4099);
      join_none
    end
    env.wait_cycles(1000);

    // Alternate thresholds
    for (int n = 0; n < rounds; n++) begin
      start        = env.cycle();
      urgent_start = stats.urgent_cycles;
      env.wait_cycles(int'(rng.range(200, 600)));
      write_reg(REG_SCHED_AGE, {4'd0, 12'(cfg.escal_time), 4'd0, 12'(low_thresh)});
      high_cycles += env.cycle() - start;
      high_urgent += stats.urgent_cycles - urgent_start;

      start        = env.cycle();
      urgent_start = stats.urgent_cycles;
      env.wait_cycles(int'(rng.range(20, 200)));
      write_reg(REG_SCHED_AGE, {4'd0, 12'(cfg.escal_time), 4'd0, 12'(cfg.age_thresh)});
      low_cycles  += env.cycle() - start;
      low_urgent  += stats.urgent_cycles - urgent_start;
    end
    stop_traffic = 1'b1;
    drain();

    // Urgent entries per cycle under each threshold
    low_rate  = real'(low_urgent) / real'(low_cycles);
    high_rate = real'(high_urgent) / real'(high_cycles);
    $display("%0d rounds: %0.2f urgent entries a cycle at AGE_THRESH %0d, %0.2f at AGE_THRESH %0d", rounds,
             low_rate, low_thresh, high_rate, cfg.age_thresh);
    check(low_rate > high_rate, $sformatf("AGE_THRESH %0d gave no more urgent entries than AGE_THRESH %0d",
                                          low_thresh, cfg.age_thresh));
  endtask

endclass
