// ============================================================================
// tdmc_test_refresh_row_conflict.sv : top-class row conflict against a forced refresh
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Cycle of the first ACT to one row of one bank after arming
class tdmc_row_open_watch extends tdmc_dram_observer;

  int     rank;
  int     bg;
  int     ba;
  int     row;
  bit     armed;
  bit     seen;
  longint nck;
  longint last_ref = -1;

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
  endfunction

  function void watch(int watch_rank, int watch_bg, int watch_ba, int watch_row);
    rank  = watch_rank;
    bg    = watch_bg;
    ba    = watch_ba;
    row   = watch_row;
    armed = 1'b1;
    seen  = 1'b0;
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.kind == DRAM_REF && cmd.rank == 0) last_ref = longint'(cmd.nck);
    if (!armed || cmd.kind != DRAM_ACT || cmd.rank != rank || cmd.bg != bg || cmd.ba != ba || cmd.row != row)
      return;
    seen  = 1'b1;
    armed = 1'b0;
    nck   = longint'(cmd.nck);
  endfunction

endclass

class tdmc_test_refresh_row_conflict extends tdmc_scenario;

  // QoS 15 maps to class 3 under the reset QOS_MAP
  localparam bit [3:0] TOP_QOS  = 4'hF;
  localparam int       OFFSET_COUNT = 14;
  localparam int       SAMPLES      = 2 * OFFSET_COUNT;
  localparam int       UNLOADED     = 40;

  // Arrival of the top-class read relative to the refresh tick at which
  // rank 0 owes POSTPONE_MAX refreshes, in cycles. The REF follows the tick
  // by about 20 cycles under this load, and a row opened later than about
  // 8 cycles after the tick waits for the REF itself, so the offsets put the
  // read's PRE and ACT across the start of the block.
  localparam int OFFSETS[OFFSET_COUNT] = '{-12, -9, -7, -5, -4, -3, -2, -1, 0, 1, 2, 3, 5, 7};

  tdmc_refresh_monitor refresh;
  tdmc_row_open_watch  opened;
  longint              worst [2];
  real                 bounds [2];

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
    opened  = new(env.dram);
  endfunction

  // A rank that owes one refresh has its forced-refresh window open, so a
  // busy rank gets a forced REF at every tick
  virtual function void configure();
    cfg.postpone_max = 1;
  endfunction

  virtual task run();
    configure();
    conflict(1'b0);
    next_timing_set();
    conflict(1'b1);
    $display("refresh_row_conflict: worst top-class read 8 Gb %0d cycles (bound %0.1f), 16 Gb %0d cycles (bound %0.1f)",
             worst[0], bounds[0], worst[1], bounds[1]);
    finish_checks();
  endtask

  virtual task body();
  endtask

  // Random lines of rank 0 outside bank group 0, so that the rank stays busy
  // and its refreshes are forced while bank group 0 is left to the samples
  task background(int port);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < 8) begin
        longint addr = addr_at(0, int'(rng.range(1, 3)), int'(rng.below(4)), int'(rng.below(1 << 17)),
                               int'(rng.below(128)));
        if (rng.percent(70)) void'(read(port, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
        else void'(write(port, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
      end
      env.wait_cycles(int'(rng.range(2, 6)));
    end
  endtask

  // First tick after cycle at which rank 0's count of ticks grows
  function longint next_tick(longint cycle);
    longint first = refresh.origin[0] + refresh.period - 1;
    if (cycle < first) return first;
    return first + ((cycle - first) / refresh.period + 1) * refresh.period;
  endfunction

  task conflict(bit gb16);
    bit          done;
    string       label = gb16 ? "16 Gb" : "8 Gb";
    real         unloaded;
    int          worst_offset = 0;
    int          samples      = 0;
    tdmc_axi_txn txn;

    // Unloaded mean, refresh off
    cfg.ref_en = 1'b0;
    bring_up_ddr4_3200(gb16, done);
    if (!done) return;
    unloaded_mean(3, TOP_QOS, UNLOADED, unloaded);
    bounds[gb16] = latency_bound(unloaded);
    enable_refresh();
    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    $display("row conflict %s: unloaded mean %0.1f cycles, bound %0.1f", label, unloaded, bounds[gb16]);

    stop_traffic = 1'b0;
    fork
      background(0);
      keep_busy(1, 16, longint'(1) << 34, 1 << 16, 70);
    join_none
    env.wait_cycles(4 * cfg.timing.t_refi / 4);

    // Port 2 opens a row of a bank of bank group 0 just ahead of the tick, by
    // a read or by a write that also holds the bank's PRE for tWR, and the
    // top-class read of port 3 follows to another row of that bank
    worst[gb16] = 0;
    for (int n = 0; n < SAMPLES; n++) begin
      int     ba      = n % 4;
      int     row_a   = int'(rng.below(1 << 16));
      int     row_b   = row_a + 1 + int'(rng.below(1000));
      bit     opener_write = n >= OFFSET_COUNT;
      longint tick    = next_tick(longint'(env.phy.cycle) + 200);
      longint arrival = tick + longint'(OFFSETS[n % OFFSET_COUNT]);
      longint opener  = addr_at(0, 0, ba, row_a, int'(rng.below(128)));
      longint latency;
      while (longint'(env.phy.cycle) < arrival - 14) env.wait_cycles(1);
      opened.watch(0, 0, ba, row_a);
      if (opener_write) void'(write(2, opener, 1));
      else void'(read(2, opener, 1));
      while (!opened.seen && longint'(env.phy.cycle) < arrival + 2000) env.wait_cycles(1);
      check(opened.seen, $sformatf("%s: the row of port 2 was not opened", label));
      txn = read_line_qos(3, addr_at(0, 0, ba, row_b, int'(rng.below(128))), TOP_QOS);
      wait_txn(txn);
      if (!txn.done || txn.aborted) continue;
      latency = read_latency(txn);
      samples++;
      $display("row conflict %s: read %0d cycles from the tick, ACT of the %0s %0d, REF %0d, latency %0d",
               label, txn.t_addr_done - tick, opener_write ? "write" : "read", opened.nck / 4 - tick,
               opened.last_ref / 4 - tick, latency);
      if (latency > worst[gb16]) begin
        worst[gb16]  = latency;
        worst_offset = OFFSETS[n % OFFSET_COUNT];
      end
    end
    stop_traffic = 1'b1;
    drain();

    $display("row conflict %s: worst %0d cycles over %0d reads (offset %0d), bound %0.1f", label, worst[gb16],
             samples, worst_offset, bounds[gb16]);
    check(samples == SAMPLES, $sformatf("%s: %0d of %0d samples completed", label, samples, SAMPLES));
    check(real'(worst[gb16]) <= bounds[gb16],
          $sformatf("%s: worst top-class read %0d cycles against a forced refresh, bound %0.1f", label,
                    worst[gb16], bounds[gb16]));
    check(env.dram.count(0, DRAM_REF) != 0, $sformatf("%s: rank 0 was never refreshed", label));
    env.wait_cycles(4000);
  endtask

endclass
