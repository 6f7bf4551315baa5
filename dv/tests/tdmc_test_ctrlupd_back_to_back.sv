// ============================================================================
// tdmc_test_ctrlupd_back_to_back.sv : held controller updates after every ZQCS
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Controller updates on the pins. Each one draws the acknowledge tail of the
// next from the test's own stream as its request rises.
class tdmc_ctrlupd_watch extends tdmc_dfi_observer;

  tdmc_dfi_phy_model phy;
  tdmc_rng           rng;
  int                tail_max;
  int                max_hold;
  int                window_start = -1;
  int                window_end   = -1;

  int                updates;
  int                full_updates;
  int                longest;
  int                busy_cycles;
  int                longest_tail;
  local bit          req_q;
  local bit          busy_q;
  local int          rise;
  local int          fall;

  function new(tdmc_dfi_phy_model phy_model, tdmc_rng stream, int tail_limit, int hold_limit);
    super.new();
    phy      = phy_model;
    rng      = stream;
    tail_max = tail_limit;
    max_hold = hold_limit;
    phy.observers.push_back(this);
  endfunction

  function bit inside_window(int now);
    return now >= window_start && now < window_end;
  endfunction

  virtual function void sample(tdmc_dfi_cycle sampled);
    int now  = sampled.cycle;
    bit busy = sampled.ctrlupd_req || sampled.ctrlupd_ack;

    if (sampled.ctrlupd_req && !req_q) begin
      rise                 = now;
      phy.ctrlupd_ack_tail = int'(rng.range(0, tail_max));
      if (inside_window(now)) updates++;
    end
    if (!sampled.ctrlupd_req && req_q) begin
      fall = now;
      if (now - rise > longest) longest = now - rise;
      if (now - rise >= max_hold) full_updates++;
    end
    if (!busy && busy_q && now - fall > longest_tail) longest_tail = now - fall;
    if (busy && inside_window(now)) busy_cycles++;

    req_q  = sampled.ctrlupd_req;
    busy_q = busy;
  endfunction

endclass

class tdmc_test_ctrlupd_back_to_back extends tdmc_scenario;

  // Full-line requests per port at offer/256 a cycle, four ports
  localparam int OFFER        = 3;
  localparam int READ_PERCENT = 50;

  // The acknowledge is low 1 to 16 cycles after the request's fall, the
  // latest the specification allows the PHY
  localparam int TAIL_MAX     = 15;

  // An update holds the DFI at most MAX' + 16 cycles, so updates that hold
  // it for three quarters of the window number at least five
  int                   chain_cycles = 27000;
  int                   min_updates  = 5;
  tdmc_dfi_hold_monitor holds;
  tdmc_ctrlupd_watch    watch;
  tdmc_response_gaps    gaps;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // The acknowledge reaches the controller in the fourth cycle of the
  // request, so a MIN' of 3 or less gives every update up before it
  virtual function void configure();
    cfg.two_ranks    = rng.percent(50);
    cfg.zq_interval  = 1;
    cfg.ctrlupd_en   = 1'b1;
    cfg.ctrlupd_min  = int'(rng.range(4, 64));
    cfg.ctrlupd_max  = 4095;
    cfg.postpone_max = int'(rng.range(1, 3));
    cfg.pullin_max   = 8;
    void'($value$plusargs("CTRLUPD_MIN=%d", cfg.ctrlupd_min));
    void'($value$plusargs("POSTPONE_MAX=%d", cfg.postpone_max));
  endfunction

  // Each port on its own rows of its own rank
  function longint first_line(int port);
    longint rank = cfg.two_ranks ? longint'(port) % 2 : 0;
    return (rank << 28) | (longint'(port) << 18);
  endfunction

  virtual task body();
    int served_before;
    int max_hold = cfg.ctrlupd_max > cfg.ctrlupd_min ? cfg.ctrlupd_max : cfg.ctrlupd_min;

    $display("%0d rank(s), DFI_CTRLUPD.MIN %0d, MAX %0d, POSTPONE_MAX %0d", cfg.two_ranks ? 2 : 1,
             cfg.ctrlupd_min, cfg.ctrlupd_max, cfg.postpone_max);
    env.phy.ctrlupd_ack_delay = 2;
    env.phy.ctrlupd_busy      = -1;
    holds = new(env.phy, cfg.phyupd_resp);
    watch = new(env.phy, rng, TAIL_MAX, max_hold);
    gaps  = new(env, PORTS);

    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        offer_paced(port, OFFER, READ_PERCENT, first_line(port), 1 << 16);
      join_none
    end

    // Chain of updates
    watch.window_start = env.phy.cycle;
    watch.window_end   = env.phy.cycle + chain_cycles;
    env.wait_cycles(chain_cycles);
    cfg.ctrlupd_en = 1'b0;
    fw.set_ctrl();
    served_before = env.phy.cycle - max_hold - TAIL_MAX - 1500;
    while (env.phy.vif.phy_cb.ctrlupd_req || env.phy.vif.ctrlupd_ack) env.wait_cycles(1);
    $display("%0d controller updates in %0d cycles, %0d of them held %0d cycles, DFI held by updates in %0d cycles, longest request %0d cycles, longest acknowledge tail %0d",
             watch.updates, chain_cycles, watch.full_updates, max_hold, watch.busy_cycles, watch.longest,
             watch.longest_tail);

    env.wait_cycles(2000);
    stop_traffic = 1'b1;
    drain();
    env.wait_cycles(1500);

    // Longest wait of a port with transactions outstanding
    gaps.report();
    $display("DFI hold violations: %0d", holds.violations.size());

    check(watch.updates >= min_updates,
          $sformatf("%0d controller updates in %0d cycles, at least %0d expected", watch.updates, chain_cycles,
                    min_updates));
    check(watch.full_updates != 0, $sformatf("no controller update held its request %0d cycles", max_hold));
    check(watch.busy_cycles >= chain_cycles / 4 * 3,
          $sformatf("DFI held by controller updates in %0d of %0d cycles, under three quarters", watch.busy_cycles,
                    chain_cycles));
    foreach (holds.violations[i]) if (i < 20) fail(holds.violations[i]);
    check(holds.violations.size() <= 20, $sformatf("%0d further DFI hold violations", holds.violations.size() - 20));
    check(holds.zqcs_unserved(served_before) == 0,
          $sformatf("%0d ZQCS before cycle %0d not followed by a controller update", holds.zqcs_unserved(served_before),
                    served_before));
  endtask

endclass
