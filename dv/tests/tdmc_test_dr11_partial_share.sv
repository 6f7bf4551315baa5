// ============================================================================
// tdmc_test_dr11_partial_share.sv : port 0 floods partial writes into one bank group against port 1
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr11_partial_share extends tdmc_scenario;

  tdmc_slot_monitor slots;

  function new(tdmc_tb_env env);
    super.new(env);
    slots = new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
  endfunction

  int port1_issued;

  virtual task body();
    longint window = 20000;
    longint start;
    int     done_before;
    real    rate;
    real    share = real'(cfg.rate_guar[1]) / 256.0 / 2.0;

    slots.reset();
    for (int n = 0; n < 200; n++)
      void'(partial_write(0, addr_at(0, 0, n % 4, int'(rng.below(1 << 16)), int'(rng.below(128)))));
    env.wait_cycles(500);

    // Port 1 keeps 16 bursts of four partial lines outstanding in the other
    // bank groups, more than its share
    stop_traffic = 1'b0;
    fork
      while (!stop_traffic) begin
        if (env.axi[1].outstanding() < 16) begin
          tdmc_axi_txn txn = env.axi[1].new_write(36'(addr_at(1, 0, int'(rng.below(4)), 7,
                                                               4 * int'(rng.below(32)))), 7, 5);
          fill_random(txn);
          foreach (txn.strb[i]) txn.strb[i] = 32'hffff_fff0;
          env.axi[1].issue(txn);
          port1_issued += 4;
        end else env.wait_cycles(1);
      end
      while (!stop_traffic) begin
        if (env.axi[0].outstanding() < 32)
          void'(partial_write(0, addr_at(0, 0, int'(rng.below(4)), int'(rng.below(1 << 16)),
                                         int'(rng.below(128)))));
        else env.wait_cycles(1);
      end
    join_none
    env.wait_cycles(1000);
    done_before = port1_issued - 4 * env.axi[1].outstanding();
    start = env.cycle();
    slots.start_window(window);
    env.wait_cycles(int'(window));
    rate = real'(port1_issued - 4 * env.axi[1].outstanding() - done_before) / real'(env.cycle() - start);
    slots.finish_window();
    check(slots.report("dr11_partial_share"), "lost CAS slots do not add up to the window");
    stop_traffic = 1'b1;
    $display("port 1 partial lines: %0.4f a cycle, guaranteed share %0.4f, target 95%%", rate, share);
    check(rate >= 0.95 * share, $sformatf("port 1 got %0.4f partial lines a cycle, below 95%% of %0.4f",
                                          rate, share));
    drain();
  endtask

endclass
