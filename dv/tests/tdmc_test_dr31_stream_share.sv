// ============================================================================
// tdmc_test_dr31_stream_share.sv : guaranteed 2 KB read stream against a bank-group miss flood
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// The load of test_perf_share, with port 2 replaced by a stream of 2 KB reads
// over rank 0 at RATE_GUAR 51 (0.2 lines a cycle). Each burst covers eight
// columns of one row in all four bank groups, so a quarter of the stream's
// lines meet port 0's row misses in bank group 0.
class tdmc_test_dr31_stream_share extends tdmc_scenario;

  localparam int     STREAM_PORT       = 2;
  localparam int     STREAM_GUARANTEED = 51;
  localparam int     GUARANTEED        = 32;
  localparam int     OFFERED           = 36;
  localparam int     STREAM_BURSTS     = 16;
  localparam longint WINDOW            = 32000;

  tdmc_slot_monitor slots;
  real              worst_share [2];

  function new(tdmc_tb_env env);
    super.new(env);
    slots = new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
    for (int p = 1; p < PORTS; p++) cfg.rate_guar[p] = p == STREAM_PORT ? STREAM_GUARANTEED : GUARANTEED;
  endfunction

  virtual task run();
    configure();
    share(1'b0);
    next_timing_set();
    share(1'b1);
    $display("dr31_stream_share: worst share 8 Gb %0.1f%%, 16 Gb %0.1f%%, target 95%%", 100.0 * worst_share[0],
             100.0 * worst_share[1]);
    finish_checks();
  endtask

  virtual task body();
  endtask

  // Consecutive 2 KB reads over rank 0, as fast as the port takes them
  task stream(int port);
    longint next = 0;
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < STREAM_BURSTS) begin
        void'(read(port, (next % 65536) * 2048, 63, 5, AXI_INCR, int'(next % 16)));
        next++;
      end else env.wait_cycles(1);
    end
  endtask

  task share(bit gb16);
    bit    done;
    string label = gb16 ? "16 Gb" : "8 Gb";

    bring_up_ddr4_3200(gb16, done);
    if (!done) return;
    slots.reset();
    stop_traffic = 1'b0;
    fork
      flood_bank_group(0);
      offer_paced(1, OFFERED, 70, 0, cfg.capacity_lines());
      stream(STREAM_PORT);
      offer_paced(3, OFFERED, 70, 0, cfg.capacity_lines());
    join_none
    env.wait_cycles(3000);
    slots.start_window(WINDOW);
    slots.finish_window();
    check(slots.report($sformatf("dr31_stream_share %s", label)), "lost CAS slots do not add up to the window");

    worst_share[gb16] = 1.0e9;
    for (int p = 0; p < PORTS; p++) begin
      real   rate       = real'(slots.lines.completed_lines[p]) / real'(WINDOW);
      real   guaranteed = real'(cfg.rate_guar[p]) / 256.0;
      string kind       = "";
      if (p == STREAM_PORT) kind = " (2 KB stream)";
      if (p == 0) begin
        $display("share %s port 0 (flood): %0.4f lines a cycle", label, rate);
        continue;
      end
      $display("share %s port %0d%s: %0.4f lines a cycle, %0.1f%% of guaranteed %0.4f", label, p,
               kind, rate, 100.0 * rate / guaranteed, guaranteed);
      if (rate / guaranteed < worst_share[gb16]) worst_share[gb16] = rate / guaranteed;
      check(rate >= 0.95 * guaranteed, $sformatf("%s: port %0d got %0.4f lines a cycle, below 95%% of %0.4f",
                                                 label, p, rate, guaranteed));
    end
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(4000);
  endtask

endclass
