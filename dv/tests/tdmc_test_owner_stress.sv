// ============================================================================
// tdmc_test_owner_stress.sv : top-class reads on banks other ports hold open
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Read CAS cycles of every line, for the merge order of partial writes
class tdmc_owner_cas extends tdmc_dram_observer;

  tdmc_tb_env env;
  longint     read_cas[longint][$];
  int         write_cas[longint];
  longint     refs;
  longint     zqcs;
  longint     acts;
  longint     rank_refs[2];
  longint     rank_zqcs[2];

  function new(tdmc_tb_env env);
    super.new();
    this.env = env;
    env.dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    longint line;
    case (cmd.kind)
      DRAM_REF: begin
        refs++;
        rank_refs[cmd.rank % 2]++;
      end
      DRAM_ZQCS: begin
        zqcs++;
        rank_zqcs[cmd.rank % 2]++;
      end
      DRAM_ACT:  acts++;
      DRAM_RD, DRAM_RDA: begin
        line = tdmc_scenario::line_at(cmd.rank, cmd.bg, cmd.ba, cmd.row, cmd.col / 8);
        read_cas[line].push_back(env.cycle());
      end
      DRAM_WR, DRAM_WRA: begin
        line = tdmc_scenario::line_at(cmd.rank, cmd.bg, cmd.ba, cmd.row, cmd.col / 8);
        if (write_cas.exists(line)) write_cas[line]++;
        else write_cas[line] = 1;
      end
      default: ;
    endcase
  endfunction

  function bit read_between(longint line, longint first, longint last);
    if (!read_cas.exists(line)) return 1'b0;
    foreach (read_cas[line][i]) if (read_cas[line][i] > first && read_cas[line][i] < last) return 1'b1;
    return 1'b0;
  endfunction

endclass

