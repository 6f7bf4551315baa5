// ============================================================================
// tdmc_test_dr26_write_only_share.sv : guaranteed share of a port that only writes
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr26_write_only_share extends tdmc_scenario;

  // Rates in 1/256 line a cycle. Port 2 is guaranteed 0.2 lines a cycle and
  // offers a tenth more, the readers are guaranteed 0.125 each.
  localparam int     WRITER      = 2;
  localparam int     GUARANTEED  = 51;
  localparam int     OFFERED     = 56;
  localparam int     READER_GUAR = 32;
  localparam longint WINDOW      = 32000;

  tdmc_slot_monitor slots;
  real              worst_share = 1.0e9;

  function new(tdmc_tb_env env);
    super.new(env);
    slots = new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
    for (int p = 0; p < PORTS; p++) cfg.rate_guar[p] = p == WRITER ? GUARANTEED : READER_GUAR;
  endfunction

  virtual task run();
    configure();
    share(1'b0);
    next_timing_set();
    share(1'b1);
    $display("dr26_write_only_share: worst share %0.1f%%, target 95%%", 100.0 * worst_share);
    finish_checks();
  endtask

  virtual task body();
  endtask

  task share(bit gb16);
    bit    done;
    string label = gb16 ? "16 Gb" : "8 Gb";
    real   guaranteed = real'(GUARANTEED) / 256.0;
    real   rate;

    bring_up_ddr4_3200(gb16, done);
    if (!done) return;
    slots.reset();
    stop_traffic = 1'b0;
    fork
      read_stream(0);
      read_stream(1);
      read_stream(3);
      offer_paced(WRITER, OFFERED, 0, 0, cfg.capacity_lines());
    join_none
    env.wait_cycles(3000);
    slots.start_window(WINDOW);
    slots.finish_window();
    check(slots.report($sformatf("dr26_write_only_share %s", label)), "lost CAS slots do not add up to the window");

    for (int p = 0; p < PORTS; p++)
      $display("share %s port %0d: %0.4f lines a cycle", label, p,
               real'(slots.lines.completed_lines[p]) / real'(WINDOW));
    rate = real'(slots.lines.completed_lines[WRITER]) / real'(WINDOW);
    $display("share %s port %0d writes: %0.1f%% of guaranteed %0.4f", label, WRITER, 100.0 * rate / guaranteed,
             guaranteed);
    if (rate / guaranteed < worst_share) worst_share = rate / guaranteed;
    check(rate >= 0.95 * guaranteed, $sformatf("%s: port %0d wrote %0.4f lines a cycle, below 95%% of %0.4f", label,
                                               WRITER, rate, guaranteed));
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(4000);
  endtask

  // 2 KB reads over rows of both ranks, eight bursts outstanding
  task read_stream(int port);
    longint next = 0;
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < 8) begin
        longint addr = addr_at(int'(next % 2), 0, 0, 2000 + port * 256 + int'((next / 2) % 256), 0);
        void'(read(port, addr, 63, 5, AXI_INCR, int'(next % 4)));
        next++;
      end else env.wait_cycles(1);
    end
  endtask

endclass
