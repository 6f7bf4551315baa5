// ============================================================================
// tdmc_test_zq_top_class.sv : forced ZQCS under a constant top-class read stream
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Cycle of every ZQCS and REF of each rank
class tdmc_zq_watch extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;

  longint zqcs     [RANKS][$];
  longint last_ref [RANKS];
  longint ref_gap  [RANKS][$];

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
    for (int r = 0; r < RANKS; r++) last_ref[r] = -1;
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    longint cycle = longint'(cmd.nck) / 4;
    case (cmd.kind)
      DRAM_REF:  last_ref[cmd.rank] = cycle;
      DRAM_ZQCS: begin
        zqcs[cmd.rank].push_back(cycle);
        ref_gap[cmd.rank].push_back(last_ref[cmd.rank] < 0 ? -1 : cycle - last_ref[cmd.rank]);
      end
      default: ;
    endcase
  endfunction

endclass

class tdmc_test_zq_top_class extends tdmc_scenario;

  tdmc_zq_watch zq;

  function new(tdmc_tb_env env);
    super.new(env);
    zq = new(env.dram);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.def_class[3] = 3;
    cfg.zq_interval  = 3;
    cfg.zq_limit     = 600;
    cfg.zq_guard     = 150;
  endfunction

  // Latest a due ZQCS may start: the limit, a move to the middle of the
  // refresh interval past a guard span, the 256 cycles after a forced REF,
  // and the precharge and REF that can stand ahead of it
  function int zq_lateness();
    return cfg.zq_limit + cfg.timing.t_refi / 4 + cfg.zq_guard + 256 + ceil4(close_nck()) +
        ceil4(cfg.timing.t_rfc) + 64;
  endfunction

  longint worst;
  longint worst_at;
  longint worst_addr;
  int     samples;

  static function bit bank_held(int banks[$], int bank);
    foreach (banks[i]) if (banks[i] == bank) return 1'b1;
    return 1'b0;
  endfunction

  // Keeps four top-class reads in flight to each rank, so that a due ZQCS is
  // deferred to its limit, each to a bank that no other read of the stream
  // holds. The latency bound covers one read and a refresh, not a read that
  // waits for its own port's reads: two top-class reads of one bank with
  // different rows are served one after the other, a row cycle apart, and
  // more than four row misses of one rank queued through a REF wait for a
  // second four-activate window.
  task top_class_stream();
    tdmc_axi_txn flight     [2][$];
    int          flight_bank[2][$];
    worst   = 0;
    samples = 0;
    while (!stop_traffic || flight[0].size() + flight[1].size() != 0) begin
      for (int r = 0; r < 2; r++) begin
        for (int i = flight[r].size() - 1; i >= 0; i--) begin
          tdmc_axi_txn txn = flight[r][i];
          if (!txn.done && !txn.aborted) continue;
          if (txn.done) begin
            samples++;
            if (txn.t_first_resp - txn.t_addr_valid > worst) begin
              worst      = txn.t_first_resp - txn.t_addr_valid;
              worst_at   = txn.t_addr_valid;
              worst_addr = longint'(txn.addr);
            end
          end
          flight[r].delete(i);
          flight_bank[r].delete(i);
        end
        while (!stop_traffic && flight[r].size() < 4) begin
          int bank = int'(rng.below(16));
          while (bank_held(flight_bank[r], bank)) bank = (bank + 1) % 16;
          flight[r].push_back(read(3, addr_at(r, bank % 4, bank / 4, int'(rng.below(32)), int'(rng.below(128))), 1,
                                   5, AXI_INCR, r));
          flight_bank[r].push_back(bank);
        end
      end
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    longint unloaded;
    longint bound;
    longint interval = longint'(cfg.zq_interval) * 1024;
    longint run      = 6 * interval;

    unloaded_latency(3, 'h4000_0000, unloaded);
    bound = 2 * unloaded + longint'(ceil4(cfg.timing.t_rfc));
    stop_traffic = 1'b0;
    fork
      top_class_stream();
      keep_busy(0, 8, 'h0, 1 << 14, 50);
      keep_busy(1, 8, longint'(1) << 34, 1 << 14, 50);
    join_none
    env.wait_cycles(int'(run));
    stop_traffic = 1'b1;
    drain();

    $display("top-class reads: %0d samples, worst %0d cycles from cycle %0d (address 0x%0h), unloaded %0d, bound %0d",
             samples, worst, worst_at, worst_addr, unloaded, bound);
    check(samples != 0, "no top-class read completed");
    check(worst <= bound, $sformatf("top-class read latency %0d above bound %0d", worst, bound));
    for (int r = 0; r < 2; r++) begin
      longint previous = longint'(env.phy.init_complete_cycle);
      $display("rank %0d: %0d ZQCS", r, zq.zqcs[r].size());
      check(zq.zqcs[r].size() >= int'(run / interval) - 1,
            $sformatf("rank %0d: %0d ZQCS in %0d cycles at an interval of %0d", r, zq.zqcs[r].size(), run, interval));
      foreach (zq.zqcs[r][i]) begin
        longint gap = zq.zqcs[r][i] - previous;
        $display("rank %0d ZQCS at cycle %0d, %0d after the previous, %0d after a REF", r, zq.zqcs[r][i], gap,
                 zq.ref_gap[r][i]);
        check(gap <= interval + 1024 + longint'(zq_lateness()),
              $sformatf("rank %0d ZQCS %0d cycles after the previous, limit %0d", r, gap,
                        interval + 1024 + longint'(zq_lateness())));
        check(zq.ref_gap[r][i] < 0 || zq.ref_gap[r][i] > longint'(cfg.zq_guard),
              $sformatf("rank %0d forced ZQCS %0d cycles after a REF, inside the guard of %0d", r,
                        zq.ref_gap[r][i], cfg.zq_guard));
        previous = zq.zqcs[r][i];
      end
    end
  endtask

endclass
