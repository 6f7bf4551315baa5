// ============================================================================
// tdmc_ddr4_rank_model.sv : behavioral DDR4 ranks with timing checker
// ============================================================================
class tdmc_ddr4_rank_model;

  localparam int RANKS  = tdmc_pkg::MAX_RANKS;
  localparam int BANKS  = tdmc_pkg::BANKS_PER_RANK;
  localparam int GROUPS = 4;
  localparam int LANES  = tdmc_pkg::LANES;

  // Timestamp of an event that never happened, far enough back that every
  // constraint measured from it is met
  localparam int NEVER = -(1 << 30);

  typedef enum int {
    ST_OFF,
    ST_RESET,
    ST_POWERUP,
    ST_ACTIVE,
    ST_PDOWN,
    ST_SREF
  } rank_state_e;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  tdmc_ddr4_timing    timing;
  tdmc_cell_polarity  polarity;
  tdmc_rng            rng;
  tdmc_dram_observer  observers       [$];

  bit                 report_as_error = 1'b1;
  bit                 trace           = 1'b0;
  bit                 random_fill     = 1'b0;
  bit                 refresh_check   [RANKS];

  // The DRAM clock may stop in precharge power-down only where the
  // controller is programmed for it (CTRL.PD_CLK_STOP)
  bit                 pd_clock_stop   = 1'b0;

  // ==========================================================================
  // Array and mode registers
  // ==========================================================================
  logic [71:0]        mem             [bit [31:0]];
  logic [13:0]        mode_reg        [RANKS][8];
  bit                 mode_written    [RANKS][8];

  // ==========================================================================
  // Command history
  // ==========================================================================
  int                 now;
  bit                 reset_q;
  rank_state_e        state           [RANKS];
  bit                 cke_q           [RANKS];

  bit                 bank_open       [RANKS][BANKS];
  int                 bank_row        [RANKS][BANKS];
  int                 t_act           [RANKS][BANKS];
  int                 t_pre           [RANKS][BANKS];
  int                 t_rd            [RANKS][BANKS];
  int                 t_wr_done       [RANKS][BANKS];
  int                 t_bg_act        [RANKS][GROUPS];
  int                 t_bg_cas        [RANKS][GROUPS];
  int                 t_bg_wr_done    [RANKS][GROUPS];
  int                 t_act_hist      [RANKS][4];
  int                 act_hist_next   [RANKS];
  int                 t_rank_rd       [RANKS];
  int                 t_rank_wr       [RANKS];
  int                 t_ref           [RANKS];
  int                 t_mrs           [RANKS];
  int                 t_zq_end        [RANKS];
  string              zq_name         [RANKS];
  bit                 zqinit_pending  [RANKS];
  int                 t_sre           [RANKS];
  int                 t_srx           [RANKS];
  int                 t_pde           [RANKS];
  int                 t_pdx           [RANKS];
  int                 t_cke_up        [RANKS];
  int                 t_init_cke      [RANKS];
  int                 t_last_ref      [RANKS];
  bit                 ref_armed       [RANKS];
  bit                 ref_overdue     [RANKS];
  int                 rl_of_rd        [RANKS];

  // nCK the refresh gap may exceed its limit until the next REF, granted
  // across a PHY mastership
  int                 refresh_extra   [RANKS];

  // DRAM clock
  bit                 clock_stopped;
  int                 t_clock_stop;
  int                 t_clock_start;

  // Column operations wait here in command order until their write data
  // arrives, so a read always sees every write issued before it
  tdmc_dram_burst     col_ops         [$];
  tdmc_dram_burst     read_ready      [$];

  // ==========================================================================
  // Results
  // ==========================================================================
  int                 violation_count;
  tdmc_dram_violation violations      [$];
  longint             flips_1to0;
  longint             flips_0to1;
  tdmc_dram_flip      flip_log        [$];
  tdmc_weak_cell      weak_cells      [$];
  longint             cmd_count       [RANKS][TDMC_DRAM_CMD_KINDS];
  int                 clock_stops_sref;
  int                 clock_stops_pdown;
  int                 util_start;
  longint             util_read_bursts;
  longint             util_write_bursts;

  function new(int unsigned seed = 1);
    timing   = new();
    polarity = new();
    rng      = new(64'(seed) ^ 64'hd4a3);
    reset_q  = 1'b1;
    now      = 0;
    for (int r = 0; r < RANKS; r++) begin
      state[r]         = ST_OFF;
      cke_q[r]         = 1'b0;
      refresh_check[r] = 1'b1;
      for (int m = 0; m < 8; m++) begin
        mode_reg[r][m]     = '0;
        mode_written[r][m] = 1'b0;
      end
      for (int k = 0; k < TDMC_DRAM_CMD_KINDS; k++) cmd_count[r][k] = 0;
    end
    clear_history();
    util_clear();
    clock_stopped     = 1'b0;
    t_clock_stop      = NEVER;
    t_clock_start     = NEVER;
    clock_stops_sref  = 0;
    clock_stops_pdown = 0;
  endfunction

  // ==========================================================================
  // Addressing
  // ==========================================================================
  static function bit [31:0] key(int rank, int bg, int ba, int row, int col);
    bit [31:0] result;
    result[31]    = rank[0];
    result[30:29] = bg[1:0];
    result[28:27] = ba[1:0];
    result[26:10] = row[16:0];
    result[9:0]   = col[9:0];
    return result;
  endfunction

  static function string bank_text(int bank);
    if (bank < 0) return "";
    return $sformatf(" bank %0d.%0d", bank / 4, bank % 4);
  endfunction

  function logic [71:0] fill_word(bit [31:0] location);
    bit [63:0] hash;
    if (!random_fill) return '0;
    hash = {32'h9e3779b9, location} * 64'hbf58_476d_1ce4_e5b9;
    return {hash[63:56], hash ^ {location, ~location}};
  endfunction

  function logic [71:0] read_word(bit [31:0] location);
    if (mem.exists(location)) return mem[location];
    return fill_word(location);
  endfunction

  function logic [71:0] anti_of(bit [31:0] location);
    return polarity.anti_mask(int'(location[31]), int'(location[30:29]), int'(location[28:27]),
                              int'(location[26:10]), int'(location[9:0]));
  endfunction

  // ==========================================================================
  // Backdoor
  // ==========================================================================
  function logic [71:0] peek(int rank, int bg, int ba, int row, int col);
    return read_word(key(rank, bg, ba, row, col));
  endfunction

  function void poke(int rank, int bg, int ba, int row, int col, logic [71:0] word);
    mem[key(rank, bg, ba, row, col)] = word;
  endfunction

  // Physical charge of each bit, 1 where the cell holds charge
  function logic [71:0] peek_charge(int rank, int bg, int ba, int row, int col);
    bit [31:0] location = key(rank, bg, ba, row, col);
    return read_word(location) ^ anti_of(location);
  endfunction

  function logic [13:0] get_mr(int rank, int mr);
    return mode_reg[rank][mr];
  endfunction

  function bit write_dbi_enabled(int rank);
    return mode_reg[rank][5][11];
  endfunction

  function bit read_dbi_enabled(int rank);
    return mode_reg[rank][5][12];
  endfunction

  // CL of the MR0 code on A12, A6..A4 and A2, or -1 for a reserved code
  static function int cl_of_code(bit [4:0] code);
    case (code)
      5'b00000: return 9;   5'b00001: return 10;  5'b00010: return 11;  5'b00011: return 12;
      5'b00100: return 13;  5'b00101: return 14;  5'b00110: return 15;  5'b00111: return 16;
      5'b01000: return 18;  5'b01001: return 20;  5'b01010: return 22;  5'b01011: return 24;
      5'b01100: return 23;  5'b01101: return 17;  5'b01110: return 19;  5'b01111: return 21;
      5'b10000: return 25;  5'b10001: return 26;  5'b10010: return 27;  5'b10011: return 28;
      5'b10101: return 30;  5'b10110: return 31;  5'b10111: return 32;
      default:  return -1;
    endcase
  endfunction

  // CAS latency the device applies: MR0's CL, or the programmed base before
  // MR0 is written, plus the read DBI adder while MR5 A12 is set
  function int cas_latency(int rank);
    int cl = timing.cl;
    if (mode_written[rank][0]) begin
      logic [13:0] mr0 = mode_reg[rank][0];
      int          coded = cl_of_code({mr0[12], mr0[6:4], mr0[2]});
      if (coded > 0) cl = coded;
    end
    return cl + (read_dbi_enabled(rank) ? timing.rd_dbi_add : 0);
  endfunction

  function int read_latency(int rank);
    return timing.al + cas_latency(rank);
  endfunction

  // nCK by which a read of the rank lags the programmed base latency
  function int read_latency_extra(int rank);
    return read_latency(rank) - timing.rl();
  endfunction

  function longint count(int rank, tdmc_dram_cmd_e kind);
    return cmd_count[rank][int'(kind)];
  endfunction

  function bit rank_idle(int rank);
    for (int b = 0; b < BANKS; b++) if (bank_open[rank][b]) return 1'b0;
    return 1'b1;
  endfunction

  function bit in_self_refresh(int rank);
    return state[rank] == ST_SREF;
  endfunction

  function bit in_power_down(int rank);
    return state[rank] == ST_PDOWN;
  endfunction

  // ==========================================================================
  // DRAM clock stop
  // ==========================================================================
  // Called once per DRAM clock ahead of pins. The clock is shared by both
  // ranks, so it may stop only while every initialized rank is in
  // self-refresh, or in precharge power-down where that is enabled, for at
  // least tCKSRE. It must run tCKSRX before SRX or PDX.
  function void clock_pin(int nck, bit stopped);
    now = nck;
    if (stopped && !clock_stopped) begin
      bit in_sref = 1'b0;
      bit in_pd   = 1'b0;
      for (int r = 0; r < RANKS; r++) begin
        case (state[r])
          ST_SREF: begin
            in_sref = 1'b1;
            need(t_sre[r], timing.t_cksre, "tCKSRE", r, -1, "self-refresh entry");
          end
          ST_PDOWN: begin
            in_pd = 1'b1;
            if (!pd_clock_stop) violation("clock stop", r, -1, "clock stopped in power-down without CTRL.PD_CLK_STOP");
            else if (!rank_idle(r)) violation("clock stop", r, -1, "clock stopped in active power-down");
            need(t_pde[r], timing.t_cksre, "tCKSRE", r, -1, "power-down entry");
          end
          ST_ACTIVE: violation("clock stop", r, -1, "clock stopped while the rank is out of power-down");
          ST_RESET, ST_POWERUP: violation("clock stop", r, -1, "clock stopped before initialization");
          default: ;
        endcase
      end
      clock_stopped = 1'b1;
      t_clock_stop  = now;
      if (in_sref && !in_pd) clock_stops_sref++;
      else if (in_pd) clock_stops_pdown++;
    end else if (!stopped && clock_stopped) begin
      clock_stopped = 1'b0;
      t_clock_start = now;
    end
  endfunction

  // A rank left in the low-power state with the clock stopped since entry
  // needs tCKSRX of running clock before CKE rises
  local function void check_clock_restart(int r, int entered);
    if (t_clock_start > entered) need(t_clock_start, timing.t_cksrx, "tCKSRX", r, -1, "clock restart");
  endfunction

  // ==========================================================================
  // Refresh hold of the profiler
  // ==========================================================================
  // The controller drops the refresh ticks of a rank under the profiler's
  // hold and owes one refresh on release, so the deadline restarts one
  // T_REFI short
  function void refresh_hold(int rank, bit hold);
    refresh_check[rank] = !hold;
    if (!hold) begin
      t_last_ref[rank]  = now - timing.t_refi;
      ref_overdue[rank] = 1'b0;
    end
  endfunction

  function bit data_pending();
    return col_ops.size() != 0 || read_ready.size() != 0;
  endfunction

  // ==========================================================================
  // Violation reporting
  // ==========================================================================
  function void violation(string name, int rank, int bank, string detail);
    tdmc_dram_violation record = new();
    string              text;
    record.nck    = now;
    record.rank   = rank;
    record.bank   = bank;
    record.name   = name;
    record.detail = detail;
    violations.push_back(record);
    violation_count++;
    text = $sformatf("DDR4 %s violation at nCK %0d: rank %0d%s, %s", name, now, rank,
                     bank_text(bank), detail);
    if (report_as_error) $error("%s", text);
    else $display("[%0t] %s", $time, text);
  endfunction

  function void need(int since, int gap, string name, int rank, int bank, string what);
    if (since <= NEVER / 2) return;
    if (now - since < gap)
      violation(name, rank, bank, $sformatf("%0d nCK after %s, %0d required", now - since, what, gap));
  endfunction

  function int count_of(string name);
    int result = 0;
    foreach (violations[i]) if (violations[i].name == name) result++;
    return result;
  endfunction

  // ==========================================================================
  // Pin interface, called once per DRAM clock
  // ==========================================================================
  // Returns the rank of a RD or WR decoded in this clock, or -1, with
  // cas_write set for a write.
  function int pins(int nck, bit reset_n, bit [RANKS-1:0] cke, bit [RANKS-1:0] cs_n,
                    bit act_n, bit [17:0] address, bit [1:0] bg, bit [1:0] ba,
                    output bit cas_write);
    int             cas_rank = -1;
    int             cas_count = 0;
    tdmc_dram_cmd_e kind;
    now       = nck;
    cas_write = 1'b0;

    // DRAM reset
    if (!reset_n) begin
      if (reset_q) enter_reset();
      reset_q = 1'b0;
      for (int r = 0; r < RANKS; r++) begin
        if (decode(cs_n[r], act_n, address, kind)) violation("command in reset", r, -1, kind.name());
        cke_q[r] = cke[r];
      end
      return -1;
    end

    if (!reset_q) begin
      reset_q = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        state[r] = ST_POWERUP;
        if (cke[r]) violation("CKE high at reset release", r, -1, "CKE must be low");
        cke_q[r] = 1'b0;
      end
    end

    // Nothing moves while the clock is stopped
    if (clock_stopped) begin
      for (int r = 0; r < RANKS; r++) begin
        if (decode(cs_n[r], act_n, address, kind)) violation("clock stop", r, -1, $sformatf("%s with the clock stopped", kind.name()));
        if (cke[r] != cke_q[r]) begin
          violation("clock stop", r, -1, "CKE changes with the clock stopped");
          cke_q[r] = cke[r];
        end
      end
      return -1;
    end

    // Per-rank decode
    for (int r = 0; r < RANKS; r++) begin
      bit is_write;
      if (rank_pins(r, cke[r], cs_n[r], act_n, address, bg, ba, is_write)) begin
        cas_count++;
        cas_rank  = r;
        cas_write = is_write;
      end
    end
    if (cas_count > 1) begin
      if (!cas_write) violation("read to both ranks", cas_rank, -1, "both ranks would drive the data bus");
    end
    return cas_rank;
  endfunction

  // Refresh deadline, called once per controller cycle
  function void tick(int nck);
    now = nck;
    for (int r = 0; r < RANKS; r++) begin
      int limit = (timing.postpone_max + 1) * timing.t_refi + refresh_extra[r];
      if (ref_armed[r] && refresh_check[r] && !ref_overdue[r] && state[r] != ST_SREF &&
          now - t_last_ref[r] > limit) begin
        violation("tREFI", r, -1, $sformatf("no REF for %0d nCK, %0d allowed", now - t_last_ref[r], limit));
        ref_overdue[r] = 1'b1;
      end
    end
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================
  // Returns 0 for DES and NOP
  static function bit decode(bit cs_n, bit act_n, bit [17:0] address, output tdmc_dram_cmd_e kind);
    kind = DRAM_RFU;
    if (cs_n) return 1'b0;
    if (!act_n) begin
      kind = DRAM_ACT;
      return 1'b1;
    end
    case (address[16:14])
      3'b000:  kind = DRAM_MRS;
      3'b001:  kind = DRAM_REF;
      3'b010:  kind = address[10] ? DRAM_PREA : DRAM_PRE;
      3'b011:  kind = DRAM_RFU;
      3'b100:  kind = address[10] ? DRAM_WRA : DRAM_WR;
      3'b101:  kind = address[10] ? DRAM_RDA : DRAM_RD;
      3'b110:  kind = address[10] ? DRAM_ZQCL : DRAM_ZQCS;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  local function bit rank_pins(int r, bit cke, bit cs_n, bit act_n, bit [17:0] address,
                               bit [1:0] bg, bit [1:0] ba, output bit is_write);
    tdmc_dram_cmd_e kind;
    bit             is_cmd = decode(cs_n, act_n, address, kind);
    bit             prev   = cke_q[r];
    cke_q[r] = cke;
    is_write = 1'b0;

    if (state[r] == ST_OFF) begin
      if (is_cmd) violation("command before reset", r, -1, kind.name());
      return 1'b0;
    end

    // Self-refresh or power-down entry
    if (prev && !cke) begin
      if (is_cmd && kind == DRAM_REF) enter_self_refresh(r);
      else if (is_cmd) violation("command with CKE falling", r, -1, kind.name());
      else enter_power_down(r);
      return 1'b0;
    end

    // Exit, or first CKE after reset
    if (!prev && cke) begin
      if (is_cmd) violation("command at CKE rise", r, -1, kind.name());
      case (state[r])
        ST_POWERUP: begin
          state[r]      = ST_ACTIVE;
          t_init_cke[r] = now;
          t_cke_up[r]   = now;
        end
        ST_PDOWN: exit_power_down(r);
        ST_SREF:  exit_self_refresh(r);
        default:  ;
      endcase
      return 1'b0;
    end

    if (!cke) begin
      if (is_cmd) begin
        case (state[r])
          ST_PDOWN: violation("command in power-down", r, -1, kind.name());
          ST_SREF:  violation("command in self-refresh", r, -1, kind.name());
          default:  violation("command with CKE low", r, -1, kind.name());
        endcase
      end
      return 1'b0;
    end

    if (!is_cmd) return 1'b0;
    return execute(r, kind, address, int'(bg), int'(ba), is_write);
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================
  local function bit execute(int r, tdmc_dram_cmd_e kind, bit [17:0] address, int bg, int ba,
                             output bit is_write);
    bit is_cas = 1'b0;
    is_write = 1'b0;
    cmd_count[r][int'(kind)]++;
    if (trace || observers.size() != 0) notify(r, kind, address, bg, ba);
    case (kind)
      DRAM_ACT:  activate(r, bg, ba, int'(address[16:0]));
      DRAM_PRE: begin
        check_common(r, kind);
        precharge(r, bg * 4 + ba);
      end
      DRAM_PREA: begin
        check_common(r, kind);
        for (int b = 0; b < BANKS; b++) precharge(r, b);
      end
      DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA: begin
        is_write = kind == DRAM_WR || kind == DRAM_WRA;
        column(r, kind, bg, ba, address);
        is_cas = 1'b1;
      end
      DRAM_REF:  refresh(r);
      DRAM_MRS:  mode_register_set(r, bg, ba, address);
      DRAM_ZQCS, DRAM_ZQCL: zq_calibrate(r, kind == DRAM_ZQCL);
      default:   violation("reserved command", r, -1, "RAS_n CAS_n WE_n = L H H");
    endcase
    return is_cas;
  endfunction

  local function void notify(int r, tdmc_dram_cmd_e kind, bit [17:0] address, int bg, int ba);
    tdmc_dram_cmd cmd = new();
    cmd.nck   = now;
    cmd.rank  = r;
    cmd.kind  = kind;
    cmd.bg    = bg;
    cmd.ba    = ba;
    cmd.row   = kind == DRAM_ACT ? int'(address[16:0]) : bank_row[r][bg * 4 + ba];
    cmd.col   = int'(address[9:0]);
    cmd.mr    = kind == DRAM_MRS ? int'({bg[0], ba[1:0]}) : 0;
    cmd.value = int'(address[13:0]);
    if (trace) $display("[%0t] DDR4 %s", $time, cmd.sprint());
    foreach (observers[i]) observers[i].command(cmd);
  endfunction

  local function void notify_state(int r, tdmc_dram_cmd_e kind);
    tdmc_dram_cmd cmd;
    cmd_count[r][int'(kind)]++;
    if (!trace && observers.size() == 0) return;
    cmd      = new();
    cmd.nck  = now;
    cmd.rank = r;
    cmd.kind = kind;
    if (trace) $display("[%0t] DDR4 %s", $time, cmd.sprint());
    foreach (observers[i]) observers[i].command(cmd);
  endfunction

  // Constraints every command obeys
  local function void check_common(int r, tdmc_dram_cmd_e kind);
    bit is_read = kind == DRAM_RD || kind == DRAM_RDA;
    need(t_ref[r], timing.t_rfc, "tRFC", r, -1, "REF");
    need(t_pdx[r], timing.t_xp, "tXP", r, -1, "power-down exit");
    if (is_read) need(t_srx[r], timing.t_xsdll, "tXSDLL", r, -1, "self-refresh exit");
    else need(t_srx[r], timing.t_xs, "tXS", r, -1, "self-refresh exit");
    if (kind == DRAM_MRS) need(t_mrs[r], timing.t_mrd, "tMRD", r, -1, "MRS");
    else need(t_mrs[r], timing.t_mod, "tMOD", r, -1, "MRS");
    if (now < t_zq_end[r])
      violation(zq_name[r], r, -1, $sformatf("%s %0d nCK before calibration ends", kind.name(), t_zq_end[r] - now));
    need(t_init_cke[r], timing.t_xpr, "tXPR", r, -1, "CKE high after reset");
  endfunction

  // Every bank closed and precharged
  local function void check_idle(int r, string what);
    bit open_seen = 1'b0;
    bit rp_seen   = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_open[r][b]) begin
        if (!open_seen) violation($sformatf("%s with bank open", what), r, b, "all banks must be closed");
        open_seen = 1'b1;
      end else if (!rp_seen && now - t_pre[r][b] < timing.t_rp) begin
        violation("tRP", r, b, $sformatf("%s %0d nCK after precharge, %0d required", what,
                                         now - t_pre[r][b], timing.t_rp));
        rp_seen = 1'b1;
      end
    end
  endfunction

  local function void activate(int r, int bg, int ba, int row);
    int     b      = bg * 4 + ba;
    int oldest = t_act_hist[r][act_hist_next[r]];
    check_common(r, DRAM_ACT);
    if (bank_open[r][b]) violation("ACT to open bank", r, b, $sformatf("row 0x%0h is open", bank_row[r][b]));
    need(t_pre[r][b], timing.t_rp, "tRP", r, b, "precharge");
    need(t_act[r][b], timing.t_rc, "tRC", r, b, "ACT to the bank");
    for (int g = 0; g < GROUPS; g++) begin
      if (g == bg) need(t_bg_act[r][g], timing.t_rrd_l, "tRRD_L", r, b, "ACT in the bank group");
      else need(t_bg_act[r][g], timing.t_rrd_s, "tRRD_S", r, b, $sformatf("ACT in bank group %0d", g));
    end
    need(oldest, timing.t_faw, "tFAW", r, b, "the fourth previous ACT");
    weak_check_row(r, bg, ba, row);
    bank_open[r][b]                = 1'b1;
    bank_row[r][b]                 = row;
    t_act[r][b]                    = now;
    t_bg_act[r][bg]                = now;
    t_act_hist[r][act_hist_next[r]] = now;
    act_hist_next[r]               = (act_hist_next[r] + 1) % 4;
  endfunction

  local function void precharge(int r, int b);
    if (!bank_open[r][b]) return;
    need(t_act[r][b], timing.t_ras, "tRAS", r, b, "ACT");
    need(t_rd[r][b] + timing.al, timing.t_rtp, "tRTP", r, b, "RD plus AL");
    need(t_wr_done[r][b], timing.t_wr, "tWR", r, b, "end of write burst");
    bank_open[r][b] = 1'b0;
    t_pre[r][b]     = now;
  endfunction

  local function void column(int r, tdmc_dram_cmd_e kind, int bg, int ba, bit [17:0] address);
    int             b        = bg * 4 + ba;
    bit             is_write = kind == DRAM_WR || kind == DRAM_WRA;
    bit             ap       = address[10];
    int             col      = int'(address[9:0]);
    int         done;
    tdmc_dram_burst op;

    check_common(r, kind);
    if (!address[12]) violation("burst chop", r, b, "BC_n low, only BL8 is supported");
    if (col % 8 != 0) violation("column alignment", r, b, $sformatf("column 0x%0h not aligned to 8", col));
    if (!bank_open[r][b]) violation("CAS to closed bank", r, b, kind.name());
    else need(t_act[r][b] - timing.al, timing.t_rcd, "tRCD", r, b, "ACT less AL");

    // Same rank
    for (int g = 0; g < GROUPS; g++) begin
      if (g == bg) need(t_bg_cas[r][g], timing.t_ccd_l, "tCCD_L", r, b, "CAS in the bank group");
      else need(t_bg_cas[r][g], timing.t_ccd_s, "tCCD_S", r, b, $sformatf("CAS in bank group %0d", g));
    end
    if (!is_write) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (g == bg) need(t_bg_wr_done[r][g], timing.t_wtr_l, "tWTR_L", r, b, "end of write burst in the bank group");
        else need(t_bg_wr_done[r][g], timing.t_wtr_s, "tWTR_S", r, b, $sformatf("end of write burst in bank group %0d", g));
      end
    end

    // Bus direction and rank switching
    for (int o = 0; o < RANKS; o++) begin
      if (is_write)
        need(t_rank_rd[o], timing.t_rtw + rl_of_rd[o] - timing.rl(), "tRTW", r, b, $sformatf("RD to rank %0d", o));
      if (o == r) continue;
      if (is_write) need(t_rank_wr[o], 4 + timing.t_rtrs, "tRTRS", r, b, $sformatf("WR to rank %0d", o));
      else begin
        need(t_rank_rd[o], 4 + timing.t_rtrs, "tRTRS", r, b, $sformatf("RD to rank %0d", o));
        // Data-bus gap from the other rank's write burst to this read burst
        if (t_rank_wr[o] > NEVER / 2 &&
            now + read_latency(r) - (t_rank_wr[o] + timing.wl() + 4) < timing.t_rtrs)
          violation("tRTRS", r, b, $sformatf("read burst starts %0d nCK after the write burst of rank %0d, %0d required",
                                             now + read_latency(r) - (t_rank_wr[o] + timing.wl() + 4), o, timing.t_rtrs));
      end
    end

    // History
    t_bg_cas[r][bg] = now;
    if (is_write) begin
      done               = now + timing.wl() + 4;
      t_rank_wr[r]       = now;
      t_wr_done[r][b]    = done;
      t_bg_wr_done[r][bg] = done;
      util_write_bursts++;
    end else begin
      t_rank_rd[r] = now;
      rl_of_rd[r]  = read_latency(r);
      t_rd[r][b]   = now;
      util_read_bursts++;
    end

    // Column operation, even against a closed bank, so data stays in step
    op            = new();
    op.write      = is_write;
    op.nck        = now;
    op.rank       = r;
    op.bg         = bg;
    op.ba         = ba;
    op.row        = bank_open[r][b] ? bank_row[r][b] : -1;
    op.col        = col & ~7;
    op.dbi_enable = is_write ? write_dbi_enabled(r) : read_dbi_enabled(r);
    col_ops.push_back(op);
    drain();

    // Auto-precharge
    if (ap && bank_open[r][b]) begin
      bank_open[r][b] = 1'b0;
      if (is_write) t_pre[r][b] = now + timing.wl() + 4 + timing.t_wr;
      else begin
        t_pre[r][b] = now + timing.al + timing.t_rtp;
        if (t_pre[r][b] < t_act[r][b] + timing.t_ras) t_pre[r][b] = t_act[r][b] + timing.t_ras;
      end
    end
  endfunction

  local function void refresh(int r);
    int limit = (timing.postpone_max + 1) * timing.t_refi + refresh_extra[r];
    check_common(r, DRAM_REF);
    check_idle(r, "REF");
    if (ref_armed[r] && refresh_check[r] && !ref_overdue[r] && now - t_last_ref[r] > limit)
      violation("tREFI", r, -1, $sformatf("REF %0d nCK after the previous one, %0d allowed", now - t_last_ref[r], limit));
    t_last_ref[r]    = now;
    ref_armed[r]     = 1'b1;
    ref_overdue[r]   = 1'b0;
    refresh_extra[r] = 0;
    t_ref[r]         = now;
    weak_check_rank(r);
  endfunction

  local function void mode_register_set(int r, int bg, int ba, bit [17:0] address);
    int mr = bg % 2 * 4 + ba;
    check_common(r, DRAM_MRS);
    check_idle(r, "MRS");
    mode_reg[r][mr]     = address[13:0];
    mode_written[r][mr] = 1'b1;
    t_mrs[r]        = now;
  endfunction

  local function void zq_calibrate(int r, bit long_cal);
    check_common(r, long_cal ? DRAM_ZQCL : DRAM_ZQCS);
    check_idle(r, long_cal ? "ZQCL" : "ZQCS");
    if (!long_cal) begin
      t_zq_end[r] = now + timing.t_zqcs;
      zq_name[r]  = "tZQCS";
    end else if (zqinit_pending[r]) begin
      t_zq_end[r]       = now + timing.t_zqinit;
      zq_name[r]        = "tZQinit";
      zqinit_pending[r] = 1'b0;
    end else begin
      t_zq_end[r] = now + timing.t_zqoper;
      zq_name[r]  = "tZQoper";
    end
  endfunction

  local function void enter_self_refresh(int r);
    notify_state(r, DRAM_SRE);
    check_common(r, DRAM_SRE);
    check_idle(r, "SRE");
    need(t_cke_up[r], timing.t_cke, "tCKE", r, -1, "CKE rise");
    weak_check_rank(r);
    state[r] = ST_SREF;
    t_sre[r] = now;
  endfunction

  local function void exit_self_refresh(int r);
    notify_state(r, DRAM_SRX);
    need(t_sre[r], timing.t_ckesr, "tCKESR", r, -1, "self-refresh entry");
    check_clock_restart(r, t_sre[r]);
    state[r]       = ST_ACTIVE;
    t_srx[r]       = now;
    t_cke_up[r]    = now;
    t_last_ref[r]    = now;
    ref_armed[r]     = 1'b1;
    ref_overdue[r]   = 1'b0;
    refresh_extra[r] = 0;
    foreach (weak_cells[i]) if (weak_cells[i].rank == r) weak_cells[i].last_restore = now;
  endfunction

  local function void enter_power_down(int r);
    notify_state(r, DRAM_PDE);
    if (pd_clock_stop && !rank_idle(r)) violation("active power-down", r, -1, "CTRL.PD_CLK_STOP requires precharge power-down");
    need(t_cke_up[r], timing.t_cke, "tCKE", r, -1, "CKE rise");
    state[r] = ST_PDOWN;
    t_pde[r] = now;
  endfunction

  local function void exit_power_down(int r);
    notify_state(r, DRAM_PDX);
    need(t_pde[r], timing.t_cke, "tCKE", r, -1, "power-down entry");
    check_clock_restart(r, t_pde[r]);
    state[r]    = ST_ACTIVE;
    t_pdx[r]    = now;
    t_cke_up[r] = now;
  endfunction

  local function void enter_reset();
    for (int r = 0; r < RANKS; r++) begin
      state[r] = ST_RESET;
      for (int m = 0; m < 8; m++) mode_written[r][m] = 1'b0;
    end
    clear_history();
    col_ops.delete();
    read_ready.delete();
  endfunction

  local function void clear_history();
    for (int r = 0; r < RANKS; r++) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_open[r][b] = 1'b0;
        bank_row[r][b]  = -1;
        t_act[r][b]     = NEVER;
        t_pre[r][b]     = NEVER;
        t_rd[r][b]      = NEVER;
        t_wr_done[r][b] = NEVER;
      end
      for (int g = 0; g < GROUPS; g++) begin
        t_bg_act[r][g]     = NEVER;
        t_bg_cas[r][g]     = NEVER;
        t_bg_wr_done[r][g] = NEVER;
      end
      for (int i = 0; i < 4; i++) t_act_hist[r][i] = NEVER;
      act_hist_next[r]  = 0;
      t_rank_rd[r]      = NEVER;
      rl_of_rd[r]       = timing.rl();
      t_rank_wr[r]      = NEVER;
      t_ref[r]          = NEVER;
      t_mrs[r]          = NEVER;
      t_zq_end[r]       = NEVER;
      zq_name[r]        = "tZQCS";
      zqinit_pending[r] = 1'b1;
      t_sre[r]          = NEVER;
      t_srx[r]          = NEVER;
      t_pde[r]          = NEVER;
      t_pdx[r]          = NEVER;
      t_cke_up[r]       = NEVER;
      t_init_cke[r]     = NEVER;
      t_last_ref[r]     = NEVER;
      ref_armed[r]      = 1'b0;
      ref_overdue[r]    = 1'b0;
      refresh_extra[r]  = 0;
    end
  endfunction

  // ==========================================================================
  // Data
  // ==========================================================================
  // Write data for the oldest write still waiting, 0 when none waits
  function bit write_data(tdmc_dram_burst data);
    foreach (col_ops[i]) begin
      if (col_ops[i].write && !col_ops[i].has_data) begin
        for (int k = 0; k < 8; k++) begin
          col_ops[i].beat[k]  = data.beat[k];
          col_ops[i].dbi_n[k] = data.dbi_n[k];
        end
        col_ops[i].has_data = 1'b1;
        drain();
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Oldest read burst with its data, null when none is ready
  function tdmc_dram_burst take_read();
    if (read_ready.size() == 0) return null;
    return read_ready.pop_front();
  endfunction

  function bit read_waiting();
    foreach (col_ops[i]) if (!col_ops[i].write) return 1'b1;
    return 1'b0;
  endfunction

  // Drop column operations whose data will never come
  function void abort_pending();
    col_ops.delete();
    read_ready.delete();
  endfunction

  local function void drain();
    while (col_ops.size() != 0) begin
      tdmc_dram_burst op = col_ops[0];
      if (op.write && !op.has_data) break;
      void'(col_ops.pop_front());
      if (op.write) store(op);
      else begin
        fetch(op);
        read_ready.push_back(op);
      end
    end
  endfunction

  local function void store(tdmc_dram_burst op);
    if (op.row >= 0) begin
      for (int i = 0; i < 8; i++) begin
        bit [31:0]   location = key(op.rank, op.bg, op.ba, op.row, op.col + i);
        logic [71:0] word     = op.beat[i];
        if (op.dbi_enable)
          for (int l = 0; l < LANES; l++) if (!op.dbi_n[i][l]) word[l*8+:8] = ~word[l*8+:8];
        mem[location] = word;
        foreach (weak_cells[w]) begin
          if (key(weak_cells[w].rank, weak_cells[w].bg, weak_cells[w].ba, weak_cells[w].row,
                  weak_cells[w].col) == location)
            weak_cells[w].last_restore = now;
        end
      end
    end
    foreach (observers[i]) observers[i].write_burst(op);
  endfunction

  // Read DBI drives the inverse of a byte with more than four zeros, so a
  // byte with exactly four ones goes out as stored with DBI_n high
  local function void fetch(tdmc_dram_burst op);
    for (int i = 0; i < 8; i++) begin
      logic [71:0] stored = '0;
      if (op.row >= 0) stored = read_word(key(op.rank, op.bg, op.ba, op.row, op.col + i));
      op.beat[i]  = stored;
      op.dbi_n[i] = '1;
      if (op.dbi_enable) begin
        for (int l = 0; l < LANES; l++) begin
          if (8 - $countones(stored[l*8+:8]) > 4) begin
            op.beat[i][l*8+:8] = ~stored[l*8+:8];
            op.dbi_n[i][l]     = 1'b0;
          end
        end
      end
    end
    op.has_data = 1'b1;
    foreach (observers[i]) observers[i].read_burst(op);
  endfunction

  // ==========================================================================
  // Error injection
  // ==========================================================================
  local function void apply_flip(bit [31:0] location, int bit_index, string cause);
    logic [71:0]   word   = read_word(location);
    tdmc_dram_flip record = new();
    record.nck        = now;
    record.rank       = int'(location[31]);
    record.bg         = int'(location[30:29]);
    record.ba         = int'(location[28:27]);
    record.row        = int'(location[26:10]);
    record.col        = int'(location[9:0]);
    record.bit_index  = bit_index;
    record.from_value = word[bit_index];
    record.cause      = cause;
    word[bit_index]   = ~word[bit_index];
    mem[location]     = word;
    if (record.from_value) flips_1to0++;
    else flips_0to1++;
    flip_log.push_back(record);
    foreach (observers[i]) observers[i].flip(record);
  endfunction

  // Flip chosen bits whatever their charge (single or double errors)
  function void flip_bit(int rank, int bg, int ba, int row, int col, int bit_index);
    apply_flip(key(rank, bg, ba, row, col), bit_index, "injected");
  endfunction

  local function void written_locations(int rank, ref bit [31:0] locations[$]);
    foreach (mem[location])
      if (rank < 0 || int'(location[31]) == rank) locations.push_back(location);
  endfunction

  // Leak charge from wanted charged cells picked at random among written
  // locations, returning how many were flipped
  function int inject_retention_flips(int wanted, int rank = -1);
    bit [31:0] locations[$];
    int        done     = 0;
    int        attempts = 0;
    written_locations(rank, locations);
    if (locations.size() == 0) return 0;
    while (done < wanted && attempts < wanted * 64 + 64) begin
      bit [31:0]   location = locations[rng.below(locations.size())];
      logic [71:0] charged  = read_word(location) ^ anti_of(location);
      int          pick;
      attempts++;
      if (charged == '0) continue;
      pick = int'(rng.below($countones(charged)));
      for (int i = 0; i < 72; i++) begin
        if (charged[i]) begin
          if (pick == 0) begin
            apply_flip(location, i, "retention");
            break;
          end
          pick--;
        end
      end
      done++;
    end
    return done;
  endfunction

  // Leak each charged cell of the written locations with the given probability
  function int inject_retention_probability(real probability, int rank = -1);
    bit [31:0] locations[$];
    int        done = 0;
    written_locations(rank, locations);
    foreach (locations[n]) begin
      logic [71:0] charged = read_word(locations[n]) ^ anti_of(locations[n]);
      for (int i = 0; i < 72; i++) begin
        if (charged[i] && rng.unit() < probability) begin
          apply_flip(locations[n], i, "retention");
          done++;
        end
      end
    end
    return done;
  endfunction

  function void add_weak_cell(int rank, int bg, int ba, int row, int col, int bit_index,
                              int retention);
    tdmc_weak_cell entry = new();
    entry.rank         = rank;
    entry.bg           = bg;
    entry.ba           = ba;
    entry.row          = row;
    entry.col          = col;
    entry.bit_index    = bit_index;
    entry.retention    = retention;
    entry.last_restore = now;
    entry.losses       = 0;
    weak_cells.push_back(entry);
  endfunction

  // A weak cell left longer than its retention time without a restore (write,
  // ACT of its row, REF of its rank or self-refresh) loses its charge
  local function void weak_check(tdmc_weak_cell entry);
    bit [31:0] location = key(entry.rank, entry.bg, entry.ba, entry.row, entry.col);
    if (now - entry.last_restore > entry.retention) begin
      logic [71:0] charged = read_word(location) ^ anti_of(location);
      if (charged[entry.bit_index]) begin
        apply_flip(location, entry.bit_index, "weak cell");
        entry.losses++;
      end
    end
    entry.last_restore = now;
  endfunction

  local function void weak_check_row(int r, int bg, int ba, int row);
    foreach (weak_cells[i]) begin
      if (weak_cells[i].rank == r && weak_cells[i].bg == bg && weak_cells[i].ba == ba &&
          weak_cells[i].row == row)
        weak_check(weak_cells[i]);
    end
  endfunction

  local function void weak_check_rank(int r);
    foreach (weak_cells[i]) if (weak_cells[i].rank == r) weak_check(weak_cells[i]);
  endfunction

  // ==========================================================================
  // Data-bus utilization
  // ==========================================================================
  function void util_clear();
    util_start        = now;
    util_read_bursts  = 0;
    util_write_bursts = 0;
  endfunction

  function int util_cycles();
    return (now - util_start) / 4;
  endfunction

  // Bursts per controller cycle since util_clear
  function real utilization();
    int elapsed = util_cycles();
    if (elapsed <= 0) return 0.0;
    return real'(util_read_bursts + util_write_bursts) / real'(elapsed);
  endfunction

endclass
