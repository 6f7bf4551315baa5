// ============================================================================
// tdmc_test_dr29_press_hand_over.sv : top-class read against an inheriting write of its bank
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// First ACT and column commands of one bank of rank 0, and its REFs
class tdmc_bank_watch extends tdmc_dram_observer;

  tdmc_tb_env env;
  int         bg;
  int         ba;
  int         read_row;
  int         read_col;
  int         write_row;
  int         write_col;
  bit         armed;
  longint     read_act;
  longint     read_cas;
  longint     write_cas;
  longint     line_read_cas;
  int         refs;

  function new(tdmc_tb_env test_env);
    super.new();
    env = test_env;
    env.dram.observers.push_back(this);
  endfunction

  function void watch(int watch_bg, int watch_ba, int row_t, int col_t, int row_a, int col_a);
    bg            = watch_bg;
    ba            = watch_ba;
    read_row      = row_t;
    read_col      = col_t * 8;
    write_row     = row_a;
    write_col     = col_a * 8;
    read_act      = -1;
    read_cas      = -1;
    write_cas     = -1;
    line_read_cas = -1;
    refs          = 0;
    armed         = 1'b1;
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (cmd.rank != 0) return;
    if (cmd.kind == DRAM_REF && armed) refs++;
    if (!armed || cmd.bg != bg || cmd.ba != ba) return;
    case (cmd.kind)
      DRAM_ACT: if (cmd.row == read_row && read_act < 0) read_act = env.cycle();
      DRAM_RD, DRAM_RDA: begin
        if (cmd.row == read_row && cmd.col == read_col && read_cas < 0) read_cas = env.cycle();
        if (cmd.row == write_row && cmd.col == write_col && line_read_cas < 0) line_read_cas = env.cycle();
      end
      DRAM_WR, DRAM_WRA:
        if (cmd.row == write_row && cmd.col == write_col && write_cas < 0) write_cas = env.cycle();
      default: ;
    endcase
  endfunction

endclass

