// ============================================================================
// tdmc_test_batch_stress.sv : random traffic against the rank batch rules
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// ============================================================================
// CAS runs and low-power entries from the DRAM trace
// ============================================================================
class tdmc_batch_trace extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;

  longint cas         [RANKS][2];
  longint rank_changes;
  longint turns;
  longint longest_run;
  longint run;
  int     last_rank;
  int     last_write;
  longint pde         [RANKS];
  longint sre         [RANKS];

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
    foreach (pde[r]) begin
      pde[r] = 0;
      sre[r] = 0;
    end
    clear();
  endfunction

  function void clear();
    foreach (cas[r, d]) cas[r][d] = 0;
    rank_changes = 0;
    turns        = 0;
    longest_run  = 0;
    run          = 0;
    last_rank    = -1;
    last_write   = -1;
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    int r = cmd.rank;
    int w;
    if (r < 0 || r >= RANKS) return;
    case (cmd.kind)
      DRAM_PDE: pde[r]++;
      DRAM_SRE: sre[r]++;
      DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA: begin
        w = (cmd.kind inside {DRAM_WR, DRAM_WRA}) ? 1 : 0;
        cas[r][w]++;
        if (r == last_rank && w == last_write) run++;
        else begin
          if (last_write >= 0 && w != last_write) turns++;
          else if (last_rank >= 0) rank_changes++;
          run = 1;
        end
        if (run > longest_run) longest_run = run;
        last_rank  = r;
        last_write = w;
      end
      default: ;
    endcase
  endfunction

  function string sprint();
    return $sformatf("CAS rank 0 %0d/%0d, rank 1 %0d/%0d (read/write), %0d rank changes, %0d turns, longest run %0d",
                     cas[0][0], cas[0][1], cas[1][0], cas[1][1], rank_changes, turns, longest_run);
  endfunction

endclass

// ============================================================================
// Completion time of every transaction
// ============================================================================
class tdmc_progress_watch extends tdmc_axi_callback;

  longint limit;
  longint worst;
  string  worst_text;
  string  errors [$];

  function new();
    super.new();
    limit = 0;
    worst = 0;
  endfunction

  virtual function void completed(tdmc_axi_txn txn);
    longint wait_cycles;
    if (txn.aborted || txn.t_addr_done < 0) return;
    wait_cycles = txn.t_done - txn.t_addr_done;
    if (wait_cycles > worst) begin
      worst      = wait_cycles;
      worst_text = txn.sprint();
    end
    if (limit > 0 && wait_cycles > limit && errors.size() < 10)
      errors.push_back($sformatf("%s took %0d cycles from its address handshake, limit %0d", txn.sprint(),
                                 wait_cycles, limit));
  endfunction

endclass

