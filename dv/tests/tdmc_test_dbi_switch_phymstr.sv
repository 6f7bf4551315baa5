// ============================================================================
// tdmc_test_dbi_switch_phymstr.sv : PHY master request raised during a DBI switch
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// REF and MRS at the pins, in DFI cycles
class tdmc_switch_phymstr_log extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;

  int ref_cycle [RANKS][$];
  int prea_cycle[$];
  int mrs_cycle [$];
  int mrs_rank  [$];
  int mrs_mr    [$];
  int mrs_value [$];

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.rank < 0 || cmd.rank >= RANKS) return;
    if (cmd.kind == DRAM_REF) ref_cycle[cmd.rank].push_back(cmd.nck / 4);
    if (cmd.kind == DRAM_PREA) prea_cycle.push_back(cmd.nck / 4);
    if (cmd.kind == DRAM_MRS) begin
      mrs_cycle.push_back(cmd.nck / 4);
      mrs_rank.push_back(cmd.rank);
      mrs_mr.push_back(cmd.mr);
      mrs_value.push_back(cmd.value);
    end
  endfunction

  // First PREA in or after the cycle, or -1
  function int prea_from(int cycle);
    foreach (prea_cycle[i]) if (prea_cycle[i] >= cycle) return prea_cycle[i];
    return -1;
  endfunction

  // REFs in [first, cycle)
  function int refs_between(int rank, int first, int cycle);
    int count = 0;
    if (rank < 0 || rank >= RANKS) return 0;
    foreach (ref_cycle[rank][i]) if (ref_cycle[rank][i] >= first && ref_cycle[rank][i] < cycle) count++;
    return count;
  endfunction

  function int last_ref_before(int rank, int cycle);
    int last = -1;
    if (rank < 0 || rank >= RANKS) return -1;
    foreach (ref_cycle[rank][i]) if (ref_cycle[rank][i] < cycle) last = ref_cycle[rank][i];
    return last;
  endfunction

endclass

