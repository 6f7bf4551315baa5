// ============================================================================
// tdmc_sched_tb.sv : unit testbench for the scheduler and timing engine
// ============================================================================
module tdmc_sched_tb
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned RANKS   = MAX_RANKS,
    parameter int unsigned BANKS   = BANKS_PER_RANK
);

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  tdmc_cfg_if cfg_bus ();
  tdmc_queue_if queue ();
  tdmc_bank_if bank ();
  tdmc_cmd_if cmd ();
  tdmc_maint_if maint_ref ();
  tdmc_maint_if maint_init ();
  tdmc_rd_result_if rd_result ();

  logic [MAX_RANKS-1:0] rank_pending;
  logic                 bus_idle;
  batch_hint_t batch_hint;

  // Write lines held at the ports, none unless a test drives them
  logic [NUM_PORTS-1:0][BUF_W:0] wr_held = '0;

  tdmc_sched #(
      .ENTRIES(ENTRIES),
      .RANKS  (RANKS),
      .BANKS  (BANKS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (cfg_bus.unit),
      .queue       (queue.sched),
      .bank        (bank.sched),
      .cmd         (cmd.sched),
      .maint_ref   (maint_ref.sched),
      .maint_init  (maint_init.sched),
      .rd_result   (rd_result.sink),
      .rank_pending(rank_pending),
      .bus_idle    (bus_idle),
      .wr_held     (wr_held),
      .batch_hint  (batch_hint)
  );

  tdmc_timing #(
      .RANKS(RANKS),
      .BANKS(BANKS)
  ) u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (cfg_bus.unit),
      .cmd  (cmd.sink),
      .bank (bank.timing)
  );

  tdmc_sched_ref_timing #(
      .RANKS(RANKS)
  ) u_ref (
      .clk  (clk),
      .rst_n(rst_n),
      .t    (cfg_bus.cfg.timing),
      .act  (cmd.act),
      .pre  (cmd.pre),
      .cas  (cmd.cas),
      .mnt  (cmd.mnt)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  typedef struct {
    req_op_e     op;
    int unsigned rank;
    int unsigned bg;
    int unsigned ba;
    int unsigned row;
    int unsigned col;
    int unsigned cls;
    int unsigned src;
    int          status;
  } req_t;

  typedef struct {
    bit          live;
    int unsigned serial;
    req_t        req;
    longint      inserted;
    int          pred_serial;
    bit          read_done;
    bit          result_seen;
    bit          write_allowed;
    longint      freed_at;
  } rec_t;

  typedef struct {
    longint      due;
    int unsigned entry;
    req_op_e     op;
    rd_status_e  status;
  } result_t;

  int unsigned errors;
  longint      cycle;
  int unsigned seed;
  longint      dump_at = -5;
  string       phase_name;

  req_t        pending_q       [      $];
  rec_t        rec             [ENTRIES];
  bit          done_serial     [int unsigned];
  int unsigned next_serial;
  int          tail            [longint];
  result_t     result_q        [      $];
  int          expect_cancel;
  longint      max_wait;
  longint      max_wait_line;
  int unsigned completed;
  int unsigned insert_gap_pct;
  int unsigned class_limit = 4;
  int unsigned err_pct;
  longint      last_result_due;

  // Throughput probe
  longint      first_cas;
  longint      last_cas;
  int unsigned cas_count;
  bit          measure;

  // Age tracking of selected serials
  longint      wait_of         [int unsigned];

  // Batch trace: runs of CAS to one rank and direction, batch ends seen on
  // the scheduler, and the rows the command stream has left open
  typedef struct {
    int unsigned rank;
    bit          write;
    int unsigned len;
    longint      first;
    longint      last;
    int unsigned left_same;
    int unsigned left_other;
  } run_t;

  typedef struct {
    longint      at;
    batch_end_e  cause;
    bit          write;
    int unsigned rank;
    longint      began;
  } batch_ev_t;

  run_t        runs            [$];
  run_t        run_now;
  bit          run_open;
  batch_ev_t   batch_evs       [$];
  longint      batch_began;
  longint      phase_began;
  bit          ref_open        [NUM_BANKS];
  int unsigned ref_row         [NUM_BANKS];
  longint      pre_seen        [NUM_BANKS][$];
  longint      act_seen        [NUM_BANKS][$];
  int unsigned act_row_seen    [NUM_BANKS][$];
  longint      cas_at          [int unsigned];
  int unsigned deficit_ref     [NUM_PORTS];
  bit          act_unused      [NUM_BANKS];
  int unsigned row_cas         [NUM_BANKS];
  int unsigned close_cas       [NUM_BANKS][$];
  int unsigned close_row       [NUM_BANKS][$];
  int unsigned act_total;
  int unsigned act_wasted;

  // Bank owner trace, kept in the owner phases only
  typedef struct {
    longint at;
    int     serial;
    bit     hold;
  } own_ev_t;

  bit          owner_on;
  int          watch_bank      = -1;
  own_ev_t     own_log         [$];
  bit          own_valid_q     [NUM_BANKS];
  bit          own_hold_q      [NUM_BANKS];
  int          own_idx_q       [NUM_BANKS];
  int          own_serial_q    [NUM_BANKS];
  int unsigned stale_wait      [NUM_BANKS];
  longint      act_pending_at  [NUM_BANKS];
  int unsigned act_pending_row [NUM_BANKS];
  localparam int unsigned BATCH_HIST = 3;
  bit          in_cur_h        [BATCH_HIST][ENTRIES];
  bit          in_next_h       [BATCH_HIST][ENTRIES];
  bit          rank1_seen;
  int unsigned rank1_cycles;
  int unsigned block_run       [MAX_RANKS];
  longint      read_cas_at     [int unsigned];

  function automatic void check(bit cond, string what);
    if (!cond) begin
      errors++;
      if (errors <= 30) begin
        $display("[%s] cycle %0d: %s", phase_name, cycle, what);
      end
    end
  endfunction

  function automatic longint line_of(req_t r);
    return (longint'(r.row) << 12) | (longint'(r.rank) << 11) | (longint'(r.bg) << 9) |
        (longint'(r.ba) << 7) | longint'(r.col);
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================
  task automatic config_ddr4(bit short_timing);
    cfg_bus.cfg = '0;
    cfg_bus.cfg.geom.two_ranks = (RANKS > 1);
    // The short set programs tCCD_L at 4 nCK, below the DDR4 minimum, so that
    // back-to-back picks of one bank are legal and the pick pipeline itself
    // has to keep an entry from issuing twice.
    if (short_timing) begin
      cfg_bus.cfg.timing.cl       = 8;
      cfg_bus.cfg.timing.cwl      = 6;
      cfg_bus.cfg.timing.t_rcd    = 6;
      cfg_bus.cfg.timing.t_rp     = 5;
      cfg_bus.cfg.timing.t_ras    = 12;
      cfg_bus.cfg.timing.t_rc     = 17;
      cfg_bus.cfg.timing.t_rtp    = 4;
      cfg_bus.cfg.timing.t_wr     = 6;
      cfg_bus.cfg.timing.t_ccd_s  = 4;
      cfg_bus.cfg.timing.t_ccd_l  = 4;
      cfg_bus.cfg.timing.t_rrd_s  = 4;
      cfg_bus.cfg.timing.t_rrd_l  = 4;
      cfg_bus.cfg.timing.t_faw    = 16;
      cfg_bus.cfg.timing.t_wtr_s  = 2;
      cfg_bus.cfg.timing.t_wtr_l  = 4;
      cfg_bus.cfg.timing.t_rtw    = 8;
      cfg_bus.cfg.timing.t_rfc    = 40;
      cfg_bus.cfg.timing.t_xs     = 48;
      cfg_bus.cfg.timing.t_xsdll  = 64;
      cfg_bus.cfg.timing.t_xpr    = 48;
      cfg_bus.cfg.timing.t_zqinit = 64;
      cfg_bus.cfg.timing.t_zqoper = 32;
      cfg_bus.cfg.timing.t_zqcs   = 16;
    end else begin
      cfg_bus.cfg.timing.cl       = 26;
      cfg_bus.cfg.timing.cwl      = 16;
      cfg_bus.cfg.timing.t_rcd    = 22;
      cfg_bus.cfg.timing.t_rp     = 22;
      cfg_bus.cfg.timing.t_ras    = 52;
      cfg_bus.cfg.timing.t_rc     = 74;
      cfg_bus.cfg.timing.t_rtp    = 12;
      cfg_bus.cfg.timing.t_wr     = 24;
      cfg_bus.cfg.timing.t_ccd_s  = 4;
      cfg_bus.cfg.timing.t_ccd_l  = 8;
      cfg_bus.cfg.timing.t_rrd_s  = 4;
      cfg_bus.cfg.timing.t_rrd_l  = 8;
      cfg_bus.cfg.timing.t_faw    = 34;
      cfg_bus.cfg.timing.t_wtr_s  = 4;
      cfg_bus.cfg.timing.t_wtr_l  = 12;
      cfg_bus.cfg.timing.t_rtw    = 20;
      cfg_bus.cfg.timing.t_rfc    = 560;
      cfg_bus.cfg.timing.t_xs     = 576;
      cfg_bus.cfg.timing.t_xsdll  = 1024;
      cfg_bus.cfg.timing.t_xpr    = 576;
      cfg_bus.cfg.timing.t_zqinit = 1024;
      cfg_bus.cfg.timing.t_zqoper = 512;
      cfg_bus.cfg.timing.t_zqcs   = 128;
    end
    cfg_bus.cfg.timing.al          = short_timing ? 6'd2 : 6'd0;
    cfg_bus.cfg.timing.t_rtrs      = 2;
    cfg_bus.cfg.timing.t_cke       = 8;
    cfg_bus.cfg.timing.t_ckesr     = 9;
    cfg_bus.cfg.timing.t_xp        = 10;
    cfg_bus.cfg.timing.t_mod       = 24;
    cfg_bus.cfg.timing.t_mrd       = 8;
    cfg_bus.cfg.timing.t_refi      = 12480;

    sched_defaults();
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_bus.cfg.port_qos[p].rd_max = 6'(ENTRIES);
      cfg_bus.cfg.port_qos[p].wr_max = 6'(ENTRIES);
    end
    cfg_bus.cfg.misc.prof_quota = 6'(ENTRIES);
    cfg_bus.cfg.dfi.tphy_wrlat = 4;
    cfg_bus.cfg.dfi.tphy_wrdata = 2;
    cfg_bus.cfg.dfi.trddata_en = 20;
    cfg_bus.cmd = '0;
  endtask

  task automatic sched_defaults();
    cfg_bus.cfg.sched.wm_high      = 6'(ENTRIES * 7 / 8);
    cfg_bus.cfg.sched.wm_low       = 6'(ENTRIES / 12);
    cfg_bus.cfg.sched.min_batch    = 8;
    cfg_bus.cfg.sched.wr_idle_exit = 16;
    cfg_bus.cfg.sched.age_thresh   = 12'd400;
    cfg_bus.cfg.sched.escal_time   = 12'd200;
    cfg_bus.cfg.sched.page_policy  = PAGE_OPEN;
    cfg_bus.cfg.sched.rank_batch   = 8'd32;
    cfg_bus.cfg.sched.guar_floor   = 8'd32;
  endtask

  // ==========================================================================
  // Admission stand-in
  // ==========================================================================
  task automatic drive_insert();
    int free_idx;
    int pred_serial;
    req_t r;
    entry_t e;
    longint line;

    queue.insert_valid = 1'b0;
    queue.insert_idx   = '0;
    queue.insert_entry = '0;
    if (pending_q.size() == 0) begin
      return;
    end
    if (($urandom % 100) < insert_gap_pct) begin
      return;
    end
    free_idx = -1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (!rec[i].live && (rec[i].freed_at != cycle)) begin
        free_idx = i;
        break;
      end
    end
    if (free_idx < 0) begin
      return;
    end

    r            = pending_q.pop_front();
    line         = line_of(r);
    e            = '0;
    e.op         = r.op;
    e.src        = SRC_W'(r.src);
    e.buf_idx    = BUF_W'(next_serial);
    e.addr.rank  = RANK_W'(r.rank);
    e.addr.bg    = BG_W'(r.bg);
    e.addr.ba    = BA_W'(r.ba);
    e.addr.row   = ROW_W'(r.row);
    e.addr.col   = LCOL_W'(r.col);
    e.line_addr  = LINE_ADDR_W'(line);
    e.attr.index = REGION_W'(next_serial % 17);
    e.cls        = CLASS_W'(r.cls);
    e.pred_valid = 1'b0;

    pred_serial  = -1;
    if (tail.exists(line)) begin
      int p;
      p = tail[line];
      if (rec[p].live && (line_of(rec[p].req) == line)) begin
        e.pred_valid = 1'b1;
        e.pred       = ENTRY_W'(p);
        pred_serial  = int'(rec[p].serial);
      end
    end

    rec[free_idx].live          = 1'b1;
    rec[free_idx].serial        = next_serial;
    rec[free_idx].req           = r;
    rec[free_idx].inserted      = cycle;
    rec[free_idx].pred_serial   = pred_serial;
    rec[free_idx].read_done     = 1'b0;
    rec[free_idx].result_seen   = 1'b0;
    rec[free_idx].write_allowed = !((r.op == OP_PWRITE) || (r.op == OP_SCRUB));

    tail[line]                  = free_idx;

    queue.insert_valid          = 1'b1;
    queue.insert_idx            = ENTRY_W'(free_idx);
    queue.insert_entry          = e;
    next_serial++;
  endtask

  // ==========================================================================
  // Read path stand-in
  // ==========================================================================
  task automatic drive_result();
    rd_result.valid = 1'b0;
    rd_result.info  = '0;
    rd_result.data  = '0;
    rd_result.ecc   = '0;
    if ((result_q.size() != 0) && (result_q[0].due <= cycle)) begin
      result_t res;
      res                        = result_q.pop_front();
      rd_result.valid            = 1'b1;
      rd_result.info.tag.entry   = ENTRY_W'(res.entry);
      rd_result.info.tag.op      = res.op;
      rd_result.info.status      = res.status;
      rec[res.entry].result_seen = 1'b1;
      if (res.op == OP_SCRUB) begin
        rec[res.entry].write_allowed = (res.status == RD_CORRECTED);
      end else begin
        rec[res.entry].write_allowed = (res.status == RD_OK) || (res.status == RD_CORRECTED);
      end
      if (!rec[res.entry].write_allowed) begin
        expect_cancel = int'(res.entry);
      end
    end
  endtask

  function automatic rd_status_e pick_status(req_t r);
    if (r.status >= 0) begin
      return rd_status_e'(r.status);
    end
    if (($urandom % 100) < err_pct) begin
      return (($urandom % 2) == 0) ? RD_UNCORR : RD_CONTRA;
    end
    return (($urandom % 2) == 0) ? RD_OK : RD_CORRECTED;
  endfunction

  // ==========================================================================
  // Scoreboard on the issued command stream
  // ==========================================================================
  function automatic void finish_entry(int idx);
    longint waited;
    waited = cycle - rec[idx].inserted;
    if (waited > max_wait) begin
      max_wait      = waited;
      max_wait_line = line_of(rec[idx].req);
    end
    wait_of[rec[idx].serial] = waited;
    if ($test$plusargs("trace_wait") && (waited > 600)) begin
      $display("[tb]   serial %0d op %0d rank %0d bank %0d row %0d waited %0d (cycle %0d)",
               rec[idx].serial, rec[idx].req.op, rec[idx].req.rank,
               rec[idx].req.bg * 4 + rec[idx].req.ba, rec[idx].req.row, waited, cycle);
    end
    done_serial[rec[idx].serial] = 1'b1;
    rec[idx].live                = 1'b0;
    rec[idx].freed_at            = cycle;
    completed++;
  endfunction

  // Live entries of a rank and direction, for the run bookkeeping
  function automatic int unsigned live_of(int unsigned rank, bit write);
    int unsigned n;
    n = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live && (rec[i].req.rank == rank) && (want_write_ref(i) == write)) begin
        n++;
      end
    end
    for (int k = 0; k < pending_q.size(); k++) begin
      if ((pending_q[k].rank == rank) &&
          ((pending_q[k].op == OP_WRITE) || (pending_q[k].op == OP_FILL)) == write) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic bit want_write_ref(int idx);
    return (rec[idx].req.op == OP_WRITE) || (rec[idx].req.op == OP_FILL) ||
        (((rec[idx].req.op == OP_PWRITE) || (rec[idx].req.op == OP_SCRUB)) && rec[idx].read_done);
  endfunction

  // An entry the testbench counts as ready: live, its predecessor done, not
  // waiting for its read result, and its row open
  function automatic bit ready_ref(int idx);
    int fb;
    if (!rec[idx].live) begin
      return 1'b0;
    end
    if ((rec[idx].pred_serial >= 0) && !done_serial.exists(rec[idx].pred_serial)) begin
      return 1'b0;
    end
    if (rec[idx].read_done && !rec[idx].result_seen) begin
      return 1'b0;
    end
    fb = int'(rec[idx].req.rank) * 16 + int'(rec[idx].req.bg) * 4 + int'(rec[idx].req.ba);
    return ref_open[fb] && (ref_row[fb] == rec[idx].req.row);
  endfunction

  // An entry the testbench counts toward its port's deficit: live, its
  // predecessor done, not waiting for its read result, and no older live
  // entry of its own source in its bank
  function automatic bit owed_ref(int idx);
    int fb;
    if (!rec[idx].live) begin
      return 1'b0;
    end
    if ((rec[idx].pred_serial >= 0) && !done_serial.exists(rec[idx].pred_serial)) begin
      return 1'b0;
    end
    if (rec[idx].read_done && !rec[idx].result_seen) begin
      return 1'b0;
    end
    fb = flat_of(rec[idx].req);
    for (int k = 0; k < ENTRIES; k++) begin
      if (rec[k].live && (rec[k].serial < rec[idx].serial) && (rec[k].req.src == rec[idx].req.src) &&
          (flat_of(rec[k].req) == fb)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic trace_batches();
    // Deficit of the testbench's own, one line = 256
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit other;
      other = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (owed_ref(i) && (rec[i].req.src == p) && (want_write_ref(i) != u_sched.mode_write)) begin
          other = 1'b1;
        end
      end
      if (other) begin
        deficit_ref[p] += cfg_bus.cfg.port_qos[p].rate_guar;
      end
      if (cmd.cas.valid && (int'(cmd.cas.tag.src) == p)) begin
        deficit_ref[p] = (deficit_ref[p] > 256) ? deficit_ref[p] - 256 : 0;
      end
      if (deficit_ref[p] > 4096) begin
        deficit_ref[p] = 4096;
      end
    end

    if (u_sched.batch_end_valid) begin
      batch_ev_t ev;
      ev.at    = cycle;
      ev.cause = u_sched.batch_end_cause;
      ev.write = u_sched.mode_write;
      ev.rank  = int'(u_sched.cur_rank);
      ev.began = batch_began;
      batch_evs.push_back(ev);
      batch_began = cycle + 1;
      if (ev.cause == BATCH_END_GUAR) begin
        bit any;
        any = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int i = 0; i < ENTRIES; i++) begin
            if (owed_ref(i) && (rec[i].req.src == p) && (want_write_ref(i) != ev.write) &&
                (deficit_ref[p] + 4 * cfg_bus.cfg.port_qos[p].rate_guar >= 256)) begin
              any = 1'b1;
            end
          end
        end
        check(any, "guaranteed-rate exit with no port below its rate holding work");
        check(cycle - phase_began >= longint'(cfg_bus.cfg.sched.guar_floor), $sformatf(
              "guaranteed-rate exit %0d cycles into the phase, floor %0d", cycle - phase_began,
              cfg_bus.cfg.sched.guar_floor));
      end
      if (u_sched.end_write != u_sched.mode_write) begin
        phase_began = cycle + 1;
      end
    end

    if (cmd.cas.valid) begin
      int unsigned rank;
      bit          write;
      rank  = int'(cmd.cas.rank);
      write = cmd.cas.write;
      cas_at[rec[int'(cmd.cas.tag.entry)].serial] = cycle;
      if (!write && ((rec[int'(cmd.cas.tag.entry)].req.op == OP_PWRITE) ||
                     (rec[int'(cmd.cas.tag.entry)].req.op == OP_SCRUB))) begin
        read_cas_at[rec[int'(cmd.cas.tag.entry)].serial] = cycle;
      end
      if (run_open && ((run_now.rank != rank) || (run_now.write != write))) begin
        runs.push_back(run_now);
        run_open = 1'b0;
      end
      if (!run_open) begin
        run_now.rank  = rank;
        run_now.write = write;
        run_now.len   = 0;
        run_now.first = cycle;
        run_open      = 1'b1;
      end
      run_now.len++;
      run_now.last       = cycle;
      run_now.left_same  = live_of(rank, write) - 1;
      run_now.left_other = live_of(1 - rank, write);
    end

    // Open rows as the command stream leaves them
    if (cmd.act.valid) begin
      int fb;
      fb = int'(cmd.act.rank) * 16 + int'(cmd.act.bg) * 4 + int'(cmd.act.ba);
      ref_open[fb] = 1'b1;
      ref_row[fb]  = int'(cmd.act.row);
      act_unused[fb] = 1'b1;
      row_cas[fb]    = 0;
      act_total++;
      act_seen[fb].push_back(cycle);
      act_row_seen[fb].push_back(int'(cmd.act.row));
    end
    if (cmd.pre.valid) begin
      for (int fb = 0; fb < NUM_BANKS; fb++) begin
        if ((fb / 16 == int'(cmd.pre.rank)) &&
            (cmd.pre.all || (fb % 16 == int'(cmd.pre.bg) * 4 + int'(cmd.pre.ba)))) begin
          ref_open[fb] = 1'b0;
          pre_seen[fb].push_back(cycle);
          if (act_unused[fb] && !cmd.pre.all) begin
            act_wasted++;
          end
          if (!cmd.pre.all) begin
            close_cas[fb].push_back(row_cas[fb]);
            close_row[fb].push_back(ref_row[fb]);
          end
          act_unused[fb] = 1'b0;
        end
      end
    end
    if (cmd.cas.valid) begin
      act_unused[int'(cmd.cas.rank) * 16 + int'(cmd.cas.bg) * 4 + int'(cmd.cas.ba)] = 1'b0;
      row_cas[int'(cmd.cas.rank) * 16 + int'(cmd.cas.bg) * 4 + int'(cmd.cas.ba)]++;
    end
    if (cmd.cas.valid && cmd.cas.ap) begin
      ref_open[int'(cmd.cas.rank) * 16 + int'(cmd.cas.bg) * 4 + int'(cmd.cas.ba)] = 1'b0;
      close_cas[int'(cmd.cas.rank) * 16 + int'(cmd.cas.bg) * 4 + int'(cmd.cas.ba)].push_back(
          row_cas[int'(cmd.cas.rank) * 16 + int'(cmd.cas.bg) * 4 + int'(cmd.cas.ba)]);
      close_row[int'(cmd.cas.rank) * 16 + int'(cmd.cas.bg) * 4 + int'(cmd.cas.ba)].push_back(
          ref_row[int'(cmd.cas.rank) * 16 + int'(cmd.cas.bg) * 4 + int'(cmd.cas.ba)]);
    end
  endtask

  function automatic void clear_trace();
    runs.delete();
    run_open = 1'b0;
    batch_evs.delete();
    cas_at.delete();
    read_cas_at.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      pre_seen[b].delete();
      act_seen[b].delete();
      act_row_seen[b].delete();
    end
  endfunction

  // ==========================================================================
  // Bank owner checks
  // ==========================================================================
  function automatic int flat_of(req_t r);
    return int'(r.rank) * 16 + int'(r.bg) * 4 + int'(r.ba);
  endfunction

  function automatic bit bank_used(int fb);
    return (fb / 16 < int'(RANKS)) && (fb % 16 < int'(BANKS));
  endfunction

  function automatic int entry_of(int unsigned serial);
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live && (rec[i].serial == serial)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit holds(int fb, int unsigned serial);
    int idx;
    if (!u_sched.owner_valid[fb] || !u_sched.owner_hold[fb]) begin
      return 1'b0;
    end
    idx = int'(u_sched.owner_idx[fb]);
    return (idx < ENTRIES) && rec[idx].live && (rec[idx].serial == serial);
  endfunction

  // Class 3, urgent, or the predecessor of a queued read. The class escalates
  // by one every ESCAL_TIME cycles of waiting.
  function automatic bit pressing_ref(int idx, int unsigned back = 0);
    longint      age;
    int unsigned cls;
    age = cycle - longint'(back) - rec[idx].inserted;
    cls = rec[idx].req.cls;
    if (cfg_bus.cfg.sched.escal_time != 0) begin
      cls += int'(age / longint'(cfg_bus.cfg.sched.escal_time));
    end
    if ((cls >= CLASS_TOP) || (age >= longint'(cfg_bus.cfg.sched.age_thresh))) begin
      return 1'b1;
    end
    for (int j = 0; j < ENTRIES; j++) begin
      if (rec[j].live && (rec[j].pred_serial == int'(rec[idx].serial)) &&
          ((rec[j].req.op == OP_READ) || (rec[j].req.op == OP_COMPARE))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The take-over cases of the specification. The owner follows the queue
  // with a delay of up to two cycles, so a case that held in any of the last
  // BATCH_HIST cycles is accepted.
  function automatic bit take_allowed(int taker, int holder);
    for (int unsigned k = 0; k <= BATCH_HIST; k++) begin
      bit taker_pressing;
      bit holder_pressing;
      bit taker_cur;
      bit holder_cur;
      bit holder_next;
      taker_pressing  = pressing_ref(taker, k);
      holder_pressing = pressing_ref(holder, k);
      taker_cur       = (k == 0) ? u_sched.in_cur[taker] : in_cur_h[k-1][taker];
      holder_cur      = (k == 0) ? u_sched.in_cur[holder] : in_cur_h[k-1][holder];
      holder_next     = (k == 0) ? u_sched.in_next[holder] : in_next_h[k-1][holder];
      if (taker_pressing && !holder_pressing) begin
        return 1'b1;
      end
      if (taker_cur && !holder_pressing && !holder_cur && !holder_next) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Runs before the commands of the cycle update the open-row trace
  task automatic check_owners();
    for (int r = 0; r < MAX_RANKS; r++) begin
      block_run[r] = (maint_ref.block[r] || maint_init.block[r]) ? block_run[r] + 1 : 0;
    end

    // Two cycles after the block is seen, no new ACT or CAS may reach the rank
    if (cmd.act.valid && (block_run[cmd.act.rank] >= 3)) begin
      check(1'b0, $sformatf("ACT to rank %0d inside its maintenance block", cmd.act.rank));
    end
    if (cmd.cas.valid && (block_run[cmd.cas.rank] >= 3)) begin
      check(1'b0, $sformatf("CAS to rank %0d inside its maintenance block", cmd.cas.rank));
    end

    for (int fb = 0; fb < NUM_BANKS; fb++) begin
      bit valid_now;
      bit hold_now;
      int idx;
      if (!bank_used(fb)) begin
        continue;
      end
      valid_now = u_sched.owner_valid[fb];
      hold_now  = u_sched.owner_hold[fb];
      idx       = int'(u_sched.owner_idx[fb]);

      if (valid_now) begin
        check(idx < ENTRIES, $sformatf("owner of bank %0d is index %0d", fb, idx));
        if (idx < ENTRIES) begin
          check(rec[idx].live || (rec[idx].freed_at >= cycle - 1), $sformatf(
                "owner of bank %0d is entry %0d, which is not queued", fb, idx));
          check(flat_of(rec[idx].req) == fb, $sformatf(
                "owner of bank %0d is entry %0d of bank %0d", fb, idx, flat_of(rec[idx].req)));
        end
      end
      if (!valid_now || (idx >= ENTRIES)) begin
        hold_now = 1'b0;
        idx      = -1;
      end

      // An ACT opens the owner's row, and the owner then holds the bank
      if (act_pending_at[fb] >= 0) begin
        if (hold_now && (rec[idx].req.row == act_pending_row[fb])) begin
          act_pending_at[fb] = -1;
        end else if (cycle > act_pending_at[fb] + 1) begin
          check(1'b0, $sformatf("ACT of row %0d in bank %0d, but no owner of that row holds it",
                                act_pending_row[fb], fb));
          act_pending_at[fb] = -1;
        end
      end
      if (cmd.act.valid && (int'(cmd.act.rank) * 16 + int'(cmd.act.bg) * 4 + int'(cmd.act.ba) == fb))
          begin
        if (hold_now && (rec[idx].req.row == int'(cmd.act.row))) begin
          act_pending_at[fb] = -1;
        end else begin
          act_pending_at[fb]  = cycle;
          act_pending_row[fb] = int'(cmd.act.row);
        end
      end

      // A held bank stays with its owner until that entry's CAS or cancel,
      // unless a first entry may take it. A bank whose row a maintenance
      // PREA closed is no longer held, so it is skipped.
      if (own_hold_q[fb] && !(hold_now && (idx == own_idx_q[fb]) &&
                              (int'(rec[idx].serial) == own_serial_q[fb]))) begin
        int o;
        bit gone;
        o    = own_idx_q[fb];
        gone = !(rec[o].live && (rec[o].serial == own_serial_q[fb])) ||
            (cmd.cas.valid && (int'(cmd.cas.tag.entry) == o)) ||
            cas_at.exists(own_serial_q[fb]) || read_cas_at.exists(own_serial_q[fb]) ||
            !ref_open[fb] || (ref_row[fb] != rec[o].req.row) ||
            (block_run[fb/16] != 0);
        if (!gone && (idx >= 0) && ((idx != o) || (int'(rec[idx].serial) != own_serial_q[fb])))
            begin
          check(take_allowed(idx, o), $sformatf(
                "entry %0d (serial %0d) took bank %0d from holder %0d (serial %0d), which no take-over case allows",
                idx, rec[idx].serial, fb, o, own_serial_q[fb]));
        end else if (!gone) begin
          check(1'b0, $sformatf("entry %0d (serial %0d) lost its hold on bank %0d before its CAS",
                                o, own_serial_q[fb], fb));
        end
      end

      // A holder outside the current and next batch gives way to the current batch
      if (hold_now && rec[idx].live && !pressing_ref(idx) && !u_sched.in_cur[idx] &&
          !u_sched.in_next[idx] && (block_run[fb/16] == 0)) begin
        bit wanted;
        wanted = 1'b0;
        for (int j = 0; j < ENTRIES; j++) begin
          if ((j != idx) && rec[j].live && u_sched.valid[j] && u_sched.in_cur[j] &&
              (flat_of(rec[j].req) == fb)) begin
            wanted = 1'b1;
          end
        end
        stale_wait[fb] = wanted ? stale_wait[fb] + 1 : 0;
        if (stale_wait[fb] == 8) begin
          check(1'b0, $sformatf(
                "entry %0d outside the current and next batch kept bank %0d from the current batch for 8 cycles",
                idx, fb));
        end
      end else begin
        stale_wait[fb] = 0;
      end

      if ((fb == watch_bank) && $test$plusargs("owner_trace") &&
          ((valid_now != own_valid_q[fb]) || (hold_now != own_hold_q[fb]) ||
           (idx != own_idx_q[fb]) || cmd.act.valid || cmd.pre.valid || cmd.cas.valid)) begin
        $display("[trace] %0d bank %0d owner %0d hold %0d act %0d/%0d pre %0d/%0d cas %0d/%0d %s %0d next %s %0d",
                 cycle, fb, (idx >= 0) ? int'(rec[idx].serial) : -1, hold_now, cmd.act.valid,
                 int'(cmd.act.rank) * 16 + int'(cmd.act.bg) * 4 + int'(cmd.act.ba), cmd.pre.valid,
                 int'(cmd.pre.rank) * 16 + int'(cmd.pre.bg) * 4 + int'(cmd.pre.ba), cmd.cas.valid,
                 cmd.cas.valid ? int'(rec[int'(cmd.cas.tag.entry)].serial) : -1,
                 u_sched.mode_write ? "write" : "read", u_sched.cur_rank,
                 u_sched.next_write ? "write" : "read", u_sched.next_rank);
      end
      if ((fb == watch_bank) && ((valid_now != own_valid_q[fb]) || (hold_now != own_hold_q[fb]) ||
                                 (idx != own_idx_q[fb]) ||
                                 ((idx >= 0) && (int'(rec[idx].serial) != own_serial_q[fb])))) begin
        own_ev_t ev;
        ev.at     = cycle;
        ev.serial = (idx >= 0) ? int'(rec[idx].serial) : -1;
        ev.hold   = hold_now;
        own_log.push_back(ev);
      end

      own_valid_q[fb]  = valid_now && (idx >= 0);
      own_hold_q[fb]   = hold_now;
      own_idx_q[fb]    = idx;
      own_serial_q[fb] = (idx >= 0) ? int'(rec[idx].serial) : -1;
    end

    // With one rank configured, rank 1 is never named. Only the first cycle
    // of a phase is reported, and the cycles are counted.
    if (!cfg_bus.cfg.geom.two_ranks && ((u_sched.next_rank != '0) || (u_sched.cur_rank != '0)))
        begin
      rank1_cycles++;
      if (!rank1_seen) begin
        rank1_seen = 1'b1;
        check(1'b0, $sformatf("one rank configured, but the batches are %s", batches_now()));
      end
    end

    for (int i = 0; i < ENTRIES; i++) begin
      for (int k = BATCH_HIST - 1; k > 0; k--) begin
        in_cur_h[k][i]  = in_cur_h[k-1][i];
        in_next_h[k][i] = in_next_h[k-1][i];
      end
      in_cur_h[0][i]  = u_sched.in_cur[i];
      in_next_h[0][i] = u_sched.in_next[i];
    end
  endtask

  function automatic void clear_owners();
    own_log.delete();
    for (int fb = 0; fb < NUM_BANKS; fb++) begin
      own_valid_q[fb]    = 1'b0;
      own_hold_q[fb]     = 1'b0;
      own_idx_q[fb]      = -1;
      own_serial_q[fb]   = -1;
      stale_wait[fb]     = 0;
      act_pending_at[fb] = -1;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      block_run[r] = 0;
    end
  endfunction

  // Owner of the watched bank in a cycle, -1 when none or not held
  function automatic int held_by(longint at);
    int serial;
    serial = -1;
    foreach (own_log[k]) begin
      if (own_log[k].at <= at) begin
        serial = own_log[k].hold ? own_log[k].serial : -1;
      end
    end
    return serial;
  endfunction

  // Owner of the watched bank in a cycle, held or not, -1 when none
  function automatic int owned_by(longint at);
    int serial;
    serial = -1;
    foreach (own_log[k]) begin
      if (own_log[k].at <= at) begin
        serial = own_log[k].serial;
      end
    end
    return serial;
  endfunction

  function automatic longint first_owned(int unsigned serial, longint from);
    foreach (own_log[k]) begin
      if ((own_log[k].at >= from) && (own_log[k].serial == int'(serial))) begin
        return own_log[k].at;
      end
    end
    return -1;
  endfunction

  task automatic monitor();
    bit retire0_seen;
    retire0_seen = 1'b0;
    if (owner_on) begin
      check_owners();
    end
    trace_batches();

    if (cmd.cas.valid) begin
      int   idx;
      rec_t rc;
      int   fb;
      idx = int'(cmd.cas.tag.entry);
      rc  = rec[idx];
      fb  = int'(cmd.cas.rank) * 16 + int'(cmd.cas.bg) * 4 + int'(cmd.cas.ba);
      check(rc.live, $sformatf("CAS for entry %0d that is not live", idx));
      check(
          (int'(cmd.cas.rank) == rc.req.rank) && (int'(cmd.cas.bg) == rc.req.bg) &&
            (int'(cmd.cas.ba) == rc.req.ba) && (int'(cmd.cas.col) == rc.req.col),
          $sformatf("CAS coordinates of entry %0d", idx));
      check(u_ref.open_row[fb] == rc.req.row, $sformatf("CAS of entry %0d to the wrong row", idx));
      check(cmd.cas.tag.op == rc.req.op, $sformatf("CAS tag op of entry %0d", idx));
      check(cmd.cas.tag.line_addr == LINE_ADDR_W'(line_of(rc.req)), $sformatf(
            "CAS tag line of entry %0d", idx));
      check(cmd.cas.tag.buf_idx == BUF_W'(rc.serial), $sformatf("CAS tag buffer of entry %0d", idx
            ));
      if (rc.pred_serial >= 0) begin
        check(done_serial.exists(rc.pred_serial), $sformatf(
              "entry %0d (serial %0d, inserted %0d) issued before its predecessor serial %0d",
              idx,
              rc.serial,
              rc.inserted,
              rc.pred_serial
              ));
      end
      if (cmd.cas.write) begin
        check(
            (rc.req.op == OP_WRITE) || (rc.req.op == OP_FILL) ||
              (((rc.req.op == OP_PWRITE) || (rc.req.op == OP_SCRUB)) && rc.read_done &&
               rc.result_seen && rc.write_allowed),
            $sformatf("write CAS of entry %0d not allowed", idx));
      end else begin
        check(
            (rc.req.op == OP_READ) || (rc.req.op == OP_COMPARE) ||
              (((rc.req.op == OP_PWRITE) || (rc.req.op == OP_SCRUB)) && !rc.read_done),
            $sformatf("read CAS of entry %0d not allowed", idx));
      end

      if (measure) begin
        if (cas_count == 0) begin
          first_cas = cycle;
        end
        last_cas = cycle;
        cas_count++;
      end

      if (!cmd.cas.write && ((rc.req.op == OP_PWRITE) || (rc.req.op == OP_SCRUB))) begin
        result_t res;
        longint  due;
        rec[idx].read_done = 1'b1;
        due = cycle + 8 + longint'($urandom % 12);
        if (due <= last_result_due) begin
          due = last_result_due + 1;
        end
        last_result_due = due;
        res.due         = due;
        res.entry       = idx;
        res.op          = rc.req.op;
        res.status      = pick_status(rc.req);
        result_q.push_back(res);
        check(!queue.retire_valid[0] || (int'(queue.retire_idx[0]) != idx), $sformatf(
              "retire on the read CAS of entry %0d", idx));
      end else if (rc.live) begin
        check(queue.retire_valid[0] && (int'(queue.retire_idx[0]) == idx), $sformatf(
              "final CAS of entry %0d without retire", idx));
        retire0_seen = 1'b1;
        finish_entry(idx);
      end
    end
    check(!queue.retire_valid[0] || retire0_seen, "retire[0] without a final CAS");

    if (queue.retire_valid[1]) begin
      int idx;
      idx = int'(queue.retire_idx[1]);
      check(idx == expect_cancel, $sformatf("retire[1] for entry %0d unexpected", idx));
      check(rec[idx].live, $sformatf("retire[1] for entry %0d that is not live", idx));
      if (rec[idx].live) begin
        finish_entry(idx);
      end
      expect_cancel = -1;
    end else begin
      check(expect_cancel < 0, $sformatf("no retire[1] for cancelled entry %0d", expect_cancel));
      expect_cancel = -1;
    end
  endtask

  // ==========================================================================
  // Maintenance sources
  // ==========================================================================
  typedef struct {
    bit          active;
    int unsigned step;
    mnt_op_e     op;
    int unsigned rank_mask;
    int unsigned hold;
    bit          needs_close;
  } mnt_job_t;

  mnt_job_t    ref_job;
  mnt_job_t    init_job;
  mnt_job_t    init_q         [$];
  int unsigned ref_period;
  longint      ref_next;
  int unsigned ref_rank;
  int unsigned ref_count;
  int unsigned init_count;
  longint      blocked_cycles;

  // A job blocks and closes its ranks when needed, waits for closed, holds
  // req until gnt and then releases the block. Like the RTL sources it drops
  // req in the grant cycle, and a refresh job sometimes withdraws its request
  // for a cycle before asking again.
  task automatic run_job(ref mnt_job_t job, virtual tdmc_maint_if port, ref int unsigned count,
                         input bit may_withdraw);
    if (!job.active) begin
      port.block = '0;
      port.close = '0;
      port.req   = 1'b0;
      port.cmd   = '0;
      return;
    end
    case (job.step)
      0: begin
        port.block = job.needs_close ? MAX_RANKS'(job.rank_mask) : '0;
        port.close = job.needs_close ? MAX_RANKS'(job.rank_mask) : '0;
        if (!job.needs_close || ((port.closed & MAX_RANKS'(job.rank_mask)) == MAX_RANKS'(job.rank_mask))) begin
          job.step = 1;
        end
      end
      1: begin
        port.req           = 1'b1;
        port.cmd.valid     = 1'b1;
        port.cmd.op        = job.op;
        port.cmd.rank_mask = MAX_RANKS'(job.rank_mask);
        port.cmd.mr        = 3'(job.hold);
        port.cmd.value     = 14'(job.hold * 3);
        if (port.gnt) begin
          check(cmd.mnt.valid && (cmd.mnt.op == job.op),
                "gnt without the command on the interface");
          count++;
          job.step = 2;
          port.req = 1'b0;
          port.cmd = '0;
        end else if (may_withdraw && (($urandom % 8) == 0)) begin
          job.step = 3;
          port.req = 1'b0;
          port.cmd = '0;
        end
      end
      3: begin
        check(!port.gnt, "gnt for a withdrawn request");
        job.step = 1;
      end
      default: begin
        port.req = 1'b0;
        port.cmd = '0;
        if (job.hold == 0) begin
          port.block = '0;
          port.close = '0;
          job.active = 1'b0;
        end else begin
          job.hold--;
        end
      end
    endcase
    if (port.block != '0) begin
      blocked_cycles++;
    end
  endtask

  virtual tdmc_maint_if init_port = maint_init;
  virtual tdmc_maint_if ref_port = maint_ref;

  task automatic drive_maint();
    if (!init_job.active && (init_q.size() != 0)) begin
      init_job        = init_q.pop_front();
      init_job.active = 1'b1;
      init_job.step   = 0;
    end
    run_job(init_job, init_port, init_count, 1'b0);

    if (!ref_job.active && (ref_period != 0) && (cycle >= ref_next)) begin
      ref_job.active      = 1'b1;
      ref_job.step        = 0;
      ref_job.op          = MNT_REF;
      ref_job.rank_mask   = 1 << ref_rank;
      ref_job.hold        = 0;
      ref_job.needs_close = 1'b1;
      ref_next            = cycle + ref_period;
      ref_rank            = (ref_rank + 1) % RANKS;
    end
    run_job(ref_job, ref_port, ref_count, 1'b1);
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  initial begin
    rst_n = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n) begin
        cycle++;
        if ((cycle % 2000) == 0 && $test$plusargs("trace")) begin
          $display("[tb] cycle %0d pending %0d live %0d init %0d/%0d", cycle, pending_q.size(),
                   any_live(), init_job.active, init_job.step);
          $fflush();
        end
        if ((cycle == dump_at) || (cycle == dump_at + 1)) begin
          $display(
              "mode_write %0d block %b ref job %0d step %0d init job %0d step %0d result_q %0d",
              u_sched.mode_write, u_sched.rank_block, ref_job.active, ref_job.step,
              init_job.active, init_job.step, result_q.size());
          $display("act_ok %b pre_ok %b rd_ok %b wr_ok %b open %b", bank.act_ok, bank.pre_ok,
                   bank.rd_ok, bank.wr_ok, bank.open);
          for (int i = 0; i < ENTRIES; i++) begin
            $display(
                "e%0d op%0d v%0d rdy%0d wait%0d wr%0d pv%0d pred%0d bank%0d open%0d hit%0d s1 c%0d a%0d p%0d key%0d",
                i, u_sched.entry[i].op, u_sched.valid[i], u_sched.ready[i], u_sched.waiting[i],
                u_sched.want_write[i], u_sched.entry[i].pred_valid, u_sched.entry[i].pred,
                u_sched.entry_bank[i], u_sched.row_open[i], u_sched.row_hit[i], u_sched.s1_cas[i],
                u_sched.s1_act[i], u_sched.s1_pre[i], u_sched.s1_key[i]);
          end
          $fflush();
        end
        monitor();
        drive_insert();
        drive_result();
        drive_maint();
      end else begin
        queue.insert_valid = 1'b0;
        rd_result.valid    = 1'b0;
        maint_ref.req      = 1'b0;
        maint_ref.block    = '0;
        maint_ref.close    = '0;
        maint_ref.cmd      = '0;
        maint_init.req     = 1'b0;
        maint_init.block   = '0;
        maint_init.close   = '0;
        maint_init.cmd     = '0;
      end
      maint_ref.hold  = 1'b0;
      maint_init.hold = 1'b0;
    end
  end

  // ==========================================================================
  // Test helpers
  // ==========================================================================
  task automatic clear_models();
    pending_q.delete();
    result_q.delete();
    tail.delete();
    done_serial.delete();
    wait_of.delete();
    for (int i = 0; i < ENTRIES; i++) begin
      rec[i].live     = 1'b0;
      rec[i].freed_at = -1;
    end
    init_q.delete();
    init_job.active = 1'b0;
    ref_job.active  = 1'b0;
    expect_cancel   = -1;
    last_result_due = 0;
    max_wait        = 0;
    completed       = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      ref_open[b]   = 1'b0;
      ref_row[b]    = 0;
      act_unused[b] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      deficit_ref[p] = 0;
    end
    batch_began = cycle;
    phase_began = cycle;
    clear_trace();
    clear_owners();
  endtask

  task automatic apply_reset(int unsigned cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles_low) @(negedge clk);
    clear_models();
    #1;
    rst_n = 1'b1;
  endtask

  function automatic void push_init(mnt_op_e op, int unsigned rank_mask, int unsigned hold,
                                    bit needs_close);
    mnt_job_t job;
    job.active      = 1'b0;
    job.step        = 0;
    job.op          = op;
    job.rank_mask   = rank_mask;
    job.hold        = hold;
    job.needs_close = needs_close;
    init_q.push_back(job);
  endfunction

  task automatic bring_up();
    int unsigned all;
    all = cfg_bus.cfg.geom.two_ranks ? 3 : 1;
    push_init(MNT_CKE, all, 0, 1'b0);
    push_init(MNT_MRS, all, 3, 1'b0);
    push_init(MNT_MRS, all, 1, 1'b0);
    push_init(MNT_ZQCL, all, 0, 1'b0);
    wait_until_idle(20000);
  endtask

  task automatic wait_until_idle(int unsigned limit);
    int unsigned n;
    n = 0;
    while (((pending_q.size() != 0) || (result_q.size() != 0) || any_live() || init_job.active ||
            (init_q.size() != 0)) && (n < limit)) begin
      @(negedge clk);
      n++;
    end
    check(n < limit, $sformatf("drain timed out after %0d cycles", limit));
  endtask

  function automatic int unsigned live_count();
    int unsigned n;
    n = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      n += rec[i].live;
    end
    return n;
  endfunction

  function automatic bit any_live();
    for (int i = 0; i < ENTRIES; i++) begin
      if (rec[i].live) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic req_t make_req(req_op_e op, int unsigned rank, int unsigned bg,
                                    int unsigned ba, int unsigned row, int unsigned col,
                                    int unsigned cls, int unsigned src);
    req_t r;
    r.op     = op;
    r.rank   = rank;
    r.bg     = bg;
    r.ba     = ba;
    r.row    = row;
    r.col    = col;
    r.cls    = cls;
    r.src    = src;
    r.status = -1;
    return r;
  endfunction

  function automatic req_t random_req(int unsigned rows, int unsigned cols, int unsigned pct_write,
                                      int unsigned pct_rmw);
    req_t r;
    int unsigned draw;
    int unsigned bank_no;
    draw = $urandom % 100;
    bank_no = $urandom % BANKS;
    r = make_req(
        OP_READ,
        $urandom % RANKS,
        bank_no / 4,
        bank_no % 4,
        $urandom % rows,
        $urandom % cols,
        $urandom % class_limit,
        $urandom % NUM_PORTS
    );
    if (draw < pct_rmw) begin
      r.op  = (($urandom % 4) == 0) ? OP_SCRUB : OP_PWRITE;
      r.src = (r.op == OP_SCRUB) ? SRC_SCRUB : r.src;
    end else if (draw < pct_rmw + pct_write) begin
      r.op = OP_WRITE;
    end
    return r;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  int unsigned age_bound;

  task automatic begin_phase(string name);
    phase_name = name;
    rank1_seen = 1'b0;
    max_wait   = 0;
    completed  = 0;
    $display("[tb] %s", name);
    $fflush();
  endtask

  // Alternating bank groups, all row hits: one CAS a cycle
  task automatic test_stream(bit write);
    int unsigned n;
    begin_phase(write ? "stream writes" : "stream reads");
    n = 400;
    insert_gap_pct = 0;
    for (int i = 0; i < n; i++) begin
      int unsigned bg;
      bg = (BANKS > 4) ? (i % 2) : 0;
      pending_q.push_back(make_req(
                          write ? OP_WRITE : OP_READ,
                          0,
                          bg,
                          (BANKS > 4) ? 0 : i % 2,
                          5,
                          (i / 2) % 128,
                          1,
                          i % NUM_PORTS
                          ));
    end
    cas_count = 0;
    measure   = 1'b1;
    wait_until_idle(20000);
    measure = 1'b0;
    if (BANKS > 4) begin
      real rate;
      rate = real'(cas_count - 1) / real'(last_cas - first_cas);
      $display("[tb]   %0d CAS in %0d cycles, %.3f per cycle", cas_count, last_cas - first_cas + 1,
               rate);
      check(rate >= 0.97, $sformatf("streaming rate %.3f below one CAS a cycle", rate));
    end
  endtask

  // Random mix with chained lines, RMWs, scrubs and refresh
  task automatic test_random(int unsigned count, int unsigned rows, int unsigned cols);
    begin_phase($sformatf("random mix %0d", count));
    act_total      = 0;
    act_wasted     = 0;
    insert_gap_pct = 20;
    err_pct        = 20;
    for (int i = 0; i < count; i++) begin
      pending_q.push_back(random_req(rows, cols, 35, 15));
    end
    wait_until_idle(200000);
    $display("[tb]   completed %0d, longest wait %0d cycles, refreshes %0d", completed, max_wait,
             ref_count);
    check(max_wait <= age_bound, $sformatf("wait %0d past the age bound %0d", max_wait, age_bound));
    // A row opened and closed again before any CAS is a wasted ACT. Top-class
    // and urgent entries may close rows, so the share is checked only when
    // every entry is of class 0.
    $display("[tb]   %0d ACT, %0d closed by a PRE before any CAS (%.2f%%, limit 2%% in a class-0 mix)",
             act_total, act_wasted, (act_total == 0) ? 0.0 : 100.0 * act_wasted / act_total);
    if (class_limit == 1) begin
      check(act_total > 0, "no ACT in the class-0 mix");
      check(act_wasted * 50 <= act_total, "more than 2% of ACTs closed before any CAS");
    end
  endtask

  // Lone write, then a read of the same line with nothing else queued
  task automatic test_lone_write();
    int unsigned first;
    begin_phase("lone write then chained reads");
    insert_gap_pct = 0;
    first = next_serial;
    pending_q.push_back(make_req(OP_WRITE, 0, 0, 1, 9, 3, 0, 0));
    pending_q.push_back(make_req(OP_READ, 0, 0, 1, 9, 3, 0, 1));
    pending_q.push_back(make_req(OP_READ, 0, 0, 1, 9, 3, 0, 2));
    wait_until_idle(2000);
    for (int unsigned s = first; s < first + 3; s++) begin
      check(wait_of.exists(s) && (wait_of[s] < 120), $sformatf(
            "lone chain entry %0d waited %0d", s, wait_of.exists(s) ? wait_of[s] : -1));
    end
  endtask

  // Higher-class row hits stream into one bank while a class-0 entry needs
  // another row. Its PRE waits until it turns urgent, after which the hits
  // below it are held back until the PRE has issued.
  task automatic test_hit_flood();
    int unsigned victim;
    logic [11:0] saved_escal;
    begin_phase("row-hit flood against a row miss");
    saved_escal = cfg_bus.cfg.sched.escal_time;
    cfg_bus.cfg.sched.escal_time = '0;
    insert_gap_pct = 0;
    for (int i = 0; i < 40; i++) begin
      pending_q.push_back(make_req(OP_READ, 0, 0, 0, 7, i % 128, 2, 1));
    end
    victim = next_serial + 40;
    for (int i = 0; i < 2000; i++) begin
      if (i == 0) begin
        pending_q.push_back(make_req(OP_READ, 0, 0, 0, 8, 1, 0, 0));
      end
      pending_q.push_back(make_req(OP_READ, 0, 0, 0, 7, (i + 40) % 128, 2, 1));
    end
    wait_until_idle(100000);
    $display("[tb]   row miss waited %0d cycles", wait_of.exists(victim) ? wait_of[victim] : -1);
    check(wait_of.exists(victim) && (wait_of[victim] > longint'(cfg_bus.cfg.sched.age_thresh)),
          "row miss served before it was urgent, the flood did not hold it");
    check(wait_of.exists(victim
          ) && (wait_of[victim] <= longint'(cfg_bus.cfg.sched.age_thresh) + 40),
          "urgent row miss not served within 40 cycles of turning urgent");
    cfg_bus.cfg.sched.escal_time = saved_escal;
  endtask

  // Two read streams of one bank with different rows at one rank. Once the
  // first stream's row has served ROW_RUN CAS, the older entry of the second
  // takes the bank, long before it turns urgent.
  task automatic test_row_run();
    int unsigned first;
    int unsigned ba;
    int          run_cas;
    begin_phase("row run between two streams of one bank");
    cfg_bus.cfg.sched.row_idle = 8'd16;
    cfg_bus.cfg.sched.row_run  = 8'd32;
    ba = (BANKS > 1) ? 1 : 0;
    close_cas[ba].delete();
    close_row[ba].delete();
    insert_gap_pct = 0;
    for (int i = 0; i < 20; i++) begin
      pending_q.push_back(make_req(OP_READ, 0, 0, ba, 20, i % 128, 0, 1));
    end
    first = next_serial + 20;
    for (int i = 0; i < 600; i++) begin
      if (i == 0) begin
        for (int k = 0; k < 2; k++) begin
          pending_q.push_back(make_req(OP_READ, 0, 0, ba, 21, k, 0, 3));
        end
      end
      pending_q.push_back(make_req(OP_READ, 0, 0, ba, 20, (i + 20) % 128, 0, 1));
    end
    wait_until_idle(100000);

    // CAS served by the first stream's row when it was first closed
    run_cas = -1;
    foreach (close_row[ba][k]) begin
      if ((run_cas < 0) && (close_row[ba][k] == 20)) begin
        run_cas = int'(close_cas[ba][k]);
      end
    end
    $display("[tb]   second stream waited %0d cycles, first stream's row closed after %0d CAS",
             wait_of.exists(first) ? wait_of[first] : -1, run_cas);
    check(wait_of.exists(first) && (wait_of[first] < longint'(cfg_bus.cfg.sched.age_thresh)),
          "second stream waited until it was urgent, the bank did not change hands");
    check(run_cas >= 32, "first stream's row closed before it had served ROW_RUN CAS");
    check(run_cas <= 40, "first stream kept its row more than eight CAS past ROW_RUN");
    cfg_bus.cfg.sched.row_idle = '0;
    cfg_bus.cfg.sched.row_run  = '0;
  endtask

  // Reads stream while one write blocks a read of its line. Write mode is
  // entered for the write and must not be left at the low watermark before
  // the write has issued.
  task automatic test_blocking_write(int unsigned read_cls);
    int unsigned write_serial;
    int unsigned read_serial;
    int unsigned lone_serial;
    begin_phase($sformatf("write blocking a class-%0d read under read traffic", read_cls));
    insert_gap_pct = 0;
    cfg_bus.cfg.sched.wm_low = (ENTRIES > 8) ? 6'd4 : 6'd1;
    write_serial = 0;
    read_serial = 0;
    lone_serial = 0;
    for (int i = 0; i < 1500; i++) begin
      int unsigned bank_no;
      bank_no = (i % (BANKS > 2 ? BANKS - 1 : 1)) + 1;
      if (i == 100) begin
        write_serial = next_serial + i;
        read_serial  = next_serial + i + 1;
        pending_q.push_back(make_req(OP_WRITE, 0, 0, 0, 3, 3, 0, 2));
        pending_q.push_back(make_req(OP_READ, 0, 0, 0, 3, 3, read_cls, 3));
      end
      if (i == 600) begin
        lone_serial = next_serial + i + 2;
        pending_q.push_back(make_req(OP_WRITE, 0, 0, 0, 4, 9, 0, 2));
      end
      pending_q.push_back(make_req(OP_READ, 0, bank_no / 4, bank_no % 4, 2, i % 128, 0, 0));
    end
    wait_until_idle(100000);
    $display("[tb]   blocking write %0d, blocked read %0d, lone write %0d cycles", wait_of.exists(
             write_serial) ? wait_of[write_serial] : -1, wait_of.exists(read_serial
             ) ? wait_of[read_serial] : -1, wait_of.exists(lone_serial
             ) ? wait_of[lone_serial] : -1);
    check(wait_of.exists(write_serial) && (wait_of[write_serial] < 100),
          "blocking write waited 100 cycles or more");
    check(wait_of.exists(read_serial) && (wait_of[read_serial] < 120),
          "read behind a write waited 120 cycles or more");
    check(wait_of.exists(lone_serial
          ) && (wait_of[lone_serial] <= longint'(cfg_bus.cfg.sched.age_thresh) + 60),
          "lone write not served within 60 cycles of turning urgent");
    cfg_bus.cfg.sched.wm_low = 6'(ENTRIES / 12);
  endtask

  // Partial writes from port 0 against read streams from the other ports.
  // The write phases need write mode, which the reads never ask for.
  task automatic test_rmw_against_reads();
    int unsigned first;
    longint worst;
    begin_phase("partial writes against three read streams");
    insert_gap_pct = 0;
    err_pct        = 10;
    first          = next_serial;
    for (int i = 0; i < 1500; i++) begin
      int unsigned bank_no;
      bank_no = i % BANKS;
      if ((i % 75) == 10) begin
        pending_q.push_back(make_req(
                            OP_PWRITE, RANKS - 1, bank_no / 4, bank_no % 4, 12, i % 128, 0, 0));
      end
      pending_q.push_back(make_req(OP_READ, 0, bank_no / 4, bank_no % 4, 13, i % 128, 0, 1 + (i % 3)
                          ));
    end
    wait_until_idle(100000);
    worst = 0;
    for (int unsigned s = first; s < next_serial; s++) begin
      if (wait_of.exists(s) && (wait_of[s] > worst)) begin
        worst = wait_of[s];
      end
    end
    $display("[tb]   longest wait %0d cycles", worst);
    check(worst <= longint'(cfg_bus.cfg.sched.age_thresh) + 100,
          "partial write or read not served within 100 cycles of the threshold");
  endtask

  // Reads and writes to the banks of one bank group, all row hits
  task automatic test_same_group();
    begin_phase("one bank group, read and write hits");
    insert_gap_pct = 0;
    for (int i = 0; i < 600; i++) begin
      pending_q.push_back(make_req(
                          ((i / 40) % 2) ? OP_WRITE : OP_READ,
                          0,
                          0,
                          i % (BANKS > 4 ? 4 : BANKS),
                          6,
                          i % 128,
                          0,
                          i % NUM_PORTS
                          ));
    end
    wait_until_idle(20000);
  endtask

  // A cancelled RMW releases the read chained behind it
  task automatic test_cancel();
    req_t r;
    int unsigned read_serial;
    begin_phase("cancelled RMW releases its successor");
    insert_gap_pct = 0;
    r = make_req(OP_PWRITE, 0, 0, 1, 4, 6, 0, 0);
    r.status = RD_UNCORR;
    pending_q.push_back(r);
    read_serial = next_serial + 1;
    pending_q.push_back(make_req(OP_READ, 0, 0, 1, 4, 6, 0, 1));
    r = make_req(OP_SCRUB, 0, 0, 1, 4, 6, 0, SRC_SCRUB);
    r.status = RD_OK;
    pending_q.push_back(r);
    pending_q.push_back(make_req(OP_WRITE, 0, 0, 1, 4, 6, 0, 2));
    wait_until_idle(5000);
    check(wait_of.exists(read_serial), "read behind a cancelled RMW never issued");
  endtask

  // Self-refresh, power-down and a read straight after exit
  task automatic test_power();
    int unsigned all;
    begin_phase("power states and maintenance");
    all = 1;
    push_init(MNT_SRE, all, 30, 1'b1);
    push_init(MNT_SRX, all, 0, 1'b0);
    wait_until_idle(20000);
    for (int i = 0; i < 8; i++) begin
      pending_q.push_back(make_req(OP_READ, 0, 0, i % 2, 11, i, 0, 0));
    end
    push_init(MNT_ZQCS, all, 0, 1'b1);
    push_init(MNT_PDE, all, 20, 1'b0);
    push_init(MNT_PDX, all, 0, 1'b0);
    wait_until_idle(20000);
  endtask

  // ==========================================================================
  // Batch tests
  // ==========================================================================
  // Settle time of a batch as the specification gives it, in cycles
  function automatic longint settle_ref(bit was_write, bit now_write, bit same_rank);
    int gap;
    if (was_write && !now_write && same_rank) begin
      gap = int'(cfg_bus.cfg.timing.cwl) + 4 + int'(cfg_bus.cfg.timing.t_wtr_l);
    end else if (!was_write && now_write) begin
      gap = int'(cfg_bus.cfg.timing.t_rtw);
    end else begin
      gap = int'(cfg_bus.cfg.timing.t_rtrs);
    end
    return longint'((gap + 3) / 4 + 2);
  endfunction

  // Read hits on both ranks: every run that ends while both ranks still
  // have reads holds exactly RANK_BATCH CAS
  task automatic test_batch_length();
    int unsigned full;
    begin_phase("rank batch length");
    if (RANKS < 2) begin
      $display("[tb]   one rank, no rank batches to check");
      return;
    end
    cfg_bus.cfg.sched.rank_batch = 8'd12;
    insert_gap_pct = 0;
    clear_trace();
    for (int i = 0; i < 192; i++) begin
      pending_q.push_back(make_req(OP_READ, i % 2, (i / 2) % 2, 0, 5, (i / 4) % 128, 1, i % 4));
    end
    wait_until_idle(20000);
    if (run_open) begin
      runs.push_back(run_now);
      run_open = 1'b0;
    end
    full = 0;
    foreach (runs[k]) begin
      if ((runs[k].left_same > 0) && (runs[k].left_other > 0)) begin
        check(runs[k].len == 12, $sformatf(
              "run %0d on rank %0d held %0d CAS with both ranks busy, RANK_BATCH 12", k,
              runs[k].rank, runs[k].len));
        full++;
      end else begin
        check(runs[k].len <= 12 || (runs[k].left_other == 0), $sformatf(
              "run %0d on rank %0d held %0d CAS past RANK_BATCH", k, runs[k].rank, runs[k].len));
      end
    end
    $display("[tb]   %0d runs, %0d ended by length", runs.size(), full);
    check(full >= 10, "fewer than ten runs ended by length");
    cfg_bus.cfg.sched.rank_batch = 8'd32;
  endtask

  // Rank 0 reads need a new row every time, rank 1 reads hit. A batch that
  // has had no legal CAS ends after its settle time, never before.
  task automatic test_batch_idle();
    int unsigned idle_exits;
    begin_phase("idle batch exit after the turnaround");
    if (RANKS < 2) begin
      $display("[tb]   one rank, the idle exit is checked by the guarded-row test");
      return;
    end
    insert_gap_pct = 0;
    clear_trace();
    for (int i = 0; i < 240; i++) begin
      if (i % 4 == 0) begin
        pending_q.push_back(make_req(OP_READ, 0, 2, 1, 20 + (i / 4) % 2 + 2 * (i / 8), 3, 1, 0));
      end else begin
        pending_q.push_back(make_req(OP_READ, 1, i % 2, 0, 5, i % 128, 1, 1));
      end
    end
    wait_until_idle(40000);
    idle_exits = 0;
    for (int k = 0; k < batch_evs.size(); k++) begin
      if (batch_evs[k].cause == BATCH_END_IDLE) begin
        bit     was_write;
        longint need;
        idle_exits++;
        was_write = (k > 0) ? batch_evs[k-1].write : 1'b0;
        need = (k > 0) ? settle_ref(was_write, batch_evs[k].write,
                                    batch_evs[k-1].rank == batch_evs[k].rank) : 0;
        check(batch_evs[k].at - batch_evs[k].began >= need + 2, $sformatf(
              "idle exit %0d cycles into its batch, settle %0d plus two", batch_evs[k].at -
              batch_evs[k].began, need));
        foreach (runs[r]) begin
          if ((runs[r].rank == batch_evs[k].rank) && (runs[r].write == batch_evs[k].write) &&
              (runs[r].last < batch_evs[k].at) && (runs[r].last >= batch_evs[k].at - 2)) begin
            check(1'b0, $sformatf("idle exit at %0d with a CAS of the batch at %0d",
                                  batch_evs[k].at, runs[r].last));
          end
        end
      end
    end
    $display("[tb]   %0d batch ends, %0d idle exits", batch_evs.size(), idle_exits);
    check(idle_exits > 0, "rank 0 row misses never gave way to rank 1 hits");
  endtask

  // A top-class read on the other rank ends a long read batch as soon as its
  // row is open
  task automatic test_batch_urgent_rank();
    int unsigned top_serial;
    longint      bound;
    begin_phase("top-class read on the other rank");
    if (RANKS < 2) begin
      $display("[tb]   one rank, no other rank");
      return;
    end
    cfg_bus.cfg.sched.rank_batch = 8'd0;
    insert_gap_pct = 0;
    clear_trace();
    top_serial = next_serial + 60;
    for (int i = 0; i < 300; i++) begin
      if (i == 60) begin
        pending_q.push_back(make_req(OP_READ, 1, 1, 2, 9, 4, CLASS_TOP, 2));
      end
      pending_q.push_back(make_req(OP_READ, 0, i % 2, 0, 5, i % 128, 0, 0));
    end
    wait_until_idle(20000);
    // Insert to stage 1, ACT, tRCD, the registered exit and the rank switch
    bound = 3 + 1 + longint'((cfg_bus.cfg.timing.t_rcd + 3) / 4) + 3 + 1 +
        longint'((cfg_bus.cfg.timing.t_rtrs + 3) / 4) + 4;
    $display("[tb]   top-class read waited %0d cycles, bound %0d",
             wait_of.exists(top_serial) ? wait_of[top_serial] : -1, bound);
    check(wait_of.exists(top_serial) && (wait_of[top_serial] <= bound),
          "top-class read on the other rank waited past its bound");
    cfg_bus.cfg.sched.rank_batch = 8'd32;
  endtask

  // Port 1 holds write hits while port 0 streams reads: its exit comes only
  // after GUAR_FLOOR cycles of the read batch
  task automatic test_batch_guar(int unsigned floor);
    int unsigned guar_exits;
    longint      first_read;
    longint      first_write;
    begin_phase($sformatf("guaranteed-rate exit, floor %0d", floor));
    cfg_bus.cfg.sched.guar_floor = 8'(floor);
    cfg_bus.cfg.sched.rank_batch = 8'd0;
    cfg_bus.cfg.port_qos[1].rate_guar = 9'd128;
    insert_gap_pct = 0;
    clear_trace();
    first_read = -1;
    first_write = -1;
    for (int i = 0; i < 400; i++) begin
      if ((i % 50) == 5) begin
        pending_q.push_back(make_req(OP_WRITE, 0, 0, 1, 6, i % 128, 0, 1));
      end
      pending_q.push_back(make_req(OP_READ, 0, 0, 0, 5, i % 128, 0, 0));
    end
    wait_until_idle(40000);
    guar_exits = 0;
    foreach (batch_evs[k]) begin
      if (batch_evs[k].cause == BATCH_END_GUAR) begin
        guar_exits++;
      end
    end
    $display("[tb]   %0d guaranteed-rate exits of %0d batch ends", guar_exits, batch_evs.size());
    check(guar_exits > 0, "port 1 below its rate never ended a read batch");
    cfg_bus.cfg.port_qos[1].rate_guar = 9'd0;
    cfg_bus.cfg.sched.guar_floor = 8'd32;
    cfg_bus.cfg.sched.rank_batch = 8'd32;
  endtask

  // Entries A (older) and B of the next batch share a bank with different
  // rows. The bank opens A's row first and no PRE closes it before A's CAS.
  // The rows open while the current batch still issues.
  task automatic test_prepare_order();
    int unsigned cur_rank;
    int unsigned a_serial;
    int unsigned b_serial;
    int          fb;
    bit          next_write;
    begin_phase("preparation order of the next batch");
    cur_rank = RANKS - 1;
    next_write = (RANKS < 2);
    cfg_bus.cfg.sched.rank_batch = 8'd0;
    insert_gap_pct = 0;
    clear_trace();
    fb = 1;
    for (int i = 0; i < 8; i++) begin
      pending_q.push_back(make_req(OP_READ, cur_rank, 0, 0, 5, i, 0, 0));
    end
    a_serial = next_serial + 8;
    b_serial = next_serial + 9;
    pending_q.push_back(make_req(next_write ? OP_WRITE : OP_READ, 0, 0, 1, 100, 1, 0, 1));
    pending_q.push_back(make_req(next_write ? OP_WRITE : OP_READ, 0, 0, 1, 200, 2, 0, 1));
    for (int i = 8; i < 200; i++) begin
      pending_q.push_back(make_req(OP_READ, cur_rank, 0, 0, 5, i % 128, 0, 0));
    end
    wait_until_idle(20000);
    check(act_seen[fb].size() >= 2, "bank of A and B activated fewer than twice");
    if (act_seen[fb].size() >= 1) begin
      check(act_row_seen[fb][0] == 100, $sformatf("first row opened in the bank is %0d, not A's",
                                                  act_row_seen[fb][0]));
      check(cas_at.exists(a_serial), "A never issued");
      if (cas_at.exists(a_serial)) begin
        foreach (pre_seen[fb][k]) begin
          check(!((pre_seen[fb][k] > act_seen[fb][0]) && (pre_seen[fb][k] < cas_at[a_serial])),
                "A's row closed before A's CAS");
        end
        check(cas_at.exists(b_serial) && (cas_at[b_serial] > cas_at[a_serial]), "B before A");
      end
      if (RANKS > 1) begin
        bit later_cas;
        later_cas = 1'b0;
        foreach (runs[r]) begin
          if ((runs[r].rank == cur_rank) && (runs[r].last > act_seen[fb][0])) begin
            later_cas = 1'b1;
          end
        end
        if (run_open && (run_now.rank == cur_rank) && (run_now.last > act_seen[fb][0])) begin
          later_cas = 1'b1;
        end
        check(later_cas, "A's row was not opened while the current batch issued");
      end
    end
    cfg_bus.cfg.sched.rank_batch = 8'd32;
  endtask

  // A read miss of the current batch shares a bank with write hits of the
  // next batch. Its PRE waits for the writes unless the read turns urgent.
  task automatic test_pre_guard();
    int unsigned miss_serial;
    int unsigned write_first;
    longint      last_write;
    longint      first_pre;
    int          fb;
    begin_phase("no PRE under a queued next-batch hit");
    // Inside a read phase the writes are announced as the next batch only
    // once the phase is due to turn, here by WM_HIGH at the three writes
    cfg_bus.cfg.sched.wm_high = 6'd3;
    insert_gap_pct = 0;
    clear_trace();
    fb = 1;
    write_first = next_serial + 20;
    for (int i = 0; i < 20; i++) begin
      pending_q.push_back(make_req(OP_READ, 0, 0, 0, 5, i, 0, 0));
    end
    for (int i = 0; i < 3; i++) begin
      pending_q.push_back(make_req(OP_WRITE, 0, 0, 1, 7, 10 + i, 0, 1));
    end
    miss_serial = next_serial + 23 + 10;
    for (int i = 20; i < 160; i++) begin
      if (i == 30) begin
        pending_q.push_back(make_req(OP_READ, 0, 0, 1, 8, 1, 0, 2));
      end
      pending_q.push_back(make_req(OP_READ, 0, 0, 0, 5, i % 128, 0, 0));
    end
    wait_until_idle(20000);
    last_write = -1;
    for (int unsigned s = write_first; s < write_first + 3; s++) begin
      check(cas_at.exists(s), $sformatf("write serial %0d never issued", s));
      if (cas_at.exists(s) && (cas_at[s] > last_write)) begin
        last_write = cas_at[s];
      end
    end
    first_pre = -1;
    foreach (pre_seen[fb][k]) begin
      if ((first_pre < 0) && (act_seen[fb].size() > 0) && (pre_seen[fb][k] > act_seen[fb][0])) begin
        first_pre = pre_seen[fb][k];
      end
    end
    $display("[tb]   last write hit %0d, first PRE of the bank %0d, read miss waited %0d",
             last_write, first_pre, wait_of.exists(miss_serial) ? wait_of[miss_serial] : -1);
    check((first_pre < 0) || (first_pre > last_write) ||
          (wait_of.exists(miss_serial) &&
           (wait_of[miss_serial] >= longint'(cfg_bus.cfg.sched.age_thresh))),
          "PRE closed a row with queued next-batch hits for a non-urgent entry");
    check(wait_of.exists(miss_serial), "read miss never issued");
    cfg_bus.cfg.sched.wm_high = 6'(ENTRIES * 7 / 8);
  endtask

  // ==========================================================================
  // Bank owner tests
  // ==========================================================================
  // The owner bank is rank 0, bank group 1, bank 2 at product size and bank 1
  // at the proof size. Streams use other banks of the same rank.
  function automatic int unsigned owner_bg();
    return (BANKS > 4) ? 1 : 0;
  endfunction

  function automatic int unsigned owner_ba();
    return (BANKS > 4) ? 2 : 1;
  endfunction

  function automatic req_t stream_read(int unsigned i, int unsigned rank);
    if (BANKS > 4) begin
      return make_req(OP_READ, rank, (i % 2) * 2, 0, 5, (i / 2) % 128, 0, 0);
    end
    return make_req(OP_READ, rank, 0, 0, 5, i % 128, 0, 0);
  endfunction

  // Reads of both ranks, so that read batches of the two ranks alternate and
  // each new batch announces the one after it
  function automatic req_t stream_mixed(int unsigned i);
    if (RANKS < 2) begin
      return stream_read(i, 0);
    end
    return make_req(OP_READ, i % 2, ((i / 2) % 2) * 2, 0, 5, (i / 4) % 128, 0, 0);
  endfunction

  function automatic int unsigned push_req(req_t r);
    pending_q.push_back(r);
    return next_serial + pending_q.size() - 1;
  endfunction

  // Inserted in the next cycle, ahead of the queued stream
  function automatic int unsigned push_now(req_t r);
    pending_q.push_front(r);
    return next_serial;
  endfunction

  function automatic longint cycles_of(int unsigned nck);
    return longint'((nck + 3) / 4);
  endfunction

  // Runs after the cycle loop has handled the same clock edge
  task automatic step();
    @(negedge clk);
    #100ps;
  endtask

  function automatic bit tb_idle();
    return (pending_q.size() == 0) && (result_q.size() == 0) && !any_live() && !init_job.active &&
        (init_q.size() == 0);
  endfunction

  task automatic wait_hold(int fb, int unsigned serial, int unsigned limit, output longint at);
    at = -1;
    for (int unsigned n = 0; n < limit; n++) begin
      step();
      if (holds(fb, serial)) begin
        at = cycle;
        return;
      end
    end
  endtask

  function automatic int count_act(int fb, int unsigned row);
    int n;
    n = 0;
    foreach (act_seen[fb][k]) begin
      if (act_row_seen[fb][k] == row) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic longint act_of(int fb, int unsigned row, longint from);
    foreach (act_seen[fb][k]) begin
      if ((act_row_seen[fb][k] == row) && (act_seen[fb][k] >= from)) begin
        return act_seen[fb][k];
      end
    end
    return -1;
  endfunction

  function automatic bit pre_between(int fb, longint from, longint to);
    foreach (pre_seen[fb][k]) begin
      if ((pre_seen[fb][k] > from) && (pre_seen[fb][k] < to)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit act_between(int fb, longint from, longint to);
    foreach (act_seen[fb][k]) begin
      if ((act_seen[fb][k] > from) && (act_seen[fb][k] < to)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic longint waited(int unsigned serial);
    return wait_of.exists(serial) ? wait_of[serial] : -1;
  endfunction

  // Top-class reads A (older, row 10) and B (row 20) of one bank while
  // class-0 hits of row 5 queue around them. Pressing entries never take a
  // bank from each other, so A's row opens once, A issues, then B's row.
  task automatic test_owner_top_pair();
    int          fb;
    int unsigned a;
    int unsigned b;
    longint      act_a;
    longint      act_b;
    longint      bound;
    longint      both_at;
    int unsigned n;
    fb = int'(owner_bg() * 4 + owner_ba());
    owner_phase("owner: two top-class reads of one bank", fb);
    for (int i = 0; i < 6; i++) begin
      void'(push_req(make_req(OP_READ, 0, owner_bg(), owner_ba(), 5, i, 0, 0)));
      void'(push_req(stream_read(i, 0)));
    end
    a = push_req(make_req(OP_READ, 0, owner_bg(), owner_ba(), 10, 1, CLASS_TOP, 2));
    b = push_req(make_req(OP_READ, 0, owner_bg(), owner_ba(), 20, 2, CLASS_TOP, 3));
    for (int i = 0; i < 12; i++) begin
      void'(push_req(make_req(OP_READ, 0, owner_bg(), owner_ba(), 5, 10 + i, 0, 0)));
      void'(push_req(stream_read(6 + i, 0)));
    end

    // Both queued before A's CAS
    both_at = -1;
    n       = 0;
    while (!tb_idle() && (n < 5000)) begin
      step();
      n++;
      if ((both_at < 0) && (entry_of(a) >= 0) && (entry_of(b) >= 0)) begin
        both_at = cycle;
      end
    end
    check(n < 5000, "drain timed out after 5000 cycles");
    check(both_at >= 0, "start state: A and B were never queued together");
    watch_bank = -1;

    // PRE of row 5, ACT A, tRC to ACT B, tRCD
    bound = 3 + 2 * cycles_of(cfg_bus.cfg.timing.t_rc) + cycles_of(cfg_bus.cfg.timing.t_rp) +
        cycles_of(cfg_bus.cfg.timing.t_rcd) + cycles_of(cfg_bus.cfg.timing.t_rtp) + 16;
    $display("[tb]   A waited %0d, B waited %0d, bound %0d, row 10 opened %0d times, row 20 %0d",
             waited(a), waited(b), bound, count_act(fb, 10), count_act(fb, 20));
    check(cas_at.exists(a) && cas_at.exists(b), "a top-class read never issued");
    if (!(cas_at.exists(a) && cas_at.exists(b))) begin
      return;
    end
    check(cas_at[a] < cas_at[b], "younger top-class read issued first");
    check(count_act(fb, 10) == 1, $sformatf("A's row opened %0d times", count_act(fb, 10)));
    check(count_act(fb, 20) == 1, $sformatf("B's row opened %0d times", count_act(fb, 20)));
    check(waited(b) <= bound, "B not served within its bound");
    act_a = act_of(fb, 10, 0);
    act_b = act_of(fb, 20, 0);
    if ((act_a < 0) || (act_b < 0)) begin
      return;
    end
    check(!pre_between(fb, act_a, cas_at[a]), "PRE between A's ACT and A's CAS");
    check(!pre_between(fb, act_b, cas_at[b]), "PRE between B's ACT and B's CAS");
    check(act_b > cas_at[a], "B's row opened before A's CAS");
    check(!act_between(fb, cas_at[a], act_b), "another row opened between A's CAS and B's ACT");
    for (longint c = act_a + 2; c < cas_at[a]; c++) begin
      if (held_by(c) != int'(a)) begin
        check(1'b0, $sformatf("bank not held by A in cycle %0d between its ACT and CAS", c));
        break;
      end
    end
    for (longint c = act_b + 2; c < cas_at[b]; c++) begin
      if (held_by(c) != int'(b)) begin
        check(1'b0, $sformatf("bank not held by B in cycle %0d between its ACT and CAS", c));
        break;
      end
    end
    foreach (own_log[k]) begin
      if ((own_log[k].serial == int'(b)) && own_log[k].hold && (own_log[k].at < cas_at[a])) begin
        check(1'b0, $sformatf("B held the bank in cycle %0d, before A's CAS", own_log[k].at));
        break;
      end
    end
  endtask

  // Common start of an owner phase: the unit defaults, no guaranteed rates,
  // and a fresh trace of the watched bank
  task automatic owner_phase(string name, int fb);
    begin_phase(name);
    sched_defaults();
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_bus.cfg.port_qos[p].rate_guar = '0;
      cfg_bus.cfg.port_qos[p].wr_res    = '0;
    end
    insert_gap_pct = 0;
    clear_trace();
    own_log.delete();
    watch_bank = fb;
  endtask

  task automatic owner_phase_end();
    wait_until_idle(20000);
    watch_bank = -1;
  endtask

  function automatic string batches_now();
    return $sformatf("current %s %0d, next %s %0d", u_sched.mode_write ? "write" : "read",
                     u_sched.cur_rank, u_sched.next_write ? "write" : "read", u_sched.next_rank);
  endfunction

  // Cycles from the first cycle in which the entry of serial is in the
  // current batch until it owns the watched bank, -1 when it never did both
  function automatic longint owned_after_cur(int unsigned serial, longint cur_from);
    longint owned_at;
    if (cur_from < 0) begin
      return -1;
    end
    owned_at = first_owned(serial, 0);
    return (owned_at < 0) ? -1 : owned_at - cur_from;
  endfunction

  // Reads of both ranks stream while a class-0 write W to row, col of the
  // owner bank waits for its batch. WM_HIGH 1 announces the write batch as
  // soon as reads are done on the other rank. Returns once W holds the bank
  // while the current batch reads, or with held_at -1 after the queue has
  // drained when it never did.
  task automatic held_write_under_reads(int fb, int row, int col, output int unsigned w,
                                        output longint held_at);
    longint start;
    cfg_bus.cfg.sched.wm_low = 6'd0;
    start = cycle;
    if (cfg_bus.cfg.geom.two_ranks) begin
      cfg_bus.cfg.sched.wm_high = 6'd1;
      for (int i = 0; i < 12; i++) begin
        void'(push_req(stream_mixed(i)));
      end
      w = push_req(make_req(OP_WRITE, 0, owner_bg(), owner_ba(), row, col, 0, 1));
      for (int i = 12; i < 600; i++) begin
        void'(push_req(stream_mixed(i)));
      end
    end else begin
      // At one rank a read phase announces its own reads, and a watermark
      // turn would end the batch at once, so W's port is made to fall below
      // its guaranteed rate, which announces the write batch while the
      // reads go on. The rate is cleared once the port is below it, so that
      // W's CAS repays the deficit. A read batch left from the last phase
      // may be past its length, so a write of another bank first ends it,
      // and W goes in after the fresh read batch has issued four CAS.
      void'(push_req(make_req(OP_WRITE, 0, 0, 0, 5, 126, 0, 0)));
      wait_until_idle(2000);
      for (int i = 0; i < 600; i++) begin
        void'(push_req(stream_mixed(i)));
      end
      held_at = -1;
      for (int n = 0; n < 200; n++) begin
        step();
        if (!u_sched.mode_write && (cas_at.size() >= 5)) begin
          held_at = cycle;
          break;
        end
      end
      check(held_at >= 0, $sformatf("start state: no read batch within 200 cycles (%s)",
                                    batches_now()));
      cfg_bus.cfg.port_qos[1].rate_guar = 9'd64;
      w = push_now(make_req(OP_WRITE, 0, owner_bg(), owner_ba(), row, col, 0, 1));
    end
    held_at = -1;
    for (int n = 0; n < 400; n++) begin
      step();
      if (!cfg_bus.cfg.geom.two_ranks && u_sched.below_rate[1]) begin
        cfg_bus.cfg.port_qos[1].rate_guar = '0;
      end
      if (holds(fb, w) && !u_sched.mode_write) begin
        held_at = cycle;
        break;
      end
    end
    check(held_at >= 0, $sformatf(
          "start state: W never held its bank in a read batch within 400 cycles (%s)",
          batches_now()));
    if (held_at < 0) begin
      owner_phase_end();
    end else begin
      $display("[tb]   start state after %0d cycles, W holds the bank (%s)", held_at - start,
               batches_now());
    end
  endtask

  // Reads of both ranks stream while a class-0 write W holds the owner bank
  // for the announced write batch. A top-class read T of another row takes
  // the bank, and W cannot get it back before T's CAS.
  task automatic test_owner_top_take();
    int          fb;
    int unsigned w;
    int unsigned t;
    longint      held_at;
    longint      t_owner;
    longint      act_t;
    longint      bound;
    fb = int'(owner_bg() * 4 + owner_ba());
    owner_phase("owner: top-class read takes a held bank", fb);
    held_write_under_reads(fb, 30, 3, w, held_at);
    if (held_at < 0) begin
      return;
    end
    t = push_now(make_req(OP_READ, 0, owner_bg(), owner_ba(), 40, 4, CLASS_TOP, 2));
    step();
    check(holds(fb, w), "start state: W no longer held its bank when T was inserted");
    owner_phase_end();

    bound = 3 + cycles_of(cfg_bus.cfg.timing.t_rc) + cycles_of(cfg_bus.cfg.timing.t_rcd) + 16;
    check(cas_at.exists(t) && cas_at.exists(w), "T or W never issued");
    if (!(cas_at.exists(t) && cas_at.exists(w))) begin
      return;
    end
    t_owner = first_owned(t, 0);
    act_t   = act_of(fb, 40, 0);
    $display("[tb]   T waited %0d (bound %0d), owned the bank %0d cycles after insertion",
             waited(t), bound, (t_owner < 0) ? -1 : t_owner - (cas_at[t] - waited(t)));
    check(cas_at[t] < cas_at[w], "W issued before the top-class read that took its bank");
    check(waited(t) <= bound, "top-class read not served within its bound");
    check((t_owner >= 0) && (t_owner - (cas_at[t] - waited(t)) <= 6),
          "top-class read did not own the bank within six cycles of insertion");
    check(act_t >= 0 && !pre_between(fb, act_t, cas_at[t]), "T's row closed before T's CAS");
    check(act_of(fb, 30, cas_at[t]) >= 0, "W's row not opened again after T's CAS");
  endtask

  // Watch a read X of the watched bank after its insertion: the first cycle
  // it is in the current batch, then the drain
  task automatic watch_current(int unsigned x, output longint cur_at);
    int n;
    cur_at = -1;
    n = 0;
    while (!tb_idle() && (n < 20000)) begin
      int x_idx;
      step();
      n++;
      x_idx = entry_of(x);
      if ((cur_at < 0) && (x_idx >= 0) && u_sched.in_cur[x_idx]) begin
        cur_at = cycle;
      end
    end
    check(n < 20000, "drain timed out after 20000 cycles");
    watch_bank = -1;
  endtask

  // Reads of both ranks stream. A class-0 write W on rank 1 holds the owner
  // bank for the announced write batch of rank 1 while rank 1 reads. A
  // top-class write on rank 0 then renames the announced batch, so W belongs
  // to neither batch, and a class-0 read X of rank 1 must take the bank. At
  // one rank no rename can leave a write outside both batches, so the phase
  // runs at two ranks and the guaranteed-rate phase covers one rank.
  task automatic test_owner_stale();
    int          fb;
    int unsigned w;
    int unsigned q;
    int unsigned x;
    int          w_idx;
    longint      start;
    longint      held_at;
    longint      stale_at;
    longint      x_cur;
    int          last_rank;
    if (RANKS < 2) begin
      return;
    end
    fb = 16 + int'(owner_bg() * 4 + owner_ba());
    owner_phase("owner: stale owner after a rename gives way to the current batch", fb);
    cfg_bus.cfg.sched.wm_high = 6'd1;
    cfg_bus.cfg.sched.wm_low  = 6'd0;
    start = cycle;
    for (int i = 0; i < 600; i++) begin
      void'(push_req(stream_mixed(i)));
    end

    // W goes in as a rank-0 read batch starts with rank 1 announced, so the
    // writes of rank 1 are announced when the rank-1 read batch starts
    held_at   = -1;
    last_rank = 0;
    for (int n = 0; n < 400; n++) begin
      step();
      if (!u_sched.mode_write && (u_sched.cur_rank == 0) && (last_rank == 1) &&
          !u_sched.next_write && (u_sched.next_rank == 1) && (cas_at.size() > 16)) begin
        held_at = cycle;
        break;
      end
      last_rank = int'(u_sched.cur_rank);
    end
    check(held_at >= 0, $sformatf(
          "start state: rank 0 never read with rank 1 announced within 400 cycles (%s)",
          batches_now()));
    w = push_now(make_req(OP_WRITE, 1, owner_bg(), owner_ba(), 30, 3, 0, 1));
    step();
    $display("[tb]   W (serial %0d) queued in cycle %0d (%s)", w,
             (entry_of(w) >= 0) ? rec[entry_of(w)].inserted : -1, batches_now());

    // W holds while rank 1 reads and the writes of rank 1 are announced
    held_at = -1;
    for (int n = 0; n < 400; n++) begin
      step();
      if (holds(fb, w) && !u_sched.mode_write && (u_sched.cur_rank == 1) && u_sched.next_write &&
          (u_sched.next_rank == 1)) begin
        held_at = cycle;
        break;
      end
    end
    check(held_at >= 0, $sformatf(
          "start state: W never held its bank in a rank-1 read batch within 400 cycles (%s)",
          batches_now()));
    if (held_at < 0) begin
      owner_phase_end();
      return;
    end

    q = push_now(make_req(OP_WRITE, 0, 3, 3, 90, 1, CLASS_TOP, 3));
    stale_at = -1;
    for (int n = 0; n < 40; n++) begin
      step();
      w_idx = entry_of(w);
      if ((w_idx >= 0) && holds(fb, w) && !u_sched.in_cur[w_idx] && !u_sched.in_next[w_idx] &&
          !u_sched.mode_write && (u_sched.cur_rank == 1)) begin
        stale_at = cycle;
        break;
      end
    end
    check(stale_at >= 0, $sformatf(
          "start state: W never held its bank outside both batches while rank 1 read (%s)",
          batches_now()));
    if (stale_at < 0) begin
      owner_phase_end();
      return;
    end
    $display("[tb]   start state after %0d cycles, W holds outside both batches (%s)",
             stale_at - start, batches_now());
    x = push_now(make_req(OP_READ, 1, owner_bg(), owner_ba(), 35, 5, 0, 2));
    watch_current(x, x_cur);

    check(cas_at.exists(x) && cas_at.exists(w) && cas_at.exists(q),
          "X, W or the rank-0 write never issued");
    check_stale_taken(x, w, x_cur, fb, 35);
  endtask

  // The current-batch read X owns the stale owner W's bank within eight
  // cycles of joining the batch, and opens its row before W's CAS
  task automatic check_stale_taken(int unsigned x, int unsigned w, longint x_cur, int fb,
                                   int unsigned row);
    longint x_owner;
    longint x_act;

    if (!(cas_at.exists(x) && cas_at.exists(w))) begin
      return;
    end
    x_owner = owned_after_cur(x, x_cur);
    x_act   = act_of(fb, row, 0);
    $display("[tb]   X owned the bank %0d cycles after it joined the current batch, its row opened at %0d, W's CAS at %0d",
             x_owner, x_act, cas_at[w]);
    check((x_owner >= -2) && (x_owner <= 8),
          "current-batch read did not own the bank within eight cycles of joining the batch");
    check((x_act >= 0) && (x_act < cas_at[w]), "X's row not opened before W's CAS");
  endtask

  // Reads stream on rank 0 (on both ranks at two ranks). Port 1 is owed
  // bandwidth: its write WA hits the stream's open row, so it is ready in
  // the other direction and the port's deficit grows. Port 1's class-0 write
  // W of the owner bank then owns the bank as an entry of a port below its
  // rate, in neither batch, and opens its row. A class-0 read X of the owner
  // bank must take the bank once it is in the current batch. GUAR_FLOOR 255
  // keeps the guaranteed-rate turn away for the first 255 cycles of the read
  // phase, and a write of the stream bank first ends the read phase left
  // from the last test, whose age may already be past the floor.
  task automatic test_owner_stale_guar();
    int          fb;
    int unsigned w;
    int unsigned wa;
    int unsigned x;
    int unsigned stream_len;
    int          w_idx;
    longint      start;
    longint      stale_at;
    longint      x_cur;
    fb = int'(owner_bg() * 4 + owner_ba());
    owner_phase("owner: stale owner below its guaranteed rate gives way to the current batch", fb);
    if (!cfg_bus.cfg.geom.two_ranks) begin
      $display("[tb]   not run: the phase is written for two ranks");
      return;
    end
    void'(push_req(make_req(OP_WRITE, 0, 0, 0, 5, 126, 0, 0)));
    wait_until_idle(2000);
    cfg_bus.cfg.sched.rank_batch         = 8'd16;
    cfg_bus.cfg.sched.guar_floor         = 8'd255;
    cfg_bus.cfg.port_qos[1].rate_guar    = 9'd256;
    stream_len = (RANKS > 1) ? 300 : 100;
    start = cycle;
    for (int i = 0; i < 12; i++) begin
      void'(push_req((RANKS > 1) ? stream_mixed(i) : stream_read(i, 0)));
    end
    wa = push_req(make_req(OP_WRITE, 0, 0, 0, 5, 127, 0, 1));
    w  = push_req(make_req(OP_WRITE, 0, owner_bg(), owner_ba(), 32, 3, 0, 1));
    for (int i = 12; i < int'(stream_len); i++) begin
      void'(push_req((RANKS > 1) ? stream_mixed(i) : stream_read(i, 0)));
    end

    stale_at = -1;
    for (int n = 0; n < 300; n++) begin
      step();
      w_idx = entry_of(w);
      if ((w_idx >= 0) && holds(fb, w) && !u_sched.in_cur[w_idx] && !u_sched.in_next[w_idx] &&
          !u_sched.mode_write && !pressing_ref(w_idx)) begin
        stale_at = cycle;
        break;
      end
    end
    check(stale_at >= 0, $sformatf(
          "start state: W never held its bank outside both batches within 300 cycles (%s)",
          batches_now()));
    if (stale_at < 0) begin
      owner_phase_end();
      owner_repay_deficit();
      return;
    end
    $display("[tb]   start state after %0d cycles, W holds outside both batches (%s)",
             stale_at - start, batches_now());
    x = push_now(make_req(OP_READ, 0, owner_bg(), owner_ba(), 37, 5, 0, 2));
    watch_current(x, x_cur);

    owner_repay_deficit();
    check(cas_at.exists(x) && cas_at.exists(w) && cas_at.exists(wa), "X, W or WA never issued");
    check_stale_taken(x, w, x_cur, fb, 37);
  endtask

  // Port 1's deficit outlives the phase, and the guaranteed-rate exit would
  // then cut the batches of later phases. Sixteen CAS of the port pay it back.
  task automatic owner_repay_deficit();
    cfg_bus.cfg.port_qos[1].rate_guar = '0;
    for (int i = 0; i < 16; i++) begin
      req_t r;
      r     = stream_read(200 + i, 0);
      r.src = 1;
      void'(push_req(r));
    end
    wait_until_idle(20000);
  endtask

  // W holds the owner bank when a forced refresh blocks rank 0. No ACT or
  // CAS enters the block (checked every cycle), the REF closes W's row, and
  // W opens its row again afterwards.
  task automatic test_owner_refresh();
    int          fb;
    int unsigned w;
    int unsigned refs_before;
    longint      held_at;
    longint      block_at;
    longint      ref_at;
    longint      reopen;
    fb = int'(owner_bg() * 4 + owner_ba());
    owner_phase("owner: forced-refresh block on the owner's rank", fb);
    held_write_under_reads(fb, 50, 6, w, held_at);
    if (held_at < 0) begin
      return;
    end

    refs_before           = ref_count;
    ref_job.active        = 1'b1;
    ref_job.step          = 0;
    ref_job.op            = MNT_REF;
    ref_job.rank_mask     = 1;
    ref_job.hold          = 0;
    ref_job.needs_close   = 1'b1;
    block_at              = cycle + 1;
    ref_at                = -1;
    for (int n = 0; n < 2000; n++) begin
      step();
      if (ref_count != refs_before) begin
        ref_at = cycle;
        break;
      end
    end
    check(ref_at >= 0, "REF never granted");
    owner_phase_end();

    check(cas_at.exists(w), "W never issued");
    if (!cas_at.exists(w) || (ref_at < 0)) begin
      return;
    end
    reopen = act_of(fb, 50, ref_at);
    $display("[tb]   block from %0d, REF at %0d, W's row opened again at %0d, W's CAS at %0d",
             block_at, ref_at, reopen, cas_at[w]);
    check(!act_between(fb, block_at + 2, ref_at), "ACT to the owner bank inside the block");
    check((reopen > ref_at) && (reopen < cas_at[w]), "W's row not opened again after the REF");
    check((owned_by(reopen) == int'(w)) || (held_by(reopen + 2) == int'(w)),
          "W did not own the bank when its row opened again after the REF");
  endtask

  // A write stream runs on rank 0 with MIN_BATCH and RANK_BATCH long. A
  // class-3 read H of the owner bank opens its row and holds it. A class-0
  // read U of another row then turns urgent (AGE_THRESH 16) while H waits for
  // its CAS. The phase programs tRCD at 160 nCK to make that wait 40 cycles,
  // because a pressing read otherwise issues a few cycles after its ACT. Both
  // are pressing, so no take-over case applies and U must not own the bank
  // before H's CAS.
  task automatic test_owner_class3_keep();
    int          fb;
    int unsigned h;
    int unsigned u;
    int unsigned writes;
    longint      start;
    longint      held_at;
    longint      urgent_at;
    longint      act_h;
    logic [7:0]  t_rcd_saved;
    fb = int'(owner_bg() * 4 + owner_ba());
    owner_phase("owner: class-3 holder keeps its bank against urgent reads", fb);
    writes = (BANKS > 4) ? 240 : 120;
    t_rcd_saved = cfg_bus.cfg.timing.t_rcd;
    cfg_bus.cfg.timing.t_rcd       = 8'd160;
    cfg_bus.cfg.sched.age_thresh   = 12'd16;
    cfg_bus.cfg.sched.escal_time   = 12'd4000;
    cfg_bus.cfg.sched.min_batch    = 8'(writes - 20);
    cfg_bus.cfg.sched.rank_batch   = 8'd255;
    cfg_bus.cfg.sched.wm_low       = 6'd0;
    cfg_bus.cfg.port_qos[0].wr_res = 6'(ENTRIES);
    start = cycle;
    for (int i = 0; i < int'(writes); i++) begin
      req_t r;
      r    = stream_read(i, 0);
      r.op = OP_WRITE;
      void'(push_req(r));
    end

    // H goes in once the batch writes, U once H holds
    held_at = -1;
    for (int n = 0; n < 200; n++) begin
      step();
      if (u_sched.mode_write && (cas_at.size() != 0)) begin
        break;
      end
    end
    h = push_now(make_req(OP_READ, 0, owner_bg(), owner_ba(), 70, 1, CLASS_TOP, 2));
    wait_hold(fb, h, 100, held_at);
    check(held_at >= 0, $sformatf("start state: H never held its bank within 100 cycles (%s)",
                                  batches_now()));
    if (held_at < 0) begin
      owner_phase_end();
      cfg_bus.cfg.timing.t_rcd = t_rcd_saved;
      return;
    end
    u = push_now(make_req(OP_READ, 0, owner_bg(), owner_ba(), 80, 2, 0, 3));

    urgent_at = -1;
    for (int n = 0; n < 200; n++) begin
      int u_idx;
      step();
      u_idx = entry_of(u);
      if ((u_idx >= 0) &&
          (cycle - rec[u_idx].inserted >= longint'(cfg_bus.cfg.sched.age_thresh) + 2)) begin
        urgent_at = cycle;
        break;
      end
      if (u_idx < 0) begin
        break;
      end
    end
    check((urgent_at >= 0) && holds(fb, h) && !cas_at.exists(h), $sformatf(
          "start state: U not urgent while H held its bank (U urgent at %0d, %s)", urgent_at,
          batches_now()));
    if (urgent_at >= 0) begin
      $display("[tb]   start state after %0d cycles, H holds and U is urgent (%s)",
               urgent_at - start, batches_now());
    end
    owner_phase_end();
    cfg_bus.cfg.timing.t_rcd = t_rcd_saved;

    check(cas_at.exists(h) && cas_at.exists(u), "H or U never issued");
    if (!(cas_at.exists(h) && cas_at.exists(u))) begin
      return;
    end
    act_h = act_of(fb, 70, 0);
    $display("[tb]   H's row opened at %0d, H's CAS at %0d, U's CAS at %0d, U owned the bank first at %0d",
             act_h, cas_at[h], cas_at[u], first_owned(u, 0));
    check(cas_at[h] < cas_at[u], "U issued before H");
    check(count_act(fb, 70) == 1, $sformatf("H's row opened %0d times", count_act(fb, 70)));
    check((act_h >= 0) && !pre_between(fb, act_h, cas_at[h]), "H's row closed before H's CAS");
    check((first_owned(u, 0) < 0) || (first_owned(u, 0) > cas_at[h]),
          "U owned the bank before H's CAS");
  endtask

  // A partial write P, a read R and a write V of one line, and a read H of
  // another column in the same row. R and V wait for P's write CAS, and no
  // successor owns the bank before it.
  task automatic test_owner_rmw();
    int          fb;
    int unsigned p;
    int unsigned r;
    int unsigned v;
    int unsigned h;
    req_t        rq;
    int unsigned n;
    bit          waiting_in_batch;
    bit          successor_owns;
    bit          result_in_batch;
    fb = int'(owner_bg() * 4 + owner_ba());
    owner_phase("owner: RMW chain of one line", fb);
    for (int i = 0; i < 12; i++) begin
      void'(push_req(stream_mixed(i)));
    end
    rq        = make_req(OP_PWRITE, 0, owner_bg(), owner_ba(), 60, 1, 0, 1);
    rq.status = RD_OK;
    p = push_req(rq);
    r = push_req(make_req(OP_READ, 0, owner_bg(), owner_ba(), 60, 1, 0, 2));
    v = push_req(make_req(OP_WRITE, 0, owner_bg(), owner_ba(), 60, 1, 0, 3));
    h = push_req(make_req(OP_READ, 0, owner_bg(), owner_ba(), 60, 2, 0, 0));
    for (int i = 12; i < 150; i++) begin
      void'(push_req(stream_mixed(i)));
    end

    // Each rule is reported once, at its first failing cycle
    n = 0;
    waiting_in_batch = 0;
    successor_owns   = 0;
    result_in_batch  = 0;
    while (!tb_idle() && (n < 5000)) begin
      int p_idx;
      int r_idx;
      int v_idx;
      int owner;
      step();
      n++;
      p_idx = entry_of(p);
      r_idx = entry_of(r);
      v_idx = entry_of(v);
      owner = u_sched.owner_valid[fb] ? int'(u_sched.owner_idx[fb]) : -1;
      if (!done_serial.exists(p)) begin
        if (((r_idx >= 0) && (u_sched.in_cur[r_idx] || u_sched.in_next[r_idx])) ||
            ((v_idx >= 0) && (u_sched.in_cur[v_idx] || u_sched.in_next[v_idx]))) begin
          check(waiting_in_batch, "R or V counted in a batch before P's write CAS");
          waiting_in_batch = 1'b1;
        end
        if ((owner >= 0) && ((owner == r_idx) || (owner == v_idx))) begin
          check(successor_owns, "R or V owns the bank before P's write CAS");
          successor_owns = 1'b1;
        end
      end
      if ((p_idx >= 0) && rec[p_idx].read_done && !rec[p_idx].result_seen &&
          read_cas_at.exists(p) && (read_cas_at[p] < cycle) &&
          (u_sched.in_cur[p_idx] || u_sched.in_next[p_idx])) begin
        check(result_in_batch, "P counted in a batch while it waits for its read result");
        result_in_batch = 1'b1;
      end
    end
    check(n < 5000, "drain timed out after 5000 cycles");
    watch_bank = -1;

    check(read_cas_at.exists(p) && cas_at.exists(p) && cas_at.exists(r) && cas_at.exists(v) &&
          cas_at.exists(h), "an entry of the RMW test never issued");
    if (!(read_cas_at.exists(p) && cas_at.exists(p) && cas_at.exists(r) && cas_at.exists(v))) begin
      return;
    end
    $display("[tb]   P read %0d, P write %0d, R %0d, V %0d", read_cas_at[p], cas_at[p], cas_at[r],
             cas_at[v]);
    check(read_cas_at[p] < cas_at[p], "P's write CAS before its read CAS");
    check(cas_at[p] < cas_at[r], "R before P's write CAS");
    check(cas_at[r] < cas_at[v], "V before R");
  endtask

  // Top-class writes own every bank but the one that a rank-1 read stream
  // uses (every bank at the proof size), and reads of other rows in those
  // banks cannot take them. Everything must drain before any entry turns
  // urgent. The stream stays in one bank group, so its CAS come every tCCD_L.
  //
  // At two ranks the first write whose row opens ends the read batch through
  // the pressing exit, and at the DDR4 tRCD that write issues before the
  // last of the 31 writes is queued. The phase therefore programs tRCD at
  // 255 nCK (64 cycles), longer than queueing and activating the 31 writes
  // takes at the tFAW rate of both ranks, and queues them back to back once
  // the stream has issued, alternating ranks and bank groups.
  task automatic test_owner_all_banks();
    int unsigned total;
    int unsigned owned;
    int unsigned held;
    int unsigned most_owned;
    int unsigned most_held;
    int unsigned n;
    int unsigned used_banks;
    int unsigned stream_i;
    int          stream_bank;
    longint      start;
    longint      all_owned_at;
    longint      all_held_at;
    longint      first_write_cas;
    string       batches_at_all;
    logic [7:0]  t_rcd_saved;
    owner_phase("owner: every bank owned, then progress", -1);
    cfg_bus.cfg.sched.rank_batch = 8'd255;
    stream_bank = (RANKS > 1) ? 16 : -1;
    used_banks  = 0;
    for (int fb = 0; fb < NUM_BANKS; fb++) begin
      if (bank_used(fb) && (fb != stream_bank)) begin
        used_banks++;
      end
    end
    t_rcd_saved = cfg_bus.cfg.timing.t_rcd;
    start       = cycle;

    if (RANKS > 1) begin
      cfg_bus.cfg.timing.t_rcd = 8'd255;
      stream_i = 0;
      for (int i = 0; i < 8; i++) begin
        void'(push_req(make_req(OP_READ, 1, 0, 0, 5, stream_i++, 0, 0)));
      end
      n = 0;
      while ((cas_at.size() == 0) && (n < 200)) begin
        step();
        n++;
      end
      check(n < 200, "start state: the rank-1 stream never issued");

      // Writes: bank groups 0 to 3 of one bank, then the next bank
      for (int k = 0; k < 16; k++) begin
        for (int r = 0; r < 2; r++) begin
          int fb;
          fb = r * 16 + (k % 4) * 4 + k / 4;
          if (bank_used(fb) && (fb != stream_bank)) begin
            void'(push_req(make_req(OP_WRITE, fb / 16, (fb % 16) / 4, fb % 4, 72, fb % 128,
                                    CLASS_TOP, 1)));
          end
        end
      end
      for (int fb = 0; fb < NUM_BANKS; fb++) begin
        if (bank_used(fb) && (fb != stream_bank)) begin
          void'(push_req(make_req(OP_READ, fb / 16, (fb % 16) / 4, fb % 4, 82, fb % 128, 0, 2)));
          void'(push_req(make_req(OP_READ, 1, 0, 0, 5, stream_i++, 0, 0)));
        end
      end
      for (int i = 0; i < 20; i++) begin
        void'(push_req(make_req(OP_READ, 1, 0, 0, 5, stream_i++, 0, 0)));
      end
    end else begin
      int unsigned first;
      first = next_serial;
      for (int b = 0; b < BANKS; b++) begin
        void'(push_req(make_req(OP_READ, 0, b / 4, b % 4, 82, b, 0, 2)));
      end
      n = 0;
      while (!(done_serial.exists(first) && done_serial.exists(first + 1)) && (n < 200)) begin
        step();
        n++;
      end
      check(n < 200, "start state: the first reads of row 82 never issued");
      for (int b = 0; b < BANKS; b++) begin
        void'(push_req(make_req(OP_WRITE, 0, b / 4, b % 4, 72, b, CLASS_TOP, 1)));
      end
      for (int b = 0; b < BANKS; b++) begin
        void'(push_req(make_req(OP_READ, 0, b / 4, b % 4, 82, 8 + b, 0, 2)));
        void'(push_req(make_req(OP_READ, 0, b / 4, b % 4, 82, 16 + b, 0, 3)));
      end
    end
    total = pending_q.size() + completed;

    most_owned      = 0;
    most_held       = 0;
    all_owned_at    = -1;
    all_held_at     = -1;
    first_write_cas = -1;
    batches_at_all  = "";
    n               = 0;
    while (!tb_idle() && (n < 20000)) begin
      step();
      n++;
      if (cmd.cas.valid && cmd.cas.write && (first_write_cas < 0)) begin
        first_write_cas = cycle;
      end
      owned = 0;
      held  = 0;
      for (int fb = 0; fb < NUM_BANKS; fb++) begin
        if (bank_used(fb) && (fb != stream_bank) && u_sched.owner_valid[fb]) begin
          int idx;
          owned++;
          idx = int'(u_sched.owner_idx[fb]);
          if (u_sched.owner_hold[fb] && (idx < ENTRIES) && (rec[idx].req.op == OP_WRITE)) begin
            held++;
          end
        end
      end
      if ($test$plusargs("owner_trace")) begin
        $display("[trace] %0d owned %0d held %0d pending %0d %s end %0d %s", cycle, owned, held,
                 pending_q.size(), batches_now(), u_sched.batch_end_valid,
                 u_sched.batch_end_cause.name());
      end
      if ((owned == used_banks) && (all_owned_at < 0)) begin
        all_owned_at   = cycle;
        batches_at_all = batches_now();
      end
      if ((held == used_banks) && (all_held_at < 0)) begin
        all_held_at = cycle;
      end
      most_owned = (owned > most_owned) ? owned : most_owned;
      most_held  = (held > most_held) ? held : most_held;
    end
    cfg_bus.cfg.timing.t_rcd = t_rcd_saved;
    $display("[tb]   %0d requests, %0d of %0d banks owned at once (first after %0d cycles, %s), %0d held by writes at once, drained in %0d cycles, longest wait %0d",
             total, most_owned, used_banks, (all_owned_at < 0) ? -1 : all_owned_at - start,
             batches_at_all, most_held, cycle - start, max_wait);
    $display("[tb]   every bank held by its write from %0d, first write CAS at %0d",
             (all_held_at < 0) ? -1 : all_held_at - start,
             (first_write_cas < 0) ? -1 : first_write_cas - start);
    check(n < 20000, "queue did not drain with every bank owned");
    check(most_owned == used_banks,
          "start state: the banks of the top-class writes were never all owned at once");
    check(most_held * 2 >= used_banks, "start state: writes held fewer than half the banks at once");
    check(max_wait < longint'(cfg_bus.cfg.sched.age_thresh), $sformatf(
          "longest wait %0d reached AGE_THRESH %0d, so only the age cap made progress", max_wait,
          cfg_bus.cfg.sched.age_thresh));
  endtask

  // Class-0 writes of the announced write batch of rank 0 own and hold every
  // bank of rank 0 (all but the stream's bank at one rank) while the current
  // batch reads, which at two ranks is a read batch of rank 1. At one rank
  // the writes are announced by the guaranteed-rate rule, and reads of row
  // 82 in the held banks then join the current batch. A
  // current-batch entry may not take a bank held for the next batch, so they
  // wait for the write batch, and every entry must drain before any entry
  // turns urgent.
  task automatic test_owner_next_hold();
    int          bank_fb [$];
    int unsigned write_of[int];
    int unsigned read_of [int];
    int unsigned kept_from_cur;
    int unsigned serial;
    int unsigned held;
    int unsigned most_held;
    int unsigned taken_early;
    int unsigned n;
    bit          one_rank;
    longint      start;
    longint      held_at;
    longint      first_write_cas;
    string       end_cause;
    int unsigned live_goal;
    one_rank  = !cfg_bus.cfg.geom.two_ranks;
    end_cause = "no batch end";
    if (one_rank) begin
      owner_phase("owner: announced writes hold every free bank of rank 0, one rank", -1);
    end else begin
      owner_phase("owner: announced writes hold every free bank of rank 0, two ranks", -1);
    end
    start = cycle;

    // Banks of rank 0 that no stream read uses, the owner bank first
    bank_fb.push_back(int'(owner_bg() * 4 + owner_ba()));
    for (int b = 0; b < int'(BANKS); b++) begin
      if ((b != bank_fb[0]) && (!one_rank || (b != 0))) begin
        bank_fb.push_back(b);
      end
    end

    // Start state: a read batch with writes of rank 0 announced
    if (!one_rank) begin
      held_write_under_reads(bank_fb[0], 72, bank_fb[0], serial, held_at);
      if (held_at < 0) begin
        return;
      end
      write_of[bank_fb[0]] = serial;
      cfg_bus.cfg.sched.rank_batch = 8'd96;
      for (int k = 1; k < bank_fb.size(); k++) begin
        write_of[bank_fb[k]] = push_now(make_req(OP_WRITE, 0, bank_fb[k] / 4, bank_fb[k] % 4, 72,
                                                 bank_fb[k], 0, 1));
        step();
      end
    end else begin
      // A read batch left from the last phase may be past its length, so a
      // write of the stream bank ends it first. The stream reads bank 0
      // alone, one CAS every tCCD_L, so the queue fills with its reads, and
      // the writes go in once half the queue holds them and the batch reads.
      // The short timing set has tCCD_L at one cycle, so at the proof size
      // the queue does not fill and one write needs no wait.
      void'(push_req(make_req(OP_WRITE, 0, 0, 0, 5, 126, 0, 0)));
      wait_until_idle(2000);
      clear_trace();
      cfg_bus.cfg.sched.rank_batch = 8'd96;
      live_goal = (BANKS > 4) ? ENTRIES / 2 : 0;
      for (int i = 0; i < 300; i++) begin
        void'(push_req(make_req(OP_READ, 0, 0, 0, 5, i % 128, 0, 0)));
      end
      n = 0;
      while (!((live_count() >= live_goal) && (cas_at.size() >= 4) && !u_sched.mode_write) &&
             (n < 400)) begin
        step();
        n++;
      end
      check(n < 400, $sformatf("start state: the read stream never filled the queue (%s)",
                               batches_now()));

      // With one rank a read phase announces its own rank's reads until a
      // rule turns it. Port 1 below its guaranteed rate turns the
      // announcement to writes while the batch keeps reading, and its rate
      // is cleared once that is done so that the writes' CAS repay the
      // deficit.
      cfg_bus.cfg.port_qos[1].rate_guar = 9'd128;
      foreach (bank_fb[k]) begin
        write_of[bank_fb[k]] = push_now(make_req(OP_WRITE, 0, bank_fb[k] / 4, bank_fb[k] % 4, 72,
                                                 bank_fb[k], 0, 1));
        step();
      end
      n = 0;
      while (!(!u_sched.mode_write && u_sched.next_write) && (n < 400)) begin
        step();
        n++;
      end
      cfg_bus.cfg.port_qos[1].rate_guar = '0;
      check(n < 400, $sformatf(
            "start state: no read batch with writes announced within 400 cycles (%s)",
            batches_now()));
    end

    held_at = -1;
    most_held = 0;
    for (n = 0; n < 300; n++) begin
      step();
      held = 0;
      foreach (bank_fb[k]) begin
        held += holds(bank_fb[k], write_of[bank_fb[k]]);
      end
      most_held = (held > most_held) ? held : most_held;
      if ((held == bank_fb.size()) && !u_sched.mode_write) begin
        held_at = cycle;
        break;
      end
      if (u_sched.batch_end_valid) begin
        end_cause = u_sched.batch_end_cause.name();
      end
      if (u_sched.mode_write) begin
        break;
      end
    end
    check(held_at >= 0, $sformatf(
          "start state: at most %0d of %0d banks held by their writes while the batch read (%s after %s)",
          most_held, bank_fb.size(), batches_now(), end_cause));
    if (held_at >= 0) begin
      $display("[tb]   start state after %0d cycles, %0d banks held by announced writes (%s)",
               held_at - start, bank_fb.size(), batches_now());
    end

    // Current-batch reads of another row in the held banks
    if (one_rank) begin
      foreach (bank_fb[k]) begin
        read_of[bank_fb[k]] = push_now(make_req(OP_READ, 0, bank_fb[k] / 4, bank_fb[k] % 4, 82,
                                                64 + bank_fb[k], 0, 2));
      end
    end

    kept_from_cur   = 0;
    taken_early     = 0;
    first_write_cas = -1;
    n               = 0;
    while (!tb_idle() && (n < 20000)) begin
      step();
      n++;
      if (cmd.cas.valid && cmd.cas.write && (first_write_cas < 0)) begin
        first_write_cas = cycle;
      end
      foreach (bank_fb[k]) begin
        int fb;
        fb = bank_fb[k];
        if ((held_at >= 0) && u_sched.owner_valid[fb] && !cas_at.exists(write_of[fb]) &&
            (entry_of(write_of[fb]) >= 0) &&
            (int'(u_sched.owner_idx[fb]) != entry_of(write_of[fb]))) begin
          taken_early++;
        end
        if (read_of.exists(fb) && (entry_of(read_of[fb]) >= 0) &&
            u_sched.in_cur[entry_of(read_of[fb])] && holds(fb, write_of[fb])) begin
          kept_from_cur++;
        end
      end
    end
    $display("[tb]   first write CAS %0d cycles after the start state, drained in %0d cycles, longest wait %0d",
             ((first_write_cas < 0) || (held_at < 0)) ? -1 : first_write_cas - held_at,
             cycle - start, max_wait);
    if (one_rank) begin
      $display("[tb]   reads of row 82 in the current batch waited %0d bank-cycles on held banks",
               kept_from_cur);
      check((held_at < 0) || (kept_from_cur != 0),
            "start state: no read of row 82 was in the current batch while its bank was held");
    end
    check(n < 20000, "drain timed out after 20000 cycles");
    check(taken_early == 0, $sformatf(
          "a bank held by its announced write was owned by another entry before the write's CAS (%0d bank-cycles)",
          taken_early));
    foreach (bank_fb[k]) begin
      check(cas_at.exists(write_of[bank_fb[k]]), $sformatf("the write of bank %0d never issued",
                                                          bank_fb[k]));
    end
    check(max_wait < longint'(cfg_bus.cfg.sched.age_thresh), $sformatf(
          "longest wait %0d reached AGE_THRESH %0d, so only the age cap made progress", max_wait,
          cfg_bus.cfg.sched.age_thresh));
  endtask

  // One rank configured (two_ranks low): a class-mixed stream of reads and
  // writes on rank 0 with WM_HIGH 8, so that both directions are announced
  // and class-3 entries rename the announced batch. Rank 1 must never be
  // named (checked every cycle by the owner checks).
  task automatic test_owner_one_rank();
    int unsigned turns_to_write;
    int unsigned turns_to_read;
    int unsigned n;
    bit          last_next_write;
    owner_phase("owner: one rank configured", -1);
    ref_period = 0;

    // GEOM.TWO_RANKS is written only while the scheduler is in reset, as the
    // register allows no write while traffic runs
    @(negedge clk);
    rst_n = 1'b0;
    cfg_bus.cfg.geom.two_ranks = 1'b0;
    apply_reset(4);
    bring_up();
    repeat (cycles_of(cfg_bus.cfg.timing.t_zqinit) + 16) @(negedge clk);
    cfg_bus.cfg.sched.wm_high = 6'd8;
    cfg_bus.cfg.sched.wm_low  = 6'd2;
    cfg_bus.cfg.port_qos[1].wr_res = 6'(ENTRIES);
    for (int i = 0; i < 400; i++) begin
      req_t r;
      r     = random_req(8, 32, 40, 0);
      r.rank = 0;
      r.cls  = ((i % 16) == 5) ? CLASS_TOP : 0;
      r.src  = (r.op == OP_WRITE) ? 1 : 0;
      void'(push_req(r));
    end
    turns_to_write  = 0;
    turns_to_read   = 0;
    rank1_cycles    = 0;
    last_next_write = u_sched.next_write;
    n = 0;
    while (!tb_idle() && (n < 20000)) begin
      step();
      n++;
      if (u_sched.next_write != last_next_write) begin
        if (u_sched.next_write) begin
          turns_to_write++;
        end else begin
          turns_to_read++;
        end
      end
      last_next_write = u_sched.next_write;
    end
    $display("[tb]   announced writes %0d times and reads %0d times, drained in %0d cycles, rank 1 named in %0d cycles",
             turns_to_write, turns_to_read, n, rank1_cycles);
    check(n < 20000, "drain timed out after 20000 cycles");
    check((turns_to_write > 0) && (turns_to_read > 0),
          "start state: the announced batch never changed direction");
  endtask

  `include "tdmc_sched_tb_rules.svh"

  initial begin
    void'($value$plusargs("dump=%d", dump_at));
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors      = 0;
    cycle       = 0;
    next_serial = 0;
    ref_period  = 0;
    ref_rank    = 0;
    ref_count   = 0;
    init_count  = 0;
    measure     = 1'b0;
    owner_on    = 1'b0;
    err_pct     = 0;
    phase_name  = "setup";
    clear_models();
    config_ddr4($test$plusargs("short"));
    age_bound = 400 + 700;

    apply_reset(4);
    bring_up();

    // Phase, row-run and page rules alone, as their own test
    if ($test$plusargs("rules")) begin
      rules_run();
    end

    // Bank owner rules alone, as their own test
    if ($test$plusargs("owner")) begin
      ref_period = 0;
      owner_on   = 1'b1;
      clear_owners();
      // No ACT is legal until tZQinit after the ZQCL of the bring-up, and the
      // phases time their bounds from an idle rank
      repeat (cycles_of(cfg_bus.cfg.timing.t_zqinit) + 16) @(negedge clk);
      test_owner_top_pair();
      test_owner_top_take();
      test_owner_stale();
      test_owner_stale_guar();
      test_owner_refresh();
      test_owner_rmw();
      test_owner_class3_keep();
      test_owner_all_banks();
      test_owner_next_hold();
      test_owner_one_rank();
      if (RANKS > 1) begin
        test_owner_next_hold();
      end
      begin_phase("summary");
      check(u_ref.errors == 0, $sformatf("%0d reference timing violations", u_ref.errors));
      if (errors == 0) begin
        $display("[tb] PASS ENTRIES=%0d RANKS=%0d BANKS=%0d seed=%0d", ENTRIES, RANKS, BANKS, seed);
      end else begin
        $display("[tb] FAIL %0d errors", errors);
      end
      $finish;
    end

    // Wasted preparation alone, as its own test
    if ($test$plusargs("prep_waste")) begin
      class_limit = 1;
      ref_period  = 3000;
      ref_next    = cycle + 100;
      test_random(2000, 16, 32);
      begin_phase("summary");
      if (errors == 0) begin
        $display("[tb] PASS ENTRIES=%0d RANKS=%0d BANKS=%0d seed=%0d", ENTRIES, RANKS, BANKS, seed);
      end else begin
        $display("[tb] FAIL %0d errors", errors);
      end
      $finish;
    end

    test_stream(1'b0);
    test_stream(1'b1);
    test_lone_write();
    test_cancel();
    test_same_group();
    test_rmw_against_reads();
    test_blocking_write(CLASS_TOP);
    test_blocking_write(0);
    test_hit_flood();
    test_row_run();

    test_batch_length();
    test_batch_idle();
    test_batch_urgent_rank();
    test_batch_guar(32);
    test_batch_guar(96);
    test_prepare_order();
    test_pre_guard();

    ref_period = 3000;
    ref_next   = cycle + 100;
    test_random(3000, 4, 8);
    test_random(2000, 64, 128);

    begin_phase("reset in mid traffic");
    for (int i = 0; i < 300; i++) begin
      pending_q.push_back(random_req(4, 8, 35, 15));
    end
    repeat (150) @(negedge clk);
    ref_period = 0;
    apply_reset(3);
    bring_up();
    ref_period = 3000;
    ref_next   = cycle + 50;
    test_random(1500, 8, 16);

    ref_period = 0;
    wait_until_idle(10000);
    test_power();

    cfg_bus.cfg.sched.page_policy = PAGE_CLOSED;
    test_random(800, 8, 16);
    cfg_bus.cfg.sched.page_policy = PAGE_ADAPTIVE;
    test_random(800, 8, 16);

    begin_phase("summary");
    check(u_ref.errors == 0, $sformatf("%0d reference timing violations", u_ref.errors));
    $display("[tb] commands checked %0d, refreshes %0d, maintenance %0d", u_ref.commands,
             ref_count, init_count);
    if (errors == 0) begin
      $display("[tb] PASS ENTRIES=%0d RANKS=%0d BANKS=%0d seed=%0d", ENTRIES, RANKS, BANKS, seed);
    end else begin
      $display("[tb] FAIL %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("[tb] FAIL watchdog");
    $finish;
  end

endmodule
