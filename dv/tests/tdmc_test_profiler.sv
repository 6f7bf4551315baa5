// ============================================================================
// tdmc_test_profiler.sv : retention profile of an offline rank under traffic
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Cells take the polarity of the region their line falls in
class tdmc_region_polarity extends tdmc_cell_polarity;

  tdmc_fw_config cfg;

  function new(tdmc_fw_config cfg);
    super.new();
    this.cfg = cfg;
  endfunction

  // Line address of a DRAM location under the programmed map, without hashing
  function longint line_of_cell(int rank, int bg, int ba, int row, int col);
    longint line = longint'(rank) % 2 << cfg.map_rank;
    for (int k = 0; k < 2; k++) begin
      line |= (longint'(bg) >> k & 1) << cfg.map_bg[k];
      line |= (longint'(ba) >> k & 1) << cfg.map_ba[k];
    end
    for (int k = 0; k < 17; k++) line |= (longint'(row) >> k & 1) << cfg.map_row[k];
    for (int k = 0; k < 7; k++) line |= (longint'(col) / 8 >> k & 1) << cfg.map_col[k];
    return line;
  endfunction

  function int region_of_cell(int rank, int bg, int ba, int row, int col, output bit anti);
    int index;
    int mode;
    cfg.region_of(line_of_cell(rank, bg, ba, row, col), index, anti, mode);
    return index;
  endfunction

  virtual function logic [71:0] anti_mask(int rank, int bg, int ba, int row, int col);
    bit anti;
    void'(region_of_cell(rank, bg, ba, row, col, anti));
    return anti ? '1 : '0;
  endfunction

endclass

class tdmc_test_profiler extends tdmc_scenario;

  localparam int REGION_SLOTS = 17;
  localparam int WEAK_CELLS   = 48;

  tdmc_region_polarity polarity;
  int                  expect_1to0 [REGION_SLOTS];
  int                  expect_0to1 [REGION_SLOTS];
  int                  first_weak;

  function new(tdmc_tb_env env);
    super.new(env);
    polarity           = new(cfg);
    env.dram.polarity  = polarity;
  endfunction

  // The rank sits on line bit 2, so the patrol scrubber walks into the
  // offline rank's lines within its first few lines instead of after 2^28
  virtual function void configure();
    cfg.set_short();
    cfg.map_rank = 2;
    cfg.map_bg   = '{0, 1};
    cfg.map_ba   = '{10, 11};
    for (int k = 0; k < 7; k++) cfg.map_col[k] = 3 + k;
    for (int k = 0; k < 17; k++) cfg.map_row[k] = 12 + k;
    cfg.set_region(0, 'h0, 'hF_FFF, 1'b0, 0);
    cfg.set_region(1, 'h1_0000, 'h1_FFFF, 1'b1, 0);
    cfg.scrub_en       = 1'b1;
    cfg.scrub_interval = 64;
    cfg.sr_en          = 1'b1;
    cfg.sr_idle        = 1;
    cfg.int_enable     = 8'h88;
    cfg.prof_rank      = 1;
    cfg.prof_row_start = 0;
    cfg.prof_row_end   = 0;
    cfg.prof_prescale  = 10;
    cfg.prof_hold      = 12;
    cfg.prof_seed      = 32'h5a17_0000 ^ env.seed;
  endfunction

  // Rank 0 lines have line bit 2 clear, rank 1 lines have it set
  static function longint line_addr(longint line);
    return line * 64;
  endfunction

  // Rank 0 traffic from row 1 up, one bank group per port. The load is kept
  // below saturation, because the profiler competes for admission with the
  // four ports and its run time grows with their load.
  task rank0_traffic();
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 4, line_addr(4096 + longint'(port)), 8192, 60, 8);
      join_none
    end
  endtask

  function void add_weak_cells(int retention);
    first_weak = env.dram.weak_cells.size();
    for (int n = 0; n < WEAK_CELLS; n++)
      env.dram.add_weak_cell(1, int'(rng.below(4)), n % 4, 0, int'(rng.below(1024)), int'(rng.below(72)),
                             retention);
  endfunction

  // A weak cell holding charge when the hold starts loses it before the
  // compare reads it: 1-to-0 in a true cell, 0-to-1 in an anti cell
  function void snapshot_expected();
    for (int n = 0; n < REGION_SLOTS; n++) begin
      expect_1to0[n] = 0;
      expect_0to1[n] = 0;
    end
    for (int i = first_weak; i < env.dram.weak_cells.size(); i++) begin
      tdmc_weak_cell spot   = env.dram.weak_cells[i];
      logic [71:0]   charge = env.dram.peek_charge(spot.rank, spot.bg, spot.ba, spot.row, spot.col);
      bit            anti;
      int            region = polarity.region_of_cell(spot.rank, spot.bg, spot.ba, spot.row, spot.col, anti);
      if (!charge[spot.bit_index]) continue;
      if (anti) expect_0to1[region]++;
      else expect_1to0[region]++;
    end
  endfunction

  task wait_phase(int phase, longint limit, output bit reached);
    longint    start = env.cycle();
    bit [31:0] status;
    int        now_phase;
    reached = 1'b0;
    do begin
      fw.profiler_phase(now_phase, status);
      if (now_phase == phase) begin
        reached = 1'b1;
        return;
      end
      env.wait_cycles(16);
    end while (env.cycle() - start < limit);
    fail($sformatf("profiler phase %0d not reached within %0d cycles (phase %0d)", phase, limit, now_phase));
  endtask

  task wait_done(longint limit, output bit [31:0] status);
    longint start = env.cycle();
    do begin
      fw.read(REG_PROF_STATUS, status);
      if (status[PROF_STATUS_DONE] || int'(status[PROF_STATUS_PHASE+:3]) == PROF_PHASE_DONE) return;
      env.wait_cycles(32);
    end while (env.cycle() - start < limit);
    fail($sformatf("profiler not done within %0d cycles", limit));
  endtask

  // One profile run. A PHY master request is made during the hold, with the
  // given state_sel naming the profiled rank, and the hold is released to
  // the rank model's refresh check as the compare starts.
  task profile_run(bit state_sel, output bit [31:0] status);
    bit reached;
    int latency;
    longint hold_cycles = longint'(cfg.prof_hold) << cfg.prof_prescale;
    fw.program_profiler();
    fw.start_profiler();
    wait_phase(PROF_PHASE_HOLD, 150000, reached);
    if (!reached) return;
    env.dram.refresh_hold(1, 1'b1);
    env.wait_cycles(64);
    snapshot_expected();
    env.wait_cycles(int'(rng.range(200, 1200)));
    env.phy.phymstr(0, state_sel ? 2'b10 : 2'b11, state_sel, state_sel ? 300 : cfg.timing.t_refi / 4, latency);
    check(latency >= 0, "PHY master request during the hold never granted");
    wait_phase(PROF_PHASE_COMPARE, hold_cycles + 20000, reached);
    env.dram.refresh_hold(1, 1'b0);
    wait_done(150000, status);
  endtask

  task check_counts();
    int flips_1to0[REGION_SLOTS];
    int flips_0to1[REGION_SLOTS];
    int total = 0;
    for (int n = 0; n < REGION_SLOTS; n++) begin
      flips_1to0[n] = 0;
      flips_0to1[n] = 0;
    end
    foreach (env.dram.flip_log[i]) begin
      tdmc_dram_flip flip = env.dram.flip_log[i];
      bit            anti;
      int            region;
      if (flip.cause != "weak cell" || flip.rank != 1) continue;
      region = polarity.region_of_cell(flip.rank, flip.bg, flip.ba, flip.row, flip.col, anti);
      if (flip.from_value) flips_1to0[region]++;
      else flips_0to1[region]++;
    end
    for (int n = 0; n < REGION_SLOTS; n++) begin
      bit [31:0] count_1to0;
      bit [31:0] count_0to1;
      fw.read(REG_FLIPS_1TO0 + REG_FLIPS_STRIDE * n, count_1to0);
      fw.read(REG_FLIPS_0TO1 + REG_FLIPS_STRIDE * n, count_0to1);
      total += expect_1to0[n] + expect_0to1[n];
      if (expect_1to0[n] + expect_0to1[n] + count_1to0 + count_0to1 != 0)
        $display("region %0d: profiler %0d 1-to-0 and %0d 0-to-1, injected %0d and %0d, rank model flipped %0d and %0d",
                 n, count_1to0, count_0to1, expect_1to0[n], expect_0to1[n], flips_1to0[n], flips_0to1[n]);
      check(flips_1to0[n] == expect_1to0[n] && flips_0to1[n] == expect_0to1[n],
            $sformatf("region %0d: the rank model flipped %0d/%0d weak cells of %0d/%0d charged, so the rank was restored during the hold",
                      n, flips_1to0[n], flips_0to1[n], expect_1to0[n], expect_0to1[n]));
      check(count_1to0 == 32'(expect_1to0[n]), $sformatf("region %0d: FLIPS_1TO0 %0d, injected %0d", n, count_1to0,
                                                         expect_1to0[n]));
      check(count_0to1 == 32'(expect_0to1[n]), $sformatf("region %0d: FLIPS_0TO1 %0d, injected %0d", n, count_0to1,
                                                         expect_0to1[n]));
    end
    check(total != 0, "no weak cell held charge at the hold, the run checks nothing");
  endtask

  virtual task body();
    bit [31:0]   status;
    bit [31:0]   interrupts;
    tdmc_axi_txn txn;
    int          sre_before;
    int          hold_nck = 4 * (cfg.prof_hold << cfg.prof_prescale);

    rank0_traffic();
    env.wait_cycles(500);

    // Offline rank answers ports with SLVERR
    fw.set_offline(2'b10);
    env.wait_cycles(50);
    for (int p = 0; p < PORTS; p++) begin
      txn = read(p, line_addr(8192 + 4 + 8 * p), 1);
      check_resp(txn, SLVERR, "read of the offline rank");
      txn = write(p, line_addr(8192 + 36 + 8 * p), 1);
      check_resp(txn, SLVERR, "write to the offline rank");
    end

    // Run with a PHY master request that leaves the rank idle
    add_weak_cells(hold_nck / 2);
    sre_before = int'(env.dram.count(1, DRAM_SRE));
    profile_run(1'b0, status);
    $display("profile run: PROF_STATUS 0x%08h", status);
    check(status[PROF_STATUS_DONE] && !status[PROF_STATUS_INVALID],
          $sformatf("profile run ended with PROF_STATUS 0x%08h, expected DONE and not INVALID", status));
    check(int'(env.dram.count(1, DRAM_SRE)) == sre_before,
          "the offline rank entered self-refresh during the profile run");
    fw.read(REG_INT_STATUS, interrupts);
    check(interrupts[tdmc_fw_pkg::INT_PROF_DONE], "INT_STATUS.PROF_DONE not set after the run");
    check(!interrupts[tdmc_fw_pkg::INT_PROF_INVALID], "INT_STATUS bit 7 set for a valid run");
    check_counts();
    fw.read(REG_SCRUB_POS, status);
    $display("scrubber at line 0x%0h", status);
    check(status > 64, "the scrubber did not walk past the offline rank's first lines");
    fw.write(REG_INT_STATUS, 32'hFF);

    // Run with the profiled rank taken into self-refresh by the PHY
    cfg.prof_hold = 3;
    profile_run(1'b1, status);
    check(status[PROF_STATUS_INVALID], $sformatf("PROF_STATUS 0x%08h after the rank went into self-refresh in the hold",
                                                 status));
    fw.read(REG_INT_STATUS, interrupts);
    check(interrupts[tdmc_fw_pkg::INT_PROF_INVALID], "INT_STATUS bit 7 not set for an invalid run");
    check(env.irq(), "irq low with INT_STATUS bit 7 set and enabled");
    fw.write(REG_INT_STATUS, 32'hFF);

    // Back in service
    fw.set_offline(2'b00);
    env.wait_cycles(50);
    for (int n = 0; n < 120; n++) begin
      int     port = int'(rng.below(PORTS));
      longint line = 12288 + 4 + longint'(rng.below(4)) + 8 * longint'(rng.below(1024));
      if (rng.percent(50)) void'(read(port, line_addr(line), int'(rng.range(1, 2))));
      else void'(write(port, line_addr(line), int'(rng.range(1, 2))));
      env.wait_cycles(int'(rng.below(8)));
    end
    env.wait_cycles(1000);
    stop_traffic = 1'b1;
    drain();
    $display("rank 1 after the profile: %0d reads and %0d writes", env.dram.count(1, DRAM_RD) + env.dram.count(1, DRAM_RDA),
             env.dram.count(1, DRAM_WR) + env.dram.count(1, DRAM_WRA));
  endtask

endclass