// One rank. CTRL is written with both DBI enables inverted, and the PHY
// raises dfi_phymstr_req (state_sel 0, type 0) during the switch. On an idle
// channel CTRL is written as soon as STATUS.INIT_DONE is read, each case from
// a core reset and a new initialization, so the rank is still pulling in its
// first refreshes. The request reaches the pins 0 to 8 cycles after the
// setup phase of the CTRL write on APB, which is ahead of the switch's MR
// writes, and then 0 to 4 cycles after the switch's first MRS, which is
// between them. The idle rank has no row open, so the switch issues no PREA.
// With +PHYMSTR_TRAFFIC four ports keep the queue busy. The request is then
// raised 4 to 340 cycles after the setup phase, and also 0 to 4 cycles
// after the switch's PREA and after its first MRS, because under traffic
// the time those steps start depends on the drain.
// The run fails when no request lands between the switch's MR writes, or,
// under traffic, none after the switch's PREA.
class tdmc_test_dbi_switch_phymstr extends tdmc_scenario;

  typedef enum int {
    FROM_APB,
    FROM_PREA,
    FROM_MRS
  } trigger_e;

  localparam int IDLE_LAST      = 8;
  localparam int TRAFFIC_FIRST  = 4;
  localparam int TRAFFIC_STEP   = 24;
  localparam int TRAFFIC_LAST   = 340;
  localparam int EVENT_LAST     = 4;
  localparam int MASTER_TYPE    = 0;
  localparam int STATUS_POLL    = 64;

  // clk cycles from a pclk edge to the request that reaches the pins in the
  // cycle of the setup phase the APB master drives at the next edge (pclk
  // 10 ns, clk 2.5 ns), less the cycle the PHY model takes to drive it
  localparam int APB_LEAD       = 3;

  // Tick count lags the controller's by at most this many cycles, because
  // the refresh interval starts at STATUS.INIT_DONE, a few cycles after the
  // PHY drives dfi_init_complete
  localparam int TICK_SLACK     = 8;

  tdmc_switch_phymstr_log log;
  bit                     traffic;
  int                     cases_run;
  int                     landed_drain;
  int                     landed_close;
  int                     landed_in_mrs;
  int                     landed_after_mrs;
  int                     not_raised;

  function new(tdmc_tb_env env);
    super.new(env);
    log     = new(env.dram);
    traffic = $test$plusargs("PHYMSTR_TRAFFIC");
  endfunction

  // Reset timing set, one rank, CTRL.PHYMSTR_EN at its reset value. A hung
  // switch keeps admission held, so the final drain is kept short.
  virtual function void configure();
    cfg.two_ranks = 1'b0;
    drain_limit   = 20000;
    for (int p = 0; p < PORTS; p++) begin
      longint base = port_base(p);
      cfg.set_region(2 * p, base, base + 'h3_FFFF, 1'b0, 1);
      cfg.set_region(2 * p + 1, base + 'h4_0000, base + 'h7_FFFF, 1'(p % 2), 2);
    end
  endfunction

  function longint port_base(int port);
    return longint'(port) * 'h10_0000;
  endfunction

  function int ranks();
    return cfg.two_ranks ? 2 : 1;
  endfunction

  // ==========================================================================
  // Bounds
  // ==========================================================================
  // Acknowledge (section PHY handshakes): the data bus drains (the last read
  // burst, RL + 8 nCK), every rank is precharged, an MR write of the switch
  // already in the MR path completes (tMRD after the MRS before it, then its
  // tMOD), and each rank gets up to POSTPONE_MAX + P refreshes, each
  // ceil(tRFC/4) cycles and two of arbitration. Sixteen cycles cover the
  // request and acknowledge registers.
  function int ack_bound(int ahead);
    tdmc_ddr4_timing t = cfg.timing;
    return ceil4(t.rl() + 8) + ceil4(close_nck()) + ceil4(t.t_mrd) + ceil4(t.t_mod) +
        ranks() * (cfg.postpone_max + ahead) * (ceil4(t.t_rfc) + 2) + 16;
  endfunction

  // STATUS.DBI_BUSY after the request drops (section DBI switching): the
  // stable precharge check again, a forced REF that may go first, MR0 and MR5
  // of every rank with tMRD and tMOD, the four cycles to the release and an
  // APB read of STATUS. Under traffic the queue may still have to drain,
  // at most NUM_ENTRIES requests of the slot that the age cap allows each.
  function int release_bound();
    tdmc_ddr4_timing t = cfg.timing;
    int slot  = ceil4(close_nck() + t.t_rcd + t.t_faw + t.t_rtw + t.al + t.cwl + 4 + t.t_wtr_l) + 4;
    int bound = ceil4(close_nck()) + ceil4(t.t_rfc) + 2 + ranks() * (ceil4(t.t_mrd) + ceil4(t.t_mod)) + 4 +
                STATUS_POLL;
    if (traffic) bound += int'(tdmc_pkg::NUM_ENTRIES) * slot;
    return bound;
  endfunction

  // ==========================================================================
  // Refresh preparation at the acknowledge
  // ==========================================================================
  function int ticks_at(int cycle);
    int period = cfg.timing.t_refi / 4;
    int first  = env.phy.init_complete_cycle + period - 1;
    if (cycle < first) return 0;
    return (cycle - first) / period + 1;
  endfunction

  function int tick_cycle(int count);
    int period = cfg.timing.t_refi / 4;
    return env.phy.init_complete_cycle + period - 1 + (count - 1) * period;
  endfunction

  // Each rank is P ahead and has had a REF since its latest tick. Ticks are
  // counted TICK_SLACK cycles back, so a tick the controller takes later
  // than the count is never held against it.
  function void check_preparation(int ack, int ahead, string what);
    for (int r = 0; r < ranks(); r++) begin
      int ticks = ticks_at(ack - TICK_SLACK);
      int owed  = ticks - log.refs_between(r, env.phy.init_complete_cycle, ack);
      int last  = log.last_ref_before(r, ack);
      check(owed <= -ahead, $sformatf("%s: rank %0d owed %0d refreshes at the acknowledge in cycle %0d, expected at most -%0d (P ahead)",
                                      what, r, owed, ack, ahead));
      if (ticks > 0)
        check(last >= tick_cycle(ticks), $sformatf("%s: rank %0d had no REF since its tick in cycle %0d before the acknowledge in cycle %0d",
                                                  what, r, tick_cycle(ticks), ack));
    end
  endfunction

  // MR0 and MR5 of the switch to each rank, in that order, with the values of
  // the switch sequence
  function void check_switch_mrs(int first, string what);
    bit [13:0] want_mr0 = cfg.mr_value(0);
    bit [13:0] want_mr5 = cfg.mr_value(5);
    bit [4:0]  code     = cfg.cl_code(cfg.timing.cl - fw.dbi_adder());
    want_mr0[12]  = code[4];
    want_mr0[6:4] = code[3:1];
    want_mr0[2]   = code[0];
    want_mr0[8]   = 1'b0;
    for (int r = 0; r < ranks(); r++) begin
      string seen = "";
      int    mrs[$];
      for (int i = first; i < log.mrs_cycle.size(); i++)
        if (log.mrs_rank[i] == r) begin
          mrs.push_back(i);
          seen = {seen, $sformatf(" MR%0d=0x%04h@%0d", log.mrs_mr[i], log.mrs_value[i], log.mrs_cycle[i])};
        end
      check(mrs.size() == 2 && log.mrs_mr[mrs[0]] == 0 && log.mrs_mr[mrs[1]] == 5 &&
            log.mrs_value[mrs[0]] == int'(want_mr0) && log.mrs_value[mrs[1]] == int'(want_mr5),
            $sformatf("%s: MRS to rank %0d were%s, expected MR0=0x%04h then MR5=0x%04h", what, r,
                      seen == "" ? " none" : seen, want_mr0, want_mr5));
    end
  endfunction

  static function string trigger_text(trigger_e trigger);
    case (trigger)
      FROM_APB:  return "CTRL write started on APB";
      FROM_PREA: return "switch's PREA";
      default:   return "switch's first MRS";
    endcase
  endfunction

  // ==========================================================================
  // One switch with a PHY master request
  // ==========================================================================
  task one_case(trigger_e trigger, int offset, output bit hung);
    bit [31:0] status;
    int        first_mrs  = log.mrs_cycle.size();
    int        hold       = int'(rng.range(64, 400));
    int        ahead      = cfg.phymstr_max[MASTER_TYPE];
    int        bound      = ack_bound(ahead);
    int        apb_start  = -1;
    int        latency    = -1;
    int        released   = -1;
    int        prea       = -1;
    bit        raised     = 1'b0;
    bit        finished   = 1'b0;
    bit        switched   = 1'b0;
    int        request;
    int        ack;
    int        drop;
    int        mrs_first_cycle;
    int        mrs_last_cycle;
    string     what;
    string     step;

    hung = 1'b0;
    cfg.set_dbi(!cfg.wr_dbi, !cfg.rd_dbi);
    what = $sformatf("switch to write DBI %0d read DBI %0d, request raised %0d cycles after the %s", cfg.wr_dbi,
                     cfg.rd_dbi, offset, trigger_text(trigger));

    // The PHY waits twice the bound before it gives up and drops the request
    env.phy.handshake_timeout = 2 * bound;
    env.wait_pclk(1);
    fork
      begin
        fw.write(REG_CTRL, fw.ctrl_value());
        forever begin
          read_reg(REG_STATUS, status);
          if (!status[STATUS_DBI_BUSY]) begin
            released = env.phy.cycle;
            break;
          end
          if (finished && env.phy.cycle - drop > release_bound()) break;
        end
        switched = 1'b1;
      end
      begin
        while (!(env.apb.vif.psel && !env.apb.vif.penable && env.apb.vif.pwrite && env.apb.vif.paddr == 12'(REG_CTRL)))
          env.wait_cycles(1);
        apb_start = env.phy.cycle;
      end
      begin
        case (trigger)
          FROM_APB: env.wait_cycles(APB_LEAD + offset);
          FROM_PREA: begin
            while (apb_start < 0 || (log.prea_from(apb_start) < 0 && !switched)) env.wait_cycles(1);
            if (!switched) env.wait_cycles(offset);
          end
          default: begin
            while (apb_start < 0 || (log.mrs_cycle.size() == first_mrs && !switched)) env.wait_cycles(1);
            if (!switched) env.wait_cycles(offset);
          end
        endcase
        if (!switched) begin
          raised = 1'b1;
          env.phy.phymstr(MASTER_TYPE, 2'b01, 1'b0, hold, latency);
        end
        drop     = raised ? env.phy.phymstr_drop_cycle : env.phy.cycle;
        finished = 1'b1;
      end
    join
    request = raised ? env.phy.phymstr_req_cycle : -1;
    ack     = latency >= 0 ? env.phy.phymstr_ack_cycle : -1;
    prea    = log.prea_from(apb_start);

    mrs_first_cycle = log.mrs_cycle.size() > first_mrs ? log.mrs_cycle[first_mrs] : -1;
    mrs_last_cycle  = log.mrs_cycle.size() > first_mrs ? log.mrs_cycle[$] : -1;
    if (!raised) begin
      step = "not raised, the switch had ended";
      not_raised++;
    end else if (mrs_first_cycle >= 0 && request > mrs_last_cycle) begin
      step = "after the MR writes";
      landed_after_mrs++;
    end else if (mrs_first_cycle >= 0 && request > mrs_first_cycle) begin
      step = "between the MR writes";
      landed_in_mrs++;
    end else if (prea >= 0 && request > prea && (mrs_first_cycle < 0 || prea < mrs_first_cycle)) begin
      step = "after the switch's PREA";
      landed_close++;
    end else begin
      step = "before the switch's PREA and MR writes";
      landed_drain++;
    end
    $display("case %0d: %s; CTRL write setup phase in cycle %0d, dfi_phymstr_req up in %0d (%0d after), acknowledged in %0d (%0d cycles, bound %0d), dropped in %0d; PREA in %0d, switch MRS in %0d to %0d, STATUS.DBI_BUSY clear by %0d; %s",
             cases_run, what, apb_start, request, raised ? request - apb_start : 0, ack, latency, bound, drop, prea,
             mrs_first_cycle, mrs_last_cycle, released, step);
    cases_run++;
    if (!raised) return;

    what = $sformatf("%s (dfi_phymstr_req up in cycle %0d, %0d after the setup phase)", what, request,
                     request - apb_start);
    check(latency >= 0, $sformatf("%s: no dfi_phymstr_ack by cycle %0d (bound %0d cycles), then the PHY dropped the request",
                                  what, request + 2 * bound, bound));
    if (latency >= 0) begin
      bit [31:0] resp;
      check(latency <= bound, $sformatf("%s: dfi_phymstr_ack %0d cycles after the request, bound %0d", what, latency,
                                        bound));
      check_preparation(ack, ahead, what);
      read_reg(REG_PHYMSTR_RESP, resp);
      if (latency <= bound && bound < int'(resp[15:0]))
        check(!resp[31], $sformatf("%s: PHYMSTR_RESP reads 0x%08h, LATE set after an acknowledge in %0d cycles", what,
                                   resp, latency));
    end
    check(released >= 0, $sformatf("%s: STATUS.DBI_BUSY still 1 in cycle %0d, %0d cycles after the request dropped in %0d (bound %0d)",
                                   what, env.phy.cycle, env.phy.cycle - drop, drop, release_bound()));
    if (released < 0) begin
      hung = 1'b1;
      return;
    end
    check_switch_mrs(first_mrs, what);
  endtask

  virtual task body();
    bit hung = 1'b0;

    if (traffic) begin
      random_traffic(32, 4'hF, 0, 4096, 50);
      drain();
      stop_traffic = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        automatic int port = p;
        fork
          keep_busy(port, 10, port_base(port), 8192, 50, 1);
        join_none
      end
      for (int offset = TRAFFIC_FIRST; offset <= TRAFFIC_LAST && !hung; offset += TRAFFIC_STEP) begin
        env.wait_cycles(int'(rng.range(300, 900)));
        one_case(FROM_APB, offset, hung);
      end
      for (int offset = 0; offset <= EVENT_LAST && !hung; offset++) begin
        env.wait_cycles(int'(rng.range(300, 900)));
        one_case(FROM_PREA, offset, hung);
        if (hung) break;
        env.wait_cycles(int'(rng.range(300, 900)));
        one_case(FROM_MRS, offset, hung);
      end
      stop_traffic = 1'b1;
    end else begin
      // The CTRL write follows STATUS.INIT_DONE, so each case starts from a
      // core reset and a new initialization
      for (int n = 0; n <= IDLE_LAST + EVENT_LAST + 1 && !hung; n++) begin
        if (n != 0) begin
          next_timing_set();
          bring_up();
          if (!init_ok) break;
        end
        if (n <= IDLE_LAST) one_case(FROM_APB, n, hung);
        else one_case(FROM_MRS, n - IDLE_LAST - 1, hung);
        if (hung) break;

        // Data through the new enables
        random_traffic(24, 4'hF, port_base(int'(rng.below(PORTS))), 8192, 50);
        drain();
      end
    end
    if (hung) $display("sweep stopped after case %0d", cases_run - 1);
    $display("PHY master during DBI switch: %0d cases, request before the switch's PREA and MRS %0d, after its PREA %0d, between its MRS %0d, after them %0d, not raised %0d",
             cases_run, landed_drain, landed_close, landed_in_mrs, landed_after_mrs, not_raised);

    // Steps the sweep is there to reach
    if (!hung) begin
      check(landed_in_mrs != 0, "no PHY master request reached the pins between the switch's MR writes");
      if (traffic) check(landed_close != 0, "no PHY master request reached the pins after the switch's PREA");
    end
  endtask

endclass
