// ============================================================================
// tdmc_test_perf_latency.sv : worst top-class read under load against its unloaded mean
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_perf_latency extends tdmc_latency_scenario;

  localparam longint FLOOD_WINDOW = 32000;
  localparam longint CHAIN_WINDOW = 24000;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
    for (int p = 1; p < PORTS; p++) cfg.rate_guar[p] = GUARANTEED;
  endfunction

  virtual task latency(bit gb16);
    bit          done;
    string       label    = gb16 ? "16 Gb" : "8 Gb";
    longint      capacity = cfg.capacity_lines();
    real         unloaded [PORTS];
    real         bound;
    longint      worst;
    int          samples;
    tdmc_axi_txn txn;

    // Unloaded means, refresh off
    start_timing_set(gb16, done);
    if (!done) return;
    unloaded_mean(3, TOP_QOS, SAMPLES, unloaded[3]);
    unloaded_mean(0, TOP_QOS, SAMPLES, unloaded[0]);
    $display("latency %s unloaded mean: port 3 %0.1f cycles, port 0 %0.1f cycles", label, unloaded[3],
             unloaded[0]);
    enable_refresh();

    // Port 3 against port 0's flood and ports 1 and 2 at their guaranteed rates
    stop_traffic = 1'b0;
    fork
      flood_bank_group(0);
      offer_paced(1, GUARANTEED, 70, 0, capacity);
      offer_paced(2, GUARANTEED, 70, 0, capacity);
    join_none
    env.wait_cycles(2000);
    slots.start_window(FLOOD_WINDOW);
    worst   = 0;
    samples = 0;
    while (env.cycle() < slots.window_end) begin
      txn = read_line_qos(3, longint'(rng.below(32'(capacity))) * 64, TOP_QOS);
      wait_txn(txn);
      if (txn.done && !txn.aborted) begin
        samples++;
        if (read_latency(txn) > worst) worst = read_latency(txn);
      end
      env.wait_cycles(int'(rng.range(0, 100)));
    end
    slots.finish_window();
    check(slots.report($sformatf("perf_latency %s flood", label)), "lost CAS slots do not add up to the window");
    bound = latency_bound(unloaded[3]);
    $display("latency %s under flood: port 3 worst %0d cycles over %0d reads, bound %0.1f", label, worst,
             samples, bound);
    check(real'(worst) <= bound, $sformatf("%s: worst top-class read %0d cycles under the flood, bound %0.1f",
                                           label, worst, bound));
    stop_traffic = 1'b1;
    drain();

    // Port 0 reads the line it has just written on rank 0 while ports 1 to 3
    // load rank 1
    stop_traffic = 1'b0;
    fork
      keep_busy(1, 32, longint'(1) << 34, 1 << 20, 70, 97);
      keep_busy(2, 32, (longint'(1) << 34) + (longint'(1) << 27), 1 << 20, 70, 89);
      keep_busy(3, 32, (longint'(1) << 34) + (longint'(1) << 28), 1 << 20, 70, 83);
    join_none
    env.wait_cycles(2000);
    slots.start_window(CHAIN_WINDOW);
    worst   = 0;
    samples = 0;
    while (env.cycle() < slots.window_end) begin
      longint addr = longint'(rng.below(32'(capacity / 2))) * 64;
      void'(write_line_qos(0, addr, TOP_QOS));
      txn = read_line_qos(0, addr, TOP_QOS);
      wait_txn(txn);
      if (txn.done && !txn.aborted) begin
        samples++;
        if (read_latency(txn) > worst) worst = read_latency(txn);
      end
      env.wait_cycles(int'(rng.range(20, 200)));
    end
    slots.finish_window();
    check(slots.report($sformatf("perf_latency %s read after write", label)),
          "lost CAS slots do not add up to the window");
    bound = latency_bound(unloaded[0]);
    $display("latency %s read after own write on rank 0: port 0 worst %0d cycles over %0d reads, bound %0.1f",
             label, worst, samples, bound);
    check(real'(worst) <= bound, $sformatf("%s: worst top-class read after write %0d cycles, bound %0.1f",
                                           label, worst, bound));
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(4000);
  endtask

endclass
