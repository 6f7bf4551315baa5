// ============================================================================
// tdmc_test_row_run_hand_over.sv : row runs of two streams sharing one bank
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// One rank with refresh and ZQ off and reads only, so the current batch is
// always the reads of rank 0 and every entry is of class 0 and never urgent.
//
// A row change is decided from the state two cycles before the PRE, so up to
// two CAS picked before the count reached ROW_RUN can follow it. A run of a
// stream whose bank is wanted by the other stream therefore holds at most
// ROW_RUN + 2 CAS. A run closed before ROW_RUN CAS must have had no CAS for
// ROW_IDLE + 2 cycles. The specification gives no latest cycle for the PRE
// once protection lapses, and the test allows CLOSE_SLACK cycles.
class tdmc_test_row_run_hand_over extends tdmc_scenario;

  localparam longint CLOSE_SLACK = 4;
  localparam int     RUN_EXTRA   = 2;
  localparam int     OUTSTANDING = 16;
  localparam int     LINES       = 320;
  localparam int     LAPSE_READS = 12;
  localparam longint LIMIT       = 20000;

  tdmc_bank_trace trace;
  int             next_bank;
  longint         issue_end[2];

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
    env.set_watchdog(env.cycle() + 600000);

    // Hand-over at the recommended ROW_RUN and at a short one
    set_row_fields(16, 32, 32);
    streams();
    set_row_fields(16, 8, 32);
    streams();

    // Lapse of protection after ROW_IDLE cycles without a CAS
    set_row_fields(16, 32, 32);
    for (int n = 0; n < 3; n++) lapse();
    set_row_fields(8, 32, 32);
    for (int n = 0; n < 3; n++) lapse();
    set_row_fields(0, 32, 32);
    for (int n = 0; n < 3; n++) lapse();
  endtask

  // ==========================================================================
  // Setup
  // ==========================================================================
  task set_row_fields(int row_idle, int row_run, int page_idle);
    longint start = env.cycle();
    drain();
    while (!trace.all_closed() && env.cycle() - start < LIMIT) env.wait_cycles(1);
    check(trace.all_closed(), "a row is still open after the queue drained");
    cfg.row_idle  = row_idle;
    cfg.row_run   = row_run;
    cfg.page_idle = page_idle;
    write_reg(REG_SCHED_ROW, {8'd0, 8'(cfg.page_idle), 8'(cfg.row_run), 8'(cfg.row_idle)});
    env.wait_cycles(50);
    $display("ROW_IDLE %0d, ROW_RUN %0d, PAGE_IDLE %0d", row_idle, row_run, page_idle);
  endtask

  function void pick_bank(output int bg, output int ba);
    for (int n = 0; n < 16; n++) begin
      bg        = next_bank % 4;
      ba        = (next_bank / 4) % 4;
      next_bank = (next_bank + 1) % 16;
      if (!trace.bank_open(bg, ba)) return;
    end
  endfunction

  function string describe(tdmc_bank_event_t found[$]);
    string text = "";
    foreach (found[n])
      text = {text, $sformatf(" %s@%0d", found[n].kind.name(), found[n].cycle)};
    return text;
  endfunction

  // ==========================================================================
  // Two streams
  // ==========================================================================
  // Reads of consecutive lines of one row, with OUTSTANDING kept in flight
  task stream(int port, int bg, int ba, int row, int delay);
    env.wait_cycles(delay);
    for (int n = 0; n < LINES; n++) begin
      while (env.axi[port].outstanding() >= OUTSTANDING) env.wait_cycles(1);
      void'(read(port, addr_at(0, bg, ba, row, n % 128), 1, 5, AXI_INCR, int'(rng.below(4))));
    end
    issue_end[port] = env.cycle();
  endtask

  // Ports 0 and 1 stream rows A and B of one bank. A run is the CAS of one
  // row from its ACT to its close. The runs judged start after both streams
  // have issued their first read and close before either has issued its
  // last, so the other row always has entries queued. Any run fails as soon
  // as it serves its CAS number ROW_RUN + 3 in that time, whether or not it
  // ever closes.
  task streams();
    int               bg;
    int               ba;
    int               row_a = int'(rng.below(1 << 16));
    int               row_b = row_a + 1 + int'(rng.below(1000));
    int               first = trace.events.size();
    longint           start;
    longint           finish;
    tdmc_bank_event_t found[$];
    int               runs      = 0;
    int               judged    = 0;
    int               longest   = 0;
    int               count     = 0;
    int               row       = -1;
    longint           act_cycle = 0;
    longint           last_cas  = 0;

    pick_bank(bg, ba);
    issue_end = '{-1, -1};
    start     = env.cycle();
    fork
      stream(0, bg, ba, row_a, 0);
      stream(1, bg, ba, row_b, 2);
    join
    finish = issue_end[0] < issue_end[1] ? issue_end[0] : issue_end[1];
    drain();
    trace.bank_events(bg, ba, first, found);

    foreach (found[n]) begin
      tdmc_bank_event_t item = found[n];
      if (item.kind == DRAM_ACT) begin
        row       = item.row;
        count     = 0;
        act_cycle = item.seen;
      end else if (tdmc_bank_trace::is_cas(item.kind)) begin
        count++;
        last_cas = item.cycle;
        if (count == cfg.row_run + RUN_EXTRA + 1 && item.seen > start + 20 && item.seen < finish)
          fail($sformatf("ROW_RUN %0d: row 0x%0h of bank %0d.%0d served more than %0d CAS while the other row waited",
                         cfg.row_run, row, bg, ba, cfg.row_run + RUN_EXTRA));
      end
      if (tdmc_bank_trace::closes(item.kind) && row >= 0) begin
        runs++;
        if (count > longest) longest = count;
        if (act_cycle > start + 20 && item.seen < finish) begin
          judged++;
          check(count >= cfg.row_run || count < 2 || item.cycle >= last_cas + longint'(cfg.row_idle) + 2,
                $sformatf("ROW_RUN %0d: row 0x%0h of bank %0d.%0d closed after %0d CAS, %0d cycles after its last CAS, inside its protected run",
                          cfg.row_run, row, bg, ba, count, item.cycle - last_cas));
        end
        row = -1;
      end
    end
    $display("ROW_RUN %0d, bank %0d.%0d: %0d runs, %0d judged, longest %0d CAS", cfg.row_run, bg, ba, runs, judged,
             longest);
    check(judged >= (2 * LINES - 4 * OUTSTANDING) / (cfg.row_run + RUN_EXTRA) / 2,
          $sformatf("ROW_RUN %0d: only %0d runs of the two streams were judged", cfg.row_run, judged));
  endtask

  // ==========================================================================
  // Lapse of protection
  // ==========================================================================
  // Port 0 reads LAPSE_READS lines of row A and stops. Port 1 reads row B of
  // the same bank once A has served two CAS, so B waits in the queue while A
  // runs. Row A keeps the bank for all of its reads, and closes ROW_IDLE + 2
  // cycles after its last CAS. At ROW_IDLE 0 no row is protected and A closes
  // as soon as its hits are served.
  task lapse();
    int               bg;
    int               ba;
    int               row_a = int'(rng.below(1 << 16));
    int               row_b = row_a + 1 + int'(rng.below(1000));
    int               first = trace.events.size();
    tdmc_axi_txn      read_b;
    tdmc_bank_event_t found[$];
    int               count_a   = 0;
    longint           last_a    = -1;
    longint           last_seen = -1;
    longint           closed    = -1;
    longint           earliest;
    longint           wait_start;

    pick_bank(bg, ba);
    for (int n = 0; n < LAPSE_READS; n++)
      void'(read(0, addr_at(0, bg, ba, row_a, n), 1, 5, AXI_INCR, 0));
    wait_start = env.cycle();
    while (trace.cas_count(bg, ba, first) < 2 && env.cycle() - wait_start < 400) env.wait_cycles(1);
    read_b = read(1, addr_at(0, bg, ba, row_b, 0), 1, 5, AXI_INCR, 0);
    wait_txn(read_b);
    drain();
    trace.bank_events(bg, ba, first, found);

    foreach (found[n]) begin
      if (closed < 0 && tdmc_bank_trace::is_cas(found[n].kind) && found[n].row == row_a) begin
        count_a++;
        last_a    = found[n].cycle;
        last_seen = found[n].seen;
      end
      if (closed < 0 && tdmc_bank_trace::closes(found[n].kind)) closed = found[n].cycle;
    end
    if (count_a != LAPSE_READS || closed < 0) begin
      fail($sformatf("ROW_IDLE %0d, bank %0d.%0d: row A served %0d of its %0d reads before it closed, saw%s",
                     cfg.row_idle, bg, ba, count_a, LAPSE_READS, describe(found)));
      return;
    end
    check(read_b.t_addr_done < last_seen,
          $sformatf("ROW_IDLE %0d: the read of row B was accepted after row A's last CAS", cfg.row_idle));
    $display("ROW_IDLE %0d, bank %0d.%0d: row A closed %0d cycles after its last CAS", cfg.row_idle, bg, ba,
             closed - last_a);
    earliest = last_a + (cfg.row_idle != 0 ? longint'(cfg.row_idle) + 2 : 0);
    check(closed >= earliest,
          $sformatf("ROW_IDLE %0d, bank %0d.%0d: row A closed %0d cycles after its last CAS, inside its protected run",
                    cfg.row_idle, bg, ba, closed - last_a));
    check(closed <= last_a + longint'(cfg.row_idle) + 2 + CLOSE_SLACK,
          $sformatf("ROW_IDLE %0d, bank %0d.%0d: row A closed %0d cycles after its last CAS with row B waiting, latest allowed %0d",
                    cfg.row_idle, bg, ba, closed - last_a, longint'(cfg.row_idle) + 2 + CLOSE_SLACK));
  endtask

endclass
