// ============================================================================
// tdmc_test_mr_write_wake.sv : run-time MR writes to ranks in low-power states
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Low-power exits and MR writes by controller cycle
class tdmc_mr_wake_watch extends tdmc_dram_observer;

  tdmc_tb_env     env;
  longint         cycles[$];
  int             ranks [$];
  tdmc_dram_cmd_e kinds [$];

  function new(tdmc_tb_env tb_env);
    super.new();
    env = tb_env;
    env.dram.observers.push_back(this);
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    if (!(cmd.kind inside {DRAM_SRX, DRAM_PDX, DRAM_MRS})) return;
    cycles.push_back(env.cycle());
    ranks.push_back(cmd.rank);
    kinds.push_back(cmd.kind);
  endfunction

  function int writes_since(int rank, longint from);
    int count = 0;
    foreach (cycles[i]) if (ranks[i] == rank && kinds[i] == DRAM_MRS && cycles[i] >= from) count++;
    return count;
  endfunction

  function longint first_write(int rank, longint from);
    foreach (cycles[i]) if (ranks[i] == rank && kinds[i] == DRAM_MRS && cycles[i] >= from) return cycles[i];
    return -1;
  endfunction

  function bit exit_between(int rank, longint from, longint upto);
    foreach (cycles[i])
      if (ranks[i] == rank && kinds[i] != DRAM_MRS && cycles[i] >= from && cycles[i] <= upto) return 1'b1;
    return 1'b0;
  endfunction

endclass

// A rank that a run-time MR write targets is woken for it. Every rank is
// taken into self-refresh and MR3 is written to both, then rank 0 is taken
// into power-down and MR3 is written to it alone. Each target must leave its
// low-power state after the MR_CMD write, take exactly one MRS, and serve
// traffic afterwards. PULLIN_MAX is 0 throughout, so that an idle rank enters
// power-down without first pulling in refreshes.
class tdmc_test_mr_write_wake extends tdmc_scenario;

  localparam int     ATTEMPTS   = 4;
  localparam longint STATE_WAIT = 20000;
  localparam longint MR_WAIT    = 4000;

  tdmc_mr_wake_watch watch;

  function new(tdmc_tb_env env);
    super.new(env);
    watch = new(env);
  endfunction

  virtual function void configure();
    cfg.set_short();
    cfg.pullin_max = 0;
    cfg.sr_en      = 1'b1;
    cfg.sr_idle    = 1;
  endfunction

  function bit low_power(int rank, bit self_refresh);
    return self_refresh ? env.dram.in_self_refresh(rank) : env.dram.in_power_down(rank);
  endfunction

  task traffic(int count);
    random_traffic(count, 4'hF, 'h0, 1 << 12, 50);
    random_traffic(count, 4'hF, addr_at(1, 0, 0, 0, 0), 1 << 12, 50);
    drain();
  endtask

  // Wait for every target to be in the low-power state, write MR3 to the
  // targets and check the exits and MRS that follow. A rank can wake for a
  // due refresh between the check and the register write, so the write is
  // tried again when a target was already awake when the MRS went out.
  task mr_write_to_sleeping(bit [1:0] ranks, bit self_refresh, string what);
    bit [31:0] command = {1'b1, 9'd0, ranks, 1'b0, 3'd3, 2'd0, cfg.mr_value(3)};
    bit [31:0] status;
    bit        woken;
    longint    start;

    for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
      start = env.cycle();
      while (env.cycle() - start < STATE_WAIT &&
             !((!ranks[0] || low_power(0, self_refresh)) && (!ranks[1] || low_power(1, self_refresh))))
        env.wait_cycles(1);
      if (env.cycle() - start >= STATE_WAIT) begin
        fail($sformatf("%s: targets 0x%0h not all in the low-power state after %0d cycles", what, ranks,
                       STATE_WAIT));
        return;
      end

      start = env.cycle();
      write_reg(REG_MR_CMD, command);
      do begin
        read_reg(REG_STATUS, status);
      end while (status[STATUS_MR_BUSY] && env.cycle() - start < MR_WAIT);
      check(!status[STATUS_MR_BUSY], $sformatf("%s: STATUS.MR_BUSY still set %0d cycles after MR_CMD", what,
                                               MR_WAIT));
      env.wait_cycles(16);

      woken = 1'b1;
      for (int r = 0; r < 2; r++) begin
        longint mrs = watch.first_write(r, start);
        if (!ranks[r]) begin
          check(watch.writes_since(r, start) == 0, $sformatf("%s: MRS to rank %0d, not a target", what, r));
          continue;
        end
        check(watch.writes_since(r, start) == 1, $sformatf("%s: %0d MRS to rank %0d for one MR_CMD", what,
                                                           watch.writes_since(r, start), r));
        if (mrs >= 0 && !watch.exit_between(r, start, mrs)) woken = 1'b0;
      end
      if (woken) begin
        $display("%s: MR3 written to ranks 0x%0h after their exits, attempt %0d", what, ranks, attempt + 1);
        return;
      end
      $display("%s: a target left its low-power state before MR_CMD, trying again", what);
    end
    fail($sformatf("%s: no MR write met its targets in the low-power state in %0d attempts", what, ATTEMPTS));
  endtask

  virtual task body();
    env.set_watchdog(env.cycle() + 400000);

    // Self-refresh on both ranks, MR3 to both
    traffic(100);
    mr_write_to_sleeping(2'b11, 1'b1, "self-refresh");
    traffic(100);

    // Power-down on rank 0, MR3 to rank 0 alone
    cfg.sr_en   = 1'b0;
    cfg.pd_en   = 1'b1;
    cfg.pd_idle = 8;
    write_reg(REG_PD_IDLE, 32'(cfg.pd_idle));
    fw.set_ctrl();
    mr_write_to_sleeping(2'b01, 1'b0, "power-down");
    traffic(100);
  endtask

endclass
