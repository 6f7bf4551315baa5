// ============================================================================
// tdmc_sched_tb_rules.svh : direction phase, row run and page close phases
// ============================================================================

  // ==========================================================================
  // Row and phase trace
  // ==========================================================================
  typedef struct {
    req_op_e     op;
    int unsigned rank;
    int unsigned bg_a;
    int unsigned bg_b;
    bit          spread;
    int unsigned ba;
    int unsigned row;
    int unsigned src;
    int unsigned target;
    int unsigned lines;
  } stream_t;

  stream_t     streams            [        $];

  // Open row of each bank as the command stream leaves it
  bit          row_open_now       [NUM_BANKS];
  int unsigned row_now            [NUM_BANKS];
  longint      row_act_at         [NUM_BANKS];
  int unsigned row_cas_count      [NUM_BANKS];
  longint      row_last_cas       [NUM_BANKS];

  // Direction run, and the rank run inside it
  bit          dir_open;
  bit          dir_write;
  int unsigned dir_length;
  int unsigned dir_length_work;
  bit          dir_full;
  bit          dir_own_left;
  int unsigned dir_runs_full;
  int unsigned dir_runs_checked;
  int unsigned rank_now;
  int unsigned rank_length;
  bit          rank_other_left;
  longint      last_write_at      [MAX_RANKS];

  int unsigned errors_before;
  longint      feed_from;
  longint      feed_until;
  bit          phase_skipped;

  // Batch hint history
  longint      rank_current_since;
  int unsigned hint_rank_last;

  function automatic void rules_clear();
    for (int fb = 0; fb < NUM_BANKS; fb++) begin
      row_open_now[fb]  = 1'b0;
      row_now[fb]       = 0;
      row_act_at[fb]    = -1;
      row_cas_count[fb] = 0;
      row_last_cas[fb]  = -1;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      last_write_at[r] = -1;
    end
    dir_open           = 1'b0;
    dir_runs_full      = 0;
    dir_runs_checked   = 0;
    rank_length        = 0;
    rank_current_since = cycle;
    hint_rank_last     = int'(batch_hint.cur_rank);
    streams.delete();
  endfunction

  function automatic int flat_cmd(int unsigned rank, int unsigned bg, int unsigned ba);
    return int'(rank) * 16 + int'(bg) * 4 + int'(ba);
  endfunction

  // An entry that could issue in its direction: queued for three cycles, its
  // predecessor done and not waiting for a read result
  function automatic bit issuable_ref(int idx);
    if (!rec[idx].live || (rec[idx].inserted > cycle - 3)) begin
      return 1'b0;
    end
    if ((rec[idx].pred_serial >= 0) && !done_serial.exists(rec[idx].pred_serial)) begin
      return 1'b0;
    end
    return !(rec[idx].read_done && !rec[idx].result_seen);
  endfunction

  // Issuable entries of a direction, on one rank or (rank -1) on either
  function automatic int unsigned work_of(bit write, int rank = -1);
    int unsigned n;
    n = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (issuable_ref(
              i
          ) && (want_write_ref(
              i
          ) == write) && ((rank < 0) || (int'(rec[i].req.rank) == rank))) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int unsigned queued_of(int unsigned src);
    int unsigned n;
    n = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live && (rec[i].req.src == src)) begin
        n++;
      end
    end
    foreach (pending_q[k]) begin
      if (pending_q[k].src == src) begin
        n++;
      end
    end
    return n;
  endfunction

  // Live entries of a bank for a row other than the open one. The oldest is
  // returned, -1 when there is none.
  function automatic int other_row_entry(int fb, bit pressing_only = 1'b0);
    int oldest;
    oldest = -1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live && (flat_of(
              rec[i].req
          ) == fb) && !(row_open_now[fb] && (rec[i].req.row == row_now[fb])) &&
              (!pressing_only || pressing_ref(
              i
          ))) begin
        if ((oldest < 0) || (rec[i].serial < rec[oldest].serial)) begin
          oldest = i;
        end
      end
    end
    return oldest;
  endfunction

  function automatic bit hit_queued(int fb);
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live && (flat_of(
              rec[i].req
          ) == fb) && row_open_now[fb] && (rec[i].req.row == row_now[fb])) begin
        return 1'b1;
      end
    end
    foreach (pending_q[k]) begin
      if ((flat_of(
              pending_q[k]
          ) == fb) && row_open_now[fb] && (pending_q[k].row == row_now[fb])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A hit of the open row queued for at least age cycles, which the
  // scheduler has seen
  function automatic bit hit_seen(int fb, int unsigned age);
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live && (flat_of(
              rec[i].req
          ) == fb) && row_open_now[fb] && (rec[i].req.row == row_now[fb]) &&
              (rec[i].inserted + longint'(age) <= cycle)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Oldest live entry of a bank, -1 when there is none
  function automatic int oldest_of(int fb);
    int oldest;
    oldest = -1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live && (flat_of(
              rec[i].req
          ) == fb) && ((oldest < 0) || (rec[i].serial < rec[oldest].serial))) begin
        oldest = i;
      end
    end
    return oldest;
  endfunction

  // Controller cycles for a constraint of nck clocks between two DFI phases
  function automatic longint span_of(int unsigned nck, int unsigned from_phase,
                                     int unsigned to_phase);
    int value;
    value = int'(nck) + int'(from_phase) - int'(to_phase);
    return (value <= 0) ? 0 : longint'((value + 3) / 4);
  endfunction

  // Earliest PRE after a read CAS at cas_at to a row opened at act_at
  function automatic longint pre_legal_at(longint act_at, longint cas_at);
    longint by_cas;
    longint by_act;
    by_cas = cas_at +
        span_of(cfg_bus.cfg.timing.al + cfg_bus.cfg.timing.t_rtp, PHASE_CAS, PHASE_PRE);
    by_act = act_at + span_of(cfg_bus.cfg.timing.t_ras, PHASE_ACT, PHASE_PRE);
    return (by_cas > by_act) ? by_cas : by_act;
  endfunction

  // ==========================================================================
  // Per-cycle trace
  // ==========================================================================
  // A direction run is closed by the first CAS of the other direction, and
  // the phase tasks read the closed run (run_closed_*) in that cycle
  bit          run_closed;
  bit          run_closed_write;
  int unsigned run_closed_length;
  int unsigned run_closed_work;
  bit          run_closed_full;
  bit          run_closed_own_left;
  longint      run_closed_last;
  longint      run_closed_first;
  longint      dir_first;
  bit          cas_other_work;
  bit          rank_closed;
  bit          rank_closed_write;
  int unsigned rank_closed_rank;
  int unsigned rank_closed_length;
  bit          rank_closed_other_left;
  int unsigned rank_closed_dir_length;
  longint      last_cas_at;

  task automatic rules_trace();
    int unsigned rank_hint;

    // Batch hint: the cycle since which the current rank has held the batch
    rank_hint = int'(batch_hint.cur_rank);
    if (rank_hint != hint_rank_last) begin
      rank_current_since = cycle;
    end
    hint_rank_last = rank_hint;

    run_closed = 1'b0;
    rank_closed = 1'b0;
    if ($test$plusargs("rules_cas_trace") && cmd.cas.valid) begin
      $display(
          "[rules] %0d CAS %s rank %0d, current %s %0d, next %s %0d, reads %0d/%0d writes %0d/%0d",
          cycle, dir_name(cmd.cas.write), cmd.cas.rank, dir_name(batch_hint.cur_write),
          batch_hint.cur_rank, dir_name(batch_hint.next_write), batch_hint.next_rank, work_of(
          1'b0, 0), work_of(1'b0, 1), work_of(1'b1, 0), work_of(1'b1, 1));
    end
    if (cmd.cas.valid) begin
      bit          write;
      int unsigned rank;
      bit          other_work;
      write          = cmd.cas.write;
      rank           = int'(cmd.cas.rank);
      other_work     = (work_of(!write) != 0);
      cas_other_work = other_work;
      if (dir_open && (dir_write != write)) begin
        run_closed          = 1'b1;
        run_closed_write    = dir_write;
        run_closed_length   = dir_length;
        run_closed_work     = dir_length_work;
        run_closed_full     = dir_full;
        run_closed_own_left = dir_own_left;
        run_closed_last     = last_cas_at;
        run_closed_first    = dir_first;
        dir_open            = 1'b0;
      end
      if ((rank_length != 0) && ((rank_now != rank) || run_closed)) begin
        rank_closed            = 1'b1;
        rank_closed_write      = run_closed ? run_closed_write : dir_write;
        rank_closed_rank       = rank_now;
        rank_closed_length     = rank_length;
        rank_closed_other_left = rank_other_left;
        rank_closed_dir_length = run_closed ? run_closed_length : dir_length;
        rank_length            = 0;
      end
      if (!dir_open) begin
        dir_open        = 1'b1;
        dir_write       = write;
        dir_length      = 0;
        dir_length_work = 0;
        dir_full        = 1'b1;
        dir_first       = cycle;
      end
      dir_length++;
      if (other_work) begin
        dir_length_work++;
      end else begin
        dir_full = 1'b0;
      end
      dir_own_left = (work_of(write) != 0);
      rank_now     = rank;
      rank_length++;
      rank_other_left = (RANKS > 1) && (work_of(write, 1 - int'(rank)) != 0);
      last_cas_at = cycle;
      if (write) begin
        last_write_at[rank] = cycle;
      end
    end
  endtask

  // Commands to one bank with the batch hint, for +rules_trace=<bank>
  function automatic void trace_bank(int fb);
    int unsigned serial;
    if (cmd.act.valid && (flat_cmd(cmd.act.rank, cmd.act.bg, cmd.act.ba) == fb)) begin
      $display("[rules] %0d ACT row %0d, current %0d/%0d", cycle, cmd.act.row, batch_hint.cur_rank,
               batch_hint.cur_write);
    end
    if (cmd.pre.valid && (int'(cmd.pre.rank) == fb / 16) && (cmd.pre.all || (flat_cmd(
            cmd.pre.rank, cmd.pre.bg, cmd.pre.ba
        ) == fb))) begin
      $display("[rules] %0d PRE row %0d after %0d CAS, current %0d/%0d", cycle, row_now[fb],
               row_cas_count[fb], batch_hint.cur_rank, batch_hint.cur_write);
    end
    if (cmd.cas.valid && (flat_cmd(cmd.cas.rank, cmd.cas.bg, cmd.cas.ba) == fb)) begin
      serial = rec[int'(cmd.cas.tag.entry)].serial;
      $display("[rules] %0d CAS serial %0d src %0d row %0d ap %0d, current %0d/%0d", cycle, serial,
               cmd.cas.tag.src, rec[int'(cmd.cas.tag.entry)].req.row, cmd.cas.ap,
               batch_hint.cur_rank, batch_hint.cur_write);
    end
  endfunction

  // Open rows, updated after the phase checks of the cycle
  task automatic rules_rows();
    int trace_fb;
    if ($value$plusargs("rules_trace=%d", trace_fb)) begin
      trace_bank(trace_fb);
    end
    if (cmd.pre.valid) begin
      for (int fb = 0; fb < NUM_BANKS; fb++) begin
        if ((fb / 16 == int'(cmd.pre.rank)) &&
            (cmd.pre.all || (fb % 16 == int'(cmd.pre.bg) * 4 + int'(cmd.pre.ba)))) begin
          row_open_now[fb] = 1'b0;
        end
      end
    end
    if (cmd.act.valid) begin
      int fb;
      fb                = flat_cmd(cmd.act.rank, cmd.act.bg, cmd.act.ba);
      row_open_now[fb]  = 1'b1;
      row_now[fb]       = int'(cmd.act.row);
      row_act_at[fb]    = cycle;
      row_cas_count[fb] = 0;
      row_last_cas[fb]  = -1;
    end
    if (cmd.cas.valid) begin
      int fb;
      fb = flat_cmd(cmd.cas.rank, cmd.cas.bg, cmd.cas.ba);
      row_cas_count[fb]++;
      row_last_cas[fb] = cycle;
      if (cmd.cas.ap) begin
        row_open_now[fb] = 1'b0;
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Hits of one row. At product size the lines alternate two bank groups so
  // that a stream alone can issue a CAS every cycle.
  function automatic void add_stream(req_op_e op, int unsigned rank, int unsigned bg_a,
                                     int unsigned bg_b, int unsigned ba, int unsigned row,
                                     int unsigned src, int unsigned target);
    stream_t s;
    s.op     = op;
    s.rank   = rank;
    s.bg_a   = (BANKS > 4) ? bg_a : 0;
    s.bg_b   = (BANKS > 4) ? bg_b : 0;
    s.spread = 1'b0;
    s.ba     = (BANKS > 4) ? ba : ba % BANKS;
    s.row    = row;
    s.src    = src;
    s.target = target;
    s.lines  = 0;
    streams.push_back(s);
  endfunction

  function automatic req_t stream_line(int k);
    req_t        r;
    int unsigned line;
    line = streams[k].lines;
    if (streams[k].spread) begin
      r = make_req(
          streams[k].op,
          streams[k].rank,
          line % 4,
          streams[k].ba,
          streams[k].row,
          (line / 4) % 128,
          0,
          streams[k].src
      );
    end else begin
      r = make_req(
          streams[k].op,
          streams[k].rank,
          (line % 2) ? streams[k].bg_b : streams[k].bg_a,
          streams[k].ba,
          streams[k].row,
          (line / 2) % 128,
          0,
          streams[k].src
      );
    end
    streams[k].lines++;
    return r;
  endfunction

  // One request a cycle, from the stream furthest below its target
  function automatic void feed_streams();
    int best;
    int best_gap;
    if (pending_q.size() != 0) begin
      return;
    end
    best     = -1;
    best_gap = 0;
    foreach (streams[k]) begin
      int gap;
      gap = int'(streams[k].target) - int'(queued_of(streams[k].src));
      if (gap > best_gap) begin
        best     = k;
        best_gap = gap;
      end
    end
    if (best >= 0) begin
      pending_q.push_back(stream_line(best));
    end
  endfunction

  // Rows closed by a ZQCS of every rank, so that each phase sees every row
  // from its ACT
  task automatic rules_begin(string name);
    begin_phase(name);
    sched_defaults();
    cfg_bus.cfg.sched.sched_phase = 8'd64;
    cfg_bus.cfg.sched.row_idle    = 8'd16;
    cfg_bus.cfg.sched.row_run     = 8'd32;
    cfg_bus.cfg.sched.page_idle   = 8'd32;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_bus.cfg.port_qos[p].rate_guar = '0;
      cfg_bus.cfg.port_qos[p].wr_res    = '0;
    end
    insert_gap_pct = 0;
    push_init(MNT_ZQCS, cfg_bus.cfg.geom.two_ranks ? 3 : 1, 0, 1'b1);
    wait_until_idle(2000);
    repeat (span_of(cfg_bus.cfg.timing.t_zqcs, PHASE_MNT, PHASE_ACT) + 4) @(negedge clk);
    clear_trace();
    rules_clear();
    errors_before = errors;
    phase_skipped = 1'b0;
  endtask

  // The first ten failures of each phase are printed
  function automatic void rule_check(bit cond, string what);
    if (!cond) begin
      errors++;
      if (errors - errors_before <= 10) begin
        $display("[%s] cycle %0d: %s", phase_name, cycle, what);
      end
    end
  endfunction

  function automatic void rules_end();
    if (phase_skipped) begin
      return;
    end
    $display("[tb]   %0s: %0d errors", (errors == errors_before) ? "pass" : "FAIL",
             errors - errors_before);
  endfunction

  task automatic rules_step();
    step();
    rules_trace();
  endtask

  // ==========================================================================
  // Phase length
  // ==========================================================================
  // Reads and writes of both ranks stay queued throughout, all row hits in
  // their own banks, and no watermark, pressing or guaranteed-rate rule
  // applies. Every direction phase then holds SCHED_PHASE CAS and turns,
  // because a phase keeps its direction until a rule turns it and holds at
  // most SCHED_PHASE CAS while the other direction has work.
  task automatic test_rules_phase_length(int unsigned phase_cas, int unsigned batch);
    int unsigned feed_cycles;
    int unsigned n;
    rules_begin($sformatf("rules: phase length, SCHED_PHASE %0d, RANK_BATCH %0d", phase_cas, batch
                ));
    cfg_bus.cfg.sched.sched_phase = 8'(phase_cas);
    cfg_bus.cfg.sched.rank_batch  = 8'(batch);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_bus.cfg.port_qos[p].wr_res = 6'(ENTRIES);
    end
    if (ENTRIES > 8) begin
      for (int r = 0; r < int'(RANKS); r++) begin
        add_stream(OP_READ, r, 0, 2, 0, 5, r, 10);
        add_stream(OP_WRITE, r, 1, 3, 1, 6, 2 + r, 10);
      end
    end else begin
      add_stream(OP_READ, 0, 0, 0, 0, 5, 0, 4);
      add_stream(OP_WRITE, 0, 0, 0, 1, 6, 2, 3);
    end
    feed_cycles = 3000;
    feed_from = cycle + 200;
    feed_until = cycle + feed_cycles;
    n = 0;
    while ((n < feed_cycles) || (!tb_idle() && (n < feed_cycles + 20000))) begin
      if (n < feed_cycles) begin
        feed_streams();
      end
      rules_step();
      n++;
      if (run_closed) begin
        check_phase_run(phase_cas);
        if ((RANKS > 1) && (cycle < feed_until)) begin
          check_turn_rank();
        end
      end
      rules_rows();
    end
    rule_check(n < feed_cycles + 20000, "drain timed out");
    $display(
        "[tb]   %0d direction phases with the other direction working throughout, %0d checked for length",
        dir_runs_full, dir_runs_checked);
    rule_check(dir_runs_full >= 8, $sformatf(
               "start state: %0d direction phases with the other direction working throughout, fewer than 8",
               dir_runs_full
               ));
  endtask

  function automatic string dir_name(bit write);
    string name;
    name = write ? "write" : "read";
    return name;
  endfunction

  // Writes start on the rank of the last read batch, and reads on the rank
  // written least recently (specification, Direction rules). A pressing
  // entry names its own rank, so such turns are left out.
  function automatic void check_turn_rank();
    int unsigned expected;
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live && pressing_ref(i)) begin
        return;
      end
    end
    if (cmd.cas.write) begin
      expected = rank_closed_rank;
    end else begin
      expected = (last_write_at[0] <= last_write_at[1]) ? 0 : 1;
    end
    if (work_of(cmd.cas.write, int'(expected)) != 0) begin
      rule_check(int'(cmd.cas.rank) == expected, $sformatf(
                 "%s phase started on rank %0d, not rank %0d",
                 dir_name(
                     cmd.cas.write
                 ),
                 cmd.cas.rank,
                 expected
                 ));
    end
  endfunction

  function automatic void check_phase_run(int unsigned phase_cas);
    string dir;
    dir = dir_name(run_closed_write);
    rule_check(run_closed_work <= phase_cas, $sformatf(
               "%s phase ended at %0d held %0d CAS while the other direction had work, SCHED_PHASE %0d",
               dir,
               run_closed_last,
               run_closed_work,
               phase_cas
               ));
    if (run_closed_full) begin
      dir_runs_full++;
    end

    // The 8-entry queue can run dry of ready entries of a direction, which
    // ends a phase early, so the exact length is checked at product size.
    // While the queue fills and drains a watermark may turn a phase, so only
    // phases between the first 200 cycles and the end of the feed count.
    if (run_closed_full && run_closed_own_left && (ENTRIES > 8) &&
        (run_closed_first >= feed_from) &&
        (run_closed_last < feed_until)) begin
      dir_runs_checked++;
      rule_check(run_closed_length == phase_cas, $sformatf(
                 "%s phase ended at %0d held %0d CAS with both directions working throughout, SCHED_PHASE %0d",
                 dir,
                 run_closed_last,
                 run_closed_length,
                 phase_cas
                 ));
    end
  endfunction

  // ==========================================================================
  // Rank batches inside a phase
  // ==========================================================================
  // Both ranks hold reads and writes throughout. A rank batch that ends by
  // its length before the phase is due to turn is followed by the other
  // rank's batch in the same direction, and that batch is the one announced
  // on batch_hint when the batch starts.
  task automatic test_rules_rank_follow();
    int unsigned batch;
    int unsigned follows;
    int unsigned announced;
    int unsigned n;
    bit          cur_write_last;
    int unsigned cur_rank_last;
    longint      started_at;
    int unsigned started_count;
    bit          low_writes;
    bit          low_writes_ended;
    rules_begin("rules: the other rank's batch follows inside a phase");
    if (RANKS < 2) begin
      $display("[tb]   not run: with one rank every batch of a phase is on that rank");
      phase_skipped = 1'b1;
      return;
    end
    batch = 16;
    cfg_bus.cfg.sched.sched_phase = 8'd128;
    cfg_bus.cfg.sched.rank_batch = 8'(batch);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_bus.cfg.port_qos[p].wr_res = 6'(ENTRIES);
    end
    for (int r = 0; r < 2; r++) begin
      add_stream(OP_READ, r, 0, 2, 0, 5, r, 10);
      add_stream(OP_WRITE, r, 1, 3, 1, 6, 2 + r, 10);
    end
    follows        = 0;
    announced      = 0;
    cur_write_last = batch_hint.cur_write;
    cur_rank_last  = int'(batch_hint.cur_rank);
    started_at     = -1;
    started_count  = 0;
    low_writes     = 1'b0;
    n              = 0;
    while ((n < 3000) || (!tb_idle() && (n < 23000))) begin
      if (n < 3000) begin
        feed_streams();
      end
      rules_step();
      n++;
      low_writes_ended = low_writes;

      // The announcement is read one cycle after the batch starts, and only
      // where the phase has room for two more batches, so that no turn of
      // the phase is due
      if ((started_at >= 0) && (cycle == started_at + 1)) begin
        if ((started_count + 2 * batch <= 128) && !(batch_hint.cur_write && low_writes) && (work_of(
                batch_hint.cur_write, 1 - int'(batch_hint.cur_rank)
            ) != 0)) begin
          announced++;
          rule_check(
              (batch_hint.next_write == batch_hint.cur_write) &&
                         (batch_hint.next_rank != batch_hint.cur_rank),
              $sformatf(
              "%s batch of rank %0d started %0d CAS into the phase and announced a %s batch of rank %0d",
              dir_name(
                  batch_hint.cur_write
              ),
              batch_hint.cur_rank,
              started_count,
              dir_name(
                  batch_hint.next_write
              ),
              batch_hint.next_rank
              ));
        end
        started_at = -1;
      end
      if ((batch_hint.cur_write != cur_write_last) || (int'(batch_hint.cur_rank) != cur_rank_last))
          begin
        // Writes turn to reads at WM_LOW, counted less the ready writes of
        // the batch's rank (specification, Next batch and row preparation),
        // so such write batches are left out, with two writes of margin for
        // the scheduler's lag
        started_at = cycle;
        low_writes = batch_hint.cur_write &&
            (work_of(1'b1) <=
             work_of(1'b1, int'(batch_hint.cur_rank)) + int'(cfg_bus.cfg.sched.wm_low) + 2);
        started_count = (dir_open && (dir_write == batch_hint.cur_write)) ? dir_length : 0;
      end
      cur_write_last = batch_hint.cur_write;
      cur_rank_last  = int'(batch_hint.cur_rank);

      if (rank_closed && (rank_closed_length == batch) && rank_closed_other_left &&
          (rank_closed_dir_length < 128) && !(rank_closed_write && low_writes_ended)) begin
        follows++;
        rule_check(!run_closed && (int'(cmd.cas.rank) != rank_closed_rank), $sformatf(
                   "%s batch of rank %0d ended by its length %0d CAS into the phase, and the next CAS is a %s of rank %0d",
                   dir_name(
                       rank_closed_write
                   ),
                   rank_closed_rank,
                   rank_closed_dir_length,
                   dir_name(
                       cmd.cas.write
                   ),
                   cmd.cas.rank
                   ));
      end
      rules_rows();
    end
    rule_check(n < 23000, "drain timed out");
    $display(
        "[tb]   %0d batches ended by length with the other rank working, %0d announcements checked",
        follows, announced);
    rule_check(follows >= 8, $sformatf(
               "start state: %0d batches ended by length with the other rank working, fewer than 8",
               follows
               ));
    rule_check(announced >= 8, $sformatf(
               "start state: %0d batch starts with room left in the phase, fewer than 8", announced
               ));
  endtask

  // ==========================================================================
  // Row runs and row idle
  // ==========================================================================
  // Bank X of rank 0 holds stream A (port 0, row 10), whose lines arrive in
  // bursts of three every 15 cycles, and one read of port 1 for
  // row 20 at all times. Port 2 reads other banks of rank 0 and port 3 reads
  // rank 1, so the rank-0 batch goes on between A's bursts and the ranks
  // alternate. While rank 0 has the batch, A's row (at least two CAS, the
  // last within ROW_IDLE) must not be closed for port 1. Once rank 0's batch
  // has ended, a row change for an older port-1 read must be done while
  // rank 1 carries the bus.
  task automatic test_rules_row_idle();
    int          fb;
    int unsigned slack;
    int unsigned windows;
    int unsigned lapses;
    int unsigned n;
    int unsigned a_lines;
    longint      lapse_due;
    int unsigned lapse_row;
    bit          rank0_cur;
    bit          rank0_cur_last;
    bit          closes_fb;
    longint      suspect_at;
    longint      suspect_last;
    int unsigned suspect_row;
    int unsigned suspect_count;
    rules_begin("rules: row idle protection and its lapse");
    fb = (BANKS > 4) ? 6 : 1;
    cfg_bus.cfg.sched.rank_batch = (RANKS > 1) ? 8'd24 : 8'd0;
    add_stream(OP_READ, 0, 0, 2, 0, 5, 2, (ENTRIES > 8) ? 8 : 2);
    if (RANKS > 1) begin
      add_stream(OP_READ, 1, 0, 2, 0, 5, 3, 8);
    end

    // The owner follows the queue through two stages and the PRE is
    // registered once more, so a PRE up to three cycles late is accepted
    slack          = 3;
    suspect_at     = -1;
    windows        = 0;
    lapses         = 0;
    a_lines        = 0;
    lapse_due      = -1;
    lapse_row      = 0;
    rank0_cur_last = 1'b0;
    n              = 0;
    while ((n < 4000) || (!tb_idle() && (n < 24000))) begin
      if (n < 4000) begin
        if (((n % 15) < 3) && (pending_q.size() == 0)) begin
          pending_q.push_back(make_req(OP_READ, 0, fb % 16 / 4, fb % 4, 10, a_lines % 128, 0, 0));
          a_lines++;
        end else if ((queued_of(1) == 0) && (pending_q.size() == 0)) begin
          pending_q.push_back(make_req(OP_READ, 0, fb % 16 / 4, fb % 4, 20, n % 128, 0, 1));
        end else begin
          feed_streams();
        end
      end
      rules_step();
      n++;
      rank0_cur = (batch_hint.cur_rank == 0);
      closes_fb = cmd.pre.valid && (int'(cmd.pre.rank) == fb / 16) &&
          (cmd.pre.all || (flat_cmd(cmd.pre.rank, cmd.pre.bg, cmd.pre.ba) == fb));

      // Protected row closed for an owner that is not pressing. A batch may
      // end up to two cycles before the hint shows it, so the PRE is judged
      // two cycles later.
      if ((suspect_at >= 0) && (cycle == suspect_at + 2)) begin
        rule_check(!rank0_cur || (rank_current_since > suspect_last), $sformatf(
                   "row %0d of bank %0d closed at %0d, %0d cycles after its last CAS, after %0d CAS, while rank 0 had the batch and no pressing entry waited (ROW_IDLE %0d)",
                   suspect_row,
                   fb,
                   suspect_at,
                   suspect_at - suspect_last,
                   suspect_count,
                   cfg_bus.cfg.sched.row_idle
                   ));
        suspect_at = -1;
      end
      if (closes_fb && row_open_now[fb] && (row_cas_count[fb] >= 2) &&
          (row_cas_count[fb] < cfg_bus.cfg.sched.row_run) &&
          (cycle - row_last_cas[fb] + slack <= longint'(cfg_bus.cfg.sched.row_idle)) &&
          rank0_cur && (rank_current_since <= row_last_cas[fb]) &&
          (other_row_entry(
              fb, 1'b1
          ) < 0)) begin
        suspect_at    = cycle;
        suspect_last  = row_last_cas[fb];
        suspect_row   = row_now[fb];
        suspect_count = row_cas_count[fb];
      end

      // Cycles in which the protection decides: a protected row, no hit
      // queued, and port 1's read waiting for another row
      if (rank0_cur && row_open_now[fb] && (row_cas_count[fb] >= 2) &&
          (row_cas_count[fb] < cfg_bus.cfg.sched.row_run) &&
          (cycle - row_last_cas[fb] + slack <= longint'(cfg_bus.cfg.sched.row_idle)) &&
          !hit_queued(
              fb
          ) && (other_row_entry(
              fb
          ) >= 0)) begin
        windows++;
      end

      // Lapse. Once rank 0's batch has ended, an oldest entry of bank X for
      // another row owns the bank, so the PRE is due as soon as it is legal,
      // plus two owner stages, two pick stages and the registered batch
      // state. A rank-0 CAS before then means the rank-1 batch was too short
      // to owe the change.
      if (lapse_due >= 0) begin
        if (closes_fb) begin
          lapses++;
          lapse_due = -1;
        end else if (cmd.cas.valid && (cmd.cas.rank == 0)) begin
          lapse_due = -1;
        end else if (cycle > lapse_due) begin
          rule_check(1'b0, $sformatf(
                     "row %0d of bank %0d still open %0d cycles after it could close, rank 0's batch over and an older entry for another row waiting",
                     lapse_row,
                     fb,
                     cycle - lapse_due + 6
                     ));
          lapse_due = -1;
        end
      end
      if ((RANKS > 1) && rank0_cur_last && !rank0_cur && row_open_now[fb] &&
          (row_last_cas[fb] >= 0) && !closes_fb) begin
        int oldest;
        oldest = oldest_of(fb);
        if ((oldest >= 0) && (rec[oldest].req.row != row_now[fb])) begin
          longint legal;
          legal     = pre_legal_at(row_act_at[fb], row_last_cas[fb]);
          lapse_due = ((legal > cycle) ? legal : cycle) + 6;
          lapse_row = row_now[fb];
        end
      end
      rank0_cur_last = rank0_cur;
      rules_rows();
    end
    rule_check(n < 24000, "drain timed out");
    $display(
        "[tb]   %0d cycles with a protected row and another row waiting, %0d row changes after a batch end",
        windows, lapses);
    rule_check(windows >= 20, $sformatf(
               "start state: %0d cycles with a protected row and another row waiting, fewer than 20",
               windows
               ));
    if (RANKS > 1) begin
      rule_check(
          lapses >= 3, $sformatf(
          "start state: %0d row changes owed after rank 0's batch ended, fewer than 3", lapses));
    end
  endtask

  // A flood of misses: every row of bank Y serves one read and the next
  // read, for another row, is already queued. ROW_IDLE is 64, so a
  // protected row would stay open 64 cycles, but a row that served one CAS
  // is never protected and closes once its PRE is legal.
  task automatic test_rules_one_cas();
    int          fb;
    int unsigned checked;
    int unsigned n;
    int unsigned miss_row;
    longint      due;
    rules_begin("rules: a row that served one CAS is never protected");
    fb = (BANKS > 4) ? 13 : 1;
    cfg_bus.cfg.sched.row_idle = 8'd64;
    cfg_bus.cfg.sched.rank_batch = (RANKS > 1) ? 8'd24 : 8'd0;
    add_stream(OP_READ, 0, 0, 2, 0, 5, 2, (ENTRIES > 8) ? 8 : 3);
    if (RANKS > 1) begin
      add_stream(OP_READ, 1, 0, 2, 0, 5, 3, 8);
    end
    checked  = 0;
    miss_row = 100;
    due      = -1;
    n        = 0;
    while ((n < 4000) || (!tb_idle() && (n < 24000))) begin
      if (n < 4000) begin
        if ((queued_of(0) < 2) && (pending_q.size() == 0)) begin
          pending_q.push_back(make_req(
                              OP_READ, 0, fb % 16 / 4, fb % 4, miss_row, miss_row % 128, 0, 0));
          miss_row++;
        end else begin
          feed_streams();
        end
      end
      rules_step();
      n++;

      if ((due >= 0) && cmd.pre.valid && (int'(cmd.pre.rank) == fb / 16) &&
          (cmd.pre.all || (flat_cmd(
              cmd.pre.rank, cmd.pre.bg, cmd.pre.ba
          ) == fb))) begin
        due = -1;
      end
      if ((due >= 0) && (cycle > due)) begin
        rule_check(1'b0, $sformatf(
                   "row %0d of bank %0d, one CAS at %0d, still open at %0d with another row queued (ROW_IDLE %0d)",
                   row_now[fb],
                   fb,
                   row_last_cas[fb],
                   cycle,
                   cfg_bus.cfg.sched.row_idle
                   ));
        due = -1;
      end
      rules_rows();

      // The PRE is due once legal, plus the owner stages and the command
      // register
      if (cmd.cas.valid && (flat_cmd(
              cmd.cas.rank, cmd.cas.bg, cmd.cas.ba
          ) == fb) && (row_cas_count[fb] == 1) && (other_row_entry(
              fb
          ) >= 0)) begin
        checked++;
        due = pre_legal_at(row_act_at[fb], cycle) + 4;
      end
    end
    rule_check(n < 24000, "drain timed out");
    $display("[tb]   %0d one-CAS rows with another row queued", checked);
    rule_check(checked >= 20, $sformatf(
               "start state: %0d one-CAS rows with another row queued", checked));
  endtask

  // ==========================================================================
  // Idle page close
  // ==========================================================================
  // Adaptive policy. Stream A reads one row of bank X in bursts of four with
  // a gap of twelve cycles, six bursts a row, then nothing for 120 cycles,
  // and moves to the next row. Other banks carry reads throughout. A row is
  // closed only after PAGE_IDLE cycles without a CAS and without a queued
  // hit, and never because no hit is queued at that moment.
  task automatic test_rules_page_idle();
    int          fb;
    int unsigned slack;
    int unsigned closes;
    int unsigned n;
    int unsigned a_lines;
    int unsigned rows;
    longint      next_at;
    int unsigned burst;
    int unsigned in_burst;
    rules_begin("rules: idle page close under the adaptive policy");
    fb    = (BANKS > 4) ? 6 : 1;

    // The idle count and the PRE pick are registered, so a close up to three
    // cycles early or four late is accepted
    slack = 3;
    cfg_bus.cfg.sched.page_policy = PAGE_ADAPTIVE;
    add_stream(OP_READ, 0, 0, 2, 0, 5, 2, (ENTRIES > 8) ? 8 : 3);
    if (RANKS > 1) begin
      add_stream(OP_READ, 1, 0, 2, 0, 5, 3, 8);
    end
    closes   = 0;
    a_lines  = 0;
    rows     = 0;
    burst    = 0;
    in_burst = 0;
    next_at  = cycle + 20;
    n        = 0;
    while ((rows < 3) || (cycle < next_at) || (!tb_idle() && (n < 20000))) begin
      if (rows < 3) begin
        if ((cycle >= next_at) && (pending_q.size() == 0)) begin
          pending_q.push_back(make_req(
                              OP_READ, 0, fb % 16 / 4, fb % 4, 40 + rows, a_lines % 128, 0, 0));
          a_lines++;
          in_burst++;
          if (in_burst == 4) begin
            in_burst = 0;
            burst++;
            next_at = cycle + 12;
            if (burst == 6) begin
              burst = 0;
              rows++;
              next_at = cycle + 120;
            end
          end
        end else if (cycle < next_at) begin
          feed_streams();
        end
      end
      rules_step();
      n++;

      // Closed early: auto-precharge or PRE while no other row is wanted
      if (row_open_now[fb] && (other_row_entry(fb) < 0)) begin
        if (cmd.cas.valid && cmd.cas.ap && (flat_cmd(
                cmd.cas.rank, cmd.cas.bg, cmd.cas.ba
            ) == fb)) begin
          rule_check(1'b0, $sformatf(
                     "row %0d of bank %0d auto-precharged with no other row wanted", row_now[fb], fb
                     ));
        end
        if (cmd.pre.valid && (int'(cmd.pre.rank) == fb / 16) && (cmd.pre.all || (flat_cmd(
                cmd.pre.rank, cmd.pre.bg, cmd.pre.ba
            ) == fb))) begin
          closes++;
          rule_check(cycle - row_last_cas[fb] + slack >= longint'(cfg_bus.cfg.sched.page_idle),
                     $sformatf(
                     "row %0d of bank %0d closed %0d cycles after its last CAS, PAGE_IDLE %0d",
                     row_now[fb],
                     fb,
                     cycle - row_last_cas[fb],
                     cfg_bus.cfg.sched.page_idle
                     ));
        end
      end

      // Idle for PAGE_IDLE cycles with no hit queued
      if (row_open_now[fb] && (row_last_cas[fb] >= 0) && !hit_queued(
              fb
          ) && (cycle == row_last_cas[fb] + longint'(cfg_bus.cfg.sched.page_idle) + 5)) begin
        rule_check(1'b0, $sformatf(
                   "row %0d of bank %0d still open %0d cycles after its last CAS with no hit queued, PAGE_IDLE %0d",
                   row_now[fb],
                   fb,
                   cycle - row_last_cas[fb],
                   cfg_bus.cfg.sched.page_idle
                   ));
      end
      rules_rows();
      if (n > 40000) begin
        break;
      end
    end
    rule_check(n <= 40000, "drain timed out");
    for (int r = 0; r < 3; r++) begin
      rule_check(count_act(fb, 40 + r) == 1, $sformatf(
                 "row %0d of bank %0d opened %0d times for its six bursts",
                 40 + r,
                 fb,
                 count_act(
                     fb, 40 + r
                 )
                 ));
    end
    $display("[tb]   %0d idle closes of bank %0d, rows opened %0d, %0d, %0d times", closes, fb,
             count_act(fb, 40), count_act(fb, 41), count_act(fb, 42));
    rule_check(closes >= 3, $sformatf(
               "%0d idle closes of bank %0d, fewer than the three rows", closes, fb));
  endtask

  // ==========================================================================
  // Phase cap into writes on held rows
  // ==========================================================================
  // Ports 0, 1 and 3 read. Port 0 reads row 5 of bank 0 of every bank group
  // of rank 0, and port 2 writes row 9 of the same banks, so its writes wait
  // on rows held by port 0's read batch. No watermark, guaranteed-rate or
  // pressing rule turns the reads, only the phase cap. After SCHED_PHASE
  // read CAS with writes waiting, the next CAS is a write (the idle exit does
  // not undo the write batch before its first CAS), and it follows the last
  // read within PRE, ACT and CAS of a held bank.
  task automatic test_rules_cap_to_writes();
    int unsigned phase_cas;
    longint      bound;
    longint      cap_at;
    bit          hint_turned;
    int unsigned turns;
    int unsigned held_turns;
    longint      worst;
    longint      worst_wait;
    int unsigned first;
    int unsigned n;
    int unsigned w_lines;
    int unsigned caps;
    rules_begin("rules: phase cap turns to writes on rows held by the last read batch");
    phase_cas = 64;
    cfg_bus.cfg.sched.sched_phase = 8'(phase_cas);
    cfg_bus.cfg.port_qos[2].wr_res = (ENTRIES > 8) ? 6'd4 : 6'd1;

    // Read to PRE, PRE to ACT and ACT to CAS of the held bank, three cycles
    // a command for the two owner stages and the pick register, and three
    // for the batch end and the owner's move to the write batch
    bound = span_of(cfg_bus.cfg.timing.al + cfg_bus.cfg.timing.t_rtp, PHASE_CAS, PHASE_PRE) +
        span_of(cfg_bus.cfg.timing.t_rp, PHASE_PRE, PHASE_ACT) +
        span_of(cfg_bus.cfg.timing.t_rcd, PHASE_ACT, PHASE_CAS) + 3 * 3 + 3;

    // At the proof size two ports read, one in each bank
    if (ENTRIES > 8) begin
      add_stream(OP_READ, 0, 0, 0, 0, 5, 0, 12);
      streams[0].spread = 1'b1;
      add_stream(OP_READ, 0, 0, 2, 2, 5, 1, 12);
      add_stream(OP_READ, RANKS - 1, 1, 3, 3, 5, 3, 12);
    end else begin
      add_stream(OP_READ, 0, 0, 0, 0, 5, 0, 3);
      add_stream(OP_READ, 0, 0, 0, 1, 5, 1, 3);
    end
    first       = next_serial;
    w_lines     = 0;
    caps        = 0;
    cap_at      = -1;
    hint_turned = 1'b0;
    turns       = 0;
    held_turns  = 0;
    worst       = 0;
    n           = 0;
    while ((n < 5000) || (!tb_idle() && (n < 25000))) begin
      if (n < 5000) begin
        if ((queued_of(2) < ((ENTRIES > 8) ? 6 : 2)) && (pending_q.size() == 0)) begin
          pending_q.push_back(
              make_req(OP_WRITE, 0, (BANKS > 4) ? w_lines % 4 : 0, 0, 9, (w_lines / 4) % 128, 0, 2
              ));
          w_lines++;
        end else begin
          feed_streams();
        end
      end
      rules_step();
      n++;

      if (cap_at >= 0) begin
        if (cmd.cas.valid && !cmd.cas.write) begin
          rule_check(1'b0, $sformatf(
                     "read CAS at %0d after the read phase reached SCHED_PHASE %0d at %0d with writes waiting",
                     cycle,
                     phase_cas,
                     cap_at
                     ));
          cap_at = -1;
        end else if (cmd.cas.valid) begin
          turns++;
          if (cycle - cap_at > worst) begin
            worst = cycle - cap_at;
          end
          cap_at = -1;
        end else if (cycle > cap_at + bound) begin
          rule_check(1'b0, $sformatf(
                     "no write CAS within %0d cycles of the read phase reaching SCHED_PHASE at %0d",
                     bound,
                     cap_at
                     ));
          cap_at = -1;
        end else if (batch_hint.cur_write) begin
          hint_turned = 1'b1;
        end else if (hint_turned) begin
          rule_check(1'b0, $sformatf(
                     "write batch after the phase cap at %0d undone before its first CAS", cap_at));
          cap_at = -1;
        end
      end
      if (cmd.cas.valid && !cmd.cas.write && cas_other_work && dir_full &&
          (dir_length_work == phase_cas)) begin
        int held;
        cap_at      = cycle;
        hint_turned = 1'b0;
        caps++;
        held = 0;
        for (int i = 0; i < ENTRIES; i++) begin
          int fb;
          fb = flat_of(rec[i].req);
          if (rec[i].live && (rec[i].req.src == 2) && row_open_now[fb] &&
              (row_now[fb] != rec[i].req.row) && (row_last_cas[fb] >= cycle - 8)) begin
            held = 1;
          end
        end
        held_turns += held;
      end
      rules_rows();
    end
    rule_check(n < 25000, "drain timed out");
    worst_wait = 0;
    for (int unsigned s = first; s < next_serial; s++) begin
      if (wait_of.exists(s) && (wait_of[s] > worst_wait) && (cas_at.exists(s))) begin
        worst_wait = wait_of[s];
      end
    end
    $display(
        "[tb]   %0d read phases reached SCHED_PHASE with writes waiting, %0d with a write's row held by a read of the last 8 cycles, %0d turned to writes",
        caps, held_turns, turns);
    $display(
        "[tb]   first write CAS at most %0d cycles after the last read (bound %0d), longest wait %0d",
        worst, bound, worst_wait);
    rule_check(turns >= 5, $sformatf(
               "%0d read phases reached SCHED_PHASE and turned to writes", turns));

    // At the proof size the write rows may be open when the cap comes, so the
    // held case is required at product size only
    if (ENTRIES > 8) begin
      rule_check(held_turns >= 2, $sformatf(
                 "start state: %0d phase caps with port 2's rows held by a recent read", held_turns
                 ));
    end
    rule_check(
        worst_wait < longint'(cfg_bus.cfg.sched.age_thresh), $sformatf(
        "an entry waited %0d cycles, to AGE_THRESH %0d", worst_wait, cfg_bus.cfg.sched.age_thresh));
  endtask

  // ==========================================================================
  // Row run hand-over
  // ==========================================================================
  // One rank, no writes. Port 0 keeps many reads of row 10 of bank X queued,
  // port 2 is at its read quota with reads of row 20. Once a row has served
  // ROW_RUN CAS with the other row waiting, the oldest entry for the other
  // row takes the bank, and no entry waits until it is urgent.
  task automatic test_rules_row_run(string setting = "");
    int          fb;
    int unsigned quota;
    int unsigned runs_seen;
    int unsigned n;
    bit          run_due;
    int unsigned due_row;
    int          due_next;
    longint      worst_wait;
    int unsigned first;
    rules_begin({"rules: the bank changes hands after ROW_RUN CAS", setting});
    fb        = (BANKS > 4) ? 6 : 1;
    quota     = (ENTRIES > 8) ? 4 : 2;
    first     = next_serial;
    runs_seen = 0;
    run_due   = 1'b0;
    due_row   = 0;
    due_next  = -1;
    n         = 0;
    for (int i = 0; i < 8; i++) begin
      void'(push_req(make_req(OP_READ, 0, fb % 16 / 4, fb % 4, 10, i, 0, 0)));
    end
    while ((n < 4000) || (!tb_idle() && (n < 24000))) begin
      if ((n < 4000) && (pending_q.size() == 0)) begin
        if (queued_of(2) < quota) begin
          pending_q.push_back(make_req(OP_READ, 0, fb % 16 / 4, fb % 4, 20, (n / 2) % 128, 0, 2));
        end else if (queued_of(0) < ((ENTRIES > 8) ? 16 : 5)) begin
          pending_q.push_back(make_req(OP_READ, 0, fb % 16 / 4, fb % 4, 10, (n / 2 + 64) % 128, 0, 0
                              ));
        end
      end
      rules_step();
      n++;

      // Two picks may already be in flight when the run reaches ROW_RUN
      if (run_due && row_open_now[fb] && (row_now[fb] == due_row) && cmd.cas.valid && (flat_cmd(
              cmd.cas.rank, cmd.cas.bg, cmd.cas.ba
          ) == fb) && (row_cas_count[fb] + 1 > cfg_bus.cfg.sched.row_run + 2)) begin
        rule_check(1'b0, $sformatf(
                   "row %0d of bank %0d served %0d CAS with another row waiting since its CAS %0d (ROW_RUN)",
                   due_row,
                   fb,
                   row_cas_count[fb] + 1,
                   cfg_bus.cfg.sched.row_run
                   ));
        run_due = 1'b0;
      end
      if (run_due && cmd.act.valid && (flat_cmd(cmd.act.rank, cmd.act.bg, cmd.act.ba) == fb)) begin
        rule_check((due_next < 0) || (int'(cmd.act.row) == due_next), $sformatf(
                   "bank %0d opened row %0d after the run, not row %0d of the oldest waiting entry",
                   fb,
                   cmd.act.row,
                   due_next
                   ));
        runs_seen++;
        run_due = 1'b0;
      end

      // A row closed short of ROW_RUN while its hits were queued, for an
      // owner that is not pressing
      if (cmd.pre.valid && (flat_cmd(
              cmd.pre.rank, cmd.pre.bg, cmd.pre.ba
          ) == fb) && row_open_now[fb] && (row_cas_count[fb] < cfg_bus.cfg.sched.row_run) &&
              hit_seen(
              fb, 6
          ) && (other_row_entry(
              fb, 1'b1
          ) < 0)) begin
        rule_check(1'b0, $sformatf(
                   "row %0d of bank %0d closed after %0d CAS with hits queued and no pressing entry (ROW_RUN %0d)",
                   row_now[fb],
                   fb,
                   row_cas_count[fb],
                   cfg_bus.cfg.sched.row_run
                   ));
      end
      rules_rows();

      if (cmd.cas.valid && (flat_cmd(
              cmd.cas.rank, cmd.cas.bg, cmd.cas.ba
          ) == fb) && (row_cas_count[fb] == cfg_bus.cfg.sched.row_run)) begin
        int other;
        other = other_row_entry(fb);
        if ((other >= 0) && (rec[other].inserted <= cycle - 4)) begin
          run_due  = 1'b1;
          due_row  = row_now[fb];
          due_next = int'(rec[other].req.row);
        end
      end
    end
    rule_check(n < 24000, "drain timed out");
    worst_wait = 0;
    for (int unsigned s = first; s < next_serial; s++) begin
      if (wait_of.exists(s) && (wait_of[s] > worst_wait)) begin
        worst_wait = wait_of[s];
      end
    end
    $display("[tb]   %0d hand-overs after ROW_RUN, longest wait %0d", runs_seen, worst_wait);
    rule_check(runs_seen >= 5, $sformatf("%0d hand-overs after ROW_RUN, fewer than 5", runs_seen));
    rule_check(
        worst_wait < longint'(cfg_bus.cfg.sched.age_thresh), $sformatf(
        "an entry waited %0d cycles, to AGE_THRESH %0d", worst_wait, cfg_bus.cfg.sched.age_thresh));
  endtask

  // The row run phase again with one rank configured. GEOM.TWO_RANKS is
  // written only while the scheduler is in reset, as the register allows.
  task automatic test_rules_row_run_one_rank();
    if (!cfg_bus.cfg.geom.two_ranks) begin
      begin_phase("rules: the bank changes hands after ROW_RUN CAS, one rank configured");
      $display("[tb]   not run: one rank is configured already, as in the phase before");
      phase_skipped = 1'b1;
      return;
    end
    @(negedge clk);
    rst_n = 1'b0;
    cfg_bus.cfg.geom.two_ranks = 1'b0;
    apply_reset(4);
    bring_up();
    repeat (span_of(cfg_bus.cfg.timing.t_zqinit, PHASE_MNT, PHASE_ACT) + 16) @(negedge clk);
    test_rules_row_run(", one rank configured");
  endtask

  // ==========================================================================
  // Entry
  // ==========================================================================
  // +rules_only=<n> runs phase n alone
  task automatic rules_run();
    int only;
    if (!$value$plusargs("rules_only=%d", only)) begin
      only = 0;
    end
    ref_period = 0;
    repeat (span_of(cfg_bus.cfg.timing.t_zqinit, PHASE_MNT, PHASE_ACT) + 16) @(negedge clk);
    for (int k = 1; k <= 9; k++) begin
      if ((only != 0) && (only != k)) begin
        continue;
      end
      case (k)
        1: test_rules_phase_length(64, 16);
        2: test_rules_phase_length(16, 32);
        3: test_rules_rank_follow();
        4: test_rules_row_idle();
        5: test_rules_one_cas();
        6: test_rules_page_idle();
        7: test_rules_cap_to_writes();
        8: test_rules_row_run();
        default: test_rules_row_run_one_rank();
      endcase
      rules_end();
    end
    begin_phase("summary");
    rule_check(u_ref.errors == 0, $sformatf("%0d reference timing violations", u_ref.errors));
    if (errors == 0) begin
      $display("[tb] PASS ENTRIES=%0d RANKS=%0d BANKS=%0d seed=%0d", ENTRIES, RANKS, BANKS, seed);
    end else begin
      $display("[tb] FAIL %0d errors", errors);
    end
    $finish;
  endtask
