// ============================================================================
// tdmc_test_rc5_refresh_latency_bound.sv : top-class read latency across forced refreshes
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Cycles of the REFs and ZQCS of rank 0
class tdmc_rank0_maintenance extends tdmc_dram_observer;

  tdmc_tb_env env;
  longint     refs[$];
  longint     zqcs[$];

  function new(tdmc_tb_env env);
    super.new();
    this.env = env;
    env.dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.rank != 0) return;
    if (cmd.kind == DRAM_REF) refs.push_back(env.cycle());
    if (cmd.kind == DRAM_ZQCS) zqcs.push_back(env.cycle());
  endfunction

  function string between(longint first, longint last);
    string text = "";
    foreach (refs[i]) if (refs[i] >= first && refs[i] <= last) text = {text, $sformatf(" REF %0d", refs[i])};
    foreach (zqcs[i]) if (zqcs[i] >= first && zqcs[i] <= last) text = {text, $sformatf(" ZQCS %0d", zqcs[i])};
    return text == "" ? " none" : text;
  endfunction

endclass

class tdmc_test_rc5_refresh_latency_bound extends tdmc_scenario;

  // QoS 15 maps to class 3 under the reset QOS_MAP
  localparam bit [3:0] TOP_QOS = 4'hF;

  bit                    gb16;
  int                    postpone_max = 1;
  int                    zq_interval  = 0;
  tdmc_refresh_monitor   refresh;
  tdmc_rank0_maintenance maintenance;

  // +DENSITY=16 selects the 16 Gb timing set. +POSTPONE_MAX=<n> and
  // +ZQ_INTERVAL=<n> replace the single postponed refresh and the reset ZQ
  // interval, which puts no ZQCS in the run.
  function new(tdmc_tb_env env);
    int value;
    super.new(env);
    refresh     = new(env.dram);
    maintenance = new(env);
    gb16 = $value$plusargs("DENSITY=%d", value) && value == 16;
    if ($value$plusargs("POSTPONE_MAX=%d", value)) postpone_max = value;
    if ($value$plusargs("ZQ_INTERVAL=%d", value)) zq_interval = value;
  endfunction

  virtual function void configure();
    cfg.set_ddr4_3200(gb16);
    cfg.def_class[3] = 3;
    cfg.postpone_max = postpone_max;
    cfg.ref_en       = 1'b0;
    if (zq_interval != 0) cfg.zq_interval = zq_interval;
  endfunction

  virtual task body();
    real    unloaded;
    real    bound;
    longint zqcs_before;
    int     samples_wanted = 150;
    int     samples        = 0;
    int     at_limit       = 0;
    int     over_bound     = 0;
    longint worst          = 0;
    int     worst_owed     = 0;
    longint worst_addr     = 0;
    longint worst_start    = 0;
    longint worst_end      = 0;

    // Unloaded mean with refresh off, then the same port under forced refreshes
    unloaded_mean(3, 4'd0, 40, unloaded);
    bound = latency_bound(unloaded);
    enable_refresh();
    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    zqcs_before = env.dram.count(0, DRAM_ZQCS);

    // With more than one refresh to postpone, port 1 loads rank 1 and port 2
    // keeps a top-class read stream on rank 0, so that rank 0 postpones its
    // refreshes and defers its ZQCS. Without the stream rank 0 owed no
    // refresh at any of its REFs, whether rank 1 was idle or loaded.
    stop_traffic = 1'b0;
    if (postpone_max > 1) begin
      samples_wanted = 400;
      fork
        keep_busy(0, 32, 'h0, 1 << 16, 20, 2053);
        keep_busy(1, 16, (longint'(1) << 34) + 'h100_0000, 1 << 12, 70);
        offer_paced(2, 32, 100, 0, 1 << 20, TOP_QOS);
      join_none
    end else begin
      fork
        keep_busy(0, 32, 'h0, 1 << 16, 20, 2053);
        keep_busy(1, 16, 'h100_0000, 1 << 12, 70);
        keep_busy(2, 16, 'h1000_0000, 1 << 12, 70);
      join_none
    end

    // Top-class samples on port 3
    repeat (samples_wanted) begin
      tdmc_axi_txn txn = read(3, longint'(rng.below(1 << 20)) * 64, 0);
      int          owed = refresh.owed(0, longint'(env.phy.cycle));
      if (owed >= postpone_max) at_limit++;
      wait_txn(txn);
      if (txn.done) begin
        samples++;
        if (real'(read_latency(txn)) > bound) over_bound++;
        if (read_latency(txn) > worst) begin
          worst       = read_latency(txn);
          worst_owed  = owed;
          worst_addr  = longint'(txn.addr);
          worst_start = txn.t_addr_done;
          worst_end   = txn.t_done;
        end
      end
      env.wait_cycles(int'(rng.range(40, 160)));
    end
    stop_traffic = 1'b1;

    $display("top-class reads under forced refresh at %0s: %0d samples, worst %0d cycles, unloaded %0.1f, bound %0.1f",
             gb16 ? "16 Gb" : "8 Gb", samples, worst, unloaded, bound);
    $display("rank 0: POSTPONE_MAX %0d, most refreshes owed at a REF %0d, %0d reads issued with POSTPONE_MAX owed, %0d ZQCS",
             postpone_max, refresh.most_owed[0], at_limit, env.dram.count(0, DRAM_ZQCS) - zqcs_before);
    $display("worst top-class read 0x%0h: AR at cycle %0d, %0d refreshes of rank 0 owed at its issue, done at cycle %0d, %0d of %0d reads above the bound, rank 0 maintenance in between:%s",
             worst_addr, worst_start, worst_owed, worst_end, over_bound, samples,
             maintenance.between(worst_start, worst_end));
    check(real'(worst) <= bound, $sformatf("top-class read latency %0d above bound %0.1f", worst, bound));
    if (zq_interval != 0)
      check(env.dram.count(0, DRAM_ZQCS) != zqcs_before, "no ZQCS of rank 0 while the top-class reads ran");
    if (postpone_max > 1)
      check(at_limit != 0, $sformatf("no top-class read was issued while rank 0 owed %0d refreshes", postpone_max));
    drain();
  endtask

endclass
