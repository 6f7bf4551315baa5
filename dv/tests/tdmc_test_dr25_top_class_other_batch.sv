// ============================================================================
// tdmc_test_dr25_top_class_other_batch.sv : top-class reads outside the current and next batch
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr25_top_class_other_batch extends tdmc_latency_scenario;

  localparam longint WINDOW  = 24000;
  localparam int     LATENCY = 3;

  longint rank1_base;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
    for (int p = 0; p < LATENCY; p++) cfg.rate_guar[p] = GUARANTEED;
  endfunction

  virtual task latency(bit gb16);
    bit    done;
    string label = gb16 ? "16 Gb" : "8 Gb";
    real   unloaded;

    start_timing_set(gb16, done);
    if (!done) return;
    unloaded_mean(LATENCY, TOP_QOS, SAMPLES, unloaded);
    $display("latency %s unloaded mean: port %0d %0.1f cycles", label, LATENCY, unloaded);
    enable_refresh();
    rank1_base = longint'(1) << 34;

    // Ports 0 to 2 read and write rank 1 only, so the batches alternate
    // between reads and writes of rank 1. Port 3 keeps writes of rank 1
    // queued behind its top-class reads of rank 0.
    stop_traffic = 1'b0;
    fork
      keep_busy(0, 32, rank1_base, 1 << 20, 50, 97);
      keep_busy(1, 32, rank1_base + (longint'(1) << 27), 1 << 20, 50, 89);
      keep_busy(2, 32, rank1_base + (longint'(1) << 28), 1 << 20, 50, 83);
      matching_writes(rank1_base + (longint'(1) << 29));
    join_none
    measure($sformatf("%s read rank 0 against rank 1", label), 0, unloaded);
    stop_traffic = 1'b1;
    drain();

    // Every port writes both ranks, so no read batch is current or next
    stop_traffic = 1'b0;
    for (int p = 0; p <= LATENCY; p++) begin
      automatic int port = p;
      fork
        random_writes(port, port == LATENCY ? 8 : 32);
      join_none
    end
    measure($sformatf("%s read against writes", label), -1, unloaded);
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(4000);
  endtask

  // Port 3's own writes of rank 1, which match a batch better than its reads
  task matching_writes(longint base);
    longint next = 0;
    while (!stop_traffic) begin
      if (env.axi[LATENCY].outstanding() < 8) begin
        void'(write(LATENCY, base + (next % 4096) * 64, 1, 5, AXI_INCR, 1));
        next++;
      end else env.wait_cycles(1);
    end
  endtask

  task random_writes(int port, int limit);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < limit)
        void'(write(port, longint'(rng.below(32'(cfg.capacity_lines()))) * 64, 1, 5, AXI_INCR, 1));
      else env.wait_cycles(1);
    end
  endtask

  // Top-class reads of port 3, one at a time, on the given rank or on either
  task measure(string label, int rank, real unloaded);
    longint      worst   = 0;
    int          samples = 0;
    real         bound   = latency_bound(unloaded);
    tdmc_axi_txn txn;
    env.wait_cycles(2000);
    slots.start_window(WINDOW);
    while (env.cycle() < slots.window_end) begin
      int     target = rank >= 0 ? rank : int'(rng.below(2));
      longint addr   = addr_at(target, int'(rng.below(4)), int'(rng.below(4)), int'(rng.below(1 << 16)),
                               int'(rng.below(128)));
      txn = read_line_qos(LATENCY, addr, TOP_QOS);
      wait_txn(txn);
      if (txn.done && !txn.aborted) begin
        samples++;
        if (read_latency(txn) > worst) worst = read_latency(txn);
      end
      env.wait_cycles(int'(rng.range(0, 100)));
    end
    slots.finish_window();
    check(slots.report($sformatf("dr25 %s", label)), "lost CAS slots do not add up to the window");
    $display("latency %s: port %0d worst %0d cycles over %0d reads, bound %0.1f", label, LATENCY, worst, samples,
             bound);
    check(samples != 0, $sformatf("%s: no top-class read completed", label));
    check(real'(worst) <= bound, $sformatf("%s: worst top-class read %0d cycles, bound %0.1f", label, worst,
                                           bound));
  endtask

endclass