// Completion limit of every transaction and the top-class read bound
class tdmc_owner_watch extends tdmc_axi_callback;

  localparam bit [3:0] TOP_QOS = 4'hF;

  tdmc_owner_cas cas;
  bit            armed;
  longint        cap;
  longint        admission;
  longint        unloaded;
  int            per_ref;
  int            per_zq;
  real           class_bound;
  longint        refs_at[longint];
  longint        zqcs_at[longint];
  longint        rank_refs_at[longint];
  longint        rank_zqcs_at[longint];
  int            writes_ahead[longint];
  int            writes_accepted[longint];
  string         errors[$];
  longint        first_error;
  int            late;
  int            class_late;
  int            class_reads;
  int            class_chained;
  int            class_chained_over;
  longint        chained_worst;
  longint        class_worst;
  string         class_worst_text;
  longint        margin_worst;
  string         margin_worst_text;
  int            partial_checked;
  int            finished;

  function new(tdmc_owner_cas cas);
    super.new();
    this.cas     = cas;
    margin_worst = -FOREVER_CYCLE;
    first_error  = -1;
  endfunction

  static function longint key(tdmc_axi_txn txn);
    return (longint'(txn.port) << 40) | longint'(txn.serial);
  endfunction

  function void note(string text);
    if (first_error < 0) first_error = cas.env.cycle();
    if (errors.size() < 12) begin
      errors.push_back(text);
      $display("[%0t] cycle %0d: %s", $time, cas.env.cycle(), text);
    end
  endfunction

  static function int rank_of(tdmc_axi_txn txn);
    return int'(longint'(txn.addr) >> 34) % 2;
  endfunction

  virtual function void addr_accepted(tdmc_axi_txn txn);
    refs_at[key(txn)]      = cas.refs;
    zqcs_at[key(txn)]      = cas.zqcs;
    rank_refs_at[key(txn)] = cas.rank_refs[rank_of(txn)];
    rank_zqcs_at[key(txn)] = cas.rank_zqcs[rank_of(txn)];
    if (txn.kind == AXI_WRITE) begin
      longint line = longint'(txn.addr) >> 6;
      if (writes_accepted.exists(line)) writes_accepted[line]++;
      else writes_accepted[line] = 1;
    end
  endfunction

  function bit partial(tdmc_axi_txn txn);
    foreach (txn.strb[i]) if (txn.strb[i] != '1) return 1'b1;
    return 1'b0;
  endfunction

  function void forget(longint id);
    refs_at.delete(id);
    zqcs_at.delete(id);
    rank_refs_at.delete(id);
    rank_zqcs_at.delete(id);
  endfunction

  virtual function void completed(tdmc_axi_txn txn);
    longint id = key(txn);
    longint took;
    longint limit;
    longint rank_refs;
    longint rank_zqcs;
    int     ahead;
    if (!refs_at.exists(id)) return;
    if (!armed || txn.aborted) begin
      forget(id);
      if (writes_ahead.exists(id)) writes_ahead.delete(id);
      return;
    end
    finished++;
    took  = txn.t_done - txn.t_addr_done;
    limit = admission + cap + unloaded + (cas.refs - refs_at[id]) * per_ref + (cas.zqcs - zqcs_at[id]) * per_zq;
    rank_refs = cas.rank_refs[rank_of(txn)] - rank_refs_at[id];
    rank_zqcs = cas.rank_zqcs[rank_of(txn)] - rank_zqcs_at[id];
    forget(id);
    if (took - limit > margin_worst) begin
      margin_worst      = took - limit;
      margin_worst_text = $sformatf("%s took %0d cycles, limit %0d", txn.sprint(), took, limit);
    end
    if (took > limit) begin
      late++;
      note($sformatf("%s took %0d cycles from its address handshake, limit %0d", txn.sprint(), took, limit));
    end

    // A partial write answers only after the read of its merge
    if (txn.kind == AXI_WRITE && partial(txn) && txn.worst_resp() == 2'b00) begin
      longint line = longint'(txn.addr) >> 6;
      partial_checked++;
      if (!cas.read_between(line, txn.t_addr_done, txn.t_done))
        note($sformatf("%s answered at cycle %0d with no read CAS of line 0x%0h since cycle %0d", txn.sprint(),
                       txn.t_done, line, txn.t_addr_done));
    end

    // The latency-class bound allows one turnaround for a write ahead on
    // the line. A read behind more queued writes of its line is reported
    // apart, because each RMW ahead of it needs a read and a write phase.
    if (txn.kind == AXI_READ && txn.qos == TOP_QOS && writes_ahead.exists(id)) begin
      ahead = writes_ahead[id];
      writes_ahead.delete(id);
      if (ahead > 1) begin
        class_chained++;
        if (took > chained_worst) chained_worst = took;
        if (real'(took) > class_bound) class_chained_over++;
      end else begin
        class_reads++;
        if (took > class_worst) begin
          class_worst      = took;
          class_worst_text = txn.sprint();
        end
        if (real'(took) > class_bound) begin
          class_late++;
          note($sformatf("top-class %s took %0d cycles, bound %0.1f (%0d write ahead, REF %0d, ZQCS %0d of its rank)",
                         txn.sprint(), took, class_bound, ahead, rank_refs, rank_zqcs));
        end
      end
    end
  endfunction

endclass

class tdmc_test_owner_stress extends tdmc_scenario;

  localparam bit [3:0] TOP_QOS      = 4'hF;
  localparam int       LATENCY_PORT = 3;
  localparam int       SAMPLES      = 40;
  localparam longint   DURATION     = 60000;
  localparam int       HOT_BANKS    = 8;
  localparam int       COLUMNS      = 8;
  localparam int       SHARED_ROWS  = 2;

  // Rows of each hot bank: one for each of ports 0 to 2, which keep it
  // open, and two shared rows that no port keeps open
  localparam int OPEN_ROW[3]             = '{20, 21, 22};
  localparam int SHARED_ROW[SHARED_ROWS] = '{40, 41};

  tdmc_owner_cas   cas;
  tdmc_owner_watch watch;
  tdmc_axi_txn     pending[PORTS][2][$];
  longint          recent[$];
  int              issued;
  int              partials;
  int              top_reads;
  longint          scrub_start;

  function new(tdmc_tb_env env);
    super.new(env);
    cas   = new(env);
    watch = new(cas);
    for (int p = 0; p < PORTS; p++) env.axi[p].callbacks.push_back(watch);
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Short refresh and ZQ intervals, read and write DBI on, the recommended
  // scheduler settings, and refresh and the scrubber off until the unloaded
  // latency has been measured
  virtual function void configure();
    cfg.set_dbi(1'b1, 1'b1);
    cfg.set_short();
    cfg.set_recommended_qos();
    cfg.zq_interval    = 2;
    cfg.zq_limit       = 600;
    cfg.zq_guard       = 150;
    cfg.scrub_interval = 16;
    cfg.ref_en         = 1'b0;
    cfg.scrub_en       = 1'b0;
    drain_limit        = 50000;
  endfunction

  // Eight hot banks: bank 0 of bank groups 0 and 1 and bank 1 of bank
  // groups 2 and 3, on each rank
  function longint hot_addr(int bank, int row, int column);
    return addr_at(bank % 2, (bank / 2) % 4, bank / 4 % 2, row, column);
  endfunction

  // Admission wait: the guaranteed bucket refilled from empty, then every
  // line the port can have outstanding (its read and write reservations)
  // charged twice, because an RMW costs two lines, each grant waiting for a
  // turn among the four ports and the top-class heads. Each port keeps
  // within its reservations, so it never waits for a queue entry.
  function longint admission_allowance();
    int refill = (256 + cfg.rate_guar[0] - 1) / cfg.rate_guar[0];
    int lines  = 2 * (cfg.rd_res[0] + cfg.wr_res[0]);
    int turn   = refill + 2 * int'(PORTS);
    return longint'(cfg.burst[0] * refill + lines * turn);
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================
  function void track(int port, tdmc_axi_txn txn);
    pending[port][txn.kind == AXI_WRITE ? 1 : 0].push_back(txn);
    issued++;
  endfunction

  function int in_flight(int port, int write);
    while (pending[port][write].size() != 0 && (pending[port][write][0].done || pending[port][write][0].aborted))
      void'(pending[port][write].pop_front());
    return pending[port][write].size();
  endfunction

  // Writes of any port to the line whose write CAS has not yet issued
  function int writes_to(longint addr);
    longint line     = addr >> 6;
    int     accepted = watch.writes_accepted.exists(line) ? watch.writes_accepted[line] : 0;
    int     written  = cas.write_cas.exists(line) ? cas.write_cas[line] : 0;
    return accepted > written ? accepted - written : 0;
  endfunction

  function longint any_hot_line();
    int bank = int'(rng.below(HOT_BANKS));
    int pick = int'(rng.below(3 + SHARED_ROWS));
    int row  = pick < 3 ? OPEN_ROW[pick] : SHARED_ROW[pick - 3];
    return hot_addr(bank, row, int'(rng.below(COLUMNS)));
  endfunction

  function void remember(longint addr);
    recent.push_back(addr);
    if (recent.size() > 32) void'(recent.pop_front());
  endfunction

  function tdmc_axi_txn full_write(int port, longint addr, int id);
    tdmc_axi_txn txn = env.axi[port].new_write(36'(addr), 1, 5, AXI_INCR, id);
    fill_random(txn);
    env.axi[port].issue(txn);
    track(port, txn);
    return txn;
  endfunction

  function tdmc_axi_txn part_write(int port, longint addr, int id);
    tdmc_axi_txn txn = partial_write(port, addr, id);
    track(port, txn);
    partials++;
    return txn;
  endfunction

  function tdmc_axi_txn line_read(int port, longint addr, int id, bit [3:0] qos);
    tdmc_axi_txn txn = env.axi[port].new_read(36'(addr), 1, 5, AXI_INCR, id);
    txn.qos = qos;
    env.axi[port].issue(txn);
    track(port, txn);
    return txn;
  endfunction

  // Ports 0 to 2 keep their own row of every hot bank open with reads, and
  // write full and partial lines of every row of the same banks. Two IDs
  // only, so that reads of one ID return in order across banks and rows.
  task holder(int port);
    while (!stop_traffic) begin
      if (in_flight(port, 0) < cfg.rd_res[port] && rng.percent(60)) begin
        longint addr = rng.percent(80) ? hot_addr(int'(rng.below(HOT_BANKS)), OPEN_ROW[port],
                                                  int'(rng.below(COLUMNS))) : any_hot_line();
        void'(line_read(port, addr, int'(rng.below(2)), 4'd0));
      end
      if (in_flight(port, 1) < cfg.wr_res[port] && rng.percent(40)) begin
        longint addr = any_hot_line();
        if (rng.percent(45)) void'(part_write(port, addr, int'(rng.below(2))));
        else void'(full_write(port, addr, int'(rng.below(2))));
        remember(addr);
      end
      env.wait_cycles(int'(rng.range(1, 4)));
    end
  endtask

  // Port 3 sends one top-class read at a time: a shared row of a bank that
  // the other ports hold open, a line just written, or a held row. Its
  // class-0 writes go to the same lines.
  task top_class_reader();
    while (!stop_traffic) begin
      longint      addr;
      int          kind = int'(rng.below(100));
      int          ahead;
      tdmc_axi_txn txn;
      if (kind < 40) addr = hot_addr(int'(rng.below(HOT_BANKS)), SHARED_ROW[rng.below(SHARED_ROWS)],
                                     int'(rng.below(COLUMNS)));
      else if (kind < 75 && recent.size() != 0) addr = recent[rng.below(32'(recent.size()))];
      else addr = hot_addr(int'(rng.below(HOT_BANKS)), OPEN_ROW[rng.below(3)], int'(rng.below(COLUMNS)));
      ahead = writes_to(addr);
      txn   = line_read(LATENCY_PORT, addr, 0, TOP_QOS);
      watch.writes_ahead[tdmc_owner_watch::key(txn)] = ahead;
      top_reads++;
      wait_txn(txn, 4 * watch.cap);
      env.wait_cycles(int'(rng.range(0, 60)));
    end
  endtask

  task own_writes();
    while (!stop_traffic) begin
      if (in_flight(LATENCY_PORT, 1) < 2 && recent.size() != 0) begin
        longint addr = recent[rng.below(32'(recent.size()))];
        if (rng.percent(50)) void'(part_write(LATENCY_PORT, addr, 1 + int'(rng.below(2))));
        else void'(full_write(LATENCY_PORT, addr, 1 + int'(rng.below(2))));
      end
      env.wait_cycles(int'(rng.range(10, 80)));
    end
  endtask

  // Every hot line is written once first, so that no two lines read back
  // alike and a read returned out of ID order shows as a data mismatch
  task preload();
    int n = 0;
    for (int bank = 0; bank < HOT_BANKS; bank++)
      for (int pick = 0; pick < 3 + SHARED_ROWS; pick++)
        for (int column = 0; column < COLUMNS; column++) begin
          int row = pick < 3 ? OPEN_ROW[pick] : SHARED_ROW[pick - 3];
          while (env.axi[n % PORTS].outstanding() >= 8) env.wait_cycles(1);
          void'(write(n % PORTS, hot_addr(bank, row, column), 1));
          n++;
        end
    drain();
  endtask

  task scrub_pos(output longint line);
    bit [31:0] value;
    read_reg(REG_SCRUB_POS, value);
    line = longint'(value[29:0]);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  virtual task run();
    configure();
    bring_up();
    if (init_ok) begin
      // About 100,000 cycles after initialization, so a hang stops the run
      // well before the runner's time-out
      env.set_watchdog(env.cycle() + 400000);
      body();
    end
    finish_checks();
  endtask

  virtual task body();
    real    unloaded;
    longint scrub_end;
    longint refs;
    longint zqcs;

    unloaded_mean(LATENCY_PORT, TOP_QOS, SAMPLES, unloaded);
    preload();

    watch.cap         = age_cap();
    watch.admission   = admission_allowance();
    watch.unloaded    = longint'(unloaded + 1.0);
    watch.per_ref     = ceil4(cfg.timing.t_rfc) + ceil4(close_nck());
    watch.per_zq      = ceil4(cfg.timing.t_zqcs) + ceil4(close_nck());
    watch.class_bound = latency_bound(unloaded);
    $display("owner stress: unloaded top-class read %0.1f cycles, bound %0.1f, age cap %0d, admission allowance %0d",
             unloaded, watch.class_bound, watch.cap, watch.admission);

    cfg.scrub_en = 1'b1;
    enable_refresh();
    scrub_pos(scrub_start);
    refs = cas.refs;
    zqcs = cas.zqcs;

    watch.armed  = 1'b1;
    stop_traffic = 1'b0;
    for (int p = 0; p < LATENCY_PORT; p++) begin
      automatic int port = p;
      fork
        holder(port);
      join_none
    end
    fork
      top_class_reader();
      own_writes();
    join_none
    env.wait_cycles(int'(DURATION));
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(200);
    scrub_pos(scrub_end);

    $display("owner stress: %0d transactions, %0d partial writes, %0d top-class reads, REF %0d, ZQCS %0d, ACT %0d",
             issued, partials, top_reads, cas.refs - refs, cas.zqcs - zqcs, cas.acts);
    $display("owner stress: scrubber from line 0x%0h to 0x%0h", scrub_start, scrub_end);
    $display("owner stress: worst top-class read %0d cycles against %0.1f (%s)", watch.class_worst,
             watch.class_bound, watch.class_worst_text);
    $display("owner stress: closest to its completion limit: %s", watch.margin_worst_text);
    $display("owner stress: %0d checked, %0d over the completion limit, %0d of %0d top-class reads over the bound",
             watch.finished, watch.late, watch.class_late, watch.class_reads);
    $display("owner stress: %0d top-class reads behind two or more writes of their line, worst %0d, %0d over the bound",
             watch.class_chained, watch.chained_worst, watch.class_chained_over);
    if (watch.first_error >= 0) $display("owner stress: first failed check at cycle %0d", watch.first_error);

    // The run must have met what it aims at
    check(cas.refs - refs != 0 && cas.zqcs - zqcs != 0, "no REF or no ZQCS during the traffic");
    check(scrub_end != scrub_start, "the scrubber did not move");
    check(watch.class_reads >= 50, $sformatf("only %0d top-class reads completed", watch.class_reads));
    check(watch.partial_checked >= 50, $sformatf("only %0d partial writes completed", watch.partial_checked));
    check(watch.finished == issued, $sformatf("%0d transactions issued, %0d completed", issued, watch.finished));
    foreach (watch.errors[i]) fail(watch.errors[i]);
  endtask

endclass
