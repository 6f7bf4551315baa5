// ============================================================================
// tdmc_test_phase_length_write.sv : SCHED_PHASE and RANK_BATCH written under traffic
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Length of the run of CAS of one direction on the DRAM pins, which is the
// running phase seen a few cycles late
class tdmc_phase_run_watch extends tdmc_dram_observer;

  bit run_write;
  int run_length;
  int runs;
  int longest;

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    bit write;
    if (!(cmd.kind inside {DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA})) return;
    write = cmd.kind inside {DRAM_WR, DRAM_WRA};
    if (run_length != 0 && write == run_write) run_length++;
    else begin
      run_write  = write;
      run_length = 1;
      runs++;
    end
    if (run_length > longest) longest = run_length;
  endfunction

endclass

// SCHED_BATCH is written 40 times while four ports keep mixed traffic queued.
// About half of the writes wait for a long run of one direction and set
// SCHED_PHASE below the CAS that run has issued, so that the PHASE exit comes
// due in the cycle the new value arrives. The others take a value from the
// classes 0, 1, 2 to 8, 16 to 64 and 255. Every fourth write also changes
// RANK_BATCH, which moves the announced turn. A write lands in a running
// phase when that run is still going as the write completes, which about a
// third of the writes below a run do, so the writes go on past 40, up to 80,
// until five have landed.
class tdmc_test_phase_length_write extends tdmc_scenario;

  localparam int WRITES      = 40;
  localparam int WRITES_MAX  = 80;
  localparam int CUTS_MIN    = 5;
  localparam int GAP_MIN     = 30;
  localparam int GAP_MAX     = 300;
  localparam int LONG_RUN    = 6;
  localparam int RUN_WAIT    = 3000;
  localparam int OUTSTANDING = 8;

  tdmc_phase_run_watch watch;
  int                  class_count[5];
  int                  cuts;

  function new(tdmc_tb_env env);
    super.new(env);
    watch = new(env.dram);
  endfunction

  virtual function void configure();
    env.dram.random_fill = 1'b1;
    backpressure(90, 5);
  endfunction

  // Reads of a few hot rows per port give long read runs, and the writes keep
  // the other direction busy below WM_HIGH
  task port_traffic(int port);
    longint hot = addr_at(port % 2, port, 0, 96 + port, 0);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < OUTSTANDING) begin
        longint addr;
        int     kind = int'(rng.below(100));
        if (rng.percent(70)) addr = hot + (longint'(rng.below(2)) << 17) + (longint'(rng.below(32)) << 8);
        else addr = addr_at(int'(rng.below(2)), int'(rng.below(4)), int'(rng.below(4)),
                            int'(rng.below(1 << 16)), int'(rng.below(128)));
        if (kind < 65) void'(read(port, addr, int'(rng.range(1, 4)), 5, AXI_INCR, int'(rng.below(4))));
        else if (kind < 75) void'(partial_write(port, addr, int'(rng.below(4))));
        else void'(write(port, addr, 1, 5, AXI_INCR, int'(rng.below(4))));
      end else env.wait_cycles(1);
    end
  endtask

  function int class_value(int value_class);
    case (value_class)
      0:       return 0;
      1:       return 1;
      2:       return int'(rng.range(2, 8));
      3:       return int'(rng.range(16, 64));
      default: return 255;
    endcase
  endfunction

  function int rank_batch_value();
    int values[7] = '{0, 1, 4, 16, 25, 32, 255};
    return values[rng.below(7)];
  endfunction

  // Waits for a run of LONG_RUN CAS or more, at most RUN_WAIT cycles
  task wait_long_run(output bit found);
    longint start = env.cycle();
    while (watch.run_length < LONG_RUN && env.cycle() - start < longint'(RUN_WAIT)) env.wait_cycles(1);
    found = watch.run_length >= LONG_RUN;
  endtask

  virtual task body();
    env.set_watchdog(env.cycle() + 600000);

    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        port_traffic(port);
      join_none
    end
    env.wait_cycles(500);

    for (int n = 0; n < WRITES || (cuts < CUTS_MIN && n < WRITES_MAX); n++) begin
      bit    found = 1'b0;
      int    run   = 0;
      int    runs;
      string kind;

      // Value of this write
      if (rng.percent(50)) wait_long_run(found);
      if (found) begin
        run             = watch.run_length;
        runs            = watch.runs;
        cfg.sched_phase = int'(rng.range(1, run - 2));
        kind            = $sformatf("below a run of %0d", run);
      end else begin
        int value_class = int'(rng.below(5));
        cfg.sched_phase = class_value(value_class);
        class_count[value_class]++;
        kind = "random";
      end
      if (n % 4 == 3) cfg.rank_batch = rank_batch_value();

      $display("cycle %0d: SCHED_PHASE %0d RANK_BATCH %0d (%s)", env.cycle(), cfg.sched_phase, cfg.rank_batch,
               kind);
      write_reg(REG_SCHED_BATCH, {8'd0, 8'(cfg.sched_phase), 8'(cfg.guar_floor), 8'(cfg.rank_batch)});
      if (found && watch.runs == runs) cuts++;
      env.wait_cycles(int'(rng.range(GAP_MIN, GAP_MAX)));
    end

    stop_traffic = 1'b1;
    drain();
    $display("SCHED_PHASE classes written: 0 %0d, 1 %0d, 2-8 %0d, 16-64 %0d, 255 %0d, below a running phase %0d",
             class_count[0], class_count[1], class_count[2], class_count[3], class_count[4], cuts);
    $display("longest run of one direction: %0d CAS", watch.longest);
    check(cuts >= CUTS_MIN, $sformatf("only %0d writes lowered SCHED_PHASE below a running phase", cuts));
    check(class_count[0] != 0 && class_count[1] != 0 && class_count[4] != 0,
          "SCHED_PHASE 0, 1 and 255 were not all written");
  endtask

endclass
