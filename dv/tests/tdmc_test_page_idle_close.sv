// ============================================================================
// tdmc_test_page_idle_close.sv : idle page close and the three page policies
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// One rank with refresh and ZQ off, so that no PREA or owner of another row
// closes a watched bank. Every sample opens a row in a bank that is closed,
// and the commands of that bank are then judged from the DRAM trace.
//
// The specification gives the earliest idle close (PAGE_IDLE + 2 cycles after
// the row's last ACT or CAS) but no latest one. The test allows CLOSE_SLACK
// cycles beyond the earliest cycle that the idle rule and the row timing
// permit.
class tdmc_test_page_idle_close extends tdmc_scenario;

  localparam longint CLOSE_SLACK  = 4;
  localparam int     SAMPLES      = 4;
  localparam int     CHAIN        = 5;
  localparam int     ADMIT_MARGIN = 8;
  localparam int     OPEN_WATCH   = 1200;
  localparam longint LIMIT        = 4000;

  localparam int POLICY_OPEN     = 0;
  localparam int POLICY_CLOSED   = 1;
  localparam int POLICY_ADAPTIVE = 2;

  tdmc_bank_trace trace;
  int             next_bank;

  function new(tdmc_tb_env env);
    super.new(env);
    trace = new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
    cfg.two_ranks = 1'b0;
    cfg.ref_en    = 1'b0;
    cfg.zq_en     = 1'b0;
  endfunction

  virtual task body();
    env.set_watchdog(env.cycle() + 400000);

    // Adaptive policy at two idle times
    for (int n = 0; n < 2; n++) begin
      int page_idle = n == 0 ? 32 : 64;
      set_policy(POLICY_ADAPTIVE, page_idle);
      for (int s = 0; s < SAMPLES; s++) idle_close(page_idle);
      hit_chain(page_idle);
      hit_chain(page_idle);
      merge_hold(page_idle);
    end

    // An idle time shorter than the merge read
    set_policy(POLICY_ADAPTIVE, 4);
    idle_close(4);
    merge_hold(4);
    merge_hold(4);

    // PAGE_IDLE 0
    set_policy(POLICY_ADAPTIVE, 0);
    for (int s = 0; s < SAMPLES; s++) single_access(1'b0, 1'b1);
    merge_hold(0);

    set_policy(POLICY_CLOSED, 32);
    for (int s = 0; s < SAMPLES; s++) single_access(s % 2 == 1, 1'b1);

    // The open policy goes last, because its rows stay open
    set_policy(POLICY_OPEN, 32);
    for (int s = 0; s < SAMPLES; s++) single_access(s % 2 == 1, 1'b0);
  endtask

  // ==========================================================================
  // Setup
  // ==========================================================================
  // The register writes take effect for requests admitted after them, so
  // every bank is closed and the queue empty before the next sample
  task set_policy(int policy, int page_idle);
    wait_all_closed();
    cfg.page_policy = policy;
    cfg.page_idle   = page_idle;
    write_reg(REG_CTRL, fw.ctrl_value());
    write_reg(REG_SCHED_ROW, {8'd0, 8'(cfg.page_idle), 8'(cfg.row_run), 8'(cfg.row_idle)});
    env.wait_cycles(50);
    $display("page policy %0d, PAGE_IDLE %0d", policy, page_idle);
  endtask

  task wait_all_closed();
    longint start = env.cycle();
    while (!trace.all_closed() && env.cycle() - start < LIMIT) env.wait_cycles(1);
    check(trace.all_closed(), $sformatf("a row is still open %0d cycles after the last sample", LIMIT));
  endtask

  task wait_closed(int bg, int ba, longint limit);
    longint start = env.cycle();
    while (trace.bank_open(bg, ba) && env.cycle() - start < limit) env.wait_cycles(1);
  endtask

  task wait_cas(int bg, int ba, int first, int count, longint limit);
    longint start = env.cycle();
    while (trace.cas_count(bg, ba, first) < count && env.cycle() - start < limit) env.wait_cycles(1);
  endtask

  // A closed bank of rank 0, in turn over the sixteen
  function void pick_bank(output int bg, output int ba);
    for (int n = 0; n < 16; n++) begin
      bg        = next_bank % 4;
      ba        = (next_bank / 4) % 4;
      next_bank = (next_bank + 1) % 16;
      if (!trace.bank_open(bg, ba)) return;
    end
  endfunction

  function int pick_row();
    return int'(rng.below(1 << 16));
  endfunction

  // Earliest PRE after an ACT at cycle act and a CAS at cycle cas
  function longint row_timing_bound(longint act, longint cas, bit write);
    tdmc_ddr4_timing t    = cfg.timing;
    longint          last = act + longint'(ceil4(t.t_ras));
    longint          done = cas + longint'(ceil4(write ? t.al + t.cwl + 4 + t.t_wr : t.al + t.t_rtp));
    return last > done ? last : done;
  endfunction

  function string describe(tdmc_bank_event_t found[$]);
    string text = "";
    foreach (found[n])
      text = {text, $sformatf(" %s@%0d", found[n].kind.name(), found[n].cycle)};
    return text;
  endfunction

  // ==========================================================================
  // Samples
  // ==========================================================================
  // One read of a closed bank with no other work: the row stays open for
  // exactly PAGE_IDLE + 2 cycles after its CAS and then closes with a PRE
  task idle_close(int page_idle);
    int               bg;
    int               ba;
    int               first = trace.events.size();
    tdmc_axi_txn      txn;
    tdmc_bank_event_t found[$];
    longint           earliest;
    longint           latest;

    pick_bank(bg, ba);
    txn = read(0, addr_at(0, bg, ba, pick_row(), int'(rng.below(128))));
    wait_txn(txn);
    wait_closed(bg, ba, longint'(page_idle) + 200);
    trace.bank_events(bg, ba, first, found);
    if (found.size() != 3 || found[0].kind != DRAM_ACT || found[1].kind != DRAM_RD ||
        found[2].kind != DRAM_PRE) begin
      fail($sformatf("PAGE_IDLE %0d, bank %0d.%0d: expected ACT, RD and an idle PRE, saw%s", page_idle, bg, ba,
                     describe(found)));
      return;
    end
    earliest = found[1].cycle + longint'(page_idle) + 2;
    latest   = row_timing_bound(found[0].cycle, found[1].cycle, 1'b0);
    if (earliest > latest) latest = earliest;
    latest += CLOSE_SLACK;
    $display("PAGE_IDLE %0d, bank %0d.%0d: PRE %0d cycles after the CAS, allowed %0d to %0d", page_idle, bg, ba,
             found[2].cycle - found[1].cycle, earliest - found[1].cycle, latest - found[1].cycle);
    check(found[2].cycle >= earliest,
          $sformatf("PAGE_IDLE %0d, bank %0d.%0d: idle PRE %0d cycles after the CAS, earliest allowed %0d",
                    page_idle, bg, ba, found[2].cycle - found[1].cycle, earliest - found[1].cycle));
    check(found[2].cycle <= latest,
          $sformatf("PAGE_IDLE %0d, bank %0d.%0d: idle PRE %0d cycles after the CAS, latest allowed %0d",
                    page_idle, bg, ba, found[2].cycle - found[1].cycle, latest - found[1].cycle));
  endtask

  // Reads of one row, each issued a quarter of PAGE_IDLE after the CAS of
  // the one before, so that each is queued before the timer runs out. The
  // row must serve all of them after one ACT, and close PAGE_IDLE + 2 cycles
  // after the last CAS, not after the first.
  task hit_chain(int page_idle);
    int               bg;
    int               ba;
    int               row   = pick_row();
    int               first = trace.events.size();
    tdmc_axi_txn      txn    [CHAIN];
    tdmc_bank_event_t found  [$];
    tdmc_bank_event_t cas    [$];
    int               acts   = 0;
    int               closes = 0;
    longint           earliest;

    pick_bank(bg, ba);
    for (int n = 0; n < CHAIN; n++) begin
      if (n != 0) begin
        wait_cas(bg, ba, first, n, 400);
        env.wait_cycles(page_idle / 4);
      end
      txn[n] = read(n % 2, addr_at(0, bg, ba, row, n));
    end
    foreach (txn[n]) wait_txn(txn[n]);
    wait_cas(bg, ba, first, CHAIN, 400);
    wait_closed(bg, ba, longint'(page_idle) + 200);
    trace.bank_events(bg, ba, first, found);
    foreach (found[n]) begin
      if (tdmc_bank_trace::is_cas(found[n].kind)) cas.push_back(found[n]);
      else if (found[n].kind == DRAM_ACT) acts++;
      if (tdmc_bank_trace::closes(found[n].kind)) closes++;
    end
    if (cas.size() != CHAIN) begin
      fail($sformatf("PAGE_IDLE %0d, bank %0d.%0d: %0d CAS for %0d reads, saw%s", page_idle, bg, ba, cas.size(),
                     CHAIN, describe(found)));
      return;
    end

    // Each read reached its port well before the timer of the CAS ahead ran out
    for (int n = 1; n < CHAIN; n++)
      check(txn[n].t_addr_done <= cas[n-1].seen + longint'(page_idle) - longint'(ADMIT_MARGIN),
            $sformatf("PAGE_IDLE %0d: read %0d accepted %0d cycles after the CAS before it, too late for the check",
                      page_idle, n, txn[n].t_addr_done - cas[n-1].seen));
    check(acts == 1 && closes == 1 && found[found.size()-1].kind == DRAM_PRE,
          $sformatf("PAGE_IDLE %0d, bank %0d.%0d: hits queued before the timer ran out were not all served by one ACT, saw%s",
                    page_idle, bg, ba, describe(found)));
    earliest = cas[CHAIN-1].cycle + longint'(page_idle) + 2;
    $display("PAGE_IDLE %0d, bank %0d.%0d: chain of %0d hits over %0d cycles, close %0d cycles after the last CAS",
             page_idle, bg, ba, CHAIN, cas[CHAIN-1].cycle - cas[0].cycle,
             found[found.size()-1].cycle - cas[CHAIN-1].cycle);
    check(found[found.size()-1].cycle >= earliest,
          $sformatf("PAGE_IDLE %0d, bank %0d.%0d: row closed %0d cycles after its last CAS, earliest allowed %0d",
                    page_idle, bg, ba, found[found.size()-1].cycle - cas[CHAIN-1].cycle, page_idle + 2));
    check(found[found.size()-1].cycle <= earliest + CLOSE_SLACK,
          $sformatf("PAGE_IDLE %0d, bank %0d.%0d: row closed %0d cycles after its last CAS, latest allowed %0d",
                    page_idle, bg, ba, found[found.size()-1].cycle - cas[CHAIN-1].cycle, longint'(page_idle) + 2 + CLOSE_SLACK));
  endtask

  // A partial write stays queued, and hits its row, from its merge read to
  // its write CAS. Its row must not close in between, under any idle time.
  // After the write CAS the row has served two CAS and is protected for
  // ROW_IDLE cycles, so it closes with a PRE, never an auto-precharge.
  task merge_hold(int page_idle);
    int               bg;
    int               ba;
    int               first = trace.events.size();
    int               hold  = page_idle > cfg.row_idle ? page_idle : cfg.row_idle;
    tdmc_axi_txn      txn;
    tdmc_bank_event_t found[$];
    longint           latest;

    pick_bank(bg, ba);
    txn = partial_write(0, addr_at(0, bg, ba, pick_row(), int'(rng.below(128))));
    wait_txn(txn);
    wait_cas(bg, ba, first, 2, 400);
    wait_closed(bg, ba, longint'(hold) + 200);
    trace.bank_events(bg, ba, first, found);
    if (found.size() < 3 || found[0].kind != DRAM_ACT || found[1].kind != DRAM_RD ||
        !(found[2].kind inside {DRAM_WR, DRAM_WRA})) begin
      fail($sformatf("PAGE_IDLE %0d, bank %0d.%0d: merge read and write of a partial write not on one open row, saw%s",
                     page_idle, bg, ba, describe(found)));
      return;
    end
    if (found.size() != 4 || found[2].kind != DRAM_WR || found[3].kind != DRAM_PRE) begin
      fail($sformatf("PAGE_IDLE %0d, bank %0d.%0d: the write CAS of a partial write closed its protected row, saw%s",
                     page_idle, bg, ba, describe(found)));
      return;
    end
    $display("PAGE_IDLE %0d, bank %0d.%0d: merge read to write %0d cycles, close %0d cycles after the write",
             page_idle, bg, ba, found[2].cycle - found[1].cycle, found[3].cycle - found[2].cycle);
    check(found[3].cycle >= found[2].cycle + longint'(page_idle) + 2,
          $sformatf("PAGE_IDLE %0d, bank %0d.%0d: row closed %0d cycles after the write CAS", page_idle, bg, ba,
                    found[3].cycle - found[2].cycle));
    latest = row_timing_bound(found[0].cycle, found[2].cycle, 1'b1);
    if (found[2].cycle + longint'(hold) + 2 > latest) latest = found[2].cycle + longint'(hold) + 2;
    check(found[3].cycle <= latest + CLOSE_SLACK,
          $sformatf("PAGE_IDLE %0d, bank %0d.%0d: row closed %0d cycles after the write CAS, latest allowed %0d",
                    page_idle, bg, ba, found[3].cycle - found[2].cycle, latest + CLOSE_SLACK - found[2].cycle));
  endtask

  // One read or full write of a closed bank. With auto_close the CAS must
  // carry the auto-precharge (closed policy, or adaptive at PAGE_IDLE 0),
  // otherwise the row must stay open for OPEN_WATCH cycles (open policy).
  task single_access(bit write_line, bit auto_close);
    int               bg;
    int               ba;
    int               first = trace.events.size();
    tdmc_axi_txn      txn;
    tdmc_bank_event_t found[$];
    tdmc_dram_cmd_e   expected;
    string            what = $sformatf("policy %0d, PAGE_IDLE %0d", cfg.page_policy, cfg.page_idle);

    pick_bank(bg, ba);
    if (write_line) txn = write(1, addr_at(0, bg, ba, pick_row(), int'(rng.below(128))));
    else txn = read(1, addr_at(0, bg, ba, pick_row(), int'(rng.below(128))));
    wait_txn(txn);
    wait_cas(bg, ba, first, 1, 400);
    env.wait_cycles(auto_close ? 200 : OPEN_WATCH);
    trace.bank_events(bg, ba, first, found);
    if (auto_close) expected = write_line ? DRAM_WRA : DRAM_RDA;
    else expected = write_line ? DRAM_WR : DRAM_RD;
    check(found.size() == 2 && found[0].kind == DRAM_ACT && found[1].kind == expected,
          $sformatf("%s, bank %0d.%0d: expected ACT and %s, saw%s", what, bg, ba, expected.name(),
                    describe(found)));
  endtask

endclass
