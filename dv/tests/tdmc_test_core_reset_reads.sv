// ============================================================================
// tdmc_test_core_reset_reads.sv : core resets of every length with reads in flight
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Controller cycle of the latest read CAS on the DFI
class tdmc_read_cas_trace extends tdmc_dram_observer;

  tdmc_tb_env env;
  longint     last_read;

  function new(tdmc_tb_env tb_env);
    super.new();
    env       = tb_env;
    last_read = -1;
    env.dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.kind inside {DRAM_RD, DRAM_RDA}) last_read = env.cycle();
  endfunction

  function bit read_since(longint cycle);
    return last_read >= cycle;
  endfunction

endclass

// Reads answered on the ports, and those dropped by a core reset
class tdmc_read_tally extends tdmc_axi_callback;

  int answered;
  int dropped;

  function new(tdmc_tb_env env);
    super.new();
    foreach (env.axi[p]) env.axi[p].callbacks.push_back(this);
  endfunction

  virtual function void completed(tdmc_axi_txn txn);
    if (txn.kind != AXI_READ) return;
    if (txn.aborted) dropped++;
    else answered++;
  endfunction

endclass

class tdmc_test_core_reset_reads extends tdmc_scenario;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // The PHY returns read data 12 nCK after the enable by default and 48 nCK
  // (tphy_rdlat) at the most, so each reset length is run at both
  localparam int     SHORTEST     = 1;
  localparam int     LONGEST      = 40;
  localparam int     LATENCIES[2] = '{12, 48};
  localparam longint LOAD_BASE    = 'h50_0000;
  localparam longint LOAD_LINES   = 512;
  localparam longint CHECK_BASE   = 'h100_0000;
  localparam longint CHECK_LINES  = 256;
  localparam int     CHECK_PAIRS  = 48;

  tdmc_read_cas_trace trace;
  tdmc_read_tally     tally;
  int                 shortest;
  int                 longest;
  int                 latency_choice;
  int                 checked_after;
  int                 held_phases;

  // Mismatches are charged to the latest reset until the next one
  int                 last_index = -1;
  string              last_label;
  int                 last_mismatches;
  string              failing[$];

  function new(tdmc_tb_env env);
    super.new(env);
    trace = new(env);
    tally = new(env);
  endfunction

  // +FIRST_RESET and +LAST_RESET narrow the lengths, +RD_LATENCY=<nCK> runs
  // one PHY latency only and +TRACE_RETURNS prints the PHY's read data
  virtual function void configure();
    int value;
    backpressure(90, 5);
    shortest       = SHORTEST;
    longest        = LONGEST;
    latency_choice = -1;
    if ($value$plusargs("FIRST_RESET=%d", value)) shortest = value;
    if ($value$plusargs("LAST_RESET=%d", value)) longest = value;
    if ($value$plusargs("RD_LATENCY=%d", value)) latency_choice = value;
    env.phy.trace_returns        = $test$plusargs("TRACE_RETURNS");
    env.phy.returns_across_reset = 1'b1;
    env.phy.rd_latency           = latency_choice > 0 ? latency_choice : LATENCIES[0];
  endfunction

  // ==========================================================================
  // Reset with reads on the DFI
  // ==========================================================================
  // Returns 0 when no read CAS came within the limit
  task reset_under_reads(int length, int index, output bit applied);
    longint start  = env.cycle();
    int     delay  = int'(rng.below(6));
    int     bursts;
    int     aborted_before = tally.dropped;
    longint held_before    = env.phy.stale_phases;
    longint release_cycle;

    applied = 1'b0;
    while (!(trace.read_since(env.cycle() - 1) && env.phy.reads_pending() != 0)) begin
      if (env.cycle() - start > 20000) begin
        fail($sformatf("reset %0d: no read CAS on the DFI within 20000 cycles", index));
        return;
      end
      env.wait_cycles(1);
    end

    // The reset lands delay + 1 cycles after the read CAS was seen
    env.wait_cycles(delay);
    bursts = env.phy.reads_pending();
    $display("[%0t] reset %0d: %0d cycles at rd_latency %0d nCK, %0d read bursts at the PHY", $time, index,
             length, env.phy.rd_latency, bursts);
    env.core_reset(length);
    model.core_reset();
    release_cycle = env.cycle();
    applied       = 1'b1;

    // Bursts held by the PHY are all back within 16 cycles of the release
    env.wait_cycles(16);
    held_phases += int'(env.phy.stale_phases - held_before);
    $display("reset %0d: released at cycle %0d, %0d reads dropped, %0d phases returned after the release",
             index, release_cycle, tally.dropped - aborted_before, env.phy.stale_phases - held_before);
  endtask

  function void close_window();
    int count = model.mismatches - last_mismatches;
    if (last_index < 0 || count == 0) return;
    failing.push_back(last_label);
    fail($sformatf("%0d scoreboard mismatches after reset %0d (%s)", count, last_index, last_label));
  endfunction

  function void open_window(int index, int length, int latency);
    last_index      = index;
    last_label      = $sformatf("%0d cycles at rd_latency %0d nCK", length, latency);
    last_mismatches = model.mismatches;
  endfunction

  // ==========================================================================
  // Read after write
  // ==========================================================================
  // Full lines written from one port and read at once from another, then
  // read back once every write has completed. The lines are fresh for each
  // reset, so a read can only return the fill or one of the writes.
  task read_after_write(longint base);
    tdmc_axi_txn writes[$];
    tdmc_axi_txn reads[$];

    for (int n = 0; n < CHECK_PAIRS; n++) begin
      longint addr   = base + longint'(rng.below(32'(CHECK_LINES / 2))) * 128;
      int     len    = 2 * int'(rng.range(1, 2)) - 1;
      int     writer = int'(rng.below(PORTS));
      int     reader = (writer + int'(rng.range(1, PORTS - 1))) % PORTS;
      writes.push_back(write(writer, addr, len, 5, AXI_INCR, int'(rng.below(4))));
      reads.push_back(read(reader, addr, len, 5, AXI_INCR, int'(rng.below(4))));
      if (rng.percent(30)) env.wait_cycles(int'(rng.range(1, 20)));
    end
    drain();

    // Read back
    foreach (writes[i])
      reads.push_back(read(int'(rng.below(PORTS)), longint'(writes[i].addr), int'(writes[i].len), 5, AXI_INCR,
                           int'(rng.below(4))));
    drain();

    foreach (reads[i]) begin
      check(reads[i].done && !reads[i].aborted, $sformatf("%s after a core reset did not complete",
                                                          reads[i].sprint()));
      if (reads[i].done && !reads[i].aborted) checked_after++;
    end
  endtask

  // ==========================================================================
  // Body
  // ==========================================================================
  virtual task body();
    int  index = 0;
    int  latencies[$];
    bit  applied;
    bit  done;

    if (latency_choice > 0) latencies.push_back(latency_choice);
    else foreach (LATENCIES[k]) latencies.push_back(LATENCIES[k]);

    for (int length = shortest; length <= longest; length++) begin
      foreach (latencies[k]) begin
        // Mixed traffic with partial writes, whose merge reads are read CAS too.
        // Each reset gets its own lines, because a merge that reads wrong
        // data writes it back and would charge it to later resets.
        longint load_base = LOAD_BASE + longint'(index) * LOAD_LINES * 64;
        env.phy.rd_latency = latencies[k];
        random_traffic(200, 4'hF, load_base, LOAD_LINES, 60, 1'b1, 1'b1);
        env.wait_cycles(int'(rng.range(50, 300)));
        close_window();
        reset_under_reads(length, index, applied);
        if (!applied) return;
        open_window(index, length, latencies[k]);

        // Requests not yet presented wait for the new initialization.
        // Firmware waits a few pclk, because an APB access that close to a
        // short reset may still end with PSLVERR.
        env.wait_pclk(8);
        fw.program_all();
        fw.run_init(400000, done);
        check(done, $sformatf("initialization after reset %0d (%0d cycles) did not complete", index, length));
        if (!done) return;

        read_after_write(CHECK_BASE + longint'(index) * CHECK_LINES * 64);
        random_traffic(60, 4'hF, load_base, LOAD_LINES, 60, 1'b1, 1'b1);
        drain();
        index++;
      end
    end

    close_window();
    foreach (failing[i]) $display("mismatches after the reset of %s", failing[i]);

    // Resets of a few cycles must have let held read data reach the core
    if (shortest <= 4)
      check(held_phases != 0, "no read data reached the controller after a core reset ended");
    $display("core resets of %0d to %0d cycles: %0d resets, %0d reads checked after them,", shortest, longest,
             index, checked_after);
    $display("  %0d reads answered in all, %0d dropped, %0d phases returned after a release", tally.answered,
             tally.dropped, held_phases);
  endtask

endclass
