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

  // ==========================================================================
  // Row commands of one rank
  // ==========================================================================
  typedef struct {
    longint         cycle;
    longint         seen;
    tdmc_dram_cmd_e kind;
    int             bg;
    int             ba;
    int             row;
    int             col;
  } tdmc_bank_event_t;

  class tdmc_bank_trace extends tdmc_dram_observer;

    tdmc_tb_env       env;
    int               rank;
    tdmc_bank_event_t events[$];
    int               open_row[4][4];

    function new(tdmc_tb_env env, int watched_rank = 0);
      super.new();
      this.env = env;
      rank     = watched_rank;
      foreach (open_row[bg, ba]) open_row[bg][ba] = -1;
      env.dram.observers.push_back(this);
    endfunction

    // The cycle is the controller cycle on the DFI (nCK / 4), and seen is the
    // testbench cycle of the callback, which compares with AXI times
    virtual function void command(tdmc_dram_cmd cmd);
      tdmc_bank_event_t event_record;
      if (cmd.rank != rank) return;
      if (!(cmd.kind inside {DRAM_ACT, DRAM_PRE, DRAM_PREA, DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA})) return;
      event_record.cycle = longint'(cmd.nck) / 4;
      event_record.seen  = env.cycle();
      event_record.kind  = cmd.kind;
      event_record.bg    = cmd.bg;
      event_record.ba    = cmd.ba;
      event_record.row   = cmd.row;
      event_record.col   = cmd.col;
      events.push_back(event_record);
      case (cmd.kind)
        DRAM_ACT:                     open_row[cmd.bg][cmd.ba] = cmd.row;
        DRAM_PRE, DRAM_RDA, DRAM_WRA: open_row[cmd.bg][cmd.ba] = -1;
        DRAM_PREA:                    foreach (open_row[bg, ba]) open_row[bg][ba] = -1;
        default: ;
      endcase
    endfunction

    function bit bank_open(int bg, int ba);
      foreach (open_row[b, a]) if (b == bg && a == ba) return open_row[b][a] >= 0;
      return 1'b0;
    endfunction

    function bit all_closed();
      foreach (open_row[bg, ba]) if (open_row[bg][ba] >= 0) return 1'b0;
      return 1'b1;
    endfunction

    // Events of one bank from index first on, PREA included
    function void bank_events(int bg, int ba, int first, ref tdmc_bank_event_t found[$]);
      found.delete();
      for (int n = first; n < events.size(); n++)
        if (events[n].kind == DRAM_PREA || (events[n].bg == bg && events[n].ba == ba))
          found.push_back(events[n]);
    endfunction

    function int cas_count(int bg, int ba, int first);
      tdmc_bank_event_t found[$];
      int               count = 0;
      bank_events(bg, ba, first, found);
      foreach (found[n]) if (is_cas(found[n].kind)) count++;
      return count;
    endfunction

    static function bit is_cas(tdmc_dram_cmd_e kind);
      return kind inside {DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA};
    endfunction

    static function bit closes(tdmc_dram_cmd_e kind);
      return kind inside {DRAM_PRE, DRAM_PREA, DRAM_RDA, DRAM_WRA};
    endfunction

  endclass

  // ==========================================================================
  // Lines seen at the AXI ports
  // ==========================================================================
  class tdmc_line_counter extends tdmc_axi_callback;

    localparam int PORTS = tdmc_pkg::NUM_PORTS;

    longint accepted;
    longint window_start;
    longint window_end;
    longint completed_lines [PORTS];

    function new();
      super.new();
      clear();
    endfunction

    function void clear();
      accepted     = 0;
      window_start = 0;
      window_end   = 0;
      foreach (completed_lines[p]) completed_lines[p] = 0;
    endfunction

    static function longint lines_of(tdmc_axi_txn txn);
      longint first = longint'(txn.beat_addr(0)) >> 6;
      longint last  = longint'(txn.beat_addr(txn.beats() - 1)) >> 6;
      if (txn.burst == AXI_INCR) return last - first + 1;
      return longint'(txn.beats());
    endfunction

    // Lines whose transaction completes inside [start, finish)
    function void open_window(longint start, longint finish);
      window_start = start;
      window_end   = finish;
      foreach (completed_lines[p]) completed_lines[p] = 0;
    endfunction

    virtual function void addr_accepted(tdmc_axi_txn txn);
      accepted += lines_of(txn);
    endfunction

    virtual function void completed(tdmc_axi_txn txn);
      if (txn.aborted || txn.t_done < window_start || txn.t_done >= window_end) return;
      completed_lines[txn.port] += lines_of(txn);
    endfunction

  endclass

  // ==========================================================================
  // Longest wait for a response on one port
  // ==========================================================================
  // A wait runs while the port has transactions whose address was accepted
  // and none of them completes. It is measured at the completion that ends it.
  class tdmc_response_gap extends tdmc_axi_callback;

    tdmc_tb_env env;
    int         pending;
    longint     quiet_from;
    longint     longest;
    longint     longest_end;

    function new(tdmc_tb_env env, int port);
      super.new();
      this.env = env;
      env.axi[port].callbacks.push_back(this);
    endfunction

    virtual function void addr_accepted(tdmc_axi_txn txn);
      if (pending == 0) quiet_from = env.cycle();
      pending++;
    endfunction

    virtual function void completed(tdmc_axi_txn txn);
      longint now = env.cycle();
      if (!txn.addr_done) return;
      if (now - quiet_from > longest) begin
        longest     = now - quiet_from;
        longest_end = now;
      end
      pending--;
      quiet_from = now;
    endfunction

  endclass

  // Longest wait for a response over the ports, from one tdmc_response_gap
  // each. The lowest port is reported on a tie.
  class tdmc_response_gaps;

    tdmc_response_gap gap[];

    function new(tdmc_tb_env env, int ports);
      gap = new[ports];
      foreach (gap[p]) gap[p] = new(env, p);
    endfunction

    function int longest_port();
      longest_port = 0;
      foreach (gap[p]) if (gap[p].longest > gap[longest_port].longest) longest_port = p;
    endfunction

    function longint longest();
      return gap[longest_port()].longest;
    endfunction

    function void report();
      int p = longest_port();
      $display("longest wait with transactions outstanding: %0d cycles on port %0d, ending in cycle %0d",
               gap[p].longest, p, gap[p].longest_end);
    endfunction

  endclass

  // ==========================================================================
  // CAS slots lost by cause
  // ==========================================================================
  typedef enum int {
    SLOT_READ_TO_WRITE,
    SLOT_WRITE_TO_READ,
    SLOT_RANK_SWITCH,
    SLOT_CCD_L,
    SLOT_ROW_MISS,
    SLOT_FAW_RRD,
    SLOT_REFRESH_ZQ,
    SLOT_NO_WORK,
    SLOT_MODE_SWITCH,
    SLOT_OTHER
  } tdmc_slot_cause_e;

  localparam int SLOT_CAUSES = 10;

  // Every controller cycle of a window either carries a CAS or is charged to
  // one cause, from the DRAM command trace and the programmed timing alone.
  // The idle cycles of a gap up to the earliest CAS that the CAS-to-CAS
  // constraints allowed go to the binding constraint. Later ones go to an
  // empty controller, a refresh or ZQCS in progress, a change of direction,
  // an ACT held by tFAW or tRRD, the tRCD of the next CAS's own ACT, or else
  // to other.
  class tdmc_slot_monitor extends tdmc_dram_observer;

    localparam int     RANKS      = 2;
    localparam int     GROUPS     = 4;
    localparam int     BANKS      = 16;
    localparam int     PHASE_BINS = 7;
    localparam longint NONE       = -(longint'(1) << 40);

    tdmc_tb_env       env;
    tdmc_ddr4_timing  timing;

    // Programmed timing in nCK
    longint           t_rcd;
    longint           t_rp;
    longint           t_rc;
    longint           t_ras;
    longint           t_rtp;
    longint           t_wr;
    longint           t_rrd_l;
    longint           t_rrd_s;
    longint           t_faw;
    longint           t_ccd_l;
    longint           t_ccd_s;
    longint           t_rtrs;
    longint           t_rtw;
    longint           t_wtr_l;
    longint           t_wtr_s;
    longint           t_rfc;
    longint           t_zqcs;
    longint           al;
    longint           wl;
    longint           rl;

    tdmc_line_counter lines;

    // Command history in nCK
    longint           last_cas_bg  [RANKS][GROUPS];
    longint           last_wr_bg   [RANKS][GROUPS];
    longint           last_rd      [RANKS];
    longint           last_wr      [RANKS];
    longint           act_times    [RANKS][$];
    int               last_act_bg  [RANKS];
    longint           bank_act     [RANKS][BANKS];
    longint           bank_pre     [RANKS][BANKS];
    bit               act_held     [RANKS][BANKS];
    longint           rank_ready   [RANKS];
    longint           close_start  [RANKS];
    longint           maint_first  [$];
    longint           maint_last   [$];

    // Previous CAS, in cycles of four nCK
    bit               have_cas;
    bit               cas_pseudo;
    longint           cas_cycle;
    longint           cas_nck;
    bit               cas_write;
    longint           cas_count;
    longint           bound_nck;
    tdmc_slot_cause_e bound_cause;

    // Window in testbench cycles; offset converts nCK cycles to them
    longint           offset;
    bit               window_open;
    bit               reported;
    longint           window_start;
    longint           window_end;
    longint           used;
    longint           lost         [SLOT_CAUSES];
    bit               no_work      [longint];

    // Direction phases and ACTs at the pins
    bit               phase_open;
    bit               phase_write;
    longint           phase_length;
    longint           phase_last;
    longint           act_count;
    longint           phase_count  [2];
    longint           phase_cas    [2];
    longint           phase_max;
    longint           phase_hist   [PHASE_BINS];

    function new(tdmc_tb_env env);
      super.new();
      this.env = env;
      lines    = new();
      env.dram.observers.push_back(this);
      foreach (env.axi[p]) env.axi[p].callbacks.push_back(lines);
      reset();
    endfunction

    // Call after the timing is programmed and before traffic starts
    function void reset();
      timing  = env.dram.timing;
      t_rcd   = longint'(timing.t_rcd);
      t_rp    = longint'(timing.t_rp);
      t_rc    = longint'(timing.t_rc);
      t_ras   = longint'(timing.t_ras);
      t_rtp   = longint'(timing.t_rtp);
      t_wr    = longint'(timing.t_wr);
      t_rrd_l = longint'(timing.t_rrd_l);
      t_rrd_s = longint'(timing.t_rrd_s);
      t_faw   = longint'(timing.t_faw);
      t_ccd_l = longint'(timing.t_ccd_l);
      t_ccd_s = longint'(timing.t_ccd_s);
      t_rtrs  = longint'(timing.t_rtrs);
      t_rtw   = longint'(timing.t_rtw);
      t_wtr_l = longint'(timing.t_wtr_l);
      t_wtr_s = longint'(timing.t_wtr_s);
      t_rfc   = longint'(timing.t_rfc);
      t_zqcs  = longint'(timing.t_zqcs);
      al      = longint'(timing.al);
      wl      = longint'(timing.wl());
      rl      = longint'(timing.rl());
      foreach (last_rd[r]) begin
        last_rd[r]     = NONE;
        last_wr[r]     = NONE;
        last_act_bg[r] = 0;
        rank_ready[r]  = NONE;
        close_start[r] = NONE;
        act_times[r].delete();
        for (int g = 0; g < GROUPS; g++) begin
          last_cas_bg[r][g] = NONE;
          last_wr_bg[r][g]  = NONE;
        end
        for (int b = 0; b < BANKS; b++) begin
          bank_act[r][b] = NONE;
          bank_pre[r][b] = NONE;
          act_held[r][b] = 1'b0;
        end
      end
      maint_first.delete();
      maint_last.delete();
      have_cas    = 1'b0;
      cas_count   = 0;
      window_open = 1'b0;
      reported    = 1'b0;
      used        = 0;
      foreach (lost[c]) lost[c] = 0;
      no_work.delete();
      lines.clear();
      phase_open = 1'b0;
      clear_phases();
    endfunction

    local function void clear_phases();
      act_count = 0;
      phase_max = 0;
      foreach (phase_count[d]) begin
        phase_count[d] = 0;
        phase_cas[d]   = 0;
      end
      foreach (phase_hist[b]) phase_hist[b] = 0;
    endfunction

    // ========================================================================
    // Window
    // ========================================================================
    function bit in_window(longint cycle);
      return window_open && !reported && cycle + offset >= window_start && cycle + offset < window_end;
    endfunction

    // The window opens in the next cycle, because the CAS of this cycle may
    // already have been traced
    task start_window(longint length);
      window_start = env.cycle() + 1;
      window_end   = window_start + length;
      window_open  = 1'b1;
      reported     = 1'b0;
      used         = 0;
      foreach (lost[c]) lost[c] = 0;
      no_work.delete();
      clear_phases();
      lines.open_window(window_start, window_end);
      env.sched.open_window(window_start, window_end);
      if (!have_cas) begin
        have_cas   = 1'b1;
        cas_pseudo = 1'b1;
        cas_cycle  = window_start - offset - 1;
        cas_nck    = cas_cycle * 4 + 2;
      end
      fork
        sample_work();
      join_none
    endtask

    // Lines accepted at the ports but not yet seen as CAS. Only full-line
    // traffic keeps this exact, because an RMW takes two CASs for one line.
    local task sample_work();
      while (env.cycle() < window_end) begin
        if (lines.accepted - cas_count <= 0) no_work[env.cycle()] = 1'b1;
        env.wait_cycles(1);
      end
    endtask

    task finish_window();
      while (env.cycle() <= window_end) env.wait_cycles(1);
    endtask

    function longint window_cycles();
      return window_end - window_start;
    endfunction

    // ========================================================================
    // Trace
    // ========================================================================
    virtual function void command(tdmc_dram_cmd cmd);
      longint nck = longint'(cmd.nck);
      int     r   = cmd.rank;
      int     b   = cmd.bg * 4 + cmd.ba;
      if (r < 0 || r >= RANKS) return;
      offset = env.cycle() - (nck >> 2);
      case (cmd.kind)
        DRAM_ACT: activate(r, cmd.bg, b, nck);
        DRAM_PRE: begin
          bank_pre[r][b] = nck;
          if (close_start[r] == NONE) close_start[r] = nck;
        end
        DRAM_PREA: begin
          for (int n = 0; n < BANKS; n++) if (bank_act[r][n] > bank_pre[r][n]) bank_pre[r][n] = nck;
          if (close_start[r] == NONE) close_start[r] = nck;
        end
        DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA: column(cmd, nck);
        DRAM_REF: maintenance(r, nck, t_rfc);
        DRAM_ZQCS: maintenance(r, nck, t_zqcs);
        default: ;
      endcase
    endfunction

    // The rank is charged from its first precharge after its last CAS to the
    // end of tRFC or tZQCS
    local function void maintenance(int r, longint nck, longint busy);
      longint close = (t_ras > wl + 4 + t_wr ? t_ras : wl + 4 + t_wr) + t_rp;
      longint first = close_start[r] > nck - close ? close_start[r] : nck - t_rp;
      maint_first.push_back(first >> 2);
      maint_last.push_back((nck + busy + 3) >> 2);
      rank_ready[r] = nck + busy;
    endfunction

    // An ACT is held by tRRD or tFAW when it went in the first cycle the
    // rank allowed and the bank alone would have allowed it sooner
    local function void activate(int r, int bg, int b, longint nck);
      longint by_bank = bank_pre[r][b] + t_rp;
      longint by_rank = NONE;
      if (bank_act[r][b] + t_rc > by_bank) by_bank = bank_act[r][b] + t_rc;
      if (rank_ready[r] > by_bank) by_bank = rank_ready[r];
      if (act_times[r].size() != 0)
        by_rank = act_times[r][$] + (last_act_bg[r] == bg ? t_rrd_l : t_rrd_s);
      if (act_times[r].size() == 4 && act_times[r][0] + t_faw > by_rank)
        by_rank = act_times[r][0] + t_faw;
      act_held[r][b] = by_rank > by_bank && nck < by_rank + 4;
      if (in_window(nck >> 2)) act_count++;
      act_times[r].push_back(nck);
      if (act_times[r].size() > 4) void'(act_times[r].pop_front());
      last_act_bg[r] = bg;
      bank_act[r][b] = nck;
    endfunction

    local function void column(tdmc_dram_cmd cmd, longint nck);
      int               r     = cmd.rank;
      int               bg    = cmd.bg;
      int               b     = cmd.bg * 4 + cmd.ba;
      bit               write = cmd.kind inside {DRAM_WR, DRAM_WRA};
      longint           cycle = nck >> 2;

      cas_count++;
      if (phase_open && write != phase_write) close_phase();
      if (!phase_open) begin
        phase_open   = 1'b1;
        phase_write  = write;
        phase_length = 0;
      end
      phase_length++;
      phase_last = cycle;
      if (have_cas) begin
        earliest_cas(r, bg, write);
        account_gap(cycle, bound_nck, bound_cause, !cas_pseudo && write != cas_write, r, b);
      end
      if (in_window(cycle)) used++;

      // History
      last_cas_bg[r][bg] = nck;
      if (write) begin
        last_wr_bg[r][bg] = nck;
        last_wr[r]        = nck;
      end else last_rd[r] = nck;
      close_start[r] = NONE;
      if (cmd.kind == DRAM_RDA) begin
        bank_pre[r][b] = nck + al + t_rtp;
        if (bank_pre[r][b] < bank_act[r][b] + t_ras) bank_pre[r][b] = bank_act[r][b] + t_ras;
      end else if (cmd.kind == DRAM_WRA) bank_pre[r][b] = nck + wl + 4 + t_wr;
      have_cas   = 1'b1;
      cas_pseudo = 1'b0;
      cas_cycle  = cycle;
      cas_nck    = nck;
      cas_write  = write;
    endfunction

    // A phase counts in the window that holds its last CAS, with every CAS of
    // the phase, including those before the window opened
    local function void close_phase();
      int d = int'(phase_write);
      phase_open = 1'b0;
      if (!in_window(phase_last)) return;
      phase_count[d]++;
      phase_cas[d] += phase_length;
      if (phase_length > phase_max) phase_max = phase_length;
      phase_hist[phase_bin(phase_length)]++;
    endfunction

    static function int phase_bin(longint cas);
      if (cas <= 1) return 0;
      if (cas <= 4) return 1;
      if (cas <= 8) return 2;
      if (cas <= 16) return 3;
      if (cas <= 32) return 4;
      if (cas <= 64) return 5;
      return 6;
    endfunction

    static function string phase_bin_name(int bin);
      case (bin)
        0: return "1";
        1: return "2_4";
        2: return "5_8";
        3: return "9_16";
        4: return "17_32";
        5: return "33_64";
        default: return "65_up";
      endcase
    endfunction

    // Earliest nCK for a CAS from the CAS-to-CAS constraints, and the one that
    // binds, in bound_nck and bound_cause
    local function void earliest_cas(int r, int bg, bit write);
      bound_nck   = cas_nck + 4;
      bound_cause = SLOT_OTHER;
      for (int g = 0; g < GROUPS; g++) begin
        if (g == bg) bound(last_cas_bg[r][g] + t_ccd_l, SLOT_CCD_L);
        else bound(last_cas_bg[r][g] + t_ccd_s, SLOT_OTHER);
      end
      for (int o = 0; o < RANKS; o++) begin
        if (o != r) bound((write ? last_wr[o] : last_rd[o]) + 4 + t_rtrs, SLOT_RANK_SWITCH);
        if (write) bound(last_rd[o] + t_rtw + (o != r ? t_rtrs : longint'(0)), SLOT_READ_TO_WRITE);
        else if (o != r) begin
          longint gap = wl + 4 + t_rtrs - rl;
          bound(last_wr[o] + (gap > 4 ? gap : 4), SLOT_WRITE_TO_READ);
        end
      end
      if (!write) begin
        for (int g = 0; g < GROUPS; g++)
          bound(last_wr_bg[r][g] + wl + 4 + (g == bg ? t_wtr_l : t_wtr_s),
                SLOT_WRITE_TO_READ);
      end
    endfunction

    local function void bound(longint value, tdmc_slot_cause_e cause);
      if (value > bound_nck) begin
        bound_nck   = value;
        bound_cause = cause;
      end
    endfunction

    static function string cause_name(tdmc_slot_cause_e cause);
      case (cause)
        SLOT_READ_TO_WRITE: return "read-to-write turnaround";
        SLOT_WRITE_TO_READ: return "write-to-read turnaround";
        SLOT_RANK_SWITCH:   return "rank switch";
        SLOT_CCD_L:         return "same bank group (tCCD_L)";
        SLOT_ROW_MISS:      return "row miss, no other CAS";
        SLOT_FAW_RRD:       return "tFAW and tRRD";
        SLOT_REFRESH_ZQ:    return "refresh and ZQ";
        SLOT_NO_WORK:       return "no queued work";
        SLOT_MODE_SWITCH:   return "mode-switch wait";
        default:            return "other";
      endcase
    endfunction

    // Charge the idle cycles between the previous CAS and this one
    local function void account_gap(longint cycle, longint earliest, tdmc_slot_cause_e binding,
                                    bit turn, int r, int b);
      longint first_free = (earliest - 2 + 3) >> 2;
      while (maint_last.size() != 0 && maint_last[0] < cas_cycle) begin
        void'(maint_first.pop_front());
        void'(maint_last.pop_front());
      end
      for (longint k = cas_cycle + 1; k < cycle; k++) begin
        if (!in_window(k)) continue;
        if (k < first_free && binding != SLOT_OTHER) lost[binding]++;
        else lost[excess_cause(k, turn, r, b)]++;
      end
    endfunction

    local function tdmc_slot_cause_e excess_cause(longint k, bit turn, int r, int b);
      if (no_work.exists(k + offset)) return SLOT_NO_WORK;
      foreach (maint_first[i]) if (k >= maint_first[i] && k <= maint_last[i]) return SLOT_REFRESH_ZQ;
      if (turn) return SLOT_MODE_SWITCH;
      if (r >= 0 && bank_act[r][b] + t_rcd - al > cas_nck + 4)
        return act_held[r][b] ? SLOT_FAW_RRD : SLOT_ROW_MISS;
      return SLOT_OTHER;
    endfunction

    // ========================================================================
    // Report
    // ========================================================================
    // The open gap at the end of the window is charged without a next CAS.
    // Returns 0 when the causes do not add up to the window.
    function bit report(string label);
      longint total = window_end - window_start;
      longint idle  = 0;
      if (!window_open) return 1'b0;
      if (!reported && have_cas) account_gap(window_end - offset, cas_nck + 4, SLOT_OTHER, 1'b0, -1, 0);

      // The phase still running is cut here, so the next one starts afresh
      if (!reported && phase_open) close_phase();
      reported = 1'b1;
      foreach (lost[c]) idle += lost[c];
      $display("CAS slots %s: %0d cycles, %0d used (%0.1f%%), %0d lost", label, total, used,
               100.0 * real'(used) / real'(total), idle);
      for (int c = 0; c < SLOT_CAUSES; c++)
        $display("  %-28s %8d  %5.1f%%", cause_name(tdmc_slot_cause_e'(c)), lost[c],
                 100.0 * real'(lost[c]) / real'(total));
      if (used + idle != total) $display("  %0d cycles not accounted", total - used - idle);
      report_phases(label);
      if (!env.sched.report(label)) env.error($sformatf("no scheduler monitor figures for %s", label));
      return used + idle == total;
    endfunction

    local function void report_phases(string label);
      string key = tdmc_sched_stats::window_key(label);
      tdmc_sched_stats::line(key, "dram_cas", $sformatf("%0d", used));
      tdmc_sched_stats::line(key, "dram_act", $sformatf("%0d", act_count));
      tdmc_sched_stats::line(key, "cas_per_act", tdmc_sched_stats::mean(used, act_count));
      tdmc_sched_stats::line(key, "phases", $sformatf("%0d", phase_count[0] + phase_count[1]));
      tdmc_sched_stats::line(key, "phases_rd", $sformatf("%0d", phase_count[0]));
      tdmc_sched_stats::line(key, "phases_wr", $sformatf("%0d", phase_count[1]));
      tdmc_sched_stats::line(key, "phase_cas_mean", tdmc_sched_stats::mean(phase_cas[0] + phase_cas[1],
                                                                           phase_count[0] + phase_count[1]));
      tdmc_sched_stats::line(key, "phase_cas_mean_rd", tdmc_sched_stats::mean(phase_cas[0], phase_count[0]));
      tdmc_sched_stats::line(key, "phase_cas_mean_wr", tdmc_sched_stats::mean(phase_cas[1], phase_count[1]));
      tdmc_sched_stats::line(key, "phase_cas_max", $sformatf("%0d", phase_max));
      for (int b = 0; b < PHASE_BINS; b++)
        tdmc_sched_stats::line(key, {"phase_hist_", phase_bin_name(b)}, $sformatf("%0d", phase_hist[b]));
    endfunction

  endclass

  // ==========================================================================
  // Longest time between REFs of each rank
  // ==========================================================================
  // Gaps are in nCK and run from the start, or from an SRX, to each REF. Time
  // in self-refresh does not count, because the device refreshes itself.
  class tdmc_refresh_gap extends tdmc_dram_observer;

    localparam int RANKS = tdmc_pkg::MAX_RANKS;

    longint limit;
    bit     armed     [RANKS];
    bit     in_sref   [RANKS];
    longint last_ref  [RANKS];
    longint longest   [RANKS];
    longint longest_at[RANKS];
    string  errors    [$];

    function new(tdmc_ddr4_rank_model dram);
      super.new();
      dram.observers.push_back(this);
      foreach (armed[r]) begin
        armed[r]      = 1'b0;
        in_sref[r]    = 1'b0;
        longest[r]    = 0;
        longest_at[r] = -1;
      end
    endfunction

    function void start(longint nck, longint gap_limit);
      limit = gap_limit;
      foreach (armed[r]) begin
        armed[r]    = 1'b1;
        in_sref[r]  = 1'b0;
        last_ref[r] = nck;
        longest[r]  = 0;
      end
    endfunction

    // Gap that ends at nck, checked against the limit
    function void close_gap(int r, longint nck, string what);
      longint gap = nck - last_ref[r];
      if (gap > longest[r]) begin
        longest[r]    = gap;
        longest_at[r] = nck;
      end
      if (gap > limit)
        errors.push_back($sformatf("rank %0d %s at nCK %0d, %0d nCK after the previous REF, limit %0d", r, what,
                                   nck, gap, limit));
    endfunction

    // The gap still open at nck, for the end of a run
    function void finish(longint nck);
      foreach (armed[r]) if (armed[r] && !in_sref[r]) close_gap(r, nck, "no REF by the end");
    endfunction

    virtual function void command(tdmc_dram_cmd cmd);
      int r = cmd.rank;
      if (r < 0 || r >= RANKS || !armed[r]) return;
      case (cmd.kind)
        DRAM_REF: begin
          close_gap(r, longint'(cmd.nck), "REF");
          last_ref[r] = longint'(cmd.nck);
        end
        DRAM_SRE: begin
          close_gap(r, longint'(cmd.nck), "SRE");
          in_sref[r] = 1'b1;
        end
        DRAM_SRX: begin
          in_sref[r]  = 1'b0;
          last_ref[r] = longint'(cmd.nck);
        end
        default: ;
      endcase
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
      apply_plusargs();
      bring_up();
      if (init_ok) body();
      finish_checks();
    endtask

    // Configuration changes of a run, on top of the test's own
    function void apply_plusargs();
      int value;
      if ($value$plusargs("RANKS=%d", value)) cfg.two_ranks = value == 2;
      if ($value$plusargs("BANK_HASH=%d", value)) cfg.bank_hash = value != 0;
      if ($value$plusargs("PAGE_POLICY=%d", value)) cfg.page_policy = value;
      if ($value$plusargs("SCRUB=%d", value)) begin
        cfg.scrub_en       = value != 0;
        cfg.scrub_interval = value;
      end
      if ($test$plusargs("RECOMMENDED")) cfg.set_recommended_qos();
    endfunction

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

    // Requests of one line at offer/256 lines a cycle over lines
    // [first_line, first_line + lines), until stop_traffic is set. A backlog
    // of up to 64 lines is kept while the port is at its outstanding limit.
    task offer_paced(int port, int offer, int read_percent, longint first_line, longint lines,
                     bit [3:0] qos = 4'd0);
      int credit = 0;
      while (!stop_traffic) begin
        if (credit < 64 * 256) credit += offer;
        if (credit >= 256 && env.axi[port].outstanding() < 32) begin
          longint      addr = (first_line + longint'(rng.below(32'(lines)))) * 64;
          tdmc_axi_txn txn;
          credit -= 256;
          if (rng.percent(read_percent)) txn = env.axi[port].new_read(36'(addr), 1, 5, AXI_INCR,
                                                                        int'(rng.below(16)));
          else begin
            txn = env.axi[port].new_write(36'(addr), 1, 5, AXI_INCR, int'(rng.below(16)));
            fill_random(txn);
          end
          txn.qos = qos;
          env.axi[port].issue(txn);
        end
        env.wait_cycles(1);
      end
    endtask

    // Full-line row misses to random rows of bank group 0 on rank 0, as fast
    // as the port takes them
    task flood_bank_group(int port, int read_percent = 50);
      while (!stop_traffic) begin
        if (env.axi[port].outstanding() < 32) begin
          longint addr = addr_at(0, 0, int'(rng.below(4)), int'(rng.below(1 << 17)), int'(rng.below(128)));
          if (rng.percent(read_percent)) void'(read(port, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
          else void'(write(port, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
        end else env.wait_cycles(1);
      end
    endtask

    function tdmc_axi_txn read_line_qos(int port, longint addr, bit [3:0] qos);
      tdmc_axi_txn txn = env.axi[port].new_read(36'(addr & ~longint'(63)), 1, 5, AXI_INCR, 0);
      txn.qos = qos;
      env.axi[port].issue(txn);
      return txn;
    endfunction

    function tdmc_axi_txn write_line_qos(int port, longint addr, bit [3:0] qos);
      tdmc_axi_txn txn = env.axi[port].new_write(36'(addr & ~longint'(63)), 1, 5, AXI_INCR, 0);
      fill_random(txn);
      txn.qos = qos;
      env.axi[port].issue(txn);
      return txn;
    endfunction

    // Read latency as the latency bound counts it: AR handshake to last R beat
    static function longint read_latency(tdmc_axi_txn txn);
      return txn.t_done - txn.t_addr_done;
    endfunction

    // Unloaded read latency of a port: the mean over single reads of random
    // lines with random gaps. Refresh must be off (CTRL.REF_EN clear), so
    // that no read waits for maintenance.
    task unloaded_mean(int port, bit [3:0] qos, int samples, output real mean);
      longint total = 0;
      int     count = 0;
      for (int n = 0; n < samples; n++) begin
        tdmc_axi_txn txn = read_line_qos(port, longint'(rng.below(32'(cfg.capacity_lines()))) * 64, qos);
        wait_txn(txn);
        if (txn.done && !txn.aborted) begin
          total += read_latency(txn);
          count++;
        end
        env.wait_cycles(int'(rng.range(20, 200)));
      end
      mean = count != 0 ? real'(total) / real'(count) : 0.0;
    endtask

    // Twice the unloaded latency plus one tRFC, in cycles
    function real latency_bound(real unloaded);
      return 2.0 * unloaded + real'(ceil4(cfg.timing.t_rfc));
    endfunction

    task enable_refresh();
      cfg.ref_en = 1'b1;
      write_reg(REG_CTRL, fw.ctrl_value());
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
    // Target timing sets
    // ========================================================================
    // DDR4-3200 22-22-22 at 8 Gb or 16 Gb, two ranks, read and write DBI on
    task bring_up_ddr4_3200(bit gb16, output bit done);
      cfg.set_dbi(1'b1, 1'b1);
      cfg.set_ddr4_3200(gb16);
      fw.program_all();
      fw.run_init(400000, done);
      check(done, "initialization did not complete");
    endtask

    // Timing registers can only change before initialization, so the core is
    // reset between the two timing sets
    task next_timing_set();
      env.core_reset(20);
      model.core_reset();
    endtask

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
  // Top-class read latency at both timing sets
  // ==========================================================================
  virtual class tdmc_latency_scenario extends tdmc_scenario;

    // QoS 15 maps to class 3 under the reset QOS_MAP
    localparam bit [3:0] TOP_QOS    = 4'hF;
    localparam int       GUARANTEED = 32;
    localparam int       SAMPLES    = 40;

    tdmc_slot_monitor slots;

    function new(tdmc_tb_env env);
      super.new(env);
      slots = new(env);
    endfunction

    pure virtual task latency(bit gb16);

    virtual task run();
      configure();
      latency(1'b0);
      next_timing_set();
      latency(1'b1);
      finish_checks();
    endtask

    virtual task body();
    endtask

    // Unloaded means are taken with refresh off, so each timing set starts
    // with it off
    task start_timing_set(bit gb16, output bit done);
      cfg.ref_en = 1'b0;
      bring_up_ddr4_3200(gb16, done);
      if (done) slots.reset();
    endtask

  endclass

  // ==========================================================================
  // Utilization measurement at both timing sets
  // ==========================================================================
  virtual class tdmc_perf_scenario extends tdmc_scenario;

    string            label;
    int               target;
    tdmc_slot_monitor slots;

    function new(tdmc_tb_env env, string label, int target);
      super.new(env);
      this.label  = label;
      this.target = target;
      slots       = new(env);
    endfunction

    pure virtual task traffic(int port);

    // Extra figures of a test, printed beside the lost-slot table
    virtual function void window_report(string label);
    endfunction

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
      bring_up_ddr4_3200(gb16, done);
      if (!done) return;

      // A window shorter than (POSTPONE_MAX + 1) x T_REFI could hold no
      // refresh at all, so it is made at least twice that long
      window = measure_window();
      slots.reset();
      stop_traffic = 1'b0;
      start_traffic();
      env.wait_cycles(3000);
      env.dram.util_clear();
      model.clear_latency();
      slots.start_window(window);
      env.wait_cycles(int'(window));
      slots.finish_window();
      result = env.dram.utilization();
      report_utilization(gb16 ? "16 Gb" : "8 Gb");
      check(slots.report($sformatf("%s %s", label, gb16 ? "16 Gb" : "8 Gb")),
            "lost CAS slots do not add up to the window");
      window_report($sformatf("%s %s", label, gb16 ? "16 Gb" : "8 Gb"));
      model.report_latency();
      stop_traffic = 1'b1;
      drain();
      env.wait_cycles(4000);
    endtask

    virtual task run();
      configure();
      measure(1'b0, measured[0]);

      next_timing_set();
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
