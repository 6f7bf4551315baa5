// ============================================================================
// tdmc_test_row_policy_writes.sv : page policy and row fields written under traffic
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// CTRL.PAGE_POLICY and SCHED_ROW are written in turn with random values while
// four ports keep random traffic queued, so that PREs and auto-precharges are
// decided in the cycles around each write. Each port mixes lines of a few
// rows, which hit, with lines of random rows, which miss.
class tdmc_test_row_policy_writes extends tdmc_scenario;

  localparam int WRITES      = 40;
  localparam int GAP_MIN     = 30;
  localparam int GAP_MAX     = 300;
  localparam int OUTSTANDING = 8;

  int     policy_count[3];
  longint closes_before;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.dram.random_fill = 1'b1;
    backpressure(90, 5);
  endfunction

  // Fields of SCHED_ROW, often small so that the limits and PAGE_IDLE 0 come up
  function int field_value();
    return rng.percent(50) ? int'(rng.below(8)) : int'(rng.below(256));
  endfunction

  task port_traffic(int port);
    longint hot = addr_at(port % 2, port, 0, 64 + port, 0);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < OUTSTANDING) begin
        longint addr;
        int     kind = int'(rng.below(100));
        if (rng.percent(60)) addr = hot + (longint'(rng.below(4)) << 17) + (longint'(rng.below(32)) << 8);
        else addr = addr_at(int'(rng.below(2)), int'(rng.below(4)), int'(rng.below(4)),
                            int'(rng.below(1 << 16)), int'(rng.below(128)));
        if (kind < 55) void'(read(port, addr, 1, 5, AXI_INCR, int'(rng.below(4))));
        else if (kind < 70) void'(partial_write(port, addr, int'(rng.below(4))));
        else void'(write(port, addr, 1, 5, AXI_INCR, int'(rng.below(4))));
      end else env.wait_cycles(1);
    end
  endtask

  virtual task body();
    env.set_watchdog(env.cycle() + 400000);
    closes_before = env.dram.count(0, DRAM_RDA) + env.dram.count(0, DRAM_WRA) +
        env.dram.count(1, DRAM_RDA) + env.dram.count(1, DRAM_WRA);

    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        port_traffic(port);
      join_none
    end
    env.wait_cycles(500);

    for (int n = 0; n < WRITES; n++) begin
      if (n % 2 == 0) begin
        cfg.page_policy = int'(rng.below(3));
        policy_count[cfg.page_policy]++;
        fw.set_ctrl();
        $display("cycle %0d: CTRL.PAGE_POLICY %0d", env.cycle(), cfg.page_policy);
      end else begin
        cfg.row_idle  = field_value();
        cfg.row_run   = field_value();
        cfg.page_idle = field_value();
        write_reg(REG_SCHED_ROW, {8'd0, 8'(cfg.page_idle), 8'(cfg.row_run), 8'(cfg.row_idle)});
        $display("cycle %0d: SCHED_ROW ROW_IDLE %0d ROW_RUN %0d PAGE_IDLE %0d", env.cycle(), cfg.row_idle,
                 cfg.row_run, cfg.page_idle);
      end
      env.wait_cycles(int'(rng.range(GAP_MIN, GAP_MAX)));
    end

    stop_traffic = 1'b1;
    drain();
    $display("policies written: open %0d, closed %0d, adaptive %0d", policy_count[0], policy_count[1],
             policy_count[2]);
    $display("auto-precharges %0d, PRE %0d", env.dram.count(0, DRAM_RDA) + env.dram.count(0, DRAM_WRA) +
             env.dram.count(1, DRAM_RDA) + env.dram.count(1, DRAM_WRA) - closes_before,
             env.dram.count(0, DRAM_PRE) + env.dram.count(1, DRAM_PRE));
    check(policy_count[1] != 0 && policy_count[2] != 0, "the closed and adaptive policies were not both written");
  endtask

endclass