// A top-class read T of port 0 opens bank k of rank 0. Port 1 writes line L
// of another row of bank k (write A), and port 3 reads L at top class, so A
// inherits class 3 while T holds the bank. Port 2 keeps rank 0 busy with
// mostly writes in the other bank groups, so write batches of rank 0 are
// often current, and with POSTPONE_MAX 1 every refresh tick forces a REF of
// rank 0. The samples move T across the tick and issue A with T, one cycle
// after it or after T's ACT, and R two cycles after A's last W beat. Two of
// the three orders first wait for a write batch of rank 0 to start.
//
// Bound for the read of port 3 (AR handshake to last R beat) and for A (AW
// handshake to its write CAS at the pins), in cycles:
//
//   2 x U + ceil(tRFC/4) + ceil(C/4) + ceil(tRCD/4) + ceil((CWL + 4 + tWTR_L)/4)
//
// U is port 3's unloaded top-class mean with refresh off, and 2 x U + tRFC is
// the latency-class bound of the specification for a read that pays one
// forced refresh. Behind A the read also pays what an unloaded read never
// does: T's row is kept until it closes, at most C = max(tRAS, AL + CWL + 4 +
// tWR) + tRP after T's ACT, A's row is then opened (tRCD), and the read CAS
// follows A's write CAS after the write-to-read turnaround of one rank.
// At 8 Gb with U near 30 this is about 233 cycles.
class tdmc_test_dr29_press_hand_over extends tdmc_scenario;

  // QoS 15 maps to class 3 under the reset QOS_MAP
  localparam bit [3:0] TOP_QOS      = 4'hF;
  localparam int       UNLOADED     = 40;
  localparam int       ORDERS       = 3;
  localparam int       OFFSET_COUNT = 8;
  localparam int       SAMPLES      = ORDERS * OFFSET_COUNT;
  localparam longint   HANG_LIMIT   = 20000;

  // Cycles from the refresh tick at which T is issued
  localparam int OFFSETS[OFFSET_COUNT] = '{-40, -24, -16, -8, -4, 0, 4, 12};

  tdmc_refresh_monitor refresh;
  tdmc_bank_watch      bank;
  real                 bounds  [2];
  longint              worst_read [2];
  longint              worst_write[2];
  int                  reached [2];
  int                  behind  [2];

  function new(tdmc_tb_env env);
    super.new(env);
    refresh = new(env.dram);
    bank    = new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
    cfg.postpone_max = 1;
  endfunction

  virtual task run();
    configure();
    press(1'b0);
    next_timing_set();
    press(1'b1);
    $display("dr29_press_hand_over: worst read of port 3 8 Gb %0d cycles (bound %0.1f), 16 Gb %0d (bound %0.1f)",
             worst_read[0], bounds[0], worst_read[1], bounds[1]);
    $display("dr29_press_hand_over: worst write CAS of port 1 8 Gb %0d cycles, 16 Gb %0d", worst_write[0],
             worst_write[1]);
    finish_checks();
  endtask

  virtual task body();
  endtask

  // Random lines of rank 0 outside bank group 0, 70% writes
  task background();
    while (!stop_traffic) begin
      if (env.axi[2].outstanding() < 8) begin
        longint addr = addr_at(0, int'(rng.range(1, 3)), int'(rng.below(4)), int'(rng.below(1 << 17)),
                               int'(rng.below(128)));
        if (rng.percent(30)) void'(read(2, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
        else void'(write(2, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
      end
      env.wait_cycles(int'(rng.range(2, 6)));
    end
  endtask

  function longint next_tick(longint cycle);
    longint first = refresh.origin[0] + refresh.period - 1;
    if (cycle < first) return first;
    return first + ((cycle - first) / refresh.period + 1) * refresh.period;
  endfunction

  function real chain_bound(real unloaded);
    tdmc_ddr4_timing t = cfg.timing;
    return latency_bound(unloaded) + real'(ceil4(close_nck()) + ceil4(t.t_rcd) + ceil4(t.cwl + 4 + t.t_wtr_l));
  endfunction

  task wait_act(longint limit);
    longint start = env.cycle();
    while (bank.read_act < 0 && env.cycle() - start < limit) env.wait_cycles(1);
  endtask

  // Current batch from the scheduler monitor
  function bit write_batch_rank0();
    return env.sched.have_state && env.sched.last_write && !env.sched.last_rank;
  endfunction

  task wait_write_batch(longint limit);
    longint start = env.cycle();
    while (!write_batch_rank0() && env.cycle() - start < limit) env.wait_cycles(1);
  endtask

  task wait_write_data(tdmc_axi_txn txn, longint limit);
    longint start = env.cycle();
    while ((txn.t_addr_done < 0 || txn.t_w_done < 0) && env.cycle() - start < limit) env.wait_cycles(1);
  endtask

  task press(bit gb16);
    bit     done;
    string  label = gb16 ? "16 Gb" : "8 Gb";
    real    unloaded;
    longint period;

    // Unloaded mean, refresh off
    cfg.ref_en = 1'b0;
    bring_up_ddr4_3200(gb16, done);
    if (!done) return;
    unloaded_mean(3, TOP_QOS, UNLOADED, unloaded);
    bounds[gb16] = chain_bound(unloaded);
    enable_refresh();
    refresh.start(longint'(env.phy.init_complete_cycle), cfg.timing.t_refi);
    period = longint'(cfg.timing.t_refi) / 4;
    $display("dr29 %s: unloaded mean %0.1f cycles, bound %0.1f", label, unloaded, bounds[gb16]);

    // A hang ends the run well before the runner's time-out
    env.set_watchdog(env.cycle() + (longint'(SAMPLES) + 4) * (period + 400) + 2 * HANG_LIMIT + 100000);

    stop_traffic = 1'b0;
    fork
      background();
    join_none
    env.wait_cycles(int'(2 * period));

    worst_read[gb16]  = 0;
    worst_write[gb16] = 0;
    reached[gb16]     = 0;
    behind[gb16]      = 0;
    for (int n = 0; n < SAMPLES; n++) begin
      int          order  = n % ORDERS;
      int          ba     = n % 4;
      int          row_t  = int'(rng.below(1 << 16));
      int          row_a  = row_t + 1 + int'(rng.below(1000));
      int          col_t  = int'(rng.below(128));
      int          col_a  = int'(rng.below(128));
      longint      line_l = addr_at(0, 0, ba, row_a, col_a);
      longint      tick   = next_tick(longint'(env.phy.cycle) + 200);
      longint      issue  = tick + longint'(OFFSETS[n / ORDERS]);
      tdmc_axi_txn read_t;
      tdmc_axi_txn write_a;
      tdmc_axi_txn read_r;
      bit          hazard = 1'b0;
      bit          chained;
      longint      start;
      longint      read_latency_r;
      longint      write_latency_a;

      while (longint'(env.phy.cycle) < issue) env.wait_cycles(1);
      bank.watch(0, ba, row_t, col_t, row_a, col_a);

      // T first, so that it owns bank k
      case (order)
        0: begin
          wait_write_batch(200);
          read_t = read_line_qos(0, addr_at(0, 0, ba, row_t, col_t), TOP_QOS);
          env.wait_cycles(1);
          write_a = write(1, line_l, 1);
        end
        1: begin
          wait_write_batch(200);
          read_t  = read_line_qos(0, addr_at(0, 0, ba, row_t, col_t), TOP_QOS);
          write_a = write(1, line_l, 1);
        end
        default: begin
          read_t = read_line_qos(0, addr_at(0, 0, ba, row_t, col_t), TOP_QOS);
          wait_act(200);
          write_a = write(1, line_l, 1);
        end
      endcase
      wait_write_data(write_a, 200);
      env.wait_cycles(2);
      read_r = read_line_qos(3, line_l, TOP_QOS);

      // State of the review case: T's row open without its CAS, A not yet
      // written, R accepted and a write batch of rank 0 current
      start = env.cycle();
      while (!(read_t.done && read_r.done && bank.write_cas >= 0) && env.cycle() - start < HANG_LIMIT) begin
        if (bank.read_act >= 0 && bank.read_cas < 0 && bank.write_cas < 0 && read_r.t_addr_done >= 0 &&
            write_batch_rank0())
          hazard = 1'b1;
        env.wait_cycles(1);
      end
      chained = bank.write_cas >= 0 && bank.line_read_cas > bank.write_cas;
      if (chained) behind[gb16]++;
      if (hazard && chained) reached[gb16]++;
      check(read_t.done, $sformatf("%s sample %0d: top-class read T of port 0 not complete after %0d cycles",
                                   label, n, HANG_LIMIT));
      check(read_r.done, $sformatf("%s sample %0d: read of port 3 not complete after %0d cycles", label, n,
                                   HANG_LIMIT));
      check(bank.write_cas >= 0, $sformatf("%s sample %0d: write A of port 1 not issued after %0d cycles",
                                           label, n, HANG_LIMIT));
      if (!read_t.done || !read_r.done || bank.write_cas < 0) break;

      read_latency_r  = read_latency(read_r);
      write_latency_a = bank.write_cas - write_a.t_addr_done;
      $display("dr29 %s sample %0d: order %0d, tick %0d, ACT of T %0d, CAS of T %0d, write A %0d, AR of R %0d, read R %0d cycles, REFs %0d, R behind A %0d, review state %0d",
               label, n, order, OFFSETS[n / ORDERS], bank.read_act - start, bank.read_cas - start,
               write_latency_a, read_r.t_addr_done - read_r.t_addr_valid, read_latency_r, bank.refs, chained, hazard && chained);
      if (read_latency_r > worst_read[gb16]) worst_read[gb16] = read_latency_r;
      if (write_latency_a > worst_write[gb16]) worst_write[gb16] = write_latency_a;
      check(real'(read_latency_r) <= bounds[gb16],
            $sformatf("%s sample %0d: read of port 3 took %0d cycles, bound %0.1f", label, n, read_latency_r,
                      bounds[gb16]));
      check(real'(write_latency_a) <= bounds[gb16],
            $sformatf("%s sample %0d: write A of port 1 reached the DRAM %0d cycles after its AW, bound %0.1f",
                      label, n, write_latency_a, bounds[gb16]));
    end
    bank.armed   = 1'b0;
    stop_traffic = 1'b1;
    drain();

    $display("dr29 %s: worst read %0d, worst write %0d cycles, bound %0.1f, R behind A in %0d and review state in %0d of %0d samples",
             label, worst_read[gb16], worst_write[gb16], bounds[gb16], behind[gb16], reached[gb16], SAMPLES);
    check(reached[gb16] != 0, $sformatf("%s: no sample had a write batch of rank 0 while T held its bank and R waited behind A",
                                        label));
    check(env.dram.count(0, DRAM_REF) != 0, $sformatf("%s: rank 0 was never refreshed", label));
    env.wait_cycles(4000);
  endtask

endclass
