// ============================================================================
// tdmc_test_witness_rate_limit.sv : eight-line writes queued behind RATE_MAX 1 and BURST 1
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_witness_rate_limit extends tdmc_scenario;

  localparam int WRITE_LINES = 8;

  int     run_cycles = 40000;
  longint issued     = 0;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // Port 0 is admitted one line every 256 cycles
  virtual function void configure();
    void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
    cfg.rate_guar[0] = 1;
    cfg.rate_max[0]  = 1;
    cfg.burst[0]     = 1;
    backpressure(95, 5);
  endfunction

  // Sixteen writes of eight lines outstanding, until stop_traffic
  task keep_writes(int port);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < 16) begin
        longint addr = 'h80_0000 + ((issued * 8) % 4096) * 64;
        issued++;
        void'(write(port, addr, 2 * WRITE_LINES - 1, 5, AXI_INCR, int'(rng.below(4))));
      end else env.wait_cycles(1);
    end
  endtask

  // Light traffic on the other ports
  task other_ports();
    while (!stop_traffic) begin
      random_traffic(int'(rng.range(2, 8)), 4'hE, 'h20_0000, 1024, 60, 1'b1, 1'b1);
      env.wait_cycles(int'(rng.range(200, 800)));
    end
  endtask

  virtual task body();
    longint start = env.cycle();
    stop_traffic = 1'b0;
    fork
      keep_writes(0);
      other_ports();
    join_none
    env.wait_cycles(run_cycles);
    stop_traffic = 1'b1;
    drain(300000);
    $display("port 0 wrote %0d lines in %0d cycles", issued * WRITE_LINES, env.cycle() - start);
  endtask

endclass