class tdmc_test_batch_stress extends tdmc_scenario;

  localparam int SETTINGS  = 7;
  localparam int HOT_LINES = 16;
  localparam int TOP_QOS   = 15;

  // Scheduler settings of each round: SCHED_BATCH extremes, then the
  // watermarks and the age threshold that make urgent entries common
  int rank_batch [SETTINGS] = '{32, 1, 0, 255, 1, 0, 255};
  int guar_floor [SETTINGS] = '{32, 0, 255, 1, 255, 0, 255};
  int min_batch  [SETTINGS] = '{16, 16, 16, 16, 4, 16, 1};
  int wm_high    [SETTINGS] = '{44, 44, 44, 44, 12, 44, 8};
  int wm_low     [SETTINGS] = '{4, 4, 4, 4, 2, 4, 1};
  int age_thresh [SETTINGS] = '{1024, 1024, 1024, 1024, 48, 64, 96};

  tdmc_batch_trace    trace;
  tdmc_progress_watch progress;
  bit                 gb16;
  int                 burst_rank;
  int                 issued;
  int                 raw_pairs;
  int                 raw_active;
  int                 top_class_issued;
  longint             written_hot[$];

  function new(tdmc_tb_env env);
    int density;
    super.new(env);
    trace    = new(env.dram);
    progress = new();
    foreach (env.axi[p]) env.axi[p].callbacks.push_back(progress);
    // +DENSITY=16 selects the 16 Gb timing set
    gb16 = $value$plusargs("DENSITY=%d", density) && density == 16;
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================
  virtual function void configure();
    cfg.set_dbi(1'b1, 1'b1);
    cfg.set_ddr4_3200(gb16);
    cfg.pd_en           = 1'b1;
    cfg.sr_en           = 1'b1;
    cfg.pd_idle         = 32;
    cfg.sr_idle         = 24;
    env.dram.random_fill = 1'b1;
    drain_limit         = 50000;
    backpressure(90, 5);
  endfunction

  task program_setting(int n);
    bit [31:0] value;
    cfg.min_batch  = min_batch[n];
    cfg.wm_high    = wm_high[n];
    cfg.wm_low     = wm_low[n];
    cfg.age_thresh = age_thresh[n];
    write_reg(REG_SCHED_WM, fw.bytes4(cfg.wr_idle_exit, cfg.min_batch, cfg.wm_low, cfg.wm_high));
    write_reg(REG_SCHED_AGE, {4'd0, 12'(cfg.escal_time), 4'd0, 12'(cfg.age_thresh)});
    write_reg(REG_SCHED_BATCH, {16'd0, 8'(guar_floor[n]), 8'(rank_batch[n])});
    read_reg(REG_SCHED_BATCH, value);
    check(value[15:0] == {8'(guar_floor[n]), 8'(rank_batch[n])},
          $sformatf("SCHED_BATCH reads 0x%08h after writing RANK_BATCH %0d, GUAR_FLOOR %0d", value,
                    rank_batch[n], guar_floor[n]));

    // A line that waits four age caps has missed its own by far, because a
    // transaction holds at most four lines
    progress.limit = 4 * age_cap();
    $display("setting %0d: RANK_BATCH %0d, GUAR_FLOOR %0d, MIN_BATCH %0d, WM %0d/%0d, AGE_THRESH %0d",
             n, rank_batch[n], guar_floor[n], min_batch[n], wm_high[n], wm_low[n], age_thresh[n]);
  endtask

  // ==========================================================================
  // Addresses
  // ==========================================================================
  // Each port streams over two rows of every bank of a rank, and the ports'
  // rows differ, so batches mix row hits with row changes
  function longint stream_addr(int port, int rank);
    return addr_at(rank, int'(rng.below(4)), int'(rng.below(4)), port * 2 + int'(rng.below(2)),
                   int'(rng.below(128)));
  endfunction

  // Hot lines sit at the same coordinates on both ranks
  function longint hot_addr(int rank, int index);
    return addr_at(rank, index % 4, (index / 4) % 2, 100 + index / 8, 3);
  endfunction

  function int pick_rank();
    return burst_rank >= 0 ? burst_rank : int'(rng.below(2));
  endfunction

  function int other_port(int port);
    return (port + 1 + int'(rng.below(3))) % PORTS;
  endfunction

  // Beats of a burst of up to four lines that stays inside its 4 KB page
  function int burst_len(longint addr);
    int lines = rng.percent(70) ? 1 : (rng.percent(50) ? 2 : 4);
    if (((addr >> 6) % 64) + longint'(lines) > 64) lines = 1;
    return 2 * lines - 1;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================
  function tdmc_axi_txn request(int port, longint addr, int read_percent, bit [3:0] qos);
    tdmc_axi_txn txn;
    int          kind = int'(rng.below(100));
    if (kind < read_percent) begin
      if (rng.percent(10)) begin
        int size = int'(rng.below(5));
        txn = env.axi[port].new_read(36'(addr + (longint'(rng.below(64)) & ~((longint'(1) << size) - 1))), 0,
                                     size, AXI_INCR, int'(rng.below(4)));
      end else txn = env.axi[port].new_read(36'(addr), burst_len(addr), 5, AXI_INCR, int'(rng.below(4)));
    end else if (rng.percent(20)) begin
      txn = env.axi[port].new_write(36'(addr), 1, 5, AXI_INCR, int'(rng.below(4)));
      fill_random(txn);
      foreach (txn.strb[i]) txn.strb[i] = 32'(rng.next32());
      if (txn.strb[0] == '1 && txn.strb[1] == '1) txn.strb[1][5] = 1'b0;
    end else begin
      txn = env.axi[port].new_write(36'(addr), burst_len(addr), 5, AXI_INCR, int'(rng.below(4)));
      fill_random(txn);
    end
    txn.qos = qos;
    env.axi[port].issue(txn);
    issued++;
    if (qos == 4'(TOP_QOS)) top_class_issued++;
    return txn;
  endfunction

  // One port's load: stream lines and hot lines of the burst's rank, or of
  // either rank outside bursts
  task port_traffic(int port, int limit, int read_percent);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < limit) begin
        int     rank = pick_rank();
        longint addr = rng.percent(15) ? hot_addr(rank, int'(rng.below(HOT_LINES))) : stream_addr(port, rank);
        void'(request(port, addr, read_percent, rng.percent(2) ? 4'(TOP_QOS) : 4'd0));
      end
      env.wait_cycles(int'(rng.below(3)));
    end
  endtask

  // Top-class requests arriving inside a batch, on the rank the burst leaves
  // idle when there is a burst
  task pressing_traffic();
    while (!stop_traffic) begin
      int     rank;
      int     port = int'(rng.below(PORTS));
      longint addr;
      env.wait_cycles(int'(rng.range(30, 200)));
      if (stop_traffic) break;
      rank = burst_rank >= 0 ? 1 - burst_rank : int'(rng.below(2));
      addr = rng.percent(40) ? hot_addr(rank, int'(rng.below(HOT_LINES))) : stream_addr(port, rank);
      void'(request(port, addr, 60, 4'(TOP_QOS)));
    end
  endtask

  // Same-line read after write, across ranks and directions. A write to a
  // hot line is followed at once by a read of the same line from another
  // port and by a write to the line's twin on the other rank, and once the
  // write has answered, by a read that must return its data.
  task raw_pair();
    int          index = int'(rng.below(HOT_LINES));
    int          rank  = int'(rng.below(2));
    int          port  = int'(rng.below(PORTS));
    longint      addr  = hot_addr(rank, index);
    bit [3:0]    qos   = rng.percent(25) ? 4'(TOP_QOS) : 4'd0;
    tdmc_axi_txn first;
    tdmc_axi_txn after;
    raw_active++;
    raw_pairs++;
    first = request(port, addr, 0, qos);
    void'(request(other_port(port), addr, 100, 4'd0));
    void'(request(other_port(port), hot_addr(1 - rank, index), 0, qos));
    written_hot.push_back(addr);
    wait_txn(first);
    after = request(other_port(port), addr, 100, qos);
    void'(request(port, hot_addr(1 - rank, index), 100, 4'd0));
    wait_txn(after);
    raw_active--;
  endtask

  task raw_traffic();
    while (!stop_traffic) begin
      env.wait_cycles(int'(rng.range(20, 120)));
      if (stop_traffic || raw_active >= 4) continue;
      fork
        raw_pair();
      join_none
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task start_load(int limit, int read_percent);
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        port_traffic(port, limit, read_percent);
      join_none
    end
    fork
      pressing_traffic();
      raw_traffic();
    join_none
  endtask

  task stop_load();
    stop_traffic = 1'b1;
    while (raw_active != 0) env.wait_cycles(1);
    drain();
  endtask

  // Both ranks at once, then each rank in turn while top-class requests go
  // to the other
  task traffic_round(int n);
    burst_rank = -1;
    trace.clear();
    start_load(12, 55);
    env.wait_cycles(1500);
    for (int b = 0; b < 4; b++) begin
      burst_rank = (b + n) % 2;
      env.wait_cycles(int'(rng.range(300, 700)));
    end
    burst_rank = -1;
    env.wait_cycles(500);
    stop_load();
    $display("setting %0d: %s", n, trace.sprint());
    for (int r = 0; r < 2; r++)
      for (int w = 0; w < 2; w++)
        check(trace.cas[r][w] != 0, $sformatf("setting %0d: no %s CAS on rank %0d", n, w != 0 ? "write" : "read", r));
    check(trace.rank_changes != 0 && trace.turns != 0,
          $sformatf("setting %0d: the CAS never changed rank within a direction or never turned", n));
  endtask

  // Idle until power-down, or until self-refresh, after the owed and the
  // pulled-in refreshes
  task idle_gap(bit self_refresh);
    int refresh_time = (cfg.postpone_max + cfg.pullin_max) * (ceil4(cfg.timing.t_rfc) + 8);
    env.wait_cycles(cfg.pd_idle + refresh_time + 200 + (self_refresh ? cfg.sr_idle * 256 + 1000 : 0));
  endtask

  // First requests after the gap: reads of lines written before it, on
  // both ranks and from every port, and a write to a line read at once
  task wake_up();
    tdmc_axi_txn txn[$];
    for (int n = 0; n < 8 && written_hot.size() != 0; n++) begin
      longint addr = written_hot[rng.below(32'(written_hot.size()))];
      txn.push_back(request(int'(rng.below(PORTS)), addr, 100, rng.percent(30) ? 4'(TOP_QOS) : 4'd0));
    end
    txn.push_back(request(0, hot_addr(1, 0), 0, 4'd0));
    txn.push_back(request(3, hot_addr(1, 0), 100, 4'd0));
    foreach (txn[i]) wait_txn(txn[i]);
  endtask

  virtual task run();
    configure();
    fw.program_all();
    fw.run_init(400000, init_ok);
    if (!init_ok) fail("initialization did not complete");
    else begin
      // The run takes about 90,000 cycles after initialization at either
      // density, so a hang stops it long before the runner's time-out
      env.set_watchdog(env.cycle() + 400000);
      body();
    end
    finish_checks();
  endtask

  virtual task body();
    longint pde_before[2];
    longint sre_before[2];
    $display("batch stress at %s", gb16 ? "16 Gb" : "8 Gb");
    for (int n = 0; n < SETTINGS; n++) begin
      bit self_refresh = n % 2 == 1;
      program_setting(n);
      traffic_round(n);
      foreach (sre_before[r]) begin
        pde_before[r] = trace.pde[r];
        sre_before[r] = trace.sre[r];
      end
      idle_gap(self_refresh);
      for (int r = 0; r < 2; r++) begin
        if (self_refresh)
          check(trace.sre[r] > sre_before[r], $sformatf("setting %0d: rank %0d idle without self-refresh", n, r));
        else
          check(trace.pde[r] > pde_before[r] && trace.sre[r] == sre_before[r],
                $sformatf("setting %0d: rank %0d did not enter power-down alone in a gap shorter than SR_IDLE", n,
                          r));
      end
      wake_up();
    end
    drain();
    $display("batch stress: %0d transactions, %0d top class, %0d read-after-write pairs, PDE %0d/%0d, SRE %0d/%0d",
             issued, top_class_issued, raw_pairs, trace.pde[0], trace.pde[1], trace.sre[0], trace.sre[1]);
    $display("batch stress: longest transaction %0d cycles (%s)", progress.worst, progress.worst_text);
    foreach (progress.errors[i]) fail(progress.errors[i]);
    check(model.completed_count == issued && model.aborted == 0,
          $sformatf("%0d transactions issued, %0d completed, %0d aborted", issued, model.completed_count,
                    model.aborted));
  endtask

endclass
