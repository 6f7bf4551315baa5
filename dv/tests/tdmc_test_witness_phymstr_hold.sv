// ============================================================================
// tdmc_test_witness_phymstr_hold.sv : longest type-3 PHY masterships with writes queued
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_witness_phymstr_hold extends tdmc_scenario;

  localparam int WRITE_LINES = 8;

  int masterships = 2;
  int t_refi      = 6240;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // PHYMSTR_MAX.TYPE3 is 7 T_REFI, its reset value. T_REFI is that of
  // 3.9 us, half the reset value, to keep the run short, and a write queued
  // across both masterships still waits through two holds of about 10,500
  // cycles.
  virtual function void configure();
    void'($value$plusargs("MASTERSHIPS=%d", masterships));
    void'($value$plusargs("T_REFI=%d", t_refi));
    cfg.timing.t_refi  = t_refi;
    cfg.phymstr_max[3] = 7;
    cfg.derive_dfi();
    backpressure(90, 10);
  endfunction

  // Sixteen writes of eight lines outstanding on a port, until stop_traffic
  task keep_writes(int port);
    longint next = 0;
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < 16) begin
        longint addr = (longint'(port) << 24) + ((next * 8) % 4096) * 64;
        next++;
        void'(write(port, addr, 2 * WRITE_LINES - 1, 5, AXI_INCR, int'(rng.below(4))));
      end else env.wait_cycles(1);
    end
  endtask

  virtual task body();
    int hold = 7 * (cfg.timing.t_refi / 4) - 400;

    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_writes(port);
      join_none
    end
    env.wait_cycles(3000);

    for (int n = 0; n < masterships; n++) begin
      int latency;
      env.phy.phymstr(3, 2'b11, 1'b0, hold, latency);
      $display("type-3 PHY mastership %0d: acknowledged after %0d cycles, held %0d cycles", n, latency, hold);
      check(latency >= 0, "type-3 PHY mastership never acknowledged");
      env.wait_cycles(int'(rng.range(200, 500)));
    end

    env.wait_cycles(4000);
    stop_traffic = 1'b1;
    drain();
  endtask

endclass
