// ============================================================================
// tdmc_test_phymstr_full_hold.sv : type-3 PHY mastership near 7 T_REFI under traffic
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Cycles of a PHY mastership on the pins
class tdmc_phymstr_watch extends tdmc_dfi_observer;

  int       granted_cycles;
  int       dropped_cycles;
  int       release_cycles;
  local bit acked;

  function new(tdmc_dfi_phy_model phy);
    super.new();
    phy.observers.push_back(this);
  endfunction

  virtual function void sample(tdmc_dfi_cycle sampled);
    if (!sampled.phymstr_req) begin
      if (sampled.phymstr_ack) release_cycles++;
      else acked = 1'b0;
    end else if (sampled.phymstr_ack) begin
      granted_cycles++;
      acked = 1'b1;
    end else if (acked) dropped_cycles++;
  endfunction

endclass

class tdmc_test_phymstr_full_hold extends tdmc_scenario;

  // Full-line requests per port at offer/256 a cycle, four ports
  localparam int OFFER        = 19;
  localparam int READ_PERCENT = 20;

  tdmc_phymstr_watch watch;
  tdmc_response_gaps gaps;
  bit [31:0]         status_held;
  bit [31:0]         status_after;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // Register reset values. PHYMSTR_MAX.TYPE3 is written as its reset value,
  // 7, where the firmware model would write 8.
  virtual function void configure();
    cfg.phymstr_max[3] = 7;
  endfunction

  // Each port on its own rows of its own rank
  function longint first_line(int port);
    longint rank = cfg.two_ranks ? longint'(port) % 2 : 0;
    return (rank << 28) | (longint'(port) << 18);
  endfunction

  // STATUS read halfway through the hold
  task read_status_held(int hold);
    int start = env.phy.cycle;
    while (!env.phy.phymstr_acked && env.phy.cycle - start < env.phy.handshake_timeout) env.wait_cycles(1);
    if (!env.phy.phymstr_acked) return;
    env.wait_cycles(hold / 2);
    read_reg(REG_STATUS, status_held);
  endtask

  virtual task body();
    int       hold  = 7 * (cfg.timing.t_refi / 4) - 400;
    bit [1:0] ranks = cfg.two_ranks ? 2'b11 : 2'b01;
    int       latency;
    longint   requested;
    longint   longest;

    watch = new(env.phy);
    gaps  = new(env, PORTS);

    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        offer_paced(port, OFFER, READ_PERCENT, first_line(port), 1 << 16);
      join_none
    end
    env.wait_cycles(300);

    // Mastership
    requested = env.cycle();
    fork
      env.phy.phymstr(3, ranks, 1'b0, hold, latency);
      read_status_held(hold);
    join
    read_reg(REG_STATUS, status_after);
    $display("type-3 PHY mastership from cycle %0d: acknowledged after %0d cycles, held %0d cycles, granted in %0d, acknowledge low in %0d, high for %0d after the release",
             requested, latency, hold, watch.granted_cycles, watch.dropped_cycles, watch.release_cycles);

    env.wait_cycles(3000);
    stop_traffic = 1'b1;
    drain();

    // Longest wait of a port with transactions outstanding
    gaps.report();
    longest = gaps.longest();

    check(latency >= 0, "type-3 PHY mastership never acknowledged");
    check(latency < 0 || watch.granted_cycles >= hold,
          $sformatf("dfi_phymstr_ack high in %0d cycles, the request held %0d", watch.granted_cycles, hold));
    check(watch.dropped_cycles == 0,
          $sformatf("dfi_phymstr_ack low in %0d cycles after its rise with the request high", watch.dropped_cycles));
    check(status_held[STATUS_PHYMSTR], "STATUS.PHYMSTR_ACTIVE clear during the mastership");
    check(!status_after[STATUS_PHYMSTR], "STATUS.PHYMSTR_ACTIVE still set after the mastership");
    // Unless the ports waited through most of the mastership, the run says
    // nothing about a long wait
    check(longest >= longint'(hold) / 10 * 9,
          $sformatf("longest wait %0d cycles, under nine tenths of the mastership", longest));
  endtask

endclass
