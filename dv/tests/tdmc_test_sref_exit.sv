// ============================================================================
// tdmc_test_sref_exit.sv : self-refresh entry after traffic and reads at exit
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// REF, SRE and SRX of each rank by controller cycle
class tdmc_sref_watch extends tdmc_dram_observer;

  tdmc_tb_env env;
  longint     refs[2][$];
  longint     entries[2][$];
  longint     exits[2][$];

  function new(tdmc_tb_env env);
    super.new();
    this.env = env;
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    case (cmd.kind)
      DRAM_REF: refs[cmd.rank].push_back(env.cycle());
      DRAM_SRE: entries[cmd.rank].push_back(env.cycle());
      DRAM_SRX: exits[cmd.rank].push_back(env.cycle());
      default: ;
    endcase
  endfunction

endclass

class tdmc_test_sref_exit extends tdmc_scenario;

  localparam int ROUNDS = 4;

  tdmc_sref_watch watch;
  longint         start;

  function new(tdmc_tb_env env);
    super.new(env);
    watch = new(env);
    env.dram.observers.push_back(watch);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.sr_en   = 1'b1;
    cfg.sr_idle = 2;
    backpressure(90, 5);
  endfunction

  // Lines of both ranks in a few banks, so the ranks stay busy
  function longint busy_base(int rank);
    return addr_at(rank, 0, 1, 40, 0);
  endfunction

  task stream(longint cycles);
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 8, busy_base(port % 2), 256, 60);
      join_none
    end
    env.wait_cycles(int'(cycles));
    stop_traffic = 1'b1;
    drain();
  endtask

  task wait_both_in_self_refresh(int round);
    bit [31:0] status;
    longint    begin_wait = env.cycle();
    do begin
      env.wait_cycles(64);
      read_reg(REG_STATUS, status);
    end while (status[9:8] != 2'b11 && env.cycle() - begin_wait < 20000);
    check(status[9:8] == 2'b11, $sformatf("round %0d: STATUS.RANK_SREF 0x%0h after %0d idle cycles",
                                          round, status[9:8], env.cycle() - begin_wait));
  endtask

  // Outside self-refresh every tick of T_REFI owes a REF. A stretch that ends
  // at SRE owes nothing, because postponed refreshes go out before it, and
  // the last stretch may still owe POSTPONE_MAX.
  function void check_refresh_count(int rank);
    longint tick = longint'(cfg.timing.t_refi) / 4;
    longint from = start;
    int     stretches = watch.entries[rank].size();
    for (int s = 0; s <= stretches; s++) begin
      longint upto = s < stretches ? watch.entries[rank][s] : env.cycle();
      longint owed = s < stretches ? 1 : longint'(cfg.postpone_max) + 1;
      longint seen = 0;
      foreach (watch.refs[rank][i]) if (watch.refs[rank][i] >= from && watch.refs[rank][i] < upto) seen++;
      check(seen >= (upto - from) / tick - owed,
            $sformatf("rank %0d: %0d REF in cycles %0d to %0d, at least %0d expected", rank, seen,
                      from, upto, (upto - from) / tick - owed));
      $display("rank %0d: %0d REF in %0d cycles %s", rank, seen, upto - from,
               s < stretches ? "before SRE" : "to the end");
      if (s < stretches && s < watch.exits[rank].size()) from = watch.exits[rank][s];
    end
  endfunction

  virtual task body();
    start = env.cycle();
    for (int round = 0; round < ROUNDS; round++) begin
      int          rank = round % 2;
      tdmc_axi_txn first_read;

      // Traffic over several refresh intervals, then idle into self-refresh
      stream(longint'(cfg.timing.t_refi) / 4 * 6);
      wait_both_in_self_refresh(round);
      env.wait_cycles(int'(rng.below(400)));

      // The first read after exit meets tXSDLL in the rank model
      first_read = read(round % PORTS, busy_base(rank) + 64 * longint'(round), 1);
      void'(write((round + 1) % PORTS, busy_base(1 - rank), 1));
      wait_txn(first_read);
      drain();
    end
    env.wait_cycles(2000);
    for (int r = 0; r < 2; r++) begin
      check(watch.entries[r].size() >= ROUNDS, $sformatf("rank %0d entered self-refresh %0d times",
                                                         r, watch.entries[r].size()));
      check_refresh_count(r);
    end
  endtask

endclass
