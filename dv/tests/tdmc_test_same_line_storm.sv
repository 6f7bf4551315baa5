// ============================================================================
// tdmc_test_same_line_storm.sv : four ports racing on four to eight lines
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Column commands to the storm lines, by controller cycle
class tdmc_storm_cas extends tdmc_dram_observer;

  tdmc_tb_env    env;
  tdmc_fw_config cfg;
  longint        write_cas[longint][$];
  longint        read_cas[longint][$];

  function new(tdmc_tb_env env, tdmc_fw_config cfg);
    super.new();
    this.env = env;
    this.cfg = cfg;
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    longint line;
    if (!(cmd.kind inside {DRAM_WR, DRAM_WRA, DRAM_RD, DRAM_RDA})) return;
    line = cfg.location_line(cmd.rank, cmd.bg, cmd.ba, cmd.row, cmd.col);
    if (cmd.kind inside {DRAM_WR, DRAM_WRA}) write_cas[line].push_back(env.cycle());
    else read_cas[line].push_back(env.cycle());
  endfunction

endclass

// Handshake cycle of every request line, a write line counted once its AW
// and its W beats are both in
class tdmc_storm_requests extends tdmc_axi_callback;

  longint read_at[longint][$];
  longint write_at[longint][$];
  int     write_slverr;
  int     read_slverr;

  function new();
    super.new();
  endfunction

  virtual function void completed(tdmc_axi_txn txn);
    longint line = longint'(txn.addr) >> 6;
    if (txn.aborted) return;
    if (txn.worst_resp() == 2'b10) begin
      if (txn.kind == AXI_READ) read_slverr++;
      else write_slverr++;
    end
    if (txn.kind == AXI_READ) read_at[line].push_back(txn.t_addr_done);
    else write_at[line].push_back(txn.t_w_done > txn.t_addr_done ? txn.t_w_done : txn.t_addr_done);
  endfunction

endclass

class tdmc_test_same_line_storm extends tdmc_scenario;

  localparam int WAVES           = 24;
  localparam int GAP             = 20;
  localparam int OPS_PER_WAVE    = 48;
  localparam longint NEAR        = 4;

  // Column 33 of rows 0, 1 and 2 of bank 0 in bank groups 0 to 3, so the
  // lines also meet on banks with other rows open. Under the reset map they
  // are lines 132, 2180, 133, 4228, 134, 2181, 135 and 4229. The scrubber,
  // slowed by the storm to one line in about 50 cycles, walks only a few
  // hundred lines in a run, so it passes the row 0 lines and never the
  // others. +LOW_ROW_MAP=1 puts row bits 0 and 1 on line-address bits 2 and
  // 3, so every storm line lies between 144 and 155 and the scrubber passes
  // all of them within the run. No register narrows the walk, and the
  // smallest capacity is 2^25 lines, so no run sees a second pass.
  localparam int STORM_BG[8]  = '{0, 0, 1, 0, 2, 1, 3, 1};
  localparam int STORM_ROW[8] = '{0, 1, 0, 2, 0, 1, 0, 2};
  localparam int STORM_COLUMN = 33;

  tdmc_storm_cas      cas;
  tdmc_storm_requests requests;
  longint             storm_lines[$];
  bit                 low_row_map;
  int                 scrubbed_in_wave[longint];
  int                 pairs_active;
  int                 pairs_held;
  int                 pairs_broken;
  int                 flips_injected;
  int                 doubles_injected;

  function new(tdmc_tb_env env);
    int value;
    super.new(env);
    cas      = new(env, cfg);
    requests = new();
    low_row_map = $value$plusargs("LOW_ROW_MAP=%d", value) && value != 0;
    env.dram.observers.push_back(cas);
    for (int p = 0; p < PORTS; p++) env.axi[p].callbacks.push_back(requests);
  endfunction

  virtual function void configure();
    int count = 4 + int'(env.seed % 5);
    if (low_row_map) begin
      cfg.map_row[0] = 2;
      cfg.map_row[1] = 3;
      cfg.map_col    = '{4, 11, 12, 5, 6, 7, 8};
      for (int k = 2; k < 17; k++) cfg.map_row[k] = 11 + k;
    end
    for (int n = 0; n < count; n++)
      storm_lines.push_back(cfg.location_line(0, STORM_BG[n], 0, STORM_ROW[n], 8 * STORM_COLUMN));
    cfg.scrub_en       = 1'b1;
    cfg.scrub_interval = 2;
    backpressure(70, 20);
  endfunction

  function longint pick_addr();
    return storm_lines[rng.below(32'(storm_lines.size()))] << 6;
  endfunction

  // ==========================================================================
  // Traffic
  // ==========================================================================
  task exclusive_pair(int port, longint addr, int id);
    tdmc_axi_txn txn = exclusive(env.axi[port].new_read(36'(addr), 1, 5, AXI_INCR, id));
    env.axi[port].issue(txn);
    wait_txn(txn);
    env.wait_cycles(int'(rng.below(24)));
    txn = exclusive(env.axi[port].new_write(36'(addr), 1, 5, AXI_INCR, id));
    fill_random(txn);
    env.axi[port].issue(txn);
    wait_txn(txn);
    if (txn.resp[0] == 2'b01) pairs_held++;
    else pairs_broken++;
    pairs_active--;
  endtask

  task wave();
    for (int n = 0; n < OPS_PER_WAVE; n++) begin
      int     port = int'(rng.below(PORTS));
      int     id   = int'(rng.below(4));
      int     kind = int'(rng.below(100));
      longint addr = pick_addr();
      if (kind < 30) void'(read(port, addr, 1, 5, AXI_INCR, id));
      else if (kind < 38) void'(read(port, addr + longint'(rng.below(2)) * 32, 0, 5, AXI_INCR, id));
      else if (kind < 58) void'(write(port, addr, 1, 5, AXI_INCR, id));
      else if (kind < 80) void'(partial_write(port, addr, id));
      else if (kind < 88) begin
        tdmc_axi_txn txn = env.axi[port].new_write(36'(addr + longint'(rng.below(64))), 0, 0,
                                                   AXI_INCR, id);
        fill_random(txn);
        env.axi[port].issue(txn);
      end else begin
        automatic int     pair_port = port;
        automatic longint pair_addr = addr;
        automatic int     pair_id   = 4 + int'(rng.below(4));
        pairs_active++;
        fork
          exclusive_pair(pair_port, pair_addr, pair_id);
        join_none
      end
      env.wait_cycles(int'(rng.below(GAP)));
    end
    while (pairs_active != 0) env.wait_cycles(16);
    drain();
  endtask

  // Settle the lines, then leave flips in some of them for the reads, merges
  // and scrubs of the next wave. A double makes the next merges cancel.
  task settle_and_flip();
    longint start;
    int     pending;

    // Racing writes leave the order between ports open, so one more full
    // write a line fixes the content. The pause keeps its handshake clear of
    // the model's window around the last response.
    env.wait_cycles(int'(SLACK) * 2 + 4);
    foreach (storm_lines[n]) void'(write(n % PORTS, storm_lines[n] << 6, 1));
    drain();
    start = env.cycle();
    do begin
      pending = 0;
      model.prune_all();
      foreach (storm_lines[n]) begin
        void'(model.adopt_scrub(storm_lines[n]));
        if (!model.landed(storm_lines[n])) pending++;
      end
      if (pending != 0) env.wait_cycles(64);
    end while (pending != 0 && env.cycle() - start < 20000);
    check(pending == 0, $sformatf("%0d storm lines not settled in the cells", pending));
    if (pending != 0) begin
      foreach (storm_lines[n]) if (!model.landed(storm_lines[n])) explain(storm_lines[n]);
      return;
    end
    foreach (storm_lines[n]) begin
      int beat      = int'(rng.below(8));
      int bit_index = int'(rng.below(71));
      if (!rng.percent(40)) continue;
      inject(storm_lines[n] << 6, beat, bit_index);
      flips_injected++;
      if (rng.percent(25)) begin
        inject(storm_lines[n] << 6, beat, bit_index + 1);
        doubles_injected++;
      end
    end
  endtask

  // The line's cells against its settled content, and its recent commands
  function void explain(longint line);
    bit [511:0] data;
    bit [575:0] stored;
    bit [575:0] cells = model.dram_line(line);
    int         status;
    if (!model.settled(line, data, stored, status)) begin
      $display("  line 0x%0h: content not settled in the model", line);
      return;
    end
    for (int b = 0; b < 8; b++)
      if (cells[b*72+:72] != stored[b*72+:72])
        $display("  line 0x%0h beat %0d: cells 0x%018h, encoding 0x%018h", line, b, cells[b*72+:72],
                 stored[b*72+:72]);
    if (cas.write_cas.exists(line))
      foreach (cas.write_cas[line][i])
        if (cas.write_cas[line][i] > env.cycle() - 3000)
          $display("  line 0x%0h: write CAS in cycle %0d", line, cas.write_cas[line][i]);
    if (cas.read_cas.exists(line))
      foreach (cas.read_cas[line][i])
        if (cas.read_cas[line][i] > env.cycle() - 3000)
          $display("  line 0x%0h: read CAS in cycle %0d", line, cas.read_cas[line][i]);
    for (int k = 0; k < 64; k += 8) model.dump_history(model.lines[line], k);
  endfunction

  // ==========================================================================
  // Alignments seen from the ports and the DFI
  // ==========================================================================
  function void count_near(longint at[$], longint events[$], ref int histogram[int],
                            input bit same = 1'b0);
    foreach (at[i])
      foreach (events[k])
        if ((!same || i != k) && at[i] - events[k] >= -NEAR && at[i] - events[k] <= NEAR) begin
          int offset = int'(at[i] - events[k]);
          if (!histogram.exists(offset)) histogram[offset] = 0;
          histogram[offset]++;
        end
  endfunction

  function string histogram_text(int histogram[int]);
    string text = "";
    for (int d = -int'(NEAR); d <= int'(NEAR); d++)
      text = {text, $sformatf(" %0d:%0d", d, histogram.exists(d) ? histogram[d] : 0)};
    return text;
  endfunction

  function void report_alignments();
    int read_after_write[int];
    int write_after_write[int];
    int write_after_read[int];
    int read_vs_write_cas[int];
    int write_vs_write_cas[int];
    int any_vs_read_cas[int];
    foreach (storm_lines[n]) begin
      longint line = storm_lines[n];
      longint reads[$];
      longint writes[$];
      longint wcas[$];
      longint rcas[$];
      if (requests.read_at.exists(line)) reads = requests.read_at[line];
      if (requests.write_at.exists(line)) writes = requests.write_at[line];
      if (cas.write_cas.exists(line)) wcas = cas.write_cas[line];
      if (cas.read_cas.exists(line)) rcas = cas.read_cas[line];
      count_near(reads, writes, read_after_write);
      count_near(writes, reads, write_after_read);
      count_near(writes, writes, write_after_write, 1'b1);
      count_near(reads, wcas, read_vs_write_cas);
      count_near(writes, wcas, write_vs_write_cas);
      count_near(reads, rcas, any_vs_read_cas);
      count_near(writes, rcas, any_vs_read_cas);
    end
    $display("storm alignment, cycles from the first event to the second (range %0d to %0d):",
             -NEAR, NEAR);
    $display("  read handshake after write line handshake :%s", histogram_text(read_after_write));
    $display("  write line after read handshake           :%s", histogram_text(write_after_read));
    $display("  write line after another write line       :%s", histogram_text(write_after_write));
    $display("  read handshake after write CAS            :%s", histogram_text(read_vs_write_cas));
    $display("  write line after write CAS                :%s", histogram_text(write_vs_write_cas));
    $display("  request after read CAS                    :%s", histogram_text(any_vs_read_cas));
  endfunction

  // Storm lines the scrubber has passed by the time of the read, noted with
  // the wave, or with -1 - w for the settle before wave w
  task note_scrub_position(int wave_index);
    bit [31:0] position;
    read_reg(REG_SCRUB_POS, position);
    foreach (storm_lines[n])
      if (!scrubbed_in_wave.exists(storm_lines[n]) && storm_lines[n] < longint'(position[29:0]))
        scrubbed_in_wave[storm_lines[n]] = wave_index;
  endtask

  virtual task body();
    bit [31:0] position;
    int        passed = 0;
    settle_and_flip();
    for (int w = 0; w < WAVES; w++) begin
      note_scrub_position(-1 - w);
      wave();
      note_scrub_position(w);
      settle_and_flip();
    end
    read_reg(REG_SCRUB_POS, position);
    $display("storm: %0d lines, %0d waves, exclusive pairs %0d held %0d broken, scrub at line %0d",
             storm_lines.size(), WAVES, pairs_held, pairs_broken, position[29:0]);
    $display("storm: %0d lines flipped, %0d of them twice, %0d writes and %0d reads with SLVERR",
             flips_injected, doubles_injected, requests.write_slverr, requests.read_slverr);
    foreach (storm_lines[n]) begin
      string when = "not passed by the scrubber";
      if (scrubbed_in_wave.exists(storm_lines[n])) begin
        int wave_index = scrubbed_in_wave[storm_lines[n]];
        when = wave_index >= 0 ? $sformatf("passed by the scrubber during wave %0d", wave_index) :
            $sformatf("passed by the scrubber in the settle before wave %0d", -1 - wave_index);
      end
      if (storm_lines[n] < longint'(position[29:0])) passed++;
      $display("storm line 0x%0h (bank group %0d, row %0d): %s", storm_lines[n], STORM_BG[n], STORM_ROW[n],
               when);
    end
    $display("storm: the scrubber passed %0d of %0d storm lines", passed, storm_lines.size());
    report_alignments();
    check(pairs_held != 0 && pairs_broken != 0, "exclusive pairs did not both hold and break");
    if (low_row_map)
      check(passed == storm_lines.size(), $sformatf("the scrubber passed %0d of %0d storm lines under the low row map",
                                                    passed, storm_lines.size()));
  endtask

endclass
