// ============================================================================
// tdmc_test_perf_random.sv : random 64-byte accesses at 70% reads, both timing sets
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// ACTs of the measurement window whose row was closed by PRE or PREA before
// any RD or WR reached it
class tdmc_wasted_act_monitor extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;
  localparam int BANKS = 16;

  tdmc_tb_env       env;
  tdmc_slot_monitor slots;
  bit               open_row   [RANKS][BANKS];
  bit               counted    [RANKS][BANKS];
  bit               cas_seen   [RANKS][BANKS];
  longint           acts;
  longint           wasted;

  function new(tdmc_tb_env env, tdmc_slot_monitor slots);
    super.new();
    this.env   = env;
    this.slots = slots;
    env.dram.observers.push_back(this);
    clear();
  endfunction

  function void clear();
    acts   = 0;
    wasted = 0;
    foreach (open_row[r, b]) begin
      open_row[r][b] = 1'b0;
      counted[r][b]  = 1'b0;
      cas_seen[r][b] = 1'b0;
    end
  endfunction

  function bit in_window();
    longint cycle = env.cycle();
    return slots.window_open && !slots.reported && cycle >= slots.window_start && cycle < slots.window_end;
  endfunction

  local function void close(int r, int b);
    if (open_row[r][b] && counted[r][b] && !cas_seen[r][b]) wasted++;
    open_row[r][b] = 1'b0;
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    int r = cmd.rank;
    int b = cmd.bg * 4 + cmd.ba;
    if (r < 0 || r >= RANKS) return;
    case (cmd.kind)
      DRAM_ACT: begin
        open_row[r][b] = 1'b1;
        cas_seen[r][b] = 1'b0;
        counted[r][b]  = in_window();
        if (counted[r][b]) acts++;
      end
      DRAM_RD, DRAM_WR: cas_seen[r][b] = 1'b1;
      DRAM_RDA, DRAM_WRA: begin
        cas_seen[r][b] = 1'b1;
        open_row[r][b] = 1'b0;
      end
      DRAM_PRE: close(r, b);
      DRAM_PREA: for (int n = 0; n < BANKS; n++) close(r, n);
      default: ;
    endcase
  endfunction

endclass

class tdmc_test_perf_random extends tdmc_perf_scenario;

  tdmc_wasted_act_monitor wasted;

  function new(tdmc_tb_env env);
    super.new(env, "perf_random", 55);
    wasted = new(env, slots);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
  endfunction

  virtual task traffic(int port);
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < 32) begin
        longint addr = longint'(rng.below(1 << 29)) * 64;
        if (rng.percent(70)) void'(read(port, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
        else void'(write(port, addr, 1, 5, AXI_INCR, int'(rng.below(16))));
      end else env.wait_cycles(1);
    end
  endtask

  // Every ACT issued in the window counts; one whose row is still open when
  // the figure is printed is counted as used
  virtual function void window_report(string label);
    real share = wasted.acts != 0 ? 100.0 * real'(wasted.wasted) / real'(wasted.acts) : 0.0;
    $display("  %-28s %8d  %5.1f%% of %0d ACTs", "ACT closed before any CAS", wasted.wasted, share, wasted.acts);
    wasted.clear();
  endfunction

endclass
