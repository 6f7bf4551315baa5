// ============================================================================
// tdmc_test_perf_share.sv : guaranteed shares against a bank-group row-miss flood
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_perf_share extends tdmc_scenario;

  // Rates in 1/256 line a cycle. Ports 1 to 3 offer an eighth above their
  // guarantee, 0.42 lines a cycle in all.
  localparam int     GUARANTEED = 32;
  localparam int     OFFERED    = 36;
  localparam longint WINDOW     = 32000;

  tdmc_slot_monitor slots;
  real              worst_share [2];

  // Flood direction and report names, set by the write-flood case
  string            name = "perf_share";
  string            flood_label = "flood";
  int               flood_read_percent = 50;

  function new(tdmc_tb_env env);
    super.new(env);
    slots = new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
    for (int p = 1; p < PORTS; p++) cfg.rate_guar[p] = GUARANTEED;
  endfunction

  virtual task run();
    configure();
    share(1'b0);
    next_timing_set();
    share(1'b1);
    $display("%s: worst share 8 Gb %0.1f%%, 16 Gb %0.1f%%, target 95%%", name, 100.0 * worst_share[0],
             100.0 * worst_share[1]);
    finish_checks();
  endtask

  virtual task body();
  endtask

  task share(bit gb16);
    bit    done;
    string label = gb16 ? "16 Gb" : "8 Gb";
    real   guaranteed = real'(GUARANTEED) / 256.0;

    bring_up_ddr4_3200(gb16, done);
    if (!done) return;
    slots.reset();
    stop_traffic = 1'b0;
    fork
      flood_bank_group(0, flood_read_percent);
      offer_paced(1, OFFERED, 70, 0, cfg.capacity_lines());
      offer_paced(2, OFFERED, 70, 0, cfg.capacity_lines());
      offer_paced(3, OFFERED, 70, 0, cfg.capacity_lines());
    join_none
    env.wait_cycles(3000);
    slots.start_window(WINDOW);
    slots.finish_window();
    check(slots.report($sformatf("%s %s", name, label)), "lost CAS slots do not add up to the window");

    worst_share[gb16] = 1.0e9;
    for (int p = 0; p < PORTS; p++) begin
      real rate = real'(slots.lines.completed_lines[p]) / real'(WINDOW);
      if (p == 0) begin
        $display("share %s port 0 (%s): %0.4f lines a cycle", label, flood_label, rate);
        continue;
      end
      $display("share %s port %0d: %0.4f lines a cycle, %0.1f%% of guaranteed %0.4f", label, p, rate,
               100.0 * rate / guaranteed, guaranteed);
      if (rate / guaranteed < worst_share[gb16]) worst_share[gb16] = rate / guaranteed;
      check(rate >= 0.95 * guaranteed, $sformatf("%s: port %0d got %0.4f lines a cycle, below 95%% of %0.4f",
                                                 label, p, rate, guaranteed));
    end
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(4000);
  endtask

endclass
