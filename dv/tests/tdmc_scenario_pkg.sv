// ============================================================================
// tdmc_scenario_pkg.sv : common base of the top-level tests
// ============================================================================
package tdmc_scenario_pkg;
  import tdmc_model_pkg::*;
  import tdmc_tb_pkg::*;
  import tdmc_fw_pkg::*;
  import tdmc_ref_codec_pkg::*;
  import tdmc_ref_pkg::*;

  // ==========================================================================
  // Column commands to one line
  // ==========================================================================
  class tdmc_line_watch extends tdmc_dram_observer;

    tdmc_tb_env env;
    int         rank;
    int         bg;
    int         ba;
    int         row;
    int         col;
    bit         armed;
    longint     write_cas[$];
    longint     read_cas[$];

    function new(tdmc_tb_env env);
      super.new();
      this.env = env;
      env.dram.observers.push_back(this);
    endfunction

    // Controller cycle of every RD and WR to the line from now on
    function void watch(tdmc_fw_config cfg, longint line);
      cfg.map_line(line, rank, bg, ba, row, col);
      write_cas.delete();
      read_cas.delete();
      armed = 1'b1;
    endfunction

    virtual function void command(tdmc_dram_cmd cmd);
      if (!armed || cmd.rank != rank || cmd.bg != bg || cmd.ba != ba || cmd.row != row || cmd.col != col)
        return;
      if (cmd.kind inside {DRAM_WR, DRAM_WRA}) write_cas.push_back(env.cycle());
      else if (cmd.kind inside {DRAM_RD, DRAM_RDA}) read_cas.push_back(env.cycle());
    endfunction

  endclass

  virtual class tdmc_scenario extends tdmc_test_base;

    tdmc_fw        fw;
    tdmc_fw_config cfg;
    tdmc_ref_model model;
    tdmc_rng       rng;
    string         failures[$];
    longint        drain_limit = 200000;
    bit            init_ok;
    bit            stop_traffic;

    function new(tdmc_tb_env env);
      super.new(env);
      fw    = new(env);
      cfg   = fw.cfg;
      model = new(env, cfg);
      rng   = new({32'(env.seed), 32'h5ce7});
    endfunction

    // ========================================================================
    // Test hooks
    // ========================================================================
    virtual function void configure();
    endfunction

    pure virtual task body();

    virtual task run();
      configure();
      bring_up();
      if (init_ok) body();
      finish_checks();
    endtask

    function void fail(string reason);
      failures.push_back(reason);
      $display("[%0t] CHECK FAILED: %s", $time, reason);
    endfunction

    function void check(bit condition, string reason);
      if (!condition) fail(reason);
    endfunction

    task bring_up();
      fw.bring_up(init_ok);
      if (!init_ok) fail("initialization did not complete");
      else $display("initialization done in %0d cycles", fw.init_cycles);
    endtask

    // ========================================================================
    // Transactions
    // ========================================================================
    function void fill_random(tdmc_axi_txn txn);
      foreach (txn.data[i]) begin
        for (int w = 0; w < 8; w++) txn.data[i][w*32+:32] = rng.next32();
      end
    endfunction

    function tdmc_axi_txn write(int port, longint addr, int len = 1, int size = 5,
                                bit [1:0] burst = AXI_INCR, int id = 0);
      tdmc_axi_txn txn = env.axi[port].new_write(36'(addr), len, size, burst, id);
      fill_random(txn);
      env.axi[port].issue(txn);
      return txn;
    endfunction

    function tdmc_axi_txn read(int port, longint addr, int len = 1, int size = 5,
                               bit [1:0] burst = AXI_INCR, int id = 0);
      tdmc_axi_txn txn = env.axi[port].new_read(36'(addr), len, size, burst, id);
      env.axi[port].issue(txn);
      return txn;
    endfunction

    // A write of one line with some strobes cleared
    function tdmc_axi_txn partial_write(int port, longint addr, int id = 0);
      tdmc_axi_txn txn = env.axi[port].new_write(36'(addr & ~longint'(63)), 1, 5, AXI_INCR, id);
      fill_random(txn);
      foreach (txn.strb[i]) txn.strb[i] = 32'(rng.next32());
      if (txn.strb[0] == '1 && txn.strb[1] == '1) txn.strb[1][3] = 1'b0;
      if (txn.strb[0] == '0 && txn.strb[1] == '0) txn.strb[0][0] = 1'b1;
      env.axi[port].issue(txn);
      return txn;
    endfunction

    function tdmc_axi_txn exclusive(tdmc_axi_txn txn);
      txn.lock = 1'b1;
      return txn;
    endfunction

    function int outstanding();
      int total = 0;
      for (int p = 0; p < PORTS; p++) total += env.axi[p].outstanding();
      return total;
    endfunction

    task wait_txn(tdmc_axi_txn txn, longint limit = 100000);
      longint start = env.cycle();
      while (!txn.done && !txn.aborted && env.cycle() - start < limit) env.wait_cycles(1);
      if (!txn.done && !txn.aborted) fail($sformatf("%s not complete after %0d cycles", txn.sprint(), limit));
    endtask

    task drain(longint limit = -1);
      longint start = env.cycle();
      if (limit < 0) limit = drain_limit;
      while (outstanding() != 0 && env.cycle() - start < limit) env.wait_cycles(16);
      if (outstanding() != 0) fail($sformatf("%0d transactions still outstanding after %0d cycles",
                                             outstanding(), limit));
    endtask

    function void backpressure(int ready_percent, int gap_percent = 0);
      for (int p = 0; p < PORTS; p++) begin
        env.axi[p].rready_percent   = ready_percent;
        env.axi[p].bready_percent   = ready_percent;
        env.axi[p].w_gap_percent    = gap_percent;
        env.axi[p].addr_gap_percent = gap_percent;
      end
    endfunction

    // ========================================================================
    // Random traffic
    // ========================================================================
    // Mixed reads, full and partial writes and narrow bursts over a window of
    // lines; a small window makes requests meet on lines
    function void random_traffic(int count, bit [3:0] ports, longint base, longint lines,
                                 int read_percent = 50, bit narrow = 1'b1, bit partial = 1'b1);
      for (int n = 0; n < count; n++) begin
        int          port;
        longint      addr;
        int          kind = int'(rng.below(100));
        int          id   = int'(rng.below(4));
        do port = int'(rng.below(PORTS)); while (!ports[port]);
        addr = base + longint'(rng.below(32'(lines))) * 64;
        if (kind < read_percent) begin
          if (narrow && rng.percent(25)) begin
            int size = int'(rng.below(6));
            addr += longint'(rng.below(64)) & ~((longint'(1) << size) - 1);
            void'(read(port, addr, int'(rng.range(1, 4)), size, AXI_INCR, id));
          end else void'(read(port, addr, int'(rng.range(1, 4)), 5, AXI_INCR, id));
        end else if (partial && rng.percent(25)) begin
          void'(partial_write(port, addr, id));
        end else if (narrow && rng.percent(25)) begin
          int size = int'(rng.below(6));
          addr += longint'(rng.below(64)) & ~((longint'(1) << size) - 1);
          void'(write(port, addr, int'(rng.range(1, 4)), size, AXI_INCR, id));
        end else void'(write(port, addr, int'(rng.range(1, 4)), 5, AXI_INCR, id));
      end
    endfunction

    // ========================================================================
    // Address helpers for the reset map
    // ========================================================================
    // Rank on line bit 28, row on 27..11, bank on 10..9, line column on 8..2
    // and bank group on 1..0
    static function longint line_at(int rank, int bg, int ba, int row, int column);
      return (longint'(rank) << 28) | (longint'(row) << 11) | (longint'(ba) << 9) |
          (longint'(column) << 2) | longint'(bg);
    endfunction

    static function longint addr_at(int rank, int bg, int ba, int row, int column);
      return line_at(rank, bg, ba, row, column) << 6;
    endfunction

    // ========================================================================
    // Injected errors
    // ========================================================================
    function void inject(longint addr, int beat, int bit_index);
      void'(model.inject_flip(addr >> 6, beat, bit_index));
    endfunction

    task check_resp(tdmc_axi_txn txn, bit [1:0] expected, string what);
      wait_txn(txn);
      foreach (txn.resp[i])
        if (txn.resp[i] != expected)
          fail($sformatf("%s: %s response %0d on beat %0d, expected %0d", what, txn.sprint(),
                         txn.resp[i], i, expected));
    endtask

    // Issue a request on a port and keep its count of outstanding requests
    // near the limit, until stop_traffic is set
    task keep_busy(int port, int limit, longint base, longint lines, int read_percent,
                   longint stride = 1);
      longint next = 0;
      while (!stop_traffic) begin
        if (env.axi[port].outstanding() < limit) begin
          longint addr = base + ((next * stride) % lines) * 64;
          next++;
          if (rng.percent(read_percent)) void'(read(port, addr, 1, 5, AXI_INCR, int'(rng.below(4))));
          else void'(write(port, addr, 1, 5, AXI_INCR, int'(rng.below(4))));
        end else env.wait_cycles(1);
      end
    endtask

    // Unloaded read latency of a port, AR valid to first R beat. The least of
    // eight reads is taken, so a refresh that happens to fall on one of them
    // does not count as load.
    task unloaded_latency(int port, longint addr, output longint latency);
      tdmc_axi_txn txn;
      latency = FOREVER_CYCLE;
      for (int n = 0; n < 8; n++) begin
        txn = read(port, addr + longint'(n) * 4096, 1);
        wait_txn(txn);
        if (txn.t_first_resp - txn.t_addr_valid < latency) latency = txn.t_first_resp - txn.t_addr_valid;
        env.wait_cycles(50);
      end
    endtask

    // ========================================================================
    // Age cap
    // ========================================================================
    static function int ceil4(int nck);
      return (nck + 3) / 4;
    endfunction

    // Longest of row cycle and write recovery, plus the precharge, in nCK
    function int close_nck();
      tdmc_ddr4_timing t = cfg.timing;
      int write_end = t.al + t.cwl + 4 + t.t_wr;
      return (t.t_ras > write_end ? t.t_ras : write_end) + t.t_rp;
    endfunction

    // AGE_THRESH plus the margin of the scheduling rules, from the programmed
    // timing, MIN_BATCH and the product queue size
    function longint age_cap();
      tdmc_ddr4_timing t = cfg.timing;
      int slot   = ceil4(close_nck() + t.t_rcd + t.t_faw + t.t_rtw + t.al + t.cwl + 4 + t.t_wtr_l) + 4;
      int margin = (int'(tdmc_pkg::NUM_ENTRIES) + 2 * cfg.min_batch) * slot + 2 * ceil4(t.t_rfc) +
                   ceil4(t.t_xs > t.t_xsdll ? t.t_xs : t.t_xsdll) + 8;
      return longint'(cfg.age_thresh) + longint'(margin);
    endfunction

    // Cycles in which a rank is closed for REF and ZQCS do not count toward
    // the age cap. Each command is charged its own time plus the precharge
    // ahead of it, so the estimate is high rather than low.
    function longint maintenance_cycles(longint refs, longint zqcs);
      tdmc_ddr4_timing t = cfg.timing;
      int per_ref = ceil4(t.t_rfc) + ceil4(close_nck());
      int per_zq  = ceil4(t.t_zqcs) + ceil4(close_nck());
      return refs * longint'(per_ref) + zqcs * longint'(per_zq);
    endfunction

    // ========================================================================
    // Registers
    // ========================================================================
    task read_reg(int addr, output bit [31:0] data);
      fw.read(addr, data);
    endtask

    task write_reg(int addr, bit [31:0] data);
      fw.write(addr, data);
    endtask

    // ========================================================================
    // End of test
    // ========================================================================
    function void report_utilization(string label);
      $display("data-bus utilization %s: %0.1f%% over %0d cycles (%0d reads, %0d writes)", label,
               100.0 * env.dram.utilization(), env.dram.util_cycles(), env.dram.util_read_bursts,
               env.dram.util_write_bursts);
      $display("refreshes since reset: rank 0 %0d, rank 1 %0d", env.dram.count(0, DRAM_REF),
               env.dram.count(1, DRAM_REF));
    endfunction

    // Full-line writes answer B at admission, so the cells are compared only
    // once the queue has had time to write them
    task finish_checks();
      int stored_lines;
      drain();
      env.wait_cycles(4000);
      stored_lines = model.check_stored_lines();
      report_utilization("whole test");
      model.report_latency();
      $display("scoreboard: %0d transactions checked, %0d mismatches, %0d aborted, %0d stored lines compared",
               model.checked, model.mismatches, model.aborted, stored_lines);
      if (model.mismatches != 0) fail($sformatf("%0d scoreboard mismatches", model.mismatches));
      if (model.checked == 0) fail("no transaction was checked");
      if (failures.size() != 0) begin
        $display("TEST FAILED: %s", failures[0]);
        foreach (failures[i]) env.error(failures[i]);
      end
    endtask

  endclass

  // ==========================================================================
  // Utilization measurement at both timing sets
  // ==========================================================================
  virtual class tdmc_perf_scenario extends tdmc_scenario;

    string label;
    int    target;

    function new(tdmc_tb_env env, string label, int target);
      super.new(env);
      this.label  = label;
      this.target = target;
    endfunction

    pure virtual task traffic(int port);

    task start_traffic();
      for (int p = 0; p < PORTS; p++) begin
        automatic int port = p;
        fork
          traffic(port);
        join_none
      end
    endtask

    real measured[2];

    task measure(bit gb16, output real result);
      bit     done;
      longint window;
      cfg.set_dbi(1'b1, 1'b1);
      cfg.set_ddr4_3200(gb16);
      fw.program_all();
      fw.run_init(400000, done);
      check(done, "initialization did not complete");
      if (!done) return;

      // A window shorter than (POSTPONE_MAX + 1) x T_REFI could hold no
      // refresh at all, so it is made at least twice that long
      window = measure_window();
      stop_traffic = 1'b0;
      start_traffic();
      env.wait_cycles(3000);
      env.dram.util_clear();
      model.clear_latency();
      env.wait_cycles(int'(window));
      result = env.dram.utilization();
      report_utilization(gb16 ? "16 Gb" : "8 Gb");
      model.report_latency();
      stop_traffic = 1'b1;
      drain();
      env.wait_cycles(4000);
    endtask

    virtual task run();
      configure();
      measure(1'b0, measured[0]);

      // Timing registers can only change before initialization, so the core is
      // reset between the two timing sets
      env.core_reset(20);
      model.core_reset();
      measure(1'b1, measured[1]);
      $display("%s: 8 Gb %0.1f%%, 16 Gb %0.1f%%, target %0d%%", label, 100.0 * measured[0],
               100.0 * measured[1], target);
      check(measured[0] * 100.0 >= real'(target), $sformatf("8 Gb utilization %0.1f%% below %0d%%",
                                                          100.0 * measured[0], target));
      check(measured[1] * 100.0 >= real'(target), $sformatf("16 Gb utilization %0.1f%% below %0d%%",
                                                          100.0 * measured[1], target));
      finish_checks();
    endtask

    virtual task body();
    endtask

    localparam longint MIN_WINDOW = 64000;

    function longint measure_window();
      int     refis   = cfg.postpone_max + 1;
      longint horizon = 2 * longint'(refis * ceil4(cfg.timing.t_refi));
      return horizon > MIN_WINDOW ? horizon : MIN_WINDOW;
    endfunction

  endclass

endpackage
